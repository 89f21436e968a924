/* ==========================================================================
 * mtsu_model_fec_check.c : standalone RS-FEC receive check of the model
 * ========================================================================== */

#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "mtsu_model.h"
#include "mtsu_model_fec.h"
#include "mtsu_model_rs.h"

#define WORDS      24000
#define BITS       (WORDS * 64)
#define INTERVAL   256
#define LANE_BITS  1320
#define MAX_CW     (BITS / LANE_BITS)
#define MAX_BLOCKS (MAX_CW * 80)
#define B_NS       ((1000.0 / 575.0) * 0.575 / 103.125)
#define SWITCH     3000
#define MIX_FROM   1000
#define MIX_UNTIL  (WORDS / 2)

static uint8_t  serial[4][BITS];
static int      lane_of[4];
static int      offset_of[4];
static uint8_t  blk_hdr[MAX_BLOCKS];
static uint64_t blk_payload[MAX_BLOCKS];
static uint64_t blk_plain[MAX_BLOCKS];
static int      blk_bad[MAX_BLOCKS];
static double   blk_wire[MAX_BLOCKS];
static long long blk_round[MAX_BLOCKS];
static int      blk_lane[MAX_BLOCKS];
static int      failures;

/* marker schedule, moved to a new interval at a marker round when asked */
static long long switch_round = -1;
static int      new_interval;

static int expect_marker(long long round)
{
  if (switch_round >= 0 && round >= switch_round) {
    return (round - switch_round) % new_interval == 0;
  }
  return round % INTERVAL == 0;
}

/* the model's scrambled rounds, saved as they are generated */
#define MAX_ROUNDS (MAX_CW * 4 + 64)
static uint8_t  sent_hdr[MAX_ROUNDS][20];
static uint64_t sent_payload[MAX_ROUNDS][20];
static long long sent_rounds;

static const uint8_t ctrl_types[15] = {
  0x1E, 0x2D, 0x33, 0x4B, 0x55, 0x66, 0x78, 0x87, 0x99, 0xAA, 0xB4, 0xCC, 0xD2, 0xE1, 0xFF
};

static void fail(const char *what, long long a, long long b)
{
  if (failures < 20) {
    printf("FAIL %s (%lld, %lld)\n", what, a, b);
  }
  failures++;
}

/* ==========================================================================
 * Lane lock
 * ========================================================================== */

static uint64_t lane_field(const uint8_t *bits, long long at, int count)
{
  uint64_t v = 0;
  int i;

  for (i = 0; i < count; i++) {
    v |= (uint64_t)bits[at + i] << i;
  }
  return v;
}

/* first bit position where the 48 fixed bits of entries 0 to 3 match */
static int lane_lock(int l, int *fec_lane)
{
  long long n;
  int x;

  for (n = 0; n + 64 < BITS; n++) {
    uint64_t m012 = lane_field(serial[l], n, 24);
    uint64_t m456 = lane_field(serial[l], n + 32, 24);

    for (x = 0; x < 4; x++) {
      uint64_t want = (uint64_t)mtsu_model_marker(x);
      if (m012 == want && m456 == (~want & 0xFFFFFFu)) {
        *fec_lane = x;
        return (int)n;
      }
    }
  }
  return -1;
}

/* ==========================================================================
 * Wire time of a physical lane bit, without clock noise
 * ========================================================================== */

static double phys_bit_time(int l, long long n)
{
  long long c = n / 64;
  double t0 = mtsu_model_lane_edge(0, l, c);
  double t1 = mtsu_model_lane_edge(0, l, c + 1);

  return t0 + (double)(n % 64) * (t1 - t0) / 64.0;
}

/* ==========================================================================
 * Reverse transcoding with descrambling
 * ========================================================================== */

static uint64_t descrambler;

static int descramble_bit(int in)
{
  int out = in ^ (int)((descrambler >> 38) & 1u) ^ (int)((descrambler >> 57) & 1u);

  descrambler = ((descrambler << 1) | (uint64_t)in) & ((1ULL << 58) - 1);
  return out;
}

static int scramble_bit(int plain)
{
  int out = plain ^ (int)((descrambler >> 38) & 1u) ^ (int)((descrambler >> 57) & 1u);

  descrambler = ((descrambler << 1) | (uint64_t)out) & ((1ULL << 58) - 1);
  return out;
}

static int cw_bit(const uint16_t *cw, int b)
{
  return mtsu_rs_bit(cw, b);
}

/* four blocks of one transcoded block, scrambled and plain */
static int reverse_transcode(const uint16_t *cw, int slot, uint8_t hdr[4], uint64_t scr[4],
                             uint64_t plain[4])
{
  int at = 257 * slot;
  int all_data = cw_bit(cw, at++);
  int first_ctrl = -1;
  int ok = 1;
  int m;
  int i;

  for (m = 0; m < 4; m++) {
    hdr[m] = 2;
    if (!all_data) {
      hdr[m] = cw_bit(cw, at++) ? 1 : 2;
      if (hdr[m] == 1 && first_ctrl < 0) {
        first_ctrl = m;
      }
    }
  }
  if (!all_data && first_ctrl < 0) {
    ok = 0;
  }
  for (m = 0; m < 4; m++) {
    scr[m] = 0;
    plain[m] = 0;
    for (i = 0; i < 64; i++) {
      int in;
      int out;

      if (m == first_ctrl && i >= 4 && i < 8) {
        /* type high nibble restored from the kept low nibble */
        int low = (int)(plain[m] & 0xFu);
        int type = -1;
        int t;

        for (t = 0; t < 15; t++) {
          if ((ctrl_types[t] & 0xF) == low) {
            type = ctrl_types[t];
          }
        }
        if (type < 0) {
          ok = 0;
          type = 0;
        }
        out = (type >> i) & 1;
        in = scramble_bit(out);
      } else {
        in = cw_bit(cw, at++);
        out = descramble_bit(in);
      }
      scr[m] |= (uint64_t)in << i;
      plain[m] |= (uint64_t)out << i;
    }
  }
  return ok;
}

/* ==========================================================================
 * Control blocks
 * ========================================================================== */

static int term_bytes(int type)
{
  static const uint8_t term[8] = {0x87, 0x99, 0xAA, 0xB4, 0xCC, 0xD2, 0xE1, 0xFF};
  int i;

  for (i = 0; i < 8; i++) {
    if (term[i] == type) {
      return i;
    }
  }
  return -1;
}

/* An idle block has every control code 0x00. Error blocks, terminates
 * outside frames and undecoded types count as error blocks outside
 * frames, and every control block other than a terminate ends a frame with
 * an error, or cancels it before its first data byte. */
static void receive_counts(int first, int blocks, int *stray, int *cancelled, int *ended_err)
{
  int in_frame = 0;
  int bytes = 0;
  int c;

  *stray = 0;
  *cancelled = 0;
  *ended_err = 0;

  /* from the first start, since the capture may begin inside a frame */
  for (c = first; c < blocks && !(blk_hdr[c] == 1 && (blk_plain[c] & 0xFF) == 0x78); c++) {
  }
  for (; c < blocks; c++) {
    int type = (int)(blk_plain[c] & 0xFF);
    int tail = term_bytes(type);
    int idle = type == 0x1E && (blk_plain[c] >> 8) == 0;
    int error = !idle && type != 0x4B && type != 0x78;

    if (blk_hdr[c] == 2) {
      bytes += 8;
      *stray += !in_frame;
      continue;
    }
    if (in_frame && tail >= 0) {
      in_frame = 0;
      continue;
    }
    if (in_frame) {
      *cancelled += bytes == 0;
      *ended_err += bytes != 0;
      in_frame = 0;
    } else {
      *stray += error;
    }
    if (type == 0x78) {
      in_frame = 1;
      bytes = 0;
    }
  }
}

/* ==========================================================================
 * Main
 * ========================================================================== */

int main(int argc, char **argv)
{
  int seed = argc > 1 ? atoi(argv[1]) : 1;
  double ppm = argc > 2 ? atof(argv[2]) : 100.0;
  int errors = argc > 3 ? atoi(argv[3]) : 0;
  int skew = argc > 4 ? atoi(argv[4]) : 64;
  int change = argc > 5 ? atoi(argv[5]) : 0;
  int codewords;
  int blocks = 0;
  int decoded[3] = {0, 0, 0};
  int symbols[4] = {0, 0, 0, 0};
  int frames_checked = 0;
  int frames_skipped = 0;
  int blocks_checked = 0;
  int model_frame = 0;
  long long cw;
  int outcome_before = MTSU_RS_CLEAN;
  long long first_cw;
  int last_bad = 0;
  int l;
  int x;
  int c;

  /* transmitter */
  mtsu_model_init(1, seed);
  mtsu_model_set_interval(INTERVAL);
  mtsu_model_set_ppm(0, ppm);
  mtsu_model_set_fec(0, errors != 4);
  mtsu_fec_random_map(0);
  mtsu_fec_random_skew(0, skew);
  mtsu_model_traffic(0, 1, 64, 600, 0, 3);
  for (c = 0; c < 40; c++) {
    mtsu_model_directed(0, 64 + c, c % 3, 0);
  }
  if (errors == 1) {
    mtsu_fec_random_errors(0, 60, 1, 7, MTSU_FEC_ANY);
  }
  if (errors == 2) {
    mtsu_fec_random_errors(0, 10, 8, 16, MTSU_FEC_ANY);
  }
  printf("seed %d, ppm %.1f, skew %.3f ns, lanes", seed, ppm, mtsu_model_skew_ns(0));
  for (x = 0; x < 4; x++) {
    printf(" %d@phys%d+%d", x, mtsu_fec_lane_phys(0, x), mtsu_fec_skew(0, x));
  }
  printf(", fec skew %.3f ns\n", mtsu_fec_skew_ns(0));

  for (c = 0; c < WORDS; c++) {
    for (l = 0; l < 4; l++) {
      int valid;
      uint64_t w = (uint64_t)mtsu_model_lane_word(0, l, &valid);
      int j;

      for (j = 0; j < 64; j++) {
        serial[l][64 * c + j] = (uint8_t)((w >> j) & 1u);
      }
    }
    while (sent_rounds < mtsu_model_round_now(0) && sent_rounds < MAX_ROUNDS) {
      mtsu_model_round_blocks(0, sent_rounds, sent_hdr[sent_rounds], sent_payload[sent_rounds]);
      sent_rounds++;
    }
    if (change > 0 && c == WORDS / 3) {
      new_interval = change;
      switch_round = mtsu_model_change_interval(change);
      printf("interval %d from round %lld\n", change, switch_round);
      if (switch_round % INTERVAL != 0) {
        fail("interval change off a marker round", switch_round, 0);
      }
    }
    if (errors == 4 && c == SWITCH) {
      mtsu_model_set_fec(0, 1);
    }
    if (errors == 5 && c == MIX_FROM) {
      mtsu_model_control_mix(0, MTSU_CTRL_ALL);
    }
    if (errors == 5 && c == MIX_UNTIL) {
      mtsu_model_control_mix(0, MTSU_CTRL_OFF);
    }
    if (errors == 3 && c == WORDS / 2) {
      mtsu_fec_symbol_errors(0, 0, MTSU_FEC_MESSAGE, 9, 0);
      mtsu_fec_symbol_errors(0, 3, MTSU_FEC_MARKER, 5, 0);
      mtsu_fec_symbol_errors(0, 6, MTSU_FEC_PARITY, 7, 0);
      mtsu_fec_symbol_errors(0, 9, MTSU_FEC_BURST, 7, 0);
      mtsu_fec_symbol_errors(0, 12, MTSU_FEC_LANE, 7, 2);
      mtsu_fec_symbol_errors(0, 15, MTSU_FEC_BURST, 8, 0);
    }
  }

  /* lane lock and map */
  codewords = MAX_CW;
  for (l = 0; l < 4; l++) {
    offset_of[l] = lane_lock(l, &lane_of[l]);
    if (offset_of[l] < 0) {
      fail("no marker on physical lane", l, 0);
      return 1;
    }

    /* a marker hit by errors is found one marker codeword later, and the
     * first one after a mode change one or more intervals later */
    offset_of[l] %= LANE_BITS * (INTERVAL / 4);
    if (lane_of[l] != -1 && mtsu_fec_lane_phys(0, lane_of[l]) != l) {
      fail("lane map", l, lane_of[l]);
    }
    if (offset_of[l] != mtsu_fec_skew(0, lane_of[l])) {
      fail("lane lock position", offset_of[l], mtsu_fec_skew(0, lane_of[l]));
    }
    if ((BITS - offset_of[l]) / LANE_BITS - 1 < codewords) {
      codewords = (BITS - offset_of[l]) / LANE_BITS - 1;
    }
  }

  /* regroup, decode and reverse transcoding, from the first codeword sent
   * whole in RS-FEC mode */
  first_cw = errors == 4 ? (SWITCH * 64 + skew * 330) / LANE_BITS + 1 : 0;
  for (cw = first_cw; cw < codewords; cw++) {
    uint16_t sym[MTSU_RS_N];
    mtsu_rs_result_t res;
    double wire = 1e18;
    int marker = expect_marker(4 * cw);
    int slot;

    memset(sym, 0, sizeof(sym));
    for (l = 0; l < 4; l++) {
      long long base = offset_of[l] + cw * LANE_BITS;
      int q;

      x = lane_of[l];
      for (q = 0; q < LANE_BITS; q++) {
        sym[4 * (q / 10) + x] |= (uint16_t)(serial[l][base + q] << (q % 10));
      }
      if (phys_bit_time(l, base) < wire) {
        wire = phys_bit_time(l, base);
      }
    }
    last_bad = cw > first_cw && outcome_before == MTSU_RS_UNCORRECTABLE;
    mtsu_rs_decode(sym, 0, &res);
    outcome_before = res.outcome;
    decoded[res.outcome]++;
    if (res.outcome == MTSU_RS_CORRECTED) {
      for (x = 0; x < 4; x++) {
        symbols[x] += res.lane_count[x];
      }
    }
    if (marker) {
      for (x = 0; x < 20; x++) {
        uint64_t m = 0;
        int q;

        for (q = 0; q < 64; q++) {
          int b = 64 * (x / 4) + q;
          m |= (uint64_t)((sym[4 * (b / 10) + x % 4] >> (b % 10)) & 1u) << q;
        }
        if (res.outcome != MTSU_RS_UNCORRECTABLE &&
            (int)(m & 0xFFFFFF) != mtsu_model_marker(x)) {
          fail("marker group entry", cw, x);
        }
      }
    }
    for (slot = marker ? 5 : 0; slot < 20; slot++) {
      uint8_t hdr[4];
      uint64_t scr[4];
      uint64_t plain[4];
      int ok = reverse_transcode(sym, slot, hdr, scr, plain);
      int m;
      int ctrl = 0;

      for (m = 0; m < 4; m++) {
        blk_hdr[blocks] = hdr[m];
        blk_payload[blocks] = scr[m];
        blk_plain[blocks] = plain[m];
        blk_bad[blocks] = !ok || res.outcome == MTSU_RS_UNCORRECTABLE ||
                          (blocks > 0 && m == 0 && slot == 0 && last_bad);
        blk_round[blocks] = 4 * cw + slot / 5;
        blk_lane[blocks] = 4 * (slot % 5) + m;
        blk_wire[blocks] = wire + (257 * slot + 5 + 64 * m - (ctrl ? 4 : 0)) * B_NS;
        ctrl |= hdr[m] == 1;
        blocks++;
      }
    }
  }

  /* blocks against the model's scrambled stream, after the descrambler fills */
  for (c = 80; c < blocks; c++) {
    const uint8_t *hdr = sent_hdr[blk_round[c]];
    const uint64_t *payload = sent_payload[blk_round[c]];

    if (blk_bad[c] || blk_round[c] >= sent_rounds) {
      continue;
    }
    if (hdr[blk_lane[c]] != blk_hdr[c] || payload[blk_lane[c]] != blk_payload[c]) {
      fail("block differs from the sent one", blk_round[c], blk_lane[c]);
    }
    blocks_checked++;
  }

  /* frames */
  for (c = 80; c < blocks; c++) {
    uint8_t data[2048];
    int len = 0;
    int bad = 0;
    int cut = 0;
    int d;
    int i;

    if (blk_hdr[c] != 1 || (blk_plain[c] & 0xFF) != 0x78 || blk_bad[c]) {
      continue;
    }
    for (d = c + 1; d < blocks; d++) {
      bad |= blk_bad[d];
      if (blk_hdr[d] == 2) {
        for (i = 0; i < 8 && len < 2048; i++) {
          data[len++] = (uint8_t)(blk_plain[d] >> (8 * i));
        }
        continue;
      }
      break;
    }
    if (d >= blocks) {
      break;
    }
    {
      int tail = blk_hdr[d] == 1 ? term_bytes((int)(blk_plain[d] & 0xFF)) : -1;

      /* any other block ends the frame with an error in the mix */
      if (tail < 0 && errors == 5) {
        cut = 1;
      } else if (tail < 0) {
        bad = 1;
      }
      for (i = 0; i < tail; i++) {
        data[len++] = (uint8_t)(blk_plain[d] >> (8 * (i + 1)));
      }
    }

    /* the model frame of this start */
    while (model_frame < mtsu_model_frame_count(0) &&
           (mtsu_model_frame_round(0, model_frame) < blk_round[c] ||
            (mtsu_model_frame_round(0, model_frame) == blk_round[c] &&
             mtsu_model_frame_lane(0, model_frame) < blk_lane[c]))) {
      model_frame++;
    }
    if (model_frame >= mtsu_model_frame_count(0) ||
        mtsu_model_frame_round(0, model_frame) != blk_round[c] ||
        mtsu_model_frame_lane(0, model_frame) != blk_lane[c]) {
      fail("start with no model frame", blk_round[c], blk_lane[c]);
      continue;
    }
    if (bad || (mtsu_model_frame_flags(0, model_frame) & 0x88) != 0) {
      frames_skipped++;
      continue;
    }
    if (len != mtsu_model_frame_len(0, model_frame)) {
      fail("frame length", len, mtsu_model_frame_len(0, model_frame));
    }
    if (cut != ((mtsu_model_frame_flags(0, model_frame) & 0x03) != 0)) {
      fail("frame cut", model_frame, cut);
    }
    for (i = 0; i < len; i++) {
      uint64_t q = (uint64_t)mtsu_model_frame_qword(0, model_frame, i / 8);
      if ((uint8_t)(q >> (8 * (i % 8))) != data[i]) {
        fail("frame byte", model_frame, i);
        break;
      }
    }
    if (fabs(blk_wire[c] - mtsu_model_frame_wire(0, model_frame)) > 1e-6) {
      fail("wire time", (long long)(blk_wire[c] * 1000), (long long)(mtsu_model_frame_wire(0, model_frame) * 1000));
    }
    frames_checked++;
  }

  /* decode outcomes against the model's prediction, whose codewords run
   * ahead of the captured ones */
  printf("%d codewords: %d clean, %d corrected, %d uncorrectable, symbols %d %d %d %d\n",
         codewords, decoded[0], decoded[1], decoded[2], symbols[0], symbols[1], symbols[2],
         symbols[3]);
  printf("model: %d corrected, %d uncorrectable, symbols %d %d %d %d, mismatches %d %d %d %d\n",
         mtsu_fec_corrected(0), mtsu_fec_uncorrectable(0), mtsu_fec_symbols(0, 0),
         mtsu_fec_symbols(0, 1), mtsu_fec_symbols(0, 2), mtsu_fec_symbols(0, 3),
         mtsu_fec_mismatches(0, 0), mtsu_fec_mismatches(0, 1), mtsu_fec_mismatches(0, 2),
         mtsu_fec_mismatches(0, 3));
  if (decoded[1] > mtsu_fec_corrected(0) || decoded[2] > mtsu_fec_uncorrectable(0) ||
      decoded[0] + decoded[1] + decoded[2] < 500) {
    fail("more decode events than the model predicts", decoded[1], decoded[2]);
  }
  if (errors == 0 && (decoded[1] != 0 || decoded[2] != 0)) {
    fail("errors without injection", decoded[1], decoded[2]);
  }
  printf("%d blocks checked, %d frames checked, %d frames skipped as touched\n", blocks_checked,
         frames_checked, frames_skipped);
  if (errors == 5) {
    int stray;
    int cancelled;
    int ended_err;

    receive_counts(80, blocks, &stray, &cancelled, &ended_err);
    printf("error blocks outside frames %d, cancelled %d, ended with err %d, model %d in %d words, %d, %d\n",
           stray, cancelled, ended_err, mtsu_model_control_count(0, MTSU_CTRL_ERROR_BLOCKS),
           mtsu_model_control_count(0, MTSU_CTRL_ERROR_WORDS),
           mtsu_model_control_count(0, MTSU_CTRL_CANCELLED),
           mtsu_model_control_count(0, MTSU_CTRL_ENDED_ERR));
    if (stray != mtsu_model_control_count(0, MTSU_CTRL_ERROR_BLOCKS) ||
        cancelled != mtsu_model_control_count(0, MTSU_CTRL_CANCELLED) ||
        ended_err != mtsu_model_control_count(0, MTSU_CTRL_ENDED_ERR)) {
      fail("control block counts", stray, mtsu_model_control_count(0, MTSU_CTRL_ERROR_BLOCKS));
    }
  }
  if (frames_checked < 100) {
    fail("too few frames", frames_checked, 0);
  }
  printf("%s\n", failures ? "CHECK FAILED" : "CHECK PASSED");
  return failures ? 1 : 0;
}
