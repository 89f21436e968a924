// ============================================================================
// mtsu_fec_syndrome.sv : syndromes of RS(528,514) codewords
// ============================================================================

module mtsu_fec_syndrome
  import mtsu_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,

    input logic                   in_valid,
    input logic                   in_first,
    input logic                   in_last,
    input logic                   in_wide,
    input logic [27:0][SYM_W-1:0] in_sym,

    output logic      syn_valid,
    output fec_synd_t syn
);

  // ==========================================================================
  // Constant multiplies
  // ==========================================================================

  localparam int ROW_SYMS = 28;
  localparam int NARROW_SYMS = 24;
  localparam int HALVES = 2;
  localparam int HALF_SYMS = ROW_SYMS / HALVES;
  localparam int HALF_BITS = HALF_SYMS * SYM_W;

  typedef logic [SYM_W-1:0][HALF_BITS-1:0] rows_t;

  // Rows of the matrix that maps syms symbols, the first in the low bits,
  // to sum_k sym_k alpha^(e - k step). Bit q of a symbol stands for
  // alpha^q, so its column is alpha^(e - k step + q), and each output bit
  // is an XOR of the input bits its row selects.
  function automatic rows_t mul_rows(input int unsigned e, input int unsigned step, input int syms);
    rows_t             rows;
    logic  [SYM_W-1:0] weight;
    logic  [SYM_W-1:0] down;
    logic  [SYM_W-1:0] column;
    rows   = '0;
    weight = gf_alpha_pow(e);
    down   = gf_alpha_pow(GF_ORDER - step % GF_ORDER);
    for (int k = 0; k < syms; k++) begin
      column = weight;
      for (int q = 0; q < SYM_W; q++) begin
        for (int b = 0; b < SYM_W; b++) begin
          rows[b][k*SYM_W+q] = column[b];
        end
        column = {column[SYM_W-2:0], 1'b0} ^ (column[SYM_W-1] ? GF_POLY_LOW : '0);
      end
      weight = gf_mul(weight, down);
    end
    return rows;
  endfunction

  function automatic logic [SYM_W-1:0] apply(input rows_t rows, input logic [HALF_BITS-1:0] x);
    logic [SYM_W-1:0] y;
    for (int b = 0; b < SYM_W; b++) begin
      y[b] = ^(rows[b] & x);
    end
    return y;
  endfunction

  // Place k of a wide row weighs alpha^(j(27 - k)), so half h starts at
  // alpha^(j(27 - 14h)) and steps down by alpha^j.
  typedef rows_t [HALVES-1:0][RS_PARITY-1:0] half_rows_t;
  typedef gf_matrix_t [RS_PARITY-1:0] step_rows_t;

  function automatic half_rows_t half_rows();
    half_rows_t rows;
    for (int h = 0; h < HALVES; h++) begin
      for (int j = 0; j < RS_PARITY; j++) begin
        rows[h][j] = mul_rows(j * (ROW_SYMS - 1 - h * HALF_SYMS), j, HALF_SYMS);
      end
    end
    return rows;
  endfunction

  // multiplies by alpha^(scale j) for every syndrome j
  function automatic step_rows_t step_rows(input int scale);
    step_rows_t rows;
    for (int j = 0; j < RS_PARITY; j++) begin
      rows[j] = gf_const_matrix(unsigned'((scale * j) % GF_ORDER + GF_ORDER));
    end
    return rows;
  endfunction

  localparam half_rows_t HALF_ROWS = half_rows();
  localparam step_rows_t NARROW_DOWN = step_rows(NARROW_SYMS - ROW_SYMS);
  localparam step_rows_t WIDE_STEP = step_rows(ROW_SYMS);
  localparam step_rows_t NARROW_STEP = step_rows(NARROW_SYMS);

  // ==========================================================================
  // Data term, halves
  // ==========================================================================

  // The terms are formed in the register enables, so idle cycles cost
  // simulation nothing.
  logic                                        h_valid_q;
  logic                                        h_first_q;
  logic                                        h_last_q;
  logic                                        h_wide_q;
  logic [HALVES-1:0][RS_PARITY-1:0][SYM_W-1:0] h_term_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      h_valid_q <= 1'b0;
    end else begin
      h_valid_q <= in_valid && !clear;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      h_first_q <= in_first;
      h_last_q  <= in_last;
      h_wide_q  <= in_wide;
      for (int h = 0; h < HALVES; h++) begin
        for (int j = 0; j < RS_PARITY; j++) begin
          h_term_q[h][j] <= apply(HALF_ROWS[h][j], in_sym[h*HALF_SYMS+:HALF_SYMS]);
        end
      end
    end
  end

  // ==========================================================================
  // Data term, sum
  // ==========================================================================

  logic                            d_valid_q;
  logic                            d_first_q;
  logic                            d_last_q;
  logic                            d_wide_q;
  logic [RS_PARITY-1:0][SYM_W-1:0] d_term_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d_valid_q <= 1'b0;
    end else begin
      d_valid_q <= h_valid_q && !clear;
    end
  end

  always_ff @(posedge clk) begin
    if (h_valid_q) begin
      d_first_q <= h_first_q;
      d_last_q  <= h_last_q;
      d_wide_q  <= h_wide_q;
      for (int j = 0; j < RS_PARITY; j++) begin
        logic [SYM_W-1:0] sum;
        sum = h_term_q[0][j] ^ h_term_q[1][j];
        d_term_q[j] <= h_wide_q ? sum : gf_apply(NARROW_DOWN[j], sum);
      end
    end
  end

  // ==========================================================================
  // Syndrome registers
  // ==========================================================================

  // The registers are the output. They hold a codeword's syndromes in the
  // cycle of syn_valid, and the next codeword's row 0 may replace them in
  // the cycle after.
  logic                            open_q;
  logic [RS_PARITY-1:0][SYM_W-1:0] synd_q;
  logic                            zero_q;
  logic                            take;

  assign take = d_valid_q && !clear && (d_first_q || open_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q    <= 1'b0;
      syn_valid <= 1'b0;
    end else begin
      if (clear) begin
        open_q <= 1'b0;
      end else if (take) begin
        open_q <= !d_last_q;
      end
      syn_valid <= take && d_last_q;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      logic [RS_PARITY-1:0][SYM_W-1:0] synd_next;
      for (int j = 0; j < RS_PARITY; j++) begin
        logic [SYM_W-1:0] held;
        held = d_wide_q ? gf_apply(WIDE_STEP[j], synd_q[j]) : gf_apply(NARROW_STEP[j], synd_q[j]);
        synd_next[j] = (d_first_q ? '0 : held) ^ d_term_q[j];
      end
      synd_q <= synd_next;
      if (d_last_q) begin
        zero_q <= synd_next == '0;
      end
    end
  end

  assign syn.s    = synd_q;
  assign syn.zero = zero_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  localparam int LATENCY = 3;

  // last rows in flight, one bit per cycle of latency, and rows taken
  logic [LATENCY-1:0] owed_q;
  int                 rows_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_q <= '0;
      rows_q <= 0;
    end else begin
      owed_q <= clear ? '0 : {owed_q[LATENCY-2:0], in_valid && in_last};
      if (take) begin
        rows_q <= d_first_q ? 1 : rows_q + 1;
      end
    end
  end

  a_inputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({in_valid, clear}));
  a_flags_known :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> !$isunknown(
      {in_first, in_last, in_wide}
  ));
  a_first_narrow :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_valid && in_first |-> !in_wide && !in_last);
  a_narrow_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_valid && !in_wide |-> in_sym[ROW_SYMS-1:NARROW_SYMS] == '0);
  // one output per codeword taken whole, at a fixed latency after its last row
  a_out_latency :
  assert property (@(posedge clk) disable iff (!rst_n) syn_valid |-> owed_q[LATENCY-1] && !$past(
      clear
  ));
  a_out_rows :
  assert property (@(posedge clk) disable iff (!rst_n) syn_valid |-> rows_q == CW_ROWS);
  a_out_known :
  assert property (@(posedge clk) disable iff (!rst_n) syn_valid |-> !$isunknown(syn));
  a_zero :
  assert property (@(posedge clk) disable iff (!rst_n) syn_valid |-> syn.zero == (syn.s == '0));
`endif

endmodule
