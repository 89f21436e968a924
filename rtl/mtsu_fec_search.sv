// ============================================================================
// mtsu_fec_search.sv : RS-FEC error search and error values
// ============================================================================

module mtsu_fec_search
  import mtsu_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic bypass_corr,

    input logic     key_valid,
    input fec_key_t key,

    output logic                res_valid,
    output fec_fix_t [RS_T-1:0] res_fix,
    output logic     [RS_T-1:0] res_fix_valid,
    output logic                res_uncorrectable
);

  localparam int STEP_POS = 27;
  localparam int STEPS = 20;
  localparam int STEP_W = $clog2(STEPS);
  localparam int POS_W = 10;
  localparam int DEG_W = $clog2(RS_T + 2);
  localparam int INV_LATENCY = 4;
  localparam int FEED_W = $clog2(RS_T + 1);

  // Position i is evaluated at alpha^(FIRST_EXP + i), the inverse of its
  // locator alpha^(527 - i).
  localparam int FIRST_EXP = GF_ORDER - (RS_N - 1);

  // multiplies by alpha^(scale k) for every term k, and by alpha^(g k) at
  // every place g of a step
  typedef gf_matrix_t [RS_T:0] term_rows_t;
  typedef term_rows_t [STEP_POS-1:0] place_rows_t;

  function automatic term_rows_t term_rows(input int scale);
    term_rows_t rows;
    for (int k = 0; k <= RS_T; k++) begin
      rows[k] = gf_const_matrix(unsigned'((scale * k) % GF_ORDER));
    end
    return rows;
  endfunction

  function automatic place_rows_t place_rows();
    place_rows_t rows;
    for (int g = 0; g < STEP_POS; g++) begin
      rows[g] = term_rows(g);
    end
    return rows;
  endfunction

  localparam term_rows_t LOAD_ROWS = term_rows(FIRST_EXP);
  localparam term_rows_t STEP_ROWS = term_rows(STEP_POS);
  localparam place_rows_t PLACE_ROWS = place_rows();

  // highest nonzero term of the locator, and whether there is one
  function automatic logic [DEG_W:0] locator_degree(input logic [RS_T:0][SYM_W-1:0] lambda);
    logic [DEG_W-1:0] degree;
    logic             zero;
    degree = '0;
    zero   = 1'b1;
    for (int k = 0; k <= RS_T; k++) begin
      if (lambda[k] != '0) begin
        degree = DEG_W'(k);
        zero   = 1'b0;
      end
    end
    return {zero, degree};
  endfunction

  // ==========================================================================
  // Key intake
  // ==========================================================================

  logic                         run_q;
  logic [STEP_W-1:0]            step_q;
  logic [ POS_W-1:0]            base_q;
  logic [    RS_T:0][SYM_W-1:0] lam_q;
  logic [  RS_T-1:0][SYM_W-1:0] omg_q;
  logic [ DEG_W-1:0]            deg_q;
  logic                         drop_q;
  logic                         zero_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q  <= 1'b0;
      step_q <= '0;
      base_q <= '0;
    end else if (clear) begin
      run_q  <= 1'b0;
      step_q <= '0;
      base_q <= '0;
    end else if (key_valid) begin
      run_q  <= 1'b1;
      step_q <= '0;
      base_q <= '0;
    end else if (run_q) begin
      run_q  <= (int'(step_q) != STEPS - 1);
      step_q <= step_q + 1'b1;
      base_q <= base_q + POS_W'(STEP_POS);
    end
  end

  // Chien registers, each term stepped by a constant power
  always_ff @(posedge clk) begin
    if (key_valid) begin
      logic [DEG_W:0] degree;
      degree = locator_degree(key.lambda);
      for (int k = 0; k <= RS_T; k++) begin
        lam_q[k] <= gf_apply(LOAD_ROWS[k], key.lambda[k]);
      end
      for (int k = 0; k < RS_T; k++) begin
        omg_q[k] <= gf_apply(LOAD_ROWS[k], key.omega[k]);
      end
      deg_q  <= degree[DEG_W-1:0];
      zero_q <= key.zero;
      drop_q <= key.fail || degree[DEG_W] || bypass_corr;
    end else if (run_q) begin
      for (int k = 0; k <= RS_T; k++) begin
        lam_q[k] <= gf_apply(STEP_ROWS[k], lam_q[k]);
      end
      for (int k = 0; k < RS_T; k++) begin
        omg_q[k] <= gf_apply(STEP_ROWS[k], omg_q[k]);
      end
    end
  end

  // ==========================================================================
  // Evaluation register
  // ==========================================================================

  logic                           eval_valid_q;
  logic                           eval_first_q;
  logic                           eval_last_q;
  logic [   DEG_W-1:0]            eval_deg_q;
  logic                           eval_drop_q;
  logic                           eval_zero_q;
  logic [   POS_W-1:0]            eval_base_q;
  logic [STEP_POS-1:0]            eval_hit_q;
  logic [STEP_POS-1:0][SYM_W-1:0] eval_odd_q;
  logic [STEP_POS-1:0][SYM_W-1:0] eval_omg_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eval_valid_q <= 1'b0;
      eval_first_q <= 1'b0;
      eval_last_q  <= 1'b0;
    end else if (clear) begin
      eval_valid_q <= 1'b0;
      eval_first_q <= 1'b0;
      eval_last_q  <= 1'b0;
    end else begin
      eval_valid_q <= run_q;
      eval_first_q <= run_q && (step_q == '0);
      eval_last_q  <= run_q && (int'(step_q) == STEPS - 1);
    end
  end

  // Place g of a step sums the terms times alpha^(g k), with the even and
  // odd terms of the locator apart. The sums are formed in the register
  // enable, so an idle search costs simulation nothing.
  always_ff @(posedge clk) begin
    if (run_q) begin
      eval_deg_q  <= deg_q;
      eval_drop_q <= drop_q;
      eval_zero_q <= zero_q;
      eval_base_q <= base_q;
      for (int g = 0; g < STEP_POS; g++) begin
        logic [SYM_W-1:0] even_sum;
        logic [SYM_W-1:0] odd_sum;
        logic [SYM_W-1:0] omg_sum;
        even_sum = '0;
        odd_sum  = '0;
        omg_sum  = '0;
        for (int k = 0; k <= RS_T; k++) begin
          if (k % 2 == 0) begin
            even_sum ^= gf_apply(PLACE_ROWS[g][k], lam_q[k]);
          end else begin
            odd_sum ^= gf_apply(PLACE_ROWS[g][k], lam_q[k]);
          end
        end
        for (int k = 0; k < RS_T; k++) begin
          omg_sum ^= gf_apply(PLACE_ROWS[g][k], omg_q[k]);
        end
        eval_hit_q[g] <= (even_sum == odd_sum) && (int'(base_q) + g < RS_N);
        eval_odd_q[g] <= odd_sum;
        eval_omg_q[g] <= omg_sum;
      end
    end
  end

  // ==========================================================================
  // Group lists
  // ==========================================================================

  // Counts are thermometer codes saturating at eight. Each group of nine
  // positions is packed into its own list first, so no chain runs over the
  // whole step.
  localparam int COUNT_W = RS_T + 1;
  localparam int GROUPS = 3;
  localparam int GROUP_POS = STEP_POS / GROUPS;

  function automatic logic [COUNT_W-1:0] count_add(input logic [COUNT_W-1:0] a,
                                                   input logic [COUNT_W-1:0] b);
    logic [COUNT_W-1:0] sum;
    for (int m = 0; m < COUNT_W; m++) begin
      sum[m] = a[m] || b[m];
      for (int i = 1; i <= m; i++) begin
        sum[m] |= a[i-1] && b[m-i];
      end
    end
    return sum;
  endfunction

  logic                                      group_valid_q;
  logic                                      group_first_q;
  logic                                      group_last_q;
  logic [ DEG_W-1:0]                         group_deg_q;
  logic                                      group_drop_q;
  logic                                      group_zero_q;
  logic [  GROUPS:0][COUNT_W-1:0]            group_ahead_q;
  logic [GROUPS-1:0][   RS_T-1:0]            group_used_q;
  logic [GROUPS-1:0][   RS_T-1:0][POS_W-1:0] group_pos_q;
  logic [GROUPS-1:0][   RS_T-1:0][SYM_W-1:0] group_odd_q;
  logic [GROUPS-1:0][   RS_T-1:0][SYM_W-1:0] group_omg_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_valid_q <= 1'b0;
      group_first_q <= 1'b0;
      group_last_q  <= 1'b0;
    end else if (clear) begin
      group_valid_q <= 1'b0;
      group_first_q <= 1'b0;
      group_last_q  <= 1'b0;
    end else begin
      group_valid_q <= eval_valid_q;
      group_first_q <= eval_first_q;
      group_last_q  <= eval_last_q;
    end
  end

  // Hit i of group b goes to local slot m when m hits lie ahead of it in
  // the group. The lists are formed in the register enable, so an idle
  // search costs simulation nothing.
  always_ff @(posedge clk) begin
    if (eval_valid_q) begin
      logic [COUNT_W-1:0] ahead;
      group_deg_q  <= eval_deg_q;
      group_drop_q <= eval_drop_q;
      group_zero_q <= eval_zero_q;
      ahead = '0;
      for (int b = 0; b < GROUPS; b++) begin
        logic [COUNT_W-1:0]            seen;
        logic [   RS_T-1:0][POS_W-1:0] pos;
        logic [   RS_T-1:0][SYM_W-1:0] odd;
        logic [   RS_T-1:0][SYM_W-1:0] omg;
        seen = '0;
        pos  = '0;
        odd  = '0;
        omg  = '0;
        for (int i = 0; i < GROUP_POS; i++) begin
          for (int m = 0; m < RS_T; m++) begin
            logic sel;
            sel = eval_hit_q[b*GROUP_POS+i] && (m == 0 ? !seen[0] : (seen[m-1] && !seen[m]));
            pos[m] |= {POS_W{sel}} & (eval_base_q + POS_W'(b * GROUP_POS + i));
            odd[m] |= {SYM_W{sel}} & eval_odd_q[b*GROUP_POS+i];
            omg[m] |= {SYM_W{sel}} & eval_omg_q[b*GROUP_POS+i];
          end
          if (eval_hit_q[b*GROUP_POS+i]) begin
            seen = {seen[COUNT_W-2:0], 1'b1};
          end
        end
        group_ahead_q[b] <= ahead;
        group_used_q[b]  <= seen[RS_T-1:0];
        group_pos_q[b]   <= pos;
        group_odd_q[b]   <= odd;
        group_omg_q[b]   <= omg;
        ahead = count_add(ahead, seen);
      end
      group_ahead_q[GROUPS] <= ahead;
    end
  end

  // ==========================================================================
  // Root list
  // ==========================================================================

  logic [COUNT_W-1:0]                       count_q;
  logic [   RS_T-1:0][ POS_W-1:0]           slot_pos_q;
  logic [   RS_T-1:0][ SYM_W-1:0]           slot_odd_q;
  logic [   RS_T-1:0][ SYM_W-1:0]           slot_omg_q;
  logic [COUNT_W-1:0]                       count_d;
  logic [ GROUPS-1:0][  RS_T-1:0]           group_start;
  logic [   RS_T-1:0][GROUPS-1:0][RS_T-1:0] slot_sel;
  logic [   RS_T-1:0]                       slot_load;

  // first slot of each group, one-hot
  always_comb begin
    logic [COUNT_W-1:0] seen;
    logic [COUNT_W-1:0] start;

    seen = group_first_q ? '0 : count_q;
    for (int b = 0; b < GROUPS; b++) begin
      start = count_add(seen, group_ahead_q[b]);
      for (int m = 0; m < RS_T; m++) begin
        group_start[b][m] = (m == 0) ? !start[0] : (start[m-1] && !start[m]);
      end
    end
    count_d = count_add(seen, group_ahead_q[GROUPS]);
  end

  // entry j of a group lands in slot start + j
  always_comb begin
    for (int m = 0; m < RS_T; m++) begin
      slot_sel[m] = '0;
      for (int b = 0; b < GROUPS; b++) begin
        for (int j = 0; j <= m; j++) begin
          slot_sel[m][b][j] = group_start[b][m-j] && group_used_q[b][j];
        end
      end
      slot_load[m] = (slot_sel[m] != '0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (clear) begin
      count_q <= '0;
    end else if (group_valid_q) begin
      count_q <= count_d;
    end
  end

  always_ff @(posedge clk) begin
    for (int m = 0; m < RS_T; m++) begin
      if (group_valid_q && slot_load[m]) begin
        logic [POS_W-1:0] pos;
        logic [SYM_W-1:0] odd;
        logic [SYM_W-1:0] omg;
        pos = '0;
        odd = '0;
        omg = '0;
        for (int b = 0; b < GROUPS; b++) begin
          for (int j = 0; j <= m; j++) begin
            pos |= {POS_W{slot_sel[m][b][j]}} & group_pos_q[b][j];
            odd |= {SYM_W{slot_sel[m][b][j]}} & group_odd_q[b][j];
            omg |= {SYM_W{slot_sel[m][b][j]}} & group_omg_q[b][j];
          end
        end
        slot_pos_q[m] <= pos;
        slot_odd_q[m] <= odd;
        slot_omg_q[m] <= omg;
      end
    end
  end

  // ==========================================================================
  // Verdict
  // ==========================================================================

  // The key fields travel with the pipeline, because the next key may load
  // in the cycle of this codeword's last step.
  logic               list_valid_q;
  logic               list_fix_q;
  logic               list_unc_q;
  logic [   RS_T-1:0] list_used_q;
  logic [COUNT_W-1:0] deg_code;

  always_comb begin
    deg_code = '0;
    for (int m = 0; m < COUNT_W; m++) begin
      deg_code[m] = (int'(group_deg_q) > m);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_valid_q <= 1'b0;
      list_fix_q   <= 1'b0;
      list_unc_q   <= 1'b0;
      list_used_q  <= '0;
    end else if (clear) begin
      list_valid_q <= 1'b0;
      list_fix_q   <= 1'b0;
      list_unc_q   <= 1'b0;
      list_used_q  <= '0;
    end else begin
      list_valid_q <= group_last_q;
      if (group_last_q) begin
        list_unc_q  <= !group_zero_q && (group_drop_q || count_d != deg_code);
        list_fix_q  <= !group_zero_q && !group_drop_q && count_d == deg_code;
        list_used_q <= count_d[RS_T-1:0];
      end
    end
  end

  // ==========================================================================
  // Error values
  // ==========================================================================

  // A finished list is copied out, so the root list is free for the next
  // codeword, and its entries are divided one per cycle.
  logic                         div_run_q;
  logic [FEED_W-1:0]            feed_q;
  logic [  RS_T-1:0][POS_W-1:0] div_pos_q;
  logic [  RS_T-1:0][SYM_W-1:0] div_odd_q;
  logic [  RS_T-1:0][SYM_W-1:0] div_omg_q;
  logic [  RS_T-1:0]            div_used_q;
  logic                         div_fix_q;
  logic                         div_unc_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      div_run_q  <= 1'b0;
      feed_q     <= '0;
      div_used_q <= '0;
      div_fix_q  <= 1'b0;
      div_unc_q  <= 1'b0;
    end else if (clear) begin
      div_run_q  <= 1'b0;
      feed_q     <= '0;
      div_used_q <= '0;
      div_fix_q  <= 1'b0;
      div_unc_q  <= 1'b0;
    end else if (list_valid_q) begin
      div_run_q  <= 1'b1;
      feed_q     <= '0;
      div_used_q <= list_used_q;
      div_fix_q  <= list_fix_q;
      div_unc_q  <= list_unc_q;
    end else if (div_run_q) begin
      div_run_q <= (int'(feed_q) != RS_T - 1);
      feed_q    <= feed_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (list_valid_q) begin
      div_pos_q <= slot_pos_q;
      div_odd_q <= slot_odd_q;
      div_omg_q <= slot_omg_q;
    end
  end

  // divider pipeline, the numerator and index alongside the inverse
  logic [      SYM_W-1:0]             inv_in;
  logic                               inv_valid;
  logic [      SYM_W-1:0]             inv_out;
  logic [INV_LATENCY-1:0]             pipe_valid_q;
  logic [INV_LATENCY-1:0]             pipe_last_q;
  logic [INV_LATENCY-1:0][FEED_W-1:0] pipe_index_q;
  logic [INV_LATENCY-1:0][ SYM_W-1:0] pipe_num_q;

  always_comb begin
    logic [RS_T:0][SYM_W-1:0] odd_pad;
    odd_pad = {{SYM_W{1'b0}}, div_odd_q};
    inv_in  = odd_pad[feed_q];
  end

  mtsu_fec_inverse u_inverse (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (div_run_q),
      .in_value (inv_in),
      .out_valid(inv_valid),
      .out_value(inv_out)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_valid_q <= '0;
      pipe_last_q  <= '0;
    end else if (clear) begin
      pipe_valid_q <= '0;
      pipe_last_q  <= '0;
    end else begin
      pipe_valid_q <= {pipe_valid_q[INV_LATENCY-2:0], div_run_q};
      pipe_last_q  <= {pipe_last_q[INV_LATENCY-2:0], div_run_q && int'(feed_q) == RS_T - 1};
    end
  end

  always_ff @(posedge clk) begin
    logic [RS_T:0][SYM_W-1:0] omg_pad;
    omg_pad = {{SYM_W{1'b0}}, div_omg_q};
    pipe_index_q[0] <= feed_q;
    pipe_num_q[0]   <= omg_pad[feed_q];
    for (int s = 1; s < INV_LATENCY; s++) begin
      pipe_index_q[s] <= pipe_index_q[s-1];
      pipe_num_q[s]   <= pipe_num_q[s-1];
    end
  end

  // ==========================================================================
  // Result
  // ==========================================================================

  logic [RS_T-1:0][SYM_W-1:0] value_q;
  logic                       res_valid_q;

  always_ff @(posedge clk) begin
    if (pipe_valid_q[INV_LATENCY-1]) begin
      for (int m = 0; m < RS_T; m++) begin
        if (int'(pipe_index_q[INV_LATENCY-1]) == m) begin
          value_q[m] <= gf_mul(pipe_num_q[INV_LATENCY-1], inv_out);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_valid_q <= 1'b0;
    end else if (clear) begin
      res_valid_q <= 1'b0;
    end else begin
      res_valid_q <= pipe_valid_q[INV_LATENCY-1] && pipe_last_q[INV_LATENCY-1];
    end
  end

  always_comb begin
    for (int m = 0; m < RS_T; m++) begin
      res_fix[m].pos   = div_pos_q[m];
      res_fix[m].value = value_q[m];
    end
  end

  assign res_valid         = res_valid_q;
  assign res_fix_valid     = div_fix_q ? div_used_q : '0;
  assign res_uncorrectable = div_unc_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // a new key only once the previous search has reached its last step
  a_key_spacing :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
    key_valid && run_q |-> int'(step_q) == STEPS - 1);
  // the error values of one codeword end seen the next list is ready
  a_div_spacing :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
    list_valid_q |-> !div_run_q && pipe_valid_q == '0);
  a_count_code :
  assert property (@(posedge clk) disable iff (!rst_n) (count_q & (count_q + 1'b1)) == '0);
  a_fix_count :
  assert property (@(posedge clk) disable iff (!rst_n) res_valid |-> $countones(
      res_fix_valid
  ) <= RS_T);
  a_fix_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n)
    res_valid && res_uncorrectable |-> res_fix_valid == '0);
  a_divider_aligned :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
    inv_valid == pipe_valid_q[INV_LATENCY-1]);

  // fixes fill the list from its start, at positions of the codeword
  a_fix_packed :
  assert property (@(posedge clk) disable iff (!rst_n)
    res_valid |-> (res_fix_valid & (res_fix_valid + 1'b1)) == '0);

  // group counts grow along the step, and one entry at most fills a slot
  for (genvar b = 0; b < GROUPS; b++) begin : g_group_check
    a_group_order :
    assert property (@(posedge clk) disable iff (!rst_n || clear)
      group_valid_q |-> (group_ahead_q[b] & ~group_ahead_q[b+1]) == '0 &&
        (group_ahead_q[b+1] & (group_ahead_q[b+1] + 1'b1)) == '0);
  end

  for (genvar m = 0; m < RS_T; m++) begin : g_slot_check
    a_slot_exclusive :
    assert property (@(posedge clk) disable iff (!rst_n || clear) group_valid_q |-> $onehot0(
        slot_sel[m]
    ));
  end

  for (genvar m = 0; m < RS_T; m++) begin : g_fix_check
    a_fix_range :
    assert property (@(posedge clk) disable iff (!rst_n)
      res_valid && res_fix_valid[m] |-> int'(res_fix[m].pos) < RS_N);
  end
`endif

endmodule
