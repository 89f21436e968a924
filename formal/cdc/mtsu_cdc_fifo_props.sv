// ============================================================================
// mtsu_cdc_fifo_props.sv : proof harness for mtsu_cdc_fifo
// ============================================================================

module mtsu_cdc_fifo_props #(
    parameter  int DEPTH  = 4,
    parameter  int CYCLES = 6000,
    localparam int SEQ_W  = $clog2(DEPTH) + 1
) (
`ifdef FORMAL
    input logic wclk,
    input logic rclk,
    input logic rst_n,
    input logic wvalid,
    input logic rready,
    input logic pick
`endif
);

  // stimulus of the simulation run
`ifndef FORMAL
  logic wclk;
  logic rclk;
  logic rst_n;
  logic wvalid;
  logic rready;
  logic pick;
`endif

  // ==========================================================================
  // Resets
  // ==========================================================================

  // Both sides enter reset together and leave it on their own clock, as the
  // lane front end drives them.
  logic wrst_n;
  logic rrst_n;
  logic wrelease_q;
  logic rrelease_q;

  always_ff @(posedge wclk or negedge rst_n) begin
    if (!rst_n) begin
      wrelease_q <= 1'b0;
    end else begin
      wrelease_q <= 1'b1;
    end
  end

  always_ff @(posedge rclk or negedge rst_n) begin
    if (!rst_n) begin
      rrelease_q <= 1'b0;
    end else begin
      rrelease_q <= 1'b1;
    end
  end

  assign wrst_n = rst_n && wrelease_q;
  assign rrst_n = rst_n && rrelease_q;

  // ==========================================================================
  // Unit under proof
  // ==========================================================================

  // One-bit words, with a one only in the marked word.
  logic wdata;
  logic wfull;
  logic rvalid;
  logic rdata;
  logic push;
  logic pop;
  logic tracked;

  assign wdata = pick && !tracked;
  assign push  = wvalid && !wfull;
  assign pop   = rvalid && rready;

  mtsu_cdc_fifo #(
      .WIDTH(1),
      .DEPTH(DEPTH)
  ) u_fifo (
      .wclk  (wclk),
      .wrst_n(wrst_n),
      .wvalid(wvalid),
      .wdata (wdata),
      .wfull (wfull),
      .rclk  (rclk),
      .rrst_n(rrst_n),
      .rvalid(rvalid),
      .rready(rready),
      .rdata (rdata)
  );

  // ==========================================================================
  // Reference state
  // ==========================================================================

  // Words are numbered on each side. The marked word's number is kept, and
  // a toggle on each side tells whether it has been written and not read.
  logic [SEQ_W-1:0] wseq_q;
  logic [SEQ_W-1:0] rseq_q;
  logic [SEQ_W-1:0] mark_seq_q;
  logic             wmark_q;
  logic             rmark_q;
  logic [SEQ_W-1:0] level;
  logic             mark_due;

  assign tracked  = (wmark_q != rmark_q);
  assign level    = wseq_q - rseq_q;
  assign mark_due = tracked && (rseq_q == mark_seq_q);

  always_ff @(posedge wclk or negedge wrst_n) begin
    if (!wrst_n) begin
      wseq_q     <= '0;
      wmark_q    <= 1'b0;
      mark_seq_q <= '0;
    end else if (push) begin
      wseq_q <= wseq_q + 1'b1;
      if (wdata) begin
        wmark_q    <= !wmark_q;
        mark_seq_q <= wseq_q;
      end
    end
  end

  always_ff @(posedge rclk or negedge rrst_n) begin
    if (!rrst_n) begin
      rseq_q  <= '0;
      rmark_q <= 1'b0;
    end else if (pop) begin
      rseq_q <= rseq_q + 1'b1;
      if (mark_due) begin
        rmark_q <= !rmark_q;
      end
    end
  end

  // ==========================================================================
  // Pointer invariants
  // ==========================================================================

  // These carry the proof by induction. Each side sees the other pointer
  // through two synchronizer stages, so near and far stage, own pointer and
  // other pointer stand in order. Their differences are summed two bits wider
  // so that no wrap can hide.
  localparam int ADDR_W = SEQ_W - 1;
  localparam int CHAIN_W = SEQ_W + 2;

  function automatic logic [SEQ_W-1:0] to_gray(input logic [SEQ_W-1:0] value);
    return value ^ (value >> 1);
  endfunction

  function automatic logic [SEQ_W-1:0] from_gray(input logic [SEQ_W-1:0] code);
    logic [SEQ_W-1:0] value;
    value[SEQ_W-1] = code[SEQ_W-1];
    for (int i = SEQ_W - 2; i >= 0; i--) begin
      value[i] = value[i+1] ^ code[i];
    end
    return value;
  endfunction

  logic [  SEQ_W-1:0] rsync_near;
  logic [  SEQ_W-1:0] rsync_far;
  logic [  SEQ_W-1:0] wsync_near;
  logic [  SEQ_W-1:0] wsync_far;
  logic [CHAIN_W-1:0] rchain;
  logic [CHAIN_W-1:0] wchain;
  logic [ ADDR_W-1:0] offset     [DEPTH];
  logic [  DEPTH-1:0] slot_ok;
  logic               ptr_ok;

  assign rsync_near = from_gray(u_fifo.u_sync_rgray.stage_q[0]);
  assign rsync_far = from_gray(u_fifo.u_sync_rgray.stage_q[1]);
  assign wsync_near = from_gray(u_fifo.u_sync_wgray.stage_q[0]);
  assign wsync_far = from_gray(u_fifo.u_sync_wgray.stage_q[1]);

  assign rchain = CHAIN_W'(SEQ_W'(wseq_q - rseq_q)) + CHAIN_W'(SEQ_W'(rseq_q - rsync_near)) +
                  CHAIN_W'(SEQ_W'(rsync_near - rsync_far));
  assign wchain = CHAIN_W'(SEQ_W'(wseq_q - wsync_near)) + CHAIN_W'(SEQ_W'(wsync_near - wsync_far)) +
                  CHAIN_W'(SEQ_W'(wsync_far - rseq_q));

  assign ptr_ok = (u_fifo.wptr_q == wseq_q) && (u_fifo.rptr_q == rseq_q) &&
                  (u_fifo.wgray_q == to_gray(
      wseq_q
  )) && (u_fifo.rgray_q == to_gray(
      rseq_q
  ));

  // every stored word that is still to be read is zero, but the marked one
  always_comb begin
    for (int a = 0; a < DEPTH; a++) begin
      offset[a] = ADDR_W'(a) - rseq_q[ADDR_W-1:0];
      slot_ok[a] = (SEQ_W'(offset[a]) >= level) ||
                   (u_fifo.mem_q[a] == (tracked && (mark_seq_q[ADDR_W-1:0] == ADDR_W'(a))));
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

`ifdef FORMAL
  logic init_q = 1'b1;

  always_ff @(posedge wclk) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) begin
      f_reset_first : assume (!rst_n);
    end
    if (wrst_n) begin
      f_no_overflow : assume (!wvalid || !wfull);
    end
    f_level_range : assert (level <= SEQ_W'(DEPTH));
    f_pointers : assert (ptr_ok);
    f_read_chain : assert (rchain <= DEPTH);
    f_write_chain : assert (wchain == CHAIN_W'(level));
    f_slots : assert (&slot_ok);
    f_mark_inside : assert (!tracked || (SEQ_W'(mark_seq_q - rseq_q) < level));
  end

  f_no_phantom :
  assert property (@(posedge rclk) !rrst_n || !pop || (level != '0));
  f_mark_order :
  assert property (@(posedge rclk) !rrst_n || !pop || (rdata == mark_due));
`else
  a_level_range :
  assert property (@(posedge rclk) disable iff (!rst_n) level <= SEQ_W'(DEPTH));
  a_pointers :
  assert property (@(posedge rclk) disable iff (!rst_n) ptr_ok);
  a_read_chain :
  assert property (@(posedge wclk) disable iff (!rst_n) rchain <= DEPTH);
  a_write_chain :
  assert property (@(posedge rclk) disable iff (!rst_n) wchain == CHAIN_W'(level));
  a_slots :
  assert property (@(posedge rclk) disable iff (!rst_n) &slot_ok);
  a_mark_inside :
  assert property (@(posedge rclk) disable iff (!rst_n)
    tracked |-> SEQ_W'(mark_seq_q - rseq_q) < level);
  a_no_phantom :
  assert property (@(posedge rclk) disable iff (!rrst_n) pop |-> level != '0);
  a_mark_order :
  assert property (@(posedge rclk) disable iff (!rrst_n) pop |-> rdata == mark_due);

  // ==========================================================================
  // Random stimulus
  // ==========================================================================

  int marks = 0;

  initial begin
    wclk = 1'b0;
    forever #10 wclk = !wclk;
  end

  initial begin
    rclk = 1'b0;
    forever #7 rclk = !rclk;
  end

  always @(posedge rclk) begin
    if (rrst_n && pop && mark_due) begin
      marks++;
    end
  end

  always @(negedge rclk) begin
    rready = ($urandom_range(99) < 70);
  end

  // The writer holds back while the FIFO is full, as the gearbox must.
  always @(negedge wclk) begin
    wvalid = ($urandom_range(99) < 60);
    pick   = ($urandom_range(3) == 0);
    #1 wvalid = wvalid && !wfull;
  end

  initial begin
    rst_n = 1'b0;
    #45 rst_n = 1'b1;
    repeat (CYCLES) begin
      @(negedge wclk);
      if ($urandom_range(999) == 0) begin
        rst_n = 1'b0;
        #5 rst_n = 1'b1;
      end
    end
    if (marks == 0) begin
      $error("no marked word was delivered");
    end
    $display("mtsu_cdc_fifo_props: %0d marked words delivered", marks);
    $finish;
  end
`endif

endmodule
