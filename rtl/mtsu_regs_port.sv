// ============================================================================
// mtsu_regs_port.sv : per-port register page and event counters
// ============================================================================

module mtsu_regs_port
  import mtsu_pkg::*;
#(
    parameter  bit FEC    = 1'b1,
    localparam int DATA_W = 32,
    localparam int STRB_W = DATA_W / 8,
    localparam int WORD_W = 10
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

    output port_cfg_t                    port_cfg,
    output fec_cfg_t                     fec_cfg,
    input  port_stat_t                   port_stat,
    input  port_evt_t                    port_evt,
    output logic       [IRQ_SOURCES-1:0] irq_set
);

  // ==========================================================================
  // Register words
  // ==========================================================================

  localparam logic [WORD_W-1:0] W_CTRL = 10'h000;
  localparam logic [WORD_W-1:0] W_MAX_LEN = 10'h001;
  localparam logic [WORD_W-1:0] W_LATENCY = 10'h002;
  localparam logic [WORD_W-1:0] W_ASYM = 10'h003;
  localparam logic [WORD_W-1:0] W_FEC_CTRL = 10'h004;
  localparam logic [WORD_W-1:0] W_FEC_STATUS = 10'h005;
  localparam logic [WORD_W-1:0] W_STATUS = 10'h008;
  localparam logic [WORD_W-1:0] W_BLOCK_LOCK = 10'h009;
  localparam logic [WORD_W-1:0] W_MARKER_LOCK = 10'h00a;

  // register arrays, first word
  localparam logic [WORD_W-1:0] W_SLOT_LANE = 10'h00c;
  localparam logic [WORD_W-1:0] W_SKEW = 10'h010;
  localparam logic [WORD_W-1:0] W_OFFSET = 10'h020;
  localparam logic [WORD_W-1:0] W_HDR_ERR = 10'h040;
  localparam logic [WORD_W-1:0] W_MISMATCH = 10'h060;
  localparam logic [WORD_W-1:0] W_GRAY = 10'h080;
  localparam logic [WORD_W-1:0] W_EVENT = 10'h090;
  localparam logic [WORD_W-1:0] W_FEC_CORR = 10'h09c;
  localparam logic [WORD_W-1:0] W_FEC_UNCORR = 10'h09d;
  localparam logic [WORD_W-1:0] W_FEC_SYM = 10'h0a0;

  localparam int SLOT_COUNT = LANES * SLOTS;
  localparam int SKEW_WORDS = PCS_LANES / 4;
  localparam int EVENTS = 11;
  localparam int COUNTERS = SLOT_COUNT + LANES + EVENTS;
  localparam int BANK_COUNTERS = COUNTERS - 1;
  localparam int CNT_IDX_W = $clog2(COUNTERS);
  localparam int CNT_SLOTS = 2 ** CNT_IDX_W;
  localparam int LANE_IDX_W = 5;
  localparam int LANE_SLOTS = 2 ** LANE_IDX_W;
  localparam int SKEW_IDX_W = 3;
  localparam int SKEW_SLOTS = 2 ** SKEW_IDX_W;
  localparam int MAX_LEN_RST = 9600;

  // counter index of the first Gray jump and of the port events
  localparam int C_GRAY = SLOT_COUNT;
  localparam int C_EVENT = SLOT_COUNT + LANES;

  // counters of the events that also raise an interrupt
  localparam int C_FAULT = C_EVENT + 0;
  localparam int C_DROP = C_EVENT + 4;
  localparam int C_RESYNC = C_EVENT + 7;
  localparam int C_PERR = C_EVENT + 8;
  localparam int C_FCS_ERR = C_EVENT + 10;

  // BLK_ERR_CNT has an accumulator of its own, and the bank holds the others
  localparam int C_BLK_ERR = C_EVENT + 1;

  function automatic int bank_index(input int c);
    return (c > C_BLK_ERR) ? c - 1 : c;
  endfunction

  localparam int FEC_CODEWORD_COUNTERS = 2;


  function automatic logic in_range(input logic [WORD_W-1:0] word, input logic [WORD_W-1:0] first,
                                    input int count);
    return (word >= first) && (int'(word) < int'(first) + count);
  endfunction

  function automatic logic is_mapped(input logic [WORD_W-1:0] word);
    return (word inside {W_CTRL, W_MAX_LEN, W_LATENCY, W_ASYM, W_STATUS, W_BLOCK_LOCK,
                         W_MARKER_LOCK})
           || (FEC && (word inside {W_FEC_CTRL, W_FEC_STATUS, W_FEC_CORR, W_FEC_UNCORR}))
           || (FEC && in_range(word, W_FEC_SYM, FEC_LANES)) || in_range(word, W_SLOT_LANE, LANES) ||
        in_range(word, W_SKEW, SKEW_WORDS) || in_range(word, W_OFFSET, PCS_LANES) ||
        in_range(word, W_HDR_ERR, SLOT_COUNT) || in_range(word, W_MISMATCH, SLOT_COUNT) ||
        in_range(word, W_GRAY, LANES) || in_range(word, W_EVENT, EVENTS);
  endfunction

  // ==========================================================================
  // Configuration
  // ==========================================================================

  port_cfg_t              cfg_q;
  fec_cfg_t               fec_q;
  logic      [DATA_W-1:0] wr_old;
  logic      [DATA_W-1:0] wr_new;

  assign wr_hit = is_mapped(wr_word);
  assign wr_new = merge(wr_old, wr_data, wr_strb);

  always_comb begin
    case (wr_word)
      W_CTRL:    wr_old = DATA_W'(cfg_q.enable);
      W_MAX_LEN: wr_old = DATA_W'(cfg_q.max_len);
      W_LATENCY: wr_old = cfg_q.latency;
      W_ASYM:    wr_old = cfg_q.asym;
      W_FEC_CTRL: wr_old = DATA_W'(fec_ctrl_bits(fec_q));
      default:   wr_old = '0;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_q.enable  <= 1'b0;
      cfg_q.max_len <= LEN_W'(MAX_LEN_RST);
      cfg_q.latency <= '0;
      cfg_q.asym    <= '0;
    end else if (wr_en) begin
      case (wr_word)
        W_CTRL:    cfg_q.enable <= wr_new[0];
        W_MAX_LEN: cfg_q.max_len <= wr_new[LEN_W-1:0];
        W_LATENCY: cfg_q.latency <= wr_new;
        W_ASYM:    cfg_q.asym <= wr_new;
        default:   ;
      endcase
    end
  end

  assign port_cfg = cfg_q;

  // FEC_CTRL bits: 0 ENABLE, 1 BYPASS_CORR, 2 BYPASS_IND
  function automatic logic [2:0] fec_ctrl_bits(input fec_cfg_t cfg);
    return {cfg.bypass_ind, cfg.bypass_corr, cfg.enable};
  endfunction

  // A build without the RS-FEC hardware holds FEC_CTRL at zero.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fec_q <= '0;
    end else if (FEC && wr_en && (wr_word == W_FEC_CTRL)) begin
      fec_q.enable      <= wr_new[0];
      fec_q.bypass_corr <= wr_new[1];
      fec_q.bypass_ind  <= wr_new[2];
    end
  end

  assign fec_cfg = fec_q;

  // ==========================================================================
  // Event counters
  // ==========================================================================

  // Events are registered before they count, so an event in the cycle of a
  // read's address handshake is not in the value that read returns.
  logic [BANK_COUNTERS-1:0]            event_q;
  logic [BANK_COUNTERS-1:0][CNT_W-1:0] count;
  logic [BANK_COUNTERS-1:0]            event_in;

  assign event_in = {
    port_evt.fcs_err,
    port_evt.stamp_invalid,
    port_evt.perr,
    port_evt.resync,
    port_evt.trunc,
    port_evt.cancel,
    port_evt.drop,
    port_evt.frame_err,
    port_evt.frame,
    port_evt.port_fault,
    port_evt.gray_jump,
    port_evt.mismatch
  };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_q <= '0;
    end else begin
      event_q <= event_in;
    end
  end

  mtsu_count_bank #(
      .COUNTERS(BANK_COUNTERS)
  ) u_count (
      .clk  (clk),
      .rst_n(rst_n),
      .step (event_q),
      .count(count)
  );

  // A decoded word holds up to four error blocks, so BLK_ERR_CNT is a plain
  // accumulator, registered like the bank's events before it counts.
  logic [BLK_ERR_W-1:0] blk_err_q;
  logic [    CNT_W-1:0] blk_err_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blk_err_q       <= '0;
      blk_err_count_q <= '0;
    end else begin
      blk_err_q       <= port_evt.blk_err;
      blk_err_count_q <= blk_err_count_q + CNT_W'(blk_err_q);
    end
  end

  // ==========================================================================
  // RS-FEC counters
  // ==========================================================================

  // Symbol counts add up to seven per codeword, so they are plain
  // accumulators, registered like the other events before they count.
  logic                                         fec_corr_q;
  logic                                         fec_uncorr_q;
  logic                                         fec_align_loss_q;
  logic [            FEC_LANES-1:0][CERR_W-1:0] fec_sym_q;
  logic [FEC_CODEWORD_COUNTERS-1:0][ CNT_W-1:0] fec_count;
  logic [            FEC_LANES-1:0][ CNT_W-1:0] fec_sym_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fec_corr_q       <= 1'b0;
      fec_uncorr_q     <= 1'b0;
      fec_align_loss_q <= 1'b0;
      fec_sym_q        <= '0;
    end else begin
      fec_corr_q       <= FEC && port_evt.fec.done && port_evt.fec.corrected;
      fec_uncorr_q     <= FEC && port_evt.fec.done && port_evt.fec.uncorrectable;
      fec_align_loss_q <= FEC && port_evt.fec_align_loss;
      fec_sym_q        <= (FEC && port_evt.fec.done) ? port_evt.fec.sym : '0;
    end
  end

  mtsu_count_bank #(
      .COUNTERS(FEC_CODEWORD_COUNTERS)
  ) u_fec_count (
      .clk  (clk),
      .rst_n(rst_n),
      .step ({fec_uncorr_q, fec_corr_q}),
      .count(fec_count)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fec_sym_count_q <= '0;
    end else begin
      for (int x = 0; x < FEC_LANES; x++) begin
        fec_sym_count_q[x] <= fec_sym_count_q[x] + CNT_W'(fec_sym_q[x]);
      end
    end
  end

  // ==========================================================================
  // Interrupt sources
  // ==========================================================================

  always_comb begin
    irq_set[IRQ_FAULT]     = event_q[bank_index(C_FAULT)];
    irq_set[IRQ_DROP]      = event_q[bank_index(C_DROP)];
    irq_set[IRQ_PERR]      = event_q[bank_index(C_PERR)];
    irq_set[IRQ_GRAY]      = |event_q[C_GRAY+:LANES];
    irq_set[IRQ_RESYNC]    = event_q[bank_index(C_RESYNC)];
    irq_set[IRQ_FCS]       = event_q[bank_index(C_FCS_ERR)];
    irq_set[IRQ_UNCORR]    = fec_uncorr_q;
    irq_set[IRQ_FEC_ALIGN] = fec_align_loss_q;
  end

  // ==========================================================================
  // Read mux
  // ==========================================================================

  logic [    DATA_W-1:0]             rd_value;
  logic [SLOT_COUNT-1:0]             marker_lock;
  logic [     LANES-1:0][DATA_W-1:0] slot_lane;
  logic [LANE_SLOTS-1:0][DATA_W-1:0] hdr_err;
  logic [LANE_SLOTS-1:0][DATA_W-1:0] offset;
  logic [SKEW_SLOTS-1:0][DATA_W-1:0] skew;
  logic [ CNT_SLOTS-1:0][ CNT_W-1:0] count_rd;
  logic [ CNT_IDX_W-1:0]             rd_count_idx;

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      slot_lane[l] = '0;
      for (int s = 0; s < SLOTS; s++) begin
        marker_lock[l*SLOTS+s]       = port_stat.map[l].locked[s];
        slot_lane[l][s*PCS_W+:PCS_W] = port_stat.map[l].lane[s];
      end
    end
  end

  // Arrays read by an address field are padded to the field's range, so no
  // index passes their end.
  always_comb begin
    hdr_err  = '0;
    offset   = '0;
    skew     = '0;
    count_rd = '0;
    for (int i = 0; i < SLOT_COUNT; i++) begin
      hdr_err[i] = DATA_W'(port_stat.hdr_err[i/SLOTS][i%SLOTS]);
    end
    for (int k = 0; k < PCS_LANES; k++) begin
      offset[k] = port_stat.offset[k];
    end
    for (int j = 0; j < SKEW_WORDS; j++) begin
      skew[j] = port_stat.skew[j*4+:4];
    end
    for (int c = 0; c < COUNTERS; c++) begin
      count_rd[c] = (c == C_BLK_ERR) ? blk_err_count_q : count[bank_index(c)];
    end
  end

  always_comb begin
    if (in_range(rd_word, W_GRAY, LANES)) begin
      rd_count_idx = CNT_IDX_W'(C_GRAY) + CNT_IDX_W'(rd_word[1:0]);
    end else if (in_range(rd_word, W_EVENT, EVENTS)) begin
      rd_count_idx = CNT_IDX_W'(C_EVENT) + CNT_IDX_W'(rd_word[3:0]);
    end else begin
      rd_count_idx = CNT_IDX_W'(rd_word[4:0]);
    end
  end

  always_comb begin
    rd_value = '0;
    if (in_range(rd_word, W_SLOT_LANE, LANES)) begin
      rd_value = slot_lane[rd_word[1:0]];
    end else if (in_range(rd_word, W_SKEW, SKEW_WORDS)) begin
      rd_value = skew[rd_word[SKEW_IDX_W-1:0]];
    end else if (in_range(rd_word, W_OFFSET, PCS_LANES)) begin
      rd_value = offset[rd_word[LANE_IDX_W-1:0]];
    end else if (in_range(rd_word, W_HDR_ERR, SLOT_COUNT)) begin
      rd_value = hdr_err[rd_word[LANE_IDX_W-1:0]];
    end else if (FEC && in_range(rd_word, W_FEC_SYM, FEC_LANES)) begin
      rd_value = fec_sym_count_q[rd_word[1:0]];
    end else if (in_range(
            rd_word, W_MISMATCH, SLOT_COUNT
        ) || in_range(
            rd_word, W_GRAY, LANES
        ) || in_range(
            rd_word, W_EVENT, EVENTS
        )) begin
      rd_value = count_rd[rd_count_idx];
    end else begin
      case (rd_word)
        W_CTRL:        rd_value = DATA_W'(cfg_q.enable);
        W_MAX_LEN:     rd_value = DATA_W'(cfg_q.max_len);
        W_LATENCY:     rd_value = cfg_q.latency;
        W_ASYM:        rd_value = cfg_q.asym;
        W_FEC_CTRL:    rd_value = DATA_W'(fec_ctrl_bits(fec_q));
        W_FEC_STATUS: begin
          rd_value[0]   = port_stat.fec_mode;
          rd_value[4:1] = port_stat.fec_lock;
          for (int l = 0; l < LANES; l++) begin
            rd_value[5+2*l+:2] = port_stat.map[l].lane[0][1:0];
          end
          rd_value[13] = port_stat.fec_mode && port_stat.aligned;
          rd_value[14] = port_stat.interval_rounded;
        end
        W_FEC_CORR:    rd_value = fec_count[0];
        W_FEC_UNCORR:  rd_value = fec_count[1];
        W_STATUS: begin
          rd_value[0] = port_stat.aligned;
          rd_value[1] = port_stat.offsets_valid;
          rd_value[7:4] = port_stat.trk_acquired;
          rd_value[11:8] = port_stat.trk_degraded;
        end
        W_BLOCK_LOCK:  rd_value = DATA_W'(port_stat.blk_lock);
        W_MARKER_LOCK: rd_value = DATA_W'(marker_lock);
        default:       rd_value = '0;
      endcase
    end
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

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_hit_only_on_read :
  assert property (@(posedge clk) disable iff (!rst_n) rd_hit |-> $past(rd_en));
  a_cfg_stable :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(wr_en) |-> $stable(cfg_q));
  a_fcs_err_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
    port_evt.fcs_err |=> irq_set[IRQ_FCS] ##1 count[bank_index(
      C_FCS_ERR
  )] == $past(
      count[bank_index(C_FCS_ERR)]
  ) + 1'b1);
  a_blk_err_counted :
  assert property (@(posedge clk) disable iff (!rst_n) ##2 blk_err_count_q == $past(
      blk_err_count_q
  ) + CNT_W'($past(
      port_evt.blk_err, 2
  )));
  if (!FEC) begin : g_no_fec_check
    a_fec_ctrl_zero :
    assert property (@(posedge clk) disable iff (!rst_n) fec_q == '0);
  end
  a_uncorr_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
    FEC && port_evt.fec.done && port_evt.fec.uncorrectable |=> irq_set[IRQ_UNCORR]
    ##1 fec_count[1] == $past(
      fec_count[1]
  ) + 1'b1);
  a_fcs_irq_only_by_event :
  assert property (@(posedge clk) disable iff (!rst_n) irq_set[IRQ_FCS] |-> $past(
      port_evt.fcs_err
  ));
`endif

endmodule
