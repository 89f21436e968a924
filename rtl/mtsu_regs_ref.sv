// ============================================================================
// mtsu_regs_ref.sv : reference capture and servo registers
// ============================================================================

module mtsu_regs_ref
  import mtsu_pkg::*;
#(
    localparam int DATA_W    = 32,
    localparam int STRB_W    = DATA_W / 8,
    localparam int WORD_W    = 10,
    localparam int REF_IRQ_W = 11
) (
    input logic clk,
    input logic rst_n,

    input  logic              wr_en,
    input  logic [WORD_W-1:0] wr_word,
    input  logic [DATA_W-1:0] wr_data,
    input  logic [STRB_W-1:0] wr_strb,
    output logic              wr_hit,

    input  logic              rd_en,
    input  logic [WORD_W-1:0] rd_word,
    output logic [DATA_W-1:0] rd_data,
    output logic              rd_hit,

    output ref_cfg_t   ref_cfg,
    output logic       cal_start,
    output logic       cal_abort,
    output mbx_req_t   mbx,
    output servo_cfg_t servo_cfg,

    input ref_stat_t   ref_stat,
    input ref_evt_t    ref_evt,
    input servo_stat_t servo_stat,
    input servo_evt_t  servo_evt,
    input logic        servo_step_ack,

    output logic irq_pending
);

  // ==========================================================================
  // Register words
  // ==========================================================================

  localparam logic [WORD_W-1:0] W_REF_IRQ_STATUS = 10'h006;
  localparam logic [WORD_W-1:0] W_REF_IRQ_MASK = 10'h007;

  localparam logic [WORD_W-1:0] W_SERVO_CTRL = 10'h080;
  localparam logic [WORD_W-1:0] W_SERVO_KP = 10'h081;
  localparam logic [WORD_W-1:0] W_SERVO_KI = 10'h082;
  localparam logic [WORD_W-1:0] W_SERVO_SLOPE_GAIN = 10'h083;
  localparam logic [WORD_W-1:0] W_SERVO_STEP_THRESH = 10'h084;
  localparam logic [WORD_W-1:0] W_SERVO_STEP_COUNT = 10'h085;
  localparam logic [WORD_W-1:0] W_SERVO_OUTLIER_THRESH = 10'h086;
  localparam logic [WORD_W-1:0] W_SERVO_OUTLIER_COUNT = 10'h087;
  localparam logic [WORD_W-1:0] W_SERVO_INTERVAL = 10'h088;
  localparam logic [WORD_W-1:0] W_SERVO_HOLDOVER = 10'h089;
  localparam logic [WORD_W-1:0] W_SERVO_STATUS = 10'h08c;
  localparam logic [WORD_W-1:0] W_SERVO_OFS_LO = 10'h08d;
  localparam logic [WORD_W-1:0] W_SERVO_OFS_HI = 10'h08e;
  localparam logic [WORD_W-1:0] W_SERVO_FREQ_LO = 10'h08f;
  localparam logic [WORD_W-1:0] W_SERVO_FREQ_HI = 10'h090;
  localparam logic [WORD_W-1:0] W_SERVO_ADJ_LO = 10'h091;
  localparam logic [WORD_W-1:0] W_SERVO_ADJ_HI = 10'h092;
  localparam logic [WORD_W-1:0] W_SERVO_CNT_FIRST = 10'h094;
  localparam logic [WORD_W-1:0] W_SERVO_CNT_LAST = 10'h098;

  localparam logic [WORD_W-1:0] W_REF_CTRL = 10'h0c0;
  localparam logic [WORD_W-1:0] W_PPS_WINDOW = 10'h0c1;
  localparam logic [WORD_W-1:0] W_PPS_MIN_WIDTH = 10'h0c2;
  localparam logic [WORD_W-1:0] W_PPS_GUARD = 10'h0c3;
  localparam logic [WORD_W-1:0] W_PPS_REANCHOR = 10'h0c4;
  localparam logic [WORD_W-1:0] W_REF_STATUS = 10'h0c5;
  localparam logic [WORD_W-1:0] W_PPS_OFS_LO = 10'h0c6;
  localparam logic [WORD_W-1:0] W_PPS_OFS_HI = 10'h0c7;
  localparam logic [WORD_W-1:0] W_PPS_TB_LO = 10'h0c8;
  localparam logic [WORD_W-1:0] W_PPS_TB_HI = 10'h0c9;
  localparam logic [WORD_W-1:0] W_MBX_CTRL = 10'h0cc;
  localparam logic [WORD_W-1:0] W_MBX_OFS_LO = 10'h0cd;
  localparam logic [WORD_W-1:0] W_MBX_OFS_HI = 10'h0ce;
  localparam logic [WORD_W-1:0] W_MBX_SEQ = 10'h0cf;
  localparam logic [WORD_W-1:0] W_REF_CNT_FIRST = 10'h0d0;
  localparam logic [WORD_W-1:0] W_REF_CNT_LAST = 10'h0d8;

  // ==========================================================================
  // Constants
  // ==========================================================================

  localparam int LO_W = 32;
  localparam int SOFS_HI_W = SOFS_W - LO_W;
  localparam int ADJ_HI_W = ADJ_W - LO_W;
  localparam int TB_HI_W = TB_W - LO_W;
  localparam int LOG2_W = 5;
  localparam logic [LOG2_W-1:0] CAL_LOG2_MIN = 5'd8;
  localparam logic [LOG2_W-1:0] CAL_LOG2_MAX = 5'd16;
  localparam int BIT_PPS_EN = 0;
  localparam int BIT_CAL_START = 8;
  localparam int BIT_CAL_ABORT = 9;
  localparam int LOG2_LSB = 16;
  localparam int BIT_EN = 0;
  localparam int BIT_SRC = 1;

  // counters in address order, reference capture first
  localparam int REF_COUNTERS = 9;
  localparam int SERVO_COUNTERS = 5;
  localparam int COUNTERS = REF_COUNTERS + SERVO_COUNTERS;
  localparam int C_SERVO = REF_COUNTERS;
  localparam int EVENTS = COUNTERS + 1;
  localparam int E_HOLD_LEAVE = COUNTERS;

  // read index space of the counters, padded to a power of two
  localparam int CNT_SLOTS = 16;
  localparam int CNT_IDX_W = $clog2(CNT_SLOTS);
  localparam int SERVO_SLOT_SHIFT =
      CNT_SLOTS - SERVO_COUNTERS - int'(W_SERVO_CNT_FIRST[CNT_IDX_W-1:0]);


  function automatic logic [LOG2_W-1:0] clamp_log2(input logic [LOG2_W-1:0] value);
    if (value < CAL_LOG2_MIN) begin
      return CAL_LOG2_MIN;
    end
    if (value > CAL_LOG2_MAX) begin
      return CAL_LOG2_MAX;
    end
    return value;
  endfunction

  function automatic logic is_mapped(input logic [WORD_W-1:0] word);
    logic hit;
    case (word)
      W_REF_IRQ_STATUS, W_REF_IRQ_MASK,
      W_SERVO_CTRL, W_SERVO_KP, W_SERVO_KI, W_SERVO_SLOPE_GAIN, W_SERVO_STEP_THRESH,
      W_SERVO_STEP_COUNT, W_SERVO_OUTLIER_THRESH, W_SERVO_OUTLIER_COUNT, W_SERVO_INTERVAL,
      W_SERVO_HOLDOVER, W_SERVO_STATUS, W_SERVO_OFS_LO, W_SERVO_OFS_HI, W_SERVO_FREQ_LO,
      W_SERVO_FREQ_HI, W_SERVO_ADJ_LO, W_SERVO_ADJ_HI,
      W_REF_CTRL, W_PPS_WINDOW, W_PPS_MIN_WIDTH, W_PPS_GUARD, W_PPS_REANCHOR, W_REF_STATUS,
      W_PPS_OFS_LO, W_PPS_OFS_HI, W_PPS_TB_LO, W_PPS_TB_HI,
      W_MBX_CTRL, W_MBX_OFS_LO, W_MBX_OFS_HI, W_MBX_SEQ: begin
        hit = 1'b1;
      end
      default: begin
        hit = ((word >= W_SERVO_CNT_FIRST) && (word <= W_SERVO_CNT_LAST))
              || ((word >= W_REF_CNT_FIRST) && (word <= W_REF_CNT_LAST));
      end
    endcase
    return hit;
  endfunction

  // ==========================================================================
  // Configuration registers
  // ==========================================================================

  servo_cfg_t                 servo_cfg_q;
  ref_cfg_t                   ref_cfg_q;
  logic       [   SOFS_W-1:0] mbx_ofs_q;
  logic       [    SEQ_W-1:0] mbx_seq_q;
  logic       [REF_IRQ_W-1:0] irq_mask_q;
  logic       [   DATA_W-1:0] wr_old;
  logic       [   DATA_W-1:0] wr_new;

  assign wr_hit = is_mapped(wr_word);
  assign wr_new = merge(wr_old, wr_data, wr_strb);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      servo_cfg_q <= SERVO_CFG_DEFAULT;
      ref_cfg_q   <= REF_CFG_DEFAULT;
      mbx_ofs_q   <= '0;
      mbx_seq_q   <= '0;
      irq_mask_q  <= '0;
    end else if (wr_en) begin
      case (wr_word)
        W_REF_IRQ_MASK: begin
          irq_mask_q <= wr_new[REF_IRQ_W-1:0];
        end

        // servo
        W_SERVO_CTRL: begin
          servo_cfg_q.en  <= wr_new[BIT_EN];
          servo_cfg_q.src <= wr_new[BIT_SRC];
        end
        W_SERVO_KP: begin
          servo_cfg_q.kp <= wr_new;
        end
        W_SERVO_KI: begin
          servo_cfg_q.ki <= wr_new;
        end
        W_SERVO_SLOPE_GAIN: begin
          servo_cfg_q.slope_gain <= wr_new;
        end
        W_SERVO_STEP_THRESH: begin
          servo_cfg_q.step_thresh <= wr_new;
        end
        W_SERVO_STEP_COUNT: begin
          servo_cfg_q.step_count <= wr_new[RUN_W-1:0];
        end
        W_SERVO_OUTLIER_THRESH: begin
          servo_cfg_q.outlier_thresh <= wr_new;
        end
        W_SERVO_OUTLIER_COUNT: begin
          servo_cfg_q.outlier_count <= wr_new[RUN_W-1:0];
        end
        W_SERVO_INTERVAL: begin
          servo_cfg_q.interval <= wr_new;
        end
        W_SERVO_HOLDOVER: begin
          servo_cfg_q.holdover <= wr_new;
        end

        // reference capture
        W_REF_CTRL: begin
          ref_cfg_q.pps_en   <= wr_new[BIT_PPS_EN];
          ref_cfg_q.cal_log2 <= clamp_log2(wr_new[LOG2_LSB+:LOG2_W]);
        end
        W_PPS_WINDOW: begin
          ref_cfg_q.window <= wr_new;
        end
        W_PPS_MIN_WIDTH: begin
          ref_cfg_q.min_width <= wr_new;
        end
        W_PPS_GUARD: begin
          ref_cfg_q.guard <= wr_new;
        end
        W_PPS_REANCHOR: begin
          ref_cfg_q.reanchor <= wr_new[RUN_W-1:0];
        end

        // mailbox
        W_MBX_CTRL: begin
          ref_cfg_q.mbx_en <= wr_new[BIT_EN];
        end
        W_MBX_OFS_LO: begin
          mbx_ofs_q[LO_W-1:0] <= wr_new;
        end
        W_MBX_OFS_HI: begin
          mbx_ofs_q[SOFS_W-1:LO_W] <= wr_new[SOFS_HI_W-1:0];
        end
        W_MBX_SEQ: begin
          mbx_seq_q <= wr_new[SEQ_W-1:0];
        end
        default: ;
      endcase
    end
  end

  // current value of the written word, for the strobe merge
  always_comb begin
    wr_old = '0;
    case (wr_word)
      W_REF_IRQ_MASK:         wr_old = DATA_W'(irq_mask_q);
      W_SERVO_CTRL: begin
        wr_old[BIT_EN]  = servo_cfg_q.en;
        wr_old[BIT_SRC] = servo_cfg_q.src;
      end
      W_SERVO_KP:             wr_old = servo_cfg_q.kp;
      W_SERVO_KI:             wr_old = servo_cfg_q.ki;
      W_SERVO_SLOPE_GAIN:     wr_old = servo_cfg_q.slope_gain;
      W_SERVO_STEP_THRESH:    wr_old = servo_cfg_q.step_thresh;
      W_SERVO_STEP_COUNT:     wr_old = DATA_W'(servo_cfg_q.step_count);
      W_SERVO_OUTLIER_THRESH: wr_old = servo_cfg_q.outlier_thresh;
      W_SERVO_OUTLIER_COUNT:  wr_old = DATA_W'(servo_cfg_q.outlier_count);
      W_SERVO_INTERVAL:       wr_old = servo_cfg_q.interval;
      W_SERVO_HOLDOVER:       wr_old = servo_cfg_q.holdover;
      W_REF_CTRL: begin
        wr_old[BIT_PPS_EN]       = ref_cfg_q.pps_en;
        wr_old[LOG2_LSB+:LOG2_W] = ref_cfg_q.cal_log2;
      end
      W_PPS_WINDOW:           wr_old = ref_cfg_q.window;
      W_PPS_MIN_WIDTH:        wr_old = ref_cfg_q.min_width;
      W_PPS_GUARD:            wr_old = ref_cfg_q.guard;
      W_PPS_REANCHOR:         wr_old = DATA_W'(ref_cfg_q.reanchor);
      W_MBX_CTRL:             wr_old[BIT_EN] = ref_cfg_q.mbx_en;
      W_MBX_OFS_LO:           wr_old = mbx_ofs_q[LO_W-1:0];
      W_MBX_OFS_HI:           wr_old = DATA_W'(mbx_ofs_q[SOFS_W-1:LO_W]);
      W_MBX_SEQ:              wr_old = DATA_W'(mbx_seq_q);
      default:                ;
    endcase
  end

  assign servo_cfg = servo_cfg_q;
  assign ref_cfg   = ref_cfg_q;

  // ==========================================================================
  // Calibration pulses and mailbox commit
  // ==========================================================================

  logic wr_ref_ctrl;
  logic cal_start_q;
  logic cal_abort_q;

  assign wr_ref_ctrl = wr_en && (wr_word == W_REF_CTRL) && wr_strb[BIT_CAL_START/8];

  // CAL_START and CAL_ABORT in one write start a calibration
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cal_start_q <= 1'b0;
      cal_abort_q <= 1'b0;
    end else begin
      cal_start_q <= wr_ref_ctrl && wr_data[BIT_CAL_START];
      cal_abort_q <= wr_ref_ctrl && wr_data[BIT_CAL_ABORT] && !wr_data[BIT_CAL_START];
    end
  end

  assign cal_start = cal_start_q;
  assign cal_abort = cal_abort_q;

  // The commit leaves in the cycle of the MBX_SEQ write, with the offset
  // words as they stand before that write's edge. No other write takes
  // effect at that edge, so the words are the ones the host wrote last.
  assign mbx.commit = wr_en && (wr_word == W_MBX_SEQ);
  assign mbx.offset = mbx_ofs_q;
  assign mbx.seq    = wr_new[SEQ_W-1:0];

  // ==========================================================================
  // Event counters
  // ==========================================================================

  // Events are registered before they count, so an event in the cycle of a
  // read's address handshake is not in the value that read returns.
  logic [  EVENTS-1:0]            event_in;
  logic [  EVENTS-1:0]            event_q;
  logic [COUNTERS-1:0][CNT_W-1:0] count;

  assign event_in = {
    servo_evt.hold_leave,
    servo_evt.stale,
    servo_evt.hold_enter,
    servo_evt.outlier,
    servo_step_ack,
    servo_evt.update,
    ref_evt.cal_done,
    ref_evt.mbx_overwrite,
    ref_evt.mbx_reject,
    ref_evt.mbx_accept,
    ref_evt.reanchor,
    ref_evt.glitch,
    ref_evt.early,
    ref_evt.missing,
    ref_evt.accept
  };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_q <= '0;
    end else begin
      event_q <= event_in;
    end
  end

  mtsu_count_bank #(
      .COUNTERS(COUNTERS)
  ) u_count (
      .clk  (clk),
      .rst_n(rst_n),
      .step (event_q[COUNTERS-1:0]),
      .count(count)
  );

  // ==========================================================================
  // Interrupts
  // ==========================================================================

  logic [REF_IRQ_W-1:0] irq_set;
  logic [REF_IRQ_W-1:0] irq_clear;
  logic [REF_IRQ_W-1:0] irq_status_q;

  assign irq_set = {
    event_q[E_HOLD_LEAVE], event_q[C_SERVO+3], event_q[C_SERVO+1], event_q[8], event_q[6:0]
  };

  assign irq_clear = (wr_en && (wr_word == W_REF_IRQ_STATUS)) ? REF_IRQ_W'(merge(
      '0, wr_data, wr_strb
  )) : '0;

  // a set in the same cycle as a clear wins
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= '0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
    end
  end

  assign irq_pending = |(irq_status_q & irq_mask_q);

  // ==========================================================================
  // High word captures
  // ==========================================================================

  logic [SOFS_HI_W-1:0] servo_ofs_hi_q;
  logic [ ADJ_HI_W-1:0] servo_freq_hi_q;
  logic [ ADJ_HI_W-1:0] servo_adj_hi_q;
  logic [SOFS_HI_W-1:0] pps_ofs_hi_q;
  logic [  TB_HI_W-1:0] pps_tb_hi_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      servo_ofs_hi_q  <= '0;
      servo_freq_hi_q <= '0;
      servo_adj_hi_q  <= '0;
      pps_ofs_hi_q    <= '0;
      pps_tb_hi_q     <= '0;
    end else if (rd_en) begin
      case (rd_word)
        W_SERVO_OFS_LO:  servo_ofs_hi_q <= servo_stat.offset[SOFS_W-1:LO_W];
        W_SERVO_FREQ_LO: servo_freq_hi_q <= servo_stat.freq[ADJ_W-1:LO_W];
        W_SERVO_ADJ_LO:  servo_adj_hi_q <= servo_stat.adj[ADJ_W-1:LO_W];
        W_PPS_OFS_LO:    pps_ofs_hi_q <= ref_stat.offset[SOFS_W-1:LO_W];
        W_PPS_TB_LO:     pps_tb_hi_q <= ref_stat.tb[TB_W-1:LO_W];
        default:         ;
      endcase
    end
  end

  // ==========================================================================
  // Read mux
  // ==========================================================================

  logic [CNT_SLOTS-1:0][CNT_W-1:0] count_rd;
  logic [CNT_IDX_W-1:0]            rd_count_idx;
  logic                            rd_count;
  logic [   DATA_W-1:0]            rd_value;

  // servo counters sit in the top five slots
  always_comb begin
    count_rd = '0;
    for (int c = 0; c < REF_COUNTERS; c++) begin
      count_rd[c] = count[c];
    end
    for (int c = 0; c < SERVO_COUNTERS; c++) begin
      count_rd[CNT_SLOTS-SERVO_COUNTERS+c] = count[C_SERVO+c];
    end
  end

  assign rd_count = ((rd_word >= W_SERVO_CNT_FIRST) && (rd_word <= W_SERVO_CNT_LAST))
                    || ((rd_word >= W_REF_CNT_FIRST) && (rd_word <= W_REF_CNT_LAST));
  assign rd_count_idx = (rd_word >= W_REF_CNT_FIRST) ? rd_word[CNT_IDX_W-1:0]
                        : rd_word[CNT_IDX_W-1:0] + CNT_IDX_W'(SERVO_SLOT_SHIFT);

  always_comb begin
    rd_value = '0;
    case (rd_word)
      W_REF_IRQ_STATUS: rd_value = DATA_W'(irq_status_q);
      W_REF_IRQ_MASK:   rd_value = DATA_W'(irq_mask_q);

      // servo
      W_SERVO_CTRL: begin
        rd_value[BIT_EN]  = servo_cfg_q.en;
        rd_value[BIT_SRC] = servo_cfg_q.src;
      end
      W_SERVO_KP: rd_value = servo_cfg_q.kp;
      W_SERVO_KI: rd_value = servo_cfg_q.ki;
      W_SERVO_SLOPE_GAIN: rd_value = servo_cfg_q.slope_gain;
      W_SERVO_STEP_THRESH: rd_value = servo_cfg_q.step_thresh;
      W_SERVO_STEP_COUNT: rd_value = DATA_W'(servo_cfg_q.step_count);
      W_SERVO_OUTLIER_THRESH: rd_value = servo_cfg_q.outlier_thresh;
      W_SERVO_OUTLIER_COUNT: rd_value = DATA_W'(servo_cfg_q.outlier_count);
      W_SERVO_INTERVAL: rd_value = servo_cfg_q.interval;
      W_SERVO_HOLDOVER: rd_value = servo_cfg_q.holdover;
      W_SERVO_STATUS: begin
        rd_value[1:0]  = servo_stat.state;
        rd_value[7:4]  = servo_stat.step_run;
        rd_value[11:8] = servo_stat.outlier_run;
        rd_value[16]   = servo_stat.step_wait;
      end
      W_SERVO_OFS_LO: rd_value = servo_stat.offset[LO_W-1:0];
      W_SERVO_OFS_HI: rd_value = DATA_W'(servo_ofs_hi_q);
      W_SERVO_FREQ_LO: rd_value = servo_stat.freq[LO_W-1:0];
      W_SERVO_FREQ_HI: rd_value = DATA_W'(servo_freq_hi_q);
      W_SERVO_ADJ_LO: rd_value = servo_stat.adj[LO_W-1:0];
      W_SERVO_ADJ_HI: rd_value = DATA_W'(servo_adj_hi_q);

      // reference capture
      W_REF_CTRL: begin
        rd_value[BIT_PPS_EN]       = ref_cfg_q.pps_en;
        rd_value[LOG2_LSB+:LOG2_W] = ref_cfg_q.cal_log2;
      end
      W_PPS_WINDOW: rd_value = ref_cfg_q.window;
      W_PPS_MIN_WIDTH: rd_value = ref_cfg_q.min_width;
      W_PPS_GUARD: rd_value = ref_cfg_q.guard;
      W_PPS_REANCHOR: rd_value = DATA_W'(ref_cfg_q.reanchor);
      W_REF_STATUS: begin
        rd_value[0]    = ref_stat.anchored;
        rd_value[1]    = ref_stat.cal_busy;
        rd_value[2]    = ref_stat.cal_valid;
        rd_value[7:4]  = ref_stat.run;
        rd_value[15:8] = ref_stat.code;
      end
      W_PPS_OFS_LO: rd_value = ref_stat.offset[LO_W-1:0];
      W_PPS_OFS_HI: rd_value = DATA_W'(pps_ofs_hi_q);
      W_PPS_TB_LO: rd_value = ref_stat.tb[LO_W-1:0];
      W_PPS_TB_HI: rd_value = pps_tb_hi_q;

      // mailbox
      W_MBX_CTRL: rd_value[BIT_EN] = ref_cfg_q.mbx_en;
      W_MBX_OFS_LO: rd_value = mbx_ofs_q[LO_W-1:0];
      W_MBX_OFS_HI: rd_value = DATA_W'(mbx_ofs_q[SOFS_W-1:LO_W]);
      W_MBX_SEQ: rd_value = DATA_W'(mbx_seq_q);

      default: begin
        if (rd_count) begin
          rd_value = count_rd[rd_count_idx];
        end
      end
    endcase
  end

  logic [DATA_W-1:0] rd_data_q;
  logic              rd_hit_q;
  logic              rd_mapped;

  assign rd_mapped = is_mapped(rd_word);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_data_q <= '0;
      rd_hit_q  <= 1'b0;
    end else begin
      rd_hit_q  <= rd_en && rd_mapped;
      rd_data_q <= (rd_en && rd_mapped) ? rd_value : '0;
    end
  end

  assign rd_data = rd_data_q;
  assign rd_hit  = rd_hit_q;

  // the step decision reaches the counters through the issued step instead
  logic unused_evt;
  assign unused_evt = ^{servo_evt.kind, servo_evt.step};

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_cal_log2_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    ref_cfg.cal_log2 >= CAL_LOG2_MIN && ref_cfg.cal_log2 <= CAL_LOG2_MAX);
  a_cal_one_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) !(cal_start && cal_abort));
  a_cal_by_write :
  assert property (@(posedge clk) disable iff (!rst_n) cal_start || cal_abort |-> $past(
      wr_en && wr_word == W_REF_CTRL
  ));
  a_commit_by_write :
  assert property (@(posedge clk) disable iff (!rst_n) mbx.commit |-> wr_hit);
  a_cfg_stable :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      wr_en
  ) |-> $stable(
      servo_cfg_q
  ) && $stable(
      ref_cfg_q
  ) && $stable(
      mbx_ofs_q
  ));
  a_hit_only_on_read :
  assert property (@(posedge clk) disable iff (!rst_n) rd_hit |-> $past(rd_en));
  a_irq_set_wins :
  assert property (@(posedge clk) disable iff (!rst_n) ($past(irq_set) & ~irq_status_q) == '0);
`endif

endmodule
