/* ==========================================================================
 * mtsu_model_servo.h : servo reference model
 * ========================================================================== */

#ifndef MTSU_MODEL_SERVO_H
#define MTSU_MODEL_SERVO_H

#ifdef __cplusplus
extern "C" {
#endif

/* update kinds, as upd_kind_e */
#define MTSU_SERVO_STALE      -2
#define MTSU_SERVO_DISCARD    -1
#define MTSU_SERVO_STEP_COUNT 0
#define MTSU_SERVO_STEP       1
#define MTSU_SERVO_REJECT     2
#define MTSU_SERVO_PI         3

/* states, as servo_state_e */
#define MTSU_SERVO_OFF        0
#define MTSU_SERVO_TRACK      1
#define MTSU_SERVO_STEP_RUN   2
#define MTSU_SERVO_HOLDOVER   3

/* mismatch bits of mtsu_servo_model_check */
#define MTSU_SERVO_BAD_KIND   0x01
#define MTSU_SERVO_BAD_FREQ   0x02
#define MTSU_SERVO_BAD_ADJ    0x04
#define MTSU_SERVO_BAD_OFFSET 0x08
#define MTSU_SERVO_BAD_LEAVE  0x10
#define MTSU_SERVO_BAD_NONE   0x20

/* rate-word units of 2^-40 ns per core cycle, so 2^-30 ns is 1024 */
#define MTSU_SERVO_RATE_BOUND 1024.0

/* ==========================================================================
 * Loop
 * ========================================================================== */

/* Offsets and time-base values are raw register units (ns with 16 fraction
 * bits), gains and rates raw rate-word units, as the servo's ports carry
 * them. tb_now is the time base of the cycle of the call. */
void      mtsu_servo_model_reset(void);
void      mtsu_servo_model_config(int en, int src, long long kp, long long ki,
                                  long long slope_gain, long long step_thresh,
                                  int step_count, long long outlier_thresh,
                                  int outlier_count, long long interval,
                                  long long holdover, long long rate_limit,
                                  long long tb_now);
int       mtsu_servo_model_sample(int src, long long offset, long long tb,
                                  long long tb_now);
int       mtsu_servo_model_poll(long long tb_now);
void      mtsu_servo_model_sw_step(long long tb_now);
void      mtsu_servo_model_ref_period(long long period_ns);

/* Stale samples: a step requested (software or servo), then its landing
 * with the time base of its first new edge. */
void      mtsu_servo_model_step_issued(void);
void      mtsu_servo_model_step_landed(long long land_tb);
int       mtsu_servo_model_stale_count(void);

/* live state, boundary in time-base units */
long long mtsu_servo_model_boundary(void);
int       mtsu_servo_model_holdover(void);
double    mtsu_servo_model_live_freq(void);

/* ==========================================================================
 * Comparison
 * ========================================================================== */

/* Each used sample queues the model's result. A check takes the oldest and
 * returns the mismatch bits, and the getters below then give its values. */
int       mtsu_servo_model_pending(void);
int       mtsu_servo_model_check(int kind, long long freq, long long adj,
                                 long long offset, int hold_leave);
int       mtsu_servo_model_check_step(int neg, long long sec, long long ns);
int       mtsu_servo_model_kind(void);
double    mtsu_servo_model_freq(void);
double    mtsu_servo_model_adj(void);
double    mtsu_servo_model_offset(void);
long long mtsu_servo_model_step_ns(void);
int       mtsu_servo_model_state(void);
int       mtsu_servo_model_step_run(void);
int       mtsu_servo_model_outlier_run(void);
int       mtsu_servo_model_hold_leave(void);
int       mtsu_servo_model_step_cancelled(void);

/* ==========================================================================
 * Reference clock
 * ========================================================================== */

/* A reference running ppm away from simulation time, read ref_ns at t_ns,
 * with noise drawn uniformly within +/- noise_ns for each sample. */
void      mtsu_servo_model_ref_set(double t_ns, double ref_ns, double ppm,
                                   double noise_ns, int seed);
double    mtsu_servo_model_ref_at(double t_ns);
double    mtsu_servo_model_ref_tick(long long k, double period_ns);
double    mtsu_servo_model_ref_noise(void);
void      mtsu_servo_model_ref_shift(double t_ns, double ns);

#ifdef __cplusplus
}
#endif

#endif /* MTSU_MODEL_SERVO_H */
