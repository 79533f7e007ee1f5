// Read side model self-test

#include <stdio.h>

#include "ets_model_trigger.h"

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

static ets_trig_model model;

static int outcome(uint32_t seq, uint32_t *drops) {
  uint32_t value = 0;
  int result = ets_trig_outcome(&model, seq, &value);
  if (drops) *drops = value;
  return result;
}

static void test_ring_room(void) {
  printf("ring room\n");
  check(ets_ring_free_bytes(0, 96, 11) == 64, "tail 96, position 0: 64 bytes free");
  check(ets_ring_free_bytes(0, 192, 11) >= 96, "tail 192: a 96-byte record fits");
  check(ets_ring_free_bytes(96, 192, 11) == 0, "after it nothing is free");
  check(ets_ring_free_bytes(0, 0, 11) == 2016 / 64 * 64, "empty 2 KB ring");

  uint32_t count;
  check(ets_ring_fill(0, 0, 11, 128, &count) == 1920 && count == 15, "15 records of 128 bytes fill 2 KB");
  check(ets_ring_fill(0, 0, 11, 64, &count) == 1984 && count == 31, "31 records of 64 bytes fill 2 KB");
}

static void test_window(void) {
  printf("pre- and post-trigger window\n");
  ets_trig_reset(&model);
  ets_trig_config(&model, 1, 0, 0x40, 2, 1);
  for (int i = 0; i < 7; i++) ets_trig_record(&model, 0, 3, i == 4 ? 0x40 : 0, 0, 0, 0);
  uint32_t drops;
  check(outcome(0, 0) == ETS_TRIG_DISCARDED && outcome(1, 0) == ETS_TRIG_DISCARDED, "records 1 and 2 discarded");
  check(outcome(2, &drops) == ETS_TRIG_PASSED && drops == 2, "record 3 passes with 2 drops");
  check(outcome(3, 0) == ETS_TRIG_PASSED && outcome(4, 0) == ETS_TRIG_PASSED && outcome(5, 0) == ETS_TRIG_PASSED,
        "records 4 to 6 pass");
  check(outcome(6, 0) == ETS_TRIG_DISCARDED && !ets_trig_armed(&model), "record 7 discarded, trigger stopped");

  // Arm again: the next record carries the one discarded while stopped
  ets_trig_arm(&model);
  ets_trig_record(&model, 0, 3, 0, 0, 0, 0);
  check(outcome(7, 0) == ETS_TRIG_HELD, "armed again, record 8 held");
  ets_trig_force(&model);
  check(outcome(7, &drops) == ETS_TRIG_PASSED && drops == 1, "forced trigger releases record 8 with 1 drop");
}

static void test_second_trigger(void) {
  printf("second trigger inside the post window\n");
  ets_trig_reset(&model);
  ets_trig_config(&model, 1, 1, 0x01, 2, 3);
  for (int i = 0; i < 5; i++) ets_trig_record(&model, 0, 4, 0, 0, 0, 0);
  ets_trig_record(&model, 0, 4, 0x01, 0, 0, 0);
  ets_trig_record(&model, 0, 4, 0x01, 0, 0, 0);
  for (int i = 0; i < 2; i++) ets_trig_record(&model, 0, 4, 0, 0, 0, 0);
  check(model.fired == 1 && ets_trig_armed(&model), "one firing, armed again after three post records");
  for (int i = 0; i < 5; i++) ets_trig_record(&model, 0, 4, 0, 0, 0, 0);
  ets_trig_record(&model, 0, 4, 0x01, 0, 0, 0);
  uint32_t drops;
  check(model.fired == 2, "a record after the window fires again");
  check(outcome(12, &drops) == ETS_TRIG_PASSED && drops == 3, "held record after the window carries 3 drops");
  check(outcome(11, 0) == ETS_TRIG_DISCARDED && outcome(8, 0) == ETS_TRIG_PASSED, "window edges");
}

static void test_ports(void) {
  printf("drops counted per port\n");
  ets_trig_reset(&model);
  ets_trig_config(&model, 1, 0, 0x40, 1, 0);
  for (int i = 0; i < 6; i++) ets_trig_record(&model, (unsigned)(i & 1), 3, 0, 0, 0, 0);
  ets_trig_record(&model, 1, 3, 0x40, 0, 0, 0);
  uint32_t drops;
  check(outcome(5, &drops) == ETS_TRIG_PASSED && drops == 2, "port 1 record carries its own two discards");
  ets_trig_config(&model, 0, 0, 0, 0, 0);
  ets_trig_record(&model, 0, 3, 0, 0, 0, 0);
  check(outcome(7, &drops) == ETS_TRIG_PASSED && drops == 3, "port 0 record carries its three discards");
}

static void test_free_rule(void) {
  printf("full FIFO with a step record\n");
  ets_trig_reset(&model);
  ets_trig_config(&model, 1, 0, 0, 1000, 0);
  for (int i = 0; i < 150; i++) ets_trig_record(&model, 0, 9, 0, 0, 0, 0);
  check(model.count == 107 && model.used_units == 963, "107 records of 9 units held");
  uint32_t step = ets_trig_record(&model, 0, 1, 0, 1, 0, 0);
  check(outcome(step, 0) == ETS_TRIG_HELD, "step record waits behind held records");
  for (int i = 0; i < 120; i++) ets_trig_record(&model, 0, 9, 0, 0, 0, 0);
  check(outcome(step, 0) == ETS_TRIG_PASSED, "step record passes while armed");
  ets_trig_force(&model);
  uint32_t drops;
  check(outcome(step + 14, &drops) == ETS_TRIG_PASSED && drops == 163, "first released record carries 163 drops");
  check(outcome(step + 13, 0) == ETS_TRIG_DISCARDED && outcome(step + 120, 0) == ETS_TRIG_PASSED, "window edges");
}

// Eight ports of back-to-back records
static void test_line_rate(void) {
  printf("back-to-back records on eight ports\n");
  ets_trig_reset(&model);
  ets_trig_config(&model, 1, 0, 0x40, 20, 30);
  uint32_t fire = 0;
  for (unsigned i = 0; i < 512; i++) {
    uint32_t seq = ets_trig_record(&model, i % 8, 3, i == 301 ? 0x40 : 0, 0, 0, 0);
    if (i == 301) fire = seq;
  }

  // Check the window: exactly N records ahead of the trigger record
  uint32_t first = fire - 20;
  int window = 1;
  for (uint32_t seq = 0; seq < 512; seq++) {
    int expected = seq >= first && seq <= fire + 30 ? ETS_TRIG_PASSED : ETS_TRIG_DISCARDED;
    window &= outcome(seq, 0) == expected;
  }
  check(window, "records 281 to 331 pass, the rest are discarded");

  // Check each port's first released record for that port's discards
  int carried = 1;
  for (unsigned port = 0; port < 8; port++) {
    uint32_t seq = first;
    while (seq % 8 != port) seq++;
    uint32_t drops;
    outcome(seq, &drops);
    carried &= drops == seq / 8;
  }
  check(carried, "first released record of every port carries its discards");

  // Go continuous: each port's next record carries the discards after the window
  ets_trig_config(&model, 0, 0, 0, 0, 0);
  int flushed = 1;
  for (unsigned port = 0; port < 8; port++) {
    uint32_t seq = ets_trig_record(&model, port, 3, 0, 0, 0, 0);
    uint32_t last = fire + 30;
    while (last % 8 != port) last--;
    uint32_t drops;
    flushed &= outcome(seq, &drops) == ETS_TRIG_PASSED && drops == (511 - (511 - port) % 8 - last) / 8;
  }
  check(flushed, "records after the window counted in each port's next record");
}

// Re-arm after a short window: N records are held again, whatever passed just before
static void test_rearm_hold(void) {
  printf("N records held after a re-arm\n");
  ets_trig_reset(&model);
  ets_trig_config(&model, 1, 1, 0x40, 50, 2);
  for (unsigned i = 0; i < 256; i++) ets_trig_record(&model, i % 8, 3, i == 21 ? 0x40 : 0, 0, 0, 0);
  check(model.fired == 1 && ets_trig_armed(&model), "one firing, armed again");
  check(outcome(0, 0) == ETS_TRIG_PASSED && outcome(23, 0) == ETS_TRIG_PASSED && outcome(24, 0) == ETS_TRIG_DISCARDED,
        "records 0 to 23 pass in the first window");
  check(model.count == 50 && outcome(205, 0) == ETS_TRIG_DISCARDED && outcome(206, 0) == ETS_TRIG_HELD,
        "the last 50 records are held");

  // Go continuous: the held records pass, the first of each port with its discards
  ets_trig_config(&model, 0, 0, 0, 0, 0);
  uint32_t drops;
  check(outcome(206, &drops) == ETS_TRIG_PASSED && drops == 22, "record 206 passes with 22 drops");
  check(outcome(214, &drops) == ETS_TRIG_PASSED && drops == 0, "record 214 passes with no drops");
}

// The read side stands behind a stalled ring writer from the first record on
static void test_rearm_trailing(void) {
  printf("re-arm while the read side trails\n");
  ets_trig_reset(&model);
  ets_trig_config(&model, 1, 1, 0x40, 2, 1);
  ets_trig_read_hold(&model, 1);
  for (int i = 1; i <= 10; i++) ets_trig_record(&model, 0, 4, i == 3 || i == 8 ? 0x40 : 0, 0, 0, 0);
  check(model.fired == 2 && model.count == 10, "two firings, ten records undecided");
  ets_trig_read_hold(&model, 0);
  int window = 1;
  for (uint32_t seq = 0; seq < 9; seq++)
    window &= outcome(seq, 0) == (seq == 4 ? ETS_TRIG_DISCARDED : ETS_TRIG_PASSED);
  check(window, "records 1 to 4 and 6 to 9 pass, 5 is discarded");
  uint32_t drops;
  check(outcome(5, &drops) == ETS_TRIG_PASSED && drops == 1, "record 6 carries the discard of 5");

  // Held again after the second window: the oldest of three goes, a forced fire releases two and M
  ets_trig_read_hold(&model, 1);
  ets_trig_record(&model, 0, 4, 0, 0, 0, 0);
  ets_trig_record(&model, 0, 4, 0, 0, 0, 0);
  ets_trig_force(&model);
  ets_trig_record(&model, 0, 4, 0, 0, 0, 0);
  ets_trig_read_hold(&model, 0);
  check(outcome(9, 0) == ETS_TRIG_DISCARDED, "record 10 is discarded while armed");
  check(outcome(10, &drops) == ETS_TRIG_PASSED && drops == 1 && outcome(11, 0) == ETS_TRIG_PASSED &&
            outcome(12, 0) == ETS_TRIG_PASSED,
        "the forced fire releases 11, 12 and 13");
}

static void test_arm_trailing(void) {
  printf("arm while the read side trails\n");
  ets_trig_reset(&model);
  ets_trig_config(&model, 1, 0, 0x40, 1, 0);
  ets_trig_read_hold(&model, 1);
  ets_trig_record(&model, 0, 4, 0x40, 0, 0, 0);
  ets_trig_record(&model, 0, 4, 0, 0, 0, 0);
  ets_trig_record(&model, 0, 4, 0, 0, 0, 0);
  ets_trig_arm(&model);
  ets_trig_record(&model, 0, 4, 0, 0, 0, 0);
  ets_trig_record(&model, 0, 4, 0, 0, 0, 0);
  ets_trig_force(&model);
  ets_trig_read_hold(&model, 0);
  uint32_t drops;
  check(outcome(0, 0) == ETS_TRIG_PASSED, "the trigger record passes");
  check(outcome(1, 0) == ETS_TRIG_DISCARDED && outcome(2, 0) == ETS_TRIG_DISCARDED &&
            outcome(3, 0) == ETS_TRIG_DISCARDED,
        "records written while stopped and the one older than N are discarded");
  check(outcome(4, &drops) == ETS_TRIG_PASSED && drops == 3, "record 5 passes with 3 drops");
}

// Clearing triggered mode passes every record the read side has not decided on
static void test_clear_trailing(void) {
  printf("triggered mode cleared while the read side trails\n");
  ets_trig_reset(&model);
  ets_trig_read_hold(&model, 1);
  ets_trig_record(&model, 0, 9, 0, 0, 0, 0);
  ets_trig_config(&model, 1, 1, 0x40, 1, 0);
  for (int i = 0; i < 4; i++) ets_trig_record(&model, i & 1, 4, 0, 0, 0, 0);
  ets_trig_record(&model, 0, 4, 0x40, 0, 0, 0);
  for (int i = 0; i < 3; i++) ets_trig_record(&model, i & 1, 4, 0, 0, 0, 0);
  check(model.fired == 1 && model.count == 9, "one firing, nine records undecided behind a record to pass");
  ets_trig_config(&model, 0, 0, 0, 0, 0);
  check(model.count == 9, "nothing decided while the read side stands");
  ets_trig_read_hold(&model, 0);
  int passed_all = 1;
  for (uint32_t seq = 0; seq < 9; seq++) {
    uint32_t drops;
    passed_all &= outcome(seq, &drops) == ETS_TRIG_PASSED && drops == 0;
  }
  check(passed_all, "marked and held records all pass with no drops");

  // The same sequence decided as written loses the marked and held records
  ets_trig_reset(&model);
  ets_trig_config(&model, 1, 1, 0x40, 1, 0);
  for (int i = 0; i < 4; i++) ets_trig_record(&model, i & 1, 4, 0, 0, 0, 0);
  ets_trig_record(&model, 0, 4, 0x40, 0, 0, 0);
  for (int i = 0; i < 3; i++) ets_trig_record(&model, i & 1, 4, 0, 0, 0, 0);
  ets_trig_config(&model, 0, 0, 0, 0, 0);
  uint32_t drops;
  check(outcome(0, 0) == ETS_TRIG_DISCARDED && outcome(3, 0) == ETS_TRIG_PASSED && outcome(5, 0) == ETS_TRIG_DISCARDED &&
            outcome(7, &drops) == ETS_TRIG_PASSED && drops == 1,
        "kept up, records 1, 2, 3 and 6 are discarded");
}

// Every record a trigger record: nothing is lost however far the read side trails
static void test_window_list(void) {
  printf("every record a trigger record while the read side trails\n");
  ets_trig_reset(&model);
  ets_trig_config(&model, 1, 1, 0x40, 0, 0);
  ets_trig_read_hold(&model, 1);
  for (int i = 0; i < 10; i++) ets_trig_record(&model, 0, 4, 0x40, 0, 0, 0);
  ets_trig_force(&model);
  ets_trig_read_hold(&model, 0);
  int passed_all = 1;
  for (uint32_t seq = 0; seq < 10; seq++) {
    uint32_t drops;
    passed_all &= outcome(seq, &drops) == ETS_TRIG_PASSED && drops == 0;
  }
  check(passed_all && model.fired == 11 && ets_trig_armed(&model), "ten records pass, eleven firings, armed");
}

int main(void) {
  test_ring_room();
  test_window();
  test_second_trigger();
  test_ports();
  test_free_rule();
  test_line_rate();
  test_rearm_hold();
  test_rearm_trailing();
  test_arm_trailing();
  test_clear_trailing();
  test_window_list();
  printf("%u passed, %u failed\n", passed, failed);
  return failed ? 1 : 0;
}
