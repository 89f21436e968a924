/* ==========================================================================
 * mtsu_model_fcs.h : CRC-32 frame check sequence model
 * ========================================================================== */

#ifndef MTSU_MODEL_FCS_H
#define MTSU_MODEL_FCS_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* register of a correct frame after its own FCS, without the final inversion */
#define MTSU_FCS_INIT    0xffffffffu
#define MTSU_FCS_RESIDUE 0xdebb20e3u

/* CRC register after one byte, least significant bit first */
uint32_t mtsu_fcs_byte(uint32_t crc, uint8_t value);

/* FCS field of a frame body, to be sent byte 0 first as its low byte */
uint32_t mtsu_fcs_of(const uint8_t *data, int length);

/* nonzero when a frame of this length, FCS included, fails its check */
int mtsu_fcs_fails(const uint8_t *data, int length);

/* DPI forms */
int mtsu_model_fcs_byte(int crc, int value);
int mtsu_model_fcs_pass(int crc, int length);
int mtsu_model_fcs_word(int crc, long long data, int bytes);

#ifdef __cplusplus
}
#endif

#endif
