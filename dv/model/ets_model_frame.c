// Frame fields and error flags

#include <string.h>

#include "ets_model.h"
#include "ets_model_drain.h"

#ifdef __cplusplus
extern "C" {
#endif

#define FRAME_MAX 16384u
#define FRAME_MIN 64u
#define ETHERTYPE_IPV4 0x0800u
#define ETHERTYPE_IPV6 0x86DDu
#define ETHERTYPE_PTP 0x88F7u
#define PROTOCOL_TCP 6u
#define PROTOCOL_UDP 17u
#define PTP_EVENT_PORT 319u
#define SFD_VALUE 0xD5u

typedef struct {
  int tags;
  unsigned vid;
  unsigned pcp;
  unsigned tclass;
  int ptp;
  unsigned ethertype;
  unsigned protocol;
  int ports_taken;
  unsigned source_port;
  unsigned destination_port;
} ets_parsed;

// Frame under test, filled one byte at a time from the testbench
static uint8_t frame_bytes[FRAME_MAX];
static uint32_t frame_length;
static unsigned frame_sfd = SFD_VALUE;

static int within(uint32_t length, uint32_t first, uint32_t count) { return first + count <= length; }

static unsigned byte_at(const uint8_t *bytes, uint32_t length, uint32_t index) {
  return index < length ? bytes[index] : 0u;
}

static unsigned word_at(const uint8_t *bytes, uint32_t length, uint32_t index) {
  if (!within(length, index, 2)) return 0u;
  return ((unsigned)bytes[index] << 8) | bytes[index + 1];
}

static int is_tpid(unsigned value) { return value == 0x8100u || value == 0x88A8u || value == 0x9100u; }

// Parser fields of a whole frame, destination address to end of FCS
static void ets_parse_frame(const uint8_t *bytes, uint32_t length, unsigned default_pcp, uint32_t pcp_class,
                            ets_parsed *out) {
  memset(out, 0, sizeof(*out));

  // Count the tags; PCP and VID come from the outer one
  if (is_tpid(word_at(bytes, length, 12))) {
    out->tags = 1;
    if (is_tpid(word_at(bytes, length, 16))) out->tags = 2;
  }
  if (out->tags > 0) {
    unsigned tci = word_at(bytes, length, 14);
    out->pcp = (tci >> 13) & 7u;
    out->vid = tci & 0xFFFu;
  } else {
    out->pcp = default_pcp & 7u;
    out->vid = 0;
  }
  out->tclass = (pcp_class >> (3u * out->pcp)) & 7u;

  uint32_t h = 14u + 4u * (uint32_t)out->tags;
  out->ethertype = word_at(bytes, length, h - 2u);

  // Take layer 3 and the ports
  uint32_t l4 = 0;
  if (out->ethertype == ETHERTYPE_PTP) {
    out->ptp = within(length, h, 1) && (bytes[h] & 0x0Fu) <= 3u;
  } else if (out->ethertype == ETHERTYPE_IPV4 && within(length, h, 1)) {
    unsigned version = bytes[h] >> 4;
    unsigned ihl = bytes[h] & 0x0Fu;
    if (version == 4u && ihl >= 5u) {
      unsigned flags_offset = word_at(bytes, length, h + 6u);
      int whole = within(length, h + 6u, 2) && (flags_offset & 0x3FFFu) == 0u;
      out->protocol = byte_at(bytes, length, h + 9u);
      l4 = h + 4u * ihl;
      out->ports_taken = whole && (out->protocol == PROTOCOL_TCP || out->protocol == PROTOCOL_UDP);
    }
  } else if (out->ethertype == ETHERTYPE_IPV6 && within(length, h, 1)) {
    if ((bytes[h] >> 4) == 6u) {
      out->protocol = byte_at(bytes, length, h + 6u);
      l4 = h + 40u;
      out->ports_taken = out->protocol == PROTOCOL_TCP || out->protocol == PROTOCOL_UDP;
    }
  }
  if (out->ports_taken && within(length, l4, 4)) {
    out->source_port = word_at(bytes, length, l4);
    out->destination_port = word_at(bytes, length, l4 + 2u);
  } else {
    out->ports_taken = 0;
  }

  // Flag PTP event messages over UDP
  if (out->ports_taken && out->protocol == PROTOCOL_UDP && out->destination_port == PTP_EVENT_PORT &&
      within(length, l4 + 8u, 1))
    out->ptp = (bytes[l4 + 8u] & 0x0Fu) <= 3u;
}

// Receive error flags, bit order as in the record's errors field
static unsigned ets_frame_errors(const uint8_t *bytes, uint32_t sent_length, unsigned sfd, int code, int terminated,
                                 uint32_t jabber_limit, uint32_t *length) {
  unsigned errors = 0;
  uint32_t limit = jabber_limit < FRAME_MIN ? FRAME_MIN : jabber_limit;
  *length = sent_length;
  if (sent_length >= limit) {
    *length = limit;
    errors |= 0x04u;
  }
  if (*length < 4u) {
    errors |= 0x01u;
  } else {
    uint32_t body = *length - 4u;
    uint32_t fcs = (uint32_t)bytes[body] | ((uint32_t)bytes[body + 1] << 8) | ((uint32_t)bytes[body + 2] << 16) |
                   ((uint32_t)bytes[body + 3] << 24);
    if (ets_crc32(bytes, body) != fcs) errors |= 0x01u;
  }
  if (*length < FRAME_MIN) errors |= 0x02u;
  if ((code || !terminated) && !(errors & 0x04u)) errors |= 0x08u;
  if (sfd != SFD_VALUE) errors |= 0x10u;
  return errors;
}

// Testbench calls
void ets_dpi_frame_clear(void) {
  frame_length = 0;
  frame_sfd = SFD_VALUE;
}

// Byte sent in the SFD position, 0xD5 unless set after the clear
void ets_dpi_frame_sfd(unsigned char value) { frame_sfd = value; }

void ets_dpi_frame_push(unsigned char value) {
  if (frame_length < FRAME_MAX) frame_bytes[frame_length++] = value;
}

void ets_dpi_frame_parse(unsigned default_pcp, unsigned pcp_class, int *tags, unsigned *vid, unsigned *pcp,
                         unsigned *tclass, int *ptp) {
  ets_parsed parsed;
  ets_parse_frame(frame_bytes, frame_length, default_pcp, pcp_class, &parsed);
  *tags = parsed.tags;
  *vid = parsed.vid;
  *pcp = parsed.pcp;
  *tclass = parsed.tclass;
  *ptp = parsed.ptp;
}

unsigned ets_dpi_frame_errors(int code, int terminated, unsigned jabber_limit, unsigned *length) {
  uint32_t closed;
  unsigned errors = ets_frame_errors(frame_bytes, frame_length, frame_sfd, code, terminated, jabber_limit, &closed);
  *length = closed;
  return errors;
}

// Whether the pushed frame's start token has key_late set, with its /S/ in start_lane
int ets_dpi_frame_key_late(int start_lane) {
  return ets_drain_key_late(frame_bytes, frame_length, (uint32_t)start_lane);
}

// Ethernet FCS of the bytes pushed so far, as it goes on the wire
unsigned ets_dpi_frame_fcs(void) { return ets_crc32(frame_bytes, frame_length); }

#ifdef __cplusplus
}
#endif
