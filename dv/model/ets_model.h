// Elmshorn-TSN reference model

#ifndef ETS_MODEL_H
#define ETS_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

typedef unsigned __int128 ets_u128;
typedef __int128 ets_s128;

#define ETS_NS_PER_SEC 1000000000ULL
#define ETS_FRAC_BITS 16
#define ETS_ELAPSED_FRAC_BITS 8
#define ETS_INCR_FRAC_BITS 32
#define ETS_NUM_PORTS 8
#define ETS_NUM_CLASSES 8
#define ETS_GCL_DEPTH 256
#define ETS_CYCLE_MAX ((1u << 30) - 1u)
#define ETS_ELAPSED_BITS 72
#define ETS_UNIT_BYTES 32
#define ETS_LINE_BYTES 64

// Timestamp fields
typedef struct {
  uint64_t sec;
  uint32_t ns;
  uint32_t frac;
} ets_time;

// Time in 1/65536 ns and back
ets_u128 ets_time_to_units(ets_time t);
ets_time ets_units_to_time(ets_u128 units);
int ets_time_valid(ets_time t);

// Counter after a number of increments, in 1/65536 ns
ets_u128 ets_counter_units(ets_u128 start_units, uint64_t incr, uint64_t cycles);

// Signed step of a time, flagged when it would go below zero
int ets_time_step(ets_time t, int negative, ets_time magnitude, ets_time *out);

// Elapsed time in 1/256 ns, flagged when t is before base or past 72 bits
typedef enum { ETS_ELAPSED_OK = 0, ETS_ELAPSED_BEFORE = 1, ETS_ELAPSED_OVERFLOW = 2 } ets_elapsed_status;
ets_elapsed_status ets_elapsed(ets_time t, ets_time base, ets_u128 *elapsed);

// Cycle time from its rational form, in whole ns
typedef enum {
  ETS_CYCLE_OK = 0,
  ETS_CYCLE_ZERO_DENOM = 2,
  ETS_CYCLE_NOT_WHOLE_NS = 3,
  ETS_CYCLE_RANGE = 4
} ets_cycle_status;
ets_cycle_status ets_cycle_from_ratio(uint32_t numerator, uint32_t denominator, uint32_t *cycle_ns);

// Exact phase of an elapsed time: Q and R in 1/256 ns
typedef struct {
  uint64_t quotient;
  uint64_t remainder;
} ets_phase;
int ets_phase_exact(ets_u128 elapsed, uint32_t cycle_ns, ets_phase *out);

// Reciprocal path as the architecture describes it, for bound checks
typedef struct {
  uint32_t bits;
  uint32_t k;
  ets_u128 reciprocal;
  uint64_t q0;
  uint64_t r0;
  int corrected;
} ets_recip_trace;
int ets_phase_recip(ets_u128 elapsed, uint32_t cycle_ns, ets_phase *out, ets_recip_trace *trace);

// Gate control list after preprocessing
typedef struct {
  uint32_t cycle_ns;
  uint32_t length;
  uint32_t reachable;
  uint8_t gates[ETS_GCL_DEPTH];
  uint32_t interval[ETS_GCL_DEPTH];
  uint64_t offset[ETS_GCL_DEPTH + 1];
} ets_gcl;

typedef enum {
  ETS_WIN_OPEN = 0,
  ETS_WIN_CLOSED = 1,
  ETS_WIN_ALWAYS_OPEN = 2,
  ETS_WIN_NONE = 3
} ets_window_kind;

// Window relative to the query cycle, in ns
typedef struct {
  uint32_t entry;
  int gate;
  ets_window_kind kind;
  uint64_t open_ns;
  uint64_t close_ns;
} ets_gate_result;

int ets_gcl_load(ets_gcl *list, const uint8_t *gates, const uint32_t *intervals, uint32_t length,
                 uint32_t cycle_ns);
int ets_gcl_lookup(const ets_gcl *list, unsigned tclass, uint64_t remainder, ets_gate_result *out);

// Per-port schedule with an optional pending change
typedef struct {
  int oper_valid;
  ets_time oper_base;
  ets_gcl oper;
  int next_valid;
  ets_time next_base;
  ets_gcl next;
  ets_time t_switch;
} ets_schedule;

// First boundary of the oper cycle at or after the change time
int ets_switch_time(const ets_schedule *sched, ets_time change, ets_time *t_switch);

// Frame verdict
typedef struct {
  uint32_t byte_time;  // ns with 16 fractional bits
  uint32_t guard_ns[ETS_NUM_CLASSES];
  int stream_hit;
  uint32_t stream_offset_ns;
  uint32_t stream_length_ns;
} ets_check_cfg;

typedef struct {
  ets_time t_sfd;
  uint32_t length;
  unsigned tclass;
} ets_frame_desc;

#define ETS_KIND_GATE_CLOSED 0x01u
#define ETS_KIND_GUARD 0x02u
#define ETS_KIND_STREAM_EARLY 0x04u
#define ETS_KIND_STREAM_LATE 0x08u
#define ETS_KIND_XTAP_LATENCY 0x10u
#define ETS_KIND_XTAP_TIMEOUT 0x20u
#define ETS_KIND_FRAME_ERROR 0x40u

#define ETS_LAST_CLOSE_MAX ((1u << 22) - 1u)

typedef struct {
  int unscheduled;
  int new_bank;
  ets_u128 elapsed;
  ets_phase first;
  ets_gate_result gate;
  ets_u128 span_end_units;
  uint32_t kinds;
  ets_phase last;
  ets_gate_result last_gate;
  uint32_t last_close;
} ets_verdict;

ets_u128 ets_duration_units(uint32_t bytes, uint32_t byte_time);

// Duration from the first bit to the end of the FCS in 1/256 ns, rounded down
uint64_t ets_frame_duration(uint32_t length, uint32_t byte_time);
int ets_check_frame(const ets_schedule *sched, const ets_check_cfg *cfg, const ets_frame_desc *frame,
                    ets_verdict *out);

// Bit fields of a record, MSB first as the package declares them
typedef struct {
  const char *name;
  unsigned width;
} ets_field;

typedef enum { ETS_LAYOUT_WORD0 = 0, ETS_LAYOUT_CAPTURE, ETS_LAYOUT_DETAIL, ETS_LAYOUT_STEP } ets_layout_id;
unsigned ets_layout_bits(ets_layout_id id);
int ets_field_set(ets_layout_id id, uint8_t *bytes, const char *name, ets_u128 value);
int ets_field_get(ets_layout_id id, const uint8_t *bytes, const char *name, ets_u128 *value);

// Record types
#define ETS_REC_CAPTURE 0x01u
#define ETS_REC_VIOLATION 0x02u
#define ETS_REC_STEP 0x03u
#define ETS_REC_PAD 0x04u

// Units of a capture record: header plus padded payload
unsigned ets_capture_units(unsigned captured);

// Loss accounting at the capture FIFO read side
typedef struct {
  uint64_t pending[ETS_NUM_PORTS];
  int discontinuity[ETS_NUM_PORTS];
} ets_loss;

void ets_loss_reset(ets_loss *loss);
void ets_loss_discard(ets_loss *loss, unsigned port, uint32_t drops, int discontinuity);
void ets_loss_pass(ets_loss *loss, unsigned port, uint32_t *drops, int *discontinuity);

// Ring occupancy with a power-of-two size
typedef struct {
  uint64_t base;
  uint32_t size_log2;
  uint32_t head;
  uint32_t tail;
} ets_ring;

uint32_t ets_ring_free(const ets_ring *ring);
int ets_ring_fits(const ets_ring *ring, uint32_t bytes);

// CRC-32 of Ethernet, as the FCS carries it
uint32_t ets_crc32(const uint8_t *data, uint32_t length);

#ifdef __cplusplus
}
#endif

#endif
