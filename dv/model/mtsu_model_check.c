/* ==========================================================================
 * mtsu_model_check.c : standalone receive-side check of the model
 * ========================================================================== */

#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "mtsu_model.h"
#include "mtsu_model_fcs.h"

#define WORDS      48000
#define BITS       (WORDS * 64)
#define SLOT_BITS  (BITS / 5)
#define MAX_BLOCKS (SLOT_BITS / 66)
#define MAX_FRAMES 4096
#define INTERVAL   512

/* applied rate words, ns per core cycle with 40 fraction bits */
#define RATE_NOMINAL 1912194135263LL
#define RATE_SWING   (1LL << 33)
#define RATE_UNIT    1099511627776.0

typedef struct {
  int      lane;
  int      offset;
  int      blocks;
  uint8_t  hdr[MAX_BLOCKS];
  uint64_t payload[MAX_BLOCKS];
  int      first_marker;
} slot_t;

typedef struct {
  int      len;
  uint8_t  data[2048];
  double   wire;
  int      lane;
  int      round;
  int      err;
  int      cancel;
} rx_frame_t;

static uint8_t    serial[4][BITS];
static slot_t     slots[20];
static rx_frame_t rx[MAX_FRAMES];
static int        rx_count;
static int        failures;

/* marker schedule, moved to a new interval at a marker round when asked */
static long long  switch_round = -1;
static int        new_interval;

static int expect_marker(long long round)
{
  if (switch_round >= 0 && round >= switch_round) {
    return (round - switch_round) % new_interval == 0;
  }
  return round % INTERVAL == 0;
}

static void fail(const char *what, int a, int b)
{
  if (failures < 20) {
    printf("FAIL %s (%d, %d)\n", what, a, b);
  }
  failures++;
}

/* ==========================================================================
 * Block lock and marker search
 * ========================================================================== */

static int slot_bit(int phys, int phase, long long m)
{
  return serial[phys][5 * m + phase];
}

static void slot_lock(int phys, int phase, slot_t *s)
{
  int o;
  int i;
  int b;

  for (o = 0; o < 66; o++) {
    int good = 1;
    for (i = 300; i < 600 && good; i++) {
      long long m = o + 66LL * i;
      int h = slot_bit(phys, phase, m) | (slot_bit(phys, phase, m + 1) << 1);
      good = h == 1 || h == 2;
    }
    if (good) {
      break;
    }
  }
  if (o == 66) {
    fail("block lock", phys, phase);
    return;
  }
  s->offset = o;
  s->blocks = (SLOT_BITS - o) / 66;
  for (i = 0; i < s->blocks; i++) {
    long long m = o + 66LL * i;
    s->hdr[i] = (uint8_t)(slot_bit(phys, phase, m) | (slot_bit(phys, phase, m + 1) << 1));
    s->payload[i] = 0;
    for (b = 0; b < 64; b++) {
      s->payload[i] |= (uint64_t)slot_bit(phys, phase, m + 2 + b) << b;
    }
  }
}

static int marker_lane(const slot_t *s, int i)
{
  int k;
  uint64_t p = s->payload[i];

  if (s->hdr[i] != 1) {
    return -1;
  }
  for (k = 0; k < 20; k++) {
    uint64_t m = (uint64_t)mtsu_model_marker(k);
    if ((p & 0xFFFFFF) == m && ((p >> 32) & 0xFFFFFF) == (~m & 0xFFFFFF)) {
      return k;
    }
  }
  return -1;
}

static uint8_t bip_block(uint8_t bip, uint8_t hdr, uint64_t payload)
{
  int i;

  for (i = 0; i < 66; i++) {
    int bit = i < 2 ? (hdr >> i) & 1 : (int)((payload >> (i - 2)) & 1);
    if (bit) {
      bip ^= (uint8_t)(1u << (i < 2 ? 3 + i : (i - 2) % 8));
    }
  }
  return bip;
}

/* ==========================================================================
 * Main
 * ========================================================================== */

int main(int argc, char **argv)
{
  int seed = argc > 1 ? atoi(argv[1]) : 1;
  double ppm = argc > 2 ? atof(argv[2]) : 80.0;
  int bit_errors = argc > 3 ? atoi(argv[3]) : 0;
  int change = argc > 4 ? atoi(argv[4]) : 0;
  int l;
  int s;
  int k;
  int i;
  int c;
  slot_t *by_lane[20];
  double period;
  double ui;
  uint64_t descr = 0;
  int open = -1;
  int round;
  int rounds;
  int markers_checked = 0;
  int frames_matched = 0;
  int model_index = 0;
  int hit_frames = 0;
  int hit_altered = 0;
  double worst = 0.0;
  double wire;

  mtsu_model_init(1, seed);
  mtsu_model_set_interval(INTERVAL);
  mtsu_model_set_ppm(0, ppm);
  mtsu_model_random_assign(0);
  mtsu_model_random_skew(0, 64);
  mtsu_model_traffic(0, 1, 64, 600, 0, 3);
  mtsu_model_directed(0, 64, 0, MTSU_DIR_ERR_AFTER_START);
  mtsu_model_directed(0, 100, 1, MTSU_DIR_ERR_MID);
  mtsu_model_directed(0, 64, 0, MTSU_DIR_TERM_EMPTY);
  mtsu_model_directed(0, 72, 0, MTSU_DIR_LAST_LANE | MTSU_DIR_AFTER_MARKER);
  mtsu_model_directed(0, 64, 0, 0);
  mtsu_model_directed(0, 64, 0, 0);
  period = mtsu_model_lane_period(0);
  ui = period / 64.0;
  printf("skew %.3f ns (%.2f blocks), period %.6f ns\n", mtsu_model_skew_ns(0),
         mtsu_model_skew_ns(0) / 12.8, period);

  /* lane words, with data bit errors spread over the run when asked */
  for (c = 0; c < WORDS; c++) {
    if (change > 0 && c == WORDS / 3) {
      new_interval = change;
      switch_round = mtsu_model_change_interval(change);
      printf("interval %d from round %lld\n", change, switch_round);
      if (switch_round % INTERVAL != 0) {
        fail("interval change off a marker round", (int)switch_round, 0);
      }
    }
    if (bit_errors > 0 && c % (WORDS / bit_errors) == 1000 && c < WORDS - 2000) {
      mtsu_model_data_bit_error(0, (c / (WORDS / bit_errors)) % 4, 1);
    }
    for (l = 0; l < 4; l++) {
      int valid;
      uint64_t w = (uint64_t)mtsu_model_lane_word(0, l, &valid);
      for (i = 0; i < 64; i++) {
        serial[l][64 * c + i] = (uint8_t)((w >> i) & 1);
      }
    }
  }

  /* slots, block lock and lane identity */
  for (k = 0; k < 20; k++) {
    by_lane[k] = NULL;
  }
  for (l = 0; l < 4; l++) {
    for (s = 0; s < 5; s++) {
      slot_t *sl = &slots[5 * l + s];
      slot_lock(l, s, sl);
      sl->lane = -1;
      sl->first_marker = -1;
      for (i = 0; i < sl->blocks; i++) {
        int id = marker_lane(sl, i);
        if (sl->lane >= 0 && expect_marker(i - sl->first_marker) && id != sl->lane) {
          fail("missing marker", 5 * l + s, i);
        }
        if (id >= 0) {
          if (sl->lane >= 0 && (sl->lane != id || !expect_marker(i - sl->first_marker))) {
            fail("marker spacing", 5 * l + s, i);
          }
          if (sl->lane < 0) {
            sl->lane = id;
            sl->first_marker = i;
          }
        }
      }
      if (sl->lane < 0 || by_lane[sl->lane] != NULL) {
        fail("lane identity", 5 * l + s, sl->lane);
        continue;
      }
      by_lane[sl->lane] = sl;
    }
  }
  if (failures) {
    printf("FAILED %d\n", failures);
    return 1;
  }

  /* BIP of every marker after the first */
  for (k = 0; k < 20; k++) {
    slot_t *sl = by_lane[k];
    uint8_t bip = 0;
    for (i = sl->first_marker; i < sl->blocks; i++) {
      if (expect_marker(i - sl->first_marker) && i > sl->first_marker) {
        uint8_t bip3 = (uint8_t)(sl->payload[i] >> 24);
        uint8_t bip7 = (uint8_t)(sl->payload[i] >> 56);
        if ((bip3 != bip || bip7 != (uint8_t)~bip) && bit_errors == 0) {
          fail("BIP", k, i);
        }
        markers_checked++;
        bip = 0;
      }
      bip = bip_block(bip, sl->hdr[i], sl->payload[i]);
    }
  }

  /* rounds from the first marker of each lane */
  rounds = MAX_BLOCKS;
  for (k = 0; k < 20; k++) {
    int left = by_lane[k]->blocks - by_lane[k]->first_marker;
    rounds = left < rounds ? left : rounds;
  }
  for (round = 0; round < rounds; round++) {
    double w = 1e30;

    if (expect_marker(round)) {
      continue;
    }
    for (k = 0; k < 20; k++) {
      slot_t *sl = by_lane[k];
      int idx = sl->first_marker + round;
      int phys = (int)(sl - slots) / 5;
      int phase = (int)(sl - slots) % 5;
      double n = 5.0 * (sl->offset + 66.0 * idx) + phase;
      double t = mtsu_model_lane_phase(0, phys) + n * ui;
      w = t < w ? t : w;
    }
    for (k = 0; k < 20; k++) {
      slot_t *sl = by_lane[k];
      int idx = sl->first_marker + round;
      uint64_t in = sl->payload[idx];
      uint64_t out = 0;
      uint8_t bytes[8];
      uint8_t type;

      for (i = 0; i < 64; i++) {
        uint64_t bit = ((in >> i) ^ (descr >> 38) ^ (descr >> 57)) & 1u;
        out |= bit << i;
        descr = ((descr << 1) | ((in >> i) & 1u)) & ((1ULL << 58) - 1);
      }
      for (i = 0; i < 8; i++) {
        bytes[i] = (uint8_t)(out >> (8 * i));
      }
      if (round == 1) {
        continue;
      }
      type = bytes[0];
      if (sl->hdr[idx] == 2) {
        if (open >= 0 && rx[open].len + 8 <= (int)sizeof(rx[open].data)) {
          memcpy(&rx[open].data[rx[open].len], bytes, 8);
          rx[open].len += 8;
        }
      } else if (sl->hdr[idx] != 1) {
        fail("sync header", k, idx);
      } else if (type == 0x78) {
        if ((bytes[1] != 0x55 || bytes[7] != 0xD5) && bit_errors == 0) {
          fail("preamble", k, idx);
        }
        if (open >= 0 && bit_errors == 0) {
          fail("start inside frame", k, idx);
        }
        if (rx_count < MAX_FRAMES) {
          open = rx_count++;
          memset(&rx[open], 0, sizeof(rx[open]));
          rx[open].wire = w + MTSU_MODEL_AGG_NS * k;
          rx[open].lane = k;
          rx[open].round = round;
        }
      } else if (type == 0x1E) {
        if (out >> 8 != 0 && open >= 0) {
          if (rx[open].len == 0) {
            rx[open].cancel = 1;
          } else {
            rx[open].err = 1;
          }
          open = -1;
        }
      } else {
        int t;
        static const uint8_t term[8] = { 0x87, 0x99, 0xAA, 0xB4, 0xCC, 0xD2, 0xE1, 0xFF };
        for (t = 0; t < 8 && term[t] != type; t++) {
        }
        if (t == 8 && bit_errors == 0) {
          fail("block type", type, idx);
        } else if (t == 8) {
          if (open >= 0) {
            rx[open].err = 1;
            open = -1;
          }
        } else if (open >= 0) {
          memcpy(&rx[open].data[rx[open].len], &bytes[1], (size_t)t);
          rx[open].len += t;
          if (rx[open].len == 0) {
            rx[open].cancel = 1;
          }
          open = -1;
        }
      }
    }
  }

  /* compare with the model's frames */
  if (bit_errors > 0) {
    int next_rx = 0;

    /* Frames are found by their start block. A frame that no bit error
     * reached must arrive whole and pass its FCS check. */
    for (model_index = 0; model_index < mtsu_model_frame_count(0); model_index++) {
      int flags = mtsu_model_frame_flags(0, model_index);
      int len = mtsu_model_frame_len(0, model_index);
      long long r = mtsu_model_frame_round(0, model_index);
      int lane = mtsu_model_frame_lane(0, model_index);
      int found = -1;
      int same = 0;

      if (r < 2 || r >= rounds - 8 || (flags & MTSU_FR_CANCEL)) {
        continue;
      }
      while (next_rx < rx_count && (rx[next_rx].round < r ||
                                    (rx[next_rx].round == r && rx[next_rx].lane < lane))) {
        next_rx++;
      }
      if (next_rx >= rx_count - 1) {
        break;
      }
      if (rx[next_rx].round == r && rx[next_rx].lane == lane) {
        found = next_rx;
      }
      if (found >= 0 && rx[found].len == len && !rx[found].cancel) {
        int q;
        same = 1;
        for (q = 0; q < len; q++) {
          if (rx[found].data[q] != (uint8_t)((uint64_t)mtsu_model_frame_qword(0, model_index, q / 8) >> (8 * (q % 8)))) {
            same = 0;
          }
        }
      }
      if (flags & MTSU_FR_HIT) {
        hit_frames++;
        hit_altered += !same;
        if (found >= 0 && !same && !rx[found].err && !mtsu_fcs_fails(rx[found].data, rx[found].len)) {
          fail("altered frame passes its FCS check", found, model_index);
        }
        continue;
      }
      if (!same || rx[found].err != ((flags & MTSU_FR_ERR) != 0)) {
        fail("frame without a bit error", model_index, found);
      } else if (((flags & MTSU_FR_FCS) != 0) != mtsu_fcs_fails(rx[found].data, rx[found].len)) {
        fail("FCS prediction", model_index, found);
      }
      frames_matched++;
    }
    printf("bit errors %d, frames reached %d, altered or lost %d\n", bit_errors, hit_frames,
           hit_altered);
    if (hit_altered == 0) {
      fail("no frame altered by the bit errors", 0, 0);
    }
  }
  for (i = 0; i < rx_count && bit_errors == 0; i++) {
    int flags;
    int len;
    double err;

    if (i == rx_count - 1 && open == i) {
      break;
    }
    while (model_index < mtsu_model_frame_count(0) &&
           mtsu_model_frame_round(0, model_index) < 2) {
      model_index++;
    }
    if (model_index >= mtsu_model_frame_count(0)) {
      fail("extra frame", i, 0);
      break;
    }
    flags = mtsu_model_frame_flags(0, model_index);
    len = mtsu_model_frame_len(0, model_index);
    if (((flags & MTSU_FR_CANCEL) != 0) != (rx[i].cancel != 0)) {
      fail("cancel flag", i, model_index);
    }
    if (((flags & MTSU_FR_ERR) != 0) != (rx[i].err != 0 || mtsu_fcs_fails(rx[i].data, rx[i].len)) &&
        !(flags & MTSU_FR_CANCEL)) {
      fail("error flag", i, model_index);
    }
    if (!(flags & MTSU_FR_CANCEL) &&
        ((flags & MTSU_FR_FCS) != 0) != mtsu_fcs_fails(rx[i].data, rx[i].len)) {
      fail("FCS prediction", i, model_index);
    }
    if (!(flags & MTSU_FR_CANCEL)) {
      int q;
      if (rx[i].len != len) {
        fail("length", rx[i].len, len);
      }
      for (q = 0; q < (len + 7) / 8; q++) {
        uint64_t e = (uint64_t)mtsu_model_frame_qword(0, model_index, q);
        int b;
        for (b = 0; b < 8 && 8 * q + b < len; b++) {
          if (rx[i].data[8 * q + b] != (uint8_t)(e >> (8 * b))) {
            fail("data", i, 8 * q + b);
          }
        }
      }
    }
    if (rx[i].lane != mtsu_model_frame_lane(0, model_index)) {
      fail("start lane", i, model_index);
    }
    err = fabs(rx[i].wire - mtsu_model_frame_wire(0, model_index));
    worst = err > worst ? err : worst;
    if (err > 1e-6) {
      fail("wire time", i, model_index);
    }
    frames_matched++;
    model_index++;
  }

  /* time of day arithmetic */
  mtsu_model_tod_anchor(100.0, 5, 999999990, 0, 7);
  if (fabs(mtsu_model_tod_error(120.0, 6, 10, 0, 7)) > 1e-3) {
    fail("tod rollover", 0, 0);
  }
  mtsu_model_tod_step(7, 1, 0, 500);
  if (fabs(mtsu_model_tod_error(120.0, 5, 999999510, 0, 8)) > 1e-3) {
    fail("tod step", 0, 0);
  }
  if (mtsu_model_pps_code(109.0, 7, 1000000000, 655) != (int)floor(1.0 * 65536 / 655)) {
    fail("pps code", mtsu_model_pps_code(110.0, 7, 1000000000, 655), 0);
  }

  /* rates of the edge intervals and the status rules of the wire time */
  mtsu_model_set_rate(1000.0 * MTSU_MODEL_CORE_NS, RATE_NOMINAL);
  for (k = 0; k < 5; k++) {
    mtsu_model_set_rate((2000.0 + 100.0 * k) * MTSU_MODEL_CORE_NS,
                        RATE_NOMINAL + (k % 2 == 0 ? RATE_SWING : -RATE_SWING));
  }
  wire = 1990.5 * MTSU_MODEL_CORE_NS;
  if (mtsu_model_changes_after(wire, 2400) != 5 ||
      mtsu_model_stamp_rule(wire, 2400) != MTSU_RULE_CHANGES) {
    fail("five rate changes", mtsu_model_changes_after(wire, 2400), 0);
  }
  if (mtsu_model_changes_after(wire, 2399) != 4 ||
      mtsu_model_stamp_rule(wire, 2399) != MTSU_RULE_KEPT) {
    fail("four rate changes", mtsu_model_changes_after(wire, 2399), 0);
  }
  if (mtsu_model_stamp_rule(2401.0 * MTSU_MODEL_CORE_NS + 0.01, 2401) != MTSU_RULE_AFTER_EDGE) {
    fail("wire time after the edge", 0, 0);
  }
  if (mtsu_model_stamp_rule(8000.0 * MTSU_MODEL_CORE_NS - 8192.0, 8000) != MTSU_RULE_TOO_OLD ||
      mtsu_model_stamp_rule(8000.0 * MTSU_MODEL_CORE_NS - 8191.9, 8000) != MTSU_RULE_KEPT) {
    fail("age window", 0, 0);
  }
  if (fabs(mtsu_model_rate_at_edge(1999) - RATE_NOMINAL / RATE_UNIT) > 1e-12 ||
      fabs(mtsu_model_rate_at_edge(2000) - (RATE_NOMINAL + RATE_SWING) / RATE_UNIT) > 1e-12) {
    fail("rate of an edge interval", 0, 0);
  }
  if (fabs(mtsu_model_tb_span(1999.5 * MTSU_MODEL_CORE_NS, 2000.5 * MTSU_MODEL_CORE_NS) -
           (2.0 * RATE_NOMINAL + RATE_SWING) / 2.0 / RATE_UNIT) > 1e-6) {
    fail("time base across a change", 0, 0);
  }

  printf("markers %d, frames %d of %d, worst wire time %.3g ns\n", markers_checked,
         frames_matched, mtsu_model_frame_count(0), worst);
  if (failures || frames_matched < 100) {
    printf("FAILED %d\n", failures);
    return 1;
  }
  printf("PASSED\n");
  return 0;
}
