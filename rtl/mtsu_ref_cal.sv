// ============================================================================
// mtsu_ref_cal.sv : code-density calibration of the TDC table
// ============================================================================

module mtsu_ref_cal
  import mtsu_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic       cal_start,
    input logic       cal_abort,
    input logic [4:0] cal_log2,

    input logic              edge_valid,
    input logic [CODE_W-1:0] edge_code,

    input  logic              lookup,
    input  logic [CODE_W-1:0] lookup_code,
    output logic [CALF_W-1:0] lookup_frac,

    output logic busy,
    output logic valid,
    output logic done
);

  // ==========================================================================
  // Formats
  // ==========================================================================

  localparam int CODES = 1 << CODE_W;
  localparam int HIST_W = 17;
  localparam int TWICE_W = HIST_W + 1;
  localparam int SWEEP_W = CODE_W + 1;
  localparam int WIDE_W = TWICE_W + 7;
  // two counts to a histogram word and four fractions to a table word, so
  // each store fills one 128-word macro
  localparam int HIST_PACK = 2;
  localparam int HIST_WORD_W = HIST_PACK * HIST_W;
  localparam int HIST_A_W = CODE_W - 1;
  localparam int TABLE_PACK = 4;
  localparam int TABLE_WORD_W = TABLE_PACK * CALF_W;
  localparam int TABLE_A_W = CODE_W - 1;
  localparam logic [4:0] LOG2_MIN = 5'd8;
  localparam logic [4:0] LOG2_MAX = 5'd16;

  typedef enum logic [2:0] {
    CAL_IDLE  = 3'b001,
    CAL_COUNT = 3'b010,
    CAL_BUILD = 3'b100
  } cal_state_e;

  // ==========================================================================
  // Histogram
  // ==========================================================================

  // The RAM is not reset. A code counts as zero until its first write since
  // the start, which the touched bits record.
  cal_state_e                   state_q;
  logic       [            4:0] log2_q;
  logic       [     HIST_W-1:0] edges_q;
  logic       [     HIST_W-1:0] target;
  logic       [      CODES-1:0] touched_q;
  logic                         rmw_q;
  logic       [     CODE_W-1:0] rmw_code_q;
  logic                         last_q;
  logic                         hist_re;
  logic       [   HIST_A_W-1:0] hist_raddr;
  logic       [HIST_WORD_W-1:0] hist_rdata;
  logic       [     HIST_W-1:0] hist_old;
  logic       [     HIST_W-1:0] hist_count;
  logic       [HIST_WORD_W-1:0] hist_wdata;
  logic                         count_edge;

  logic       [    SWEEP_W-1:0] sweep_q;
  logic                         rd_valid_q;
  logic       [     CODE_W-1:0] rd_code_q;
  logic                         h_valid_q;
  logic       [     CODE_W-1:0] h_code_q;
  logic       [     HIST_W-1:0] h_q;
  logic       [     HIST_W-1:0] below_q;
  logic                         sweep_read;

  assign target = HIST_W'(1) << log2_q;
  assign count_edge = (state_q == CAL_COUNT) && edge_valid && !rmw_q && !last_q;
  assign sweep_read = (state_q == CAL_BUILD) && !sweep_q[CODE_W];
  assign hist_re = count_edge || sweep_read;
  assign hist_raddr = count_edge ? edge_code[CODE_W-1:1] : sweep_q[CODE_W-1:1];
  assign hist_old = rmw_code_q[0] ? hist_rdata[HIST_WORD_W-1:HIST_W] : hist_rdata[HIST_W-1:0];
  assign hist_count = touched_q[rmw_code_q] ? hist_old + 1'b1 : HIST_W'(1);
  assign hist_wdata = rmw_code_q[0] ? {hist_count, hist_rdata[HIST_W-1:0]}
                                    : {hist_rdata[HIST_WORD_W-1:HIST_W], hist_count};

  mtsu_ram_1r1w #(
      .WIDTH(HIST_WORD_W),
      .DEPTH(CODES / HIST_PACK)
  ) u_hist (
      .clk  (clk),
      .we   (rmw_q),
      .waddr(rmw_code_q[CODE_W-1:1]),
      .wdata(hist_wdata),
      .re   (hist_re),
      .raddr(hist_raddr),
      .rdata(hist_rdata)
  );

  // ==========================================================================
  // Table build
  // ==========================================================================

  // f(c) = (2 H(c) + h(c)) / 2^(K+1), scaled to 16 fraction bits by a shift
  // of 15 - K. A code above every count gives exactly one period, which is
  // held at the largest fraction.
  logic                           bank_q;
  logic                           valid_q;
  logic                           done_q;
  logic [            TWICE_W-1:0] twice;
  logic [             WIDE_W-1:0] wide;
  logic [             CALF_W-1:0] frac_new;
  logic                           table_we;
  logic [          TABLE_A_W-1:0] table_waddr;
  logic [          TABLE_A_W-1:0] table_raddr;
  logic [       TABLE_WORD_W-1:0] table_rdata;
  logic [TABLE_WORD_W-CALF_W-1:0] pack_q;
  logic                           finish;

  assign twice       = {below_q, 1'b0} + TWICE_W'(h_q);
  assign wide        = {twice, 7'b0} >> (log2_q - LOG2_MIN);
  assign frac_new    = (wide[WIDE_W-1:CALF_W] != '0) ? '1 : wide[CALF_W-1:0];
  assign table_we    = (state_q == CAL_BUILD) && h_valid_q && (h_code_q[1:0] == 2'd3);
  assign table_waddr = {!bank_q, h_code_q[CODE_W-1:2]};
  assign finish      = table_we && (h_code_q == CODE_W'(CODES - 1));

  mtsu_ram_1r1w #(
      .WIDTH(TABLE_WORD_W),
      .DEPTH(2 * CODES / TABLE_PACK)
  ) u_table (
      .clk  (clk),
      .we   (table_we),
      .waddr(table_waddr),
      .wdata({frac_new, pack_q}),
      .re   (lookup),
      .raddr(table_raddr),
      .rdata(table_rdata)
  );

  // ==========================================================================
  // Control
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q    <= CAL_IDLE;
      log2_q     <= LOG2_MIN;
      edges_q    <= '0;
      touched_q  <= '0;
      rmw_q      <= 1'b0;
      rmw_code_q <= '0;
      last_q     <= 1'b0;
      sweep_q    <= '0;
      rd_valid_q <= 1'b0;
      h_valid_q  <= 1'b0;
      bank_q     <= 1'b0;
      valid_q    <= 1'b0;
      done_q     <= 1'b0;
    end else begin
      done_q <= 1'b0;

      if (cal_start) begin
        state_q    <= CAL_COUNT;
        edges_q    <= '0;
        touched_q  <= '0;
        rmw_q      <= 1'b0;
        last_q     <= 1'b0;
        rd_valid_q <= 1'b0;
        h_valid_q  <= 1'b0;
        if (cal_log2 < LOG2_MIN) begin
          log2_q <= LOG2_MIN;
        end else if (cal_log2 > LOG2_MAX) begin
          log2_q <= LOG2_MAX;
        end else begin
          log2_q <= cal_log2;
        end
      end else if (cal_abort) begin
        state_q    <= CAL_IDLE;
        rmw_q      <= 1'b0;
        last_q     <= 1'b0;
        rd_valid_q <= 1'b0;
        h_valid_q  <= 1'b0;
      end else begin
        // count: read in the edge cycle, write back in the next
        if (count_edge) begin
          rmw_q      <= 1'b1;
          rmw_code_q <= edge_code;
          edges_q    <= edges_q + 1'b1;
          last_q     <= (edges_q + 1'b1) == target;
        end else begin
          rmw_q <= 1'b0;
        end
        if (rmw_q) begin
          touched_q[rmw_code_q] <= 1'b1;
          if (last_q) begin
            state_q <= CAL_BUILD;
            sweep_q <= '0;
            last_q  <= 1'b0;
          end
        end

        // build: read, mask, then write the new bank
        if (sweep_read) begin
          sweep_q <= sweep_q + 1'b1;
        end
        rd_valid_q <= sweep_read;
        h_valid_q  <= rd_valid_q;
        if (finish) begin
          state_q <= CAL_IDLE;
          bank_q  <= !bank_q;
          valid_q <= 1'b1;
          done_q  <= 1'b1;
        end
      end
    end
  end

  // Sweep data run free of the start and abort controls, which only clear
  // the valid bits above, so their fan-out stays off the adder.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_code_q <= '0;
      h_code_q  <= '0;
      h_q       <= '0;
      below_q   <= '0;
      pack_q    <= '0;
    end else begin
      rd_code_q <= sweep_q[CODE_W-1:0];
      h_code_q  <= rd_code_q;
      if (!touched_q[rd_code_q]) begin
        h_q <= '0;
      end else if (rd_code_q[0]) begin
        h_q <= hist_rdata[HIST_WORD_W-1:HIST_W];
      end else begin
        h_q <= hist_rdata[HIST_W-1:0];
      end
      if (rmw_q && last_q) begin
        below_q <= '0;
      end else if (h_valid_q) begin
        below_q <= below_q + h_q;
        pack_q  <= {frac_new, pack_q[TABLE_WORD_W-CALF_W-1:CALF_W]};
      end
    end
  end

  // ==========================================================================
  // Lookup
  // ==========================================================================

  // The ideal table (2c + 1) / 512 stands until a calibration completes,
  // because the RAM holds nothing before that.
  logic [CODE_W-1:0] lookup_code_q;

  assign table_raddr = {bank_q, lookup_code[CODE_W-1:2]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_code_q <= '0;
    end else if (lookup) begin
      lookup_code_q <= lookup_code;
    end
  end

  assign lookup_frac = valid_q ? table_rdata[CALF_W*lookup_code_q[1:0]+:CALF_W]
                                : {lookup_code_q, 1'b1, 7'b0};
  assign busy = (state_q != CAL_IDLE);
  assign valid = valid_q;
  assign done = done_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_state_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot(state_q));

  a_edges_bound :
  assert property (@(posedge clk) disable iff (!rst_n) edges_q <= target);

  // rising edges are at least 16 cycles apart while counting
  a_edge_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
    (state_q == CAL_COUNT) && edge_valid && !cal_start |-> !rmw_q);

  a_table_write_bank :
  assert property (@(posedge clk) disable iff (!rst_n) table_we |-> table_waddr[TABLE_A_W-1] != bank_q);

  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) done_q |=> !done_q);
`endif

endmodule
