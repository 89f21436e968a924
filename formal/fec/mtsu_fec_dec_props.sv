// ============================================================================
// mtsu_fec_dec_props.sv : proof harness for mtsu_fec_dec
// ============================================================================

module mtsu_fec_dec_props
  import mtsu_pkg::*;
#(
    parameter int CYCLES    = 200000,
    parameter int STALL_MAX = 24,
    parameter int BOUND     = 144,
    parameter int LAG       = 54,
    parameter bit CUT       = 1'b0,
    parameter bit CUT_LAG   = 1'b0,
    parameter bit MID_RESET = 1'b1
) (
`ifdef FORMAL
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  clear,
    input fec_cfg_t                              fec_cfg,
    input logic                                  row_valid,
    input logic     [    ROW_W-1:0]              row_num,
    input logic                                  row_am,
    input logic     [FEC_LANES-1:0][BLOCK_W-1:0] row_blk,
    input tag_t                                  free_tag,
    input logic     [   LANE_W-1:0]              free_phys,
    input logic     [ CDEPTH_W-1:0]              free_depth,
    input logic     [FEC_LANES-1:0]              free_perr,
    input logic                                  pick,
    input logic                                  pick_store,
    input logic                                  out_ready
`endif
);

  localparam int RING_ROWS = 128;
  localparam int RECORDS = 8;
  localparam int STORE_DEPTH = 32;
  localparam int CHECKS = 4;
  localparam int WAIT_W = $clog2(BOUND + 1);
  localparam int DEBT_W = $clog2(STALL_MAX + 2);

  // stimulus of the simulation run
`ifndef FORMAL
  logic                                  clk;
  logic                                  rst_n;
  logic                                  clear;
  fec_cfg_t                              fec_cfg;
  logic                                  row_valid;
  logic     [    ROW_W-1:0]              row_num;
  logic                                  row_am;
  logic     [FEC_LANES-1:0][BLOCK_W-1:0] row_blk;
  tag_t                                  free_tag;
  logic     [   LANE_W-1:0]              free_phys;
  logic     [ CDEPTH_W-1:0]              free_depth;
  logic     [FEC_LANES-1:0]              free_perr;
  logic                                  pick;
  logic                                  pick_store;
  logic                                  out_ready;
`endif

  // ==========================================================================
  // Followed codeword
  // ==========================================================================

  // The first codeword whose row 0 enters with pick high is followed, so any
  // codeword can be the followed one however long the run. Its chunk 0 tag,
  // lane and depth are free constants, which the proof leaves unreset.
  tag_t                t_tag_q;
  logic [  LANE_W-1:0] t_phys_q;
  logic [CDEPTH_W-1:0] t_depth_q;

`ifdef FORMAL
  always_ff @(posedge clk) begin
    t_tag_q   <= t_tag_q;
    t_phys_q  <= t_phys_q;
    t_depth_q <= t_depth_q;
  end
`endif

  // ==========================================================================
  // Rows
  // ==========================================================================

  // A row enters unless a clear drops it. Rows follow the order that the
  // regrouping expects, and the decoder keeps a codeword only when its rows
  // run from row 0 to row 19 without a gap or a clear.
  logic             enter;
  logic             in_seq;
  logic             legal_open_q;
  logic [ROW_W-1:0] legal_last_q;
  logic             legal_am_q;
  logic             seq_open_q;
  logic [ROW_W-1:0] seq_next_q;
  logic             commit_q;
  logic             commit;

  assign enter  = row_valid && !clear;
  assign in_seq = (row_num == '0) || (seq_open_q && row_num == seq_next_q);
  assign commit = commit_q && !clear;

  // Commits of the last LAG cycles, dropped by a clear. The search gives
  // each committed codeword its result exactly LAG cycles after the commit.
  logic [LAG-1:0] commit_line_q;
  logic           result_due;

  assign result_due = commit_line_q[LAG-1];

  // The followed codeword is started by its row 0, open while its rows
  // arrive, whole once the buffer has committed it, and killed when a clear
  // or a new row 0 cuts it before its last block has left.
  logic t_pick;
  logic t_started_q;
  logic t_open_q;
  logic t_commit_q;
  logic t_whole_q;
  logic t_killed_q;
  logic t_am_q;
  logic t_done;

  assign t_pick = row_valid && row_num == '0 && pick && !t_started_q;

  // Bit 0 of the chunk 0 tag marks the followed codeword. Bit 1 of every
  // other codeword tells whether its row 0 came after the followed one's.
  // Only row 0 of the followed codeword carries its values.
  fec_row_t row;

  always_comb begin
    row     = '0;
    row.am  = row_am;
    row.row = row_num;
    for (int x = 0; x < FEC_LANES; x++) begin
      row.chunk[x].blk   = row_blk[x];
      row.chunk[x].tag   = {free_tag[TAG_W-1:2], t_started_q ~^ t_tag_q[1], !t_tag_q[0]};
      row.chunk[x].phys  = free_phys;
      row.chunk[x].depth = free_depth;
      row.chunk[x].perr  = free_perr[x];
    end
    if (t_pick) begin
      row.chunk[0].tag   = t_tag_q;
      row.chunk[0].phys  = t_phys_q;
      row.chunk[0].depth = t_depth_q;
    end
  end

  // ==========================================================================
  // Unit under proof
  // ==========================================================================

  logic      out_valid;
  fec_word_t out;
  logic      mrk_valid;
  fec_mrk_t  mrk;
  fec_evt_t  evt;
  logic      restart;
  logic      perr;

  mtsu_fec_dec u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .fec_cfg  (fec_cfg),
      .row_valid(row_valid),
      .row      (row),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out      (out),
      .mrk_valid(mrk_valid),
      .mrk      (mrk),
      .evt      (evt),
      .restart  (restart),
      .perr     (perr)
  );

  // ==========================================================================
  // Blocks
  // ==========================================================================

  logic      fire;
  logic      stall;
  logic      write;
  fec_word_t write_word;
  logic      out_seen;
  logic      write_done;
  logic      write_seen;

  assign fire       = out_valid && out_ready;
  assign stall      = out_valid && !out_ready;
  assign write      = u_dut.u_buffer.cut_valid && !clear;
  assign write_word = u_dut.u_buffer.cut_word;

  // blocks leaving the decoder
  mtsu_fec_dec_order u_out (
      .clk     (clk),
      .rst_n   (rst_n),
      .valid   (fire),
      .word    (out),
      .t_tag   (t_tag_q),
      .t_phys  (t_phys_q),
      .t_depth (t_depth_q),
      .t_am    (t_am_q),
      .t_whole (t_whole_q),
      .t_killed(t_killed_q),
      .done    (t_done),
      .seen    (out_seen)
  );

  // blocks written to the block store
  mtsu_fec_dec_order u_write (
      .clk     (clk),
      .rst_n   (rst_n),
      .valid   (write),
      .word    (write_word),
      .t_tag   (t_tag_q),
      .t_phys  (t_phys_q),
      .t_depth (t_depth_q),
      .t_am    (t_am_q),
      .t_whole (t_whole_q),
      .t_killed(t_killed_q),
      .done    (write_done),
      .seen    (write_seen)
  );

  // Block store and output FIFO. Writes and transfers are numbered from the
  // last clear, and the first write with pick_store high is followed to the
  // output, where it must be the transfer of the same number, unchanged.
  logic      [NUM_W-1:0] writes_q;
  logic      [NUM_W-1:0] reads_q;
  logic                  s_taken_q;
  logic                  s_killed_q;
  logic                  s_done_q;
  logic      [NUM_W-1:0] s_num_q;
  fec_word_t             s_word_q;
  logic                  read;

  assign read = fire && !clear;

  // Output stalls less idle input cycles. Every idle input cycle lets the
  // decoder catch up by one block, so the count is floored at zero.
  logic [DEBT_W-1:0] debt_q;
  logic [DEBT_W-1:0] debt_next;

  always_comb begin
    debt_next = debt_q;
    if (stall && row_valid) begin
      debt_next = debt_q + 1'b1;
    end else if (!stall && !row_valid && debt_q != '0) begin
      debt_next = debt_q - 1'b1;
    end
  end

  // Cycles since the followed row 0, less the cycles in which its own rows
  // paused and those in which the output stalled.
  logic [WAIT_W-1:0] t_wait_q;
  logic              t_counted;

  assign t_counted = t_started_q && !t_done && !t_killed_q && !(t_open_q && !row_valid) && !stall;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      legal_open_q  <= 1'b0;
      legal_last_q  <= '0;
      legal_am_q    <= 1'b0;
      seq_open_q    <= 1'b0;
      seq_next_q    <= '0;
      commit_q      <= 1'b0;
      commit_line_q <= '0;
      t_started_q   <= 1'b0;
      t_open_q      <= 1'b0;
      t_commit_q    <= 1'b0;
      t_whole_q     <= 1'b0;
      t_killed_q    <= 1'b0;
      t_am_q        <= 1'b0;
      t_wait_q      <= '0;
      debt_q        <= '0;
      writes_q      <= '0;
      reads_q       <= '0;
      s_taken_q     <= 1'b0;
      s_killed_q    <= 1'b0;
      s_done_q      <= 1'b0;
      s_num_q       <= '0;
    end else begin
      // row order
      if (clear) begin
        legal_open_q <= 1'b0;
        seq_open_q   <= 1'b0;
      end else if (row_valid) begin
        legal_open_q <= int'(row_num) != CW_ROWS - 1;
        legal_last_q <= row_num;
        if (row_num == '0 || !legal_open_q) begin
          legal_am_q <= row_am;
        end
        if (in_seq) begin
          seq_open_q <= int'(row_num) != CW_ROWS - 1;
          seq_next_q <= row_num + 1'b1;
        end
      end
      commit_q      <= enter && in_seq && int'(row_num) == CW_ROWS - 1;
      commit_line_q <= clear ? '0 : {commit_line_q[LAG-2:0], commit};

      // followed codeword in
      t_commit_q    <= 1'b0;
      if (enter && t_pick) begin
        t_started_q <= 1'b1;
        t_open_q    <= 1'b1;
        t_am_q      <= row_am;
      end else if (enter && t_open_q && row_num == '0) begin
        t_open_q   <= 1'b0;
        t_killed_q <= 1'b1;
      end else if (enter && t_open_q && in_seq && int'(row_num) == CW_ROWS - 1) begin
        t_open_q   <= 1'b0;
        t_commit_q <= 1'b1;
      end
      if (t_commit_q && !clear) begin
        t_whole_q <= 1'b1;
      end
      if (clear && t_started_q && !t_done) begin
        t_open_q   <= 1'b0;
        t_killed_q <= 1'b1;
      end

      // wait and stalls
      if (t_counted && int'(t_wait_q) < BOUND) begin
        t_wait_q <= t_wait_q + 1'b1;
      end
      debt_q <= clear ? '0 : debt_next;

      // block store
      if (clear) begin
        writes_q <= '0;
        reads_q  <= '0;
      end else begin
        writes_q <= writes_q + NUM_W'(write);
        reads_q  <= reads_q + NUM_W'(read);
      end
      if (write && pick_store && !s_taken_q) begin
        s_taken_q <= 1'b1;
        s_num_q   <= writes_q;
      end
      if (clear && s_taken_q && !s_done_q) begin
        s_killed_q <= 1'b1;
      end
      if (read && s_taken_q && !s_killed_q && reads_q == s_num_q) begin
        s_done_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (write && pick_store && !s_taken_q) begin
      s_word_q <= write_word;
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  logic legal_row;
  logic bound_ok;
  logic ring_ok;
  logic record_ok;
  logic store_room_ok;
  logic check_room_ok;
  logic verdict_ok;
  logic lag_ok;
  logic store_count_ok;
  logic store_order_ok;
  logic track_ok;

  // rows in order within a codeword, one marker flag for all its rows
  assign legal_row = !row_valid
                  || (int'(row_num) < CW_ROWS
                  && (clear || !legal_open_q || row_num == '0
                  || (row_num == legal_last_q + 1'b1 && row_am == legal_am_q)));

  assign bound_ok = int'(t_wait_q) < BOUND;

  // no row written over an unread row, no record over a held one, and no
  // block or check result over a waiting one
  assign ring_ok = !u_dut.u_buffer.row_take
                || int'(u_dut.u_buffer.ring_count_q) + int'(u_dut.u_buffer.in_row_q.row) < RING_ROWS;
  assign record_ok = !u_dut.u_buffer.rec_open || int'(u_dut.u_buffer.rec_count_q) < RECORDS;
  assign store_room_ok = !u_dut.u_buffer.cut_valid
                      || int'(u_dut.u_buffer.out_count_q) < STORE_DEPTH;
  assign check_room_ok = !u_dut.u_buffer.check_push || int'(u_dut.u_buffer.check_count_q) < CHECKS;

  // a verdict only for a codeword whose rows are all stored, and exactly
  // LAG cycles after its commit
  assign verdict_ok = !u_dut.res_valid || clear
                   || u_dut.u_buffer.verdict_q != u_dut.u_buffer.alloc_q;
  assign lag_ok = clear || (u_dut.res_valid == result_due);

  // the block store and output FIFO pass blocks in write order, unchanged
  assign store_count_ok = !read || reads_q < writes_q;
  assign store_order_ok = !read || !s_taken_q || s_killed_q || s_done_q || reads_q != s_num_q
                       || (out.idx == s_word_q.idx && out.am == s_word_q.am
                       && out.tag == s_word_q.tag && out.phys == s_word_q.phys
                       && out.depth == s_word_q.depth);

  // tracking state that every run from reset keeps
  assign track_ok = (t_started_q || (!t_open_q && !t_commit_q && !t_whole_q && !t_killed_q))
                 && (!t_open_q || (!t_whole_q && !t_commit_q))
                 && (!t_commit_q || !t_whole_q)
                 && (!s_done_q || s_taken_q)
                 && (!s_taken_q || s_killed_q || s_done_q || reads_q <= s_num_q);

`ifdef FORMAL
  logic init_q = 1'b1;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  // environment
  f_reset_first :
  assume property (@(posedge clk) !init_q || !rst_n);
  f_reset_once :
  assume property (@(posedge clk) MID_RESET || init_q || rst_n);
  f_row_legal :
  assume property (@(posedge clk) !rst_n || legal_row);
  f_stall_debt :
  assume property (@(posedge clk) !rst_n || clear || int'(debt_next) <= STALL_MAX);

  // With the search cut out, its results are free and one at a time, only
  // for a codeword that the buffer holds whole and has no verdict for, and
  // in the lagged tasks exactly LAG cycles after its commit.
  f_result_owed :
  assume property (@(posedge clk) !CUT || !rst_n || verdict_ok);
  f_result_lag :
  assume property (@(posedge clk) !CUT_LAG || !rst_n || lag_ok);

  // nothing lost in the buffer
  f_ring_room :
  assert property (@(posedge clk) !rst_n || clear || ring_ok);
  f_record_room :
  assert property (@(posedge clk) !rst_n || clear || record_ok);
  f_store_room :
  assert property (@(posedge clk) !rst_n || clear || store_room_ok);
  f_check_room :
  assert property (@(posedge clk) !rst_n || clear || check_room_ok);

  // results
  f_verdict :
  assert property (@(posedge clk) !rst_n || verdict_ok);
  f_lag :
  assert property (@(posedge clk) !rst_n || lag_ok);

  // block store order
  f_store_count :
  assert property (@(posedge clk) !rst_n || store_count_ok);
  f_store_order :
  assert property (@(posedge clk) !rst_n || store_order_ok);

  f_harness :
  assert property (@(posedge clk) !rst_n || track_ok);
`else
  a_bound :
  assert property (@(posedge clk) disable iff (!rst_n) t_counted |-> int'(t_wait_q) < BOUND - 1);
  a_ring_room :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
    u_dut.u_buffer.row_take |->
      int'(u_dut.u_buffer.ring_count_q) + int'(u_dut.u_buffer.in_row_q.row) < RING_ROWS);
  a_record_room :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
    u_dut.u_buffer.rec_open |-> int'(u_dut.u_buffer.rec_count_q) < RECORDS);
  a_store_room :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
    u_dut.u_buffer.cut_valid |-> int'(u_dut.u_buffer.out_count_q) < STORE_DEPTH);
  a_check_room :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
    u_dut.u_buffer.check_push |-> int'(u_dut.u_buffer.check_count_q) < CHECKS);
  a_verdict :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
    u_dut.res_valid |-> u_dut.u_buffer.verdict_q != u_dut.u_buffer.alloc_q);
  a_lag :
  assert property (@(posedge clk) disable iff (!rst_n || clear) u_dut.res_valid == result_due);
  a_store_count :
  assert property (@(posedge clk) disable iff (!rst_n) read |-> reads_q < writes_q);
  a_store_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    read && s_taken_q && !s_killed_q && !s_done_q && reads_q == s_num_q |->
      out.idx == s_word_q.idx && out.am == s_word_q.am && out.tag == s_word_q.tag
      && out.phys == s_word_q.phys && out.depth == s_word_q.depth);
  a_harness :
  assert property (@(posedge clk) disable iff (!rst_n) track_ok);
  a_row_legal :
  assert property (@(posedge clk) disable iff (!rst_n) legal_row);

  // ==========================================================================
  // Random stimulus
  // ==========================================================================

  localparam int EPOCH = 4000;

  int   cycle = 0;
  int   codewords_in = 0;
  int   followed_index = 0;
  int   row_mode = 0;
  int   ready_mode = 0;
  int   next_row = 0;
  logic marker = 1'b0;

  int   blocks_out = 0;
  int   codewords_out = 0;
  int   followed_done = 0;
  int   followed_killed = 0;
  int   wait_max = 0;
  int   debt_peak = 0;
  int   ring_peak = 0;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  logic t_done_q;
  int   store_followed = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (fire) begin
        blocks_out++;
        if (int'(out.idx) == CW_XC - 1) begin
          codewords_out++;
        end
      end
      if (t_done && !t_done_q) begin
        followed_done++;
        wait_max = (int'(t_wait_q) > wait_max) ? int'(t_wait_q) : wait_max;
      end
      if (t_started_q && !t_killed_q && !t_done && (clear || (enter && t_open_q && row_num == '0))) begin
        followed_killed++;
      end
      if (read && s_taken_q && !s_killed_q && !s_done_q && reads_q == s_num_q) begin
        store_followed++;
      end
      debt_peak = (int'(debt_q) > debt_peak) ? int'(debt_q) : debt_peak;
      ring_peak = (int'(u_dut.u_buffer.ring_count_q) > ring_peak) ?
                  int'(u_dut.u_buffer.ring_count_q) : ring_peak;
    end
    t_done_q <= rst_n && t_done;
  end

  // One row a cycle at most, in order, with pauses that depend on the mode:
  // back to back, the line rate of 20 rows in 29 cycles, or random gaps.
  task automatic drive_row();
    case (row_mode)
      0: row_valid = 1'b1;
      1: row_valid = (cycle % 29) < 20;
      default: row_valid = ($urandom_range(99) < 70);
    endcase
    if (row_valid && next_row != 0 && $urandom_range(999) == 0) begin
      next_row = 0;
    end
    row_num = ROW_W'(next_row);
    if (next_row == 0) begin
      marker = ($urandom_range(3) == 0);
    end
    row_am = marker;
    for (int x = 0; x < FEC_LANES; x++) begin
      row_blk[x] = {$urandom, $urandom, $urandom};
    end
    free_tag   = tag_t'({$urandom, $urandom});
    free_phys  = LANE_W'($urandom);
    free_depth = CDEPTH_W'($urandom);
    free_perr  = FEC_LANES'($urandom);
    pick       = (codewords_in == followed_index);
    pick_store = ($urandom_range(299) == 0);
    if (row_valid) begin
      if (next_row == 0) begin
        codewords_in++;
      end
      next_row = (next_row + 1) % CW_ROWS;
    end
  endtask

  // Output stalls, kept within the debt that the proof assumes.
  task automatic drive_ready();
    case (ready_mode)
      0: out_ready = 1'b1;
      1: out_ready = ($urandom_range(3) != 0);
      default: out_ready = ((cycle / 100) % 3 != 0) || ($urandom_range(9) == 0);
    endcase
    if (out_valid && row_valid && int'(debt_q) >= STALL_MAX) begin
      out_ready = 1'b1;
    end
  endtask

  task automatic new_epoch();
    followed_index = $urandom_range(12);
    row_mode       = $urandom_range(2);
    ready_mode     = $urandom_range(2);
    codewords_in   = 0;
    t_tag_q        = tag_t'({$urandom, $urandom});
    t_phys_q       = LANE_W'($urandom);
    t_depth_q      = CDEPTH_W'($urandom);
  endtask

  initial begin
    new_epoch();
    rst_n      = 1'b0;
    clear      = 1'b0;
    fec_cfg    = '0;
    row_valid  = 1'b0;
    row_num    = '0;
    row_am     = 1'b0;
    row_blk    = '0;
    free_tag   = '0;
    free_phys  = '0;
    free_depth = '0;
    free_perr  = '0;
    pick       = 1'b0;
    pick_store = 1'b0;
    out_ready  = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      fec_cfg = fec_cfg_t'($urandom);
      if ((cycle % EPOCH) == EPOCH - 1) begin
        rst_n = 1'b0;
        next_row = $urandom_range(CW_ROWS - 1);
        new_epoch();
      end else begin
        rst_n = 1'b1;
      end
      clear = ($urandom_range(799) == 0);
      drive_row();
      drive_ready();
    end
    @(negedge clk);
    if ((followed_done == 0) || (followed_killed == 0) || (store_followed == 0)) begin
      $error("no followed codeword was delivered or killed, or no store block followed");
    end
    $display("mtsu_fec_dec_props: %0d blocks, %0d codewords out, %0d followed, %0d killed",
             blocks_out, codewords_out, followed_done, followed_killed);
    $display("mtsu_fec_dec_props: %0d followed store blocks", store_followed);
    $display("mtsu_fec_dec_props: longest wait %0d, debt peak %0d, ring peak %0d rows", wait_max,
             debt_peak, ring_peak);
    $finish;
  end
`endif

endmodule
