// ============================================================================
// mtsu_stamp_convert.sv : stamp conversion from time base to time of day
// ============================================================================

module mtsu_stamp_convert
  import mtsu_pkg::*;
#(
  parameter int PROD_W = TAG_W + UI_W - (UI_FRAC_W - TB_FRAC_W)
) (
  input logic      clk,
  input logic      rst_n,
  input logic      clear,
  input port_cfg_t port_cfg,
  input tod_t      tod,

  input logic                 in_valid,
  input logic                 in_poison,
  input logic    [ NUM_W-1:0] in_num,
  input status_e              in_status,
  input logic    [  TB_W-1:0] in_t_last,
  input logic    [PROD_W-1:0] in_prod,
  input logic                 in_neg,
  input logic    [ OFS_W-1:0] in_offset,
  input logic    [ OFS_W-1:0] in_position,

  output logic   stamp_valid,
  output stamp_t stamp,
  output logic   stamp_invalid,
  output logic   zstep_req
);

  localparam int NSF_W = NS_W + FRAC_W;
  localparam int R_W = NSF_W + 2;
  localparam int RANGE_B = NSF_W - 1;
  localparam logic [R_W-1:0] NS_WRAP = R_W'(NS_PER_SEC) << FRAC_W;

  typedef logic [TB_W-1:0] tb_t;

  function automatic tb_t csa_sum(input tb_t x, input tb_t y, input tb_t z);
    return x ^ y ^ z;
  endfunction

  function automatic tb_t csa_carry(input tb_t x, input tb_t y, input tb_t z);
    return ((x & y) | (x & z) | (y & z)) << 1;
  endfunction

  // ==========================================================================
  // Time-of-day triple
  // ==========================================================================

  tod_t tod_q;

  always_ff @(posedge clk) begin
    tod_q <= tod;
  end

  // ==========================================================================
  // Latency and asymmetry
  // ==========================================================================

  logic signed [  OFS_W-1:0] req_latency_q;
  logic signed [  OFS_W-1:0] req_asym_q;
  logic signed [  OFS_W-1:0] latency_q;
  logic signed [  OFS_W-1:0] asym_q;
  logic signed [  OFS_W-1:0] latency_use;
  logic signed [  OFS_W-1:0] asym_use;
  logic                      pending_q;
  logic                      zstep_q;
  logic        [EPOCH_W-1:0] epoch_seen_q;
  logic                      cfg_change;
  logic                      epoch_change;
  logic                      apply;

  assign cfg_change   = (port_cfg.latency != req_latency_q) || (port_cfg.asym != req_asym_q);
  assign epoch_change = (tod_q.epoch != epoch_seen_q);
  assign apply        = pending_q && epoch_change;
  assign latency_use  = apply ? req_latency_q : latency_q;
  assign asym_use     = apply ? req_asym_q : asym_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_latency_q <= '0;
      req_asym_q    <= '0;
      latency_q     <= '0;
      asym_q        <= '0;
      pending_q     <= 1'b0;
      zstep_q       <= 1'b0;
      epoch_seen_q  <= '0;
    end else begin
      epoch_seen_q <= tod_q.epoch;
      zstep_q      <= cfg_change;
      if (apply) begin
        latency_q <= req_latency_q;
        asym_q    <= req_asym_q;
      end
      if (cfg_change) begin
        req_latency_q <= port_cfg.latency;
        req_asym_q    <= port_cfg.asym;
        pending_q     <= 1'b1;
      end else if (apply) begin
        pending_q <= 1'b0;
      end
    end
  end

  assign zstep_req = zstep_q;

  // ==========================================================================
  // Stage 1: age E - stamp in carry-save form
  // ==========================================================================

  // E - t_last + n x ui + offset - position + latency + asymmetry, with the
  // increments of the three negated terms folded into one constant
  tb_t operand[8];
  tb_t level1_sum[2];
  tb_t level1_carry[2];
  tb_t level2_sum[2];
  tb_t level2_carry[2];
  tb_t level3_sum;
  tb_t level3_carry;
  tb_t level4_sum;
  tb_t level4_carry;

  always_comb begin
    operand[0] = tod_q.tb;
    operand[1] = ~in_t_last;
    operand[2] = in_neg ? ~tb_t'(in_prod) : tb_t'(in_prod);
    operand[3] = ~tb_t'(in_position);
    operand[4] = tb_t'($signed(in_offset));
    operand[5] = tb_t'(latency_use);
    operand[6] = tb_t'(asym_use);
    operand[7] = tb_t'(2) + tb_t'(in_neg);

    for (int g = 0; g < 2; g++) begin
      level1_sum[g]   = csa_sum(operand[3*g], operand[3*g+1], operand[3*g+2]);
      level1_carry[g] = csa_carry(operand[3*g], operand[3*g+1], operand[3*g+2]);
    end
    level2_sum[0]   = csa_sum(operand[6], operand[7], level1_sum[0]);
    level2_carry[0] = csa_carry(operand[6], operand[7], level1_sum[0]);
    level2_sum[1]   = csa_sum(level1_carry[0], level1_sum[1], level1_carry[1]);
    level2_carry[1] = csa_carry(level1_carry[0], level1_sum[1], level1_carry[1]);
    level3_sum      = csa_sum(level2_sum[0], level2_carry[0], level2_sum[1]);
    level3_carry    = csa_carry(level2_sum[0], level2_carry[0], level2_sum[1]);
    level4_sum      = csa_sum(level3_sum, level3_carry, level2_carry[1]);
    level4_carry    = csa_carry(level3_sum, level3_carry, level2_carry[1]);
  end

  localparam int LAT = 6;

  logic    [    LAT-1:0] valid_q;
  logic    [    LAT-2:0] poison_q;
  logic    [  NUM_W-1:0] num_q       [LAT-1];
  status_e               status_q    [LAT-1];
  logic    [EPOCH_W-1:0] epoch_q     [LAT-1];
  logic    [  SEC_W-1:0] sec_q       [LAT-1];
  logic    [  NSF_W-1:0] nsfrac_q    [    3];
  tb_t                   age_sum_q;
  tb_t                   age_carry_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q  <= '0;
      poison_q <= '0;
    end else begin
      valid_q  <= {valid_q[LAT-2:0], in_valid};
      poison_q <= {poison_q[LAT-3:0] | {(LAT - 2) {clear}}, in_poison | clear};
    end
  end

  always_ff @(posedge clk) begin
    age_sum_q   <= level4_sum;
    age_carry_q <= level4_carry;
    num_q[0]    <= in_num;
    status_q[0] <= in_status;
    epoch_q[0]  <= tod_q.epoch;
    sec_q[0]    <= tod_q.sec;
    nsfrac_q[0] <= {tod_q.ns, tod_q.frac};
    for (int i = 1; i < LAT - 1; i++) begin
      num_q[i]    <= num_q[i-1];
      status_q[i] <= status_q[i-1];
      epoch_q[i]  <= epoch_q[i-1];
      sec_q[i]    <= sec_q[i-1];
    end
    nsfrac_q[1] <= nsfrac_q[0];
    nsfrac_q[2] <= nsfrac_q[1];
  end

  // ==========================================================================
  // Stages 2 and 3: age and the wrap candidates
  // ==========================================================================

  tb_t              age;
  logic [  R_W-1:0] nsfrac_plus;
  logic [  R_W-1:0] nsfrac_minus;
  logic [SEC_W-1:0] sec_up;
  logic [SEC_W-1:0] sec_down;

  mtsu_stamp_add #(
    .WIDTH(TB_W)
  ) u_age (
    .clk(clk),
    .a  (age_sum_q),
    .b  (age_carry_q),
    .cin(1'b0),
    .sum(age)
  );

  mtsu_stamp_add #(
    .WIDTH(R_W)
  ) u_plus (
    .clk(clk),
    .a  (R_W'(nsfrac_q[0])),
    .b  (NS_WRAP),
    .cin(1'b0),
    .sum(nsfrac_plus)
  );

  mtsu_stamp_add #(
    .WIDTH(R_W)
  ) u_minus (
    .clk(clk),
    .a  (R_W'(nsfrac_q[0])),
    .b  (~NS_WRAP),
    .cin(1'b1),
    .sum(nsfrac_minus)
  );

  mtsu_stamp_add #(
    .WIDTH(SEC_W)
  ) u_sec_up (
    .clk(clk),
    .a  (sec_q[0]),
    .b  ('0),
    .cin(1'b1),
    .sum(sec_up)
  );

  mtsu_stamp_add #(
    .WIDTH(SEC_W)
  ) u_sec_down (
    .clk(clk),
    .a  (sec_q[0]),
    .b  ('1),
    .cin(1'b0),
    .sum(sec_down)
  );

  // ==========================================================================
  // Stages 4 and 5: time of day less age, with one wrap either way
  // ==========================================================================

  logic             age_in_range;
  logic             in_range_q   [2];
  logic [SEC_W-1:0] sec_up_q     [2];
  logic [SEC_W-1:0] sec_down_q   [2];
  logic [  R_W-1:0] diff_same;
  logic [  R_W-1:0] diff_plus;
  logic [  R_W-1:0] diff_minus;

  assign age_in_range = (&age[TB_W-1:RANGE_B]) || !(|age[TB_W-1:RANGE_B]);

  always_ff @(posedge clk) begin
    in_range_q[0] <= age_in_range;
    sec_up_q[0]   <= sec_up;
    sec_down_q[0] <= sec_down;
    in_range_q[1] <= in_range_q[0];
    sec_up_q[1]   <= sec_up_q[0];
    sec_down_q[1] <= sec_down_q[0];
  end

  mtsu_stamp_add #(
    .WIDTH(R_W)
  ) u_same (
    .clk(clk),
    .a  (R_W'(nsfrac_q[2])),
    .b  (~age[R_W-1:0]),
    .cin(1'b1),
    .sum(diff_same)
  );

  mtsu_stamp_add #(
    .WIDTH(R_W)
  ) u_borrow (
    .clk(clk),
    .a  (nsfrac_plus),
    .b  (~age[R_W-1:0]),
    .cin(1'b1),
    .sum(diff_plus)
  );

  mtsu_stamp_add #(
    .WIDTH(R_W)
  ) u_carry (
    .clk(clk),
    .a  (nsfrac_minus),
    .b  (~age[R_W-1:0]),
    .cin(1'b1),
    .sum(diff_minus)
  );

  // ==========================================================================
  // Stage 6: select and output
  // ==========================================================================

  logic    [  R_W-1:0] result;
  logic    [SEC_W-1:0] result_sec;
  status_e             result_status;

  always_comb begin
    if (diff_same[R_W-1]) begin
      result     = diff_plus;
      result_sec = sec_down_q[1];
    end else if (!diff_minus[R_W-1]) begin
      result     = diff_minus;
      result_sec = sec_up_q[1];
    end else begin
      result     = diff_same;
      result_sec = sec_q[LAT-2];
    end
    result_status = (poison_q[LAT-2] || clear || !in_range_q[1]) ? STAT_INVALID : status_q[LAT-2];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stamp_invalid <= 1'b0;
    end else begin
      stamp_invalid <= valid_q[LAT-2] && (result_status == STAT_INVALID);
    end
  end

  always_ff @(posedge clk) begin
    stamp.num    <= num_q[LAT-2];
    stamp.sec    <= result_sec;
    stamp.ns     <= result[NSF_W-1:FRAC_W];
    stamp.frac   <= result[FRAC_W-1:0];
    stamp.epoch  <= epoch_q[LAT-2];
    stamp.status <= result_status;
  end

  assign stamp_valid = valid_q[LAT-1];

  // bits above the nanosecond range are dropped after the selection
  logic unused_result;
  assign unused_result = ^result[R_W-1:NSF_W];

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // disable iff on the reset is read as a synchronous use, in checks only
  /* verilator lint_off SYNCASYNCNET */
  a_zstep_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) zstep_req && $stable(
      port_cfg
  ) |=> !zstep_req);
  a_apply_at_epoch :
  assert property (@(posedge clk) disable iff (!rst_n) (latency_q != $past(
      latency_q
  ) || asym_q != $past(
      asym_q
  )) |-> $past(
      epoch_change
  ));
  a_stamp_known :
  assert property (@(posedge clk) disable iff (!rst_n) stamp_valid |-> !$isunknown(stamp));
  a_ns_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    stamp_valid && stamp.status != STAT_INVALID |-> stamp.ns < NS_PER_SEC);
  a_invalid_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
    stamp_invalid == (stamp_valid && stamp.status == STAT_INVALID));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
