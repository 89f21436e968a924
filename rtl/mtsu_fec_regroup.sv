// ============================================================================
// mtsu_fec_regroup.sv : FEC rows to ranges of codeword symbols
// ============================================================================

module mtsu_fec_regroup
  import mtsu_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,

    input logic     in_valid,
    input fec_row_t in_row,

    output logic                   out_valid,
    output logic                   out_first,
    output logic                   out_last,
    output logic                   out_wide,
    output logic [ 9:0]            out_base,
    output logic [27:0][SYM_W-1:0] out_sym
);

  // ==========================================================================
  // Row pattern
  // ==========================================================================

  // symbols of one lane that a row can complete, and the bits that a lane
  // can carry to the next row
  localparam int ROW_LANE_SYMS = (BLOCK_W + SYM_W - 1) / SYM_W;
  localparam int CARRY_W = SYM_W - 1;
  localparam int LANE_SYMS = RS_N / FEC_LANES;
  localparam int CARRY_SEL_W = $clog2(CARRY_W + 1);

  typedef struct packed {
    logic [9:0]             base;
    logic                   wide;
    logic [CARRY_SEL_W-1:0] carry;
  } pattern_t;

  // every value of the row field has an entry, those past the last row zero
  typedef pattern_t [2**ROW_W-1:0] pattern_rows_t;

  // Lane positions completed before row r, the bits of the open one that
  // row r - 1 carries, and whether row r completes one more position than
  // the fewest.
  function automatic pattern_rows_t patterns();
    pattern_rows_t rows;
    int            done_before;
    int            done_after;
    rows = '0;
    for (int r = 0; r < CW_ROWS; r++) begin
      done_before   = (BLOCK_W * r) / SYM_W;
      done_after    = (BLOCK_W * (r + 1)) / SYM_W;
      rows[r].base  = 10'(FEC_LANES * done_before);
      rows[r].wide  = (done_after - done_before) == ROW_LANE_SYMS;
      rows[r].carry = CARRY_SEL_W'(BLOCK_W * r - SYM_W * done_before);
    end
    return rows;
  endfunction

  localparam pattern_rows_t PATTERNS = patterns();

  pattern_t pattern;

  assign pattern = PATTERNS[in_row.row];

  // ==========================================================================
  // Symbols
  // ==========================================================================

  // Lane x's bits in lane order start with the top bits of its last row,
  // so shifting out all but the carried ones leaves symbol j at bits
  // 10j + 9 to 10j. The symbols are formed in the output register's enable,
  // so idle cycles cost simulation nothing.
  typedef logic [ROW_LANE_SYMS-1:0][FEC_LANES-1:0][SYM_W-1:0] syms_t;

  logic [FEC_LANES-1:0][CARRY_W-1:0] carry_q;
  logic [FEC_LANES-1:0][BLOCK_W-1:0] row_blk;

  function automatic syms_t row_symbols(input logic [FEC_LANES-1:0][BLOCK_W-1:0] blk,
                                        input logic [FEC_LANES-1:0][CARRY_W-1:0] carry,
                                        input logic [CARRY_SEL_W-1:0] carried, input logic wide);
    syms_t                       syms;
    logic  [BLOCK_W+CARRY_W-1:0] bits;
    for (int x = 0; x < FEC_LANES; x++) begin
      bits = {blk[x], carry[x]} >> (CARRY_W - int'(carried));
      for (int j = 0; j < ROW_LANE_SYMS; j++) begin
        syms[j][x] = bits[j*SYM_W+:SYM_W];
      end
    end
    if (!wide) begin
      syms[ROW_LANE_SYMS-1] = '0;
    end
    return syms;
  endfunction

  always_comb begin
    for (int x = 0; x < FEC_LANES; x++) begin
      row_blk[x] = in_row.chunk[x].blk;
    end
  end

  // The carry is data. A clear drops it, so a row after a clear that is not
  // a row 0 gives zeros in the carried bits.
  always_ff @(posedge clk) begin
    if (clear) begin
      carry_q <= '0;
    end else if (in_valid) begin
      for (int x = 0; x < FEC_LANES; x++) begin
        carry_q[x] <= row_blk[x][BLOCK_W-1-:CARRY_W];
      end
    end
  end

  // ==========================================================================
  // Output register
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= in_valid && !clear;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      out_first <= in_row.row == '0;
      out_last  <= in_row.row == ROW_W'(CW_ROWS - 1);
      out_wide  <= pattern.wide;
      out_base  <= pattern.base;
      out_sym   <= row_symbols(row_blk, carry_q, pattern.carry, pattern.wide);
    end
  end

  // the chunks' tags and marks travel beside the decoder
  logic unused_row;

  always_comb begin
    unused_row = in_row.am;
    for (int x = 0; x < FEC_LANES; x++) begin
      unused_row ^= ^{in_row.chunk[x].tag, in_row.chunk[x].phys, in_row.chunk[x].depth,
                      in_row.chunk[x].perr};
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // a codeword is open from its row 0 up to its last row or a clear
  logic             open_q;
  logic [ROW_W-1:0] last_row_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q     <= 1'b0;
      last_row_q <= '0;
    end else if (clear) begin
      open_q <= 1'b0;
    end else if (in_valid) begin
      open_q     <= in_row.row != ROW_W'(CW_ROWS - 1);
      last_row_q <= in_row.row;
    end
  end

  a_inputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({in_valid, clear}));
  a_row_known :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> !$isunknown(in_row.row));
  a_row_range :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> int'(in_row.row) < CW_ROWS);
  a_row_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_valid && !clear && open_q && in_row.row != '0 |-> in_row.row == last_row_q + 1'b1);
  a_pattern_sizes :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid |-> int'(out_base) + (out_wide ? FEC_LANES * ROW_LANE_SYMS :
                                               FEC_LANES * (ROW_LANE_SYMS - 1)) <= RS_N);
  a_pattern_ends :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid |-> (out_first == (out_base == '0)) &&
                  (out_last == (int'(out_base) + FEC_LANES * ROW_LANE_SYMS == RS_N)));
  a_narrow_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && !out_wide |-> out_sym[FEC_LANES*ROW_LANE_SYMS-1-:FEC_LANES] == '0);

  // the pattern covers every lane position once
  initial begin
    int covered;
    covered = 0;
    for (int r = 0; r < CW_ROWS; r++) begin
      if (int'(PATTERNS[r].base) != FEC_LANES * covered) begin
        $error("row %0d starts at symbol %0d", r, PATTERNS[r].base);
      end
      covered += PATTERNS[r].wide ? ROW_LANE_SYMS : ROW_LANE_SYMS - 1;
    end
    if (covered != LANE_SYMS) begin
      $error("the rows complete %0d lane positions", covered);
    end
  end
`endif

endmodule
