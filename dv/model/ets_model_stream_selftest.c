// Stream table and cross-tap model self-test

#include <stdio.h>
#include <string.h>

#include "ets_model_stream.h"
#include "ets_model_xtap.h"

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

static uint64_t random_state = 0x5eed0002u;

static uint64_t next_random(void) {
  uint64_t z = (random_state += 0x9e3779b97f4a7c15ull);
  z = (z ^ (z >> 30)) * 0xbf58476d1ce4e5b9ull;
  z = (z ^ (z >> 27)) * 0x94d049bb133111ebull;
  return z ^ (z >> 31);
}

// The model has no schedule of its own here, so these stand in for the testbench's
static ets_schedule test_schedule;
static ets_check_cfg test_cfg;
const ets_schedule *ets_dpi_port_schedule(int port) {
  (void)port;
  return &test_schedule;
}
const ets_check_cfg *ets_dpi_port_check_cfg(int port) {
  (void)port;
  return &test_cfg;
}

// Frame builder
typedef struct {
  uint8_t bytes[1600];
  uint32_t length;
} test_frame;

static void put(test_frame *frame, const uint8_t *data, uint32_t count) {
  memcpy(frame->bytes + frame->length, data, count);
  frame->length += count;
}

static void put16(test_frame *frame, unsigned value) {
  uint8_t data[2] = {(uint8_t)(value >> 8), (uint8_t)value};
  put(frame, data, 2);
}

static const uint8_t dmac[6] = {0x02, 0x11, 0x22, 0x33, 0x44, 0x55};
static const uint8_t smac[6] = {0x02, 0x00, 0x00, 0x00, 0x00, 0x07};

static void start_frame(test_frame *frame, unsigned tags, unsigned pcp, unsigned vid) {
  frame->length = 0;
  put(frame, dmac, 6);
  put(frame, smac, 6);
  if (tags >= 1) {
    put16(frame, tags == 2 ? 0x88A8u : 0x8100u);
    put16(frame, (pcp << 13) | vid);
  }
  if (tags == 2) {
    put16(frame, 0x8100u);
    put16(frame, (1u << 13) | 77u);
  }
}

static void add_ipv4(test_frame *frame, unsigned protocol, unsigned fragment, unsigned ihl) {
  uint8_t header[20] = {0};
  header[0] = (uint8_t)(0x40u | ihl);
  header[6] = (uint8_t)(fragment >> 8);
  header[7] = (uint8_t)fragment;
  header[9] = (uint8_t)protocol;
  const uint8_t source[4] = {10, 0, 3, 1};
  const uint8_t destination[4] = {10, 1, 0, 99};
  memcpy(header + 12, source, 4);
  memcpy(header + 16, destination, 4);
  put16(frame, 0x0800u);
  put(frame, header, 20);
  for (unsigned i = 5; i < ihl; i++) {
    uint8_t option[4] = {1, 1, 1, 1};
    put(frame, option, 4);
  }
  put16(frame, 4321);
  put16(frame, 319);
}

static void finish_frame(test_frame *frame, uint32_t length) {
  while (frame->length < length - 4) {
    frame->bytes[frame->length] = (uint8_t)(frame->length * 7u);
    frame->length++;
  }
  uint32_t fcs = ets_crc32(frame->bytes, frame->length);
  for (int i = 0; i < 4; i++) frame->bytes[frame->length++] = (uint8_t)(fcs >> (8 * i));
}

static void test_parse(void) {
  printf("stream keys from the parser's fields\n");
  test_frame frame;
  ets_frame_info info;

  // Check the L2 key of an untagged frame
  start_frame(&frame, 0, 0, 0);
  put16(&frame, 0x88B5u);
  finish_frame(&frame, 64);
  ets_frame_parse(frame.bytes, frame.length, 5, 0, 3, &info);
  check(info.key.kind == ETS_KEY_L2 && info.key.port == 5, "L2 kind and port");
  check(ets_key_get_bits(&info.key, 55, 8) == 0x02 && ets_key_get_bits(&info.key, 15, 8) == 0x55,
        "destination MAC with its first byte on top");
  check(ets_key_get_bits(&info.key, 3, 12) == 0 && ets_key_get_bits(&info.key, 0, 3) == 3,
        "untagged frame: VID 0 and the default PCP");
  check(ets_key_get_bits(&info.key, 63, 233) == 0, "L2 key clear above bit 62");
  check(info.tags == 0 && info.sig_length == 64, "untagged length");

  // Check PCP and VID from the outer of two tags
  start_frame(&frame, 2, 5, 1234);
  put16(&frame, 0x88B5u);
  finish_frame(&frame, 72);
  ets_frame_parse(frame.bytes, frame.length, 1, 0, 0, &info);
  check(info.tags == 2 && ets_key_get_bits(&info.key, 3, 12) == 1234 && ets_key_get_bits(&info.key, 0, 3) == 5,
        "two tags: outer VID and PCP");
  check(info.sig_length == 64, "untagged length of a double-tagged frame");

  // Check the five-tuple of IPv4 UDP
  start_frame(&frame, 1, 2, 100);
  add_ipv4(&frame, 17, 0, 5);
  finish_frame(&frame, 80);
  ets_frame_parse(frame.bytes, frame.length, 2, 1, 0, &info);
  check(info.key.kind == ETS_KEY_IPV4, "IPv4 kind");
  check(ets_key_get_bits(&info.key, 168, 32) == 0x0A000301u && ets_key_get_bits(&info.key, 200, 64) == 0,
        "IPv4 source in the low 32 bits of its field");
  check(ets_key_get_bits(&info.key, 40, 32) == 0x0A010063u, "IPv4 destination");
  check(ets_key_get_bits(&info.key, 32, 8) == 17 && ets_key_get_bits(&info.key, 16, 16) == 4321 &&
            ets_key_get_bits(&info.key, 0, 16) == 319,
        "protocol and ports");

  // Check that a fragment and an unknown protocol take no ports
  start_frame(&frame, 0, 0, 0);
  add_ipv4(&frame, 17, 0x2000u, 5);
  finish_frame(&frame, 64);
  ets_frame_parse(frame.bytes, frame.length, 2, 1, 0, &info);
  check(info.key.kind == ETS_KEY_IPV4 && ets_key_get_bits(&info.key, 0, 32) == 0, "fragment: no ports");
  start_frame(&frame, 0, 0, 0);
  add_ipv4(&frame, 50, 0, 5);
  finish_frame(&frame, 64);
  ets_frame_parse(frame.bytes, frame.length, 2, 1, 0, &info);
  check(ets_key_get_bits(&info.key, 0, 32) == 0 && ets_key_get_bits(&info.key, 32, 8) == 50,
        "protocol 50: no ports");

  // Check ports after IPv4 options
  start_frame(&frame, 0, 0, 0);
  add_ipv4(&frame, 6, 0, 7);
  finish_frame(&frame, 80);
  ets_frame_parse(frame.bytes, frame.length, 2, 1, 0, &info);
  check(ets_key_get_bits(&info.key, 16, 16) == 4321, "ports after 8 bytes of options");

  // Check that a bad IHL and a non-IP frame have no key in IP mode
  start_frame(&frame, 0, 0, 0);
  add_ipv4(&frame, 17, 0, 4);
  finish_frame(&frame, 64);
  ets_frame_parse(frame.bytes, frame.length, 2, 1, 0, &info);
  check(info.key.kind == ETS_KEY_NONE, "IHL 4: no key");
  start_frame(&frame, 0, 0, 0);
  put16(&frame, 0x88F7u);
  finish_frame(&frame, 64);
  ets_frame_parse(frame.bytes, frame.length, 2, 1, 0, &info);
  check(info.key.kind == ETS_KEY_NONE, "PTP over Ethernet: no IP key");

  // Check IPv6 TCP with full addresses
  start_frame(&frame, 0, 0, 0);
  put16(&frame, 0x86DDu);
  {
    uint8_t header[40] = {0x60};
    header[6] = 6;
    header[7] = 64;
    for (int i = 0; i < 16; i++) {
      header[8 + i] = (uint8_t)(0xA0 + i);
      header[24 + i] = (uint8_t)(0xC0 + i);
    }
    put(&frame, header, 40);
    put16(&frame, 1000);
    put16(&frame, 2000);
  }
  finish_frame(&frame, 96);
  ets_frame_parse(frame.bytes, frame.length, 7, 1, 0, &info);
  check(info.key.kind == ETS_KEY_IPV6 && info.key.port == 7, "IPv6 kind");
  check(ets_key_get_bits(&info.key, 288, 8) == 0xA0 && ets_key_get_bits(&info.key, 168, 8) == 0xAF &&
            ets_key_get_bits(&info.key, 160, 8) == 0xC0 && ets_key_get_bits(&info.key, 40, 8) == 0xCF,
        "IPv6 addresses with their first byte on top");
  check(ets_key_get_bits(&info.key, 16, 16) == 1000 && ets_key_get_bits(&info.key, 0, 16) == 2000, "IPv6 ports");
  check(ets_key_word(&info.key, 9) == (uint32_t)ets_key_get_bits(&info.key, 288, 8), "top key word is 8 bits");

  // Check that a frame ending after the source port has both ports zero
  frame.length = 52;
  finish_frame(&frame, 56);
  ets_frame_parse(frame.bytes, frame.length, 7, 1, 0, &info);
  check(info.key.kind == ETS_KEY_IPV6 && ets_key_get_bits(&info.key, 0, 32) == 0,
        "IPv6 frame ending after the source port: both ports zero");

  // Check that retagging keeps the signature and untagged length
  {
    test_frame tagged, plain;
    ets_frame_info a, b;
    start_frame(&plain, 0, 0, 0);
    add_ipv4(&plain, 17, 0, 5);
    finish_frame(&plain, 100);
    start_frame(&tagged, 1, 6, 300);
    memcpy(tagged.bytes + tagged.length, plain.bytes + 12, plain.length - 16);
    tagged.length += plain.length - 16;
    finish_frame(&tagged, 104);
    ets_frame_parse(plain.bytes, plain.length, 0, 0, 0, &a);
    ets_frame_parse(tagged.bytes, tagged.length, 1, 0, 0, &b);
    check(a.signature == b.signature && a.sig_length == b.sig_length && a.signature != 0,
          "retagged copy has the same signature and untagged length");
    check(a.signature == ets_crc32(plain.bytes + 12, plain.length - 16), "signature is the CRC of the body");
  }
}

// Early or late by the shorter way round the cycle, in 1/256 ns
static uint32_t window_kinds_by_walk(uint64_t r, uint64_t cycle, uint64_t offset, uint64_t length) {
  if (length >= cycle) return 0;
  uint64_t start = offset % cycle;
  uint64_t after_end = 0;
  uint64_t before_start = 0;
  uint64_t at = r;
  while (at != start) {
    at = at == 0 ? cycle - 1 : at - 1;
    after_end++;
  }
  if (after_end < length) return 0;
  after_end -= length;
  at = r;
  while (at != start) {
    at = at + 1 == cycle ? 0 : at + 1;
    before_start++;
  }
  if (before_start == 0) before_start = cycle;
  return after_end < before_start ? ETS_KIND_STREAM_LATE : ETS_KIND_STREAM_EARLY;
}

static void test_window(void) {
  printf("stream window verdicts\n");

  // Compare with a walk around a small cycle for every remainder
  int agree = 1;
  for (uint32_t cycle = 1; cycle <= 6 && agree; cycle++)
    for (uint32_t offset = 0; offset <= 2 * cycle && agree; offset++)
      for (uint32_t length = 0; length <= cycle + 1 && agree; length++)
        for (uint64_t r = 0; r < 256u * cycle && agree; r += 17)
          agree = ets_stream_kinds(r, cycle, offset, length) ==
                  window_kinds_by_walk(r, 256u * cycle, 256u * offset, 256u * length);
  check(agree, "every remainder of cycles up to 6 ns against a walk round the cycle");

  // Check the edges one byte time (204.8 units) away at 10 Gb/s
  uint32_t cycle = 1000;
  uint64_t start = 300u * 256u;
  uint64_t end = 500u * 256u;
  check(ets_stream_kinds(start, cycle, 300, 200) == 0, "first bit exactly on the window start");
  check(ets_stream_kinds(start - 205, cycle, 300, 200) == ETS_KIND_STREAM_EARLY, "one byte time early");
  check(ets_stream_kinds(end - 1, cycle, 300, 200) == 0, "last unit inside the window");
  check(ets_stream_kinds(end, cycle, 300, 200) == ETS_KIND_STREAM_LATE, "exactly on the window end is late");
  check(ets_stream_kinds(end + 204, cycle, 300, 200) == ETS_KIND_STREAM_LATE, "one byte time late");

  // Split the gap at its middle: d = 600 ns is the tie and goes early
  check(ets_stream_kinds((300u + 599u) * 256u, cycle, 300, 200) == ETS_KIND_STREAM_LATE, "just before the middle");
  check(ets_stream_kinds((300u + 600u) % 1000u * 256u, cycle, 300, 200) == ETS_KIND_STREAM_EARLY,
        "the middle of the gap is early");

  // Check a window that wraps the cycle end
  check(ets_stream_kinds(50u * 256u, cycle, 900, 200) == 0, "wrapped window, inside after the cycle start");
  check(ets_stream_kinds(950u * 256u, cycle, 900, 200) == 0, "wrapped window, inside before the cycle end");
  check(ets_stream_kinds(100u * 256u, cycle, 900, 200) == ETS_KIND_STREAM_LATE, "wrapped window, late at its end");
  check(ets_stream_kinds(900u * 256u - 1u, cycle, 900, 200) == ETS_KIND_STREAM_EARLY, "wrapped window, early");
  check(ets_stream_kinds(123, cycle, 2900, 200) == ets_stream_kinds(123, cycle, 900, 200),
        "offset taken modulo the cycle");
  check(ets_stream_kinds(777u * 256u, cycle, 0, 1000) == 0 && ets_stream_kinds(1, cycle, 5, 4000) == 0,
        "length of a cycle or more is always in window");

  // Compare with the verdict path of the base model on random frames
  {
    uint8_t gates[2] = {0xFF, 0xFF};
    uint32_t intervals[2] = {600, 400};
    ets_schedule sched;
    memset(&sched, 0, sizeof(sched));
    sched.oper_valid = 1;
    sched.oper_base.sec = 3;
    int same = 1;
    for (int i = 0; i < 2000 && same; i++) {
      uint32_t c = 1 + (uint32_t)(next_random() % 100000u);
      intervals[0] = c / 2;
      intervals[1] = c - c / 2;
      ets_gcl_load(&sched.oper, gates, intervals, 2, c);
      ets_check_cfg cfg;
      memset(&cfg, 0, sizeof(cfg));
      cfg.byte_time = 0xCCCD;
      cfg.stream_hit = 1;
      cfg.stream_offset_ns = (uint32_t)(next_random() % (3u * c));
      cfg.stream_length_ns = (uint32_t)(next_random() % (c + 2u));
      ets_frame_desc frame;
      frame.t_sfd.sec = 3 + next_random() % 1000u;
      frame.t_sfd.ns = (uint32_t)(next_random() % 1000000000u);
      frame.t_sfd.frac = (uint32_t)(next_random() & 0xffffu);
      frame.length = 64;
      frame.tclass = 0;
      ets_verdict verdict;
      ets_check_frame(&sched, &cfg, &frame, &verdict);
      uint32_t mine = ets_stream_kinds(verdict.first.remainder, c, cfg.stream_offset_ns, cfg.stream_length_ns);
      same = (verdict.kinds & (ETS_KIND_STREAM_EARLY | ETS_KIND_STREAM_LATE)) == mine;
    }
    check(same, "2,000 random frames agree with the base model's stream verdict");
  }
}

static ets_stream_key random_key(unsigned port) {
  ets_stream_key key;
  memset(&key, 0, sizeof(key));
  key.port = port;
  key.kind = 1 + (unsigned)(next_random() % 3u);
  for (unsigned i = 0; i < ETS_KEY_DATA_BYTES; i++) key.data[i] = (uint8_t)next_random();
  key.data[ETS_KEY_DATA_BYTES - 1] = 0;
  return key;
}

static ets_stream_table table;

static void test_table(void) {
  printf("stream table by key\n");
  ets_stream_reset(&table);
  ets_stream_key key = random_key(3);
  ets_stream_match match;
  ets_u128 us = (ets_u128)1000 << 16;

  check(ets_stream_insert(&table, &key, 42, 100, 50, 4, 10 * us, 11 * us) == ETS_STATUS_OK, "insert");
  check(ets_stream_insert(&table, &key, 43, 0, 0, 0, 20 * us, 21 * us) == ETS_STATUS_DUPLICATE, "duplicate key");
  ets_stream_lookup(&table, &key, 5 * us, 6 * us, &match);
  check(!match.hit && !match.either, "before the insert: no hit");
  ets_stream_lookup(&table, &key, 9 * us, 10 * us - 1, &match);
  check(!match.hit && !match.either, "a frame that ends before the command: no hit");
  ets_stream_lookup(&table, &key, 9 * us, 10 * us, &match);
  check(match.hit && match.either && !match.other_hit && match.id == 42, "a frame that ends at the command: either");
  ets_stream_lookup(&table, &key, 11 * us, 11 * us + 50, &match);
  check(match.either, "a frame stamped as the command finishes: either");
  ets_stream_lookup(&table, &key, 11 * us + 1, 11 * us + 50, &match);
  check(match.hit && !match.either, "a frame stamped after the command finished: hit");
  ets_stream_lookup(&table, &key, 12 * us, 13 * us, &match);
  check(match.hit && !match.either && match.id == 42 && match.offset_ns == 100 && match.length_ns == 50,
        "after the insert: hit with its window");

  // Check that another port's copy of the key is a different stream
  ets_stream_key other = key;
  other.port = 4;
  ets_stream_lookup(&table, &other, 12 * us, 13 * us, &match);
  check(!match.hit, "the receive port is part of the key");
  check(ets_stream_delete(&table, &other, 13 * us, 14 * us) == ETS_STATUS_NOT_FOUND, "delete of an absent key");
  check(ets_stream_insert(&table, &other, 42, 700, 50, 4, 13 * us, 14 * us) == ETS_STATUS_DUPLICATE,
        "an id already in the table");
  check(ets_stream_insert(&table, &other, 43, 700, 50, 4, 13 * us, 14 * us) == ETS_STATUS_OK,
        "same stream on a second port with an id and window of its own");

  check(ets_stream_delete(&table, &key, 30 * us, 31 * us) == ETS_STATUS_OK, "delete");
  ets_stream_lookup(&table, &key, 30 * us + 1, 30 * us + 100, &match);
  check(match.either && !match.hit && match.other_hit && match.other_id == 42, "during the delete: either");
  ets_stream_lookup(&table, &key, 32 * us, 33 * us, &match);
  check(!match.hit && !match.either, "after the delete: no hit");
  check(ets_stream_delete(&table, &key, 40 * us, 41 * us) == ETS_STATUS_NOT_FOUND, "second delete not found");
  check(ets_stream_insert(&table, &key, 9, 1, 2, 0, 50 * us, 51 * us) == ETS_STATUS_OK, "insert after delete");

  // Check that a key with no kind never hits
  ets_stream_key none;
  memset(&none, 0, sizeof(none));
  ets_stream_insert(&table, &none, 1, 0, 0, 0, 0, 0);
  ets_stream_lookup(&table, &none, 100 * us, 101 * us, &match);
  check(!match.hit, "a frame without a key never hits");

  // Fill 4,096 streams and find each
  ets_stream_reset(&table);
  static ets_stream_key keys[4096];
  int all_ok = 1;
  for (unsigned i = 0; i < 4096; i++) {
    keys[i] = random_key(i & 7u);
    all_ok &= ets_stream_insert(&table, &keys[i], i, i, 10, 0, 0, 0) == ETS_STATUS_OK;
  }
  check(all_ok && table.present == 4096, "4,096 inserts");
  int all_found = 1;
  for (unsigned i = 0; i < 4096; i++) {
    ets_stream_lookup(&table, &keys[i], us, 2 * us, &match);
    all_found &= match.hit && match.id == i;
  }
  check(all_found, "every stream found with its id");
}

static ets_xtap_model model;

static void test_xtap(void) {
  printf("cross-tap matching\n");
  ets_u128 ns = (ets_u128)1 << 16;
  ets_xtap_pair pair = {1, 0, 1, 1000, 5000, 20000};
  ets_xtap_result result;
  ets_xtap_reset(&model);
  ets_xtap_set_pair(&model, 0, &pair);

  // Forward three frames inside the window, one early and one late
  ets_xtap_frame(&model, 0, 1000 * ns, 0xA1, 64, 0, &result);
  check(!result.matched && !result.kinds, "a source frame has no verdict");
  ets_xtap_frame(&model, 0, 1100 * ns, 0xA2, 64, 0, &result);
  ets_xtap_frame(&model, 0, 1200 * ns, 0xA3, 64, 0, &result);
  ets_xtap_frame(&model, 0, 1300 * ns, 0xA4, 64, 0, &result);
  ets_xtap_frame(&model, 1, 4000 * ns + 5, 0xA1, 64, 0, &result);
  check(result.matched && !result.kinds && result.latency_ns == 3000, "match inside the window");
  ets_xtap_frame(&model, 1, 4100 * ns, 0xA2, 68, 0, &result);
  check(!result.matched, "the untagged length must match as well");
  ets_xtap_frame(&model, 1, 1200 * ns + 999 * ns, 0xA3, 64, 0, &result);
  check(result.matched && result.kinds == ETS_KIND_XTAP_LATENCY && result.latency_ns == 999, "one ns early");
  ets_xtap_frame(&model, 1, 6300 * ns + 1, 0xA4, 64, 0, &result);
  check(result.matched && result.kinds == ETS_KIND_XTAP_LATENCY && result.latency_ns == 5000,
        "a fraction past the maximum is late");

  // Match the oldest of two entries with the same signature
  ets_xtap_frame(&model, 0, 10000 * ns, 0xB0, 64, 0, &result);
  ets_xtap_frame(&model, 0, 11000 * ns, 0xB0, 64, 0, &result);
  ets_xtap_frame(&model, 1, 13000 * ns, 0xB0, 64, 0, &result);
  check(result.matched && result.latency_ns == 3000, "the oldest pending entry is matched");

  // Expire 0xA2 once the sink's time passes 1,100 + 20,000 ns
  check(model.expired == 0, "nothing expired yet");
  ets_xtap_frame(&model, 1, 21100 * ns, 0xFF, 64, 0, &result);
  check(model.expired == 0, "exactly at the timeout: not expired");
  ets_xtap_frame(&model, 1, 21100 * ns + 1, 0xFF, 64, 0, &result);
  check(model.expired == 1, "just past the timeout: expired");
  check(ets_xtap_timeout_seen(&model, 0, 1100 * ns, 0) == 0, "timeout record for the expired entry");
  check(ets_xtap_timeout_seen(&model, 0, 1100 * ns, 0) == -2, "the same timeout twice");
  check(ets_xtap_timeout_seen(&model, 0, 1000 * ns, 0) == -1, "timeout record for a matched entry is false");
  check(ets_xtap_timeout_seen(&model, 0, 777 * ns, 0) == 1 &&
            ets_xtap_timeout_seen(&model, 0, 1300 * ns, 1) == 1, "timeout record for an unknown frame");

  // Report a timeout ahead of the model, then see the entry expire
  ets_xtap_frame(&model, 1, 28000 * ns, 0xFE, 64, 0, &result);
  check(ets_xtap_timeout_seen(&model, 0, 11000 * ns, 0) == 0, "timeout reported while the model still holds it");
  check(ets_xtap_finish(&model) == 0, "every expired entry reported");
  ets_xtap_frame(&model, 0, 40000 * ns, 0xC0, 64, 0, &result);
  check(ets_xtap_finish(&model) == 1, "an entry left at the end is a missing timeout");

  // A port that is the sink of one pair and the source of another
  ets_xtap_reset(&model);
  ets_xtap_pair first = {1, 2, 3, 0, 100000, 1000000};
  ets_xtap_pair second = {1, 3, 4, 0, 100000, 1000000};
  ets_xtap_set_pair(&model, 0, &first);
  ets_xtap_set_pair(&model, 1, &second);
  ets_xtap_frame(&model, 2, 100 * ns, 0xD0, 64, 0, &result);
  ets_xtap_frame(&model, 3, 200 * ns, 0xD0, 64, 0, &result);
  check(result.matched && result.latency_ns == 100, "first hop");
  ets_xtap_frame(&model, 4, 450 * ns, 0xD0, 64, 0, &result);
  check(result.matched && result.latency_ns == 250, "second hop from the first hop's sink copy");

  // A source record that took the verdict because its sink copy came first
  ets_xtap_reset(&model);
  ets_xtap_pair window = {1, 0, 1, 1000, 2000, 50000};
  ets_xtap_set_pair(&model, 0, &window);
  ets_xtap_frame(&model, 0, 100 * ns, 0xE0, 64, 1, &result);
  check(result.kinds == ETS_KIND_XTAP_LATENCY, "a claimed latency kind is accepted on the source record");
  ets_xtap_frame(&model, 1, 5000 * ns, 0xE0, 64, 0, &result);
  check(result.matched && !result.kinds && !result.bad_claim, "the late match confirms the claim");
  ets_xtap_frame(&model, 0, 6000 * ns, 0xE1, 64, 1, &result);
  ets_xtap_frame(&model, 1, 7500 * ns, 0xE1, 64, 0, &result);
  check(result.bad_claim, "a claim on a match inside the window is wrong");
  ets_xtap_frame(&model, 0, 8000 * ns, 0xE2, 64, 1, &result);
  check(ets_xtap_finish(&model) == 2, "an unconfirmed claim is a problem, and so is its missing timeout");

  // Sink B just under the timeout matches after C's start token (CR-12)
  ets_xtap_reset(&model);
  ets_xtap_pair review = {1, 0, 1, 0, 500, 1000};
  ets_xtap_set_pair(&model, 0, &review);
  ets_xtap_frame(&model, 0, 0, 0x12, 64, 0, &result);
  ets_xtap_frame(&model, 1, 990 * ns, 0x12, 64, 0, &result);
  check(result.matched && result.kinds == ETS_KIND_XTAP_LATENCY && result.latency_ns == 990,
        "sink B 990 ns after A matches late");
  ets_xtap_frame(&model, 1, 1057 * ns, 0x13, 64, 0, &result);
  check(!result.matched && model.expired == 0, "sink C past the timeout finds nothing due");

  // An errored sink frame moves the expiry time
  ets_xtap_frame(&model, 0, 2000 * ns, 0x14, 64, 0, &result);
  ets_xtap_sink_time(&model, 1, 3000 * ns + 1);
  check(model.expired == 1, "an errored sink frame makes the entry due");

  // The oldest equal entry that the sink frame's own timestamp makes due keeps the frame
  ets_xtap_frame(&model, 0, 4000 * ns, 0x15, 64, 0, &result);
  ets_xtap_frame(&model, 0, 4600 * ns, 0x15, 64, 0, &result);
  ets_xtap_frame(&model, 1, 5100 * ns, 0x15, 64, 0, &result);
  check(!result.matched && model.expired == 2, "oldest equal entry due at the lookup: no match");
  check(ets_xtap_finish(&model) == 3 && model.expired == 3, "both entries of that key time out unreported");

  // A pair with equal ports is inactive
  ets_xtap_reset(&model);
  ets_xtap_pair loop = {1, 2, 2, 0, 10, 100};
  ets_xtap_set_pair(&model, 0, &loop);
  ets_xtap_frame(&model, 2, 100 * ns, 0xF0, 64, 0, &result);
  ets_xtap_frame(&model, 2, 200 * ns, 0xF0, 64, 0, &result);
  check(!result.matched && ets_xtap_finish(&model) == 0, "a pair whose ports are equal stays inactive");
}

static ets_stream_key l2_key(unsigned port) {
  ets_stream_key key;
  memset(&key, 0, sizeof(key));
  key.kind = ETS_KEY_L2;
  key.port = port;
  return key;
}

static void test_placement(void) {
  printf("stream table placement by the hash\n");
  ets_stream_key key = l2_key(0);
  ets_stream_match match;

  // Check the hash is linear in the key, as the solver needs
  {
    ets_stream_key a = random_key(1), b = random_key(2), sum = a;
    sum.kind = a.kind ^ b.kind;
    sum.port = a.port ^ b.port;
    for (unsigned i = 0; i < ETS_KEY_DATA_BYTES; i++) sum.data[i] = a.data[i] ^ b.data[i];
    int linear = 1;
    for (unsigned way = 0; way < 2; way++)
      linear &= ets_stream_bucket(&sum, way) == (ets_stream_bucket(&a, way) ^ ets_stream_bucket(&b, way));
    check(linear, "bucket of a sum of keys is the sum of their buckets");
    check(ets_stream_bucket(&a, 0) != ets_stream_bucket(&a, 1) || ets_stream_bucket(&b, 0) != ets_stream_bucket(&b, 1),
          "the two ways hash differently");
  }

  // Check that solved keys land in their buckets and differ
  int solved = 1;
  ets_stream_key same[9];
  for (unsigned i = 0; i < 9; i++) {
    same[i] = l2_key(0);
    solved &= ets_stream_solve_l2(&same[i], 100, 200, i + 1) == 0;
  }
  check(solved && !ets_key_equal(&same[0], &same[1]) && !ets_key_equal(&same[7], &same[8]),
        "nine distinct keys in buckets 100 and 200");

  // Fill both buckets, then refuse a ninth key that no occupant can make room for
  ets_stream_reset(&table);
  int all_ok = 1;
  for (unsigned i = 0; i < 8; i++) all_ok &= ets_stream_insert(&table, &same[i], i, 0, 10, 0, 0, 0) == ETS_STATUS_OK;
  check(all_ok, "eight keys fill the two buckets");
  check(ets_stream_insert(&table, &same[8], 8, 0, 10, 0, 0, 0) == ETS_STATUS_TABLE_FULL && table.present == 8,
        "the ninth key is refused with TABLE_FULL and the table is unchanged");
  ets_stream_lookup(&table, &same[8], 1, 2, &match);
  check(!match.hit, "the refused key does not hit");
  check(ets_stream_delete(&table, &same[3], 5, 6) == ETS_STATUS_OK &&
            ets_stream_insert(&table, &same[8], 8, 0, 10, 0, 10, 11) == ETS_STATUS_OK,
        "a delete makes room for it");

  // Move the first occupant to its free other bucket to make room
  ets_stream_reset(&table);
  ets_stream_key first[4], second[4];
  for (unsigned i = 0; i < 4; i++) {
    first[i] = l2_key(1);
    second[i] = l2_key(1);
    ets_stream_solve_l2(&first[i], 300, 400, 10 + i);
    ets_stream_solve_l2(&second[i], 300, 500, 20 + i);
    ets_stream_insert(&table, &first[i], 10 + i, 0, 10, 0, 0, 0);
  }
  for (unsigned i = 0; i < 4; i++) ets_stream_insert(&table, &second[i], 20 + i, 0, 10, 0, 0, 0);
  check(table.entries[0].way == 0 && table.entries[4].way == 1, "first keys in way 0, second keys in way 1");
  key = l2_key(1);
  ets_stream_solve_l2(&key, 300, 500, 99);
  check(ets_stream_insert(&table, &key, 30, 0, 10, 0, 0, 0) == ETS_STATUS_OK && table.moves == 1 &&
            table.entries[0].way == 1 && table.entries[8].way == 0,
        "a full pair of buckets moves slot 0's occupant to its other bucket");
  ets_stream_lookup(&table, &first[0], 1, 2, &match);
  check(match.hit && match.id == 10, "the moved stream still hits");

  // Fill 4,096 random L2 keys over the eight ports, as the design review did
  ets_stream_reset(&table);
  unsigned refused = 0;
  for (unsigned i = 0; i < 4096; i++) {
    ets_stream_key random = l2_key(i & 7u);
    ets_key_set_bits(&random, 0, 63, next_random());
    refused += ets_stream_insert(&table, &random, i, 0, 10, 0, 0, 0) != ETS_STATUS_OK;
  }
  printf("  4,096 random L2 keys: %u refused, %u moves\n", refused, table.moves);
  check(table.present + refused == 4096, "every random insert placed or refused");
}

int main(void) {
  test_parse();
  test_window();
  test_table();
  test_placement();
  test_xtap();
  printf("%u passed, %u failed\n", passed, failed);
  return failed ? 1 : 0;
}
