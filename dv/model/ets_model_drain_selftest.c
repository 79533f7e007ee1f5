// Self-test of the crossing drain model

#include <stdio.h>
#include <string.h>

#include "ets_model_drain.h"

static int failures;
static int checks;

static void check(int condition, const char *what) {
  checks++;
  if (!condition) {
    failures++;
    printf("FAIL %s\n", what);
  }
}

int main(void) {
  ets_drain_stall stall;
  ets_drain_port port;
  int outcome[300];
  int held = 0;
  int records = 0;
  int dropped = 0;

  // Outcome of a frame at a receive reset whose first low edge is 100
  printf("drain model: tap rule at a receive reset\n");
  check(ets_drain_at_reset(99, -1, 0, 0, 100) == ETS_DRAIN_CUT, "SFD word one edge before the reset: cut");
  check(ets_drain_at_reset(100, -1, 0, 0, 100) == ETS_DRAIN_NOT_RECEIVED, "SFD word at the reset edge");
  check(ets_drain_at_reset(-1, -1, 0, 0, 100) == ETS_DRAIN_NOT_RECEIVED, "SFD never sampled");
  check(ets_drain_at_reset(90, 97, 0, 5, 100) == ETS_DRAIN_COMPLETE, "end descriptor written at the reset edge");
  check(ets_drain_at_reset(90, 98, 0, 5, 100) == ETS_DRAIN_CUT, "end descriptor one edge after the reset");
  check(ets_drain_at_reset(90, 97, 4, 5, 100) == ETS_DRAIN_CUT, "closing bytes split over two words");
  check(ets_drain_at_reset(90, 96, 4, 5, 100) == ETS_DRAIN_COMPLETE, "split closing word, one edge earlier");
  check(ets_drain_at_reset(90, 97, 4, 4, 100) == ETS_DRAIN_COMPLETE, "closing word within the start lane");
  check(ets_drain_end_latency(0, 7) == 3 && ets_drain_end_latency(1, 2) == 4, "write latencies");

  // A stalled port at snap 64: 256 records, 8 tokens, then drops
  printf("drain model: stalled crossing\n");
  ets_drain_stall_start(&stall, 64);
  for (int i = 0; i < 300; i++) outcome[i] = ets_drain_stall_frame(&stall, 64, 0);
  for (int i = 0; i < 300; i++) {
    records += outcome[i] == 2;
    held += outcome[i] == 1;
    dropped += outcome[i] == 0;
  }
  check(records == 256 && held == 8 && dropped == 36, "snap 64: 256 records, 8 tokens, 36 drops");
  check(stall.queue_drops == 8 && stall.sfd_drops == 36 && ets_drain_stall_carried(&stall) == 44,
        "snap 64: 44 frames carried");

  // Snap 128 holds 170 records and fewer frames in the data FIFO
  ets_drain_stall_start(&stall, 128);
  records = held = dropped = 0;
  for (int i = 0; i < 200; i++) {
    int result = ets_drain_stall_frame(&stall, 64, 0);
    records += result == 2;
    held += result == 1;
    dropped += result == 0;
  }
  check(records == 170 && held == 7 && dropped == 23, "snap 128: 170 records, 7 tokens, 23 drops");

  // Cancelled starts ride in the next admitted frame's end descriptor
  ets_drain_stall_start(&stall, 64);
  for (int i = 0; i < 256; i++) (void)ets_drain_stall_frame(&stall, 64, 0);
  for (int i = 0; i < 8; i++) {
    ets_drain_stall_cancel(&stall);
    (void)ets_drain_stall_frame(&stall, 64, 0);
  }
  for (int i = 0; i < 5; i++) (void)ets_drain_stall_frame(&stall, 64, 0);
  check(stall.queue_drops == 8 && stall.sfd_drops == 13 && ets_drain_stall_carried(&stall) == 21,
        "eight cancelled starts and five drops carried with eight frames");

  // A long frame cut in the crossing behind seven complete ones
  ets_drain_stall_start(&stall, 64);
  for (int i = 0; i < 263; i++) (void)ets_drain_stall_frame(&stall, 64, 0);
  check(ets_drain_stall_frame(&stall, 1518, 1) == 1 && stall.cut == 1 && stall.queue_drops == 7 &&
            ets_drain_stall_frame(&stall, 64, 0) == 0,
        "cut frame admitted as the eighth");

  // Identity and discontinuity flags over two resets
  printf("drain model: identity and flags\n");
  ets_drain_clear(&port);
  for (int i = 0; i < 10; i++) ets_drain_frame_received(&port);
  ets_drain_record(&port, 0, 1, 1);
  for (int i = 0; i < 4; i++) ets_drain_record(&port, 0, 0, 1);
  ets_drain_record(&port, 0, 0, 1);
  ets_drain_record(&port, 3, 1, 2);
  check(ets_drain_unaccounted(&port) == 0 && port.flag_wrong == 0, "ten frames, seven records, three drops");
  ets_drain_record(&port, 0, 1, 2);
  check(port.flag_wrong == 1 && ets_drain_unaccounted(&port) == -1, "a second flag and an extra record are seen");

  // Pieces flushed by the idle check
  printf("drain model: idle check flush\n");
  {
    ets_drain_flush flush;
    ets_drain_flush_start(&flush);
    check(flush.carried == 0 && !flush.flagged, "nothing flushed");
    ets_drain_flush_piece(&flush, 1, 1, 0);
    check(flush.carried == 0 && !flush.flagged, "a whole frame is not a piece");
    ets_drain_flush_piece(&flush, 1, 0, 0);
    check(flush.reset == 1 && flush.queue == 0 && flush.carried == 1 && flush.flagged,
          "start token alone: DROP_RESET");
    ets_drain_flush_piece(&flush, 0, 1, 4);
    check(flush.reset == 1 && flush.queue == 1 && flush.carried == 6, "end descriptor alone: DROP_QUEUE and its drops");
  }

  printf("%d passed, %d failed\n", checks - failures, failures);
  return failures != 0;
}
