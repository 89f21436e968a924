/* ==========================================================================
 * mtsu_model_fec.c : RS-FEC transmit side of the reference model
 * ========================================================================== */

#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "mtsu_model.h"
#include "mtsu_model_fec.h"
#include "mtsu_model_rs.h"

#ifdef __cplusplus
extern "C" {
#endif

/* ==========================================================================
 * Constants and types
 * ========================================================================== */

#define CW_RING      64
#define SKEW_CODEWORDS 40
#define MAX_INJECT   256
#define MAX_TOUCH    1024
#define PCS_LANES    20
#define ROUND_LANES  20
#define MESSAGE_BITS (MTSU_FEC_SLOTS * MTSU_FEC_SLOT_BITS)
#define GROUP_BITS   (PCS_LANES * 64)
#define HDR_DATA     2u
#define HDR_CTRL     1u
#define SYM_MASK     0x3FFu

/* aggregate bit in ns, T x 0.575 / 103.125 */
#define AGG_BIT_NS   (MTSU_MODEL_CORE_NS * 0.575 / 103.125)

typedef struct {
  long long index;
  uint16_t  sent[MTSU_RS_N];
  uint16_t  wire[MTSU_RS_N];
} codeword_t;

typedef struct {
  long long cw;
  int       where;
  int       count;
  int       lane;
} inject_t;

/* data blocks that an uncorrectable or altered codeword reaches */
typedef struct {
  long long first;
  long long last;
  int       uncorrectable;
} touch_t;

typedef struct {
  int        on;
  int        bypass_corr;
  int        bypass_ind;
  int        lane_of_phys[MTSU_FEC_LANES];
  int        phys_of_lane[MTSU_FEC_LANES];
  int        skew[MTSU_FEC_LANES];
  uint64_t   rng;

  codeword_t ring[CW_RING];
  long long  newest;

  inject_t   inject[MAX_INJECT];
  int        inject_count;
  int        random_percent;
  int        random_lo;
  int        random_hi;
  int        random_where;

  int        corrected;
  int        uncorrectable;
  int        symbols[MTSU_FEC_LANES];
  int        mismatches[MTSU_FEC_LANES];
  int        restarts;
  int        run;
  int        events[MTSU_FEC_EVENTS];

  touch_t    touch[MAX_TOUCH];
  int        touch_count;
} fec_port_t;

static fec_port_t fec_ports[MTSU_MODEL_PORTS];
static int        fec_port_count;

static fec_port_t *fec_of(int port, const char *fn)
{
  if (port < 0 || port >= fec_port_count) {
    fprintf(stderr, "mtsu_model: %s called for port %d, which is not built\n", fn, port);
    exit(2);
  }
  return &fec_ports[port];
}

static uint64_t fec_rng(uint64_t *state)
{
  uint64_t x = *state;
  x ^= x >> 12;
  x ^= x << 25;
  x ^= x >> 27;
  *state = x;
  return x * 0x2545F4914F6CDD1DULL;
}

static int fec_range(uint64_t *state, int lo, int hi)
{
  if (hi <= lo) {
    return lo;
  }
  return lo + (int)(fec_rng(state) % (uint64_t)(hi - lo + 1));
}

/* ==========================================================================
 * Setup
 * ========================================================================== */

void mtsu_fec_init(int ports, int seed)
{
  int i;
  int x;

  fec_port_count = ports;
  for (i = 0; i < MTSU_MODEL_PORTS; i++) {
    fec_port_t *f = &fec_ports[i];

    memset(f, 0, sizeof(*f));
    f->rng = 0xA0761D6478BD642FULL * (uint64_t)(seed * 8 + i + 1) + 0x5851F42DULL;
    f->newest = -1;
    for (x = 0; x < CW_RING; x++) {
      f->ring[x].index = -1;
    }
    for (x = 0; x < MTSU_FEC_LANES; x++) {
      f->lane_of_phys[x] = x;
      f->phys_of_lane[x] = x;
    }
  }
}

int mtsu_fec_on(int port)
{
  return port >= 0 && port < fec_port_count && fec_ports[port].on;
}

void mtsu_model_set_fec(int port, int on)
{
  fec_port_t *f = fec_of(port, __func__);
  double now = mtsu_model_lane_time(port, 0);

  if ((on != 0) == f->on) {
    return;
  }
  f->on = on != 0;

  /* frames generated ahead of the change are sent in the new mode */
  if (mtsu_model_word_now(port, 0) > 0) {
    mtsu_model_loose_window(port, now - 2000.0 - 12.8 * 140.0,
                            now + 3.0 * 12.8 * mtsu_model_interval() + 2000.0);
  }
}

int mtsu_model_fec(int port)
{
  return fec_of(port, __func__)->on;
}

void mtsu_fec_set_bypass(int port, int bypass_corr, int bypass_ind)
{
  fec_port_t *f = fec_of(port, __func__);

  f->bypass_corr = bypass_corr != 0;
  f->bypass_ind = bypass_ind != 0;
}

void mtsu_fec_set_lane(int port, int phys, int fec_lane)
{
  fec_port_t *f = fec_of(port, __func__);

  f->lane_of_phys[phys] = fec_lane;
  f->phys_of_lane[fec_lane] = phys;
}

void mtsu_fec_random_map(int port)
{
  fec_port_t *f = fec_of(port, __func__);
  int order[MTSU_FEC_LANES] = {0, 1, 2, 3};
  int i;

  for (i = MTSU_FEC_LANES - 1; i > 0; i--) {
    int j = fec_range(&f->rng, 0, i);
    int t = order[i];
    order[i] = order[j];
    order[j] = t;
  }
  for (i = 0; i < MTSU_FEC_LANES; i++) {
    mtsu_fec_set_lane(port, i, order[i]);
  }
}

int mtsu_fec_lane_phys(int port, int fec_lane)
{
  return fec_of(port, __func__)->phys_of_lane[fec_lane];
}

void mtsu_fec_set_skew(int port, int fec_lane, int bits)
{
  fec_of(port, __func__)->skew[fec_lane] = bits;
}

int mtsu_fec_skew(int port, int fec_lane)
{
  return fec_of(port, __func__)->skew[fec_lane];
}

/* Skew of up to max_blocks blocks of 12.8 ns (330 lane bits each) at the
 * PMA, with one lane at zero. One block is left for the lane phases, which
 * differ by up to a lane period. */
void mtsu_fec_random_skew(int port, int max_blocks)
{
  fec_port_t *f = fec_of(port, __func__);
  int span = max_blocks > 1 ? (max_blocks - 1) * 5 * MTSU_FEC_CHUNK_BITS : 0;
  int x;

  for (x = 0; x < MTSU_FEC_LANES; x++) {
    f->skew[x] = fec_range(&f->rng, 0, span);
  }
  f->skew[fec_range(&f->rng, 0, MTSU_FEC_LANES - 1)] = 0;
}

/* ==========================================================================
 * Wire time
 * ========================================================================== */

/* wire time of lane bit q of codeword cw on one FEC lane */
static double lane_bit_time(int port, const fec_port_t *f, int x, long long cw, int q)
{
  return mtsu_model_bit_time(port, f->phys_of_lane[x],
                             cw * MTSU_FEC_LANE_BITS + q + f->skew[x]);
}

double mtsu_fec_codeword_time(int port, long long cw)
{
  const fec_port_t *f = fec_of(port, __func__);
  double w = lane_bit_time(port, f, 0, cw, 0);
  int x;

  for (x = 1; x < MTSU_FEC_LANES; x++) {
    double t = lane_bit_time(port, f, x, cw, 0);
    w = t < w ? t : w;
  }
  return w;
}

double mtsu_fec_skew_ns(int port)
{
  const fec_port_t *f = fec_of(port, __func__);
  double lo = lane_bit_time(port, f, 0, 1, 0);
  double hi = lo;
  int x;

  for (x = 1; x < MTSU_FEC_LANES; x++) {
    double t = lane_bit_time(port, f, x, 1, 0);
    lo = t < lo ? t : lo;
    hi = t > hi ? t : hi;
  }
  return hi - lo;
}

int mtsu_fec_deepest_lane(int port)
{
  const fec_port_t *f = fec_of(port, __func__);
  int best = 0;
  int x;

  for (x = 1; x < MTSU_FEC_LANES; x++) {
    if (lane_bit_time(port, f, x, 1, 0) > lane_bit_time(port, f, best, 1, 0)) {
      best = x;
    }
  }
  return best;
}

int mtsu_fec_earliest_lane(int port)
{
  const fec_port_t *f = fec_of(port, __func__);
  int best = 0;
  int x;

  for (x = 1; x < MTSU_FEC_LANES; x++) {
    if (lane_bit_time(port, f, x, 1, 0) < lane_bit_time(port, f, best, 1, 0)) {
      best = x;
    }
  }
  return best;
}

double mtsu_fec_lane_lead(int port, int fec_lane)
{
  const fec_port_t *f = fec_of(port, __func__);
  long long cw = mtsu_fec_codeword_now(port);
  double latest = lane_bit_time(port, f, 0, cw, 0);
  double own = lane_bit_time(port, f, fec_lane, cw, 0);
  double chunk = lane_bit_time(port, f, fec_lane, cw, MTSU_FEC_CHUNK_BITS) - own;
  int x;

  for (x = 1; x < MTSU_FEC_LANES; x++) {
    double t = lane_bit_time(port, f, x, cw, 0);
    latest = t > latest ? t : latest;
  }
  return (latest - own) / chunk;
}

long long mtsu_fec_codeword_now(int port)
{
  const fec_port_t *f = fec_of(port, __func__);
  int x = mtsu_fec_earliest_lane(port);
  long long bit = 64 * mtsu_model_word_now(port, f->phys_of_lane[x]) - f->skew[x];

  return bit < 0 ? 0 : bit / MTSU_FEC_LANE_BITS;
}

long long mtsu_fec_next_marker(int port, long long cw)
{
  (void)fec_of(port, __func__);
  return (mtsu_model_next_marker_round(4 * cw) + 3) / 4;
}

/* Codeword bit of payload bit 0 of PCS lane lane's block in round. A start
 * is a control block, so its transcoded block has header bit 0 at 0. */
static int start_bit(long long round, int lane, int ctrl_before)
{
  int slot = 5 * (int)(round % 4) + lane / 4;

  return MTSU_FEC_SLOT_BITS * slot + 5 + 64 * (lane % 4) - (ctrl_before ? 4 : 0);
}

double mtsu_fec_start_wire(int port, long long round, int lane, int ctrl_before)
{
  return mtsu_fec_codeword_time(port, round / 4) + start_bit(round, lane, ctrl_before) * AGG_BIT_NS;
}

int mtsu_fec_start_lane(int port, long long round, int lane, int ctrl_before)
{
  (void)fec_of(port, __func__);
  return (start_bit(round, lane, ctrl_before) / MTSU_RS_SYM_W) % MTSU_FEC_LANES;
}

/* ==========================================================================
 * Codeword build
 * ========================================================================== */

static int is_marker_codeword(long long cw)
{
  return mtsu_model_marker_round(4 * cw);
}

/* data block numbers of a codeword, as the frame records count them */
static void codeword_blocks(long long cw, long long *first, long long *last)
{
  long long r0 = 4 * cw + (is_marker_codeword(cw) ? 1 : 0);
  long long r3 = 4 * cw + 3;

  *first = (r0 - mtsu_model_markers_through(r0)) * ROUND_LANES;
  *last = (r3 - mtsu_model_markers_through(r3)) * ROUND_LANES + ROUND_LANES - 1;
}

static void put_bits(uint16_t *cw, int *at, uint64_t value, int count)
{
  int i;

  for (i = 0; i < count; i++) {
    mtsu_rs_set_bit(cw, (*at)++, (int)((value >> i) & 1u));
  }
}

/* 257-bit transcoded block of four scrambled 66-bit blocks */
static void transcode(uint16_t *cw, int slot, const uint8_t *hdr, const uint64_t *payload)
{
  int at = MTSU_FEC_SLOT_BITS * slot;
  int all_data = 1;
  int first_ctrl = -1;
  int m;

  for (m = 0; m < 4; m++) {
    if (hdr[m] != HDR_DATA) {
      all_data = 0;
      if (first_ctrl < 0) {
        first_ctrl = m;
      }
    }
  }
  put_bits(cw, &at, all_data ? 1u : 0u, 1);
  if (!all_data) {
    for (m = 0; m < 4; m++) {
      put_bits(cw, &at, hdr[m] & 1u, 1);
    }
  }
  for (m = 0; m < 4; m++) {
    if (m == first_ctrl) {
      /* the first control block keeps only the low nibble of its type */
      put_bits(cw, &at, payload[m] & 0xFu, 4);
      put_bits(cw, &at, payload[m] >> 8, 56);
    } else {
      put_bits(cw, &at, payload[m], 64);
    }
  }
}

/* marker group: lane bits 0 to 319 of FEC lane x hold the markers of PCS
 * lanes x, x + 4, ... x + 16, then 5 pad bits of zero */
static void marker_group(uint16_t *cw, const uint64_t *payload)
{
  int x;
  int q;

  for (x = 0; x < MTSU_FEC_LANES; x++) {
    for (q = 0; q < 320; q++) {
      int k = x + 4 * (q / 64);
      int sym = 4 * (q / 10) + x;
      int bit = (int)((payload[k] >> (q % 64)) & 1u);

      if (bit) {
        cw[sym] |= (uint16_t)(1u << (q % 10));
      } else {
        cw[sym] &= (uint16_t)~(1u << (q % 10));
      }
    }
  }
  for (q = GROUP_BITS; q < GROUP_BITS + 5; q++) {
    mtsu_rs_set_bit(cw, q, 0);
  }
}

static int symbol_in(fec_port_t *f, int where, int lane)
{
  switch (where) {
  case MTSU_FEC_PARITY:
    return fec_range(&f->rng, MTSU_RS_K, MTSU_RS_N - 1);
  case MTSU_FEC_MARKER:
    return fec_range(&f->rng, 0, GROUP_BITS / MTSU_RS_SYM_W - 1);
  case MTSU_FEC_LANE:
    return 4 * fec_range(&f->rng, 0, MTSU_RS_N / 4 - 1) + lane;
  case MTSU_FEC_MESSAGE:
    return fec_range(&f->rng, 0, MTSU_RS_K - 1);
  default:
    return fec_range(&f->rng, 0, MTSU_RS_N - 1);
  }
}

/* count distinct symbols changed by a nonzero value each */
static void add_errors(fec_port_t *f, uint16_t *wire, int where, int count, int lane)
{
  uint8_t hit[MTSU_RS_N];
  int start;
  int i;

  memset(hit, 0, sizeof(hit));
  count = count > MTSU_RS_N ? MTSU_RS_N : count;
  if (where == MTSU_FEC_BURST) {
    start = fec_range(&f->rng, 0, MTSU_RS_N - count);
    for (i = 0; i < count; i++) {
      wire[start + i] ^= (uint16_t)fec_range(&f->rng, 1, SYM_MASK);
    }
    return;
  }
  if (where == MTSU_FEC_PARITY && count > MTSU_RS_PARITY) {
    count = MTSU_RS_PARITY;
  }
  for (i = 0; i < count; i++) {
    int s;
    do {
      s = symbol_in(f, where, lane);
    } while (hit[s]);
    hit[s] = 1;
    wire[s] ^= (uint16_t)fec_range(&f->rng, 1, SYM_MASK);
  }
}

/* A marker mismatch is an error in M0 to M2 (lane bits 0 to 23) or M4 to M6
 * (32 to 55) of a lane's first marker, which lane lock compares before any
 * correction. */
static void count_mismatches(fec_port_t *f, const codeword_t *c)
{
  int x;
  int q;

  for (x = 0; x < MTSU_FEC_LANES; x++) {
    for (q = 0; q < 56; q++) {
      int sym = 4 * (q / 10) + x;
      uint16_t diff = (uint16_t)(c->sent[sym] ^ c->wire[sym]);

      if ((q < 24 || q >= 32) && ((diff >> (q % 10)) & 1u)) {
        f->mismatches[x]++;
        break;
      }
    }
  }
}

static void touch_add(int port, fec_port_t *f, long long cw, int uncorrectable)
{
  long long first;
  long long last;

  codeword_blocks(cw, &first, &last);

  /* the descrambler carries a bad bit into the next block */
  mtsu_model_add_hit(port, first, last + 1);
  if (f->touch_count < MAX_TOUCH) {
    f->touch[f->touch_count].first = first;
    f->touch[f->touch_count].last = last;
    f->touch[f->touch_count].uncorrectable = uncorrectable;
    f->touch_count++;
  }
}

/* Decode of the codeword as received, which predicts the counters and
 * which blocks reach the descrambler altered or marked. */
static void predict(int port, fec_port_t *f, codeword_t *c)
{
  uint16_t copy[MTSU_RS_N];
  mtsu_rs_result_t res;
  int x;

  memcpy(copy, c->wire, sizeof(copy));
  mtsu_rs_decode(copy, f->bypass_corr, &res);
  if (is_marker_codeword(c->index)) {
    count_mismatches(f, c);
    if (memcmp(c->sent, c->wire, sizeof(copy)) != 0) {
      f->events[MTSU_FEC_EV_MARKER]++;
    }
  }

  if (res.outcome == MTSU_RS_UNCORRECTABLE) {
    f->uncorrectable++;
    f->events[MTSU_FEC_EV_UNCORR]++;
    f->run++;
    touch_add(port, f, c->index, 1);
    if (f->run == 3 && !f->bypass_ind) {
      f->restarts++;
      f->events[MTSU_FEC_EV_RESTART]++;
      f->run = 0;
    }
    return;
  }
  f->run = 0;
  if (res.outcome == MTSU_RS_CORRECTED) {
    f->corrected++;
    for (x = 0; x < MTSU_FEC_LANES; x++) {
      f->symbols[x] += res.lane_count[x];
    }
    if (res.count == 1) {
      f->events[MTSU_FEC_EV_ONE]++;
    }
    if (res.count == MTSU_RS_T) {
      f->events[MTSU_FEC_EV_SEVEN]++;
    }
  }

  /* a miscorrection the code cannot see */
  if (memcmp(copy, c->sent, MTSU_RS_K * sizeof(uint16_t)) != 0) {
    touch_add(port, f, c->index, 0);
  }
}

static void build(int port, fec_port_t *f, long long index)
{
  codeword_t *c = &f->ring[index % CW_RING];
  uint8_t hdr[ROUND_LANES];
  uint64_t payload[ROUND_LANES];
  int round;
  int slot;
  int i;

  memset(c->sent, 0, sizeof(c->sent));
  c->index = index;
  for (round = 0; round < 4; round++) {
    long long r = 4 * index + round;

    mtsu_model_round_blocks(port, r, hdr, payload);
    if (round == 0 && is_marker_codeword(index)) {
      marker_group(c->sent, payload);
      continue;
    }
    for (slot = 0; slot < 5; slot++) {
      transcode(c->sent, 5 * round + slot, &hdr[4 * slot], &payload[4 * slot]);
    }
  }
  mtsu_rs_encode(c->sent);
  memcpy(c->wire, c->sent, sizeof(c->sent));

  /* errors aimed at this codeword, then the random ones */
  for (i = 0; i < f->inject_count;) {
    inject_t *e = &f->inject[i];
    if (e->cw == index) {
      add_errors(f, c->wire, e->where, e->count, e->lane);
      f->inject[i] = f->inject[--f->inject_count];
    } else if (e->cw < index) {
      f->inject[i] = f->inject[--f->inject_count];
    } else {
      i++;
    }
  }
  if (f->random_percent > 0 && fec_range(&f->rng, 1, 100) <= f->random_percent) {
    add_errors(f, c->wire, f->random_where, fec_range(&f->rng, f->random_lo, f->random_hi), 0);
  }
  predict(port, f, c);
}

static const codeword_t *codeword(int port, fec_port_t *f, long long index)
{
  codeword_t *c = &f->ring[index % CW_RING];

  if (c->index == index) {
    return c;
  }
  if (index <= f->newest) {
    fprintf(stderr, "mtsu_model: codeword %lld of port %d is no longer held\n", index, port);
    exit(2);
  }

  /* Codewords are built in order. After a mode change the build jumps to
   * the lead lane's codeword less the largest skew, which the other lanes
   * will ask for next. */
  if (index - f->newest > CW_RING / 2) {
    f->newest = index - 1 - SKEW_CODEWORDS;
    f->newest = f->newest < -1 ? -1 : f->newest;
  }
  while (f->newest < index) {
    f->newest++;
    build(port, f, f->newest);
  }
  return c;
}

long long mtsu_fec_lane_bits(int port, int phys, long long c)
{
  fec_port_t *f = fec_of(port, __func__);
  int x = f->lane_of_phys[phys];
  uint64_t word = 0;
  const codeword_t *cw = NULL;
  int j;

  for (j = 0; j < 64; j++) {
    long long s = 64 * c + j - f->skew[x];
    int bit;

    if (s < 0) {
      bit = (int)(fec_rng(&f->rng) & 1u);
    } else {
      long long index = s / MTSU_FEC_LANE_BITS;
      int q = (int)(s % MTSU_FEC_LANE_BITS);

      if (cw == NULL || cw->index != index) {
        cw = codeword(port, f, index);
      }
      bit = (cw->wire[4 * (q / 10) + x] >> (q % 10)) & 1;
    }
    word |= (uint64_t)bit << j;
  }
  return (long long)word;
}

/* ==========================================================================
 * Symbol errors
 * ========================================================================== */

long long mtsu_fec_symbol_errors(int port, int ahead, int where, int count, int lane)
{
  fec_port_t *f = fec_of(port, __func__);
  long long cw = f->newest + 1 + ahead;

  if (where == MTSU_FEC_MARKER) {
    cw = mtsu_fec_next_marker(port, cw);
  }
  if (f->inject_count < MAX_INJECT) {
    f->inject[f->inject_count].cw = cw;
    f->inject[f->inject_count].where = where;
    f->inject[f->inject_count].count = count;
    f->inject[f->inject_count].lane = lane;
    f->inject_count++;
  }
  return cw;
}

void mtsu_fec_random_errors(int port, int percent, int count_lo, int count_hi, int where)
{
  fec_port_t *f = fec_of(port, __func__);

  f->random_percent = percent;
  f->random_lo = count_lo;
  f->random_hi = count_hi;
  f->random_where = where;
}

/* ==========================================================================
 * Predictions
 * ========================================================================== */

int mtsu_fec_corrected(int port)
{
  return fec_of(port, __func__)->corrected;
}

int mtsu_fec_uncorrectable(int port)
{
  return fec_of(port, __func__)->uncorrectable;
}

int mtsu_fec_symbols(int port, int fec_lane)
{
  return fec_of(port, __func__)->symbols[fec_lane];
}

int mtsu_fec_mismatches(int port, int fec_lane)
{
  return fec_of(port, __func__)->mismatches[fec_lane];
}

int mtsu_fec_restarts(int port)
{
  return fec_of(port, __func__)->restarts;
}

/* zero for a port that is not built, so a monitor may ask before the model
 * starts */
int mtsu_fec_events(int port, int kind)
{
  if (port < 0 || port >= fec_port_count || kind < 0 || kind >= MTSU_FEC_EVENTS) {
    return 0;
  }
  return fec_ports[port].events[kind];
}

void mtsu_fec_count_clear(int port)
{
  fec_port_t *f = fec_of(port, __func__);

  f->corrected = 0;
  f->uncorrectable = 0;
  f->restarts = 0;
  f->run = 0;
  memset(f->symbols, 0, sizeof(f->symbols));
  memset(f->mismatches, 0, sizeof(f->mismatches));
}

/* Position in its transcoded block of a frame's terminate block when that
 * block is the first control block there, or -1. The blocks between the
 * start and the terminate are data blocks. */
int mtsu_fec_frame_end(int port, int index)
{
  long long first;
  long long last;

  (void)fec_of(port, __func__);
  mtsu_model_frame_blocks(port, index, &first, &last);
  return last - last % 4 > first ? (int)(last % 4) : -1;
}

/* A start inside an uncorrectable codeword, a frame body that meets one, a
 * frame that meets an altered codeword or the block after a bad one, and a
 * frame whose first data block is the codeword's first, which the error
 * block cancels. */
int mtsu_fec_frame_touch(int port, int index)
{
  const fec_port_t *f = fec_of(port, __func__);
  long long first;
  long long last;
  int flags = 0;
  int i;

  mtsu_model_frame_blocks(port, index, &first, &last);
  for (i = 0; i < f->touch_count; i++) {
    const touch_t *t = &f->touch[i];

    if (last < t->first || first > t->last + 1) {
      continue;
    }
    if (!t->uncorrectable || first == t->last + 1) {
      flags |= MTSU_FEC_TOUCH_NEAR;
    } else if (first >= t->first) {
      flags |= MTSU_FEC_TOUCH_START;
    } else {
      flags |= MTSU_FEC_TOUCH_BODY;
      if (first + 1 == t->first) {
        flags |= MTSU_FEC_TOUCH_EDGE;
      }
    }
  }
  return flags;
}

#ifdef __cplusplus
}
#endif
