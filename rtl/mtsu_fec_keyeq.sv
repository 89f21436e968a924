// ============================================================================
// mtsu_fec_keyeq.sv : inversionless Berlekamp-Massey key equation solver
// ============================================================================

module mtsu_fec_keyeq
  import mtsu_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,

    input logic      syn_valid,
    input fec_synd_t syn,

    output logic     key_valid,
    output fec_key_t key
);

  localparam int CELLS = 3 * RS_T + 1;
  localparam int ITERS = RS_PARITY;
  localparam int ITER_W = $clog2(ITERS);
  localparam int K_W = $clog2(ITERS + 1) + 1;

  typedef logic [CELLS-1:0][SYM_W-1:0] cells_t;

  // ==========================================================================
  // Iteration
  // ==========================================================================

  logic                     run_q;
  logic        [ITER_W-1:0] iter_q;
  logic                     done_q;
  cells_t                   delta_q;
  cells_t                   theta_q;
  logic        [ SYM_W-1:0] gamma_q;
  logic signed [   K_W-1:0] k_q;

  cells_t                   delta_init;
  logic                     swap;

  always_comb begin
    delta_init                = '0;
    delta_init[RS_PARITY-1:0] = syn.s;
    delta_init[CELLS-1]       = SYM_W'(1);
  end

  assign swap = delta_q[0] != '0 && !k_q[K_W-1];

  // The iterations run in the cycles c + 1 to c + 14 of a load in cycle c,
  // and done_q is set in cycle c + 15.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q  <= 1'b0;
      iter_q <= '0;
      done_q <= 1'b0;
    end else begin
      done_q <= run_q && iter_q == ITER_W'(ITERS - 1) && !clear;
      if (clear) begin
        run_q <= 1'b0;
      end else if (syn_valid) begin
        run_q  <= 1'b1;
        iter_q <= '0;
      end else if (run_q) begin
        run_q  <= iter_q != ITER_W'(ITERS - 1);
        iter_q <= iter_q + 1'b1;
      end
    end
  end

  // The cell updates are formed in the register enable, so an idle array
  // costs simulation nothing. -k - 1 is the complement of k.
  always_ff @(posedge clk) begin
    if (syn_valid) begin
      delta_q <= delta_init;
      theta_q <= delta_init;
      gamma_q <= SYM_W'(1);
      k_q     <= '0;
    end else if (run_q) begin
      for (int i = 0; i < CELLS; i++) begin
        if (i < CELLS - 1) begin
          delta_q[i] <= gf_mul(delta_q[0], theta_q[i]) ^ gf_mul(gamma_q, delta_q[i+1]);
          theta_q[i] <= swap ? delta_q[i+1] : theta_q[i];
        end else begin
          delta_q[i] <= gf_mul(delta_q[0], theta_q[i]);
          theta_q[i] <= swap ? '0 : theta_q[i];
        end
      end
      gamma_q <= swap ? delta_q[0] : gamma_q;
      k_q     <= swap ? ~k_q : k_q + 1'b1;
    end
  end

  // ==========================================================================
  // Evaluator and output
  // ==========================================================================

  logic [RS_T-1:0][SYM_W-1:0] synd_q;
  logic                       zero_q;
  logic [  RS_T:0][SYM_W-1:0] lambda;

  always_ff @(posedge clk) begin
    if (syn_valid) begin
      synd_q <= syn.s[RS_T-1:0];
      zero_q <= syn.zero;
    end
  end

  assign lambda = delta_q[2*RS_T:RS_T];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      key_valid <= 1'b0;
    end else begin
      key_valid <= done_q && !clear;
    end
  end

  always_ff @(posedge clk) begin
    if (done_q) begin
      for (int i = 0; i < RS_T; i++) begin
        logic [SYM_W-1:0] omega;
        omega = '0;
        for (int j = 0; j <= i; j++) begin
          omega ^= gf_mul(synd_q[i-j], lambda[j]);
        end
        key.omega[i] <= omega;
      end
      key.lambda <= lambda;
      key.zero   <= zero_q;
      key.fail   <= k_q[K_W-1];
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  localparam int LATENCY = ITERS + 2;

  // syndromes in flight, one bit per cycle of latency
  logic [LATENCY-1:0] owed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_q <= '0;
    end else begin
      owed_q <= clear ? '0 : {owed_q[LATENCY-2:0], syn_valid};
    end
  end

  a_inputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({syn_valid, clear}));
  a_syn_known :
  assert property (@(posedge clk) disable iff (!rst_n) syn_valid |-> !$isunknown(syn));
  // the array holds one codeword, whose iterations end before the next arrives
  a_capacity :
  assert property (@(posedge clk) disable iff (!rst_n) syn_valid |-> !run_q);
  a_zero_syn :
  assert property (@(posedge clk) disable iff (!rst_n) syn_valid |-> syn.zero == (syn.s == '0));
  // one output per codeword, in order, at a fixed latency
  a_out_latency :
  assert property (@(posedge clk) disable iff (!rst_n) key_valid == owed_q[LATENCY-1]);
  a_out_known :
  assert property (@(posedge clk) disable iff (!rst_n) key_valid |-> !$isunknown(key));
  // a clean codeword gives a constant locator and a zero evaluator
  a_clean :
  assert property (@(posedge clk) disable iff (!rst_n)
    key_valid && key.zero |->
      key.lambda[0] != '0 && key.lambda[RS_T:1] == '0 && key.omega == '0 && !key.fail);
  // the locator's constant term is a product of gammas
  a_lambda_scale :
  assert property (@(posedge clk) disable iff (!rst_n)
    key_valid && !key.fail |-> key.lambda[0] != '0);
`endif

endmodule
