/* ==========================================================================
 * mtsu_model_ref.c : reference capture reference model
 * ========================================================================== */

#include <math.h>
#include <stdint.h>
#include <string.h>

#include "mtsu_model.h"
#include "mtsu_model_ref.h"

/* ==========================================================================
 * Types
 * ========================================================================== */

#define CORE_NS   (1000.0 / MTSU_MODEL_CORE_MHZ)
#define NEVER     1e300
#define TWO_PI    6.283185307179586

typedef struct {
  int    active;
  int    glitch;
  int    fell;
  int    code;
  double t;        /* true rising edge, simulation ns */
  double tb_true;  /* time base at the true edge */
  double capture;  /* C with the table in force */
} candidate_t;

/* ==========================================================================
 * State
 * ========================================================================== */

static uint64_t rng_state = 0x9E3779B97F4A7C15ULL;

/* converter */
static int      tdc_ready;
static int      table_ready;
static int      tdc_ideal;
static double   tdc_bound[MTSU_REF_CODES + 1];

/* time base anchor */
static double   tb_anchor_t;
static double   tb_anchor_ns;
static long long tb_anchor_edge;
static int      conv_epoch;

/* settings */
static double   period = 1e9;
static double   window = 200000.0;
static double   min_width = 100.0;
static double   guard = 1000.0;
static int      reanchor_k = 3;
static int      pps_en;

/* validation */
static candidate_t cand;
static int      anchored;
static double   expect_x;
static int      run;
static double   run_last;

/* calibration */
static double   table[MTSU_REF_CODES];
static int      cal_busy;
static int      cal_valid;
static int      cal_log2;
static int      cal_edges;
static int      hist[MTSU_REF_CODES];

/* mailbox */
static int      mbx_en;
static int      mbx_have_prev;
static int      mbx_prev;

/* results */
static int      counters[MTSU_REF_COUNTERS];
static int      events;
static int      last_code;
static double   acc_capture;
static double   acc_true_tb;
static double   acc_offset;
static double   acc_true_offset;
static double   acc_true_ns;

/* ==========================================================================
 * Generator
 * ========================================================================== */

static uint64_t next_u64(uint64_t *s)
{
  uint64_t z = (*s += 0x9E3779B97F4A7C15ULL);

  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ULL;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBULL;
  return z ^ (z >> 31);
}

static double unit_of(uint64_t *s)
{
  return (double)(next_u64(s) >> 11) / 9007199254740992.0;
}

double mtsu_model_ref_uniform(void)
{
  return unit_of(&rng_state);
}

/* ==========================================================================
 * Converter
 * ========================================================================== */

static void ideal_table(void);

/* The driver may run before a test calls mtsu_model_ref_init. */
static void ensure_ready(void)
{
  if (!tdc_ready) {
    mtsu_model_ref_tdc_ideal();
  }
  if (!table_ready) {
    ideal_table();
  }
}

static void ideal_table(void)
{
  int c;

  for (c = 0; c < MTSU_REF_CODES; c++) {
    table[c] = (c + 0.5) / MTSU_REF_CODES;
  }
  table_ready = 1;
}

void mtsu_model_ref_tdc_ideal(void)
{
  int c;

  for (c = 0; c <= MTSU_REF_CODES; c++) {
    tdc_bound[c] = (double)c / MTSU_REF_CODES;
  }
  tdc_ideal = 1;
  tdc_ready = 1;
}

/* Widths follow one period of a sine (60 % of max_dnl) plus a uniform part
 * (40 %), so the integral nonlinearity builds up to many bins mid-range and
 * the ideal table is far off. Missing codes have zero width. */
void mtsu_model_ref_tdc_dnl(int seed, double max_dnl, int missing)
{
  uint64_t s = 0xD1B54A32D192ED03ULL ^ (uint64_t)(uint32_t)seed;
  double width[MTSU_REF_CODES];
  double sum = 0.0;
  int c;
  int m;

  for (c = 0; c < MTSU_REF_CODES; c++) {
    double shape = sin(TWO_PI * (c + 0.5) / MTSU_REF_CODES);
    width[c] = 1.0 + max_dnl * (0.6 * shape + 0.4 * (2.0 * unit_of(&s) - 1.0));
  }
  for (m = 0; m < missing; m++) {
    c = 1 + (int)(unit_of(&s) * (MTSU_REF_CODES - 2));
    width[c] = 0.0;
  }
  for (c = 0; c < MTSU_REF_CODES; c++) {
    sum += width[c];
  }
  tdc_bound[0] = 0.0;
  for (c = 0; c < MTSU_REF_CODES; c++) {
    tdc_bound[c + 1] = tdc_bound[c] + width[c] / sum;
  }
  tdc_bound[MTSU_REF_CODES] = 1.0;
  tdc_ideal = 0;
  tdc_ready = 1;
}

int mtsu_model_ref_tdc_is_ideal(void)
{
  return tdc_ideal;
}

double mtsu_model_ref_tdc_width(int code)
{
  ensure_ready();
  return (tdc_bound[code + 1] - tdc_bound[code]) * MTSU_REF_CODES;
}

long long mtsu_model_ref_edge_after(double t_ns)
{
  return (long long)floor(t_ns / CORE_NS) + 1;
}

/* The code is that of the bin holding d / T, d being the interval from the
 * edge to the next rising core edge, in (0, T]. */
int mtsu_model_ref_code_at(double t_ns)
{
  long long n = mtsu_model_ref_edge_after(t_ns);
  double x = ((double)n * CORE_NS - t_ns) / CORE_NS;
  int lo = 0;
  int hi = MTSU_REF_CODES - 1;

  ensure_ready();
  while (lo < hi) {
    int mid = (lo + hi + 1) / 2;
    if (tdc_bound[mid] <= x) {
      lo = mid;
    } else {
      hi = mid - 1;
    }
  }
  while (lo > 0 && tdc_bound[lo + 1] <= tdc_bound[lo]) {
    lo--;
  }
  return lo;
}

/* ==========================================================================
 * Time base
 * ========================================================================== */

void mtsu_model_ref_tb_anchor(double t_ns, long long tbase)
{
  tb_anchor_t = t_ns;
  tb_anchor_ns = (double)tbase / 65536.0;
  tb_anchor_edge = llround(t_ns / CORE_NS);
}

double mtsu_model_ref_tb_at(double t_ns)
{
  return tb_anchor_ns + (t_ns - tb_anchor_t) * mtsu_model_rate_ns() / CORE_NS;
}

static double tb_edge(long long n)
{
  return tb_anchor_ns + (double)(n - tb_anchor_edge) * mtsu_model_rate_ns();
}

void mtsu_model_ref_set_epoch(int epoch)
{
  conv_epoch = epoch & 0xFFFF;
}

double mtsu_model_ref_time_of_tod(double now_ns, double tod_ns, int epoch)
{
  double ratio = mtsu_model_rate_ns() / CORE_NS;

  return now_ns + (tod_ns - mtsu_model_tod_at(now_ns, epoch)) / ratio;
}

/* offset modulo the period, to the nearest multiple */
static double wrap_offset(double tod_ns)
{
  double r = fmod(tod_ns, period);

  if (r < 0.0) {
    r += period;
  }
  if (r > period / 2.0) {
    r -= period;
  }
  return r;
}

/* ==========================================================================
 * Setup
 * ========================================================================== */

static void clear_anchor(void)
{
  anchored = 0;
  run = 0;
  cand.active = 0;
}

void mtsu_model_ref_reset(void)
{
  pps_en = 0;
  period = 1e9;
  window = 200000.0;
  min_width = 100.0;
  guard = 1000.0;
  reanchor_k = 3;
  clear_anchor();
  ideal_table();
  cal_busy = 0;
  cal_valid = 0;
  cal_log2 = 12;
  cal_edges = 0;
  mbx_en = 0;
  mbx_have_prev = 0;
  mbx_prev = 0;
  memset(counters, 0, sizeof(counters));
  events = 0;
  last_code = 0;
  acc_capture = 0.0;
  acc_true_tb = 0.0;
  acc_offset = 0.0;
  acc_true_offset = 0.0;
  acc_true_ns = 0.0;
}

void mtsu_model_ref_init(int seed)
{
  rng_state = 0x9E3779B97F4A7C15ULL ^ ((uint64_t)(uint32_t)seed << 17);
  mtsu_model_ref_tdc_ideal();
  conv_epoch = 0;
  mtsu_model_ref_reset();
}

void mtsu_model_ref_config(int period_ns, int window_ns, int min_width_ns, int guard_ns,
                           int reanchor)
{
  period = (double)period_ns;
  window = (double)(unsigned)window_ns;
  min_width = (double)(unsigned)min_width_ns;
  guard = (double)(unsigned)guard_ns;
  reanchor_k = reanchor;
}

void mtsu_model_ref_enable(int on)
{
  if (!on) {
    clear_anchor();
  }
  pps_en = on;
}

/* ==========================================================================
 * Validation
 * ========================================================================== */

static void count_event(int which, int event)
{
  counters[which]++;
  events |= event;
}

static void accept(int reanchor)
{
  double tod_true = mtsu_model_tod_at(cand.t, conv_epoch);

  count_event(MTSU_REF_CNT_ACCEPT, MTSU_REF_EV_ACCEPT);
  if (reanchor) {
    count_event(MTSU_REF_CNT_REANCHOR, MTSU_REF_EV_REANCHOR);
  }
  anchored = 1;
  expect_x = cand.capture + period;
  run = 0;
  acc_capture = cand.capture;
  acc_true_tb = cand.tb_true;
  acc_true_ns = cand.t;
  acc_true_offset = wrap_offset(tod_true);
  acc_offset = wrap_offset(tod_true + (cand.capture - cand.tb_true));
}

/* The K-th candidate of a run is accepted, so it is not counted early. */
static void decide(void)
{
  cand.active = 0;
  if (cand.glitch) {
    count_event(MTSU_REF_CNT_GLITCH, MTSU_REF_EV_GLITCH);
  } else if (!anchored || fabs(cand.capture - expect_x) <= window) {
    accept(0);
  } else {
    if (run > 0 && fabs(cand.capture - (run_last + period)) <= window) {
      run++;
    } else {
      run = 1;
    }
    run_last = cand.capture;
    if (run >= reanchor_k) {
      accept(1);
    } else {
      count_event(MTSU_REF_CNT_EARLY, MTSU_REF_EV_EARLY);
    }
  }
}

/* A candidate inside the window whose guard time runs past X + PPS_WINDOW
 * holds the missing decision until it is decided, so a pulse late in the
 * window is accepted rather than taken as missing and then early. */
void mtsu_model_ref_advance(double t_ns)
{
  double now = mtsu_model_ref_tb_at(t_ns);

  for (;;) {
    double due_decide = cand.active ? cand.tb_true + guard : NEVER;
    double due_missing = (pps_en && anchored && !cal_busy) ? expect_x + window : NEVER;

    if (cand.active && anchored && fabs(cand.capture - expect_x) <= window &&
        due_missing < due_decide) {
      due_missing = due_decide;
    }
    if (due_decide <= due_missing && due_decide <= now) {
      decide();
    } else if (due_missing < due_decide && due_missing <= now) {
      count_event(MTSU_REF_CNT_MISSING, MTSU_REF_EV_MISSING);
      expect_x += period;
    } else {
      break;
    }
  }
}

static void cal_finish(void)
{
  int total = 0;
  int c;

  for (c = 0; c < MTSU_REF_CODES; c++) {
    table[c] = (2.0 * total + hist[c]) / (double)(1 << (cal_log2 + 1));
    total += hist[c];
  }
  cal_busy = 0;
  cal_valid = 1;
  count_event(MTSU_REF_CNT_CAL_DONE, MTSU_REF_EV_CAL_DONE);
  clear_anchor();
}

void mtsu_model_ref_rise(double t_ns)
{
  long long n;

  ensure_ready();
  mtsu_model_ref_advance(t_ns);
  last_code = mtsu_model_ref_code_at(t_ns);
  if (cal_busy) {
    hist[last_code]++;
    if (++cal_edges == (1 << cal_log2)) {
      cal_finish();
    }
    return;
  }
  if (!pps_en) {
    return;
  }
  if (cand.active) {
    cand.glitch = 1;
    return;
  }
  n = mtsu_model_ref_edge_after(t_ns);
  cand.active = 1;
  cand.glitch = 0;
  cand.fell = 0;
  cand.code = last_code;
  cand.t = t_ns;
  cand.tb_true = mtsu_model_ref_tb_at(t_ns);
  cand.capture = tb_edge(n) - table[last_code] * mtsu_model_rate_ns();
}

void mtsu_model_ref_fall(double t_ns)
{
  mtsu_model_ref_advance(t_ns);
  if (cand.active && !cand.fell) {
    cand.fell = 1;
    if (mtsu_model_ref_tb_at(t_ns) - cand.tb_true < min_width) {
      cand.glitch = 1;
    }
  }
}

/* ==========================================================================
 * Calibration
 * ========================================================================== */

void mtsu_model_ref_cal_start(int log2)
{
  cal_log2 = log2 < 8 ? 8 : (log2 > 16 ? 16 : log2);
  memset(hist, 0, sizeof(hist));
  cal_edges = 0;
  cal_busy = 1;
  cand.active = 0;
}

void mtsu_model_ref_cal_abort(void)
{
  if (cal_busy) {
    cal_busy = 0;
    clear_anchor();
  }
}

/* ==========================================================================
 * Host mailbox
 * ========================================================================== */

void mtsu_model_ref_mbx_enable(int on)
{
  if (on && !mbx_en) {
    mbx_have_prev = 0;
  }
  mbx_en = on;
}

/* 1 accepted, 0 rejected, -1 mailbox disabled */
int mtsu_model_ref_mbx_commit(int seq)
{
  int ok;

  if (!mbx_en) {
    return -1;
  }
  seq &= 0xFFFF;
  ok = !mbx_have_prev || seq == ((mbx_prev + 1) & 0xFFFF);
  mbx_have_prev = 1;
  mbx_prev = seq;
  if (ok) {
    count_event(MTSU_REF_CNT_MBX_ACCEPT, MTSU_REF_EV_MBX_ACCEPT);
  } else {
    count_event(MTSU_REF_CNT_MBX_REJECT, MTSU_REF_EV_MBX_REJECT);
  }
  return ok;
}

/* ==========================================================================
 * Results
 * ========================================================================== */

int mtsu_model_ref_count(int which)
{
  return counters[which];
}

int mtsu_model_ref_events(void)
{
  return events;
}

void mtsu_model_ref_clear_events(int mask)
{
  events &= ~mask;
}

int mtsu_model_ref_anchored(void)
{
  return anchored;
}

int mtsu_model_ref_run(void)
{
  return run;
}

int mtsu_model_ref_cal_busy(void)
{
  return cal_busy;
}

int mtsu_model_ref_cal_valid(void)
{
  return cal_valid;
}

int mtsu_model_ref_cal_edges(void)
{
  return cal_edges;
}

int mtsu_model_ref_last_code(void)
{
  return last_code;
}

double mtsu_model_ref_table(int code)
{
  return table[code];
}

double mtsu_model_ref_capture(void)
{
  return acc_capture;
}

double mtsu_model_ref_true_tb(void)
{
  return acc_true_tb;
}

double mtsu_model_ref_offset(void)
{
  return acc_offset;
}

double mtsu_model_ref_true_offset(void)
{
  return acc_true_offset;
}

double mtsu_model_ref_true_ns(void)
{
  return acc_true_ns;
}
