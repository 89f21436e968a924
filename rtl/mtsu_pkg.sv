// ============================================================================
// mtsu_pkg.sv : configuration, types and constants
// ============================================================================

package mtsu_pkg;

  // ==========================================================================
  // Build configuration
  // ==========================================================================

  typedef struct packed {
    int unsigned ports;
    int unsigned deskew_depth;
    int unsigned frame_words;
    int unsigned desc_depth;
    int unsigned fec;
  } cfg_t;

  localparam cfg_t CFG_DEFAULT = '{
    ports:        2,
    deskew_depth: 64,
    frame_words:  512,
    desc_depth:   256,
    fec:          1
  };

  // ==========================================================================
  // Structure
  // ==========================================================================

  localparam int MAX_PORTS   = 4;
  localparam int LANES       = 4;
  localparam int SLOTS       = 5;
  localparam int PCS_LANES   = 20;
  localparam int WORD_BLOCKS = 4;
  localparam int ROUND_WORDS = 5;

  // ring slack beyond the deskew depth, and the fault margin within it
  localparam int RING_SLACK   = 8;
  localparam int FAULT_MARGIN = 3;

  // ==========================================================================
  // Widths
  // ==========================================================================

  localparam int SER_W      = 64;
  localparam int PAYLOAD_W  = 64;
  localparam int HDR_W      = 2;
  localparam int BLOCK_W    = HDR_W + PAYLOAD_W;
  localparam int CYCLE_W    = 16;
  localparam int BITOFS_W   = 6;
  localparam int TAG_W      = CYCLE_W + BITOFS_W;
  localparam int SLOT_W     = 3;
  localparam int LANE_W     = 2;
  localparam int PCS_W      = 5;
  localparam int WORDIDX_W  = 3;
  localparam int DEPTH_W    = 8;
  localparam int CDEPTH_W   = 10;
  localparam int NUM_W      = 16;
  localparam int CNT_W      = 32;
  localparam int HCNT_W     = 16;
  localparam int MARKER_W   = 24;
  localparam int INTERVAL_W = 16;
  localparam int LEN_W      = 14;

  localparam int SEC_W      = 48;
  localparam int NS_W       = 30;
  localparam int FRAC_W     = 16;
  localparam int EPOCH_W    = 16;
  localparam int TB_W       = 64;
  localparam int TB_FRAC_W  = 16;
  localparam int RATE_W     = 44;
  localparam int RATE_FRAC_W = 40;
  localparam int UI_W       = 36;
  localparam int UI_FRAC_W  = 40;
  localparam int OFS_W      = 32;

  localparam int AXIL_ADDR_W = 16;
  localparam int AXIL_DATA_W = 32;
  localparam int AXIL_STRB_W = AXIL_DATA_W / 8;
  localparam int AXIS_DATA_W = 256;
  localparam int AXIS_KEEP_W = AXIS_DATA_W / 8;

  // ==========================================================================
  // Constants
  // ==========================================================================

  // frame check sequence, reflected CRC-32 with its residue
  localparam int          FCS_LATENCY = 7;
  localparam int          FCS_BYTES_W = 6;
  localparam logic [31:0] FCS_POLY    = 32'hedb88320;
  localparam logic [31:0] FCS_INIT    = 32'hffffffff;
  localparam logic [31:0] FCS_RESIDUE = 32'hdebb20e3;

  // RS-FEC sublayer, RS(528,514) over GF(2^10) with x^10 + x^3 + 1
  localparam int FEC_LANES  = 4;
  localparam int SYM_W      = 10;
  localparam int RS_N       = 528;
  localparam int RS_K       = 514;
  localparam int RS_PARITY  = RS_N - RS_K;
  localparam int RS_T       = RS_PARITY / 2;
  localparam int CW_BITS    = RS_N * SYM_W;
  localparam int CW_MSG_BITS = RS_K * SYM_W;
  localparam int CW_ROWS    = CW_BITS / (FEC_LANES * BLOCK_W);
  localparam int ROW_BITS   = FEC_LANES * BLOCK_W;
  localparam int XC_W       = 257;
  localparam int CW_XC      = CW_MSG_BITS / XC_W;
  localparam int AM_XC      = 5;
  localparam int AM_GROUP_W = AM_XC * XC_W;
  localparam int ROW_W      = 5;
  localparam int XC_IDX_W   = 5;
  localparam int APOS_W     = 13;
  localparam int CERR_W     = 3;

  localparam logic [SYM_W-1:0] GF_POLY_LOW = 10'h009;

  // stamp position unit, one bit of the 103.125 Gb/s aggregate stream
  localparam int POS_PCS_BLOCK = BLOCK_W;

  // sync header, bit 0 first on the wire
  localparam logic [HDR_W-1:0] HDR_DATA = 2'b10;
  localparam logic [HDR_W-1:0] HDR_CTRL = 2'b01;

  // control block types
  localparam logic [7:0] BT_IDLE  = 8'h1e;
  localparam logic [7:0] BT_OSET  = 8'h4b;
  localparam logic [7:0] BT_START = 8'h78;
  localparam logic [7:0] BT_T0    = 8'h87;
  localparam logic [7:0] BT_T1    = 8'h99;
  localparam logic [7:0] BT_T2    = 8'haa;
  localparam logic [7:0] BT_T3    = 8'hb4;
  localparam logic [7:0] BT_T4    = 8'hcc;
  localparam logic [7:0] BT_T5    = 8'hd2;
  localparam logic [7:0] BT_T6    = 8'he1;
  localparam logic [7:0] BT_T7    = 8'hff;

  localparam logic [29:0] NS_PER_SEC = 30'd1_000_000_000;

  // time-base units are ns with TB_FRAC_W fraction bits
  localparam logic [TB_W-1:0] AGG_BLOCK_TB = 64'd41943;    // 640 ps
  localparam logic [TB_W-1:0] ROUND_TB     = 64'd838861;   // 12.8 ns

  // 1e9 / 575e6 ns and 1e9 / 25.78125e9 ns, 40 fraction bits
  localparam logic [RATE_W-1:0] RATE_NOMINAL = 44'd1912194135263;
  localparam logic [UI_W-1:0]   UI_NOMINAL   = 36'd42647723744;

  // ==========================================================================
  // Register writes
  // ==========================================================================

  // bytes of data where the strobe is set, of the old value elsewhere
  function automatic logic [AXIL_DATA_W-1:0] merge(input logic [AXIL_DATA_W-1:0] old_value,
                                                   input logic [AXIL_DATA_W-1:0] data,
                                                   input logic [AXIL_STRB_W-1:0] strb);
    logic [AXIL_DATA_W-1:0] value;
    for (int b = 0; b < AXIL_STRB_W; b++) begin
      value[b*8+:8] = strb[b] ? data[b*8+:8] : old_value[b*8+:8];
    end
    return value;
  endfunction

  // ==========================================================================
  // Ring pointers
  // ==========================================================================

  // index in the low addr_w bits and a lap bit above them
  localparam int RING_PTR_W = 16;

  function automatic logic [RING_PTR_W-1:0] ring_next(input logic [RING_PTR_W-1:0] ptr,
                                                      input int unsigned depth,
                                                      input int unsigned addr_w);
    logic [RING_PTR_W-1:0] index;
    logic                  lap;
    index = ptr & ((RING_PTR_W'(1) << addr_w) - 1'b1);
    lap   = ptr[addr_w];
    if (index == RING_PTR_W'(depth - 1)) begin
      index = '0;
      lap   = !lap;
    end else begin
      index = index + 1'b1;
    end
    return index | (RING_PTR_W'(lap) << addr_w);
  endfunction

  // ==========================================================================
  // GF(2^10) arithmetic
  // ==========================================================================

  localparam int GF_ORDER = 2 ** SYM_W - 1;

  // alpha^0 to alpha^(2 SYM_W - 2), which reduce the high bits of a product
  typedef logic [2*SYM_W-2:0][SYM_W-1:0] gf_powers_t;

  // multiply by a constant, row b selecting the input bits summed into bit b
  typedef logic [SYM_W-1:0][SYM_W-1:0] gf_matrix_t;

  // alpha^e for a constant exponent, elaborated as a constant
  function automatic logic [SYM_W-1:0] gf_alpha_pow(input int unsigned e);
    logic [SYM_W-1:0] x;
    x = SYM_W'(1);
    for (int unsigned i = 0; i < e % GF_ORDER; i++) begin
      x = {x[SYM_W-2:0], 1'b0} ^ (x[SYM_W-1] ? GF_POLY_LOW : '0);
    end
    return x;
  endfunction

  function automatic gf_powers_t gf_powers();
    gf_powers_t powers;
    for (int i = 0; i < 2 * SYM_W - 1; i++) begin
      powers[i] = gf_alpha_pow(i);
    end
    return powers;
  endfunction

  localparam gf_powers_t GF_POWERS = gf_powers();

  // product of two field elements, polynomial basis
  function automatic logic [SYM_W-1:0] gf_mul(input logic [SYM_W-1:0] a,
                                              input logic [SYM_W-1:0] b);
    logic [2*SYM_W-2:0] wide;
    logic [  SYM_W-1:0] product;
    wide = '0;
    for (int i = 0; i < SYM_W; i++) begin
      wide ^= {(2 * SYM_W - 1) {b[i]}} & ((2 * SYM_W - 1)'(a) << i);
    end
    product = wide[SYM_W-1:0];
    for (int i = SYM_W; i < 2 * SYM_W - 1; i++) begin
      product ^= {SYM_W{wide[i]}} & GF_POWERS[i];
    end
    return product;
  endfunction

  // matrix of the multiply by alpha^e, column q holding alpha^(e + q)
  function automatic gf_matrix_t gf_const_matrix(input int unsigned e);
    gf_matrix_t       rows;
    logic [SYM_W-1:0] column;
    column = gf_alpha_pow(e);
    for (int q = 0; q < SYM_W; q++) begin
      for (int b = 0; b < SYM_W; b++) begin
        rows[b][q] = column[b];
      end
      column = {column[SYM_W-2:0], 1'b0} ^ (column[SYM_W-1] ? GF_POLY_LOW : '0);
    end
    return rows;
  endfunction

  function automatic logic [SYM_W-1:0] gf_apply(input gf_matrix_t rows,
                                                input logic [SYM_W-1:0] x);
    logic [SYM_W-1:0] y;
    for (int b = 0; b < SYM_W; b++) begin
      y[b] = ^(rows[b] & x);
    end
    return y;
  endfunction

  // ==========================================================================
  // Gray code of lane counters
  // ==========================================================================

  localparam int GRAY_W = 16;

  function automatic logic [GRAY_W-1:0] bin2gray(input logic [GRAY_W-1:0] b);
    return b ^ (b >> 1);
  endfunction

  function automatic logic [GRAY_W-1:0] gray2bin(input logic [GRAY_W-1:0] g);
    logic [GRAY_W-1:0] b;
    b[GRAY_W-1] = g[GRAY_W-1];
    for (int i = GRAY_W - 2; i >= 0; i--) begin
      b[i] = b[i+1] ^ g[i];
    end
    return b;
  endfunction

  // ==========================================================================
  // Lane path
  // ==========================================================================

  typedef struct packed {
    logic [CYCLE_W-1:0]  cycle;
    logic [BITOFS_W-1:0] bit_ofs;
  } tag_t;

  // hdr in the low bits, so the vector is in wire order from bit 0
  typedef struct packed {
    logic [PAYLOAD_W-1:0] payload;
    logic [HDR_W-1:0]     hdr;
  } block_t;

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    tag_t              tag;
    block_t            blk;
  } lane_blk_t;

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic              marker;
    tag_t              tag;
    block_t            blk;
  } ml_blk_t;

  typedef struct packed {
    logic [SLOTS-1:0]             locked;
    logic [SLOTS-1:0][PCS_W-1:0]  lane;
  } ml_map_t;

  typedef struct packed {
    block_t              blk;
    tag_t                tag;
    logic [LANE_W-1:0]   phys;
    logic [DEPTH_W-1:0]  depth;
    logic                perr;
  } dsk_blk_t;

  typedef struct packed {
    logic                               marker;
    logic [WORDIDX_W-1:0]               word;
    dsk_blk_t [WORD_BLOCKS-1:0]         blk;
  } dsk_word_t;

  // ==========================================================================
  // RS-FEC path
  // ==========================================================================

  // one 66-bit chunk of an FEC lane, cut at codeword boundaries
  typedef struct packed {
    block_t              blk;
    tag_t                tag;
    logic [LANE_W-1:0]   phys;
    logic [CDEPTH_W-1:0] depth;
    logic                perr;
  } fec_chunk_t;

  // chunk r of one codeword from every FEC lane, in FEC lane order
  typedef struct packed {
    logic                            am;
    logic [ROW_W-1:0]                row;
    fec_chunk_t [FEC_LANES-1:0]      chunk;
  } fec_row_t;

  // syndromes of one codeword, S_j = r(alpha^j)
  typedef struct packed {
    logic [RS_PARITY-1:0][SYM_W-1:0] s;
    logic                            zero;
  } fec_synd_t;

  // error locator and evaluator of one codeword
  typedef struct packed {
    logic [RS_T:0][SYM_W-1:0]   lambda;
    logic [RS_T-1:0][SYM_W-1:0] omega;
    logic                       zero;
    logic                       fail;
  } fec_key_t;

  // one symbol correction, position in transmission order
  typedef struct packed {
    logic [9:0]       pos;
    logic [SYM_W-1:0] value;
  } fec_fix_t;

  // a transcoded block with what its stamps and errors need
  typedef struct packed {
    logic [XC_W-1:0]       xc;
    logic [XC_IDX_W-1:0]   idx;
    logic                  am;
    logic                  err;
    logic                  bad;
    tag_t                  tag;
    logic [LANE_W-1:0]     phys;
    logic [CDEPTH_W-1:0]   depth;
  } fec_word_t;

  // the four marker chunks of a marker codeword, in FEC lane order
  typedef struct packed {
    tag_t [FEC_LANES-1:0]               tag;
    logic [FEC_LANES-1:0][LANE_W-1:0]   phys;
    logic [FEC_LANES-1:0][CDEPTH_W-1:0] depth;
    logic [FEC_LANES-1:0]               perr;
  } fec_mrk_t;

  // decode result of one codeword, toward the counters
  typedef struct packed {
    logic                              done;
    logic                              corrected;
    logic                              uncorrectable;
    logic [FEC_LANES-1:0][CERR_W-1:0]  sym;
  } fec_evt_t;

  typedef struct packed {
    logic enable;
    logic bypass_corr;
    logic bypass_ind;
  } fec_cfg_t;

  // ==========================================================================
  // Decoder outputs
  // ==========================================================================

  typedef struct packed {
    logic [NUM_W-1:0]    num;
    logic [PCS_W-1:0]    lane;
    logic [LANE_W-1:0]   phys;
    tag_t                tag;
    logic [CDEPTH_W-1:0] depth;
    logic [APOS_W-1:0]   pos;
    logic                fault;
  } start_rec_t;

  typedef struct packed {
    logic [WORDIDX_W-1:0]                    word;
    logic [WORD_BLOCKS-1:0]                  perr;
    logic [WORD_BLOCKS-1:0][LANE_W-1:0]      phys;
    logic [WORD_BLOCKS-1:0][CDEPTH_W-1:0]    depth;
    tag_t [WORD_BLOCKS-1:0]                  tag;
  } mrk_word_t;

  typedef struct packed {
    logic [WORD_BLOCKS-1:0][PAYLOAD_W-1:0] data;
    logic [WORD_BLOCKS-1:0]                dv;
    logic                                  eof;
    logic [1:0]                            eof_blk;
    logic [2:0]                            eof_bytes;
    logic                                  eof_err;
    logic                                  eof_perr;
    logic                                  eof_cancel;
    logic                                  sof;
    logic [1:0]                            sof_blk;
    logic [NUM_W-1:0]                      sof_num;
  } dec_word_t;

  // ==========================================================================
  // Time
  // ==========================================================================

  typedef enum logic [1:0] {
    STAT_INVALID  = 2'd0,
    STAT_DEGRADED = 2'd1,
    STAT_VALID    = 2'd2
  } status_e;

  typedef struct packed {
    logic [TB_W-1:0]    tb;
    logic [SEC_W-1:0]   sec;
    logic [NS_W-1:0]    ns;
    logic [FRAC_W-1:0]  frac;
    logic [EPOCH_W-1:0] epoch;
  } tod_t;

  typedef struct packed {
    logic               neg;
    logic [SEC_W-1:0]   sec;
    logic [NS_W-1:0]    ns;
  } step_t;

  // ==========================================================================
  // Rate history
  // ==========================================================================

  // Nominal time advances by RATE_NOMINAL on every core edge and is never
  // stepped, so a span of it counts core cycles whatever the applied rate.
  localparam int RHO_W      = 32;
  localparam int RHO_FRAC_W = 28;
  localparam int RATE_SEGS  = 4;
  localparam int AGE_WIN_W  = 13;

  // one change of the applied rate, low bits of both scales at its edge
  typedef struct packed {
    logic              valid;
    logic [OFS_W-1:0]  nom;
    logic [OFS_W-1:0]  tb;
    logic [RHO_W-1:0]  rho;
  } rate_seg_t;

  typedef struct packed {
    tod_t                      tod;
    logic [RATE_W-1:0]         rate;
    logic [OFS_W-1:0]          nom;
    logic [RHO_W-1:0]          rho;
    rate_seg_t [RATE_SEGS-1:0] seg;
    logic                      horizon_valid;
    logic [OFS_W-1:0]          horizon;
  } rate_hist_t;

  typedef struct packed {
    logic [TB_W-1:0]    t_last;
    logic [CYCLE_W-1:0] c_last;
    logic [UI_W-1:0]    ui;
    logic               acquired;
    logic               degraded;
  } trk_t;

  typedef struct packed {
    logic [NUM_W-1:0]   num;
    logic [SEC_W-1:0]   sec;
    logic [NS_W-1:0]    ns;
    logic [FRAC_W-1:0]  frac;
    logic [EPOCH_W-1:0] epoch;
    status_e            status;
  } stamp_t;

  // ==========================================================================
  // Configuration from the register block
  // ==========================================================================

  typedef struct packed {
    logic [7:0]  lock_good;
    logic [7:0]  lock_bad;
    logic [9:0]  lock_window;
  } lane_cfg_t;

  typedef struct packed {
    logic [PCS_LANES-1:0][MARKER_W-1:0] table_m;
    logic [INTERVAL_W-1:0]              interval;
  } marker_cfg_t;

  typedef struct packed {
    logic                     enable;
    logic [LEN_W-1:0]         max_len;
    logic signed [OFS_W-1:0]  latency;
    logic signed [OFS_W-1:0]  asym;
  } port_cfg_t;

  typedef struct packed {
    logic [4:0]   kp_shift;
    logic [4:0]   ki_shift;
    logic [15:0]  resid_thresh;
    logic [19:0]  settle;
  } trk_cfg_t;

  typedef struct packed {
    logic [RATE_W-1:0]  rate;
    logic [RATE_W-1:0]  nominal;
    logic [31:0]        rate_limit;
    logic [NS_W-1:0]    period;
    logic [NS_W-1:0]    pps_width;
    logic [15:0]        delay_step;
  } tod_cfg_t;

  // reset values of the register block
  localparam lane_cfg_t LANE_CFG_DEFAULT = '{
    lock_good:   8'd64,
    lock_bad:    8'd16,
    lock_window: 10'd64
  };

  localparam trk_cfg_t TRK_CFG_DEFAULT = '{
    kp_shift:     5'd9,
    ki_shift:     5'd20,
    resid_thresh: 16'd6554,
    settle:       20'd16384
  };

  localparam tod_cfg_t TOD_CFG_DEFAULT = '{
    rate:       RATE_NOMINAL,
    nominal:    RATE_NOMINAL,
    rate_limit: 32'd191219414,
    period:     30'd1_000_000_000,
    pps_width:  30'd100_000,
    delay_step: 16'd655
  };

  // ==========================================================================
  // Reference capture and servo
  // ==========================================================================

  localparam int SOFS_W   = 48;
  localparam int ADJ_W    = 48;
  localparam int CODE_W   = 8;
  localparam int CALF_W   = 16;
  localparam int SEQ_W    = 16;
  localparam int RUN_W    = 4;

  // signed offset, local less reference, ns with 16 fraction bits
  typedef struct packed {
    logic [SOFS_W-1:0] offset;
    logic [TB_W-1:0]   tb;
  } ref_sample_t;

  typedef struct packed {
    logic              pps_en;
    logic [4:0]        cal_log2;
    logic [31:0]       window;
    logic [31:0]       min_width;
    logic [31:0]       guard;
    logic [RUN_W-1:0]  reanchor;
    logic              mbx_en;
  } ref_cfg_t;

  // commit is high for one cycle, in the cycle the MBX_SEQ write takes effect
  typedef struct packed {
    logic              commit;
    logic [SOFS_W-1:0] offset;
    logic [SEQ_W-1:0]  seq;
  } mbx_req_t;

  typedef struct packed {
    logic              anchored;
    logic              cal_busy;
    logic              cal_valid;
    logic [RUN_W-1:0]  run;
    logic [SOFS_W-1:0] offset;
    logic [TB_W-1:0]   tb;
    logic [CODE_W-1:0] code;
  } ref_stat_t;

  typedef struct packed {
    logic accept;
    logic missing;
    logic early;
    logic glitch;
    logic reanchor;
    logic mbx_accept;
    logic mbx_reject;
    logic mbx_overwrite;
    logic cal_done;
  } ref_evt_t;

  typedef struct packed {
    logic              en;
    logic              src;
    logic [31:0]       kp;
    logic [31:0]       ki;
    logic [31:0]       slope_gain;
    logic [31:0]       step_thresh;
    logic [RUN_W-1:0]  step_count;
    logic [31:0]       outlier_thresh;
    logic [RUN_W-1:0]  outlier_count;
    logic [31:0]       interval;
    logic [31:0]       holdover;
  } servo_cfg_t;

  typedef enum logic [1:0] {
    SRV_OFF      = 2'd0,
    SRV_TRACK    = 2'd1,
    SRV_STEP_RUN = 2'd2,
    SRV_HOLDOVER = 2'd3
  } servo_state_e;

  typedef enum logic [1:0] {
    UPD_STEP_COUNT = 2'd0,
    UPD_STEP       = 2'd1,
    UPD_REJECT     = 2'd2,
    UPD_PI         = 2'd3
  } upd_kind_e;

  typedef struct packed {
    servo_state_e      state;
    logic [RUN_W-1:0]  step_run;
    logic [RUN_W-1:0]  outlier_run;
    logic              step_wait;
    logic [SOFS_W-1:0] offset;
    logic [ADJ_W-1:0]  freq;
    logic [ADJ_W-1:0]  adj;
  } servo_stat_t;

  // update is high for one cycle per used sample, when stat holds its result,
  // and stale for one cycle per sample discarded as taken across a step
  typedef struct packed {
    logic      update;
    upd_kind_e kind;
    logic      outlier;
    logic      step;
    logic      hold_enter;
    logic      hold_leave;
    logic      stale;
  } servo_evt_t;

  localparam ref_cfg_t REF_CFG_DEFAULT = '{
    pps_en:    1'b0,
    cal_log2:  5'd12,
    window:    32'd200_000,
    min_width: 32'd100,
    guard:     32'd1_000,
    reanchor:  4'd3,
    mbx_en:    1'b0
  };

  localparam servo_cfg_t SERVO_CFG_DEFAULT = '{
    en:             1'b0,
    src:            1'b0,
    kp:             32'd1338,
    ki:             32'd574,
    slope_gain:     32'd956,
    step_thresh:    32'd1_000,
    step_count:     4'd3,
    outlier_thresh: 32'd0,
    outlier_count:  4'd3,
    interval:       32'd1_000_000_000,
    holdover:       32'd3_000_000_000
  };

  // ==========================================================================
  // Status and events toward the register block
  // ==========================================================================

  typedef struct packed {
    logic [LANES-1:0][SLOTS-1:0]                blk_lock;
    logic [LANES-1:0][SLOTS-1:0][HCNT_W-1:0]    hdr_err;
    ml_map_t [LANES-1:0]                        map;
    logic                                       aligned;
    logic [PCS_LANES-1:0][DEPTH_W-1:0]          skew;
    logic [LANES-1:0]                           trk_acquired;
    logic [LANES-1:0]                           trk_degraded;
    logic                                       offsets_valid;
    logic [PCS_LANES-1:0][OFS_W-1:0]            offset;
    logic                                       fec_mode;
    logic [LANES-1:0]                           fec_lock;
    logic                                       interval_rounded;
  } port_stat_t;

  // error blocks outside frames in one decoded word, 0 to 4
  localparam int BLK_ERR_W = $clog2(WORD_BLOCKS + 1);

  typedef struct packed {
    logic [LANES-1:0][SLOTS-1:0] mismatch;
    logic [LANES-1:0]            gray_jump;
    logic                        port_fault;
    logic [BLK_ERR_W-1:0]        blk_err;
    logic                        frame;
    logic                        frame_err;
    logic                        drop;
    logic                        cancel;
    logic                        trunc;
    logic                        resync;
    logic                        perr;
    logic                        stamp_invalid;
    logic                        fcs_err;
    fec_evt_t                    fec;
    logic                        fec_align_loss;
  } port_evt_t;

  // ==========================================================================
  // Port interrupt sources, bit IRQ_STRIDE x p + n of IRQ_STATUS
  // ==========================================================================

  localparam int IRQ_STRIDE    = 8;
  localparam int IRQ_FAULT     = 0;
  localparam int IRQ_DROP      = 1;
  localparam int IRQ_PERR      = 2;
  localparam int IRQ_GRAY      = 3;
  localparam int IRQ_RESYNC    = 4;
  localparam int IRQ_FCS       = 5;
  localparam int IRQ_UNCORR    = 6;
  localparam int IRQ_FEC_ALIGN = 7;
  localparam int IRQ_SOURCES   = 8;

  // sources of a build without the RS-FEC hardware
  localparam int IRQ_PCS_SOURCES = IRQ_UNCORR;

  // ==========================================================================
  // Bus structs
  // ==========================================================================

  typedef struct packed {
    logic [AXIL_ADDR_W-1:0] awaddr;
    logic [2:0]             awprot;
    logic                   awvalid;
    logic [31:0]            wdata;
    logic [3:0]             wstrb;
    logic                   wvalid;
    logic                   bready;
    logic [AXIL_ADDR_W-1:0] araddr;
    logic [2:0]             arprot;
    logic                   arvalid;
    logic                   rready;
  } axil_req_t;

  typedef struct packed {
    logic                   awready;
    logic                   wready;
    logic [1:0]             bresp;
    logic                   bvalid;
    logic                   arready;
    logic [31:0]            rdata;
    logic [1:0]             rresp;
    logic                   rvalid;
  } axil_rsp_t;

  typedef struct packed {
    logic [12:0]        rsvd;
    logic               fcs;
    logic               trunc;
    logic               err;
    status_e            status;
    logic [EPOCH_W-1:0] epoch;
    logic [SEC_W-1:0]   sec;
    logic [NS_W-1:0]    ns;
    logic [FRAC_W-1:0]  frac;
  } tuser_t;

  typedef struct packed {
    logic [AXIS_DATA_W-1:0] tdata;
    logic [AXIS_KEEP_W-1:0] tkeep;
    logic                   tlast;
    tuser_t                 tuser;
    logic                   tvalid;
  } axis_req_t;

  typedef struct packed {
    logic tready;
  } axis_rsp_t;

endpackage
