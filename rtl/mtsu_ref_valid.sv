// ============================================================================
// mtsu_ref_valid.sv : PPS candidate, anchor and early-run validation
// ============================================================================

module mtsu_ref_valid
  import mtsu_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input ref_cfg_t            cfg,
    input logic     [NS_W-1:0] period,
    input logic                cal_busy,

    // edge timeline, two cycles behind the time base
    input logic                      edge_valid,
    input logic                      level,
    input logic [TB_W-TB_FRAC_W-1:0] tb_late_ns,
    input logic [TB_W-TB_FRAC_W-1:0] tb_ns,

    output logic            open,
    input  logic            capture_valid,
    input  logic [TB_W-1:0] capture,

    output logic            accept,
    output logic            accept_reanchor,
    output logic [TB_W-1:0] accept_capture,

    output logic             anchored,
    output logic [RUN_W-1:0] run,
    output logic             missing,
    output logic             early,
    output logic             glitch
);

  // ==========================================================================
  // Formats
  // ==========================================================================

  localparam int NS_INT_W = TB_W - TB_FRAC_W;
  localparam int AMOUNT_W = 33;
  // The high segment adds only the top bits of the period and a carry, so
  // the split lies below the middle of the 48 nanosecond bits.
  localparam int SEG_W = 20;
  localparam int ADD_HI_W = TB_W - TB_FRAC_W - SEG_W;

  // The guard covers the capture and decision datapaths, so a shorter
  // setting is raised to this value.
  localparam logic [31:0] GUARD_MIN = 32'd64;

  // Missing is declared this much after X + PPS_WINDOW, so that any pulse
  // whose captured instant lies inside the window has opened its candidate.
  localparam int MISS_MARGIN = 33;

  localparam logic [RUN_W-1:0] REANCHOR_MIN = RUN_W'(2);

  typedef enum logic [3:0] {
    V_IDLE   = 4'b0001,
    V_CMP    = 4'b0010,
    V_ADD_LO = 4'b0100,
    V_ADD_HI = 4'b1000
  } v_state_e;

  // ==========================================================================
  // Deadlines
  // ==========================================================================

  v_state_e                state_q;
  logic                    cal_busy_q;
  logic                    active;
  logic                    cand_q;
  logic                    glitch_q;
  logic     [NS_INT_W-1:0] cand_base_q;
  logic     [        31:0] guard_q;
  logic                    guard_passed;
  logic                    width_passed;
  logic                    miss_passed;
  logic                    x_load;
  logic     [    TB_W-1:0] x_q;
  logic     [    TB_W-1:0] y_q;

  // One cycle more after a calibration, in which the anchor is dropped.
  assign active = cfg.pps_en && !cal_busy && !cal_busy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      guard_q <= GUARD_MIN;
    end else begin
      guard_q <= (cfg.guard < GUARD_MIN) ? GUARD_MIN : cfg.guard;
    end
  end

  mtsu_ref_deadline #(
      .AMOUNT_W(AMOUNT_W)
  ) u_guard (
      .clk   (clk),
      .rst_n (rst_n),
      .load  (open),
      .base  (cand_base_q),
      .amount({1'b0, guard_q}),
      .now   (tb_ns),
      .passed(guard_passed)
  );

  mtsu_ref_deadline #(
      .AMOUNT_W(AMOUNT_W)
  ) u_width (
      .clk   (clk),
      .rst_n (rst_n),
      .load  (open),
      .base  (cand_base_q),
      .amount({1'b0, cfg.min_width}),
      .now   (tb_ns),
      .passed(width_passed)
  );

  mtsu_ref_deadline #(
      .AMOUNT_W(AMOUNT_W),
      .EXTRA   (MISS_MARGIN)
  ) u_miss (
      .clk   (clk),
      .rst_n (rst_n),
      .load  (x_load),
      .base  (x_q[TB_W-1:TB_FRAC_W]),
      .amount({1'b0, cfg.window}),
      .now   (tb_ns),
      .passed(miss_passed)
  );

  // ==========================================================================
  // Candidate
  // ==========================================================================

  // A rising edge opens a candidate unless it falls within the guard time of
  // the open one, which it marks as a glitch. The candidate is decided when
  // its guard time has passed.
  logic            decide;
  logic            dec_pend_q;
  logic [TB_W-1:0] dec_capture_q;
  logic            glitch_evt_q;

  assign open   = active && edge_valid && (!cand_q || guard_passed);
  assign decide = active && cand_q && guard_passed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_q        <= 1'b0;
      glitch_q      <= 1'b0;
      cand_base_q   <= '0;
      dec_pend_q    <= 1'b0;
      dec_capture_q <= '0;
      glitch_evt_q  <= 1'b0;
    end else begin
      glitch_evt_q <= 1'b0;

      if (!active) begin
        cand_q     <= 1'b0;
        dec_pend_q <= 1'b0;
      end else begin
        if (decide) begin
          cand_q <= 1'b0;
          if (glitch_q) begin
            glitch_evt_q <= 1'b1;
          end else if (capture_valid) begin
            dec_pend_q    <= 1'b1;
            dec_capture_q <= capture;
          end
        end else if (cand_q) begin
          if (edge_valid || (!level && !width_passed)) begin
            glitch_q <= 1'b1;
          end
        end

        if (open) begin
          cand_q      <= 1'b1;
          glitch_q    <= 1'b0;
          cand_base_q <= tb_late_ns;
        end

        if (state_q == V_IDLE && dec_pend_q) begin
          dec_pend_q <= 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // Anchor and runs
  // ==========================================================================

  logic             anchored_q;
  logic [RUN_W-1:0] run_q;
  logic [RUN_W-1:0] run_next;
  logic [RUN_W-1:0] reanchor_k;
  logic             win_start;
  logic             win_done;
  logic             in_x;
  logic             in_y;
  logic             to_x_q;
  logic [ TB_W-1:0] add_src_q;
  logic [  SEG_W:0] add_lo_q;
  logic [ TB_W-1:0] add_sum;
  logic             accept_q;
  logic             reanchor_q;
  logic             missing_q;
  logic             early_q;
  logic             miss_now;

  assign reanchor_k = (cfg.reanchor < REANCHOR_MIN) ? REANCHOR_MIN : cfg.reanchor;
  assign run_next = (run_q != '0 && in_y) ? run_q + 1'b1 : RUN_W'(1);
  assign win_start = active && (state_q == V_IDLE) && dec_pend_q;
  assign miss_now   = active && (state_q == V_IDLE) && !dec_pend_q && anchored_q && !cand_q
                      && !open && miss_passed;
  assign x_load = (state_q == V_ADD_HI) && to_x_q;

  // anchor or expectation plus one period, whole nanoseconds at bit 16
  assign add_sum = {
    add_src_q[TB_W-1:TB_FRAC_W+SEG_W] + ADD_HI_W'(period[NS_W-1:SEG_W]) + ADD_HI_W'(add_lo_q[SEG_W]),
    add_lo_q[SEG_W-1:0],
    add_src_q[TB_FRAC_W-1:0]
  };

  mtsu_ref_window u_win_x (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (win_start),
      .value     (dec_capture_q),
      .center    (x_q),
      .half_width(cfg.window),
      .done      (win_done),
      .hit       (in_x)
  );

  logic unused_win_y_done;

  mtsu_ref_window u_win_y (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (win_start),
      .value     (dec_capture_q),
      .center    (y_q),
      .half_width(cfg.window),
      .done      (unused_win_y_done),
      .hit       (in_y)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q    <= V_IDLE;
      anchored_q <= 1'b0;
      run_q      <= '0;
      cal_busy_q <= 1'b0;
      to_x_q     <= 1'b0;
      add_src_q  <= '0;
      add_lo_q   <= '0;
      x_q        <= '0;
      y_q        <= '0;
      accept_q   <= 1'b0;
      reanchor_q <= 1'b0;
      missing_q  <= 1'b0;
      early_q    <= 1'b0;
    end else begin
      cal_busy_q <= cal_busy;
      accept_q   <= 1'b0;
      reanchor_q <= 1'b0;
      missing_q  <= 1'b0;
      early_q    <= 1'b0;

      if (!active) begin
        state_q <= V_IDLE;
      end else begin
        unique case (state_q)
          V_IDLE: begin
            if (win_start) begin
              state_q <= V_CMP;
            end else if (miss_now) begin
              missing_q <= 1'b1;
              add_src_q <= x_q;
              to_x_q    <= 1'b1;
              state_q   <= V_ADD_LO;
            end
          end

          // The K-th candidate of a run is accepted and not counted early.
          V_CMP: begin
            if (win_done) begin
              add_src_q <= dec_capture_q;
              state_q   <= V_ADD_LO;
              if (!anchored_q || in_x) begin
                accept_q   <= 1'b1;
                anchored_q <= 1'b1;
                run_q      <= '0;
                to_x_q     <= 1'b1;
              end else if (run_next >= reanchor_k) begin
                accept_q   <= 1'b1;
                reanchor_q <= 1'b1;
                run_q      <= '0;
                to_x_q     <= 1'b1;
              end else begin
                early_q <= 1'b1;
                run_q   <= run_next;
                to_x_q  <= 1'b0;
              end
            end
          end

          V_ADD_LO: begin
            add_lo_q <= {1'b0, add_src_q[TB_FRAC_W+SEG_W-1:TB_FRAC_W]} + {1'b0, period[SEG_W-1:0]};
            state_q  <= V_ADD_HI;
          end

          V_ADD_HI: begin
            if (to_x_q) begin
              x_q <= add_sum;
            end else begin
              y_q <= add_sum;
            end
            state_q <= V_IDLE;
          end

          default: state_q <= V_IDLE;
        endcase
      end

      // PPS_EN clear, or the end of a calibration, drops the anchor and run
      if (!cfg.pps_en || (cal_busy_q && !cal_busy)) begin
        anchored_q <= 1'b0;
        run_q      <= '0;
      end
    end
  end

  assign accept          = accept_q;
  assign accept_reanchor = reanchor_q;
  assign accept_capture  = add_src_q;
  assign anchored        = anchored_q;
  assign run             = run_q;
  assign missing         = missing_q;
  assign early           = early_q;
  assign glitch          = glitch_evt_q;

  logic unused_cfg;
  assign unused_cfg = ^{cfg.cal_log2, cfg.mbx_en};

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_state_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot(state_q));

  // the guard floor covers the capture datapath
  a_capture_ready :
  assert property (@(posedge clk) disable iff (!rst_n) decide && !glitch_q |-> capture_valid);

  // and the decision datapath, so a decision never waits behind another
  a_one_pending :
  assert property (@(posedge clk) disable iff (!rst_n) decide && !glitch_q |-> !dec_pend_q);

  a_reanchor_accepts :
  assert property (@(posedge clk) disable iff (!rst_n) reanchor_q |-> accept_q);

  a_events_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({accept_q, early_q, missing_q}));
`endif

endmodule
