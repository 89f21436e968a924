// ============================================================================
// mtsu_pcs_decode_props.sv : proof harness for mtsu_pcs_decode
// ============================================================================

module mtsu_pcs_decode_props
  import mtsu_pkg::*;
#(
    parameter int CYCLES = 6000
) (
`ifdef FORMAL
    input logic      clk,
    input logic      rst_n,
    input logic      in_valid,
    input dsk_word_t in_word,
    input logic      aligned,
    input logic      fault,
    input logic      fec_mode,
    input logic      restart
`endif
);

  // stimulus of the simulation run
`ifndef FORMAL
  logic      clk;
  logic      rst_n;
  logic      in_valid;
  dsk_word_t in_word;
  logic      aligned;
  logic      fault;
  logic      fec_mode;
  logic      restart;
`endif

  // ==========================================================================
  // Unit under proof
  // ==========================================================================

  logic       in_ready;
  logic       start_valid;
  start_rec_t start;
  logic       mrk_valid;
  mrk_word_t  mrk;
  logic       out_valid;
  dec_word_t  out;
  logic [BLK_ERR_W-1:0] blk_err;
  logic       cancel;

  mtsu_pcs_decode u_decode (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (in_valid),
      .in_ready     (in_ready),
      .in_word      (in_word),
      .fec_mode     (fec_mode),
      .restart      (restart),
      .fec_valid    (1'b0),
      .fec_ready    (),
      .fec_word     ('0),
      .fec_mrk_valid(1'b0),
      .fec_mrk      ('0),
      .aligned      (aligned),
      .fault        (fault),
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
  // Reference state
  // ==========================================================================

  // Frame state is rebuilt from the outputs alone, so every property below
  // holds for any input word sequence.
  logic                   open_q;
  logic                   bytes_q;
  logic [      NUM_W-1:0] num_q;
  logic                   aligned_q;
  logic                   mode_q;
  logic                   restart_q;
  logic                   abort_q;
  logic                   open_next;
  logic                   bytes_next;
  logic                   any_dv;
  logic                   close_bytes;
  logic [WORD_BLOCKS-1:0] dv_before_eof;
  logic [WORD_BLOCKS-1:0] dv_after_sof;
  logic [WORD_BLOCKS-1:0] dv_ok;

  always_comb begin
    for (int i = 0; i < WORD_BLOCKS; i++) begin
      dv_before_eof[i] = out.dv[i] && (i < int'(out.eof_blk));
      dv_after_sof[i] = out.dv[i] && (i > int'(out.sof_blk));
      dv_ok[i]         = !out.dv[i] ||
                         (open_q && (!out.eof || (i < int'(out.eof_blk)))) ||
                         (out.sof && (i > int'(out.sof_blk)));
    end
    any_dv      = |out.dv;
    close_bytes = bytes_q || (|dv_before_eof) || (out.eof_bytes != '0);
    open_next   = out_valid ? (out.sof || (open_q && !out.eof)) : open_q;
    if (!out_valid) begin
      bytes_next = bytes_q;
    end else if (out.sof) begin
      bytes_next = |dv_after_sof;
    end else if (out.eof) begin
      bytes_next = 1'b0;
    end else begin
      bytes_next = bytes_q || any_dv;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q    <= 1'b0;
      bytes_q   <= 1'b0;
      num_q     <= '0;
      aligned_q <= 1'b0;
      mode_q    <= 1'b0;
      restart_q <= 1'b0;
      abort_q   <= 1'b0;
    end else begin
      open_q    <= open_next;
      bytes_q   <= bytes_next;
      num_q     <= num_q + NUM_W'(start_valid);
      aligned_q <= aligned;
      mode_q    <= fec_mode;
      restart_q <= restart;
      abort_q   <= fault || (aligned_q && !aligned) || restart_q;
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

  // the port restarts with every change of mode
  f_mode_restart :
  assume property (@(posedge clk) !rst_n || (fec_mode == mode_q) || restart);

  // framing
  f_eof_open :
  assert property (@(posedge clk) !rst_n || !out_valid || !out.eof || open_q);
  f_sof_closes :
  assert property (@(posedge clk) !rst_n || !out_valid || !out.sof || !open_q || out.eof);
  f_eof_first :
  assert property (@(posedge clk)
    !rst_n || !out_valid || !out.eof || !out.sof || (out.eof_blk <= out.sof_blk));
  f_dv_in_frame :
  assert property (@(posedge clk) !rst_n || !out_valid || (&dv_ok));
  f_abort_closes :
  assert property (@(posedge clk) !rst_n || !abort_q || !open_next);
  f_cancel_empty :
  assert property (@(posedge clk)
    !rst_n || !out_valid || !out.eof || (out.eof_cancel == !close_bytes));
  f_cancel_pulse :
  assert property (@(posedge clk) !rst_n || (cancel == (out_valid && out.eof && out.eof_cancel)));
  f_mrk_alone :
  assert property (@(posedge clk) !rst_n || !mrk_valid || (!out_valid && !start_valid));

  // start records
  f_start_sof :
  assert property (@(posedge clk) !rst_n || (start_valid == (out_valid && out.sof)));
  f_start_num :
  assert property (@(posedge clk)
    !rst_n || !start_valid || ((start.num == num_q) && (out.sof_num == num_q)));

  // no word is taken into a restart's flush
  f_restart_ready :
  assert property (@(posedge clk) !rst_n || !restart_q || !in_ready);
`else
  // framing
  a_eof_open :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && out.eof |-> open_q);
  a_sof_closes :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && out.sof && open_q |-> out.eof);
  a_eof_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && out.eof && out.sof |-> out.eof_blk <= out.sof_blk);
  a_dv_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> &dv_ok);
  a_abort_closes :
  assert property (@(posedge clk) disable iff (!rst_n) abort_q |-> !open_next);
  a_cancel_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && out.eof |-> out.eof_cancel == !close_bytes);
  a_cancel_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
    cancel == (out_valid && out.eof && out.eof_cancel));
  a_mrk_alone :
  assert property (@(posedge clk) disable iff (!rst_n) mrk_valid |-> !out_valid && !start_valid);

  // start records
  a_start_sof :
  assert property (@(posedge clk) disable iff (!rst_n) start_valid == (out_valid && out.sof));
  a_start_num :
  assert property (@(posedge clk) disable iff (!rst_n)
    start_valid |-> start.num == num_q && out.sof_num == num_q);

  // no word is taken into a restart's flush
  a_restart_ready :
  assert property (@(posedge clk) disable iff (!rst_n) restart_q |-> !in_ready);

  // ==========================================================================
  // Random stimulus
  // ==========================================================================

  // The words are scrambled here against a copy of the descrambler history,
  // so that most blocks decode to the block types chosen below.
  localparam int TAP_SHORT = 39;
  localparam int TAP_LONG = 58;
  localparam int WORD_W = WORD_BLOCKS * PAYLOAD_W;

  logic [TAP_LONG-1:0] history;
  logic                held;
  int                  frames = 0;
  int                  aborts = 0;
  int                  restarts = 0;

  function automatic logic [PAYLOAD_W-1:0] pick_block(output logic [HDR_W-1:0] hdr);
    logic [PAYLOAD_W-1:0] payload;
    int                   roll;

    payload = {$urandom, $urandom};
    roll    = $urandom_range(99);
    hdr     = HDR_CTRL;
    if (roll < 45) begin
      hdr = HDR_DATA;
    end else if (roll < 60) begin
      payload[7:0] = BT_START;
    end else if (roll < 75) begin
      case ($urandom_range(
          7
      ))
        0:       payload[7:0] = BT_T0;
        1:       payload[7:0] = BT_T1;
        2:       payload[7:0] = BT_T2;
        3:       payload[7:0] = BT_T3;
        4:       payload[7:0] = BT_T4;
        5:       payload[7:0] = BT_T5;
        6:       payload[7:0] = BT_T6;
        default: payload[7:0] = BT_T7;
      endcase
    end else if (roll < 95) begin
      payload = {56'h0, BT_IDLE};
    end else if (roll < 97) begin
      hdr = 2'b00;
    end
    return payload;
  endfunction

  function automatic dsk_word_t pick_word(input logic [TAP_LONG-1:0] state);
    dsk_word_t                       word;
    logic      [         WORD_W-1:0] plain;
    logic      [         WORD_W-1:0] serial;
    logic      [          HDR_W-1:0] hdr;
    logic      [WORD_W+TAP_LONG-1:0] extended;

    word        = '0;
    word.marker = ($urandom_range(19) == 0);
    word.word   = WORDIDX_W'($urandom_range(4));
    for (int i = 0; i < WORD_BLOCKS; i++) begin
      plain[i*PAYLOAD_W+:PAYLOAD_W] = pick_block(hdr);
      word.blk[i].blk.hdr = hdr;
      word.blk[i].perr    = ($urandom_range(99) == 0);
    end
    extended = {{WORD_W{1'b0}}, state};
    for (int j = 0; j < WORD_W; j++) begin
      serial[j] = plain[j] ^ extended[TAP_LONG+j-TAP_SHORT] ^ extended[j];
      extended[TAP_LONG+j] = serial[j];
    end
    for (int i = 0; i < WORD_BLOCKS; i++) begin
      word.blk[i].blk.payload = serial[i*PAYLOAD_W+:PAYLOAD_W];
    end
    return word;
  endfunction

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  always @(posedge clk) begin
    if (rst_n && start_valid) begin
      frames++;
    end
    if (rst_n && abort_q) begin
      aborts++;
    end
    if (rst_n && restart) begin
      restarts++;
    end
  end

  // The copy follows the decoder input, which flushes its buffer and clears
  // the history on every abort. A word held across an abort decodes against
  // the wrong history, which only costs coverage.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history <= '0;
      held    <= 1'b0;
    end else begin
      held <= in_valid && !in_ready;
      if (fault || (aligned_q && !aligned) || restart_q) begin
        history <= '0;
      end else if (in_valid && in_ready && !in_word.marker) begin
        history <= TAP_LONG'({in_word.blk[3].blk.payload, in_word.blk[2].blk.payload} >>
                             (2 * PAYLOAD_W - TAP_LONG));
      end
    end
  end

  initial begin
    rst_n    = 1'b0;
    in_valid = 1'b0;
    in_word  = '0;
    aligned  = 1'b0;
    fault    = 1'b0;
    fec_mode = 1'b0;
    restart  = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      rst_n   = ($urandom_range(1999) != 0);
      fault   = ($urandom_range(399) == 0);
      aligned = aligned ? ($urandom_range(499) != 0) : ($urandom_range(9) == 0);

      // RS-FEC mode has no input here and only stalls the stream
      restart = ($urandom_range(299) == 0);
      if (restart && ($urandom_range(3) == 0)) begin
        fec_mode = !fec_mode;
      end
      if (!rst_n) begin
        fec_mode = 1'b0;
      end
      if (!held || !rst_n) begin
        in_valid = ($urandom_range(99) < 85);
        in_word  = pick_word(history);
      end
    end
    @(negedge clk);
    if ((frames == 0) || (aborts == 0) || (restarts == 0)) begin
      $error("no frame, abort or restart was seen");
    end
    $display("mtsu_pcs_decode_props: %0d starts, %0d aborts, %0d restarts", frames, aborts,
             restarts);
    $finish;
  end
`endif

endmodule
