// ============================================================================
// mtsu_fec_cut.sv : corrected rows cut into transcoded blocks
// ============================================================================

module mtsu_fec_cut
  import mtsu_pkg::*;
#(
    localparam int ROW_SYMS = 28
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    input logic                           in_valid,
    input logic                           in_flush,
    input logic [   ROW_W-1:0]            in_row,
    input logic [ROW_SYMS-1:0][SYM_W-1:0] in_sym,
    input logic                           in_am,
    input logic                           in_err,
    input logic                           in_bad,
    input tag_t                           in_tag,
    input logic [  LANE_W-1:0]            in_phys,
    input logic [CDEPTH_W-1:0]            in_depth,

    output logic      out_valid,
    output logic      out_last,
    output fec_word_t out_word
);

  // A step shifts one row of 24 or 28 corrected symbols into a window of
  // three rows, or an empty row on a flush. Every step emits at most one
  // block: block 0 with row 1, block r - 1 with row r, and block 19 of the
  // previous codeword with the next row 0 or a flush. A flush is a step
  // without a row, sent only while block 19 waits. Each of these blocks
  // lies within the three rows of its window, at a fixed place for each
  // step, so the cut is a 20-way choice of fixed bit maps.
  localparam int WIN_ROWS = 3;
  localparam int SLOT_BITS = ROW_SYMS * SYM_W;
  localparam int WIN_BITS = WIN_ROWS * SLOT_BITS;
  localparam int CASES = CW_ROWS;
  localparam int WIN_IDX_W = $clog2(WIN_BITS);
  localparam int XC_BIT_W = $clog2(XC_W);

  // first codeword bit of row q, from the complete symbols of each lane
  function automatic int row_start(input int q);
    return FEC_LANES * SYM_W * ((q * BLOCK_W) / SYM_W);
  endfunction

  // block of each step case, case CASES standing for the next row 0
  function automatic int case_block(input int e);
    return (e == 1) ? 0 : e - 1;
  endfunction

  // Rows e - 2 to e of step case e sit in window rows 0 to 2, and the
  // block of the case takes one stretch of codeword bits from each, empty
  // where the row holds none of it. Stretch s of case e moves window bits
  // from + i to block bits to + i, under a mask of its length.
  typedef struct packed {
    logic [CASES-1:0][WIN_ROWS-1:0][WIN_IDX_W-1:0] from;
    logic [CASES-1:0][WIN_ROWS-1:0][XC_BIT_W-1:0]        to;
    logic [CASES-1:0][WIN_ROWS-1:0][XC_W-1:0]            mask;
  } stretches_t;

  function automatic stretches_t stretches();
    stretches_t table_value;
    int         q;
    int         block_first;
    int         first;
    int         stop;
    for (int e = 1; e <= CASES; e++) begin
      block_first = XC_W * case_block(e);
      for (int s = 0; s < WIN_ROWS; s++) begin
        q = e - (WIN_ROWS - 1) + s;
        table_value.from[e-1][s] = '0;
        table_value.to[e-1][s] = '0;
        table_value.mask[e-1][s] = '0;
        if (q >= 0 && q < CW_ROWS) begin
          first = (row_start(q) > block_first) ? row_start(q) - block_first : 0;
          stop = (row_start(q + 1) < block_first + XC_W) ? row_start(q + 1) - block_first : XC_W;
          table_value.from[e-1][s] = WIN_IDX_W'(s * SLOT_BITS + block_first + first - row_start(q));
          table_value.to[e-1][s] = XC_BIT_W'(first);
          for (int b = 0; b < XC_W; b++) begin
            table_value.mask[e-1][s][b] = b >= first && b < stop;
          end
        end
      end
    end
    return table_value;
  endfunction

  localparam stretches_t STRETCHES = stretches();

  // ==========================================================================
  // Window
  // ==========================================================================

  typedef struct packed {
    logic                am;
    logic                err;
    logic                bad;
    tag_t                tag;
    logic [LANE_W-1:0]   phys;
    logic [CDEPTH_W-1:0] depth;
  } info_t;

  logic  [WIN_BITS-1:0] win_q;
  logic                 step_q;
  logic                 step_flush_q;
  logic  [   ROW_W-1:0] step_row_q;
  logic                 open_q;
  logic                 tail_q;
  info_t                info_q;
  info_t                info_prev_q;
  info_t                in_info;

  assign in_info = '{
          am: in_am,
          err: in_err,
          bad: in_bad,
          tag: in_tag,
          phys: in_phys,
          depth: in_depth
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q       <= 1'b0;
      step_flush_q <= 1'b0;
      step_row_q   <= '0;
      open_q       <= 1'b0;
      tail_q       <= 1'b0;
    end else if (clear) begin
      step_q       <= 1'b0;
      step_flush_q <= 1'b0;
      step_row_q   <= '0;
      open_q       <= 1'b0;
      tail_q       <= 1'b0;
    end else begin
      step_q <= in_valid;
      if (in_valid) begin
        step_flush_q <= in_flush;
        step_row_q   <= in_row;
        open_q       <= !in_flush && int'(in_row) == CW_ROWS - 1;
        tail_q       <= open_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      win_q       <= {in_flush ? '0 : in_sym, win_q[WIN_BITS-1:SLOT_BITS]};
      info_prev_q <= info_q;
      if (!in_flush) begin
        info_q <= in_info;
      end
    end
  end

  // ==========================================================================
  // Block choice
  // ==========================================================================

  logic  [   CASES-1:0] case_sel;
  logic                 close_prev;
  logic                 emit;
  logic  [XC_IDX_W-1:0] block;
  info_t                emit_info;
  logic  [    XC_W-1:0] xc;

  assign close_prev = step_flush_q || step_row_q == '0;

  always_comb begin
    for (int e = 1; e <= CASES; e++) begin
      if (e == CASES) begin
        case_sel[e-1] = close_prev;
      end else begin
        case_sel[e-1] = !close_prev && int'(step_row_q) == e;
      end
    end
  end

  // A case is shifted out only when chosen, which keeps simulation cheap.
  // At most one is chosen, so synthesis sees the AND-OR of the cases.
  always_comb begin
    xc = '0;
    for (int e = 0; e < CASES; e++) begin
      if (case_sel[e]) begin
        for (int s = 0; s < WIN_ROWS; s++) begin
          xc |= (XC_W'(win_q >> STRETCHES.from[e][s]) << STRETCHES.to[e][s]) & STRETCHES.mask[e][s];
        end
      end
    end
  end

  always_comb begin
    if (close_prev) begin
      block     = XC_IDX_W'(CW_XC - 1);
      emit_info = info_prev_q;
      emit      = step_q && tail_q;
    end else begin
      block     = (step_row_q == ROW_W'(1)) ? '0 : XC_IDX_W'(step_row_q - 1'b1);
      emit_info = info_q;
      emit      = step_q && !(info_q.am && int'(block) < AM_XC);
    end
  end

  assign out_valid      = emit;
  assign out_last       = close_prev;
  assign out_word.xc    = xc;
  assign out_word.idx   = block;
  assign out_word.am    = emit_info.am && int'(block) == AM_XC;
  assign out_word.err   = emit_info.err;
  assign out_word.bad   = emit_info.bad;
  assign out_word.tag   = emit_info.tag;
  assign out_word.phys  = emit_info.phys;
  assign out_word.depth = emit_info.depth;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // rows of a codeword in order
  a_row_order :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
    in_valid && !in_flush && in_row != '0 |-> step_row_q == in_row - 1'b1 && !step_flush_q);
  a_row_range :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
    in_valid && !in_flush |-> int'(in_row) < CW_ROWS);
  a_flush_after_tail :
  assert property (@(posedge clk) disable iff (!rst_n || clear) in_valid && in_flush |-> open_q);
  a_case_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(case_sel));

  // the stretches of every case fill the block once
  initial begin
    for (int e = 0; e < CASES; e++) begin
      logic [XC_W-1:0] covered;
      covered = '0;
      for (int s = 0; s < WIN_ROWS; s++) begin
        if ((covered & STRETCHES.mask[e][s]) != '0) begin
          $error("case %0d: stretch %0d overlaps", e + 1, s);
        end
        covered |= STRETCHES.mask[e][s];
      end
      if (covered != '1) begin
        $error("case %0d: the stretches leave block bits open", e + 1);
      end
    end
  end
`endif

endmodule
