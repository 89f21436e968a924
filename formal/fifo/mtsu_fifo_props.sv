// ============================================================================
// mtsu_fifo_props.sv : proof harness for mtsu_fifo
// ============================================================================

module mtsu_fifo_props #(
    parameter  int DEPTH  = 3,
    parameter  int CYCLES = 4000,
    localparam int CNT_W  = $clog2(DEPTH + 1)
) (
`ifdef FORMAL
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic in_valid,
    input logic out_ready,
    input logic pick
`endif
);

  // stimulus of the simulation run
`ifndef FORMAL
  logic clk;
  logic rst_n;
  logic flush;
  logic in_valid;
  logic out_ready;
  logic pick;
`endif

  // ==========================================================================
  // Unit under proof
  // ==========================================================================

  // A one-bit word is enough because the FIFO never looks at its data. The
  // marked word is the only word that carries a one.
  logic             in_ready;
  logic             in_data;
  logic             out_valid;
  logic             out_data;
  logic [CNT_W-1:0] count;
  logic             push;
  logic             pop;
  logic             tracked_q;

  assign in_data = pick && !tracked_q;
  assign push    = in_valid && in_ready;
  assign pop     = out_valid && out_ready;

  mtsu_fifo #(
      .WIDTH(1),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .count    (count)
  );

  // ==========================================================================
  // Reference state
  // ==========================================================================

  // A word accepted in the cycle of a flush is discarded with the rest, while
  // a word taken from the head in that cycle counts as delivered.
  logic [CNT_W:0] level_q;
  logic [CNT_W:0] ahead_q;
  logic           mark_out;

  assign mark_out = pop && tracked_q && (ahead_q == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_q   <= '0;
      ahead_q   <= '0;
      tracked_q <= 1'b0;
    end else if (flush) begin
      level_q   <= '0;
      ahead_q   <= '0;
      tracked_q <= 1'b0;
    end else begin
      level_q <= level_q + (CNT_W + 1)'(push) - (CNT_W + 1)'(pop);
      if (push && in_data) begin
        tracked_q <= 1'b1;
        ahead_q   <= level_q - (CNT_W + 1)'(pop);
      end else if (mark_out) begin
        tracked_q <= 1'b0;
      end else if (tracked_q && pop) begin
        ahead_q <= ahead_q - 1'b1;
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

`ifdef FORMAL
  logic init_q = 1'b1;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  f_reset_first :
  assume property (@(posedge clk) !init_q || !rst_n);

  f_count_exact :
  assert property (@(posedge clk) !rst_n || (count == level_q[CNT_W-1:0]));
  f_count_range :
  assert property (@(posedge clk) !rst_n || (level_q <= DEPTH));
  f_in_ready :
  assert property (@(posedge clk) !rst_n || (in_ready == (int'(count) != DEPTH)));
  f_out_valid :
  assert property (@(posedge clk) !rst_n || (out_valid == (count != '0)));
  f_mark_inside :
  assert property (@(posedge clk) !rst_n || !tracked_q || (ahead_q < level_q));
  f_mark_order :
  assert property (@(posedge clk) !rst_n || !mark_out || out_data);
  f_no_extra :
  assert property (@(posedge clk) !rst_n || !pop || mark_out || !out_data);
`else
  a_count_exact :
  assert property (@(posedge clk) disable iff (!rst_n) count == level_q[CNT_W-1:0]);
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) level_q <= DEPTH);
  a_in_ready :
  assert property (@(posedge clk) disable iff (!rst_n) in_ready == (int'(count) != DEPTH));
  a_out_valid :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == (count != '0));
  a_mark_inside :
  assert property (@(posedge clk) disable iff (!rst_n) tracked_q |-> ahead_q < level_q);
  a_mark_order :
  assert property (@(posedge clk) disable iff (!rst_n) mark_out |-> out_data);
  a_no_extra :
  assert property (@(posedge clk) disable iff (!rst_n) pop && !mark_out |-> !out_data);

  // ==========================================================================
  // Random stimulus
  // ==========================================================================

  int marks = 0;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  always @(posedge clk) begin
    if (rst_n && mark_out) begin
      marks++;
    end
  end

  initial begin
    rst_n     = 1'b0;
    flush     = 1'b0;
    in_valid  = 1'b0;
    out_ready = 1'b0;
    pick      = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      rst_n     = ($urandom_range(499) != 0);
      flush     = ($urandom_range(63) == 0);
      in_valid  = ($urandom_range(99) < 60);
      out_ready = ($urandom_range(99) < 50);
      pick      = ($urandom_range(3) == 0);
    end
    @(negedge clk);
    if (marks == 0) begin
      $error("no marked word was delivered");
    end
    $display("mtsu_fifo_props: %0d marked words delivered", marks);
    $finish;
  end
`endif

endmodule
