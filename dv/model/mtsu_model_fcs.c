/* ==========================================================================
 * mtsu_model_fcs.c : CRC-32 frame check sequence model
 * ========================================================================== */

#include "mtsu_model_fcs.h"

/* ==========================================================================
 * Bit-serial register
 * ========================================================================== */

uint32_t mtsu_fcs_byte(uint32_t crc, uint8_t value)
{
    crc ^= value;
    for (int bit = 0; bit < 8; bit++) {
        if (crc & 1u) {
            crc = (crc >> 1) ^ 0xedb88320u;
        } else {
            crc >>= 1;
        }
    }
    return crc;
}

uint32_t mtsu_fcs_of(const uint8_t *data, int length)
{
    uint32_t crc = MTSU_FCS_INIT;
    for (int i = 0; i < length; i++) {
        crc = mtsu_fcs_byte(crc, data[i]);
    }
    return ~crc;
}

int mtsu_fcs_fails(const uint8_t *data, int length)
{
    uint32_t crc = MTSU_FCS_INIT;
    if (length < 5) {
        return 1;
    }
    for (int i = 0; i < length; i++) {
        crc = mtsu_fcs_byte(crc, data[i]);
    }
    return crc != MTSU_FCS_RESIDUE;
}

/* ==========================================================================
 * DPI
 * ========================================================================== */

/* a testbench folds bytes in one at a time from MTSU_FCS_INIT */
int mtsu_model_fcs_byte(int crc, int value)
{
    return (int)mtsu_fcs_byte((uint32_t)crc, (uint8_t)value);
}

int mtsu_model_fcs_pass(int crc, int length)
{
    return (length >= 5) && ((uint32_t)crc == MTSU_FCS_RESIDUE);
}

/* the low bytes of a 64-bit word, byte 0 first */
int mtsu_model_fcs_word(int crc, long long data, int bytes)
{
    uint32_t value = (uint32_t)crc;
    for (int i = 0; i < bytes && i < 8; i++) {
        value = mtsu_fcs_byte(value, (uint8_t)((unsigned long long)data >> (8 * i)));
    }
    return (int)value;
}
