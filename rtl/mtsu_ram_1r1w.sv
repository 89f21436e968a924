// ============================================================================
// mtsu_ram_1r1w.sv : one-read one-write RAM wrapper
// ============================================================================

module mtsu_ram_1r1w #(
    parameter  int WIDTH  = 32,
    parameter  int DEPTH  = 64,
    localparam int ADDR_W = $clog2(DEPTH),
    localparam int BIT_W  = (WIDTH > 1) ? $clog2(WIDTH) : 1
) (
    input logic clk,

    input logic              we,
    input logic [ADDR_W-1:0] waddr,
    input logic [ WIDTH-1:0] wdata,

    input  logic              re,
    input  logic [ADDR_W-1:0] raddr,
    output logic [ WIDTH-1:0] rdata
);

  // Read data is registered and valid in the cycle after re, and undefined in
  // any other cycle. A read of the word being written in the same cycle is
  // undefined too, because the macros' library does not give that case.

  // ==========================================================================
  // Macro choice
  // ==========================================================================

  localparam int FLOP_MAX_BITS = 4096;

  // Deep arrays are tiled from fakeregfile_64x64, and fakeregfile_128x64 is
  // not used, because its platform abstract draws the supply rails 24 nm from
  // the signal pins and no layout routes to them without spacing faults.
  //
  // Area is in 0.001 um2 and counts the 2 um placement halo on the pin edge,
  // so that one large macro wins over several small ones of the same bits.
  localparam int KINDS = 2;
  localparam int KIND_W = $clog2(KINDS);
  localparam int KIND_WORDS[KINDS] = '{32, 64};
  localparam int KIND_BITS[KINDS] = '{46, 64};
  localparam int KIND_AREA[KINDS] = '{135744, 290080};

  function automatic int rows_of(input logic [KIND_W-1:0] kind);
    return (DEPTH + KIND_WORDS[kind] - 1) / KIND_WORDS[kind];
  endfunction

  function automatic int cols_of(input logic [KIND_W-1:0] kind);
    return (WIDTH + KIND_BITS[kind] - 1) / KIND_BITS[kind];
  endfunction

  function automatic longint area_of(input logic [KIND_W-1:0] kind);
    return longint'(rows_of(kind) * cols_of(kind)) * longint'(KIND_AREA[kind]);
  endfunction

  // smallest total area, the smaller macro on a tie
  function automatic logic [KIND_W-1:0] best_kind();
    logic [KIND_W-1:0] best;
    best = '0;
    for (int k = 1; k < KINDS; k++) begin
      if (area_of(KIND_W'(k)) < area_of(best)) begin
        best = KIND_W'(k);
      end
    end
    return best;
  endfunction

  localparam bit USE_MACROS = (WIDTH * DEPTH > FLOP_MAX_BITS);
  localparam logic [KIND_W-1:0] KIND = best_kind();
  localparam int WORDS = KIND_WORDS[KIND];
  localparam int BITS = KIND_BITS[KIND];
  localparam int ROWS = rows_of(KIND);
  localparam int COLS = cols_of(KIND);
  localparam int WORD_W = $clog2(WORDS);
  localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int SPLIT_W = ROW_W + WORD_W;
  localparam int PAD_W = COLS * BITS;
  localparam int TILE_BIT_W = $clog2(BITS);

  // ==========================================================================
  // Parity injection hook
  // ==========================================================================

  // Both storage branches are named g_store, so the hook reaches either.
`ifndef SYNTHESIS
  function automatic void flip_bit(input logic [ADDR_W-1:0] addr, input logic [BIT_W-1:0] bit_idx);
    g_store.flip(addr, bit_idx);
  endfunction
`endif

  // ==========================================================================
  // Storage
  // ==========================================================================

  // flip-flop array
  if (!USE_MACROS) begin : g_store
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (we) begin
        mem[waddr] <= wdata;
      end
    end

    always_ff @(posedge clk) begin
      if (re) begin
        rdata <= mem[raddr];
      end
    end

`ifndef SYNTHESIS
    function automatic void flip(input logic [ADDR_W-1:0] addr, input logic [BIT_W-1:0] bit_idx);
      mem[addr][bit_idx] = ~mem[addr][bit_idx];
    endfunction
`endif
  end else begin : g_store
    // macro tiles
    logic [SPLIT_W-1:0]            waddr_split;
    logic [SPLIT_W-1:0]            raddr_split;
    logic [  PAD_W-1:0]            wdata_pad;
    logic [   ROWS-1:0]            row_we;
    logic [   ROWS-1:0]            row_re;
    logic [   ROWS-1:0][PAD_W-1:0] row_rdata;
    logic [  PAD_W-1:0]            rdata_pad;

`ifndef SYNTHESIS
    // Flips are logged and applied by the tile that holds the bit, later in
    // the same time step, because a function cannot pick a generate block by
    // a run-time index.
    int flip_addr_log[$];
    int flip_bit_log [$];
    int flip_count;

    initial flip_count = 0;

    function automatic void flip(input logic [ADDR_W-1:0] addr, input logic [BIT_W-1:0] bit_idx);
      flip_addr_log.push_back(int'(addr));
      flip_bit_log.push_back(int'(bit_idx));
      flip_count++;
    endfunction
`endif

    assign waddr_split = SPLIT_W'(waddr);
    assign raddr_split = SPLIT_W'(raddr);
    assign wdata_pad   = PAD_W'(wdata);

    // rows in depth, columns in width
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      assign row_we[r] = we && (waddr_split[SPLIT_W-1:WORD_W] == ROW_W'(r));
      assign row_re[r] = re && (raddr_split[SPLIT_W-1:WORD_W] == ROW_W'(r));

      for (genvar c = 0; c < COLS; c++) begin : g_col
        mtsu_ram_tile #(
            .WORDS(WORDS),
            .BITS (BITS)
        ) u_tile (
            .clk  (clk),
            .we   (row_we[r]),
            .waddr(waddr_split[WORD_W-1:0]),
            .wdata(wdata_pad[c*BITS+:BITS]),
            .re   (row_re[r]),
            .raddr(raddr_split[WORD_W-1:0]),
            .rdata(row_rdata[r][c*BITS+:BITS])
        );

`ifndef SYNTHESIS
        int applied;

        initial applied = 0;

        always @(flip_count) begin
          for (int i = applied; i < flip_count; i++) begin
            if (flip_addr_log[i] >= r * WORDS && flip_addr_log[i] < (r + 1) * WORDS
                && flip_bit_log[i] >= c * BITS && flip_bit_log[i] < (c + 1) * BITS) begin
              u_tile.flip_bit(WORD_W'(flip_addr_log[i] - r * WORDS),
                              TILE_BIT_W'(flip_bit_log[i] - c * BITS));
            end
          end
          applied = flip_count;
        end
`endif
      end
    end

    // Read row select. The row of the last read is kept one-hot, so the
    // output is an AND-OR behind the macros with no decode in the path.
    if (ROWS == 1) begin : g_one_row
      assign rdata_pad = row_rdata[0];
    end else begin : g_rows
      logic [ROWS-1:0] rd_row_q;

      always_ff @(posedge clk) begin
        if (re) begin
          rd_row_q <= row_re;
        end
      end

      always_comb begin
        rdata_pad = '0;
        for (int r = 0; r < ROWS; r++) begin
          rdata_pad = rdata_pad | (row_rdata[r] & {PAD_W{rd_row_q[r]}});
        end
      end
    end

    assign rdata = rdata_pad[WIDTH-1:0];

    if (PAD_W > WIDTH) begin : g_pad
      logic unused_pad;
      assign unused_pad = ^rdata_pad[PAD_W-1:WIDTH];
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_waddr_range :
  assert property (@(posedge clk) we |-> int'(waddr) < DEPTH);
  a_raddr_range :
  assert property (@(posedge clk) re |-> int'(raddr) < DEPTH);
`endif

endmodule
