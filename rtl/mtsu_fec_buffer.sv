// ============================================================================
// mtsu_fec_buffer.sv : RS-FEC codeword buffer and correction
// ============================================================================

module mtsu_fec_buffer
  import mtsu_pkg::*;
#(
    parameter  int RING_ROWS = 128,
    parameter  int RECORDS   = 8,
    localparam int ROW_SYMS  = 28
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic bypass_ind,

    input logic     row_valid,
    input fec_row_t row,

    input logic                res_valid,
    input fec_fix_t [RS_T-1:0] res_fix,
    input logic     [RS_T-1:0] res_fix_valid,
    input logic                res_uncorrectable,

    output logic      out_valid,
    input  logic      out_ready,
    output fec_word_t out,
    output logic      mrk_valid,
    output fec_mrk_t  mrk,
    output logic      perr
);

  localparam int RING_W = $clog2(RING_ROWS);
  localparam int RING_CNT_W = $clog2(RING_ROWS + 1);
  localparam int REC_W = $clog2(RECORDS);
  localparam int REC_CNT_W = $clog2(RECORDS + 1);
  localparam int PAR_GROUPS = 8;
  localparam int PAR_BITS = ROW_BITS / PAR_GROUPS;
  localparam int OUT_DEPTH = 32;
  localparam int OUT_W = $clog2(OUT_DEPTH);
  localparam int OUT_CNT_W = $clog2(OUT_DEPTH + 1);
  localparam int SKID_DEPTH = 3;
  localparam int SKID_CNT_W = $clog2(SKID_DEPTH + 1);
  localparam int CHECKS = 4;
  localparam int CHK_W = $clog2(CHECKS);
  localparam int CHK_CNT_W = $clog2(CHECKS + 1);
  localparam int MRK_DEPTH = 4;
  localparam int MRK_CNT_W = $clog2(MRK_DEPTH + 1);
  localparam int STAGES = 3;
  localparam int POS_W = 10;

  typedef struct packed {
    logic [PAR_GROUPS-1:0] par;
    logic [ROW_BITS-1:0]   data;
  } entry_t;

  typedef struct packed {
    logic      last;
    fec_word_t word;
  } out_entry_t;

  localparam int ENTRY_W = $bits(entry_t);
  localparam int OUT_ENTRY_W = $bits(out_entry_t);

  // even parity over groups of 33 bits
  function automatic logic [PAR_GROUPS-1:0] parity(input logic [ROW_BITS-1:0] data);
    logic [PAR_GROUPS-1:0] par;
    for (int p = 0; p < PAR_GROUPS; p++) begin
      par[p] = ^data[p*PAR_BITS+:PAR_BITS];
    end
    return par;
  endfunction

  // first codeword symbol of row q
  function automatic logic [POS_W-1:0] row_base(input int q);
    return POS_W'(FEC_LANES * ((q * BLOCK_W) / SYM_W));
  endfunction

  localparam int ROW_SPAN = 2 ** ROW_W;

  function automatic logic [ROW_SPAN-1:0][POS_W-1:0] row_base_table();
    logic [ROW_SPAN-1:0][POS_W-1:0] table_value;
    for (int q = 0; q < ROW_SPAN; q++) begin
      table_value[q] = (q < CW_ROWS) ? row_base(q) : '0;
    end
    return table_value;
  endfunction

  localparam logic [ROW_SPAN-1:0][POS_W-1:0] ROW_BASE = row_base_table();

  // ==========================================================================
  // Input register
  // ==========================================================================

  logic     in_valid_q;
  fec_row_t in_row_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_q <= 1'b0;
    end else if (clear) begin
      in_valid_q <= 1'b0;
    end else begin
      in_valid_q <= row_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (row_valid) begin
      in_row_q <= row;
    end
  end

  // ==========================================================================
  // Codeword records
  // ==========================================================================

  logic     [    REC_W-1:0]           rd_rec_q;
  logic     [    ROW_W-1:0]           rd_row_q;

  // A record is opened by row 0, gets its verdict from the search, and is
  // freed when its row 19 has passed the correction stage.
  logic     [    REC_W-1:0]           alloc_q;
  logic     [    REC_W-1:0]           verdict_q;
  logic     [    REC_W-1:0]           free_q;
  logic     [REC_CNT_W-1:0]           rec_count_q;
  logic     [  RECORDS-1:0]           rec_ready_q;
  logic     [  RECORDS-1:0]           rec_am_q;
  logic     [  RECORDS-1:0]           rec_err_q;
  logic     [  RECORDS-1:0]           rec_unc_q;
  fec_mrk_t [  RECORDS-1:0]           rec_mrk_q;
  fec_fix_t [  RECORDS-1:0][RS_T-1:0] rec_fix_q;
  logic     [  RECORDS-1:0][RS_T-1:0] rec_fix_valid_q;

  logic                               row_take;
  logic                               rec_open;
  logic                               rec_close;
  logic                               rec_free;
  logic                               rec_done;
  fec_mrk_t                           in_mrk;

  assign rec_open  = row_take && in_row_q.row == '0;
  assign rec_close = row_take && int'(in_row_q.row) == CW_ROWS - 1;

  always_comb begin
    for (int x = 0; x < FEC_LANES; x++) begin
      in_mrk.tag[x]   = in_row_q.chunk[x].tag;
      in_mrk.phys[x]  = in_row_q.chunk[x].phys;
      in_mrk.depth[x] = in_row_q.chunk[x].depth;
      in_mrk.perr[x]  = in_row_q.chunk[x].perr;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_q     <= '0;
      verdict_q   <= '0;
      free_q      <= '0;
      rec_count_q <= '0;
      rec_ready_q <= '0;
    end else if (clear) begin
      alloc_q     <= '0;
      verdict_q   <= '0;
      free_q      <= '0;
      rec_count_q <= '0;
      rec_ready_q <= '0;
    end else begin
      if (rec_close) begin
        alloc_q <= alloc_q + 1'b1;
      end
      if (res_valid) begin
        verdict_q <= verdict_q + 1'b1;
      end
      if (rec_free) begin
        free_q <= free_q + 1'b1;
      end
      rec_count_q <= rec_count_q + REC_CNT_W'(rec_close) - REC_CNT_W'(rec_free);

      for (int c = 0; c < RECORDS; c++) begin
        if (rec_open && alloc_q == REC_W'(c)) begin
          rec_ready_q[c] <= 1'b0;
        end else if (rec_done && rd_rec_q == REC_W'(c)) begin
          rec_ready_q[c] <= 1'b0;
        end else if (res_valid && verdict_q == REC_W'(c)) begin
          rec_ready_q[c] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < RECORDS; c++) begin
      if (rec_open && alloc_q == REC_W'(c)) begin
        rec_am_q[c]  <= in_row_q.am;
        rec_mrk_q[c] <= in_mrk;
      end
      if (res_valid && verdict_q == REC_W'(c)) begin
        rec_unc_q[c]       <= res_uncorrectable;
        rec_err_q[c]       <= res_uncorrectable && !bypass_ind;
        rec_fix_q[c]       <= res_fix;
        rec_fix_valid_q[c] <= res_fix_valid;
      end
    end
  end

  // ==========================================================================
  // Row ring
  // ==========================================================================

  // Row r of the open codeword goes to wr_ptr_q + r, and the codeword is
  // committed with its row 19. A row 0 restarts the open codeword in place,
  // and rows outside the sequence of an open codeword are dropped, so a
  // codeword cut off by a clear or a new row 0 leaves nothing behind. The
  // syndrome unit drops the same codewords.
  logic   [    RING_W-1:0] wr_ptr_q;
  logic   [    RING_W-1:0] waddr;
  logic   [    RING_W-1:0] rd_ptr_q;
  logic   [RING_CNT_W-1:0] ring_count_q;
  logic                    wr_open_q;
  logic   [     ROW_W-1:0] wr_next_q;
  logic                    ring_read;
  entry_t                  wr_entry;
  entry_t                  rd_entry;

  always_comb begin
    for (int x = 0; x < FEC_LANES; x++) begin
      wr_entry.data[x*BLOCK_W+:BLOCK_W] = in_row_q.chunk[x].blk;
    end
  end

  assign wr_entry.par = parity(wr_entry.data);
  assign row_take = in_valid_q && (in_row_q.row == '0 || (wr_open_q && in_row_q.row == wr_next_q));
  assign waddr = wr_ptr_q + RING_W'(in_row_q.row);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q     <= '0;
      rd_ptr_q     <= '0;
      ring_count_q <= '0;
      wr_open_q    <= 1'b0;
      wr_next_q    <= '0;
    end else if (clear) begin
      wr_ptr_q     <= '0;
      rd_ptr_q     <= '0;
      ring_count_q <= '0;
      wr_open_q    <= 1'b0;
      wr_next_q    <= '0;
    end else begin
      if (row_take) begin
        wr_open_q <= !rec_close;
        wr_next_q <= in_row_q.row + 1'b1;
      end
      if (rec_close) begin
        wr_ptr_q <= wr_ptr_q + RING_W'(CW_ROWS);
      end
      if (ring_read) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      ring_count_q <= ring_count_q + (rec_close ? RING_CNT_W'(CW_ROWS) : '0)
          - RING_CNT_W'(ring_read);
    end
  end

  mtsu_ram_1r1w #(
      .WIDTH(ENTRY_W),
      .DEPTH(RING_ROWS)
  ) u_ring (
      .clk  (clk),
      .we   (row_take),
      .waddr(waddr),
      .wdata(wr_entry),
      .re   (ring_read),
      .raddr(rd_ptr_q),
      .rdata(rd_entry)
  );

  // ==========================================================================
  // Read issue
  // ==========================================================================

  // A row is read only when every block it can give has a place in the
  // block store, counting the steps still in the pipeline.
  logic                 tail_open_q;
  logic [   STAGES-1:0] stage_valid_q;
  logic [OUT_CNT_W-1:0] out_count_q;
  logic                 room;
  logic                 issue_row;
  logic                 issue_flush;
  logic                 issue;

  assign room = int'(out_count_q) + $countones(stage_valid_q) < OUT_DEPTH;
  assign issue_row = room && rec_ready_q[rd_rec_q];
  assign rec_done = issue_row && int'(rd_row_q) == CW_ROWS - 1;
  assign issue_flush = room && tail_open_q && !issue_row;
  assign issue = issue_row || issue_flush;
  assign ring_read = issue_row;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_rec_q    <= '0;
      rd_row_q    <= '0;
      tail_open_q <= 1'b0;
    end else if (clear) begin
      rd_rec_q    <= '0;
      rd_row_q    <= '0;
      tail_open_q <= 1'b0;
    end else begin
      if (issue_row) begin
        if (int'(rd_row_q) == CW_ROWS - 1) begin
          rd_row_q <= '0;
          rd_rec_q <= rd_rec_q + 1'b1;
        end else begin
          rd_row_q <= rd_row_q + 1'b1;
        end
      end
      if (issue) begin
        tail_open_q <= issue_row && int'(rd_row_q) == CW_ROWS - 1;
      end
    end
  end

  // ==========================================================================
  // Read pipeline
  // ==========================================================================

  // stage 1 holds the RAM output, stage 2 the regrouped symbols, stage 3
  // the cut window
  logic             s1_flush_q;
  logic [ROW_W-1:0] s1_row_q;
  logic [REC_W-1:0] s1_rec_q;
  logic             s2_flush_q;
  logic [ROW_W-1:0] s2_row_q;
  logic [REC_W-1:0] s2_rec_q;
  logic             s2_perr_q;
  logic [REC_W-1:0] s3_rec_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q <= '0;
    end else if (clear) begin
      stage_valid_q <= '0;
    end else begin
      stage_valid_q <= {stage_valid_q[STAGES-2:0], issue};
    end
  end

  always_ff @(posedge clk) begin
    s1_flush_q <= issue_flush;
    s1_row_q   <= rd_row_q;
    s1_rec_q   <= rd_rec_q;
    s2_flush_q <= s1_flush_q;
    s2_row_q   <= s1_row_q;
    s2_rec_q   <= s1_rec_q;
    s2_perr_q  <= stage_valid_q[0] && !s1_flush_q && (parity(rd_entry.data) != rd_entry.par);
    s3_rec_q   <= s2_rec_q;
  end

  // ==========================================================================
  // Symbols and corrections
  // ==========================================================================

  fec_row_t                           rg_row;
  logic                               rg_out_valid;
  logic                               rg_out_first;
  logic                               rg_out_last;
  logic                               rg_out_wide;
  logic     [   POS_W-1:0]            rg_out_base;
  logic     [ROW_SYMS-1:0][SYM_W-1:0] rg_out_sym;

  always_comb begin
    rg_row     = '0;
    rg_row.am  = rec_am_q[s1_rec_q];
    rg_row.row = s1_row_q;
    for (int x = 0; x < FEC_LANES; x++) begin
      rg_row.chunk[x].blk = rd_entry.data[x*BLOCK_W+:BLOCK_W];
    end
  end

  mtsu_fec_regroup u_regroup (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (stage_valid_q[0] && !s1_flush_q),
      .in_row   (rg_row),
      .out_valid(rg_out_valid),
      .out_first(rg_out_first),
      .out_last (rg_out_last),
      .out_wide (rg_out_wide),
      .out_base (rg_out_base),
      .out_sym  (rg_out_sym)
  );

  // The place of each correction in the row is found a stage ahead, from
  // the row number, so the correction stage is only an AND-OR.
  logic [RS_T-1:0][ROW_SYMS-1:0] fix_hit_q;
  logic [RS_T-1:0][SYM_W-1:0]    fix_value_q;

  always_ff @(posedge clk) begin
    for (int f = 0; f < RS_T; f++) begin
      logic [POS_W-1:0] offset;
      offset = rec_fix_q[s1_rec_q][f].pos - ROW_BASE[s1_row_q];
      fix_value_q[f] <= rec_fix_q[s1_rec_q][f].value;
      fix_hit_q[f]   <= {ROW_SYMS{rec_fix_valid_q[s1_rec_q][f]}} & (ROW_SYMS'(1) << offset);
    end
  end

  logic [ROW_SYMS-1:0][SYM_W-1:0] fixed_sym;

  always_comb begin
    for (int k = 0; k < ROW_SYMS; k++) begin
      fixed_sym[k] = rg_out_sym[k];
      for (int f = 0; f < RS_T; f++) begin
        fixed_sym[k] ^= {SYM_W{fix_hit_q[f][k]}} & fix_value_q[f];
      end
    end
  end

  // ==========================================================================
  // Parity results
  // ==========================================================================

  // A codeword's blocks leave the block store only once all its rows have
  // been checked, so a parity error marks every block of the codeword.
  logic                 cw_perr_q;
  logic                 check_push;
  logic                 check_value;
  logic                 check_pop;
  logic [   CHECKS-1:0] check_perr_q;
  logic [    CHK_W-1:0] check_wr_q;
  logic [    CHK_W-1:0] check_rd_q;
  logic [CHK_CNT_W-1:0] check_count_q;
  logic                 perr_q;

  assign check_push  = stage_valid_q[1] && !s2_flush_q && int'(s2_row_q) == CW_ROWS - 1;
  assign check_value = cw_perr_q || s2_perr_q;
  assign rec_free    = check_push;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cw_perr_q     <= 1'b0;
      check_wr_q    <= '0;
      check_rd_q    <= '0;
      check_count_q <= '0;
      perr_q        <= 1'b0;
    end else if (clear) begin
      cw_perr_q     <= 1'b0;
      check_wr_q    <= '0;
      check_rd_q    <= '0;
      check_count_q <= '0;
      perr_q        <= 1'b0;
    end else begin
      if (stage_valid_q[1] && !s2_flush_q) begin
        cw_perr_q <= !check_push && check_value;
      end
      if (check_push) begin
        check_wr_q <= check_wr_q + 1'b1;
      end
      if (check_pop) begin
        check_rd_q <= check_rd_q + 1'b1;
      end
      check_count_q <= check_count_q + CHK_CNT_W'(check_push) - CHK_CNT_W'(check_pop);
      perr_q        <= check_push && check_value;
    end
  end

  always_ff @(posedge clk) begin
    if (check_push) begin
      check_perr_q[check_wr_q] <= check_value;
    end
  end

  assign perr = perr_q;

  // ==========================================================================
  // Cut
  // ==========================================================================

  logic      cut_valid;
  logic      cut_last;
  fec_word_t cut_word;
  fec_mrk_t  s2_mrk;

  assign s2_mrk = rec_mrk_q[s2_rec_q];

  mtsu_fec_cut u_cut (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (stage_valid_q[1]),
      .in_flush (s2_flush_q),
      .in_row   (s2_row_q),
      .in_sym   (fixed_sym),
      .in_am    (rec_am_q[s2_rec_q]),
      .in_err   (rec_err_q[s2_rec_q]),
      .in_bad   (rec_unc_q[s2_rec_q] || s2_mrk.perr[0]),
      .in_tag   (s2_mrk.tag[0]),
      .in_phys  (s2_mrk.phys[0]),
      .in_depth (s2_mrk.depth[0]),
      .out_valid(cut_valid),
      .out_last (cut_last),
      .out_word (cut_word)
  );

  // ==========================================================================
  // Block store
  // ==========================================================================

  // The last flag of every stored block is kept in flops as well, because
  // the check result is released when the last block is read, before the
  // RAM returns it.
  logic       [ OUT_DEPTH-1:0] out_last_q;
  logic       [     OUT_W-1:0] out_wr_q;
  logic       [     OUT_W-1:0] out_rd_q;
  logic                        out_read;
  logic                        out_read_q;
  logic                        out_perr_q;
  out_entry_t                  out_wr_entry;
  out_entry_t                  out_rd_entry;
  logic                        skid_in_valid;
  logic                        skid_in_ready;
  fec_word_t                   skid_in_word;
  logic       [SKID_CNT_W-1:0] skid_count;

  assign out_wr_entry.last = cut_last;
  assign out_wr_entry.word = cut_word;

  assign out_read = out_count_q != '0 && check_count_q != '0
      && int'(skid_count) + int'(out_read_q) < SKID_DEPTH;
  assign check_pop = out_read && out_last_q[out_rd_q];

  always_ff @(posedge clk) begin
    if (cut_valid) begin
      out_last_q[out_wr_q] <= cut_last;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_wr_q    <= '0;
      out_rd_q    <= '0;
      out_count_q <= '0;
      out_read_q  <= 1'b0;
    end else if (clear) begin
      out_wr_q    <= '0;
      out_rd_q    <= '0;
      out_count_q <= '0;
      out_read_q  <= 1'b0;
    end else begin
      if (cut_valid) begin
        out_wr_q <= out_wr_q + 1'b1;
      end
      if (out_read) begin
        out_rd_q <= out_rd_q + 1'b1;
      end
      out_count_q <= out_count_q + OUT_CNT_W'(cut_valid) - OUT_CNT_W'(out_read);
      out_read_q  <= out_read;
    end
  end

  always_ff @(posedge clk) begin
    if (out_read) begin
      out_perr_q <= check_perr_q[check_rd_q];
    end
  end

  mtsu_ram_1r1w #(
      .WIDTH(OUT_ENTRY_W),
      .DEPTH(OUT_DEPTH)
  ) u_store (
      .clk  (clk),
      .we   (cut_valid),
      .waddr(out_wr_q),
      .wdata(out_wr_entry),
      .re   (out_read),
      .raddr(out_rd_q),
      .rdata(out_rd_entry)
  );

  always_comb begin
    skid_in_valid    = out_read_q;
    skid_in_word     = out_rd_entry.word;
    skid_in_word.err = out_rd_entry.word.err || out_perr_q;
    skid_in_word.bad = out_rd_entry.word.bad || out_perr_q;
  end

  mtsu_fifo #(
      .WIDTH($bits(fec_word_t)),
      .DEPTH(SKID_DEPTH)
  ) u_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (clear),
      .in_valid (skid_in_valid),
      .in_ready (skid_in_ready),
      .in_data  (skid_in_word),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out),
      .count    (skid_count)
  );

  // ==========================================================================
  // Marker chunks
  // ==========================================================================

  logic                 mrk_in_ready;
  logic                 mrk_out_valid;
  logic                 mrk_pop;
  logic [MRK_CNT_W-1:0] mrk_count;

  mtsu_fifo #(
      .WIDTH($bits(fec_mrk_t)),
      .DEPTH(MRK_DEPTH)
  ) u_mrk (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (clear),
      .in_valid (cut_valid && cut_word.am),
      .in_ready (mrk_in_ready),
      .in_data  (rec_mrk_q[s3_rec_q]),
      .out_valid(mrk_out_valid),
      .out_ready(mrk_pop),
      .out_data (mrk),
      .count    (mrk_count)
  );

  // mrk_valid follows out_valid, so no path runs from out_ready to it
  assign mrk_valid = out_valid && out.am;
  assign mrk_pop   = mrk_valid && out_ready;

  logic unused_bits;
  assign unused_bits = ^{rg_out_first, rg_out_last, rg_out_wide, out_rd_entry.last, mrk_count};

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // rows in order within an open codeword
  a_row_order :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
    in_valid_q && wr_open_q && in_row_q.row != '0 |-> in_row_q.row == wr_next_q);
  a_ring_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
    row_take |-> int'(ring_count_q) + int'(in_row_q.row) < RING_ROWS);
  a_record_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
    rec_open |-> int'(rec_count_q) < RECORDS);
  // verdicts only for codewords whose rows are all stored
  a_verdict_order :
  assert property (@(posedge clk) disable iff (!rst_n || clear) res_valid |-> verdict_q != alloc_q);
  a_read_stored :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
    ring_read |-> ring_count_q != '0 && rec_count_q != '0);
  a_store_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
    cut_valid |-> int'(out_count_q) < OUT_DEPTH);
  a_check_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
    check_push |-> int'(check_count_q) < CHECKS);
  a_skid_room :
  assert property (@(posedge clk) disable iff (!rst_n || clear) skid_in_valid |-> skid_in_ready);
  a_mrk_room :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
    cut_valid && cut_word.am |-> mrk_in_ready);
  a_mrk_present :
  assert property (@(posedge clk) disable iff (!rst_n || clear) mrk_valid |-> mrk_out_valid);
  a_regroup_aligned :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
    stage_valid_q[1] && !s2_flush_q |-> rg_out_valid && rg_out_base == ROW_BASE[s2_row_q]);
  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
    out_valid && !out_ready |=> out_valid && $stable(
      out
  ));
`endif

endmodule
