// ============================================================================
// mtsu_tb_pkg.sv : testbench types, model imports and scoreboard
// ============================================================================

`timescale 1ns / 1fs

package mtsu_tb_pkg;

  import mtsu_pkg::*;

  // ==========================================================================
  // Model imports
  // ==========================================================================

  import "DPI-C" function void mtsu_model_init(input int ports, input int seed);
  import "DPI-C" function int mtsu_model_pick(input int lo, input int hi);
  import "DPI-C" function void mtsu_model_set_marker(input int lane, input int m012);
  import "DPI-C" function int mtsu_model_marker(input int lane);
  import "DPI-C" function void mtsu_model_set_interval(input int interval);
  import "DPI-C" function void mtsu_model_set_ppm(input int port, input real ppm);
  import "DPI-C" function void mtsu_model_set_skew(input int port, input int lane, input int bits);
  import "DPI-C" function void mtsu_model_random_skew(input int port, input int max_blocks);
  import "DPI-C" function void mtsu_model_set_assign(input int port, input int lane,
                                                     input int phys, input int slot);
  import "DPI-C" function void mtsu_model_random_assign(input int port);
  import "DPI-C" function void mtsu_model_set_phase(input int port, input int phys,
                                                    input real phase_ns);
  import "DPI-C" function real mtsu_model_lane_period(input int port);
  import "DPI-C" function real mtsu_model_lane_phase(input int port, input int phys);
  import "DPI-C" function real mtsu_model_skew_ns(input int port);
  import "DPI-C" function real mtsu_model_round_time(input int port, input longint round);
  import "DPI-C" function real mtsu_model_next_marker_time(input int port, input int lane,
                                                           input real t_ns);
  import "DPI-C" function real mtsu_model_lane_time(input int port, input int phys);
  import "DPI-C" function int mtsu_model_earliest_phys(input int port);
  import "DPI-C" function int mtsu_model_deepest_lane(input int port);
  import "DPI-C" function int mtsu_model_lane_phys(input int port, input int pcs_lane);
  import "DPI-C" function real mtsu_model_lane_lead(input int port, input int pcs_lane);
  import "DPI-C" function void mtsu_model_traffic(input int port, input int enable,
                                                  input int min_len, input int max_len,
                                                  input int min_gap, input int max_gap);
  import "DPI-C" function void mtsu_model_directed(input int port, input int len,
                                                   input int gap, input int options);
  import "DPI-C" function void mtsu_model_set_max_len(input int port, input int max_len);
  import "DPI-C" function void mtsu_model_marker_error(input int port, input int lane,
                                                       input int bit_idx);
  import "DPI-C" function void mtsu_model_bit_error(input int port, input int phys,
                                                    input int count);
  import "DPI-C" function void mtsu_model_data_bit_error(input int port, input int phys,
                                                         input int count);
  import "DPI-C" function void mtsu_model_header_error(input int port, input int phys,
                                                       input int count);
  import "DPI-C" function void mtsu_model_burst_error(input int port, input int phys,
                                                      input int bits);
  import "DPI-C" function void mtsu_model_block_slip(input int port, input int pcs_lane,
                                                     input int blocks);
  import "DPI-C" function int mtsu_model_earliest_lane(input int port);
  import "DPI-C" function void mtsu_model_lane_loss(input int port, input int phys,
                                                    input int blocks);
  import "DPI-C" function void mtsu_model_loose_window(input int port, input real from_ns,
                                                       input real to_ns);
  import "DPI-C" function void mtsu_model_loose_close(input int port, input real to_ns);
  import "DPI-C" function longint mtsu_model_lane_word(input int port, input int phys,
                                                       output int valid);
  import "DPI-C" function int mtsu_model_frame_count(input int port);
  import "DPI-C" function int mtsu_model_frame_len(input int port, input int index);
  import "DPI-C" function int mtsu_model_frame_flags(input int port, input int index);
  import "DPI-C" function longint mtsu_model_frame_qword(input int port, input int index,
                                                         input int qword);
  import "DPI-C" function real mtsu_model_frame_wire(input int port, input int index);
  import "DPI-C" function int mtsu_model_frame_lane(input int port, input int index);
  import "DPI-C" function void mtsu_model_frame_release(input int port, input int index);
  import "DPI-C" function longint mtsu_model_round_now(input int port);
  import "DPI-C" function void mtsu_model_tod_anchor(input real t_ns, input longint sec,
                                                     input int ns, input int frac,
                                                     input int epoch);
  import "DPI-C" function void mtsu_model_tod_step(input int epoch, input int neg,
                                                   input longint sec, input int ns);
  import "DPI-C" function void mtsu_model_set_port_offsets(input int port, input int epoch,
                                                           input int latency, input int asym);
  import "DPI-C" function real mtsu_model_tod_error(input real t_ns, input longint sec,
                                                    input int ns, input int frac,
                                                    input int epoch);
  import "DPI-C" function real mtsu_model_stamp_error(input int port, input int index,
                                                      input longint sec, input int ns,
                                                      input int frac, input int epoch);
  import "DPI-C" function real mtsu_model_tod_at(input real t_ns, input int epoch);
  import "DPI-C" function real mtsu_model_rate_ns();
  import "DPI-C" function real mtsu_model_pps_rest(input real t_ns, input int epoch,
                                                   input int period, input int offset);
  import "DPI-C" function int mtsu_model_pps_code(input real t_ns, input int epoch,
                                                  input int period, input int step);
  import "DPI-C" function int mtsu_model_fcs_word(input int crc, input longint data,
                                                  input int bytes);
  import "DPI-C" function int mtsu_model_fcs_pass(input int crc, input int length);

  // RS-FEC transmit side
  import "DPI-C" function void mtsu_model_set_fec(input int port, input int on);
  import "DPI-C" function int mtsu_model_fec(input int port);
  import "DPI-C" function void mtsu_fec_set_bypass(input int port, input int bypass_corr,
                                                   input int bypass_ind);
  import "DPI-C" function void mtsu_fec_set_lane(input int port, input int phys,
                                                 input int fec_lane);
  import "DPI-C" function void mtsu_fec_random_map(input int port);
  import "DPI-C" function int mtsu_fec_lane_phys(input int port, input int fec_lane);
  import "DPI-C" function void mtsu_fec_set_skew(input int port, input int fec_lane,
                                                 input int bits);
  import "DPI-C" function int mtsu_fec_skew(input int port, input int fec_lane);
  import "DPI-C" function void mtsu_fec_random_skew(input int port, input int max_blocks);
  import "DPI-C" function real mtsu_fec_skew_ns(input int port);
  import "DPI-C" function int mtsu_fec_deepest_lane(input int port);
  import "DPI-C" function int mtsu_fec_earliest_lane(input int port);
  import "DPI-C" function real mtsu_fec_lane_lead(input int port, input int fec_lane);
  import "DPI-C" function longint mtsu_fec_codeword_now(input int port);
  import "DPI-C" function real mtsu_fec_codeword_time(input int port, input longint cw);
  import "DPI-C" function longint mtsu_fec_next_marker(input int port, input longint cw);
  import "DPI-C" function longint mtsu_fec_symbol_errors(input int port, input int ahead,
                                                         input int where, input int count,
                                                         input int lane);
  import "DPI-C" function void mtsu_fec_random_errors(input int port, input int percent,
                                                      input int count_lo, input int count_hi,
                                                      input int where);
  import "DPI-C" function int mtsu_fec_corrected(input int port);
  import "DPI-C" function int mtsu_fec_uncorrectable(input int port);
  import "DPI-C" function int mtsu_fec_symbols(input int port, input int fec_lane);
  import "DPI-C" function int mtsu_fec_mismatches(input int port, input int fec_lane);
  import "DPI-C" function int mtsu_fec_restarts(input int port);
  import "DPI-C" function int mtsu_fec_events(input int port, input int kind);
  import "DPI-C" function int mtsu_fec_frame_touch(input int port, input int index);

  // control block mix of the transmit side
  import "DPI-C" function void mtsu_model_control_mix(input int port, input int mode);
  import "DPI-C" function int mtsu_model_control_count(input int port, input int what);
  import "DPI-C" function int mtsu_model_control_seen(input int port, input int kind,
                                                      input int position, input int first);
  import "DPI-C" function int mtsu_model_control_outside(input int port, input int kind);
  import "DPI-C" function int mtsu_model_frame_end_kind(input int port, input int index);

  // ==========================================================================
  // Constants
  // ==========================================================================

  localparam real CORE_PERIOD_NS = 1000.0 / 575.0;

  localparam int FR_ERR    = 1;
  localparam int FR_CANCEL = 2;
  localparam int FR_TRUNC  = 4;
  localparam int FR_LOOSE  = 8;
  localparam int FR_AFTER_TERM = 16;
  localparam int FR_MARKER_GAP = 32;
  localparam int FR_FCS    = 64;
  localparam int FR_HIT    = 128;
  localparam int FR_UNSURE = FR_LOOSE | FR_HIT;

  // TUSER bits by position, so the checks do not depend on the field names
  localparam int TUSER_STAMP_MSB = 111;
  localparam int TUSER_ERR       = 112;
  localparam int TUSER_FCS       = 114;
  localparam int FCS_INIT        = 32'hFFFFFFFF;

  // core cycles from a frame's end entering the check to its result
  localparam int FCS_CHECK_CYCLES = 7;

  localparam int DIR_ERR_AFTER_START  = 1;
  localparam int DIR_LOSS_AFTER_START = 2;
  localparam int DIR_ERR_MID          = 4;
  localparam int DIR_LAST_LANE        = 8;
  localparam int DIR_AFTER_MARKER     = 16;
  localparam int DIR_TERM_EMPTY       = 32;

  // global page
  localparam logic [15:0] R_ID              = 16'h000;
  localparam logic [15:0] R_BUILD0          = 16'h008;
  localparam logic [15:0] R_IRQ_STATUS      = 16'h010;
  localparam logic [15:0] R_IRQ_MASK        = 16'h014;
  localparam logic [15:0] R_LANE_LOCK       = 16'h020;
  localparam logic [15:0] R_MARKER_INTERVAL = 16'h024;
  localparam logic [15:0] R_RATE_LO         = 16'h040;
  localparam logic [15:0] R_RATE_HI         = 16'h044;
  localparam logic [15:0] R_REF_PERIOD      = 16'h054;
  localparam logic [15:0] R_PPS_WIDTH       = 16'h058;
  localparam logic [15:0] R_DELAY_STEP      = 16'h05C;
  localparam logic [15:0] R_SNAP_NS         = 16'h070;
  localparam logic [15:0] R_SNAP_FRAC_EPOCH = 16'h074;
  localparam logic [15:0] R_SNAP_SEC_LO     = 16'h078;
  localparam logic [15:0] R_SNAP_SEC_HI     = 16'h07C;
  localparam logic [15:0] R_SNAP_TB_LO      = 16'h080;
  localparam logic [15:0] R_SNAP_TB_HI      = 16'h084;
  localparam logic [15:0] R_STEP_NS         = 16'h090;
  localparam logic [15:0] R_STEP_SEC_LO     = 16'h094;
  localparam logic [15:0] R_STEP_SEC_HI     = 16'h098;
  localparam logic [15:0] R_STEP_CTRL       = 16'h09C;
  localparam logic [15:0] R_MARKER_0        = 16'h100;

  // port page, offsets from 0x1000 x (p + 1)
  localparam logic [15:0] P_CTRL          = 16'h000;
  localparam logic [15:0] P_MAX_LEN       = 16'h004;
  localparam logic [15:0] P_LATENCY       = 16'h008;
  localparam logic [15:0] P_ASYM          = 16'h00C;
  localparam logic [15:0] P_STATUS        = 16'h020;
  localparam logic [15:0] P_BLOCK_LOCK    = 16'h024;
  localparam logic [15:0] P_MARKER_LOCK   = 16'h028;
  localparam logic [15:0] P_SKEW_0        = 16'h040;
  localparam logic [15:0] P_HDR_ERR_0     = 16'h100;
  localparam logic [15:0] P_MISMATCH_0    = 16'h180;
  localparam logic [15:0] P_GRAY_JUMP_0   = 16'h200;
  localparam logic [15:0] P_FAULT_CNT     = 16'h240;
  localparam logic [15:0] P_BLK_ERR_CNT   = 16'h244;
  localparam logic [15:0] P_FRAME_CNT     = 16'h248;
  localparam logic [15:0] P_FRAME_ERR_CNT = 16'h24C;
  localparam logic [15:0] P_DROP_CNT      = 16'h250;
  localparam logic [15:0] P_CANCEL_CNT    = 16'h254;
  localparam logic [15:0] P_TRUNC_CNT     = 16'h258;
  localparam logic [15:0] P_RESYNC_CNT    = 16'h25C;
  localparam logic [15:0] P_PERR_CNT      = 16'h260;
  localparam logic [15:0] P_STAMP_INV_CNT = 16'h264;
  localparam logic [15:0] P_FCS_ERR_CNT   = 16'h268;

  // RS-FEC registers of the port page
  localparam logic [15:0] P_FEC_CTRL      = 16'h010;
  localparam logic [15:0] P_FEC_STATUS    = 16'h014;
  localparam logic [15:0] P_FEC_CORR_CNT  = 16'h270;
  localparam logic [15:0] P_FEC_UNCORR_CNT = 16'h274;
  localparam logic [15:0] P_FEC_SYM_CNT_0 = 16'h280;

  // IRQ_STATUS bit of a port's FCS source
  localparam int IRQ_SRC_FCS = 5;

  // IRQ_STATUS bits of a port's RS-FEC sources
  localparam int IRQ_SRC_UNCORR    = 6;
  localparam int IRQ_SRC_FEC_ALIGN = 7;

  // where the model puts injected symbol errors
  localparam int FEC_ANY     = 0;
  localparam int FEC_PARITY  = 1;
  localparam int FEC_MARKER  = 2;
  localparam int FEC_BURST   = 3;
  localparam int FEC_LANE    = 4;
  localparam int FEC_MESSAGE = 5;

  // how an uncorrectable or altered codeword reaches a frame
  localparam int FEC_TOUCH_START = 1;
  localparam int FEC_TOUCH_BODY  = 2;
  localparam int FEC_TOUCH_NEAR  = 4;
  localparam int FEC_TOUCH_EDGE  = 8;

  // predicted decode events of the model
  localparam int FEC_EV_ONE     = 0;
  localparam int FEC_EV_SEVEN   = 1;
  localparam int FEC_EV_UNCORR  = 2;
  localparam int FEC_EV_MARKER  = 3;
  localparam int FEC_EV_RESTART = 4;

  // blocks of the control mix, kinds of control block and the model's counts
  localparam int CTRL_OFF       = 0;
  localparam int CTRL_ACCEPTED  = 1;
  localparam int CTRL_UNDECODED = 2;
  localparam int CTRL_ALL       = 3;

  localparam int CTRL_KIND_START = 4;
  localparam int CTRL_KIND_TERM  = 5;
  localparam int CTRL_KIND_2D    = 13;
  localparam int CTRL_KINDS      = 17;

  localparam int CTRL_ERROR_BLOCKS = 0;
  localparam int CTRL_ERROR_WORDS  = 1;
  localparam int CTRL_CANCELLED    = 2;
  localparam int CTRL_ENDED_ERR    = 3;
  localparam int CTRL_CUT          = 4;

  function automatic logic [15:0] port_reg(int port, logic [15:0] offset);
    return 16'(16'h1000 * (port + 1)) + offset;
  endfunction

  // ==========================================================================
  // Shared state
  // ==========================================================================

  int unsigned error_count;

  function automatic void tb_error(string msg);
    error_count++;
    $display("%0t ERROR %s", $realtime, msg);
  endfunction

  typedef struct packed {
    logic [AXIS_DATA_W-1:0] tdata;
    logic [AXIS_KEEP_W-1:0] tkeep;
    logic                   tlast;
    tuser_t                 tuser;
  } beat_t;

  // ==========================================================================
  // Scoreboard
  // ==========================================================================

  class mtsu_scoreboard;

    // model frames searched past the first one that must arrive
    localparam int SEARCH = 64;

    // model frames tried for an altered frame of the same length
    localparam int LENGTH_SEARCH = 4;

    int  port;
    int  next;
    bit  allow_drop;
    bit  allow_err;
    real settle_ns;
    real bound_valid_ns;
    real pair_bound_ns;

    int  delivered;
    int  count_base;
    int  cancelled;
    int  dropped;
    int  loose_missing;
    int  garbage;
    int  garbage_clean;
    int  err_frames;
    int  trunc_frames;
    int  fcs_frames;
    int  fcs_model;
    int  altered;
    int  err_base;
    int  fcs_base;

    // dropped frames that would have carried err or trunc
    int  dropped_err;
    int  dropped_trunc;

    // After settling and outside fault windows, stamps that were invalid on
    // a frame that passed its check, and stamp fields of a frame that failed
    // it more than the pairing bound away from its wire time.
    int  invalid_clean;
    int  fcs_stamp_far;

    // Parity errors in the frame buffer change bytes after the check, so
    // such a frame may carry err without fcs. A run that sets this injects
    // no other fault, so the model's flags give err and fcs as stored.
    bit  read_parity;
    int  err_stored;
    int  read_altered;
    int  read_altered_stamped;

    // Every beat read with a parity error keeps its flipped bit, so the
    // altered beats of delivered frames give the reads that PERR_CNT counts.
    int  read_beats;

    // Set, every usable stamp must fit exactly one model frame, and that
    // frame must be the one that the bytes picked.
    bit  pair_by_stamp;
    int  stamp_paired;

    // A slip can change the length of the frames it alters, so a failing
    // frame of the right length may belong to an earlier frame. Cleared, a
    // failing frame with unknown bytes pairs with no frame, and the frames
    // it skips count as lost.
    bit  pair_by_length;

    int  measured;
    int  within_400;
    int  within_800;
    int  n_valid;
    int  n_degraded;
    int  n_invalid;
    int  n_invalid_issued;
    real worst_ns;
    real worst_valid_ns;
    real sum_ns;
    real sum_sq_ns;
    real first_valid_after_ns;
    real watch_from_ns;

    // wire time from which every stamp must be usable
    real strict_from_ns;

    // Frames handed over from stale_check_ns on must have left the wire at
    // or after stale_wire_ns, so none from before a reset comes out after it.
    real stale_check_ns;
    real stale_wire_ns;
    int  stale_frames;
    // stamp errors of delivered frames, kept for tests that judge them
    bit  keep_stamps;
    real kept_wire_ns[$];
    real kept_error_ns[$];
    int  kept_status[$];
    bit  kept_whole[$];
    int  kept_lane[$];
    int  kept_epoch[$];
    real kept_out_ns[$];
    int  kept_index[$];

    // cover counts
    int  start_lane[PCS_LANES];
    int  term_kind[8];
    int  last_beat[32];
    int  after_term;
    int  marker_gap;
    int  new_epoch;
    int  rollover;

    bit      have_last;
    int      last_epoch;
    longint  last_sec;
    int      last_ns;
    int      last_frac;

    function new(int port);
      this.port = port;
      next = 0;
      allow_drop = 0;
      allow_err = 0;
      pair_by_length = 1;
      settle_ns = 1e18;
      bound_valid_ns = 0.8;
      pair_bound_ns = 5.0;
      worst_ns = 0.0;
      worst_valid_ns = 0.0;
      first_valid_after_ns = -1.0;
      watch_from_ns = 1e18;
      strict_from_ns = 1e18;
      stale_check_ns = 1e18;
      stale_wire_ns = -1e18;
      keep_stamps = 0;
      pair_by_stamp = 0;
    endfunction

    // prefix comparison of a delivered frame against model frame index
    function automatic bit frame_matches(ref beat_t beats[$], int index, int len);
      int want = mtsu_model_frame_len(port, index);
      int n = (len < want) ? len : want;

      if (n == 0 && want != 0) begin
        return 0;
      end
      for (int q = 0; q < (n + 7) / 8; q++) begin
        longint unsigned e = longint'(mtsu_model_frame_qword(port, index, q));
        logic [63:0] got = beats[q / 4].tdata[64 * (q % 4) +: 64];
        for (int b = 0; b < 8 && 8 * q + b < n; b++) begin
          if (got[8 * b +: 8] !== e[8 * b +: 8]) begin
            return 0;
          end
        end
      end
      return 1;
    endfunction

    // bits in which a delivered frame differs from model frame index
    function automatic int bit_errors(ref beat_t beats[$], input int index, input int len);
      int count = 0;

      for (int q = 0; q < (len + 7) / 8; q++) begin
        longint unsigned e = longint'(mtsu_model_frame_qword(port, index, q));
        logic [63:0] got = beats[q / 4].tdata[64 * (q % 4) +: 64];
        for (int b = 0; b < 8 && 8 * q + b < len; b++) begin
          count += $countones(got[8 * b +: 8] ^ e[8 * b +: 8]);
        end
      end
      return count;
    endfunction

    // beats of a delivered frame that differ from model frame index
    function automatic int beats_altered(ref beat_t beats[$], input int index, input int len);
      int want = mtsu_model_frame_len(port, index);
      int n = (len < want) ? len : want;
      int count = 0;

      foreach (beats[i]) begin
        bit differs = 0;

        for (int q = 4 * i; q < 4 * i + 4 && 8 * q < n; q++) begin
          longint unsigned e = longint'(mtsu_model_frame_qword(port, index, q));
          logic [63:0] got = beats[i].tdata[64 * (q % 4) +: 64];

          for (int b = 0; b < 8 && 8 * q + b < n; b++) begin
            if (got[8 * b +: 8] !== e[8 * b +: 8]) begin
              differs = 1;
            end
          end
        end
        count += differs;
      end
      return count;
    endfunction

    // Model frames from index from on whose wire time the stamp fits within
    // the valid bound, and the first of them.
    function automatic int stamp_pick(input tuser_t first, input int from, output int fits);
      int pick = -1;

      fits = 0;
      for (int i = from; i < mtsu_model_frame_count(port) && i < from + 4 * SEARCH; i++) begin
        real error_ns = mtsu_model_stamp_error(port, i, longint'(first.sec), int'(first.ns),
                                               int'(first.frac), int'(first.epoch));

        if ((error_ns < 0 ? -error_ns : error_ns) <= bound_valid_ns) begin
          fits++;
          if (pick < 0) begin
            pick = i;
          end
        end
      end
      return pick;
    endfunction

    // model CRC of the delivered bytes
    function automatic bit bytes_fail(ref beat_t beats[$], input int len);
      int crc = FCS_INIT;

      for (int q = 0; q < (len + 7) / 8; q++) begin
        crc = mtsu_model_fcs_word(crc, longint'(beats[q / 4].tdata[64 * (q % 4) +: 64]),
                                  (len - 8 * q < 8) ? len - 8 * q : 8);
      end
      return mtsu_model_fcs_pass(crc, len) == 0;
    endfunction

    function automatic void check_frame(ref beat_t beats[$]);
      int     len = 0;
      int     flags;
      int     index;
      bit     err;
      bit     trunc;
      bit     fcs;
      bit     expect_fcs;
      bit     by_length;
      bit     by_read;
      bit     unsure;
      tuser_t first;
      real    error_ns;
      string  id;
      int     found;
      int     strict;

      // beat shape
      first = beats[0].tuser;
      err = beats[beats.size() - 1].tuser[TUSER_ERR];
      trunc = beats[beats.size() - 1].tuser.trunc;
      fcs = beats[beats.size() - 1].tuser[TUSER_FCS];
      foreach (beats[i]) begin
        int keep = $countones(beats[i].tkeep);
        bit last = (i == beats.size() - 1);

        len += keep;
        if (!last && beats[i].tkeep !== '1) begin
          tb_error($sformatf("port %0d: TKEEP %h on a middle beat", port, beats[i].tkeep));
        end
        if (last && beats[i].tkeep !== AXIS_KEEP_W'((longint'(1) << keep) - 1) &&
            beats[i].tkeep !== '1) begin
          tb_error($sformatf("port %0d: TKEEP %h on the last beat", port, beats[i].tkeep));
        end
        if (beats[i].tlast !== last) begin
          tb_error($sformatf("port %0d: TLAST on beat %0d", port, i));
        end
        if (i > 0 && beats[i].tuser[TUSER_STAMP_MSB:0] !== '0) begin
          tb_error($sformatf("port %0d: stamp fields not zero on beat %0d", port, i));
        end
        if (!last && beats[i].tuser[TUSER_FCS:TUSER_ERR] !== '0) begin
          tb_error($sformatf("port %0d: err, trunc or fcs set on beat %0d of %0d", port, i,
                             beats.size()));
        end
        if (beats[i].tuser[$bits(tuser_t)-1:TUSER_FCS+1] !== '0) begin
          tb_error($sformatf("port %0d: TUSER reserved bits set", port));
        end
      end

      // frame check sequence, against the model CRC of the delivered bytes
      expect_fcs = trunc || bytes_fail(beats, len);
      if (err) begin
        err_frames++;
      end
      if (trunc) begin
        trunc_frames++;
      end
      if (fcs) begin
        fcs_frames++;
      end
      if (expect_fcs) begin
        fcs_model++;
      end
      // A frame read with parity errors is held to its stored bytes once it
      // is paired.
      if (fcs != expect_fcs && !(read_parity && err && !fcs)) begin
        tb_error($sformatf("port %0d: frame of %0d bytes (trunc %0d) with fcs %0d, the model's check of its bytes gives %0d",
                           port, len, trunc, fcs, expect_fcs));
      end
      if (fcs && (!err || first.status != STAT_INVALID)) begin
        tb_error($sformatf("port %0d: frame of %0d bytes with fcs, err %0d and stamp status %0d",
                           port, len, err, first.status));
      end

      // Next expected frame, skipping cancelled, lost and dropped frames. The
      // search goes on a little past the first frame that must arrive, so a
      // lost frame is reported once and pairing resumes after it.
      found = -1;
      strict = -1;
      by_length = 0;
      by_read = 0;
      unsure = allow_err;
      for (int i = next; i < mtsu_model_frame_count(port) && (strict < 0 || i < strict + SEARCH);
           i++) begin
        flags = mtsu_model_frame_flags(port, i);
        if ((flags & FR_CANCEL) != 0) begin
          continue;
        end
        if (frame_matches(beats, i, len)) begin
          found = i;
          break;
        end
        if (strict >= 0) begin
          continue;
        end
        if ((flags & FR_UNSURE) != 0) begin
          unsure = 1;
        end else if (!allow_drop) begin
          strict = i;
        end
      end

      // A frame read with parity errors from the frame buffer passed its
      // check as written, so it pairs with a frame of its own length whose
      // bytes it keeps but for at most one bit per beat, since the test flips
      // one bit of every buffer word.
      // Frames dropped while the buffer was full may lie between, so the
      // search reaches as far as the main one, up to the first frame that
      // must arrive.
      for (int i = next; found < 0 && read_parity && err && !fcs &&
           i < mtsu_model_frame_count(port) && i < next + SEARCH && (strict < 0 || i <= strict);
           i++) begin
        real candidate_ns;
        int  flips;

        flags = mtsu_model_frame_flags(port, i);
        if ((flags & FR_CANCEL) != 0 || len != mtsu_model_frame_len(port, i)) begin
          continue;
        end
        flips = bit_errors(beats, i, len);
        candidate_ns = mtsu_model_stamp_error(port, i, longint'(first.sec), int'(first.ns),
                                              int'(first.frac), int'(first.epoch));
        if (flips <= beats.size() && (first.status == STAT_INVALID ||
                                      (candidate_ns < 0 ? -candidate_ns : candidate_ns) <= pair_bound_ns)) begin
          $display("port %0d frame %0d: delivered with err, %0d bits flipped in %0d beats, stamp status %0d",
                   port, i, flips, beats.size(), first.status);
          found = i;
          by_length = 1;
          by_read = 1;
        end
      end

      // An altered frame of the right length pairs with one of the next few
      // frames where their bytes are unknown and it failed its check, or
      // where parity errors may have altered it and its stamp fits.
      for (int i = next, tried = 0; found < 0 && err && !(read_parity && !fcs) &&
           i < mtsu_model_frame_count(port) &&
           tried < LENGTH_SEARCH && (strict < 0 || i <= strict); i++) begin
        real candidate_ns;

        flags = mtsu_model_frame_flags(port, i);
        if ((flags & FR_CANCEL) != 0) begin
          continue;
        end
        // Frames held in the frame buffer while TREADY is low may all be
        // dropped, so with read-side parity only frames that must arrive
        // count toward the search.
        if ((flags & FR_UNSURE) == 0 || !read_parity) begin
          tried++;
        end
        if (len != mtsu_model_frame_len(port, i)) begin
          continue;
        end
        candidate_ns = mtsu_model_stamp_error(port, i, longint'(first.sec), int'(first.ns),
                                              int'(first.frac), int'(first.epoch));
        if ((pair_by_length && fcs && first.status == STAT_INVALID && (flags & FR_UNSURE) != 0) ||
            (allow_err && (first.status == STAT_INVALID ||
                           (candidate_ns < 0 ? -candidate_ns : candidate_ns) <= pair_bound_ns))) begin
          $display("port %0d frame %0d: delivered with err and altered content", port, i);
          found = i;
          by_length = 1;
        end
      end

      // A frame that matches nothing sent must carry err and fcs with an
      // invalid stamp, and only where the model cannot predict the bytes.
      if (found < 0) begin
        if (err && fcs && first.status == STAT_INVALID && unsure && !read_parity) begin
          garbage++;
          altered++;
        end else begin
          garbage_clean++;
          tb_error($sformatf("port %0d: delivered frame of %0d bytes (err %0d, fcs %0d, status %0d) matches no frame sent%s",
                             port, len, err, fcs, first.status,
                             (strict >= 0) ? $sformatf(", next expected frame %0d (%0d bytes, wire %.3f ns)",
                                                       strict, mtsu_model_frame_len(port, strict),
                                                       mtsu_model_frame_wire(port, strict)) : ""));
        end
        return;
      end
      // pairing by the stamp alone
      if (pair_by_stamp && first.status != STAT_INVALID) begin
        int fits;
        int pick = stamp_pick(first, next, fits);

        stamp_paired++;
        if (fits != 1 || pick != found) begin
          tb_error($sformatf("port %0d: stamp fits %0d frames from frame %0d on (first %0d), the bytes pick frame %0d",
                             port, fits, next, pick, found));
        end
      end
      if (strict >= 0 && found > strict) begin
        tb_error($sformatf("port %0d: frames %0d to %0d missing before frame %0d (wire %.3f ns)",
                           port, strict, found - 1, found, mtsu_model_frame_wire(port, strict)));
      end
      for (int i = next; i < found; i++) begin
        flags = mtsu_model_frame_flags(port, i);
        if ((flags & FR_CANCEL) != 0) begin
          cancelled++;
        end else if ((flags & FR_UNSURE) != 0) begin
          loose_missing++;
        end else begin
          dropped++;
          if ((flags & FR_ERR) != 0) begin
            dropped_err++;
          end
          if ((flags & FR_TRUNC) != 0) begin
            dropped_trunc++;
          end
        end
        mtsu_model_frame_release(port, i);
      end
      if ($realtime >= stale_check_ns && mtsu_model_frame_wire(port, found) < stale_wire_ns) begin
        stale_frames++;
        tb_error($sformatf("port %0d frame %0d: delivered after the reset, wire %.3f ns before the restart at %.3f ns",
                           port, found, mtsu_model_frame_wire(port, found), stale_wire_ns));
      end
      flags = mtsu_model_frame_flags(port, found);
      next = found;
      index = next;
      next++;
      delivered++;
      id = $sformatf("port %0d frame %0d", port, index);

      // length and flags
      if (by_length || len != mtsu_model_frame_len(port, index)) begin
        altered++;
        if (!by_read && (!err || !fcs || first.status != STAT_INVALID)) begin
          tb_error($sformatf("%s: %0d bytes that differ from the %0d sent, with err %0d, fcs %0d and stamp status %0d",
                             id, len, mtsu_model_frame_len(port, index), err, fcs, first.status));
        end
      end
      if ((flags & FR_UNSURE) == 0) begin
        if (len != mtsu_model_frame_len(port, index)) begin
          tb_error($sformatf("%s: %0d bytes, expected %0d", id, len,
                             mtsu_model_frame_len(port, index)));
        end
        if (err != ((flags & FR_ERR) != 0) && !allow_err) begin
          tb_error($sformatf("%s: err %0d, expected %0d", id, err, (flags & FR_ERR) != 0));
        end
        if (trunc != ((flags & FR_TRUNC) != 0)) begin
          tb_error($sformatf("%s: trunc %0d, expected %0d", id, trunc, (flags & FR_TRUNC) != 0));
        end
        if (fcs != ((flags & FR_FCS) != 0) && !allow_err) begin
          tb_error($sformatf("%s: fcs %0d, expected %0d", id, fcs, (flags & FR_FCS) != 0));
        end
      end

      // flags as stored
      if (read_parity) begin
        read_beats += beats_altered(beats, index, len);
        if ((flags & FR_ERR) != 0) begin
          err_stored++;
        end
        if (by_read) begin
          read_altered++;
          if (first.status != STAT_INVALID) begin
            read_altered_stamped++;
          end
          if (expect_fcs) begin
            fcs_model--;
          end
          if ((flags & FR_FCS) != 0) begin
            fcs_model++;
          end
        end
        if (err != (by_read || (flags & FR_ERR) != 0)) begin
          tb_error($sformatf("%s: err %0d, expected %0d (%s)", id, err,
                             by_read || (flags & FR_ERR) != 0,
                             by_read ? "read with parity errors" : "bytes as sent"));
        end
        if (fcs != ((flags & FR_FCS) != 0)) begin
          tb_error($sformatf("%s: fcs %0d, the model's check of the stored bytes gives %0d", id,
                             fcs, (flags & FR_FCS) != 0));
        end
      end

      // frame cover
      if (!err && len == mtsu_model_frame_len(port, index)) begin
        start_lane[mtsu_model_frame_lane(port, index)]++;
        term_kind[len % 8]++;
        last_beat[(len - 1) % 32]++;
        if ((flags & FR_AFTER_TERM) != 0) begin
          after_term++;
        end
        if ((flags & FR_MARKER_GAP) != 0) begin
          marker_gap++;
        end
      end

      // stamp
      error_ns = mtsu_model_stamp_error(port, index, longint'(first.sec), int'(first.ns),
                                        int'(first.frac), int'(first.epoch));
      if (keep_stamps) begin
        kept_wire_ns.push_back(mtsu_model_frame_wire(port, index));
        kept_error_ns.push_back(error_ns);
        kept_status.push_back(int'(first.status));
        kept_whole.push_back(!err && !fcs && !by_length &&
                             len == mtsu_model_frame_len(port, index));
        kept_lane.push_back(mtsu_model_frame_lane(port, index));
        kept_epoch.push_back(int'(first.epoch));
        kept_out_ns.push_back($realtime);
        kept_index.push_back(index);
      end
      if (mtsu_model_frame_wire(port, index) > strict_from_ns && first.status == STAT_INVALID) begin
        tb_error($sformatf("%s: stamp invalid after recovery (wire %.3f ns)", id,
                           mtsu_model_frame_wire(port, index)));
      end
      if (first.status != STAT_INVALID && have_last &&
          (error_ns < 0 ? -error_ns : error_ns) <= pair_bound_ns) begin
        if (int'(first.epoch) != last_epoch) begin
          new_epoch++;
        end else if (longint'(first.sec) != last_sec) begin
          rollover++;
        end
      end
      case (first.status)
        STAT_VALID: n_valid++;
        STAT_DEGRADED: n_degraded++;
        STAT_INVALID: begin
          n_invalid++;
          if (!fcs) begin
            n_invalid_issued++;
          end
        end
        default: tb_error($sformatf("%s: stamp status %0d", id, first.status));
      endcase
      if (first.status != STAT_INVALID &&
          (error_ns < 0 ? -error_ns : error_ns) > bound_valid_ns) begin
        tb_error($sformatf("%s: %s stamp off by %.3f ns (wire %.3f ns, epoch %0d)", id,
                           (first.status == STAT_VALID) ? "valid" : "degraded", error_ns,
                           mtsu_model_frame_wire(port, index), first.epoch));
      end
      if (first.status == STAT_VALID) begin
        if ((error_ns < 0 ? -error_ns : error_ns) > worst_valid_ns) begin
          worst_valid_ns = error_ns < 0 ? -error_ns : error_ns;
        end
        if (first_valid_after_ns < 0 && mtsu_model_frame_wire(port, index) > watch_from_ns) begin
          first_valid_after_ns = mtsu_model_frame_wire(port, index);
        end
      end
      if (first.status != STAT_INVALID && first.ns >= 30'd1_000_000_000) begin
        tb_error($sformatf("%s: stamp nanoseconds %0d", id, first.ns));
      end
      if (mtsu_model_frame_wire(port, index) > settle_ns && (flags & FR_LOOSE) == 0) begin
        if (first.status == STAT_INVALID && !fcs) begin
          invalid_clean++;
        end
        if (fcs && (flags & FR_UNSURE) == 0 &&
            (error_ns < 0 ? -error_ns : error_ns) > pair_bound_ns) begin
          fcs_stamp_far++;
        end
      end
      if (mtsu_model_frame_wire(port, index) > settle_ns && (flags & FR_LOOSE) == 0 &&
          first.status != STAT_INVALID && (error_ns < 0 ? -error_ns : error_ns) > pair_bound_ns) begin
        tb_error($sformatf("%s: stamp off by %.3f ns, not the frame's own stamp", id, error_ns));
      end
      if (mtsu_model_frame_wire(port, index) > settle_ns && (flags & FR_UNSURE) == 0) begin
        real a = error_ns < 0 ? -error_ns : error_ns;
        measured++;
        if (a <= 0.4) within_400++;
        if (a <= 0.8) within_800++;
        if (a > worst_ns) worst_ns = a;
        sum_ns += error_ns;
        sum_sq_ns += error_ns * error_ns;
      end

      // stamps within an epoch never decrease
      if (first.status != STAT_INVALID) begin
        if (have_last && int'(first.epoch) == last_epoch) begin
          if ({first.sec, first.ns, first.frac} < {last_sec[47:0], last_ns[29:0], last_frac[15:0]}) begin
            tb_error($sformatf("%s: stamp decreased within epoch %0d", id, first.epoch));
          end
        end
        have_last = 1;
        last_epoch = int'(first.epoch);
        last_sec = longint'(first.sec);
        last_ns = int'(first.ns);
        last_frac = int'(first.frac);
      end
      mtsu_model_frame_release(port, index);
    endfunction

    // frames the model sent that never arrived
    function automatic int outstanding();
      int count = 0;

      for (int i = next; i < mtsu_model_frame_count(port); i++) begin
        int flags = mtsu_model_frame_flags(port, i);
        if ((flags & (FR_CANCEL | FR_UNSURE)) == 0) begin
          count++;
        end
      end
      return count;
    endfunction

    function automatic void report();
      $display("port %0d: delivered %0d, cancelled %0d, dropped %0d, lost in fault windows %0d, err %0d, trunc %0d, unmatched with err %0d",
               port, delivered, cancelled, dropped, loose_missing, err_frames, trunc_frames, garbage);
      $display("port %0d: fcs %0d, failing by the model's check %0d, altered %0d", port,
               fcs_frames, fcs_model, altered);
      if (read_parity) begin
        $display("port %0d: err as stored %0d, altered by read parity %0d, %0d of them with a usable stamp",
                 port, err_stored, read_altered, read_altered_stamped);
      end
      $display("port %0d: stamps valid %0d, degraded %0d, invalid %0d, worst valid error %.3f ns",
               port, n_valid, n_degraded, n_invalid, worst_valid_ns);
      if (measured > 0) begin
        $display("port %0d: measured %0d stamps, %.3f %% within 400 ps, %.3f %% within 800 ps, mean %.4f ns, rms %.4f ns, worst %.3f ns",
                 port, measured, 100.0 * within_400 / measured, 100.0 * within_800 / measured,
                 sum_ns / measured, $sqrt(sum_sq_ns / measured), worst_ns);
      end
    endfunction

  endclass

  // ==========================================================================
  // Handles shared by the sinks and the tests
  // ==========================================================================

  localparam int READY_ALWAYS      = 0;
  localparam int READY_RANDOM      = 1;
  localparam int READY_ONE_IN_FOUR = 2;
  localparam int READY_HOLD_LOW    = 3;

  mtsu_scoreboard scoreboards[MAX_PORTS];
  int             ready_mode[MAX_PORTS];

  // results at the ports of every frame check unit
  int             fcs_unit_pass;
  int             fcs_unit_fail;
  int             fcs_unit_empty_end;

  // frame check monitor, on while a test sets fcs_probe_on
  bit             fcs_probe_on;
  int             fcs_probe_ends;
  int             fcs_probe_fails;
  int             fcs_probe_inside;
  int             fcs_probe_inside_fail;
  bit             fcs_probe_last_fail;

  // ==========================================================================
  // Cover report
  // ==========================================================================

  function automatic void report_bins(string name, string unit, int counts[$]);
    int least = counts[0];
    int hit = 0;

    foreach (counts[i]) begin
      if (counts[i] < least) least = counts[i];
      if (counts[i] != 0) hit++;
    end
    $display("cover %s: %0d (%0d of %0d %s)", name, least, hit, counts.size(), unit);
  endfunction

  // A point made of bins reports its least-hit bin, so it counts only once
  // every bin is reached.
  function automatic void report_cover(int ports);
    int lanes[$];
    int terms[$];
    int beats[$];
    int after_term = 0;
    int marker_gap = 0;
    int new_epoch = 0;
    int rollover = 0;

    for (int i = 0; i < PCS_LANES; i++) lanes.push_back(0);
    for (int i = 0; i < 8; i++) terms.push_back(0);
    for (int i = 0; i < 32; i++) beats.push_back(0);
    for (int p = 0; p < ports; p++) begin
      for (int i = 0; i < PCS_LANES; i++) lanes[i] += scoreboards[p].start_lane[i];
      for (int i = 0; i < 8; i++) terms[i] += scoreboards[p].term_kind[i];
      for (int i = 0; i < 32; i++) beats[i] += scoreboards[p].last_beat[i];
      after_term += scoreboards[p].after_term;
      marker_gap += scoreboards[p].marker_gap;
      new_epoch += scoreboards[p].new_epoch;
      rollover += scoreboards[p].rollover;
    end
    report_bins("Start on each PCS lane", "lanes", lanes);
    report_bins("Each terminate type", "types", terms);
    report_bins("Last beat of 1 to 32 bytes", "sizes", beats);
    $display("cover Start after terminate: %0d", after_term);
    $display("cover Start in a marker gap: %0d", marker_gap);
    $display("cover Stamp in a new epoch: %0d", new_epoch);
    $display("cover Stamp across a rollover: %0d", rollover);
  endfunction

endpackage
