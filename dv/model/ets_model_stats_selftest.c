// Statistics model self-test

#include <stdio.h>

#include "ets_model_stats.h"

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

static ets_stats_model model;

static ets_stats_frame plain_frame(unsigned port, unsigned tclass, uint32_t length) {
  ets_stats_frame frame = {0};
  frame.port = port;
  frame.tclass = tclass;
  frame.length = length;
  return frame;
}

// Stream frame at a first-bit offset in ns into a 10 us cycle, window 2,000 ns long at 3,000 ns
static ets_stats_frame stream_frame(unsigned id, int64_t at_ns, unsigned shift) {
  ets_stats_frame frame = plain_frame(1, 2, 100);
  int64_t cycle = 10000;
  frame.stream_hit = 1;
  frame.stream_id = id;
  frame.scheduled = 1;
  frame.remainder = (uint64_t)(((at_ns % cycle) + cycle) % cycle) << 8;
  frame.cycle_ns = (uint32_t)cycle;
  frame.window_offset_ns = 3000;
  frame.window_length_ns = 2000;
  frame.bin_shift = shift;
  return frame;
}

static void test_bins(void) {
  printf("histogram bins\n");
  // Take the example of the specification: shift 3, 20 ns early
  check(ets_stats_bin((uint64_t)(3000 - 20) << 8, 10000, 3000, 3, ETS_STREAM_EARLY) == 13, "20 ns early, shift 3: bin 13");
  check(ets_stats_bin((uint64_t)3000 << 8, 10000, 3000, 3, ETS_STREAM_IN) == 16, "window start: bin 16");
  check(ets_stats_bin(((uint64_t)3000 << 8) - 1, 10000, 3000, 0, ETS_STREAM_EARLY) == 15, "1/256 ns early: bin 15");
  check(ets_stats_bin((uint64_t)(3000 + 7) << 8, 10000, 3000, 3, ETS_STREAM_IN) == 16, "7 ns in, shift 3: bin 16");
  check(ets_stats_bin((uint64_t)(3000 + 8) << 8, 10000, 3000, 3, ETS_STREAM_IN) == 17, "8 ns in, shift 3: bin 17");
  check(ets_stats_bin((uint64_t)9000 << 8, 10000, 3000, 3, ETS_STREAM_LATE) == 31, "far late clamps to bin 31");
  check(ets_stats_bin((uint64_t)100 << 8, 10000, 3000, 3, ETS_STREAM_EARLY) == 0, "far early clamps to bin 0");
  check(ets_stats_bin((uint64_t)500 << 8, 10000, 13000, 8, ETS_STREAM_EARLY) == 6, "offset past the cycle wraps");
  check(ets_stats_verdict((uint64_t)3000 << 8, 10000, 3000, 2000) == ETS_STREAM_IN, "window start is in");
  check(ets_stats_verdict((uint64_t)5000 << 8, 10000, 3000, 2000) == ETS_STREAM_LATE, "window end is late");
  check(ets_stats_verdict((uint64_t)1000 << 8, 10000, 3000, 2000) == ETS_STREAM_EARLY, "before the start is early");
  check(ets_stats_verdict((uint64_t)9500 << 8, 10000, 3000, 2000) == ETS_STREAM_EARLY,
        "nearer the next start than the end is early");
}

static void test_counters(void) {
  printf("port, class and stream counters\n");
  ets_stats_reset(&model, 4096);
  ets_stats_frame frame = plain_frame(3, 5, 1518);
  frame.errors = 0x01 | 0x08;
  frame.kinds = 0x01 | 0x02 | 0x40;
  ets_stats_count(&model, &frame);
  frame = plain_frame(3, 5, 64);
  ets_stats_count(&model, &frame);
  ets_stats_drop(&model, 3, ETS_PC_DROP_TRIGGER, 4);
  ets_stats_drop(&model, 3, ETS_PC_DROP_SFD, 2);
  ets_stats_xtap_timeout(&model, 3);
  ets_stats_drop(&model, 3, ETS_PC_DROP_QUEUE, 3);
  ets_stats_drop(&model, 3, ETS_PC_DROP_RESET, 1);
  ets_stats_drop(&model, 3, ETS_PC_DROP_STOPPED, 5);
  ets_stats_drop(&model, 3, ETS_PC_DROP_VIOLATION, 6);
  ets_stats_drop(&model, 3, ETS_PC_XTAP_UNTRACKED, 9);
  ets_stats_xtap_untracked(&model, 3, 2);
  for (int i = 0; i < 10; i++) {
    frame = stream_frame(77, 2980 + 300 * i, 3);
    ets_stats_count(&model, &frame);
  }
  ets_stats_snapshot(&model);
  check(ets_stats_read(&model, 0, 3, 0) == 2 && ets_stats_read(&model, 0, 3, 1) == 1582, "port frames and bytes");
  check(ets_stats_read(&model, 0, 3, 2) == 1 && ets_stats_read(&model, 0, 3, 5) == 1, "CRC and code errors");
  check(ets_stats_read(&model, 0, 3, 14) == 1 && ets_stats_read(&model, 0, 3, 15) == 1 &&
            ets_stats_read(&model, 0, 3, 20) == 1 && ets_stats_read(&model, 0, 3, 19) == 1,
        "violation kinds and the cross-tap timeout record");
  check(ets_stats_read(&model, 0, 3, 9) == 4 && ets_stats_read(&model, 0, 3, 7) == 2 &&
            ets_stats_read(&model, 0, 3, 8) == 3 && ets_stats_read(&model, 0, 3, 13) == 1 &&
            ets_stats_read(&model, 0, 3, 12) == 5 && ets_stats_read(&model, 0, 3, 11) == 6,
        "drop causes");
  check(ets_stats_read(&model, 0, 3, 21) == 2, "untracked frames in counter 21, which is no drop counter");
  check(ets_stats_read(&model, 1, 29, 0) == 2 && ets_stats_read(&model, 1, 29, 1) == 1582 &&
            ets_stats_read(&model, 1, 29, 2) == 1 && ets_stats_read(&model, 1, 29, 3) == 1,
        "class 5 of port 3");
  uint64_t in = ets_stats_read(&model, 2, 77, 2);
  uint64_t early = ets_stats_read(&model, 2, 77, 3);
  uint64_t late = ets_stats_read(&model, 2, 77, 4);
  check(ets_stats_read(&model, 2, 77, 0) == 10 && in + early + late == 10, "stream verdicts add up to its frames");
  check(in == 6 && early == 1 && late == 3, "6 in window, 1 early, 3 late");
  check(ets_stats_read(&model, 0, 1, 16) == 1 && ets_stats_read(&model, 0, 1, 17) == 3,
        "port counts the stream kinds of the verdicts");
  check(ets_stats_kinds((uint64_t)2980 << 8, 10000, 3000, 2000) == 0x04 &&
            ets_stats_kinds((uint64_t)5000 << 8, 10000, 3000, 2000) == 0x08 &&
            ets_stats_kinds((uint64_t)100 << 8, 10000, 3000, 10000) == 0,
        "stream kinds, and a window as long as the cycle always met");
  uint64_t bins = 0;
  for (unsigned b = 0; b < 32; b++) bins += ets_stats_read(&model, 3, 77, b);
  check(bins == 10 && ets_stats_read(&model, 3, 77, 13) == 1, "ten bins counted, 20 ns early in bin 13");
  check(ets_stats_read(&model, 0, 8, 0) == 0 && ets_stats_read(&model, 0, 0, 22) == 0 &&
            ets_stats_read(&model, 2, 4096, 0) == 0 && ets_stats_read(&model, 3, 1, 32) == 0,
        "indexes and counters past a table read zero");

  // Leave unscheduled and missed frames out of the stream table
  frame = stream_frame(78, 3100, 3);
  frame.scheduled = 0;
  ets_stats_count(&model, &frame);
  frame = stream_frame(78, 3100, 3);
  frame.stream_hit = 0;
  ets_stats_count(&model, &frame);
  ets_stats_snapshot(&model);
  check(ets_stats_read(&model, 2, 78, 0) == 0 && ets_stats_read(&model, 0, 1, 0) == 12,
        "no stream verdict without a schedule or a hit");
}

static void test_limits(void) {
  printf("wrap, saturation and snapshots\n");
  ets_stats_reset(&model, 64);
  model.live.port[0][ETS_PC_BYTES] = UINT64_MAX - 10;
  ets_stats_frame frame = plain_frame(0, 0, 64);
  ets_stats_count(&model, &frame);
  model.live.hist[5][16] = UINT32_MAX - 1;
  for (int i = 0; i < 3; i++) {
    frame = stream_frame(5, 3000, 3);
    ets_stats_count(&model, &frame);
  }
  ets_stats_snapshot(&model);
  check(ets_stats_read(&model, 0, 0, 1) == 53, "64-bit counter wraps");
  check(ets_stats_read(&model, 3, 5, 16) == UINT32_MAX, "bin saturates");
  check(ets_stats_read(&model, 2, 64, 0) == 0, "a stream past a reduced build reads zero");

  // Keep an idle entry across two more snapshots, as in the aliasing case of the review
  ets_stats_reset(&model, 64);
  for (int i = 0; i < 400; i++) {
    frame = plain_frame(2, 0, 64);
    ets_stats_count(&model, &frame);
  }
  ets_stats_snapshot(&model);
  for (int i = 0; i < 600; i++) {
    frame = plain_frame(2, 0, 64);
    ets_stats_count(&model, &frame);
  }
  frame = plain_frame(4, 0, 64);
  ets_stats_count(&model, &frame);
  check(ets_stats_read(&model, 0, 2, 0) == 400, "snapshot holds the count at the flip");
  ets_stats_snapshot(&model);
  ets_stats_snapshot(&model);
  check(ets_stats_read(&model, 0, 2, 0) == 1000, "idle entry reads its current value two snapshots later");
}

// Eight ports of back-to-back frames with a snapshot taken between their updates
static void test_line_rate(void) {
  printf("snapshot under back-to-back load\n");
  ets_stats_reset(&model, 64);
  for (unsigned i = 0; i < 800; i++) {
    ets_stats_frame frame = plain_frame(i % 8, (i / 8) % 8, 64 + (i % 5));
    if (i % 17 == 0) frame.errors = 0x01;
    if (i % 8 == 1) frame.kinds = 0x01;
    ets_stats_count(&model, &frame);
    if (i == 400) ets_stats_drop(&model, 0, ETS_PC_DROP_TRIGGER, 3);
  }
  uint32_t cut[8] = {50, 51, 49, 50, 50, 52, 50, 48};
  check(ets_stats_frames_logged(&model, 0) == 100, "100 frames of port 0 logged");
  check(ets_stats_snapshot_cut(&model, cut) == 0, "cut taken");
  int frames = 1;
  int bytes = 1;
  for (unsigned p = 0; p < 8; p++) {
    uint64_t expected_bytes = 0;
    for (unsigned k = 0; k < cut[p]; k++) expected_bytes += 64 + ((8 * k + p) % 5);
    frames &= ets_stats_read(&model, 0, p, ETS_PC_FRAMES) == cut[p];
    bytes &= ets_stats_read(&model, 0, p, ETS_PC_BYTES) == expected_bytes;
  }
  check(frames && bytes, "every port's frames and bytes are its own prefix");
  check(ets_stats_read(&model, 0, 1, ETS_PC_VIOL_GATE) == 51 && ets_stats_read(&model, 0, 0, ETS_PC_DROP_TRIGGER) == 0,
        "violations of the prefix, and a drop logged after port 0's cut left out");
  check(ets_stats_read(&model, 1, 8 * 5 + 6, 0) == 6, "class counter of the prefix");

  // The next snapshot between updates takes the rest
  uint32_t rest[8];
  for (unsigned p = 0; p < 8; p++) rest[p] = ets_stats_frames_logged(&model, p);
  check(rest[7] == 52, "52 frames of port 7 left after the cut");
  check(ets_stats_snapshot_cut(&model, rest) == 0 && ets_stats_read(&model, 0, 0, ETS_PC_DROP_TRIGGER) == 3 &&
            ets_stats_read(&model, 0, 3, ETS_PC_FRAMES) == 100,
        "second cut holds every frame and the drop");
  ets_stats_snapshot(&model);
  check(ets_stats_read(&model, 0, 6, ETS_PC_FRAMES) == 100, "a whole snapshot after the cuts");
  uint32_t too_many[8] = {1, 0, 0, 0, 0, 0, 0, 0};
  check(ets_stats_snapshot_cut(&model, too_many) == -1, "a cut past the logged frames is refused");
}

int main(void) {
  test_bins();
  test_counters();
  test_limits();
  test_line_rate();
  printf("%u passed, %u failed\n", passed, failed);
  return failed ? 1 : 0;
}
