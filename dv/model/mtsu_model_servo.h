/* ==========================================================================
 * mtsu_model_servo.h : servo reference model
 * ========================================================================== */

#ifndef MTSU_MODEL_SERVO_H
#define MTSU_MODEL_SERVO_H

#ifdef __cplusplus
extern "C" {
#endif

#ifdef __cplusplus
}
#endif

#endif /* MTSU_MODEL_SERVO_H */
