// ============================================================================
// tb_pcs_decode.sv : descrambler, decoder and marker removal
// ============================================================================

`timescale 1ns / 1fs

module tb_pcs_decode;
  import mtsu_pkg::*;

  localparam int WATCHDOG = 400_000;
  localparam int VALID_PCT = 85;
  localparam int ERR_PCT_X10 = 8;
  localparam int PERR_PCT_X10 = 10;
  localparam int ROUNDS = 2500;
  localparam int FEC_WORDS = 8000;
  localparam int FEC_ERR_PCT_X10 = 6;
  localparam int FEC_BAD_PCT = 3;
  localparam int DIRECTED_PASSES = 3;
  localparam int CTRL_TYPES = 15;

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #0.87 clk = !clk;
  end

  logic       in_valid;
  logic       in_ready;
  dsk_word_t  in_word;
  logic       aligned;
  logic       fault;
  logic       start_valid;
  start_rec_t start;
  logic       mrk_valid;
  mrk_word_t  mrk;
  logic       out_valid;
  dec_word_t  out;
  logic [BLK_ERR_W-1:0] blk_err;
  logic       cancel;
  logic       fec_mode;
  logic       restart;
  logic       fec_valid;
  logic       fec_ready;
  fec_word_t  fec_word;
  logic       fec_mrk_valid;
  fec_mrk_t   fec_mrk;

  mtsu_pcs_decode u_dut (
    .clk          (clk),
    .rst_n        (rst_n),
    .in_valid     (in_valid),
    .in_ready     (in_ready),
    .in_word      (in_word),
    .aligned      (aligned),
    .fault        (fault),
    .fec_mode     (fec_mode),
    .restart      (restart),
    .fec_valid    (fec_valid),
    .fec_ready    (fec_ready),
    .fec_word     (fec_word),
    .fec_mrk_valid(fec_mrk_valid),
    .fec_mrk      (fec_mrk),
    .start_valid  (start_valid),
    .start        (start),
    .mrk_valid    (mrk_valid),
    .mrk          (mrk),
    .out_valid    (out_valid),
    .out          (out),
    .blk_err      (blk_err),
    .cancel       (cancel)
  );

  // ==========================================================================
  // Transmit side: blocks, scrambler and rounds
  // ==========================================================================

  typedef struct {
    dsk_word_t                             word;
    logic [WORD_BLOCKS-1:0][PAYLOAD_W-1:0] plain;
  } stim_t;

  typedef byte unsigned bytes_t[$];

  // a transcoded block as offered, with the blocks it was made from
  typedef struct {
    fec_word_t                             word;
    bit                                    mrk_valid;
    fec_mrk_t                              mrk;
    bit                                    clean;
    logic [57:0]                           hist;
    int                                    first;
    block_t [WORD_BLOCKS-1:0]              blk;
    logic [WORD_BLOCKS-1:0][PAYLOAD_W-1:0] plain;
  } fstim_t;

  block_t             tx_blocks               [$];
  stim_t              stim_q                  [$];
  fstim_t             fstim_q                 [$];
  logic        [57:0] scr_state = '0;
  int unsigned        tag_count = 0;
  int unsigned        rounds_since_marker = 0;
  int unsigned        rounds_sent = 0;
  int unsigned        tx_pulled = 0;
  bit                 fec_gen = 0;

  // every control type of a transcoded block, in no particular order
  localparam logic [7:0] CTRL_TYPE[CTRL_TYPES] = '{
    8'h1e,
    8'h2d,
    8'h33,
    8'h4b,
    8'h55,
    8'h66,
    8'h78,
    8'h87,
    8'h99,
    8'haa,
    8'hb4,
    8'hcc,
    8'hd2,
    8'he1,
    8'hff
  };

  function automatic block_t ctrl_block(input byte unsigned block_type, input logic [55:0] rest);
    block_t b;
    b.hdr     = HDR_CTRL;
    b.payload = {rest, block_type};
    return b;
  endfunction

  function automatic block_t idle_block();
    return ctrl_block(BT_IDLE, '0);
  endfunction

  function automatic logic [7:0] term_type(input int n);
    case (n)
      0:       return BT_T0;
      1:       return BT_T1;
      2:       return BT_T2;
      3:       return BT_T3;
      4:       return BT_T4;
      5:       return BT_T5;
      6:       return BT_T6;
      default: return BT_T7;
    endcase
  endfunction

  // one frame of len bytes, then a gap
  task automatic queue_frame(input int len, input int gap);
    block_t b;
    int     full;
    int     rest;
    full = len / 8;
    rest = len % 8;
    tx_blocks.push_back(ctrl_block(BT_START, 56'hd5_5555_5555_5555));
    for (int n = 0; n < full; n++) begin
      b.hdr     = HDR_DATA;
      b.payload = {$urandom, $urandom};
      tx_blocks.push_back(b);
    end
    b = ctrl_block(term_type(rest), '0);
    for (int m = 0; m < rest; m++) begin
      b.payload[8*(m+1)+:8] = 8'($urandom);
    end
    tx_blocks.push_back(b);
    for (int g = 0; g < gap; g++) begin
      tx_blocks.push_back(idle_block());
    end
  endtask

  // a transcoded block has one header bit, so no bad header in RS-FEC mode
  function automatic block_t corrupt_block(input block_t b);
    block_t c;
    c = b;
    case ($urandom_range(
      fec_gen ? 2 : 0, 4
    ))
      0:       c.hdr = 2'b00;
      1:       c.hdr = 2'b11;
      2:       c = ctrl_block(BT_IDLE, {8{7'h1e}});
      3:       c = ctrl_block(8'h2d, '0);
      default: c = idle_block();
    endcase
    return c;
  endfunction

  task automatic queue_traffic();
    int kind;
    kind = $urandom_range(0, 99);
    if (kind < 70) begin
      queue_frame($urandom_range(60, 200), $urandom_range(0, 2));
    end else if (kind < 85) begin
      queue_frame($urandom_range(0, 20), $urandom_range(0, 1));
    end else if (kind < 92) begin
      // starts back to back and empty frames
      repeat ($urandom_range(
        1, 4
      )) begin
        tx_blocks.push_back(ctrl_block(BT_START, 56'hd5_5555_5555_5555));
      end
      queue_frame(0, 0);
    end else begin
      repeat ($urandom_range(
        1, 6
      )) begin
        tx_blocks.push_back(idle_block());
      end
      tx_blocks.push_back(ctrl_block(BT_OSET, 56'h0000_0000_0000_9c));
    end
  endtask

  function automatic logic [PAYLOAD_W-1:0] scramble(input logic [PAYLOAD_W-1:0] plain);
    logic [PAYLOAD_W-1:0] s;
    for (int j = 0; j < PAYLOAD_W; j++) begin
      s[j]      = plain[j] ^ scr_state[58-39] ^ scr_state[0];
      scr_state = {s[j], scr_state[57:1]};
    end
    return s;
  endfunction

  function automatic dsk_blk_t wrap_block(input block_t b);
    dsk_blk_t d;
    d.blk         = b;
    d.tag.cycle   = CYCLE_W'(tag_count);
    d.tag.bit_ofs = BITOFS_W'($urandom);
    d.phys        = LANE_W'($urandom);
    d.depth       = DEPTH_W'($urandom);
    d.perr        = ($urandom_range(0, 999) < PERR_PCT_X10);
    tag_count++;
    return d;
  endfunction

  task automatic queue_round();
    stim_t st;
    bit    marker_round;

    marker_round        = rounds_since_marker >= 3 + $urandom_range(0, 3);
    rounds_since_marker = marker_round ? 0 : rounds_since_marker + 1;
    for (int w = 0; w < ROUND_WORDS; w++) begin
      st.word.marker = marker_round;
      st.word.word   = WORDIDX_W'(w);
      for (int i = 0; i < WORD_BLOCKS; i++) begin
        block_t b;
        if (marker_round) begin
          b.hdr       = HDR_CTRL;
          b.payload   = {$urandom, $urandom};
          st.plain[i] = b.payload;
        end else begin
          while (tx_blocks.size() == 0) begin
            queue_traffic();
          end
          b = tx_blocks.pop_front();
          tx_pulled++;
          if ($urandom_range(0, 999) < ERR_PCT_X10) begin
            b = corrupt_block(b);
          end
          st.plain[i] = b.payload;
          b.payload   = scramble(b.payload);
        end
        st.word.blk[i] = wrap_block(b);
      end
      stim_q.push_back(st);
    end
    rounds_sent++;
  endtask

  // ==========================================================================
  // Transmit side in RS-FEC mode: transcoder and codewords
  // ==========================================================================

  int unsigned                cw_slot = CW_XC;
  int unsigned                cw_since_marker = 0;
  bit                         cw_marker;
  tag_t                       cw_tag;
  logic        [  LANE_W-1:0] cw_phys;
  logic        [CDEPTH_W-1:0] cw_depth;
  bit                         cw_bad;
  int unsigned                fec_words_sent = 0;
  bit                         fec_corrupt = 1;

  // 256 scrambled payload bits with the 58 that precede them below
  function automatic logic [58+256-1:0] tx_stream(input logic [57:0] prior,
                                                  input block_t [WORD_BLOCKS-1:0] blk);
    logic [58+256-1:0] e;
    e[57:0] = prior;
    for (int i = 0; i < WORD_BLOCKS; i++) begin
      e[58+64*i+:64] = blk[i].payload;
    end
    return e;
  endfunction

  // the transmitter's transcoder, on scrambled blocks
  function automatic logic [XC_W-1:0] transcode(input block_t [WORD_BLOCKS-1:0] blk,
                                                output int first);
    logic [XC_W-1:0] xc;
    int              at;
    first = -1;
    for (int i = WORD_BLOCKS - 1; i >= 0; i--) begin
      if (blk[i].hdr == HDR_CTRL) begin
        first = i;
      end
    end
    xc = '0;
    if (first < 0) begin
      xc[0] = 1'b1;
      for (int i = 0; i < WORD_BLOCKS; i++) begin
        xc[1+64*i+:64] = blk[i].payload;
      end
      return xc;
    end
    xc[0] = 1'b0;
    for (int i = 0; i < WORD_BLOCKS; i++) begin
      xc[1+i] = blk[i].hdr[0];
    end
    at = 5;
    for (int i = 0; i < WORD_BLOCKS; i++) begin
      for (int b = 0; b < 64; b++) begin
        if (i == first && b >= 4 && b < 8) begin
          continue;
        end
        xc[at] = blk[i].payload[b];
        at++;
      end
    end
    if (at != XC_W) begin
      $fatal(1, "transcoder packed %0d bits", at);
    end
    return xc;
  endfunction

  task automatic fec_pull(output block_t b);
    while (tx_blocks.size() == 0) begin
      queue_traffic();
    end
    b = tx_blocks.pop_front();
    tx_pulled++;
    if (fec_corrupt && $urandom_range(0, 999) < ERR_PCT_X10) begin
      b = corrupt_block(b);
    end
  endtask

  task automatic queue_fec_word();
    fstim_t              st;
    logic   [      57:0] prior;
    logic   [58+256-1:0] e;
    int                  kind;

    if (cw_slot >= CW_XC) begin
      cw_marker       = cw_since_marker >= 2 + $urandom_range(0, 2);
      cw_since_marker = cw_marker ? 0 : cw_since_marker + 1;
      cw_slot         = cw_marker ? AM_XC : 0;
      cw_tag.cycle    = CYCLE_W'(tag_count);
      cw_tag.bit_ofs  = BITOFS_W'($urandom);
      cw_phys         = LANE_W'($urandom);
      cw_depth        = CDEPTH_W'($urandom);
      cw_bad          = ($urandom_range(0, 99) < FEC_BAD_PCT);
      tag_count++;
    end

    prior = scr_state;
    for (int i = 0; i < WORD_BLOCKS; i++) begin
      fec_pull(st.blk[i]);
      st.plain[i]       = st.blk[i].payload;
      st.blk[i].payload = scramble(st.blk[i].payload);
    end
    st.word.xc = transcode(st.blk, st.first);
    st.clean   = 1;
    st.hist    = prior;

    // unknown kept nibble, no control flag, or a marked word
    kind = fec_corrupt ? $urandom_range(0, 999) : 999;
    if (kind < FEC_ERR_PCT_X10 && st.first >= 0) begin
      e = tx_stream(prior, st.blk);
      for (int j = 0; j < 4; j++) begin
        st.word.xc[5+64*st.first+j] = e[58+64*st.first+j-39] ^ e[58+64*st.first+j-58];
      end
      st.clean = 0;
    end else if (kind < 2 * FEC_ERR_PCT_X10) begin
      st.word.xc[4:0] = '0;
      st.clean = 0;
    end
    st.word.err = (kind >= 2 * FEC_ERR_PCT_X10) && (kind < 3 * FEC_ERR_PCT_X10);
    st.clean    = st.clean && !st.word.err;

    st.word.idx   = XC_IDX_W'(cw_slot);
    st.word.am    = cw_marker && (cw_slot == AM_XC);
    st.word.bad   = cw_bad;
    st.word.tag   = cw_tag;
    st.word.phys  = cw_phys;
    st.word.depth = cw_depth;
    st.mrk_valid  = st.word.am;
    for (int x = 0; x < FEC_LANES; x++) begin
      st.mrk.tag[x].cycle   = CYCLE_W'($urandom);
      st.mrk.tag[x].bit_ofs = BITOFS_W'($urandom);
      st.mrk.phys[x]        = LANE_W'($urandom);
      st.mrk.depth[x]       = CDEPTH_W'($urandom);
      st.mrk.perr[x]        = ($urandom_range(0, 9) == 0);
    end
    fstim_q.push_back(st);
    cw_slot++;
    fec_words_sent++;
  endtask

  // every control type after m data blocks, at each block m of a transcoded
  // block, inside a frame
  task automatic queue_type_sweep();
    block_t b;
    while ((tx_pulled + tx_blocks.size()) % WORD_BLOCKS != 0) begin
      tx_blocks.push_back(idle_block());
    end
    for (int t = 0; t < CTRL_TYPES; t++) begin
      for (int m = 0; m < WORD_BLOCKS; m++) begin
        tx_blocks.push_back(ctrl_block(BT_START, 56'hd5_5555_5555_5555));
        for (int n = 0; n < WORD_BLOCKS - 1 + m; n++) begin
          b.hdr     = HDR_DATA;
          b.payload = {$urandom, $urandom};
          tx_blocks.push_back(b);
        end
        if (CTRL_TYPE[t] == BT_IDLE) begin
          tx_blocks.push_back(idle_block());
        end else begin
          tx_blocks.push_back(ctrl_block(CTRL_TYPE[t], {$urandom, 24'($urandom)}));
        end
        for (int n = m + 1; n < WORD_BLOCKS; n++) begin
          tx_blocks.push_back(idle_block());
        end
      end
    end
  endtask

  // ==========================================================================
  // Reference decoder, one block at a time
  // ==========================================================================

  typedef struct {
    int unsigned num;
    bytes_t      data;
    bit          err;
    bit          perr;
    bit          cancel;
  } frame_t;

  // what a block gives a frame and a start record
  typedef struct {
    bit         perr;
    start_rec_t rec;
  } meta_t;

  frame_t             exp_frames      [$];
  start_rec_t         exp_starts      [$];
  mrk_word_t          exp_mrks        [$];
  bit                 exp_events      [$];
  logic        [57:0] rx_hist;
  bit                 ref_open;
  frame_t             ref_frame;
  int unsigned        ref_num;
  bit                 ref_ignore;
  int unsigned        ref_strays;
  int unsigned        ref_stray_words;

  task automatic ref_restart();
    ref_open   = 0;
    ref_num    = 0;
    ref_ignore = 1;
    rx_hist    = '0;
    exp_frames.delete();
    exp_starts.delete();
    exp_mrks.delete();
    exp_events.delete();
  endtask

  task automatic ref_close(input bit err);
    ref_frame.err    = err;
    ref_frame.cancel = (ref_frame.data.size() == 0);
    exp_frames.push_back(ref_frame);
    ref_open = 0;
  endtask

  task automatic ref_abort();
    if (ref_open) begin
      ref_close(1);
    end
    ref_ignore = 1;
    rx_hist    = '0;
  endtask

  task automatic ref_block(input block_t b, input logic [PAYLOAD_W-1:0] plain, input meta_t d);
    byte unsigned block_type;
    bit           bad;
    block_type = plain[7:0];
    if (ref_open && d.perr) begin
      ref_frame.perr = 1;
    end
    if (b.hdr == HDR_DATA) begin
      if (ref_open) begin
        for (int m = 0; m < 8; m++) begin
          ref_frame.data.push_back(plain[8*m+:8]);
        end
      end else begin
        ref_strays++;
      end
    end else if (b.hdr != HDR_CTRL) begin
      if (ref_open) ref_close(1);
      else ref_strays++;
    end else if (block_type == BT_START) begin
      start_rec_t s;
      if (ref_open) begin
        ref_close(1);
      end
      s     = d.rec;
      s.num = NUM_W'(ref_num);
      exp_starts.push_back(s);
      exp_events.push_back(0);
      ref_frame.num  = ref_num;
      ref_frame.data = {};
      ref_frame.perr = d.perr;
      ref_open       = 1;
      ref_num        = (ref_num + 1) % 65536;
    end else if (block_type == BT_IDLE || block_type == BT_OSET) begin
      bad = 0;
      if (block_type == BT_IDLE) begin
        for (int c = 0; c < 8; c++) begin
          if (plain[8+7*c+:7] != 7'h00 && plain[8+7*c+:7] != 7'h06) begin
            bad = 1;
          end
        end
      end
      if (ref_open) ref_close(1);
      else if (bad) ref_strays++;
    end else begin
      int n;
      n = -1;
      for (int t = 0; t < 8; t++) begin
        if (block_type == term_type(t)) begin
          n = t;
        end
      end
      if (n < 0) begin
        if (ref_open) ref_close(1);
        else ref_strays++;
      end else if (ref_open) begin
        for (int m = 0; m < n; m++) begin
          ref_frame.data.push_back(plain[8*(m+1)+:8]);
        end
        ref_close(0);
      end else begin
        ref_strays++;
      end
    end
  endtask

  task automatic ref_word(input stim_t st);
    mrk_word_t   m;
    int unsigned strays_before;
    if (st.word.marker) begin
      m.word = st.word.word;
      for (int i = 0; i < WORD_BLOCKS; i++) begin
        m.perr[i]  = st.word.blk[i].perr;
        m.phys[i]  = st.word.blk[i].phys;
        m.depth[i] = st.word.blk[i].depth;
        m.tag[i]   = st.word.blk[i].tag;
      end
      exp_mrks.push_back(m);
      exp_events.push_back(1);
      return;
    end
    strays_before = ref_strays;
    for (int i = 0; i < WORD_BLOCKS; i++) begin
      meta_t       d;
      int unsigned lane;
      if (i == 0 && ref_ignore) begin
        continue;
      end
      lane        = 4 * st.word.word + i;
      d.perr      = st.word.blk[i].perr;
      d.rec.num   = '0;
      d.rec.lane  = PCS_W'(lane);
      d.rec.phys  = st.word.blk[i].phys;
      d.rec.tag   = st.word.blk[i].tag;
      d.rec.depth = CDEPTH_W'(st.word.blk[i].depth);
      d.rec.pos   = APOS_W'(66 * lane);
      d.rec.fault = st.word.blk[i].perr;
      ref_block(st.word.blk[i].blk, st.plain[i], d);
    end
    ref_ignore = 0;
    ref_stray_words += int'(ref_strays != strays_before);
  endtask

  // ==========================================================================
  // Reference receiver in RS-FEC mode
  // ==========================================================================

  int unsigned type_seen[CTRL_TYPES][WORD_BLOCKS];
  int unsigned unknown_seen = 0;
  int unsigned noflag_seen = 0;
  int unsigned err_in_frame = 0;

  // Rebuilds the four blocks bit by bit in stream order. The removed nibble
  // is the scrambled high nibble of the type that the kept one names, or of
  // 0 when it names none, and a word without a control flag is cut as if
  // block 0 were its first control block.
  task automatic ref_fec_word(input fstim_t st);
    logic        [     58+256-1:0]                e;
    logic        [WORD_BLOCKS-1:0][PAYLOAD_W-1:0] plain;
    block_t      [WORD_BLOCKS-1:0]                blk;
    logic        [            3:0]                kept;
    logic        [            3:0]                high;
    logic        [       XC_W-1:0]                xc;
    bit                                           known;
    bit                                           unusable;
    bit                                           synced;
    int                                           m;
    int                                           at;
    int unsigned                                  strays_before;

    if (st.mrk_valid) begin
      mrk_word_t mw;
      mw.word = '0;
      for (int x = 0; x < FEC_LANES; x++) begin
        mw.perr[x]  = st.mrk.perr[x];
        mw.phys[x]  = st.mrk.phys[x];
        mw.depth[x] = st.mrk.depth[x];
        mw.tag[x]   = st.mrk.tag[x];
      end
      exp_mrks.push_back(mw);
      exp_events.push_back(1);
    end

    // a damaged type nibble earlier may leave the history apart from the
    // transmitter's for a block
    synced  = (rx_hist == st.hist);
    xc      = st.word.xc;
    e       = '0;
    e[57:0] = rx_hist;
    known   = 1;
    m       = 0;
    high    = '0;
    if (xc[0]) begin
      for (int q = 0; q < 256; q++) begin
        e[58+q] = xc[1+q];
      end
    end else begin
      for (int i = WORD_BLOCKS - 1; i >= 0; i--) begin
        if (xc[1+i]) begin
          m = i;
        end
      end
      at = 5;
      for (int q = 0; q < 256; q++) begin
        if (q == 64 * m + 4) begin
          for (int j = 0; j < 4; j++) begin
            kept[j] = e[58+64*m+j] ^ e[58+64*m+j-39] ^ e[58+64*m+j-58];
          end
          known = 0;
          for (int t = 0; t < CTRL_TYPES; t++) begin
            if (CTRL_TYPE[t][3:0] == kept) begin
              high  = CTRL_TYPE[t][7:4];
              known = 1;
            end
          end
        end
        if (q >= 64 * m + 4 && q < 64 * m + 8) begin
          e[58+q] = high[q-64*m-4] ^ e[58+q-39] ^ e[58+q-58];
        end else begin
          e[58+q] = xc[at];
          at++;
        end
      end
    end
    unusable = st.word.err || (!xc[0] && (xc[4:1] == '0 || !known));
    unknown_seen += int'(!xc[0] && xc[4:1] != '0 && !known && !ref_ignore);
    noflag_seen += int'(!xc[0] && xc[4:1] == '0 && !ref_ignore);
    err_in_frame += int'(st.word.err && ref_open && !ref_ignore);

    for (int i = 0; i < WORD_BLOCKS; i++) begin
      for (int b = 0; b < 64; b++) begin
        plain[i][b] = e[58+64*i+b] ^ e[58+64*i+b-39] ^ e[58+64*i+b-58];
      end
      blk[i].payload = e[58+64*i+:64];
      if (unusable) begin
        blk[i].hdr = 2'b00;
      end else begin
        blk[i].hdr = (xc[0] || !xc[1+i]) ? HDR_DATA : HDR_CTRL;
      end
    end
    rx_hist = e[58+256-1-:58];

    // the transmitter's blocks come back whole once the history is full
    if (st.clean && synced) begin
      for (int i = 0; i < WORD_BLOCKS; i++) begin
        if (blk[i] != st.blk[i] || plain[i] != st.plain[i]) begin
          fail($sformatf("reference receiver lost block %0d of slot %0d", i, st.word.idx));
        end
      end
      if (st.first >= 0) begin
        for (int t = 0; t < CTRL_TYPES; t++) begin
          if (CTRL_TYPE[t] == st.plain[st.first][7:0]) begin
            type_seen[t][st.first]++;
          end
        end
      end
    end

    if (ref_ignore) begin
      ref_ignore = 0;
      return;
    end
    strays_before = ref_strays;
    for (int i = 0; i < WORD_BLOCKS; i++) begin
      meta_t d;
      d.perr      = 0;
      d.rec.num   = '0;
      d.rec.lane  = '0;
      d.rec.phys  = st.word.phys;
      d.rec.tag   = st.word.tag;
      d.rec.depth = st.word.depth;
      d.rec.pos   = APOS_W'(257 * int'(st.word.idx) + 5 + 64 * i - ((!xc[0] && i > m) ? 4 : 0));
      d.rec.fault = st.word.bad;
      ref_block(blk[i], plain[i], d);
    end
    ref_stray_words += int'(ref_strays != strays_before);
  endtask

  // ==========================================================================
  // Output checker
  // ==========================================================================

  int unsigned errors = 0;
  int unsigned frames_ok = 0;
  int unsigned cancels_seen = 0;
  int unsigned errs_seen = 0;
  int unsigned blk_err_count = 0;
  int unsigned mrk_ok = 0;
  int unsigned split_cycles = 0;
  bit          act_open;
  frame_t      act_frame;

  task automatic fail(input string msg);
    $display("ERROR: %0t %s", $time, msg);
    errors++;
    if (errors > 10) begin
      $fatal(1, "too many errors");
    end
  endtask

  task automatic compare_frame(input frame_t a);
    frame_t e;
    if (exp_frames.size() == 0) begin
      fail($sformatf("frame %0d not expected", a.num));
      return;
    end
    e = exp_frames.pop_front();
    if (a.num != e.num || a.err != e.err || a.perr != e.perr || a.cancel != e.cancel) begin
      fail($sformatf(
           "frame %0d: num %0d err %0b perr %0b cancel %0b, expected %0d %0b %0b %0b",
           e.num,
           a.num,
           a.err,
           a.perr,
           a.cancel,
           e.num,
           e.err,
           e.perr,
           e.cancel
           ));
    end
    if (a.data != e.data) begin
      fail($sformatf(
           "frame %0d: %0d bytes, expected %0d, or contents differ",
           e.num,
           a.data.size(),
           e.data.size()
           ));
    end
    frames_ok++;
    cancels_seen += int'(a.cancel);
    errs_seen += int'(a.err);
  endtask

  task automatic check_event(input bit is_mrk);
    if (exp_events.size() == 0) begin
      return;
    end
    if (exp_events[0] != is_mrk) begin
      fail(is_mrk ? "marker event ahead of a start" : "start ahead of a marker event");
    end
    void'(exp_events.pop_front());
  endtask

  task automatic check_outputs();
    if (start_valid) begin
      check_event(0);
    end
    if (mrk_valid) begin
      check_event(1);
    end
    if (start_valid) begin
      if (exp_starts.size() == 0) begin
        fail("start not expected");
      end else if (start != exp_starts[0]) begin
        fail($sformatf(
             "start %0d: lane %0d pos %0d fault %0b, expected num %0d lane %0d pos %0d fault %0b",
             start.num,
             start.lane,
             start.pos,
             start.fault,
             exp_starts[0].num,
             exp_starts[0].lane,
             exp_starts[0].pos,
             exp_starts[0].fault
             ));
        void'(exp_starts.pop_front());
      end else begin
        void'(exp_starts.pop_front());
      end
    end

    if (mrk_valid) begin
      if (exp_mrks.size() == 0 || mrk != exp_mrks[0]) begin
        fail("marker word differs");
      end
      if (exp_mrks.size() != 0) begin
        void'(exp_mrks.pop_front());
      end
      mrk_ok++;
    end

    blk_err_count += int'(blk_err);
    if (cancel != (out_valid && out.eof && out.eof_cancel)) begin
      fail("cancel pulse");
    end

    if (!out_valid) begin
      return;
    end
    for (int i = 0; i < WORD_BLOCKS; i++) begin
      if (out.eof && int'(out.eof_blk) == i) begin
        if (!act_open) begin
          fail("eof without a frame");
        end
        for (int m = 0; m < int'(out.eof_bytes); m++) begin
          act_frame.data.push_back(out.data[i][8*m+:8]);
        end
        act_frame.err    = out.eof_err;
        act_frame.perr   = out.eof_perr;
        act_frame.cancel = out.eof_cancel;
        compare_frame(act_frame);
        act_open = 0;
        if (out.dv[i]) begin
          fail("dv on the eof block");
        end
      end
      if (out.sof && int'(out.sof_blk) == i) begin
        act_open       = 1;
        act_frame.num  = out.sof_num;
        act_frame.data = {};
        if (out.dv[i]) begin
          fail("dv on the sof block");
        end
      end
      if (out.dv[i]) begin
        if (!act_open) begin
          fail("dv outside a frame");
        end
        for (int m = 0; m < 8; m++) begin
          act_frame.data.push_back(out.data[i][8*m+:8]);
        end
      end
    end
  endtask

  // ==========================================================================
  // Driver
  // ==========================================================================

  bit          traffic_on = 0;
  bit          reset_req = 1;
  bit          pause = 0;
  bit          taken = 0;
  bit          fec_taken = 0;
  bit          tb_fec = 0;
  int unsigned fec_stalls = 0;
  int unsigned cycle = 0;
  int unsigned accepted = 0;
  int unsigned valid_cycles = 0;
  int unsigned reset_cycles = 0;

  always @(negedge clk) begin
    cycle++;
    if (cycle > WATCHDOG) begin
      $fatal(1, "watchdog expired");
    end

    if (rst_n) begin
      check_outputs();
      reset_cycles++;
    end else begin
      // the reset takes effect at time 0, when this process may already run
      if ((cycle > 1) && (out_valid || start_valid || mrk_valid || in_ready || fec_ready)) begin
        fail("activity during reset");
      end
      ref_restart();
      act_open     = 0;
      reset_cycles = 0;
    end

    // an offered word stays until it is taken
    rst_n = !reset_req;
    if (tb_fec) begin
      in_valid = 1'b0;
      if (!(fec_valid && !fec_taken)) begin
        fec_valid = traffic_on && !pause && ($urandom_range(0, 99) < VALID_PCT);
      end
      if (fstim_q.size() < 2) begin
        queue_fec_word();
      end
      fec_word      = fstim_q[0].word;
      fec_mrk_valid = fstim_q[0].mrk_valid;
      fec_mrk       = fstim_q[0].mrk;
      fec_taken     = fec_valid && fec_ready && rst_n;
      if (fec_taken) begin
        ref_fec_word(fstim_q.pop_front());
        accepted++;
      end else if (fec_valid && rst_n && reset_cycles > 1) begin
        fec_stalls++;
      end
      valid_cycles += int'(fec_valid);
    end else begin
      fec_valid = 1'b0;
      drive_pcs();
    end
  end

  task automatic drive_pcs();
    if (!(in_valid && !taken)) begin
      in_valid = traffic_on && !pause && ($urandom_range(0, 99) < VALID_PCT);
    end
    if (stim_q.size() < ROUND_WORDS) begin
      queue_round();
    end
    in_word = stim_q[0].word;
    taken   = in_valid && in_ready && rst_n;
    if (taken) begin
      ref_word(stim_q.pop_front());
      accepted++;
    end else if (in_valid && rst_n && reset_cycles > 1) begin
      split_cycles++;
    end
    valid_cycles += int'(in_valid);
  endtask

  // ==========================================================================
  // Scenarios
  // ==========================================================================

  task automatic wait_rounds(input int unsigned n);
    int unsigned target;
    target = rounds_sent + n;
    while (rounds_sent < target) begin
      @(negedge clk);
    end
  endtask

  task automatic wait_fec_words(input int unsigned n);
    int unsigned target;
    target = fec_words_sent + n;
    while (fec_words_sent < target) begin
      @(negedge clk);
    end
  endtask

  // Words split into several parts can keep the decoder busy for more than
  // the pipeline depth, so wait for every output the reference has predicted.
  task automatic drain_outputs();
    repeat (8) @(negedge clk);
    while (exp_frames.size() != 0 || exp_starts.size() != 0 || exp_mrks.size() != 0) begin
      @(negedge clk);
    end
  endtask

  // Input paused with a frame open and every output drained. The reference
  // aborts here, because the next edge closes the frame before the monitor
  // runs again.
  task automatic drain_open_frame();
    while (!ref_open || in_valid || fec_valid) begin
      @(negedge clk);
      pause = ref_open;
    end
    pause = 1;
    drain_outputs();
    ref_abort();
  endtask

  // drain with a frame open, then abort
  task automatic abort_open_frame(input bit by_fault);
    drain_open_frame();
    if (by_fault) begin
      fault = 1'b1;
      @(negedge clk);
      fault = 1'b0;
    end else begin
      aligned = 1'b0;
      repeat (3) @(negedge clk);
      aligned = 1'b1;
    end
    pause = 0;
  endtask

  // a restart with the mode kept, as on a change of the marker interval
  int unsigned restarts = 0;

  task automatic restart_open_frame();
    drain_open_frame();
    restart = 1'b1;
    @(negedge clk);
    restart = 1'b0;
    @(negedge clk);
    pause = 0;
    restarts++;
  endtask

  int unsigned mode_changes = 0;
  int unsigned seed;
  int unsigned stray_words_lost;
  bit          fec_test;

  // drain with a frame open, then switch the mode
  task automatic change_mode(input bit to_fec);
    while (!ref_open || in_valid || fec_valid) begin
      @(negedge clk);
      pause = ref_open;
    end
    pause = 1;
    drain_outputs();
    // the next edge sees the new mode and closes the frame
    ref_abort();
    tb_fec   = to_fec;
    fec_gen  = to_fec;
    fec_mode = to_fec;
    restart  = 1'b1;
    stim_q.delete();
    fstim_q.delete();
    @(negedge clk);
    restart = 1'b0;
    pause   = 0;
    mode_changes++;
  endtask

  // PCS mode, RS-FEC mode with every type sweep, faults and a reset, then PCS
  // mode again, each change with a frame open
  task automatic run_fec();
    wait_rounds(200);
    change_mode(1);
    wait_fec_words(FEC_WORDS / 4);
    for (int n = 0; n < DIRECTED_PASSES; n++) begin
      fec_corrupt = 0;
      queue_type_sweep();
      wait_fec_words(150);
      fec_corrupt = 1;
      wait_fec_words(FEC_WORDS / 8);
    end
    abort_open_frame(1);
    wait_fec_words(200);
    abort_open_frame(0);
    wait_fec_words(200);
    restart_open_frame();
    wait_fec_words(200);

    // reset in mid-traffic, with the transcoder stage, FIFO and decode stage full
    reset_req        = 1;
    stray_words_lost = 6;
    repeat (3) @(negedge clk);
    reset_req = 0;
    wait_fec_words(FEC_WORDS / 4);
    change_mode(0);
    wait_rounds(200);
  endtask

  task automatic check_fec_cases();
    for (int t = 0; t < CTRL_TYPES; t++) begin
      for (int m = 0; m < WORD_BLOCKS; m++) begin
        if (type_seen[t][m] == 0) begin
          fail($sformatf("type %02x never first control block at block %0d", CTRL_TYPE[t], m));
        end
      end
    end
    if (unknown_seen == 0 || noflag_seen == 0 || err_in_frame == 0 || fec_stalls == 0 ||
        mrk_ok == 0 || mode_changes != 2 || restarts == 0) begin
      fail("an RS-FEC case was not reached");
    end
    $display("unknown nibbles %0d, no control flag %0d, marked words in frames %0d", unknown_seen,
             noflag_seen, err_in_frame);
  endtask


  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    fec_test         = $test$plusargs("fec");

    rst_n            = 1'b0;
    in_valid         = 1'b0;
    in_word          = '0;
    fec_mode         = 1'b0;
    restart          = 1'b0;
    fec_valid        = 1'b0;
    fec_word         = '0;
    fec_mrk_valid    = 1'b0;
    fec_mrk          = '0;
    aligned          = 1'b1;
    fault            = 1'b0;
    ref_strays       = 0;
    ref_stray_words  = 0;
    stray_words_lost = 0;
    ref_restart();
    act_open = 0;

    repeat (4) @(negedge clk);
    reset_req  = 0;
    traffic_on = 1;

    if (fec_test) begin
      run_fec();
    end else begin
      wait_rounds(ROUNDS / 2);
      abort_open_frame(1);
      wait_rounds(50);
      abort_open_frame(0);
      wait_rounds(50);
      restart_open_frame();
      wait_rounds(50);

      // reset in mid-traffic, the driver keeps offering its word
      reset_req        = 1;
      stray_words_lost = 4;
      repeat (3) @(negedge clk);
      reset_req = 0;
      wait_rounds(ROUNDS / 2);
    end

    // drain
    traffic_on = 0;
    while (in_valid || fec_valid) begin
      @(negedge clk);
    end
    repeat (10) @(negedge clk);

    if (exp_frames.size() != 0 || exp_starts.size() != 0 || exp_mrks.size() != 0) begin
      fail($sformatf(
           "missing outputs: %0d frames, %0d starts, %0d marker words",
           exp_frames.size(),
           exp_starts.size(),
           exp_mrks.size()
           ));
    end
    if (cancels_seen == 0 || errs_seen == 0 || blk_err_count == 0 || split_cycles == 0 ||
        restarts == 0) begin
      fail("a case was not reached");
    end
    // one count for each stray block, less those of the words lost in a reset
    if (blk_err_count > ref_strays ||
        blk_err_count < ref_strays - WORD_BLOCKS * stray_words_lost) begin
      fail($sformatf(
           "%0d block errors for %0d stray blocks in %0d words",
           blk_err_count,
           ref_strays,
           ref_stray_words
           ));
    end
    $display("frames %0d (cancelled %0d, errored %0d), marker words %0d, block errors %0d/%0d",
             frames_ok, cancels_seen, errs_seen, mrk_ok, blk_err_count, ref_strays);
    $display("words %0d accepted in %0d valid cycles, %0d split stalls, %0d RS-FEC stalls",
             accepted, valid_cycles, split_cycles, fec_stalls);
    if (fec_test) begin
      check_fec_cases();
    end
    if (errors != 0) begin
      $fatal(1, "%0d errors", errors);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
