// Reference model self-test

#include <stdio.h>
#include <string.h>

#include "ets_model.h"

static unsigned passed;
static unsigned failed;

static void check(int condition, const char *what) {
  if (condition) {
    passed++;
  } else {
    failed++;
    printf("FAIL: %s\n", what);
  }
}

static uint64_t random_state = 0x5eed0001u;

static uint64_t next_random(void) {
  uint64_t z = (random_state += 0x9e3779b97f4a7c15ull);
  z = (z ^ (z >> 30)) * 0xbf58476d1ce4e5b9ull;
  z = (z ^ (z >> 27)) * 0x94d049bb133111ebull;
  return z ^ (z >> 31);
}

static ets_time make_time(uint64_t sec, uint32_t ns, uint32_t frac) {
  ets_time t = {sec, ns, frac};
  return t;
}

// Check one phase query both ways and the error bound
static int phase_agrees(ets_u128 elapsed, uint32_t cycle) {
  ets_phase exact, recip;
  ets_recip_trace trace;
  if (ets_phase_exact(elapsed, cycle, &exact) != 0) return 0;
  if (ets_phase_recip(elapsed, cycle, &recip, &trace) != 0) return 0;
  ets_u128 rebuilt = (ets_u128)exact.quotient * cycle * 256 + exact.remainder;
  int ok = rebuilt == elapsed;
  ok = ok && exact.remainder < (uint64_t)cycle * 256;
  ok = ok && exact.quotient == recip.quotient && exact.remainder == recip.remainder;
  ok = ok && (trace.q0 == exact.quotient || trace.q0 + 1 == exact.quotient);
  ok = ok && trace.r0 < 2ull * cycle;
  ok = ok && trace.reciprocal <= ((ets_u128)1 << 64);
  ok = ok && (ets_u128)cycle * trace.reciprocal <= ((ets_u128)1 << trace.k);
  ok = ok && (ets_u128)cycle * (trace.reciprocal + 1) > ((ets_u128)1 << trace.k);
  return ok;
}

static void test_time(void) {
  printf("time conversion and steps\n");
  ets_time edge = make_time(((uint64_t)1 << 48) - 1, 999999999u, 0xffffu);
  ets_time back = ets_units_to_time(ets_time_to_units(edge));
  check(back.sec == edge.sec && back.ns == edge.ns && back.frac == edge.frac, "round trip at the top");

  ets_time stepped;
  check(ets_time_step(make_time(1, 0, 0), 1, make_time(0, 20, 0), &stepped) == 0 &&
            stepped.sec == 0 && stepped.ns == 999999980u,
        "backward step of 20 ns across a second");
  check(ets_time_step(make_time(0, 10, 0), 1, make_time(0, 20, 0), &stepped) != 0,
        "step below zero refused");

  // Take 533 core cycles at the nominal increment
  ets_u128 after = ets_counter_units(0, 0x01E04CD918ull, 533);
  check((after >> 16) == 999, "533 core cycles reach 999 ns");
  after = ets_counter_units(0, 0x0666666666ull, 5);
  check((after >> 16) == 31 && (after & 0xffff) == 0xffff, "five rx cycles truncate below 32 ns");
}

static void test_elapsed(void) {
  printf("elapsed time\n");
  ets_u128 elapsed;
  check(ets_elapsed(make_time(5, 0, 0), make_time(5, 0, 1), &elapsed) == ETS_ELAPSED_BEFORE,
        "before base is unscheduled");
  check(ets_elapsed(make_time(5, 0, 0x80), make_time(5, 0, 0), &elapsed) == ETS_ELAPSED_OK && elapsed == 0,
        "below 1/256 ns truncates");
  check(ets_elapsed(make_time(6, 1, 0x0100), make_time(5, 0, 0), &elapsed) == ETS_ELAPSED_OK &&
            elapsed == ((ets_u128)1000000001u << 8) + 1,
        "one second and a little");
  ets_time top = make_time(((uint64_t)1 << 48) - 1, 999999999u, 0xffffu);
  check(ets_elapsed(top, make_time(0, 0, 0), &elapsed) == ETS_ELAPSED_OVERFLOW, "72-bit overflow flagged");
}

static void test_cycle_ratio(void) {
  printf("cycle time from ratio\n");
  uint32_t cycle = 0;
  check(ets_cycle_from_ratio(1, 0, &cycle) == ETS_CYCLE_ZERO_DENOM, "zero denominator");
  check(ets_cycle_from_ratio(1, 3000, &cycle) == ETS_CYCLE_NOT_WHOLE_NS, "1/3000 s is not whole");
  check(ets_cycle_from_ratio(333333, 1000000000u, &cycle) == ETS_CYCLE_OK && cycle == 333333u,
        "333,333 ns cycle");
  check(ets_cycle_from_ratio(1, 2000, &cycle) == ETS_CYCLE_OK && cycle == 500000u, "500 us cycle");
  check(ets_cycle_from_ratio(0, 1, &cycle) == ETS_CYCLE_RANGE, "zero cycle");
  check(ets_cycle_from_ratio(2, 1, &cycle) == ETS_CYCLE_RANGE, "two seconds is past 2^30 - 1 ns");
  check(ets_cycle_from_ratio(1073741823u, 1000000000u, &cycle) == ETS_CYCLE_OK && cycle == ETS_CYCLE_MAX,
        "largest cycle");
}

static void test_phase(void) {
  printf("phase, directed cycle times\n");
  static const uint32_t cycles[] = {1, 2, 3, 7, 1024, 1u << 20, ETS_CYCLE_MAX, 333333, 500000, 1000000};
  ets_u128 top = ((ets_u128)1 << 72) - 1;
  for (unsigned c = 0; c < sizeof(cycles) / sizeof(cycles[0]); c++) {
    uint32_t cycle = cycles[c];
    char what[96];
    unsigned bad = 0;

    // Take edges: zero, top, exact multiples and their neighbours
    ets_u128 edges[8];
    uint64_t whole_top = (uint64_t)(top >> 8);
    uint64_t multiple = (whole_top / cycle) * cycle;
    edges[0] = 0;
    edges[1] = top;
    edges[2] = (ets_u128)multiple << 8;
    edges[3] = ((ets_u128)(multiple - 1) << 8) | 0xff;
    edges[4] = (ets_u128)cycle << 8;
    edges[5] = ((ets_u128)cycle << 8) - 1;
    edges[6] = ((ets_u128)(multiple - cycle) << 8) | 0x80;
    edges[7] = ((ets_u128)whole_top << 8);
    for (unsigned e = 0; e < 8; e++) bad += !phase_agrees(edges[e], cycle);

    // Take random elapsed values of every size
    for (unsigned i = 0; i < 20000; i++) {
      unsigned bits = 1 + (unsigned)(next_random() % 72);
      ets_u128 value = ((ets_u128)next_random() << 64) | next_random();
      value &= (((ets_u128)1 << bits) - 1);
      bad += !phase_agrees(value, cycle);
    }
    snprintf(what, sizeof(what), "cycle %u ns: reciprocal path exact on edges and 20000 random", cycle);
    check(bad == 0, what);
  }

  printf("phase, random cycle times\n");
  unsigned bad = 0;
  for (unsigned i = 0; i < 200000; i++) {
    uint32_t cycle = 1 + (uint32_t)(next_random() % ETS_CYCLE_MAX);
    if (i & 1) cycle = 1 + (cycle >> (next_random() % 30));
    ets_u128 value = ((ets_u128)(next_random() & 0xff) << 64) | next_random();
    bad += !phase_agrees(value, cycle);
  }
  check(bad == 0, "200000 random cycle and elapsed pairs");

  // Exact multiple comes out of the correction with r = 0
  ets_phase phase;
  ets_recip_trace trace;
  ets_phase_recip((ets_u128)(333333ull * 123456789ull) << 8, 333333, &phase, &trace);
  check(phase.remainder == 0 && phase.quotient == 123456789ull, "exact multiple of 333,333 ns");
}

static void test_gate(void) {
  printf("gate lists\n");
  ets_gcl list;
  ets_gate_result result;

  // Take a short list: class 0 open in entry 0 only
  uint8_t gates[4] = {0x01, 0x02, 0x03, 0x01};
  uint32_t intervals[4] = {100, 200, 300, 400};
  ets_gcl_load(&list, gates, intervals, 4, 1500);
  check(list.reachable == 4 && list.offset[4] == 1500, "sum below cycle: last entry stretched to C");
  ets_gcl_lookup(&list, 1, 100 * 256, &result);
  check(result.entry == 1 && result.kind == ETS_WIN_OPEN && result.open_ns == 100 && result.close_ns == 600,
        "remainder on an offset selects the entry starting there");
  ets_gcl_lookup(&list, 1, 100 * 256 - 1, &result);
  check(result.entry == 0 && result.kind == ETS_WIN_CLOSED, "one step below the offset stays in entry 0");
  ets_gcl_lookup(&list, 0, 700 * 256, &result);
  check(result.entry == 3 && result.kind == ETS_WIN_OPEN && result.open_ns == 300 && result.close_ns == 1600,
        "run wraps past the last entry into the next cycle");

  ets_gcl_load(&list, gates, intervals, 4, 500);
  check(list.reachable == 3 && list.offset[3] == 500, "sum above cycle: clipped at C");
  ets_gcl_lookup(&list, 0, 450 * 256, &result);
  check(result.entry == 2 && result.close_ns == 600, "clipped list wraps at the last reachable entry");

  uint8_t open_gates[2] = {0xff, 0xff};
  uint32_t open_intervals[2] = {10, 10};
  ets_gcl_load(&list, open_gates, open_intervals, 2, 20);
  ets_gcl_lookup(&list, 5, 3 * 256, &result);
  check(result.kind == ETS_WIN_ALWAYS_OPEN && result.open_ns == 0 && result.close_ns == 20,
        "every entry open is always open, from 0 to C");
  ets_gcl_lookup(&list, 5, 19 * 256 + 255, &result);
  check(result.entry == 1 && result.kind == ETS_WIN_ALWAYS_OPEN, "last 1/256 ns of the cycle");

  // Closed runs carry their bounds like open ones
  ets_gcl_load(&list, gates, intervals, 4, 1500);
  ets_gcl_lookup(&list, 0, 250 * 256, &result);
  check(result.entry == 1 && result.kind == ETS_WIN_CLOSED && result.open_ns == 100 && result.close_ns == 300,
        "closed run of class 0 from 100 to 300 ns");
  ets_gcl_lookup(&list, 1, 50 * 256, &result);
  check(result.entry == 0 && result.kind == ETS_WIN_CLOSED && (int32_t)(uint32_t)result.open_ns == -900 &&
            result.close_ns == 100,
        "closed run wraps back into the previous cycle");
  ets_gcl_lookup(&list, 7, 50 * 256, &result);
  check(result.kind == ETS_WIN_CLOSED && result.open_ns == 0 && result.close_ns == 1500,
        "class closed all cycle gives 0 and C");

  // An entry that covers no time does not split a run
  uint8_t zero_gates[4] = {0x01, 0x00, 0x01, 0x00};
  uint32_t zero_intervals[4] = {100, 0, 100, 800};
  ets_gcl_load(&list, zero_gates, zero_intervals, 4, 1000);
  ets_gcl_lookup(&list, 0, 100 * 256, &result);
  check(result.entry == 2 && result.kind == ETS_WIN_OPEN && result.open_ns == 0 && result.close_ns == 200,
        "zero interval entry is skipped and leaves the run whole");
}

static void test_verdicts(void) {
  printf("verdicts\n");
  static ets_schedule sched;
  ets_check_cfg cfg;
  ets_frame_desc frame;
  ets_verdict verdict;
  memset(&sched, 0, sizeof(sched));
  memset(&cfg, 0, sizeof(cfg));

  // Take a 10,000 ns cycle with class 0 open for the first 1,000 ns
  uint8_t gates[2] = {0x01, 0x00};
  uint32_t intervals[2] = {1000, 9000};
  ets_gcl_load(&sched.oper, gates, intervals, 2, 10000);
  sched.oper_valid = 1;
  sched.oper_base = make_time(1, 0, 0);
  cfg.byte_time = 0xCCCD;
  cfg.guard_ns[0] = 100;

  // Place a 64-byte frame so its span end plus guard lands exactly on the close
  ets_u128 close = ets_time_to_units(make_time(1, 1000, 0));
  ets_u128 sfd = close - ((ets_u128)100 << 16) - ets_duration_units(65, cfg.byte_time);
  frame.t_sfd = ets_units_to_time(sfd);
  frame.length = 64;
  frame.tclass = 0;
  ets_check_frame(&sched, &cfg, &frame, &verdict);
  check(verdict.kinds == 0, "guard ending exactly on the close passes");
  frame.t_sfd = ets_units_to_time(sfd + cfg.byte_time);
  ets_check_frame(&sched, &cfg, &frame, &verdict);
  check(verdict.kinds == ETS_KIND_GUARD, "guard one byte time past the close fails");

  // Last bit one byte time before, on and after the close, with no guard band
  cfg.guard_ns[0] = 0;
  sfd = close - ets_duration_units(65, cfg.byte_time);
  ets_u128 lead = ets_duration_units(7, cfg.byte_time);
  for (int shift = -1; shift <= 1; shift++) {
    ets_u128 end_elapsed = 0;
    ets_u128 at = sfd + (ets_u128)(shift + 1) * cfg.byte_time;
    frame.t_sfd = ets_units_to_time(at - (ets_u128)cfg.byte_time);
    ets_check_frame(&sched, &cfg, &frame, &verdict);
    end_elapsed = verdict.elapsed + ets_frame_duration(64, cfg.byte_time);
    check(verdict.last.remainder == (uint64_t)(end_elapsed % (10000u * 256u)) && verdict.last.quotient == 0,
          "last-bit phase is E + D");
    (void)lead;
    if (verdict.last.remainder < 1000u * 256u)
      check(verdict.last_gate.kind == ETS_WIN_OPEN && verdict.last_gate.entry == 0 &&
                verdict.last_close == 1000u - (uint32_t)(verdict.last.remainder >> 8),
            "last bit before the close: open, close minus phase");
    else
      check(verdict.last_gate.kind == ETS_WIN_CLOSED && verdict.last_gate.entry == 1 &&
                verdict.last_close == 10000u - (uint32_t)(verdict.last.remainder >> 8),
            "last bit at or past the close: closed run to C");
  }

  // Last bit exactly on the close selects the closed entry
  {
    ets_u128 duration = ets_frame_duration(64, cfg.byte_time);
    ets_u128 first = ets_time_to_units(make_time(1, 0, 0)) + (((ets_u128)1000 * 256 - duration) << 8);
    frame.t_sfd = ets_units_to_time(first + lead);
    ets_check_frame(&sched, &cfg, &frame, &verdict);
    check(verdict.last.remainder == 1000u * 256u && verdict.last_gate.kind == ETS_WIN_CLOSED &&
              verdict.last_gate.entry == 1 && verdict.last_close == 9000 && verdict.kinds == 0,
          "last bit exactly on the close: closed, entry 1, 9,000 ns to C, no guard violation");
    frame.t_sfd = ets_units_to_time(first + lead - 256);
    ets_check_frame(&sched, &cfg, &frame, &verdict);
    check(verdict.last.remainder == 1000u * 256u - 1 && verdict.last_gate.kind == ETS_WIN_OPEN &&
              verdict.last_close == 1,
          "last bit 1/256 ns before the close: open, 1 ns to the close");
  }

  // End of a frame across the cycle boundary lands in the next cycle
  frame.t_sfd = make_time(1, 9990, 0);
  ets_check_frame(&sched, &cfg, &frame, &verdict);
  check(verdict.first.quotient == 0 && verdict.last.quotient == 1 && verdict.last_gate.kind == ETS_WIN_OPEN &&
            verdict.last_gate.entry == 0,
        "last bit in the next cycle's open entry");
  cfg.guard_ns[0] = 100;

  frame.t_sfd = make_time(1, 5000, 0);
  ets_check_frame(&sched, &cfg, &frame, &verdict);
  check((verdict.kinds & ETS_KIND_GATE_CLOSED) && verdict.gate.entry == 1, "closed gate at the first bit");

  frame.t_sfd = make_time(0, 999999000u, 0);
  ets_check_frame(&sched, &cfg, &frame, &verdict);
  check(verdict.unscheduled && verdict.last_gate.kind == ETS_WIN_NONE && verdict.last_close == 0,
        "before the base time is unscheduled, with no last-bit result");

  // Put the first bit exactly on a cycle boundary
  ets_u128 boundary = ets_time_to_units(make_time(1, 20000, 0));
  frame.t_sfd = ets_units_to_time(boundary + ets_duration_units(7, cfg.byte_time));
  ets_check_frame(&sched, &cfg, &frame, &verdict);
  check(verdict.first.quotient == 2 && verdict.first.remainder == 0 && verdict.gate.entry == 0,
        "first bit on a cycle boundary starts entry 0 of the next cycle");

  // Check stream window, early and late
  cfg.stream_hit = 1;
  cfg.stream_offset_ns = 200;
  cfg.stream_length_ns = 100;
  frame.t_sfd = ets_units_to_time(ets_time_to_units(make_time(1, 250, 0)) + ets_duration_units(7, cfg.byte_time));
  ets_check_frame(&sched, &cfg, &frame, &verdict);
  check((verdict.kinds & (ETS_KIND_STREAM_EARLY | ETS_KIND_STREAM_LATE)) == 0, "inside the stream window");
  frame.t_sfd = ets_units_to_time(ets_time_to_units(make_time(1, 150, 0)) + ets_duration_units(7, cfg.byte_time));
  ets_check_frame(&sched, &cfg, &frame, &verdict);
  check(verdict.kinds & ETS_KIND_STREAM_EARLY, "before the stream window is early");
  frame.t_sfd = ets_units_to_time(ets_time_to_units(make_time(1, 300, 0)) + ets_duration_units(7, cfg.byte_time));
  ets_check_frame(&sched, &cfg, &frame, &verdict);
  check(verdict.kinds & ETS_KIND_STREAM_LATE, "at the window end is late");
}

static void test_switch(void) {
  printf("schedule change\n");
  static ets_schedule sched;
  memset(&sched, 0, sizeof(sched));
  uint8_t gates[1] = {0xff};
  uint32_t intervals[1] = {500000};
  ets_gcl_load(&sched.oper, gates, intervals, 1, 500000);
  sched.oper_valid = 1;
  sched.oper_base = make_time(10, 0, 0);
  ets_time t_switch;
  ets_switch_time(&sched, make_time(10, 200000100u, 0), &t_switch);
  check(t_switch.sec == 10 && t_switch.ns == 200500000u, "change mid-cycle waits for the next boundary");
  ets_switch_time(&sched, make_time(10, 200000000u, 0), &t_switch);
  check(t_switch.ns == 200000000u, "change on a boundary takes it");
  sched.oper_valid = 0;
  ets_switch_time(&sched, make_time(10, 7, 3), &t_switch);
  check(t_switch.ns == 7 && t_switch.frac == 3, "no oper schedule: change time itself");

  // A long frame past a pending switch keeps the old bank for its last bit
  uint8_t old_gates[2] = {0x01, 0x00};
  uint32_t old_intervals[2] = {900, 100};
  uint8_t new_gates[1] = {0x00};
  uint32_t new_intervals[1] = {1000};
  ets_check_cfg cfg;
  ets_frame_desc frame;
  ets_verdict verdict;
  memset(&cfg, 0, sizeof(cfg));
  memset(&sched, 0, sizeof(sched));
  ets_gcl_load(&sched.oper, old_gates, old_intervals, 2, 1000);
  sched.oper_valid = 1;
  sched.oper_base = make_time(10, 0, 0);
  ets_gcl_load(&sched.next, new_gates, new_intervals, 1, 1000);
  sched.next_valid = 1;
  sched.next_base = make_time(10, 0, 0);
  sched.t_switch = make_time(10, 5000, 0);
  cfg.byte_time = 0x80000;
  frame.t_sfd = make_time(10, 4800 + 56, 0);
  frame.length = 64;
  frame.tclass = 0;
  ets_check_frame(&sched, &cfg, &frame, &verdict);
  check(!verdict.new_bank && verdict.last.quotient == 5 && verdict.last.remainder == 376u * 256u &&
            verdict.last_gate.kind == ETS_WIN_OPEN && verdict.last_gate.entry == 0 && verdict.last_close == 524,
        "last bit past the switch uses the old list");
  check(verdict.kinds == ETS_KIND_GUARD, "guard verdict follows the closed new list");

  // Saturated distance to the close
  uint8_t long_gates[2] = {0x01, 0x00};
  uint32_t long_intervals[2] = {8000000, 2000000};
  memset(&sched, 0, sizeof(sched));
  ets_gcl_load(&sched.oper, long_gates, long_intervals, 2, 10000000);
  sched.oper_valid = 1;
  sched.oper_base = make_time(10, 0, 0);
  frame.t_sfd = make_time(10, 1000, 0);
  ets_check_frame(&sched, &cfg, &frame, &verdict);
  check(verdict.last_gate.kind == ETS_WIN_OPEN && verdict.last_close == ETS_LAST_CLOSE_MAX,
        "last close saturates at 2^22 - 1");
}

static void test_records(void) {
  printf("record layouts\n");
  check(ets_layout_bits(ETS_LAYOUT_WORD0) == 64, "word 0 is 64 bits");
  check(ets_layout_bits(ETS_LAYOUT_CAPTURE) == 256, "capture header is 32 bytes");
  check(ets_layout_bits(ETS_LAYOUT_DETAIL) == 256, "violation detail is 32 bytes");
  check(ets_layout_bits(ETS_LAYOUT_STEP) == 256, "step record is 32 bytes");

  uint8_t header[32];
  memset(header, 0, sizeof(header));
  ets_field_set(ETS_LAYOUT_CAPTURE, header, "rec_type", ETS_REC_CAPTURE);
  ets_field_set(ETS_LAYOUT_CAPTURE, header, "seq", 0xdeadbeefu);
  ets_field_set(ETS_LAYOUT_CAPTURE, header, "sec", 0x123456789abcull);
  ets_field_set(ETS_LAYOUT_CAPTURE, header, "stream_id", 0xabc);
  ets_u128 value;
  check(header[0] == ETS_REC_CAPTURE, "record type in byte 0");
  check(ets_field_get(ETS_LAYOUT_CAPTURE, header, "seq", &value) == 0 && value == 0xdeadbeefu, "sequence round trip");
  check(header[4] == 0xef && header[7] == 0xde, "sequence in bytes 4 to 7");
  check(ets_field_get(ETS_LAYOUT_CAPTURE, header, "sec", &value) == 0 && value == 0x123456789abcull,
        "seconds round trip");
  check(header[31] == 0xab && (header[30] >> 4) == 0xc, "stream id in the top bits");
  check(ets_field_set(ETS_LAYOUT_CAPTURE, header, "units", 16) == -2, "too wide a value refused");
  uint8_t detail[32];
  memset(detail, 0, sizeof(detail));
  ets_field_set(ETS_LAYOUT_DETAIL, detail, "window_kind", 3);
  ets_field_set(ETS_LAYOUT_DETAIL, detail, "last_window_kind", 1);
  ets_field_set(ETS_LAYOUT_DETAIL, detail, "last_close", 0x3fffff);
  ets_field_set(ETS_LAYOUT_DETAIL, detail, "last_entry", 0xa5);
  check(detail[12] == 0xc0 && detail[13] == 0xfd && detail[14] == 0xff && detail[15] == 0xff,
        "word 5: window 39:38, last window 41:40, last close 63:42");
  check(detail[25] == 0xa5 && detail[24] == 0, "word 7: last entry in bits 15:8");
  check(ets_capture_units(128) == 5 && ets_capture_units(64) == 3 && ets_capture_units(65) == 4,
        "capture units");
}

static void test_loss(void) {
  printf("loss accounting\n");
  ets_loss loss;
  ets_loss_reset(&loss);

  // Take DR-6: 12 SFD drops ride on a record that a full ring discards
  ets_loss_discard(&loss, 2, 12, 0);
  uint32_t drops = 0;
  int discontinuity = 0;
  ets_loss_pass(&loss, 2, &drops, &discontinuity);
  check(drops == 13 && !discontinuity, "next record carries 1 + 12");
  drops = 0;
  ets_loss_pass(&loss, 2, &drops, &discontinuity);
  check(drops == 0, "pending count cleared");

  ets_loss_discard(&loss, 3, 0, 1);
  ets_loss_discard(&loss, 3, 4, 0);
  drops = 2;
  ets_loss_pass(&loss, 5, &drops, &discontinuity);
  check(drops == 2 && !discontinuity, "other port unaffected");
  ets_loss_pass(&loss, 3, &drops, &discontinuity);
  check(drops == 2 + 1 + 5 && discontinuity, "flag passed on and counts summed");
}

static void test_ring_crc(void) {
  printf("ring space and CRC\n");
  ets_ring ring = {0x1000, 12, 0xfffff800u, 0xfffff000u};
  check(ets_ring_free(&ring) == 2048, "free space across pointer wrap");
  check(ets_ring_fits(&ring, 2048) && !ets_ring_fits(&ring, 2049), "fit check at the limit");
  check(ets_crc32((const uint8_t *)"123456789", 9) == 0xCBF43926u, "CRC-32 check value");
}

int main(void) {
  test_time();
  test_elapsed();
  test_cycle_ratio();
  test_phase();
  test_gate();
  test_verdicts();
  test_switch();
  test_records();
  test_loss();
  test_ring_crc();
  printf("%u passed, %u failed\n", passed, failed);
  return failed ? 1 : 0;
}
