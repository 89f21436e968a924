/* ==========================================================================
 * mtsu_model_servo.c : servo reference model
 * ========================================================================== */

#include <math.h>
#include <stdint.h>
#include <string.h>
#include "mtsu_model_servo.h"

#ifdef __cplusplus
extern "C" {
#endif

#define FRAC_PER_NS 65536.0

/* ==========================================================================
 * State
 * ========================================================================== */

typedef struct {
  int       en;
  int       src;
  double    kp;
  double    ki;
  double    slope_gain;
  double    step_thresh;
  int       step_count;
  double    outlier_thresh;
  int       outlier_count;
  long long interval;
  long long holdover;
  double    rate_limit;
  long long ref_period;
} servo_cfg_t;

typedef struct {
  int       holdover;
  int       first;
  long long boundary;
  long long last_arrival_tb;

  /* loop terms, rate-word units */
  double    freq;
  double    prop;

  /* step run */
  int       step_run;
  double    first_offset;
  long long step_ns;

  /* outlier run */
  int       have_prediction;
  double    prediction;
  int       outlier_run;
  double    last_rejected;

  /* last update */
  int       kind;
  double    offset;
  int       hold_leave;

} servo_state_t;

/* model result of a used sample, waiting for the design's update */
typedef struct {
  int       kind;
  double    freq;
  double    adj;
  double    offset;
  int       hold_leave;
  long long step_ns;
  int       state;
  int       step_run;
  int       outlier_run;
  int       cancelled;
} servo_result_t;

#define RESULTS 16

static servo_cfg_t    cfg;
static servo_state_t  st;
static servo_result_t results[RESULTS];
static int            result_head;
static int            result_count;
static servo_result_t last;

/* stale-sample rule, kept across enable and source changes */
static int            land_pending;
static int            land_known;
static long long      land_tb;
static int            stale_count;

/* ==========================================================================
 * Arithmetic
 * ========================================================================== */

/* The products stay below 2^53 for the offsets and gains the tests use, so
 * floor() gives the arithmetic shift of the specification exactly. */
static double shift16(double product)
{
  return floor(product / FRAC_PER_NS);
}

static double clamp(double value)
{
  if (value > cfg.rate_limit) {
    return cfg.rate_limit;
  }
  if (value < -cfg.rate_limit) {
    return -cfg.rate_limit;
  }
  return value;
}

static void restart(long long tb_now)
{
  st.first = 1;
  st.have_prediction = 0;
  st.outlier_run = 0;
  st.step_run = 0;
  st.last_arrival_tb = tb_now;
}

/* ==========================================================================
 * Loop
 * ========================================================================== */

void mtsu_servo_model_reset(void)
{
  memset(&st, 0, sizeof(st));
  memset(&last, 0, sizeof(last));
  st.first = 1;
  cfg.en = 0;
  cfg.src = 0;
  cfg.ref_period = 1000000000LL;
  result_head = 0;
  result_count = 0;
  land_pending = 0;
  land_known = 0;
  land_tb = 0;
  stale_count = 0;
}

void mtsu_servo_model_config(int en, int src, long long kp, long long ki, long long slope_gain,
                             long long step_thresh, int step_count, long long outlier_thresh,
                             int outlier_count, long long interval, long long holdover,
                             long long rate_limit, long long tb_now)
{
  int was_en = cfg.en;
  int was_src = cfg.src;

  cfg.en = en;
  cfg.src = src;
  cfg.kp = (double)kp;
  cfg.ki = (double)ki;
  cfg.slope_gain = (double)slope_gain;
  cfg.step_thresh = (double)step_thresh * FRAC_PER_NS;
  cfg.step_count = step_count;
  cfg.outlier_thresh = (double)outlier_thresh * FRAC_PER_NS;
  cfg.outlier_count = outlier_count;
  cfg.interval = interval;
  cfg.holdover = holdover;
  cfg.rate_limit = (double)rate_limit;

  if (en && !was_en) {
    memset(&st, 0, sizeof(st));
    restart(tb_now);
  } else if (en && src != was_src) {
    st.first = 1;
    st.have_prediction = 0;
    st.outlier_run = 0;
    st.step_run = 0;
    if (!st.holdover) {
      st.last_arrival_tb = tb_now;
    }
  }
}

/* REF_PERIOD in ns, which sets the grid tolerance with the PPS source */
void mtsu_servo_model_ref_period(long long period_ns)
{
  cfg.ref_period = period_ns;
}

int mtsu_servo_model_poll(long long tb_now)
{
  if (!cfg.en || st.holdover) {
    return 0;
  }
  if (tb_now - st.last_arrival_tb < cfg.holdover * 65536LL) {
    return 0;
  }
  st.holdover = 1;
  st.prop = 0.0;
  st.step_run = 0;
  st.have_prediction = 0;
  st.outlier_run = 0;
  return 1;
}

/* A software step restarts the loop, and a step decided from a sample
 * taken before it is cancelled. */
void mtsu_servo_model_sw_step(long long tb_now)
{
  int i;

  st.first = 1;
  st.have_prediction = 0;
  st.outlier_run = 0;
  st.step_run = 0;
  for (i = 0; i < result_count; i++) {
    results[(result_head + i) % RESULTS].cancelled = 1;
  }
  (void)tb_now;
}

/* A software or servo step requested at edge w: every sample whose
 * handshake follows edge w is stale until the step lands. */
void mtsu_servo_model_step_issued(void)
{
  land_pending = 1;
}

/* The step landed, land the time base E(w + 59) of its first new edge. */
void mtsu_servo_model_step_landed(long long land)
{
  land_pending = 0;
  land_known = 1;
  land_tb = land;
}

int mtsu_servo_model_stale_count(void)
{
  return stale_count;
}

static int step_counting(double o)
{
  if (st.step_run == 0) {
    st.prop = 0.0;
    st.first_offset = o;
  }
  st.step_run++;
  st.outlier_run = 0;
  if (st.step_run < cfg.step_count) {
    return MTSU_SERVO_STEP_COUNT;
  }

  /* step by -O to whole ns, ties away from zero */
  {
    double mag = floor((fabs(o) + 32768.0) / FRAC_PER_NS);
    st.step_ns = (long long)(o > 0.0 ? -mag : mag);
  }
  st.freq = clamp(st.freq - shift16((o - st.first_offset) * cfg.slope_gain));
  st.step_run = 0;
  st.have_prediction = 1;
  st.prediction = 0.0;
  return MTSU_SERVO_STEP;
}

static int outlier_check(double o)
{
  if (cfg.outlier_thresh == 0.0 || !st.have_prediction ||
      fabs(o - st.prediction) <= cfg.outlier_thresh) {
    st.outlier_run = 0;
    return 0;
  }
  if (st.outlier_run > 0 && fabs(o - st.last_rejected) <= cfg.outlier_thresh) {
    st.outlier_run++;
  } else {
    st.outlier_run = 1;
  }
  st.last_rejected = o;
  if (st.outlier_run >= cfg.outlier_count) {
    st.outlier_run = 0;
    return 0;
  }
  return 1;
}

static void push_result(void)
{
  servo_result_t *r;

  if (result_count == RESULTS) {
    result_head = (result_head + 1) % RESULTS;
    result_count--;
  }
  r = &results[(result_head + result_count) % RESULTS];
  r->kind = st.kind;
  r->freq = st.freq;
  r->adj = clamp(st.freq + st.prop);
  r->offset = st.offset;
  r->hold_leave = st.hold_leave;
  r->step_ns = st.kind == MTSU_SERVO_STEP ? st.step_ns : 0;
  r->state = st.step_run != 0 ? MTSU_SERVO_STEP_RUN : MTSU_SERVO_TRACK;
  r->step_run = st.step_run;
  r->outlier_run = st.outlier_run;
  r->cancelled = 0;
  result_count++;
}

int mtsu_servo_model_sample(int src, long long offset, long long tb, long long tb_now)
{
  double o;

  st.hold_leave = 0;
  if (!cfg.en || src != cfg.src) {
    return MTSU_SERVO_DISCARD;
  }
  st.last_arrival_tb = tb_now;

  /* measured against the time of day before the last step */
  if (land_pending || (land_known && (long long)((uint64_t)tb - (uint64_t)land_tb) < 0)) {
    stale_count++;
    return MTSU_SERVO_STALE;
  }

  /* update grid, time base and tolerance in ns with 16 fraction bits */
  if (st.holdover) {
    st.holdover = 0;
    st.hold_leave = 1;
    st.first = 1;
  }
  if (!st.first) {
    long long tolerance = cfg.src == 0 ? cfg.ref_period * 32768LL : cfg.interval * 8192LL;

    if (tb < st.boundary - tolerance) {
      return MTSU_SERVO_DISCARD;
    }
    st.boundary += cfg.interval * 65536LL;
    if (tb >= st.boundary - tolerance) {
      st.first = 1;
    }
  }
  if (st.first) {
    st.boundary = tb + cfg.interval * 65536LL;
  }
  st.first = 0;

  /* 48-bit signed offset */
  offset &= (1LL << 48) - 1;
  if (offset >= (1LL << 47)) {
    offset -= 1LL << 48;
  }
  o = (double)offset;
  st.offset = o;

  if (fabs(o) > cfg.step_thresh) {
    st.kind = step_counting(o);
  } else {
    st.step_run = 0;
    if (outlier_check(o)) {
      st.kind = MTSU_SERVO_REJECT;
    } else {
      st.prop = shift16(-o * cfg.kp);
      st.freq = clamp(st.freq + shift16(-o * cfg.ki));
      st.have_prediction = 1;
      st.prediction = o;
      st.kind = MTSU_SERVO_PI;
    }
  }
  push_result();
  return st.kind;
}

/* ==========================================================================
 * Expected values of the last compared update
 * ========================================================================== */

int mtsu_servo_model_pending(void)
{
  return result_count;
}

int mtsu_servo_model_kind(void)
{
  return last.kind;
}

double mtsu_servo_model_freq(void)
{
  return last.freq;
}

double mtsu_servo_model_adj(void)
{
  return last.adj;
}

double mtsu_servo_model_offset(void)
{
  return last.offset;
}

long long mtsu_servo_model_step_ns(void)
{
  return last.step_ns;
}

int mtsu_servo_model_state(void)
{
  return last.state;
}

int mtsu_servo_model_step_run(void)
{
  return last.step_run;
}

int mtsu_servo_model_outlier_run(void)
{
  return last.outlier_run;
}

int mtsu_servo_model_hold_leave(void)
{
  return last.hold_leave;
}

int mtsu_servo_model_step_cancelled(void)
{
  return last.cancelled;
}

/* live state */
long long mtsu_servo_model_boundary(void)
{
  return st.boundary;
}

int mtsu_servo_model_holdover(void)
{
  return cfg.en && st.holdover;
}

double mtsu_servo_model_live_freq(void)
{
  return st.freq;
}

/* ==========================================================================
 * Comparison
 * ========================================================================== */

static double signed48(long long value)
{
  value &= (1LL << 48) - 1;
  if (value >= (1LL << 47)) {
    value -= 1LL << 48;
  }
  return (double)value;
}

int mtsu_servo_model_check(int kind, long long freq, long long adj, long long offset,
                           int hold_leave)
{
  int bad = 0;

  if (result_count == 0) {
    return MTSU_SERVO_BAD_NONE;
  }
  last = results[result_head];
  result_head = (result_head + 1) % RESULTS;
  result_count--;
  if (kind != last.kind) {
    bad |= MTSU_SERVO_BAD_KIND;
  }
  if (fabs(signed48(freq) - last.freq) > MTSU_SERVO_RATE_BOUND) {
    bad |= MTSU_SERVO_BAD_FREQ;
  }
  if (fabs(signed48(adj) - last.adj) > MTSU_SERVO_RATE_BOUND) {
    bad |= MTSU_SERVO_BAD_ADJ;
  }
  if (signed48(offset) != last.offset) {
    bad |= MTSU_SERVO_BAD_OFFSET;
  }
  if ((hold_leave != 0) != (last.hold_leave != 0)) {
    bad |= MTSU_SERVO_BAD_LEAVE;
  }
  return bad;
}

/* step of the last compared update, within 1 ns of the model's */
int mtsu_servo_model_check_step(int neg, long long sec, long long ns)
{
  long long amount = sec * 1000000000LL + ns;
  long long rtl = neg ? -amount : amount;
  long long diff = rtl - last.step_ns;

  return diff > 1 || diff < -1;
}

/* ==========================================================================
 * Reference clock
 * ========================================================================== */

static double   ref_t0;
static double   ref_r0;
static double   ref_scale = 1.0;
static double   ref_noise_ns;
static uint64_t ref_rng = 1;

void mtsu_servo_model_ref_set(double t_ns, double ref_ns, double ppm, double noise_ns, int seed)
{
  ref_t0 = t_ns;
  ref_r0 = ref_ns;
  ref_scale = 1.0 + ppm * 1e-6;
  ref_noise_ns = noise_ns;
  ref_rng = 0x9E3779B97F4A7C15ULL ^ (uint64_t)(unsigned)seed;
}

double mtsu_servo_model_ref_at(double t_ns)
{
  return ref_r0 + (t_ns - ref_t0) / ref_scale;
}

/* simulation time at which the reference reads k periods */
double mtsu_servo_model_ref_tick(long long k, double period_ns)
{
  return ref_t0 + ((double)k * period_ns - ref_r0) * ref_scale;
}

double mtsu_servo_model_ref_noise(void)
{
  double unit;

  ref_rng ^= ref_rng << 13;
  ref_rng ^= ref_rng >> 7;
  ref_rng ^= ref_rng << 17;
  unit = (double)(ref_rng >> 11) / 9007199254740992.0;
  return (2.0 * unit - 1.0) * ref_noise_ns;
}

/* reference phase moved by ns at t_ns, so the reference reads later */
void mtsu_servo_model_ref_shift(double t_ns, double ns)
{
  ref_r0 = mtsu_servo_model_ref_at(t_ns) + ns;
  ref_t0 = t_ns;
}

#ifdef __cplusplus
}
#endif
