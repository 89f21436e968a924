// ============================================================================
// mtsu_pcs_decode.sv : marker removal, descrambling and 64b/66b decode
// ============================================================================

module mtsu_pcs_decode
  import mtsu_pkg::*;
#(
  parameter cfg_t CFG = CFG_DEFAULT
) (
  input logic clk,
  input logic rst_n,

  input  logic      in_valid,
  output logic      in_ready,
  input  dsk_word_t in_word,
  input  logic      aligned,
  input  logic      fault,

  input  logic      fec_mode,
  input  logic      restart,
  input  logic      fec_valid,
  output logic      fec_ready,
  input  fec_word_t fec_word,
  input  logic      fec_mrk_valid,
  input  fec_mrk_t  fec_mrk,

  output logic       start_valid,
  output start_rec_t start,
  output logic       mrk_valid,
  output mrk_word_t  mrk,
  output logic       out_valid,
  output dec_word_t  out,
  output logic [BLK_ERR_W-1:0] blk_err,
  output logic       cancel
);

  localparam int FIFO_DEPTH = 2;
  localparam int BLK_IDX_W = $clog2(WORD_BLOCKS);
  localparam int BYTES_W = 3;
  localparam int CTL_CODE_W = 7;
  localparam int CODES = 8;
  localparam int TYPE_W = 8;

  localparam logic [CTL_CODE_W-1:0] CODE_IDLE = 7'h00;
  localparam logic [CTL_CODE_W-1:0] CODE_LPI = 7'h06;

  // one FIFO entry, from either input
  typedef struct packed {
    block_t              blk;
    tag_t                tag;
    logic [LANE_W-1:0]   phys;
    logic [CDEPTH_W-1:0] depth;
    logic [APOS_W-1:0]   pos;
    logic                perr;
    logic                fault;
  } entry_blk_t;

  typedef struct packed {
    logic                         fec;
    logic                         marker;
    logic [WORDIDX_W-1:0]         word;
    entry_blk_t [WORD_BLOCKS-1:0] blk;
  } entry_t;

  typedef enum logic [2:0] {
    CLS_NONE,
    CLS_DATA,
    CLS_IDLE,
    CLS_START,
    CLS_TERM,
    CLS_ERR
  } cls_e;

  // ==========================================================================
  // Mode and abort
  // ==========================================================================

  logic run_q;
  logic pcs_run;
  logic fec_run;
  logic abort;
  logic aligned_q;
  logic fec_on_q;
  logic restart_q;

  // mode and restart registered together, off the port's input delay
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q     <= 1'b0;
      aligned_q <= 1'b0;
      fec_on_q  <= 1'b0;
      restart_q <= 1'b0;
    end else begin
      run_q     <= 1'b1;
      aligned_q <= aligned;
      fec_on_q  <= (CFG.fec != 0) && fec_mode;
      restart_q <= restart;
    end
  end

  assign abort   = fault || (aligned_q && !aligned) || restart_q;

  // Neither input is ready in the cycle of a restart's abort, because a word
  // taken then would be flushed with the old stream.
  assign pcs_run = run_q && !restart_q && !fec_on_q;
  assign fec_run = run_q && !restart_q && fec_on_q;

  // ==========================================================================
  // PCS input
  // ==========================================================================

  entry_t              pcs_entry;
  logic   [APOS_W-1:0] word_pos;

  // a PCS lane starts 66 aggregate bits after the one before it
  assign word_pos = APOS_W'(POS_PCS_BLOCK * WORD_BLOCKS) * APOS_W'(in_word.word);

  always_comb begin
    pcs_entry.fec    = 1'b0;
    pcs_entry.marker = in_word.marker;
    pcs_entry.word   = in_word.word;
    for (int i = 0; i < WORD_BLOCKS; i++) begin
      pcs_entry.blk[i].blk   = in_word.blk[i].blk;
      pcs_entry.blk[i].tag   = in_word.blk[i].tag;
      pcs_entry.blk[i].phys  = in_word.blk[i].phys;
      pcs_entry.blk[i].depth = CDEPTH_W'(in_word.blk[i].depth);
      pcs_entry.blk[i].pos   = word_pos + APOS_W'(POS_PCS_BLOCK * i);
      pcs_entry.blk[i].perr  = in_word.blk[i].perr;
      pcs_entry.blk[i].fault = in_word.blk[i].perr;
    end
  end

  // ==========================================================================
  // RS-FEC input
  // ==========================================================================

  logic   fec_out_valid;
  logic   fec_out_ready;
  entry_t fec_entry;

  if (CFG.fec != 0) begin : g_fec
    block_t [WORD_BLOCKS-1:0]               fec_blk;
    logic   [WORD_BLOCKS-1:0]               fec_perr;
    logic   [WORD_BLOCKS-1:0]               fec_fault;
    tag_t   [WORD_BLOCKS-1:0]               fec_tag;
    logic   [WORD_BLOCKS-1:0][  LANE_W-1:0] fec_phys;
    logic   [WORD_BLOCKS-1:0][CDEPTH_W-1:0] fec_depth;
    logic   [WORD_BLOCKS-1:0][  APOS_W-1:0] fec_pos;
    logic                                   fec_marker;

    mtsu_fec_transcode u_transcode (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (abort),
      .enable      (fec_run),
      .in_valid    (fec_valid),
      .in_ready    (fec_ready),
      .in_word     (fec_word),
      .in_mrk_valid(fec_mrk_valid),
      .in_mrk      (fec_mrk),
      .out_valid   (fec_out_valid),
      .out_ready   (fec_out_ready),
      .out_marker  (fec_marker),
      .out_blk     (fec_blk),
      .out_perr    (fec_perr),
      .out_fault   (fec_fault),
      .out_tag     (fec_tag),
      .out_phys    (fec_phys),
      .out_depth   (fec_depth),
      .out_pos     (fec_pos)
    );

    always_comb begin
      fec_entry.fec    = 1'b1;
      fec_entry.marker = fec_marker;
      fec_entry.word   = '0;
      for (int i = 0; i < WORD_BLOCKS; i++) begin
        fec_entry.blk[i].blk   = fec_blk[i];
        fec_entry.blk[i].tag   = fec_tag[i];
        fec_entry.blk[i].phys  = fec_phys[i];
        fec_entry.blk[i].depth = fec_depth[i];
        fec_entry.blk[i].pos   = fec_pos[i];
        fec_entry.blk[i].perr  = fec_perr[i];
        fec_entry.blk[i].fault = fec_fault[i];
      end
    end
  end else begin : g_no_fec
    assign fec_ready     = 1'b0;
    assign fec_out_valid = 1'b0;
    assign fec_entry     = '0;

    // the RS-FEC inputs are idle in a build without it
    logic unused_fec;
    assign unused_fec = ^{fec_valid, fec_word, fec_mrk_valid, fec_mrk, fec_out_ready, fec_run};
  end

  // ==========================================================================
  // Input FIFO
  // ==========================================================================

  // The FIFO keeps in_ready a register output while the decode stage stalls
  // for a split word.
  logic   fifo_in_valid;
  logic   fifo_in_ready;
  entry_t fifo_in;
  logic   head_valid;
  entry_t head;
  logic   pop;

  assign in_ready      = pcs_run && fifo_in_ready;
  assign fec_out_ready = fifo_in_ready;
  assign fifo_in_valid = fec_on_q ? fec_out_valid : (in_valid && in_ready);
  assign fifo_in       = fec_on_q ? fec_entry : pcs_entry;

  mtsu_fifo #(
    .WIDTH($bits(entry_t)),
    .DEPTH(FIFO_DEPTH)
  ) u_fifo (
    .clk      (clk),
    .rst_n    (rst_n),
    .flush    (abort),
    .in_valid (fifo_in_valid),
    .in_ready (fifo_in_ready),
    .in_data  (fifo_in),
    .out_valid(head_valid),
    .out_ready(pop),
    .out_data (head),
    // occupancy is not needed, in_ready already reflects it
    /* verilator lint_off PINCONNECTEMPTY */
    .count    ()
    /* verilator lint_on PINCONNECTEMPTY */
  );

  // ==========================================================================
  // Descramble and classify
  // ==========================================================================

  logic [WORD_BLOCKS-1:0][PAYLOAD_W-1:0] scrambled;
  logic [WORD_BLOCKS-1:0][PAYLOAD_W-1:0] plain;
  logic                                  synced;

  always_comb begin
    for (int i = 0; i < WORD_BLOCKS; i++) begin
      scrambled[i] = head.blk[i].blk.payload;
    end
  end

  mtsu_descrambler u_descrambler (
    .clk      (clk),
    .rst_n    (rst_n),
    .clear    (abort),
    .step     (pop && !head.marker),
    .scrambled(scrambled),
    .plain    (plain),
    .synced   (synced)
  );

  cls_e [WORD_BLOCKS-1:0]                head_cls;
  logic [WORD_BLOCKS-1:0][  BYTES_W-1:0] head_bytes;
  logic [WORD_BLOCKS-1:0]                head_closer;
  logic [WORD_BLOCKS-1:0]                head_cut_any;
  logic [WORD_BLOCKS-1:0][BLK_IDX_W-1:0] head_cut_at;

  logic [WORD_BLOCKS-1:0]                bad_code;

  // control codes other than idle and low-power idle decode as errors
  always_comb begin
    for (int i = 0; i < WORD_BLOCKS; i++) begin
      bad_code[i] = 1'b0;
      for (int c = 0; c < CODES; c++) begin
        if ((plain[i][TYPE_W+CTL_CODE_W*c+:CTL_CODE_W] != CODE_IDLE) &&
            (plain[i][TYPE_W+CTL_CODE_W*c+:CTL_CODE_W] != CODE_LPI)) begin
          bad_code[i] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int i = 0; i < WORD_BLOCKS; i++) begin
      head_bytes[i] = '0;
      if (head.blk[i].blk.hdr == HDR_DATA) begin
        head_cls[i] = CLS_DATA;
      end else if (head.blk[i].blk.hdr != HDR_CTRL) begin
        head_cls[i] = CLS_ERR;
      end else begin
        case (plain[i][TYPE_W-1:0])
          BT_IDLE:  head_cls[i] = bad_code[i] ? CLS_ERR : CLS_IDLE;
          BT_OSET:  head_cls[i] = CLS_IDLE;
          BT_START: head_cls[i] = CLS_START;
          BT_T0:    head_cls[i] = CLS_TERM;
          BT_T1: begin
            head_cls[i]   = CLS_TERM;
            head_bytes[i] = BYTES_W'(1);
          end
          BT_T2: begin
            head_cls[i]   = CLS_TERM;
            head_bytes[i] = BYTES_W'(2);
          end
          BT_T3: begin
            head_cls[i]   = CLS_TERM;
            head_bytes[i] = BYTES_W'(3);
          end
          BT_T4: begin
            head_cls[i]   = CLS_TERM;
            head_bytes[i] = BYTES_W'(4);
          end
          BT_T5: begin
            head_cls[i]   = CLS_TERM;
            head_bytes[i] = BYTES_W'(5);
          end
          BT_T6: begin
            head_cls[i]   = CLS_TERM;
            head_bytes[i] = BYTES_W'(6);
          end
          BT_T7: begin
            head_cls[i]   = CLS_TERM;
            head_bytes[i] = BYTES_W'(7);
          end
          default:  head_cls[i] = CLS_ERR;
        endcase
      end
    end

    // The first 58 payload bits after a restart descramble against an empty
    // history, so block 0 of the first word is ignored. A transcoded word
    // is ignored whole, since its restored type may come from that history.
    if (!synced) begin
      head_cls[0] = CLS_NONE;
      if (head.fec) begin
        head_cls = '{default: CLS_NONE};
      end
    end

    for (int i = 0; i < WORD_BLOCKS; i++) begin
      head_closer[i] = (head_cls[i] != CLS_DATA) && (head_cls[i] != CLS_NONE);
    end
  end

  // A part of a word may carry one eof and one sof, eof first. A part that
  // starts at block p ends before the first closing block that follows a
  // start in it. Every part start is precomputed so that the decode stage
  // only selects.
  logic [WORD_BLOCKS-1:0] seen_start;

  always_comb begin
    for (int p = 0; p < WORD_BLOCKS; p++) begin
      seen_start[p]   = 1'b0;
      head_cut_any[p] = 1'b0;
      head_cut_at[p]  = '0;
      for (int i = p; i < WORD_BLOCKS; i++) begin
        if (seen_start[p] && head_closer[i] && !head_cut_any[p]) begin
          head_cut_any[p] = 1'b1;
          head_cut_at[p]  = BLK_IDX_W'(i);
        end
        if (head_cls[i] == CLS_START) begin
          seen_start[p] = 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Decode stage registers
  // ==========================================================================

  logic                                  dec_valid_q;
  logic                                  dec_fec_q;
  logic                                  dec_marker_q;
  logic [  WORDIDX_W-1:0]                dec_word_q;
  cls_e [WORD_BLOCKS-1:0]                dec_cls_q;
  logic [WORD_BLOCKS-1:0][  BYTES_W-1:0] dec_bytes_q;
  logic [WORD_BLOCKS-1:0][PAYLOAD_W-1:0] dec_data_q;
  logic [WORD_BLOCKS-1:0]                dec_perr_q;
  logic [WORD_BLOCKS-1:0][   LANE_W-1:0] dec_phys_q;
  logic [WORD_BLOCKS-1:0][ CDEPTH_W-1:0] dec_depth_q;
  logic [WORD_BLOCKS-1:0][   APOS_W-1:0] dec_pos_q;
  logic [WORD_BLOCKS-1:0]                dec_fault_q;
  tag_t [WORD_BLOCKS-1:0]                dec_tag_q;
  logic [WORD_BLOCKS-1:0]                dec_cut_any_q;
  logic [WORD_BLOCKS-1:0][BLK_IDX_W-1:0] dec_cut_at_q;

  logic                                  hold;
  logic [  BLK_IDX_W-1:0]                part_q;

  assign pop = head_valid && !abort && (!dec_valid_q || !hold);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_valid_q   <= 1'b0;
      dec_marker_q  <= 1'b0;
      dec_cls_q     <= '{default: CLS_NONE};
      dec_cut_any_q <= '0;
    end else if (abort) begin
      dec_valid_q <= 1'b0;
    end else if (pop) begin
      dec_valid_q   <= 1'b1;
      dec_marker_q  <= head.marker;
      dec_cls_q     <= head_cls;
      dec_cut_any_q <= head_cut_any;
    end else if (!hold) begin
      dec_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (pop) begin
      dec_fec_q    <= head.fec;
      dec_word_q   <= head.word;
      dec_bytes_q  <= head_bytes;
      dec_data_q   <= plain;
      dec_cut_at_q <= head_cut_at;
      for (int i = 0; i < WORD_BLOCKS; i++) begin
        dec_perr_q[i]  <= head.blk[i].perr;
        dec_fault_q[i] <= head.blk[i].fault;
        dec_phys_q[i]  <= head.blk[i].phys;
        dec_depth_q[i] <= head.blk[i].depth;
        dec_pos_q[i]   <= head.blk[i].pos;
        dec_tag_q[i]   <= head.blk[i].tag;
      end
    end
  end

  // ==========================================================================
  // Frame decode
  // ==========================================================================

  logic                   open_q;
  logic                   bytes_q;
  logic                   perr_q;
  logic [      NUM_W-1:0] start_num_q;

  logic                   frame_word;
  logic                   cut;
  logic [  BLK_IDX_W-1:0] part_end;
  logic [WORD_BLOCKS-1:0] in_part;
  logic [WORD_BLOCKS-1:0] closes;
  logic [WORD_BLOCKS-1:0] starts;
  logic [WORD_BLOCKS-1:0] dv;
  logic [WORD_BLOCKS-1:0] stray;
  logic [  BLK_ERR_W-1:0] stray_count;

  logic                   eof;
  logic [  BLK_IDX_W-1:0] eof_blk;
  logic                   sof;
  logic [  BLK_IDX_W-1:0] sof_blk;
  logic                   close_bytes;
  logic                   close_perr;
  logic                   new_bytes;
  logic                   new_perr;
  logic                   part_bytes;
  logic                   part_perr;

  assign frame_word = dec_valid_q && !dec_marker_q;
  assign cut        = frame_word && dec_cut_any_q[part_q];
  assign part_end   = cut ? dec_cut_at_q[part_q] - 1'b1 : BLK_IDX_W'(WORD_BLOCKS - 1);
  assign hold       = cut;

  logic open_run;

  always_comb begin
    open_run = open_q;
    for (int i = 0; i < WORD_BLOCKS; i++) begin
      in_part[i] = frame_word && (BLK_IDX_W'(i) >= part_q) && (BLK_IDX_W'(i) <= part_end);
      closes[i]  = in_part[i] && open_run && (dec_cls_q[i] != CLS_DATA) &&
                   (dec_cls_q[i] != CLS_NONE);
      starts[i] = in_part[i] && (dec_cls_q[i] == CLS_START);
      dv[i] = in_part[i] && open_run && (dec_cls_q[i] == CLS_DATA);
      stray[i]   = in_part[i] && !open_run &&
                   ((dec_cls_q[i] == CLS_DATA) || (dec_cls_q[i] == CLS_TERM) ||
                    (dec_cls_q[i] == CLS_ERR));
      if (in_part[i]) begin
        open_run = starts[i] || (open_run && !closes[i]);
      end
    end
  end

  always_comb begin
    stray_count = '0;
    for (int i = 0; i < WORD_BLOCKS; i++) begin
      stray_count += BLK_ERR_W'(stray[i]);
    end
  end

  // one eof and one sof at most in a part
  always_comb begin
    eof     = 1'b0;
    eof_blk = '0;
    sof     = 1'b0;
    sof_blk = '0;
    for (int i = 0; i < WORD_BLOCKS; i++) begin
      if (closes[i]) begin
        eof     = 1'b1;
        eof_blk = BLK_IDX_W'(i);
      end
      if (starts[i]) begin
        sof     = 1'b1;
        sof_blk = BLK_IDX_W'(i);
      end
    end
  end

  // bytes and parity of the closing, the new and the continuing frame
  always_comb begin
    close_bytes = bytes_q;
    close_perr  = perr_q;
    new_bytes   = 1'b0;
    new_perr    = 1'b0;
    part_bytes  = 1'b0;
    part_perr   = 1'b0;
    for (int i = 0; i < WORD_BLOCKS; i++) begin
      if (in_part[i] && (BLK_IDX_W'(i) <= eof_blk)) begin
        close_perr  = close_perr || dec_perr_q[i];
        close_bytes = close_bytes || dv[i];
      end
      if (in_part[i] && sof && (BLK_IDX_W'(i) >= sof_blk)) begin
        new_perr  = new_perr || dec_perr_q[i];
        new_bytes = new_bytes || dv[i];
      end
      part_perr  = part_perr || (in_part[i] && dec_perr_q[i]);
      part_bytes = part_bytes || dv[i];
    end
    if ((dec_cls_q[eof_blk] == CLS_TERM) && (dec_bytes_q[eof_blk] != '0)) begin
      close_bytes = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      part_q      <= '0;
      open_q      <= 1'b0;
      bytes_q     <= 1'b0;
      perr_q      <= 1'b0;
      start_num_q <= '0;
    end else if (abort) begin
      part_q  <= '0;
      open_q  <= 1'b0;
      bytes_q <= 1'b0;
      perr_q  <= 1'b0;
    end else if (frame_word) begin
      part_q <= cut ? dec_cut_at_q[part_q] : '0;
      if (sof) begin
        open_q      <= 1'b1;
        bytes_q     <= new_bytes;
        perr_q      <= new_perr;
        start_num_q <= start_num_q + 1'b1;
      end else if (eof) begin
        open_q  <= 1'b0;
        bytes_q <= 1'b0;
        perr_q  <= 1'b0;
      end else if (open_q) begin
        bytes_q <= bytes_q || part_bytes;
        perr_q  <= perr_q || part_perr;
      end
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  logic abort_eof;

  assign abort_eof = abort && open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid   <= 1'b0;
      start_valid <= 1'b0;
      mrk_valid   <= 1'b0;
      blk_err     <= '0;
      cancel      <= 1'b0;
    end else begin
      out_valid   <= abort ? abort_eof : frame_word;
      start_valid <= !abort && sof;
      mrk_valid   <= !abort && dec_valid_q && dec_marker_q;
      blk_err     <= abort ? '0 : stray_count;
      cancel      <= abort ? (abort_eof && !bytes_q) : (eof && !close_bytes);
    end
  end

  always_ff @(posedge clk) begin
    // terminate bytes move down past the block type
    for (int i = 0; i < WORD_BLOCKS; i++) begin
      if (dec_cls_q[i] == CLS_TERM) begin
        out.data[i] <= {TYPE_W'(0), dec_data_q[i][PAYLOAD_W-1:TYPE_W]};
      end else begin
        out.data[i] <= dec_data_q[i];
      end
    end
    out.dv         <= abort ? '0 : dv;
    out.eof        <= abort ? abort_eof : eof;
    out.eof_blk    <= abort ? '0 : eof_blk;
    out.eof_bytes  <= (abort || (dec_cls_q[eof_blk] != CLS_TERM)) ? '0 : dec_bytes_q[eof_blk];
    out.eof_err    <= abort || (dec_cls_q[eof_blk] != CLS_TERM);
    out.eof_perr   <= abort ? perr_q : close_perr;
    out.eof_cancel <= abort ? !bytes_q : !close_bytes;
    out.sof        <= !abort && sof;
    out.sof_blk    <= sof_blk;
    out.sof_num    <= start_num_q;

    start.num      <= start_num_q;
    start.lane     <= dec_fec_q ? '0 : {dec_word_q, sof_blk};
    start.phys     <= dec_phys_q[sof_blk];
    start.tag      <= dec_tag_q[sof_blk];
    start.depth    <= dec_depth_q[sof_blk];
    start.pos      <= dec_pos_q[sof_blk];
    start.fault    <= dec_fault_q[sof_blk];

    mrk.word       <= dec_word_q;
    mrk.perr       <= dec_perr_q;
    mrk.phys       <= dec_phys_q;
    mrk.depth      <= dec_depth_q;
    mrk.tag        <= dec_tag_q;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // verible-verilog-format: off
`ifndef SYNTHESIS
  logic                   chk_open_q;
  logic                   chk_bytes_q;
  logic [      NUM_W-1:0] chk_num_q;
  logic [WORD_BLOCKS-1:0] chk_before_eof;
  logic [WORD_BLOCKS-1:0] chk_after_sof;
  logic                   chk_close_bytes;

  always_comb begin
    for (int i = 0; i < WORD_BLOCKS; i++) begin
      chk_before_eof[i] = out.dv[i] && (i < int'(out.eof_blk));
      chk_after_sof[i]  = out.dv[i] && (i > int'(out.sof_blk));
    end
    chk_close_bytes = chk_bytes_q || (|chk_before_eof) || (out.eof_bytes != '0);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_open_q  <= 1'b0;
      chk_bytes_q <= 1'b0;
      chk_num_q   <= '0;
    end else begin
      if (out_valid) begin
        chk_open_q <= out.sof || (chk_open_q && !out.eof);
        if (out.sof) begin
          chk_bytes_q <= |chk_after_sof;
        end else if (out.eof) begin
          chk_bytes_q <= 1'b0;
        end else begin
          chk_bytes_q <= chk_bytes_q || (|out.dv);
        end
      end
      if (start_valid) begin
        chk_num_q <= chk_num_q + 1'b1;
      end
    end
  end

  a_in_stable :
  assert property (@(posedge clk) disable iff (!rst_n || abort)
    in_valid && !in_ready |=> in_valid && $stable(
    in_word
  ));

  a_one_input :
  assert property (@(posedge clk) disable iff (!rst_n) !(in_ready && fec_ready));

  // verilog_format: off
  a_mode_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
    $past(rst_n) |-> fec_on_q == ((CFG.fec != 0) && $past(fec_mode)) && restart_q == $past(restart));
  // verilog_format: on

  a_restart_not_ready :
  assert property (@(posedge clk) disable iff (!rst_n) restart_q |-> !in_ready && !fec_ready);

  a_fec_input_idle :
  assert property (@(posedge clk) disable iff (!rst_n) fec_on_q |-> !in_ready);

  // a start in the abort cycle of a restart still belongs to the old mode
  a_fec_lane_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    start_valid && fec_on_q && !restart_q |-> start.lane == '0);

  a_ready_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n) !run_q |-> !in_ready);

  a_start_with_sof :
  assert property (@(posedge clk) disable iff (!rst_n) start_valid == (out_valid && out.sof));

  a_start_consecutive :
  assert property (@(posedge clk) disable iff (!rst_n)
    start_valid |-> (start.num == chk_num_q) && (out.sof_num == start.num));

  a_eof_needs_open :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && out.eof |-> chk_open_q);

  a_sof_closes_open :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && out.sof && chk_open_q |-> out.eof);

  a_eof_before_sof :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && out.eof && out.sof |-> out.eof_blk <= out.sof_blk);

  a_cancel_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && out.eof |-> out.eof_cancel == !chk_close_bytes);

  a_cancel_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
    cancel == (out_valid && out.eof && out.eof_cancel));

  a_no_mrk_with_frame :
  assert property (@(posedge clk) disable iff (!rst_n) mrk_valid |-> !out_valid && !start_valid);

  a_one_event_per_part :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(starts) && $onehot0(closes));

  for (genvar i = 0; i < WORD_BLOCKS; i++) begin : g_check
    a_dv_in_frame :
    assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && out.dv[i] |->
        (chk_open_q && (!out.eof || (i < int'(out.eof_blk)))) ||
        (out.sof && (i > int'(out.sof_blk))));
  end
`endif
  // verible-verilog-format: on

endmodule
