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

  // Key items by frame kind
  printf("drain model: key_late by frame kind\n");
  {
    uint8_t frame[64];
    memset(frame, 0, sizeof(frame));
    frame[12] = 0x08;
    frame[13] = 0x00;
    frame[14] = 0x45;
    check(ets_drain_key_late(frame, 64, 0), "untagged IPv4: key_late");
    check(!ets_drain_key_late(frame, 15, 0) && !ets_drain_key_late(frame, 16, 4) && ets_drain_key_late(frame, 16, 0),
          "untagged IPv4 ending with word 1: key_late only with /T/ in the next word");
    check(!ets_drain_key_late(frame, 13, 0), "no class: no key item");
    frame[14] = 0x44;
    check(!ets_drain_key_late(frame, 64, 0), "IPv4 with IHL 4: no key item");
    frame[14] = 0x60;
    check(!ets_drain_key_late(frame, 64, 0), "IPv4 EtherType with version 6: no key item");
    frame[12] = 0x86;
    frame[13] = 0xDD;
    check(ets_drain_key_late(frame, 64, 0), "untagged IPv6: key_late");
    frame[12] = 0x88;
    frame[13] = 0xF7;
    check(!ets_drain_key_late(frame, 64, 0), "untagged PTP: no key item");
    frame[12] = 0x08;
    frame[13] = 0x06;
    check(!ets_drain_key_late(frame, 64, 0), "untagged ARP: no key item");
    frame[12] = 0x81;
    frame[13] = 0x00;
    check(ets_drain_key_late(frame, 64, 0) && ets_drain_key_late(frame, 17, 3), "tagged: key_late");
    check(!ets_drain_key_late(frame, 15, 0), "tagged without a class: no key item");
  }

  // A stalled port at snap 64: 256 records, then frames in the crossing, then drops
  printf("drain model: stalled crossing\n");
  ets_drain_stall_start(&stall, 64);
  check(ets_drain_stall_fits(&stall, 64, 1) == 4 && ets_drain_stall_fits(&stall, 64, 0) == 7, "fits: 4 keyed, 7 not");
  for (int i = 0; i < 300; i++) outcome[i] = ets_drain_stall_frame(&stall, 64, 0, 1, 0);
  for (int i = 0; i < 300; i++) {
    records += outcome[i] == 2;
    held += outcome[i] == 1;
    dropped += outcome[i] == 0;
  }
  check(records == 256 && held == 4 && dropped == 40, "snap 64, key_late: 256 records, 4 tokens, 40 drops");
  check(stall.queue_drops == 4 && stall.sfd_drops == 40 && ets_drain_stall_carried(&stall) == 44,
        "snap 64, key_late: 44 frames carried");

  // Without key items the crossing keeps one entry free
  ets_drain_stall_start(&stall, 64);
  records = held = dropped = 0;
  for (int i = 0; i < 300; i++) {
    int result = ets_drain_stall_frame(&stall, 64, 0, 0, 0);
    records += result == 2;
    held += result == 1;
    dropped += result == 0;
  }
  check(records == 256 && held == 7 && dropped == 37, "snap 64, no key item: 256 records, 7 tokens, 37 drops");

  // Frames without key items behind keyed ones take the single entries left
  ets_drain_stall_start(&stall, 64);
  for (int i = 0; i < 256 + 3; i++) (void)ets_drain_stall_frame(&stall, 64, 0, 1, 0);
  check(ets_drain_stall_fits(&stall, 64, 0) == 1 && ets_drain_stall_frame(&stall, 64, 0, 0, 0) == 1 &&
            ets_drain_stall_frame(&stall, 64, 0, 0, 0) == 0,
        "three keyed frames and one without");

  // Provisional items take free entries only while four are free
  ets_drain_stall_start(&stall, 64);
  for (int i = 0; i < 256; i++) (void)ets_drain_stall_frame(&stall, 64, 0, 1, 3);
  check(ets_drain_stall_frame(&stall, 64, 0, 1, 3) == 1 && stall.start_used == 5, "first keyed frame and 3 provisional");
  check(ets_drain_stall_frame(&stall, 64, 0, 1, 3) == 1 && stall.start_used == 7, "second: no provisional room");
  check(ets_drain_stall_frame(&stall, 64, 0, 1, 3) == 0, "third dropped at the SFD");
  ets_drain_stall_start(&stall, 64);
  for (int i = 0; i < 256; i++) (void)ets_drain_stall_frame(&stall, 64, 0, 0, 0);
  check(ets_drain_stall_frame(&stall, 64, 0, 1, 1) == 1 && stall.start_used == 3, "one provisional item with room");
  check(ets_drain_stall_frame(&stall, 64, 0, 1, 1) == 1 && stall.start_used == 6, "and with four entries free");
  check(ets_drain_stall_frame(&stall, 64, 0, 1, 1) == 1 && stall.start_used == 8, "two free: admitted, no provisional");
  check(ets_drain_stall_frame(&stall, 64, 0, 0, 0) == 0, "full: the next frame is dropped");

  // Snap 128 holds 170 records and fewer frames in the data FIFO
  ets_drain_stall_start(&stall, 128);
  records = held = dropped = 0;
  for (int i = 0; i < 200; i++) {
    int result = ets_drain_stall_frame(&stall, 64, 0, 0, 0);
    records += result == 2;
    held += result == 1;
    dropped += result == 0;
  }
  check(records == 170 && held == 7 && dropped == 23, "snap 128: 170 records, 7 tokens, 23 drops");
  ets_drain_stall_start(&stall, 256);
  check(ets_drain_stall_fits(&stall, 256, 0) == 2, "snap 256: the data FIFO holds two frames");

  // Cancelled starts ride in the next admitted frame's end descriptor
  ets_drain_stall_start(&stall, 64);
  for (int i = 0; i < 256; i++) (void)ets_drain_stall_frame(&stall, 64, 0, 1, 0);
  for (int i = 0; i < 4; i++) {
    ets_drain_stall_cancel(&stall);
    (void)ets_drain_stall_frame(&stall, 64, 0, 1, 0);
  }
  for (int i = 0; i < 5; i++) (void)ets_drain_stall_frame(&stall, 64, 0, 1, 0);
  check(stall.queue_drops == 4 && stall.sfd_drops == 9 && ets_drain_stall_carried(&stall) == 13,
        "four cancelled starts and five drops carried with four frames");

  // A long frame cut in the crossing behind three complete ones
  ets_drain_stall_start(&stall, 64);
  for (int i = 0; i < 259; i++) (void)ets_drain_stall_frame(&stall, 64, 0, 1, 0);
  check(ets_drain_stall_fits(&stall, 1518, 1) == 1, "room for one more");
  check(ets_drain_stall_frame(&stall, 1518, 1, 1, 0) == 1 && stall.cut == 1 && stall.queue_drops == 3 &&
            ets_drain_stall_frame(&stall, 64, 0, 0, 0) == 0,
        "cut frame admitted as the fourth");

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
