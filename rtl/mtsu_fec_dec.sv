// ============================================================================
// mtsu_fec_dec.sv : RS(528,514) decoder of one port
// ============================================================================

module mtsu_fec_dec
  import mtsu_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic     clear,
    input fec_cfg_t fec_cfg,

    input logic     row_valid,
    input fec_row_t row,

    output logic      out_valid,
    input  logic      out_ready,
    output fec_word_t out,

    output logic     mrk_valid,
    output fec_mrk_t mrk,

    output fec_evt_t evt,
    output logic     restart,
    output logic     perr
);

  localparam int COUNT_RUN_W = 2;
  localparam int RUN_RESTART = 3;

  // ==========================================================================
  // Syndromes and key equation
  // ==========================================================================

  logic                        rg_valid;
  logic                        rg_first;
  logic                        rg_last;
  logic                        rg_wide;
  logic      [ 9:0]            rg_base;
  logic      [27:0][SYM_W-1:0] rg_sym;
  logic                        syn_valid;
  fec_synd_t                   syn;
  logic                        key_valid;
  fec_key_t                    key;

  mtsu_fec_regroup u_regroup (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (row_valid),
      .in_row   (row),
      .out_valid(rg_valid),
      .out_first(rg_first),
      .out_last (rg_last),
      .out_wide (rg_wide),
      .out_base (rg_base),
      .out_sym  (rg_sym)
  );

  mtsu_fec_syndrome u_syndrome (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (rg_valid),
      .in_first (rg_first),
      .in_last  (rg_last),
      .in_wide  (rg_wide),
      .in_sym   (rg_sym),
      .syn_valid(syn_valid),
      .syn      (syn)
  );

  mtsu_fec_keyeq u_keyeq (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .syn_valid(syn_valid),
      .syn      (syn),
      .key_valid(key_valid),
      .key      (key)
  );

  // ==========================================================================
  // Search and error values
  // ==========================================================================

  logic                res_valid;
  fec_fix_t [RS_T-1:0] res_fix;
  logic     [RS_T-1:0] res_fix_valid;
  logic                res_uncorrectable;

  mtsu_fec_search u_search (
      .clk              (clk),
      .rst_n            (rst_n),
      .clear            (clear),
      .bypass_corr      (fec_cfg.bypass_corr),
      .key_valid        (key_valid),
      .key              (key),
      .res_valid        (res_valid),
      .res_fix          (res_fix),
      .res_fix_valid    (res_fix_valid),
      .res_uncorrectable(res_uncorrectable)
  );

  // ==========================================================================
  // Buffer, correction and blocks
  // ==========================================================================

  mtsu_fec_buffer u_buffer (
      .clk              (clk),
      .rst_n            (rst_n),
      .clear            (clear),
      .bypass_ind       (fec_cfg.bypass_ind),
      .row_valid        (row_valid),
      .row              (row),
      .res_valid        (res_valid),
      .res_fix          (res_fix),
      .res_fix_valid    (res_fix_valid),
      .res_uncorrectable(res_uncorrectable),
      .out_valid        (out_valid),
      .out_ready        (out_ready),
      .out              (out),
      .mrk_valid        (mrk_valid),
      .mrk              (mrk),
      .perr             (perr)
  );

  // ==========================================================================
  // Results and restart
  // ==========================================================================

  // The run of uncorrectable codewords starts again after a restart, and
  // also on clear, because the port restarts its lanes then.
  fec_evt_t                   evt_q;
  logic     [COUNT_RUN_W-1:0] run_q;
  logic                       restart_q;
  logic                       run_end;

  assign run_end = res_valid && res_uncorrectable && int'(run_q) == RUN_RESTART - 1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_q     <= '0;
      run_q     <= '0;
      restart_q <= 1'b0;
    end else if (clear) begin
      evt_q     <= '0;
      run_q     <= '0;
      restart_q <= 1'b0;
    end else begin
      evt_q.done          <= res_valid;
      evt_q.corrected     <= res_valid && res_fix_valid != '0;
      evt_q.uncorrectable <= res_valid && res_uncorrectable;
      for (int x = 0; x < FEC_LANES; x++) begin
        logic [CERR_W-1:0] lane_count;
        lane_count = '0;
        if (res_valid) begin
          for (int f = 0; f < RS_T; f++) begin
            lane_count += CERR_W'(res_fix_valid[f] && int'(res_fix[f].pos[LANE_W-1:0]) == x);
          end
        end
        evt_q.sym[x] <= lane_count;
      end

      if (res_valid) begin
        if (!res_uncorrectable || run_end) begin
          run_q <= '0;
        end else begin
          run_q <= run_q + 1'b1;
        end
      end
      restart_q <= run_end && !fec_cfg.bypass_ind;
    end
  end

  assign evt     = evt_q;
  assign restart = restart_q;

  // the mode bit acts on the port, and the base is implied by the row
  logic unused_bits;
  assign unused_bits = ^{fec_cfg.enable, rg_base};

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // codewords taken whole and still owed a result
  int owed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_q <= 0;
    end else if (clear) begin
      owed_q <= 0;
    end else begin
      owed_q <= owed_q + int'(row_valid && int'(row.row) == CW_ROWS - 1) - int'(evt.done);
    end
  end

  a_one_done :
  assert property (@(posedge clk) disable iff (!rst_n || clear) evt.done |-> owed_q > 0);
  a_evt_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(evt.corrected && evt.uncorrectable));
  a_evt_done :
  assert property (@(posedge clk) disable iff (!rst_n)
    (evt.corrected || evt.uncorrectable) |-> evt.done);
  a_restart_run :
  assert property (@(posedge clk) disable iff (!rst_n) restart |-> evt.uncorrectable);
  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
    out_valid && !out_ready |=> out_valid && $stable(
      out
  ));
  a_mrk_with_am :
  assert property (@(posedge clk) disable iff (!rst_n) mrk_valid == (out_valid && out.am));
`endif

endmodule
