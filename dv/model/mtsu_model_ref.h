/* ==========================================================================
 * mtsu_model_ref.h : reference capture reference model
 * ========================================================================== */

#ifndef MTSU_MODEL_REF_H
#define MTSU_MODEL_REF_H

#ifdef __cplusplus
extern "C" {
#endif

#ifdef __cplusplus
}
#endif

#endif /* MTSU_MODEL_REF_H */
