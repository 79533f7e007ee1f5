/* Statistics tables model */

#include <stdint.h>
#include <string.h>

#ifdef __cplusplus
extern "C" {
#endif

#define PORTS 8
#define PORT_FIELDS 22
#define CLASS_ROWS 64
#define CLASS_FIELDS 4
#define STREAM_FIELDS 5
#define MAX_STREAMS 4096
#define BINS 32
#define EVENTS 7

enum {
    PORT_FRAMES = 0,
    PORT_BYTES = 1,
    PORT_ERR_FIRST = 2,
    PORT_DROP_SFD = 7,
    PORT_DROP_QUEUE = 8,
    PORT_VIOL_FIRST = 14,
    PORT_VIOL_XTAP_TIMEOUT = 19
};

static const int event_field[EVENTS] = {9, 10, 11, 12, 13, 19, 21};

typedef struct {
    uint64_t port[PORTS][PORT_FIELDS];
    uint64_t class_[CLASS_ROWS][CLASS_FIELDS];
    uint64_t stream[MAX_STREAMS][STREAM_FIELDS];
    uint32_t hist[MAX_STREAMS][BINS];
} tables_t;

static tables_t live;
static tables_t snapshot;
static unsigned streams = MAX_STREAMS;

void stats_model_reset(int stream_count)
{
    memset(&live, 0, sizeof live);
    memset(&snapshot, 0, sizeof snapshot);
    streams = (unsigned)stream_count;
}

void stats_model_frame(int port, int tclass, int length, int errors, int kinds,
                       unsigned drops_sfd, unsigned drops_queue, int stream_hit,
                       int stream_id, int bin)
{
    uint64_t *p = live.port[port];
    uint64_t *c = live.class_[port * 8 + tclass];

    /* Port: frames, bytes, error flags, drop fields, frame kinds */
    p[PORT_FRAMES] += 1;
    p[PORT_BYTES] += (uint64_t)length;
    for (int i = 0; i < 5; i++) {
        p[PORT_ERR_FIRST + i] += (errors >> i) & 1;
    }
    p[PORT_DROP_SFD] += drops_sfd;
    p[PORT_DROP_QUEUE] += drops_queue;
    for (int i = 0; i < 7; i++) {
        if (PORT_VIOL_FIRST + i == PORT_VIOL_XTAP_TIMEOUT) {
            continue;
        }
        p[PORT_VIOL_FIRST + i] += (kinds >> i) & 1;
    }

    /* Class */
    c[0] += 1;
    c[1] += (uint64_t)length;
    c[2] += kinds & 1;
    c[3] += (kinds >> 1) & 1;

    /* Stream and histogram */
    if (stream_hit && (unsigned)stream_id < streams) {
        uint64_t *s = live.stream[stream_id];
        int early = (kinds >> 2) & 1;
        int late = (kinds >> 3) & 1;
        s[0] += 1;
        s[1] += (uint64_t)length;
        s[2] += !early && !late;
        s[3] += early;
        s[4] += late;
        if (live.hist[stream_id][bin] != UINT32_MAX) {
            live.hist[stream_id][bin] += 1;
        }
    }
}

void stats_model_event(int port, int event, int count)
{
    live.port[port][event_field[event]] += (uint64_t)count;
}

void stats_model_snapshot(void)
{
    snapshot = live;
}

void stats_model_set_bin(int stream_id, int bin, unsigned value)
{
    live.hist[stream_id][bin] = value;
}

uint64_t stats_model_read(int table, int index, int counter)
{
    switch (table) {
    case 0:
        return (index < PORTS && counter < PORT_FIELDS) ? snapshot.port[index][counter] : 0;
    case 1:
        return (index < CLASS_ROWS && counter < CLASS_FIELDS) ? snapshot.class_[index][counter] : 0;
    case 2:
        return ((unsigned)index < streams && counter < STREAM_FIELDS)
                   ? snapshot.stream[index][counter] : 0;
    default:
        return ((unsigned)index < streams && counter < BINS) ? snapshot.hist[index][counter] : 0;
    }
}

#ifdef __cplusplus
}
#endif
