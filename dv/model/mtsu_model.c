/* ==========================================================================
 * mtsu_model.c : Melfi-TSU transaction-level reference model
 * ========================================================================== */

#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "mtsu_model.h"
#include "mtsu_model_fcs.h"
#include "mtsu_model_fec.h"

#ifdef __cplusplus
extern "C" {
#endif

/* ==========================================================================
 * Constants and types
 * ========================================================================== */

#define RING_ROUNDS   2048
#define BLOCK_BITS    66
#define MAX_FLIPS     64
#define MAX_LOSS      8
#define MAX_WINDOWS   32
#define MAX_DIRECTED  256
#define MAX_OFFSETS   64
#define CUT_BYTES     16
#define EPOCHS        65536
#define FRAC_PER_NS   65536.0
#define MAX_RATE_SEGMENTS 1024
#define MAX_SKEW_STEPS 16
#define MAX_INTERVAL_STEPS 16
#define SKEW_MARGIN_ROUNDS 1024
#define TWO_PI        6.283185307179586

#define HDR_DATA      2u
#define HDR_CTRL      1u

#define BT_IDLE       0x1Eu
#define BT_START      0x78u
#define CTRL_ERROR    0x1Eu

static const uint8_t term_type[8] = {
  0x87, 0x99, 0xAA, 0xB4, 0xCC, 0xD2, 0xE1, 0xFF
};

typedef struct {
  uint8_t  hdr;
  uint64_t payload;
} block_t;

typedef struct {
  int       len;
  uint8_t  *data;
  long long round;
  int       lane;
  double    wire;
  int       flags;
  int       fails_whole;
  int       fails_cut;
  long long first_block;
  long long last_block;
  int       cut_bytes;
  int       end_kind;
} frame_t;

typedef struct {
  int len;
  int gap;
  int options;
} directed_t;

typedef struct {
  long long first;
  long long last;
} span_t;

/* descrambled aggregate blocks that one data bit error reaches */
typedef struct {
  long long first;
  long long last;
} hit_t;

typedef struct {
  int epoch;
  int latency;
  int asym;
} offsets_t;

/* control block mix of the frame generator */
typedef struct {
  int       mode;
  int       stopping;
  int       cut_blocks;
  int       cut_kind;
  int       cut_turn;
  int       gap_kind;
  long long error_word;
  int       counts[MTSU_CTRL_COUNTS];
  int       first[MTSU_CTRL_KINDS][4];
  int       any[MTSU_CTRL_KINDS][4];
  int       outside[MTSU_CTRL_KINDS];
} control_mix_t;

/* skew that times one PCS lane's positions from a marker round on */
typedef struct {
  long long round;
  int       skew;
} skew_step_t;

typedef struct {
  /* geometry */
  double    ppm;
  double    period;
  double    phase[MTSU_MODEL_PHYS];
  double    wander_ns;
  double    wander_cycles;
  double    jitter_ns;
  uint64_t  jitter_key;
  int       skew[MTSU_MODEL_PCS];
  skew_step_t timing[MTSU_MODEL_PCS][MAX_SKEW_STEPS];
  int       timing_count[MTSU_MODEL_PCS];
  int       pcs_phys[MTSU_MODEL_PCS];
  int       pcs_slot[MTSU_MODEL_PCS];
  int       slot_pcs[MTSU_MODEL_PHYS][MTSU_MODEL_SLOTS];

  /* transmit state */
  uint64_t  rng;
  uint64_t  scrambler;
  block_t   ring[RING_ROUNDS][MTSU_MODEL_PCS];
  long long next_round;
  long long block_now;
  uint8_t   bip[MTSU_MODEL_PCS];
  int       marker_flip[MTSU_MODEL_PCS];

  /* frame generator */
  int       enable;
  int       min_len;
  int       max_len;
  int       min_gap;
  int       max_gap;
  int       gap_left;
  int       in_frame;
  int       frame_index;
  int       frame_pos;
  int       frame_options;
  int       frame_gap;
  int       last_term;
  int       deliver_max;
  directed_t directed[MAX_DIRECTED];
  int       directed_head;
  int       directed_count;

  /* lane words */
  long long word[MTSU_MODEL_PHYS];
  long long flips[MTSU_MODEL_PHYS][MAX_FLIPS];
  int       flip_count[MTSU_MODEL_PHYS];
  span_t    loss[MTSU_MODEL_PHYS][MAX_LOSS];
  int       loss_count[MTSU_MODEL_PHYS];
  long long loss_after_start_words;
  hit_t     hits[MTSU_MODEL_PHYS * MAX_FLIPS];
  int       hit_count;

  /* frames */
  frame_t  *frames;
  int       frame_count;
  int       frame_alloc;
  double    windows[MAX_WINDOWS][2];
  int       window_count;

  /* stamp settings */
  offsets_t offsets[MAX_OFFSETS];
  int       offset_count;

  control_mix_t mix;
} port_t;

/* marker interval in force from a marker round on */
typedef struct {
  long long round;
  int       interval;
} interval_step_t;

typedef struct {
  double    t;
  long long sec;
  double    ns;
} tod_anchor_t;

typedef struct {
  double    t;
  double    ns;
  double    ratio;
  long long word;
  long long edge;
  int       changed;
} rate_segment_t;

/* ==========================================================================
 * State
 * ========================================================================== */

static int     model_ports = 1;
static int     model_interval = 16384;
static int     marker_table[MTSU_MODEL_PCS];

/* Marker schedule of every port's link. Without steps a marker round is a
 * multiple of model_interval. Each step starts at a marker round of the
 * schedule before it. */
static interval_step_t interval_steps[MAX_INTERVAL_STEPS];
static int     interval_step_count;
static port_t *ports[MTSU_MODEL_PORTS];

/* clock noise of every lane, kept across mtsu_model_init */
static double  noise_jitter_ps;
static double  noise_wander_ppm;
static double  noise_wander_us = 100.0;

/* choices of the random tests, the same in every simulator */
static uint64_t pick_rng = 1;

static tod_anchor_t anchor;
static int     anchor_epoch;
static double  tod_ratio = 1.0;
static double  anchor_ratio = 1.0;
static long long tod_rate_word;
static long long anchor_rate_word;

/* rate changes since the anchor, each from its instant on */
static rate_segment_t rate_segments[MAX_RATE_SEGMENTS];
static int     rate_segment_count;

static int     epoch_known[EPOCHS];
static long long epoch_sec[EPOCHS];
static double  epoch_ns[EPOCHS];

static const int marker_default[MTSU_MODEL_PCS] = {
  0x2168C1, 0x8E719D, 0xE84B59, 0x7B954D, 0x0907F5,
  0xC214DD, 0x264A9A, 0x66457B, 0x7624A0, 0xFBC968,
  0x996CFD, 0x5591B9, 0xB2B95C, 0xBDF81A, 0xCAC783,
  0xCD3635, 0x4C31C4, 0xB7D6AD, 0x2A665F, 0xE5F0C0
};

/* An out-of-range port stops the run with a message, because the simulator
 * reports a fault in foreign code without the function name. */
static port_t *port_of(int port, const char *fn)
{
  if (port < 0 || port >= MTSU_MODEL_PORTS || ports[port] == NULL) {
    fprintf(stderr, "mtsu_model: %s called for port %d, which is not built\n", fn, port);
    exit(2);
  }
  return ports[port];
}

/* ==========================================================================
 * Random numbers
 * ========================================================================== */

static uint64_t rng_next(uint64_t *state)
{
  uint64_t x = *state;
  x ^= x >> 12;
  x ^= x << 25;
  x ^= x >> 27;
  *state = x;
  return x * 0x2545F4914F6CDD1DULL;
}

static int rng_range(uint64_t *state, int lo, int hi)
{
  if (hi <= lo) {
    return lo;
  }
  return lo + (int)(rng_next(state) % (uint64_t)(hi - lo + 1));
}

static double rng_unit(uint64_t *state)
{
  return (double)(rng_next(state) >> 11) / 9007199254740992.0;
}

/* ==========================================================================
 * Lane clock edges
 * ========================================================================== */

/* The wander lowers the size of the port's offset by up to noise_wander_ppm
 * along a raised cosine in lane cycles, so the frequency never leaves the
 * range between the set offset and zero. The edge time carries its integral
 * in closed form. */
static void clock_noise(port_t *p)
{
  double nominal = 1000.0 / MTSU_MODEL_LANE_MHZ;
  double sign = p->ppm < 0.0 ? -1.0 : 1.0;

  p->jitter_ns = noise_jitter_ps * 1e-3;
  p->wander_cycles = noise_wander_us * 1e3 / nominal;
  p->wander_ns = sign * nominal * noise_wander_ppm * 1e-6 / 2.0;
}

static double wander_time(const port_t *p, double c)
{
  double w = TWO_PI / p->wander_cycles;

  if (p->wander_ns == 0.0) {
    return 0.0;
  }
  return p->wander_ns * (c - sin(w * c) / w);
}

/* Gaussian edge jitter drawn from a hash of the edge, so any edge can be
 * recomputed in any order. */
static double jitter_time(const port_t *p, int phys, long long c)
{
  uint64_t x = p->jitter_key ^ ((uint64_t)phys << 58) ^ (uint64_t)c;
  double u1;
  double u2;

  if (p->jitter_ns == 0.0) {
    return 0.0;
  }
  x = (x ^ (x >> 30)) * 0xBF58476D1CE4E5B9ULL;
  x = (x ^ (x >> 27)) * 0x94D049BB133111EBULL;
  x ^= x >> 31;
  u1 = ((double)(x >> 11) + 0.5) / 9007199254740992.0;
  x = (x ^ (x >> 30)) * 0xBF58476D1CE4E5B9ULL;
  x = (x ^ (x >> 27)) * 0x94D049BB133111EBULL;
  x ^= x >> 31;
  u2 = (double)(x >> 11) / 9007199254740992.0;
  return p->jitter_ns * sqrt(-2.0 * log(u1)) * cos(TWO_PI * u2);
}

static double edge_smooth(const port_t *p, int phys, double c)
{
  return p->phase[phys] + c * p->period + wander_time(p, c);
}

static double edge_time(const port_t *p, int phys, long long c)
{
  return edge_smooth(p, phys, (double)c) + jitter_time(p, phys, c);
}

/* Bit n of a physical lane crosses the PMA j unit intervals after the edge
 * of its word, the unit interval being the local period over 64. */
static double bit_time(const port_t *p, int phys, long long n)
{
  long long c = n / 64;
  int j = (int)(n % 64);
  double ui = (edge_smooth(p, phys, (double)(c + 1)) - edge_smooth(p, phys, (double)c)) / 64.0;

  return edge_time(p, phys, c) + j * ui;
}

void mtsu_model_set_clock_noise(double jitter_ps, double wander_ppm, double wander_us)
{
  int i;

  noise_jitter_ps = jitter_ps;
  noise_wander_ppm = wander_ppm;
  noise_wander_us = wander_us > 0.0 ? wander_us : 100.0;
  for (i = 0; i < MTSU_MODEL_PORTS; i++) {
    if (ports[i] != NULL) {
      clock_noise(ports[i]);
    }
  }
}

double mtsu_model_lane_edge(int port, int phys, long long c)
{
  return edge_time(port_of(port, __func__), phys, c);
}

/* ==========================================================================
 * Setup
 * ========================================================================== */

static void geometry_default(port_t *p)
{
  int k;
  int l;

  p->ppm = 0.0;
  p->period = 1000.0 / MTSU_MODEL_LANE_MHZ;
  for (k = 0; k < MTSU_MODEL_PCS; k++) {
    p->skew[k] = 0;
    p->pcs_phys[k] = k / MTSU_MODEL_SLOTS;
    p->pcs_slot[k] = k % MTSU_MODEL_SLOTS;
    p->slot_pcs[k / MTSU_MODEL_SLOTS][k % MTSU_MODEL_SLOTS] = k;
  }
  for (l = 0; l < MTSU_MODEL_PHYS; l++) {
    p->phase[l] = 1.0 + rng_unit(&p->rng) * p->period;
  }
  p->jitter_key = p->rng ^ 0xD1B54A32D192ED03ULL;
  clock_noise(p);
}

void mtsu_model_init(int nports, int seed)
{
  int i;

  model_ports = nports < 1 ? 1 : (nports > MTSU_MODEL_PORTS ? MTSU_MODEL_PORTS : nports);
  pick_rng = 0xD6E8FEB86659FD93ULL * (uint64_t)(seed + 1);
  model_interval = 16384;
  interval_step_count = 0;
  for (i = 0; i < MTSU_MODEL_PCS; i++) {
    marker_table[i] = marker_default[i];
  }
  for (i = 0; i < MTSU_MODEL_PORTS; i++) {
    port_t *p = ports[i];
    int f;

    if (p != NULL) {
      for (f = 0; f < p->frame_count; f++) {
        free(p->frames[f].data);
      }
      free(p->frames);
      free(p);
      ports[i] = NULL;
    }
    if (i >= model_ports) {
      continue;
    }
    p = (port_t *)calloc(1, sizeof(port_t));
    p->rng = 0x9E3779B97F4A7C15ULL * (uint64_t)(seed * 8 + i + 1) + 0x1234567ULL;
    p->scrambler = rng_next(&p->rng) & ((1ULL << 58) - 1);
    p->min_len = 64;
    p->max_len = 1518;
    p->min_gap = 1;
    p->max_gap = 2;
    p->deliver_max = 0x3FFF;
    p->loss_after_start_words = 100;
    for (f = 0; f < MTSU_MODEL_PCS; f++) {
      p->marker_flip[f] = -1;
    }
    geometry_default(p);
    ports[i] = p;
  }
  memset(epoch_known, 0, sizeof(epoch_known));
  anchor.t = 0.0;
  anchor.sec = 0;
  anchor.ns = 0.0;
  anchor_epoch = 0;
  epoch_known[0] = 1;
  epoch_sec[0] = 0;
  epoch_ns[0] = 0.0;
  tod_rate_word = 1912194135263LL;
  tod_ratio = ((double)tod_rate_word / 1099511627776.0) * MTSU_MODEL_CORE_MHZ / 1000.0;
  anchor_ratio = tod_ratio;
  anchor_rate_word = tod_rate_word;
  rate_segment_count = 0;
  mtsu_fec_init(model_ports, seed);
}

int mtsu_model_pick(int lo, int hi)
{
  return rng_range(&pick_rng, lo, hi);
}

void mtsu_model_set_marker(int lane, int m012)
{
  if (lane >= 0 && lane < MTSU_MODEL_PCS) {
    marker_table[lane] = m012 & 0xFFFFFF;
  }
}

int mtsu_model_marker(int lane)
{
  return marker_table[lane % MTSU_MODEL_PCS];
}

void mtsu_model_set_interval(int interval)
{
  model_interval = interval;
  interval_step_count = 0;
}

int mtsu_model_interval(void)
{
  return model_interval;
}

/* ==========================================================================
 * Marker schedule
 * ========================================================================== */

static void interval_step_of(long long round, long long *start, int *interval)
{
  int i;

  *start = 0;
  *interval = model_interval;
  for (i = interval_step_count - 1; i >= 0; i--) {
    if (round >= interval_steps[i].round) {
      *start = interval_steps[i].round;
      *interval = interval_steps[i].interval;
      return;
    }
  }
}

static int marker_round(long long round)
{
  long long start;
  int interval;

  if (round < 0) {
    return 0;
  }
  interval_step_of(round, &start, &interval);
  return (round - start) % interval == 0;
}

int mtsu_model_marker_round(long long round)
{
  return marker_round(round);
}

long long mtsu_model_next_marker_round(long long round)
{
  long long start;
  int interval;

  round = round < 0 ? 0 : round;
  interval_step_of(round, &start, &interval);
  return start + (round - start + interval - 1) / interval * interval;
}

long long mtsu_model_markers_through(long long round)
{
  long long count;
  int i;

  if (round < 0) {
    return 0;
  }
  if (interval_step_count == 0) {
    return round / model_interval + 1;
  }
  count = 0;
  for (i = 0; i < interval_step_count && interval_steps[i].round <= round; i++) {
    long long last = round;

    if (i + 1 < interval_step_count && interval_steps[i + 1].round <= round) {
      last = interval_steps[i + 1].round - 1;
    }
    count += (last - interval_steps[i].round) / interval_steps[i].interval + 1;
  }
  return count;
}

/* The link of every port keeps its markers up to the first marker round
 * that no port has generated yet, and from that round on sends them every
 * interval rounds. A change that has not reached its round yet is
 * replaced. */
long long mtsu_model_change_interval(int interval)
{
  long long newest = 0;
  long long round;
  int i;

  for (i = 0; i < MTSU_MODEL_PORTS; i++) {
    if (ports[i] != NULL && ports[i]->next_round > newest) {
      newest = ports[i]->next_round;
    }
  }
  if (interval_step_count == 0) {
    interval_steps[0].round = 0;
    interval_steps[0].interval = model_interval;
    interval_step_count = 1;
  }
  while (interval_step_count > 1 && interval_steps[interval_step_count - 1].round >= newest) {
    interval_step_count--;
  }
  if (interval_step_count == MAX_INTERVAL_STEPS) {
    fprintf(stderr, "mtsu_model: more than %d marker interval changes\n", MAX_INTERVAL_STEPS);
    exit(2);
  }
  round = mtsu_model_next_marker_round(newest);
  interval_steps[interval_step_count].round = round;
  interval_steps[interval_step_count].interval = interval;
  interval_step_count++;
  model_interval = interval;
  return round;
}

void mtsu_model_set_ppm(int port, double ppm)
{
  port_t *p = port_of(port, __func__);
  int l;
  double old = p->period;

  p->ppm = ppm;
  p->period = 1000.0 / (MTSU_MODEL_LANE_MHZ * (1.0 + ppm * 1e-6));
  for (l = 0; l < MTSU_MODEL_PHYS; l++) {
    p->phase[l] = 1.0 + (p->phase[l] - 1.0) * p->period / old;
  }
  clock_noise(p);
}

static int port_running(const port_t *p)
{
  int l;

  for (l = 0; l < MTSU_MODEL_PHYS; l++) {
    if (p->word[l] != 0) {
      return 1;
    }
  }
  return p->next_round != 0;
}

/* A skew change while the port runs moves the lane's content from its next
 * word on, but its positions keep the wire times of the skew in force at its
 * last marker. The first marker that the lane sends under the new skew is
 * the first position timed by it. */
static void skew_change(port_t *p, int k, int bits)
{
  long long sent = (64LL * p->word[p->pcs_phys[k]] - p->pcs_slot[k] + MTSU_MODEL_SLOTS - 1) /
                   MTSU_MODEL_SLOTS;
  long long round = sent - bits;
  int n = p->timing_count[k];

  if (!port_running(p)) {
    p->skew[k] = bits;
    p->timing_count[k] = 0;
    return;
  }

  round = round <= 0 ? 0 : (round + BLOCK_BITS - 1) / BLOCK_BITS;
  round = mtsu_model_next_marker_round(round);
  if (n == 0) {
    p->timing[k][0].round = 0;
    p->timing[k][0].skew = p->skew[k];
    n = 1;
  }

  /* drop steps whose marker is still to be sent or is sent again */
  while (n > 0 && (p->timing[k][n - 1].round * BLOCK_BITS + p->timing[k][n - 1].skew >= sent ||
                   p->timing[k][n - 1].round >= round)) {
    n--;
  }
  if (n == MAX_SKEW_STEPS) {
    fprintf(stderr, "mtsu_model: more than %d skew changes on PCS lane %d\n",
            MAX_SKEW_STEPS, k);
    exit(2);
  }
  p->timing[k][n].round = round;
  p->timing[k][n].skew = bits;
  p->timing_count[k] = n + 1;
  p->skew[k] = bits;
}

void mtsu_model_set_skew(int port, int pcs_lane, int bits)
{
  skew_change(port_of(port, __func__), pcs_lane, bits);
}

void mtsu_model_random_skew(int port, int max_blocks)
{
  port_t *p = port_of(port, __func__);
  int k;
  int span = max_blocks > 1 ? (max_blocks - 1) * BLOCK_BITS : 0;

  for (k = 0; k < MTSU_MODEL_PCS; k++) {
    p->skew[k] = rng_range(&p->rng, 0, span);
  }
  p->skew[rng_range(&p->rng, 0, MTSU_MODEL_PCS - 1)] = 0;
}

void mtsu_model_set_assign(int port, int pcs_lane, int phys, int slot)
{
  port_t *p = port_of(port, __func__);

  p->pcs_phys[pcs_lane] = phys;
  p->pcs_slot[pcs_lane] = slot;
  p->slot_pcs[phys][slot] = pcs_lane;
}

void mtsu_model_random_assign(int port)
{
  port_t *p = port_of(port, __func__);
  int order[MTSU_MODEL_PCS];
  int i;

  for (i = 0; i < MTSU_MODEL_PCS; i++) {
    order[i] = i;
  }
  for (i = MTSU_MODEL_PCS - 1; i > 0; i--) {
    int j = rng_range(&p->rng, 0, i);
    int t = order[i];
    order[i] = order[j];
    order[j] = t;
  }
  for (i = 0; i < MTSU_MODEL_PCS; i++) {
    mtsu_model_set_assign(port, order[i], i / MTSU_MODEL_SLOTS, i % MTSU_MODEL_SLOTS);
  }
}

void mtsu_model_set_phase(int port, int phys, double phase_ns)
{
  port_of(port, __func__)->phase[phys] = phase_ns;
}

double mtsu_model_lane_period(int port)
{
  return port_of(port, __func__)->period;
}

double mtsu_model_lane_phase(int port, int phys)
{
  return port_of(port, __func__)->phase[phys];
}

/* ==========================================================================
 * Wire time
 * ========================================================================== */

static double skewed_time(const port_t *p, int k, long long round, int skew)
{
  long long n = 5LL * (round * BLOCK_BITS + skew) + p->pcs_slot[k];

  return bit_time(p, p->pcs_phys[k], n);
}

/* wire time of a block of the lane's content, with its skew as it stands */
static double block_time(const port_t *p, int k, long long round)
{
  return skewed_time(p, k, round, p->skew[k]);
}

/* wire time of a position, counted from the lane's last marker */
static double position_time(const port_t *p, int k, long long round)
{
  int skew = p->skew[k];
  int i;

  for (i = p->timing_count[k] - 1; i >= 0; i--) {
    if (round >= p->timing[k][i].round) {
      skew = p->timing[k][i].skew;
      break;
    }
  }
  return skewed_time(p, k, round, skew);
}

static double round_time(const port_t *p, long long round)
{
  double w = position_time(p, 0, round);
  int k;

  for (k = 1; k < MTSU_MODEL_PCS; k++) {
    double t = position_time(p, k, round);
    if (t < w) {
      w = t;
    }
  }
  return w;
}

double mtsu_model_round_time(int port, long long round)
{
  return round_time(port_of(port, __func__), round);
}

/* Wire time of the first marker of one PCS lane at or after t_ns, with the
 * lane's skew as it stands. */
double mtsu_model_next_marker_time(int port, int pcs_lane, double t_ns)
{
  const port_t *p = port_of(port, __func__);
  double round_ns = 5.0 * BLOCK_BITS * p->period / 64.0;
  long long r = (long long)floor((t_ns - p->phase[0]) / round_ns) - SKEW_MARGIN_ROUNDS;

  r = mtsu_model_next_marker_round(r);
  while (block_time(p, pcs_lane, r) < t_ns) {
    r = mtsu_model_next_marker_round(r + 1);
  }
  return block_time(p, pcs_lane, r);
}

double mtsu_model_skew_ns(int port)
{
  const port_t *p = port_of(port, __func__);
  double lo = block_time(p, 0, 0);
  double hi = lo;
  int k;

  for (k = 1; k < MTSU_MODEL_PCS; k++) {
    double t = block_time(p, k, 0);
    lo = t < lo ? t : lo;
    hi = t > hi ? t : hi;
  }
  return hi - lo;
}

int mtsu_model_earliest_phys(int port)
{
  const port_t *p = port_of(port, __func__);
  double w = block_time(p, 0, 0);
  int best = 0;
  int k;

  for (k = 1; k < MTSU_MODEL_PCS; k++) {
    if (block_time(p, k, 0) < w) {
      w = block_time(p, k, 0);
      best = k;
    }
  }
  return p->pcs_phys[best];
}

int mtsu_model_deepest_lane(int port)
{
  const port_t *p = port_of(port, __func__);
  double w = block_time(p, 0, 0);
  int best = 0;
  int k;

  for (k = 1; k < MTSU_MODEL_PCS; k++) {
    if (block_time(p, k, 0) > w) {
      w = block_time(p, k, 0);
      best = k;
    }
  }
  return best;
}

int mtsu_model_lane_phys(int port, int pcs_lane)
{
  return port_of(port, __func__)->pcs_phys[pcs_lane];
}

/* Blocks by which one PCS lane leads the latest PCS lane of its port at the
 * PMA, in the round now being sent. */
double mtsu_model_lane_lead(int port, int pcs_lane)
{
  const port_t *p = port_of(port, __func__);
  long long r = p->next_round;
  double latest = block_time(p, 0, r);
  double own = block_time(p, pcs_lane, r);
  int k;

  for (k = 1; k < MTSU_MODEL_PCS; k++) {
    double t = block_time(p, k, r);
    latest = t > latest ? t : latest;
  }
  return (latest - own) / (block_time(p, pcs_lane, r + 1) - own);
}

/* ==========================================================================
 * Block encoding
 * ========================================================================== */

static block_t idle_block(void)
{
  block_t b;

  b.hdr = HDR_CTRL;
  b.payload = BT_IDLE;
  return b;
}

static block_t error_block(void)
{
  block_t b = idle_block();
  int i;

  for (i = 0; i < 8; i++) {
    b.payload |= (uint64_t)CTRL_ERROR << (8 + 7 * i);
  }
  return b;
}

static block_t start_block(void)
{
  block_t b;
  int i;

  b.hdr = HDR_CTRL;
  b.payload = BT_START;
  for (i = 1; i < 7; i++) {
    b.payload |= (uint64_t)0x55 << (8 * i);
  }
  b.payload |= (uint64_t)0xD5 << 56;
  return b;
}

static block_t marker_block(int lane, uint8_t bip)
{
  block_t b;
  uint64_t m = (uint64_t)marker_table[lane];
  uint64_t inv = ~m & 0xFFFFFFu;

  b.hdr = HDR_CTRL;
  b.payload = m | ((uint64_t)bip << 24) | (inv << 32) | ((uint64_t)(uint8_t)~bip << 56);
  return b;
}

static int block_bit(const block_t *b, int i)
{
  if (i < 2) {
    return (b->hdr >> i) & 1;
  }
  return (int)((b->payload >> (i - 2)) & 1u);
}

static uint8_t bip_fold(uint8_t bip, const block_t *b)
{
  int i;

  for (i = 0; i < BLOCK_BITS; i++) {
    if (block_bit(b, i)) {
      int pos = i < 2 ? 3 + i : (i - 2) % 8;
      bip ^= (uint8_t)(1u << pos);
    }
  }
  return bip;
}

static uint64_t scramble(uint64_t *state, uint64_t payload)
{
  uint64_t s = *state;
  uint64_t out = 0;
  int i;

  for (i = 0; i < 64; i++) {
    uint64_t bit = ((payload >> i) ^ (s >> 38) ^ (s >> 57)) & 1u;
    out |= bit << i;
    s = ((s << 1) | bit) & ((1ULL << 58) - 1);
  }
  *state = s;
  return out;
}

/* ==========================================================================
 * Frame generator
 * ========================================================================== */

/* a control block ahead of lane in its transcoded block, in RS-FEC mode */
static int ctrl_before(const port_t *p, long long round, int lane)
{
  const block_t *row = p->ring[round % RING_ROUNDS];
  int k;

  for (k = lane - lane % 4; k < lane; k++) {
    if (row[k].hdr == HDR_CTRL) {
      return 1;
    }
  }
  return 0;
}

static void frame_new(port_t *p, int len, long long round, int lane, int options)
{
  frame_t *f;
  int i;
  uint32_t fcs;

  if (p->frame_count == p->frame_alloc) {
    p->frame_alloc = p->frame_alloc ? 2 * p->frame_alloc : 1024;
    p->frames = (frame_t *)realloc(p->frames, sizeof(frame_t) * (size_t)p->frame_alloc);
  }
  f = &p->frames[p->frame_count];
  f->len = len;
  f->data = (uint8_t *)malloc((size_t)(len > 0 ? len : 1));
  for (i = 0; i < len - 4; i++) {
    f->data[i] = (uint8_t)rng_next(&p->rng);
  }
  for (i = 0; i < len && len < 4; i++) {
    f->data[i] = (uint8_t)rng_next(&p->rng);
  }
  if (len >= 4) {
    fcs = mtsu_fcs_of(f->data, len - 4);
    for (i = 0; i < 4; i++) {
      f->data[len - 4 + i] = (uint8_t)(fcs >> (8 * i));
    }
  }
  f->fails_whole = mtsu_fcs_fails(f->data, len);
  f->fails_cut = mtsu_fcs_fails(f->data, len < CUT_BYTES ? len : CUT_BYTES);
  f->first_block = p->block_now;
  f->last_block = -1;
  f->cut_bytes = CUT_BYTES;
  f->end_kind = -1;
  f->round = round;
  f->lane = lane;
  f->wire = round_time(p, round) + lane * MTSU_MODEL_AGG_NS;
  f->flags = 0;
  if (options & (MTSU_DIR_ERR_AFTER_START | MTSU_DIR_TERM_EMPTY) || len == 0) {
    f->flags |= MTSU_FR_CANCEL;
  }
  if (options & MTSU_DIR_ERR_MID) {
    f->flags |= MTSU_FR_ERR;
  }
  if (options & MTSU_DIR_LOSS_AFTER_START) {
    f->flags |= MTSU_FR_LOOSE;
  }
  if (p->last_term) {
    f->flags |= MTSU_FR_AFTER_TERM;
  }
  if (marker_round(round - 1)) {
    f->flags |= MTSU_FR_MARKER_GAP;
  }
  p->frame_index = p->frame_count;
  p->frame_count++;
}

/* Frames near a loss may be cut or lost. The window opens a deskew span
 * before the loss and closes three marker intervals after it. */
static void loss_add(port_t *p, int phys, long long first, long long words)
{
  double from = p->phase[phys] + (double)first * p->period;
  double to = from + (double)words * p->period;

  if (p->loss_count[phys] < MAX_LOSS) {
    p->loss[phys][p->loss_count[phys]].first = first;
    p->loss[phys][p->loss_count[phys]].last = first + words - 1;
    p->loss_count[phys]++;
  }
  if (p->window_count < MAX_WINDOWS) {
    p->windows[p->window_count][0] = from - 200.0 - 12.8 * 140.0;
    p->windows[p->window_count][1] = to + 3.0 * 12.8 * model_interval + 2000.0;
    p->window_count++;
  }
}

/* ==========================================================================
 * Control block mix
 * ========================================================================== */

#define BT_ORDERED    0x4Bu
#define LONG_GAP      12

static const uint8_t undecoded_type[4] = {0x2D, 0x33, 0x55, 0x66};

static const int cut_accepted[] = {
  MTSU_CTRL_IDLE, MTSU_CTRL_ERROR, MTSU_CTRL_LOCAL_FAULT, MTSU_CTRL_REMOTE_FAULT, MTSU_CTRL_START
};

static const int cut_undecoded[] = {
  MTSU_CTRL_TYPE_2D, MTSU_CTRL_TYPE_33, MTSU_CTRL_TYPE_55, MTSU_CTRL_TYPE_66
};

static block_t control_block(port_t *p, int kind)
{
  block_t b;
  int bytes;
  int i;

  b.hdr = HDR_CTRL;
  switch (kind) {
  case MTSU_CTRL_IDLE:
    return idle_block();
  case MTSU_CTRL_ERROR:
    if (rng_range(&p->rng, 0, 1) == 0) {
      return error_block();
    }
    b.payload = BT_IDLE | ((uint64_t)CTRL_ERROR << (8 + 7 * rng_range(&p->rng, 0, 7)));
    return b;
  case MTSU_CTRL_LOCAL_FAULT:
  case MTSU_CTRL_REMOTE_FAULT:
    /* sequence ordered set, O code 0, fault code in the third data byte */
    b.payload = BT_ORDERED | ((uint64_t)(kind == MTSU_CTRL_LOCAL_FAULT ? 1 : 2) << 24);
    return b;
  case MTSU_CTRL_START:
    return start_block();
  default:
    break;
  }
  if (kind < MTSU_CTRL_TYPE_2D) {
    bytes = kind - MTSU_CTRL_TERM;
    b.payload = term_type[bytes];
    for (i = 0; i < bytes; i++) {
      b.payload |= (uint64_t)(uint8_t)rng_next(&p->rng) << (8 * (i + 1));
    }
    return b;
  }
  b.payload = undecoded_type[kind - MTSU_CTRL_TYPE_2D] | (rng_next(&p->rng) << 8);
  return b;
}

/* kind of one gap block, idle about a quarter of the time */
static int gap_draw(port_t *p)
{
  int accepted = (p->mix.mode & MTSU_CTRL_ACCEPTED) != 0;
  int r = rng_range(&p->rng, 0, 11);

  if ((p->mix.mode & MTSU_CTRL_UNDECODED) && (!accepted || (r & 1))) {
    r = rng_range(&p->rng, 0, 5);
    return r < 2 ? MTSU_CTRL_IDLE : MTSU_CTRL_TYPE_2D + r - 2;
  }
  if (r < 3) {
    return MTSU_CTRL_IDLE;
  }
  if (r < 5) {
    return MTSU_CTRL_ERROR;
  }
  if (r < 7) {
    return MTSU_CTRL_LOCAL_FAULT;
  }
  if (r < 9) {
    return MTSU_CTRL_REMOTE_FAULT;
  }
  return MTSU_CTRL_TERM + rng_range(&p->rng, 0, 7);
}

/* Cut kinds are taken in turn, and each full round of them moves the
 * target position on by one. */
static int cut_draw(port_t *p, int *target)
{
  int turn = p->mix.cut_turn++;
  int na = (int)(sizeof(cut_accepted) / sizeof(cut_accepted[0]));
  int nu = (int)(sizeof(cut_undecoded) / sizeof(cut_undecoded[0]));
  int n = 0;
  int i;

  n += (p->mix.mode & MTSU_CTRL_ACCEPTED) ? na : 0;
  n += (p->mix.mode & MTSU_CTRL_UNDECODED) ? nu : 0;
  *target = (turn / n) % 4;
  i = turn % n;
  if (p->mix.mode & MTSU_CTRL_ACCEPTED) {
    if (i < na) {
      return cut_accepted[i];
    }
    i -= na;
  }
  return cut_undecoded[i];
}

static int mix_note(port_t *p, long long round, int lane, int kind)
{
  int position = lane % 4;
  int first = !ctrl_before(p, round, lane);

  p->mix.any[kind][position]++;
  if (first) {
    p->mix.first[kind][position]++;
  }
  return kind * 8 + position * 2 + first;
}

/* a block outside frames, and the error blocks among them per block and
 * per word */
static void mix_stray(port_t *p, long long round, int lane, int kind)
{
  long long word = round * 5 + lane / 4;

  p->mix.outside[kind]++;
  if (kind == MTSU_CTRL_IDLE || kind == MTSU_CTRL_LOCAL_FAULT ||
      kind == MTSU_CTRL_REMOTE_FAULT) {
    return;
  }
  p->mix.counts[MTSU_CTRL_ERROR_BLOCKS]++;
  if (word != p->mix.error_word) {
    p->mix.counts[MTSU_CTRL_ERROR_WORDS]++;
    p->mix.error_word = word;
  }
}

/* The frame ends at this block, and its gap is filled with one kind or a
 * draw per block. Now and then a long fault sequence fills it instead. */
static void mix_end(port_t *p, long long round, int lane, int kind)
{
  frame_t *f = &p->frames[p->frame_index];

  p->in_frame = 0;
  f->last_block = p->block_now;
  f->end_kind = mix_note(p, round, lane, kind);
  p->gap_left = p->frame_gap;
  p->mix.gap_kind = -1;
  if (p->gap_left > 0 && rng_range(&p->rng, 0, 2) == 0) {
    p->mix.gap_kind = gap_draw(p);
  }
  if ((p->mix.mode & MTSU_CTRL_ACCEPTED) && rng_range(&p->rng, 0, 11) == 0) {
    p->gap_left = LONG_GAP;
    p->mix.gap_kind = rng_range(&p->rng, 0, 1) ? MTSU_CTRL_LOCAL_FAULT : MTSU_CTRL_REMOTE_FAULT;
  }
}

/* Half of the frames end after 0 to 10 data blocks. Most of those cuts
 * stand at the target position with only data blocks ahead of them in the
 * word, so the cut is the word's first control block. */
static block_t mix_start(port_t *p, long long round, int lane, int note)
{
  frame_t *f;
  int target;
  int blocks;

  frame_new(p, rng_range(&p->rng, p->min_len, p->max_len), round, lane, 0);
  f = &p->frames[p->frame_index];
  p->frame_options = 0;
  p->frame_gap = rng_range(&p->rng, p->min_gap, p->max_gap);
  p->in_frame = 1;
  p->frame_pos = 0;
  p->mix.cut_blocks = -1;
  if (note) {
    mix_note(p, round, lane, MTSU_CTRL_START);
  }
  if (p->mix.stopping || rng_range(&p->rng, 0, 1) != 0) {
    return start_block();
  }

  p->mix.cut_kind = cut_draw(p, &target);
  blocks = ((target - lane % 4 - 1) % 4 + 4) % 4;
  while (blocks < target || blocks == 0) {
    blocks += 4;
  }
  if (rng_range(&p->rng, 0, 7) == 0) {
    blocks = 0;
  } else if (rng_range(&p->rng, 0, 3) == 0) {
    blocks = rng_range(&p->rng, 1, 3);
  } else if (rng_range(&p->rng, 0, 1) == 0 && 8 * (blocks + 4) <= f->len) {
    blocks += 4;
  }
  if (8 * blocks > f->len) {
    blocks = f->len / 8;
  }
  p->mix.cut_blocks = blocks;
  f->cut_bytes = 8 * blocks;
  f->fails_cut = mtsu_fcs_fails(f->data, f->cut_bytes);
  f->flags |= blocks == 0 ? MTSU_FR_CANCEL : MTSU_FR_ERR;
  p->mix.counts[MTSU_CTRL_CUT]++;
  p->mix.counts[blocks == 0 ? MTSU_CTRL_CANCELLED : MTSU_CTRL_ENDED_ERR]++;
  return start_block();
}

/* Next block of a frame body: eight data bytes, or a terminate block
 * with the 0 to 7 bytes that are left. */
static block_t body_block(port_t *p, const frame_t *f)
{
  int left = f->len - p->frame_pos;
  int count = left >= 8 ? 8 : left;
  int shift = left >= 8 ? 0 : 8;
  block_t b;
  int i;

  b.hdr = left >= 8 ? HDR_DATA : HDR_CTRL;
  b.payload = left >= 8 ? 0 : term_type[left];
  for (i = 0; i < count; i++) {
    b.payload |= (uint64_t)f->data[p->frame_pos + i] << (8 * i + shift);
  }
  p->frame_pos += count;
  return b;
}

/* A start that cuts a frame opens the next one, so it is always recorded
 * as a frame, even once the traffic or the mix is turned off. */
static block_t mix_block(port_t *p, long long round, int lane)
{
  block_t b;
  int kind;

  /* frame body */
  if (p->in_frame) {
    frame_t *f = &p->frames[p->frame_index];
    int left = f->len - p->frame_pos;

    if (p->mix.cut_blocks >= 0 && p->frame_pos == 8 * p->mix.cut_blocks) {
      kind = p->mix.cut_kind;
      mix_end(p, round, lane, kind);
      if (kind == MTSU_CTRL_START) {
        return mix_start(p, round, lane, 0);
      }
      return control_block(p, kind);
    }
    b = body_block(p, f);
    if (left < 8) {
      mix_end(p, round, lane, MTSU_CTRL_TERM + left);
    }
    return b;
  }

  /* gap */
  if (p->gap_left > 0) {
    p->gap_left--;
    kind = p->mix.gap_kind >= 0 ? p->mix.gap_kind : gap_draw(p);
    mix_note(p, round, lane, kind);
    mix_stray(p, round, lane, kind);
    return control_block(p, kind);
  }

  /* next start */
  if (p->mix.stopping) {
    p->mix.mode = MTSU_CTRL_OFF;
    p->mix.stopping = 0;
    return idle_block();
  }
  if (!p->enable) {
    return idle_block();
  }
  return mix_start(p, round, lane, 1);
}

static block_t aggregate_block(port_t *p, int port, long long round, int lane)
{
  block_t b;

  if (p->mix.mode != MTSU_CTRL_OFF) {
    return mix_block(p, round, lane);
  }

  /* frame body */
  if (p->in_frame) {
    frame_t *f = &p->frames[p->frame_index];
    int left = f->len - p->frame_pos;

    if (p->frame_options & (MTSU_DIR_ERR_AFTER_START | MTSU_DIR_TERM_EMPTY)) {
      p->in_frame = 0;
      f->last_block = p->block_now;
      p->gap_left = p->frame_gap;
      if (p->frame_options & MTSU_DIR_TERM_EMPTY) {
        b.hdr = HDR_CTRL;
        b.payload = term_type[0];
        return b;
      }
      return error_block();
    }
    if ((p->frame_options & MTSU_DIR_ERR_MID) && p->frame_pos >= CUT_BYTES) {
      p->in_frame = 0;
      f->last_block = p->block_now;
      p->gap_left = p->frame_gap;
      return error_block();
    }
    b = body_block(p, f);
    if (left < 8) {
      p->in_frame = 0;
      f->last_block = p->block_now;
      p->gap_left = p->frame_gap;
    }
    return b;
  }

  /* inter-frame gap */
  if (p->gap_left > 0) {
    p->gap_left--;
    return idle_block();
  }

  /* next start, directed frames first */
  if (p->directed_count > 0) {
    directed_t *d = &p->directed[p->directed_head];

    if ((d->options & MTSU_DIR_AFTER_MARKER) && !marker_round(round - 1)) {
      return idle_block();
    }
    if ((d->options & MTSU_DIR_LAST_LANE) && mtsu_fec_on(port)) {
      int fec_lane = mtsu_fec_start_lane(port, round, lane, ctrl_before(p, round, lane));

      /* the first transcoded block after the marker group holds lanes 0 to 3 */
      if (((d->options & MTSU_DIR_AFTER_MARKER) && lane >= 4) ||
          fec_lane != mtsu_fec_deepest_lane(port)) {
        return idle_block();
      }
    } else if ((d->options & MTSU_DIR_LAST_LANE) && lane != mtsu_model_deepest_lane(port)) {
      return idle_block();
    }
    frame_new(p, d->len, round, lane, d->options);
    p->frame_options = d->options;
    p->frame_gap = d->gap;
    p->directed_head = (p->directed_head + 1) % MAX_DIRECTED;
    p->directed_count--;
  } else if (p->enable) {
    frame_new(p, rng_range(&p->rng, p->min_len, p->max_len), round, lane, 0);
    p->frame_options = 0;
    p->frame_gap = rng_range(&p->rng, p->min_gap, p->max_gap);
  } else {
    return idle_block();
  }
  p->in_frame = 1;
  p->frame_pos = 0;

  /* lane loss from the next round of the start lane */
  if (p->frame_options & MTSU_DIR_LOSS_AFTER_START) {
    int phys = p->pcs_phys[lane];
    double n = 5.0 * ((double)(round + 1) * BLOCK_BITS + p->skew[lane]) + p->pcs_slot[lane];
    loss_add(p, phys, (long long)(n / 64.0), p->loss_after_start_words);
  }
  return start_block();
}

/* Markers are removed before decoding, so a start keeps its terminate
 * neighbour across a marker round. */
static block_t next_block(port_t *p, int port, long long round, int lane)
{
  block_t b = aggregate_block(p, port, round, lane);
  int i;

  p->last_term = 0;
  for (i = 0; i < 8; i++) {
    if (b.hdr == HDR_CTRL && (b.payload & 0xFFu) == term_type[i]) {
      p->last_term = 1;
    }
  }
  return b;
}

static void round_generate(port_t *p, int port)
{
  long long r = p->next_round;
  block_t *row = p->ring[r % RING_ROUNDS];
  int k;

  if (marker_round(r)) {
    for (k = 0; k < MTSU_MODEL_PCS; k++) {
      row[k] = marker_block(k, p->bip[k]);
      p->bip[k] = bip_fold(0, &row[k]);
      if (p->marker_flip[k] >= 0) {
        int bit = p->marker_flip[k];
        if (bit < 2) {
          row[k].hdr ^= (uint8_t)(1u << bit);
        } else {
          row[k].payload ^= 1ULL << (bit - 2);
        }
        p->marker_flip[k] = -1;
      }
    }
  } else {
    for (k = 0; k < MTSU_MODEL_PCS; k++) {
      block_t b = next_block(p, port, r, k);
      b.payload = scramble(&p->scrambler, b.payload);
      row[k] = b;
      p->bip[k] = bip_fold(p->bip[k], &row[k]);
      p->block_now++;
    }

    /* RS-FEC wire times of the round's starts */
    if (mtsu_fec_on(port)) {
      int f;

      for (f = p->frame_count - 1; f >= 0 && p->frames[f].round == r; f--) {
        int lane = p->frames[f].lane;
        p->frames[f].wire = mtsu_fec_start_wire(port, r, lane, ctrl_before(p, r, lane));
      }
    }
  }
  p->next_round++;
}

void mtsu_model_traffic(int port, int enable, int min_len, int max_len,
                        int min_gap, int max_gap)
{
  port_t *p = port_of(port, __func__);

  p->enable = enable;
  p->min_len = min_len;
  p->max_len = max_len;
  p->min_gap = min_gap;
  p->max_gap = max_gap;
}

void mtsu_model_directed(int port, int len, int gap, int options)
{
  port_t *p = port_of(port, __func__);

  if (p->directed_count < MAX_DIRECTED) {
    directed_t *d = &p->directed[(p->directed_head + p->directed_count) % MAX_DIRECTED];
    d->len = len;
    d->gap = gap;
    d->options = options;
    p->directed_count++;
  }
}

void mtsu_model_set_max_len(int port, int max_len)
{
  port_of(port, __func__)->deliver_max = max_len;
}

void mtsu_model_marker_error(int port, int pcs_lane, int bit)
{
  port_of(port, __func__)->marker_flip[pcs_lane] = bit;
}

/* The descrambler carries an inverted payload bit of aggregate block B into
 * the bits 39 and 58 places later, so blocks B and B + 1 may change. A sync
 * header bit spoils its own block only. */
static void flip_add(port_t *p, int phys, long long n)
{
  int k = p->slot_pcs[phys][n % MTSU_MODEL_SLOTS];
  long long b = n / MTSU_MODEL_SLOTS - p->skew[k];
  long long round = b / BLOCK_BITS;
  int bit = (int)(b % BLOCK_BITS);
  long long block = (round - mtsu_model_markers_through(round)) * MTSU_MODEL_PCS + k;
  hit_t *h = &p->hits[p->hit_count];

  p->flips[phys][p->flip_count[phys]++] = n;
  if (b < 0 || marker_round(round)) {
    return;
  }
  h->first = block;
  h->last = bit < 2 ? block : (block * 64 + (bit - 2) + 58) / 64;
  p->hit_count++;
}

/* A line bit of one physical lane a little ahead of its current word */
static long long draw_line_bit(port_t *p, int phys)
{
  return (p->word[phys] + 16) * 64 + rng_range(&p->rng, 0, 64 * 1024);
}

/* Bit of line bit n within its PCS lane's stream, negative before the lane
 * starts */
static long long lane_bit(const port_t *p, int phys, long long n)
{
  int k = p->slot_pcs[phys][n % MTSU_MODEL_SLOTS];

  return n / MTSU_MODEL_SLOTS - p->skew[k];
}

/* A line bit outside marker rounds and past the start of its PCS lane, so
 * marker lock never sees it. */
static int data_line_bit(const port_t *p, int phys, long long n)
{
  long long b = lane_bit(p, phys, n);

  return b >= 0 && !marker_round(b / BLOCK_BITS);
}

void mtsu_model_bit_error(int port, int phys, int count)
{
  port_t *p = port_of(port, __func__);
  int i;

  for (i = 0; i < count && p->flip_count[phys] < MAX_FLIPS; i++) {
    flip_add(p, phys, draw_line_bit(p, phys));
  }
}

/* Payload bits only, outside marker rounds, so block lock and marker lock
 * never see the error. */
void mtsu_model_data_bit_error(int port, int phys, int count)
{
  port_t *p = port_of(port, __func__);
  int i;

  for (i = 0; i < count && p->flip_count[phys] < MAX_FLIPS; i++) {
    long long n;

    do {
      n = draw_line_bit(p, phys);
    } while (!data_line_bit(p, phys, n) || lane_bit(p, phys, n) % BLOCK_BITS < 2);
    flip_add(p, phys, n);
  }
}

/* One sync-header bit, which turns its block into an error block. */
void mtsu_model_header_error(int port, int phys, int count)
{
  port_t *p = port_of(port, __func__);
  int i;

  for (i = 0; i < count && p->flip_count[phys] < MAX_FLIPS; i++) {
    long long n;

    do {
      n = draw_line_bit(p, phys);
    } while (!data_line_bit(p, phys, n) || lane_bit(p, phys, n) % BLOCK_BITS >= 2);
    flip_add(p, phys, n);
  }
}

/* Consecutive line bits of one physical lane, which spread over its five
 * PCS lanes and may reach sync headers. */
void mtsu_model_burst_error(int port, int phys, int bits)
{
  port_t *p = port_of(port, __func__);
  long long n;
  int clear;
  int i;

  if (p->flip_count[phys] + bits > MAX_FLIPS) {
    return;
  }
  do {
    n = draw_line_bit(p, phys);
    clear = 1;
    for (i = 0; i < bits; i++) {
      clear &= data_line_bit(p, phys, n + i);
    }
  } while (!clear);
  for (i = 0; i < bits; i++) {
    flip_add(p, phys, n + i);
  }
}

/* PCS lane of the least skew, whose blocks set the wire time of a round */
int mtsu_model_earliest_lane(int port)
{
  const port_t *p = port_of(port, __func__);
  int best = 0;
  int k;

  for (k = 1; k < MTSU_MODEL_PCS; k++) {
    if (block_time(p, k, 1) < block_time(p, best, 1)) {
      best = k;
    }
  }
  return best;
}

/* whole blocks added to one PCS lane's skew while the port runs */
void mtsu_model_block_slip(int port, int pcs_lane, int blocks)
{
  port_t *p = port_of(port, __func__);

  skew_change(p, pcs_lane, p->skew[pcs_lane] + blocks * BLOCK_BITS);
}

void mtsu_model_lane_loss(int port, int phys, int blocks)
{
  port_t *p = port_of(port, __func__);
  long long words = ((long long)blocks * BLOCK_BITS * MTSU_MODEL_SLOTS + 63) / 64;

  loss_add(p, phys, p->word[phys], words);
}

void mtsu_model_loose_window(int port, double from_ns, double to_ns)
{
  port_t *p = port_of(port, __func__);

  if (p->window_count < MAX_WINDOWS) {
    p->windows[p->window_count][0] = from_ns;
    p->windows[p->window_count][1] = to_ns;
    p->window_count++;
  }
}

void mtsu_model_loose_close(int port, double to_ns)
{
  port_t *p = port_of(port, __func__);
  int i;

  for (i = 0; i < p->window_count; i++) {
    if (p->windows[i][1] > to_ns) {
      p->windows[i][1] = to_ns;
    }
  }
}

void mtsu_model_control_mix(int port, int mode)
{
  port_t *p = port_of(port, __func__);

  if (mode == MTSU_CTRL_OFF) {
    p->mix.stopping = p->mix.mode != MTSU_CTRL_OFF;
    return;
  }
  if (p->mix.mode == MTSU_CTRL_OFF) {
    p->mix.cut_blocks = -1;
    p->mix.gap_kind = -1;
    p->mix.error_word = -1;
  }
  p->mix.mode = mode;
  p->mix.stopping = 0;
}

int mtsu_model_control_count(int port, int what)
{
  const port_t *p = port_of(port, __func__);

  return what >= 0 && what < MTSU_CTRL_COUNTS ? p->mix.counts[what] : 0;
}

/* zero for a port that is not built, so a monitor may ask before the model
 * starts */
int mtsu_model_control_seen(int port, int kind, int position, int first)
{
  const port_t *p;

  if (port < 0 || port >= MTSU_MODEL_PORTS || ports[port] == NULL || kind < 0 ||
      kind >= MTSU_CTRL_KINDS || position < 0 || position > 3) {
    return 0;
  }
  p = ports[port];
  return first ? p->mix.first[kind][position] : p->mix.any[kind][position];
}

int mtsu_model_control_outside(int port, int kind)
{
  const port_t *p = port_of(port, __func__);

  return kind >= 0 && kind < MTSU_CTRL_KINDS ? p->mix.outside[kind] : 0;
}

int mtsu_model_frame_end_kind(int port, int index)
{
  const port_t *p = port_of(port, __func__);

  return index >= 0 && index < p->frame_count ? p->frames[index].end_kind : -1;
}

/* ==========================================================================
 * Lane words
 * ========================================================================== */

static const block_t *round_block(port_t *p, int port, long long round, int lane)
{
  while (p->next_round <= round) {
    round_generate(p, port);
  }
  return &p->ring[round % RING_ROUNDS][lane];
}

long long mtsu_model_lane_word(int port, int phys, int *valid)
{
  port_t *p = port_of(port, __func__);
  long long c = p->word[phys];
  uint64_t word = 0;
  int j;
  int i;

  p->word[phys]++;

  for (i = 0; i < p->loss_count[phys]; i++) {
    if (c >= p->loss[phys][i].first && c <= p->loss[phys][i].last) {
      *valid = 0;
      return (long long)rng_next(&p->rng);
    }
  }
  *valid = 1;

  if (mtsu_fec_on(port)) {
    return mtsu_fec_lane_bits(port, phys, c);
  }

  for (j = 0; j < 64; j++) {
    long long n = 64 * c + j;
    long long m = n / MTSU_MODEL_SLOTS;
    int k = p->slot_pcs[phys][n % MTSU_MODEL_SLOTS];
    long long b = m - p->skew[k];
    int bit;

    if (b < 0) {
      bit = (int)(rng_next(&p->rng) & 1u);
    } else {
      bit = block_bit(round_block(p, port, b / BLOCK_BITS, k), (int)(b % BLOCK_BITS));
    }
    word |= (uint64_t)bit << j;
  }

  for (i = 0; i < p->flip_count[phys]; i++) {
    long long n = p->flips[phys][i];
    if (n >= 64 * c && n < 64 * c + 64) {
      word ^= 1ULL << (n - 64 * c);
    }
  }
  return (long long)word;
}

/* ==========================================================================
 * Frames
 * ========================================================================== */

int mtsu_model_frame_count(int port)
{
  return port_of(port, __func__)->frame_count;
}

int mtsu_model_frame_len(int port, int index)
{
  const port_t *p = port_of(port, __func__);
  const frame_t *f = &p->frames[index];

  if (f->flags & MTSU_FR_CANCEL) {
    return 0;
  }
  if (f->flags & MTSU_FR_ERR) {
    return f->cut_bytes;
  }
  return f->len > p->deliver_max ? p->deliver_max : f->len;
}

/* Bit errors make a frame's bytes unknown. Otherwise the delivered bytes are
 * known, and so is the outcome of their FCS check. */
int mtsu_model_frame_flags(int port, int index)
{
  const port_t *p = port_of(port, __func__);
  const frame_t *f = &p->frames[index];
  long long last = f->last_block < 0 ? p->block_now : f->last_block;
  int flags = f->flags;
  int i;

  if (!(flags & (MTSU_FR_CANCEL | MTSU_FR_ERR)) && f->len > p->deliver_max) {
    flags |= MTSU_FR_TRUNC | MTSU_FR_ERR;
  }
  if (!(flags & MTSU_FR_CANCEL)) {
    if ((flags & MTSU_FR_TRUNC) || ((flags & MTSU_FR_ERR) ? f->fails_cut : f->fails_whole)) {
      flags |= MTSU_FR_FCS | MTSU_FR_ERR;
    }
  }
  for (i = 0; i < p->window_count; i++) {
    if (f->wire >= p->windows[i][0] && f->wire <= p->windows[i][1]) {
      flags |= MTSU_FR_LOOSE;
    }
  }
  for (i = 0; i < p->hit_count; i++) {
    if (p->hits[i].last >= f->first_block && p->hits[i].first <= last) {
      flags |= MTSU_FR_HIT;
    }
  }
  return flags;
}

long long mtsu_model_frame_qword(int port, int index, int qword)
{
  const frame_t *f = &port_of(port, __func__)->frames[index];
  uint64_t q = 0;
  int i;

  if (f->data == NULL) {
    return 0;
  }
  for (i = 0; i < 8 && 8 * qword + i < f->len; i++) {
    q |= (uint64_t)f->data[8 * qword + i] << (8 * i);
  }
  return (long long)q;
}

double mtsu_model_frame_wire(int port, int index)
{
  return port_of(port, __func__)->frames[index].wire;
}

int mtsu_model_frame_lane(int port, int index)
{
  return port_of(port, __func__)->frames[index].lane;
}

long long mtsu_model_frame_round(int port, int index)
{
  return port_of(port, __func__)->frames[index].round;
}

void mtsu_model_frame_release(int port, int index)
{
  port_t *p = port_of(port, __func__);
  frame_t *f = &p->frames[index];

  /* the frame being sent keeps its bytes */
  if (p->in_frame && index == p->frame_index) {
    return;
  }
  free(f->data);
  f->data = NULL;
}

long long mtsu_model_round_now(int port)
{
  return port_of(port, __func__)->next_round;
}

double mtsu_model_lane_time(int port, int phys)
{
  const port_t *p = port_of(port, __func__);

  return edge_time(p, phys, p->word[phys]);
}

/* ==========================================================================
 * RS-FEC side
 * ========================================================================== */

void mtsu_model_round_blocks(int port, long long round, uint8_t hdr[20], uint64_t payload[20])
{
  port_t *p = port_of(port, __func__);
  int k;

  if (round < p->next_round - RING_ROUNDS + 1) {
    fprintf(stderr, "mtsu_model: round %lld of port %d is no longer held\n", round, port);
    exit(2);
  }
  for (k = 0; k < MTSU_MODEL_PCS; k++) {
    const block_t *b = round_block(p, port, round, k);
    hdr[k] = b->hdr;
    payload[k] = b->payload;
  }
}

double mtsu_model_bit_time(int port, int phys, long long n)
{
  return bit_time(port_of(port, __func__), phys, n);
}

void mtsu_model_add_hit(int port, long long first, long long last)
{
  port_t *p = port_of(port, __func__);

  if (p->hit_count < MTSU_MODEL_PHYS * MAX_FLIPS) {
    p->hits[p->hit_count].first = first;
    p->hits[p->hit_count].last = last;
    p->hit_count++;
  }
}

void mtsu_model_frame_blocks(int port, int index, long long *first, long long *last)
{
  const port_t *p = port_of(port, __func__);
  const frame_t *f = &p->frames[index];

  *first = f->first_block;
  *last = f->last_block < 0 ? p->block_now : f->last_block;
}

long long mtsu_model_word_now(int port, int phys)
{
  return port_of(port, __func__)->word[phys];
}

/* ==========================================================================
 * Time of day
 * ========================================================================== */

/* Each epoch's time of day is the anchor scale plus the sum of the steps
 * commanded since the anchor epoch, held as seconds and nanoseconds. */

void mtsu_model_tod_anchor(double t_ns, long long sec, int ns, int frac, int epoch)
{
  memset(epoch_known, 0, sizeof(epoch_known));
  anchor.t = t_ns;
  anchor.sec = sec;
  anchor.ns = ns + frac / FRAC_PER_NS;
  anchor_ratio = tod_ratio;
  anchor_rate_word = tod_rate_word;
  rate_segment_count = 0;
  anchor_epoch = epoch & 0xFFFF;
  epoch_known[anchor_epoch] = 1;
  epoch_sec[anchor_epoch] = 0;
  epoch_ns[anchor_epoch] = 0.0;
}

void mtsu_model_tod_step(int epoch, int neg, long long sec, int ns)
{
  int from = epoch & 0xFFFF;
  int to = (epoch + 1) & 0xFFFF;
  long long s = epoch_sec[from] + (neg ? -sec : sec);
  double n = epoch_ns[from] + (neg ? -(double)ns : (double)ns);

  epoch_known[to] = epoch_known[from];
  epoch_sec[to] = s;
  epoch_ns[to] = n;
}

/* Nanoseconds of the anchor epoch at instant t_ns, before the steps. The
 * scale is linear between rate changes, so frames still in flight across a
 * change keep the rate of their own instant. */
static double scale_ns(double t_ns)
{
  int i;

  for (i = rate_segment_count - 1; i >= 0; i--) {
    if (t_ns >= rate_segments[i].t) {
      return rate_segments[i].ns + (t_ns - rate_segments[i].t) * rate_segments[i].ratio;
    }
  }
  return anchor.ns + (t_ns - anchor.t) * anchor_ratio;
}

/* The time of day advances at rate (ns per core cycle, 40 fraction bits)
 * from instant t_ns on, which is the time of the edge b whose advance R(b)
 * takes the new rate. Changes arrive in time order, and a change at or
 * before the last one replaces the later ones. A segment whose rate equals
 * that of the one before is no change of the applied rate. */
void mtsu_model_set_rate(double t_ns, long long rate)
{
  double    ratio = ((double)rate / 1099511627776.0) * MTSU_MODEL_CORE_MHZ / 1000.0;
  double    ns = scale_ns(t_ns);
  long long prior_word;

  while (rate_segment_count > 0 && rate_segments[rate_segment_count - 1].t >= t_ns) {
    rate_segment_count--;
  }
  if (rate_segment_count == MAX_RATE_SEGMENTS) {
    fprintf(stderr, "mtsu_model: more than %d rate changes since the anchor\n",
            MAX_RATE_SEGMENTS);
    exit(2);
  }
  prior_word = rate_segment_count > 0 ? rate_segments[rate_segment_count - 1].word
                                      : anchor_rate_word;
  rate_segments[rate_segment_count].t = t_ns;
  rate_segments[rate_segment_count].ns = ns;
  rate_segments[rate_segment_count].word = rate;
  rate_segments[rate_segment_count].ratio = ratio;
  rate_segments[rate_segment_count].edge = llround(t_ns / MTSU_MODEL_CORE_NS);
  rate_segments[rate_segment_count].changed = rate != prior_word;
  rate_segment_count++;
  tod_ratio = ratio;
  tod_rate_word = rate;
}

double mtsu_model_tb_span(double t0_ns, double t1_ns)
{
  return scale_ns(t1_ns) - scale_ns(t0_ns);
}

double mtsu_model_rate_at_edge(long long n)
{
  double t = ((double)n + 0.5) * MTSU_MODEL_CORE_NS;
  int    i;

  for (i = rate_segment_count - 1; i >= 0; i--) {
    if (t >= rate_segments[i].t) {
      return rate_segments[i].ratio * MTSU_MODEL_CORE_NS;
    }
  }
  return anchor_ratio * MTSU_MODEL_CORE_NS;
}

int mtsu_model_changes_after(double wire_ns, long long edge)
{
  int count = 0;
  int i;

  for (i = 0; i < rate_segment_count; i++) {
    if (rate_segments[i].changed && rate_segments[i].edge <= edge &&
        wire_ns < rate_segments[i].t) {
      count++;
    }
  }
  return count;
}

/* The window is 2^13 ns of the nominal time, which counts core cycles at
 * the nominal period, so it is 8,192 ns of simulation time. */
int mtsu_model_stamp_rule(double wire_ns, long long edge)
{
  double t_edge = (double)edge * MTSU_MODEL_CORE_NS;

  if (wire_ns > t_edge) {
    return MTSU_RULE_AFTER_EDGE;
  }
  if (t_edge - wire_ns >= MTSU_MODEL_AGE_WINDOW_NS) {
    return MTSU_RULE_TOO_OLD;
  }
  if (mtsu_model_changes_after(wire_ns, edge) > MTSU_MODEL_HELD_CHANGES) {
    return MTSU_RULE_CHANGES;
  }
  return MTSU_RULE_KEPT;
}

void mtsu_model_set_port_offsets(int port, int epoch, int latency, int asym)
{
  port_t *p = port_of(port, __func__);

  if (p->offset_count < MAX_OFFSETS) {
    p->offsets[p->offset_count].epoch = epoch & 0xFFFF;
    p->offsets[p->offset_count].latency = latency;
    p->offsets[p->offset_count].asym = asym;
    p->offset_count++;
  }
}

static double port_offset_ns(const port_t *p, int epoch)
{
  double total = 0.0;
  int i;

  for (i = 0; i < p->offset_count; i++) {
    int age = (int)(int16_t)(uint16_t)((epoch - p->offsets[i].epoch) & 0xFFFF);
    if (age >= 0) {
      total = (p->offsets[i].latency + (double)p->offsets[i].asym) / FRAC_PER_NS;
    }
  }
  return total;
}

/* difference a - b of two times of day in ns, for nearby values, with
 * seconds taken modulo 2^48 as the counter keeps them */
static double tod_diff(long long sec_a, double ns_a, long long sec_b, double ns_b)
{
  long long ds = (sec_a - sec_b) & ((1LL << 48) - 1);

  if (ds >= (1LL << 47)) {
    ds -= 1LL << 48;
  }
  return (double)ds * 1e9 + (ns_a - ns_b);
}

double mtsu_model_tod_at(double t_ns, int epoch)
{
  int e = epoch & 0xFFFF;

  return epoch_ns[e] + scale_ns(t_ns) +
         (double)(anchor.sec + epoch_sec[e]) * 1e9;
}

double mtsu_model_tod_error(double t_ns, long long sec, int ns, int frac, int epoch)
{
  int e = epoch & 0xFFFF;
  double expect_ns = epoch_ns[e] + scale_ns(t_ns);

  if (!epoch_known[e]) {
    return 1e18;
  }
  return tod_diff(sec, ns + frac / FRAC_PER_NS, anchor.sec + epoch_sec[e], expect_ns);
}

double mtsu_model_expected_ns(int port, int index, int epoch)
{
  const port_t *p = port_of(port, __func__);
  int e = epoch & 0xFFFF;

  return epoch_ns[e] + scale_ns(p->frames[index].wire) -
         port_offset_ns(p, e);
}

double mtsu_model_stamp_error(int port, int index, long long sec, int ns, int frac, int epoch)
{
  int e = epoch & 0xFFFF;

  if (!epoch_known[e]) {
    return 1e18;
  }
  return tod_diff(sec, ns + frac / FRAC_PER_NS, anchor.sec + epoch_sec[e],
                  mtsu_model_expected_ns(port, index, epoch));
}

double mtsu_model_rate_ns(void)
{
  return tod_ratio * 1000.0 / MTSU_MODEL_CORE_MHZ;
}

/* Interval from the time of day at t_ns to the next instant that lies offset
 * ns past a whole multiple of the period, in (0, period]. */
double mtsu_model_pps_rest(double t_ns, int epoch, int period, int offset)
{
  int e = epoch & 0xFFFF;
  double ns = epoch_ns[e] + scale_ns(t_ns);
  double rest;

  ns = fmod(ns - (double)offset, 1e9);
  if (ns < 0) {
    ns += 1e9;
  }
  rest = (double)period - fmod(ns, (double)period);
  return rest;
}

int mtsu_model_pps_code(double t_ns, int epoch, int period, int step)
{
  double rest = mtsu_model_pps_rest(t_ns, epoch, period, 0);
  double code;

  if (rest > mtsu_model_rate_ns() || rest <= 0.0) {
    return -1;
  }
  code = floor(rest * FRAC_PER_NS / (double)step);
  return code > 255.0 ? 255 : (int)code;
}

#ifdef __cplusplus
}
#endif
