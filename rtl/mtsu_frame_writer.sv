// ============================================================================
// mtsu_frame_writer.sv : frame realignment and frame buffer writes
// ============================================================================

module mtsu_frame_writer
  import mtsu_pkg::*;
#(
    parameter  cfg_t CFG        = CFG_DEFAULT,
    parameter  type  end_rec_t  = logic,
    localparam int   BUF_ADDR_W = $clog2(CFG.frame_words),
    localparam int   RAM_W      = AXIS_DATA_W + AXIS_DATA_W / 32
) (
    input logic             clk,
    input logic             rst_n,
    input logic [LEN_W-1:0] max_len,

    input logic      in_valid,
    input dec_word_t in,

    output logic                  buf_we,
    output logic [BUF_ADDR_W-1:0] buf_waddr,
    output logic [     RAM_W-1:0] buf_wdata,
    input  logic                  buf_release,

    output logic     end_valid,
    output logic     end_publish,
    output end_rec_t end_rec,
    input  logic     desc_release,

    output logic drop
);

  // ==========================================================================
  // Widths and types
  // ==========================================================================

  localparam int LANE_BITS = PAYLOAD_W;
  localparam int BEAT_LANES = AXIS_DATA_W / LANE_BITS;
  localparam int NEW_LANES = WORD_BLOCKS - 1;
  localparam int LCNT_W = 3;
  localparam int BYTES_W = 6;
  localparam int BEAT_IDX_W = LEN_W - 5;
  localparam int BEATS_W = BEAT_IDX_W + 1;
  localparam int FILL_W = $clog2(CFG.frame_words + 1);
  localparam int DUSED_W = $clog2(CFG.desc_depth + 1);
  localparam int PAR_W = AXIS_DATA_W / 32;
  localparam int QUEUE_DEPTH = 4;
  localparam int QPTR_W = $clog2(QUEUE_DEPTH);
  localparam int QCNT_W = QPTR_W + 1;
  localparam int WINDOW_SPAN = 2 ** LCNT_W;

  // shortest frame limit, so the start word can never be truncated
  localparam logic [LEN_W-1:0] MIN_MAX_LEN = LEN_W'(64);

  typedef logic [LANE_BITS-1:0] lane_t;

  typedef enum logic [1:0] {
    FR_IDLE,
    FR_OPEN,
    FR_DROP
  } frame_state_e;

  typedef struct packed {
    logic                                 we;
    logic [BUF_ADDR_W-1:0]                addr;
    logic [BEAT_LANES-1:0][LANE_BITS-1:0] data;
    logic                                 last;
    logic                                 publish;
    end_rec_t                             rec;
  } entry_t;

  function automatic logic [BUF_ADDR_W-1:0] next_addr(input logic [BUF_ADDR_W-1:0] a);
    return (int'(a) == CFG.frame_words - 1) ? '0 : a + 1'b1;
  endfunction

  // ==========================================================================
  // Word segmentation and lane compaction
  // ==========================================================================

  logic  [WORD_BLOCKS-1:0] old_mask;
  logic  [WORD_BLOCKS-1:0] new_mask;
  lane_t [ BEAT_LANES-1:0] old_lane;
  lane_t [  NEW_LANES-1:0] new_lane;
  logic  [     LCNT_W-1:0] old_full;
  logic  [     LCNT_W-1:0] old_lanes;
  logic  [     LCNT_W-1:0] new_lanes;
  logic  [    BYTES_W-1:0] old_bytes;

  always_comb begin
    for (int i = 0; i < WORD_BLOCKS; i++) begin
      if (in.eof) begin
        old_mask[i] = in.dv[i] && (i < int'(in.eof_blk));
      end else begin
        old_mask[i] = in.dv[i] && (!in.sof || (i < int'(in.sof_blk)));
      end
      new_mask[i] = in.dv[i] && in.sof && (i > int'(in.sof_blk));
    end
  end

  always_comb begin
    logic [LCNT_W-1:0] old_pos;
    logic [LCNT_W-1:0] new_pos;

    old_lane = '0;
    new_lane = '0;
    old_pos  = '0;
    new_pos  = '0;
    for (int i = 0; i < WORD_BLOCKS; i++) begin
      if (old_mask[i]) begin
        old_lane[old_pos[1:0]] = in.data[i];
        old_pos = old_pos + 1'b1;
      end
      if (new_mask[i] && (int'(new_pos) < NEW_LANES)) begin
        new_lane[new_pos[1:0]] = in.data[i];
        new_pos = new_pos + 1'b1;
      end
    end
    old_full  = old_pos;
    new_lanes = new_pos;

    // the terminate block joins the old lanes when it holds bytes
    old_lanes = old_full;
    if (in.eof && (in.eof_bytes != '0)) begin
      old_lane[old_full[1:0]] = in.data[in.eof_blk];
      old_lanes = old_full + 1'b1;
    end
    old_bytes = {old_full, 3'b000};
    if (in.eof) begin
      old_bytes = old_bytes + BYTES_W'(in.eof_bytes);
    end
  end

  // ==========================================================================
  // Segment register
  // ==========================================================================

  logic                   seg_valid_q;
  lane_t [BEAT_LANES-1:0] seg_old_q;
  lane_t [ NEW_LANES-1:0] seg_new_q;
  logic  [    LCNT_W-1:0] seg_old_lanes_q;
  logic  [    LCNT_W-1:0] seg_new_lanes_q;
  logic  [   BYTES_W-1:0] seg_old_bytes_q;
  logic                   seg_eof_q;
  logic                   seg_err_q;
  logic                   seg_cancel_q;
  logic                   seg_sof_q;
  logic  [     NUM_W-1:0] seg_num_q;
  logic  [BEAT_LANES-1:0] seg_cand0_q;
  logic  [BEAT_LANES-1:0] seg_cand1_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seg_valid_q     <= 1'b0;
      seg_old_lanes_q <= '0;
      seg_new_lanes_q <= '0;
      seg_old_bytes_q <= '0;
      seg_eof_q       <= 1'b0;
      seg_err_q       <= 1'b0;
      seg_cancel_q    <= 1'b0;
      seg_sof_q       <= 1'b0;
      seg_num_q       <= '0;
      seg_cand0_q     <= '0;
      seg_cand1_q     <= '0;
    end else begin
      seg_valid_q <= in_valid;
      if (in_valid) begin
        // The beat candidates are formed here for every fill level, so that
        // the beat decision only selects one by the fill. This keeps the
        // lane count add off the drop and occupancy paths.
        for (int f = 0; f < BEAT_LANES; f++) begin
          seg_cand0_q[f] <= (LCNT_W'(f) + old_lanes >= LCNT_W'(BEAT_LANES))
                         || (in.eof && (LCNT_W'(f) + old_lanes != '0));
          seg_cand1_q[f] <= in.eof && (LCNT_W'(f) + old_lanes > LCNT_W'(BEAT_LANES));
        end
        seg_old_lanes_q <= old_lanes;
        seg_new_lanes_q <= new_lanes;
        seg_old_bytes_q <= old_bytes;
        seg_eof_q       <= in.eof;
        seg_err_q       <= in.eof_err || in.eof_perr;
        seg_cancel_q    <= in.eof_cancel;
        seg_sof_q       <= in.sof;
        seg_num_q       <= in.sof_num;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      seg_old_q <= old_lane;
      seg_new_q <= new_lane;
    end
  end

  // ==========================================================================
  // Frame state
  // ==========================================================================

  frame_state_e                    state_q;
  lane_t        [  BEAT_LANES-1:0] acc_q;
  logic         [             1:0] fill_q;
  logic         [         LEN_W:0] len_q;
  logic                            over_q;
  logic         [     BEATS_W-1:0] beats_q;
  logic         [     BEATS_W-1:0] left_q;
  logic         [       LEN_W-1:0] max_q;
  logic         [  BUF_ADDR_W-1:0] first_q;
  logic         [       NUM_W-1:0] num_q;
  logic         [  BUF_ADDR_W-1:0] alloc_q;
  logic         [      FILL_W-1:0] used_q;
  logic         [     DUSED_W-1:0] desc_used_q;

  // Copy of the fill for the beat decision, kept apart from the one that
  // steers the lane window, whose fan-out of about 250 would otherwise sit on
  // the drop and occupancy paths.
  (* keep *)
  logic         [             1:0] fill_sel_q;

  // beats left before the limit, decoded
  logic                            left_some_q;
  logic                            left_pair_q;
  logic         [     BEATS_W-1:0] left_next;
  logic         [     BEATS_W-1:0] left_start;

  // write queue
  entry_t                          queue_q     [QUEUE_DEPTH];
  logic         [      QPTR_W-1:0] qwr_q;
  logic         [      QPTR_W-1:0] qrd_q;
  logic         [      QCNT_W-1:0] qcount_q;

  // ==========================================================================
  // Accumulator
  // ==========================================================================

  lane_t        [2*BEAT_LANES-1:0] window;
  lane_t        [ WINDOW_SPAN-1:0] seg_pad;
  logic         [      LCNT_W-1:0] total;

  // The segment is padded to the lane count's range and read with a wrapping
  // index, so no read passes its end. Padding lanes fill the window with zero.
  assign seg_pad = {{((WINDOW_SPAN - BEAT_LANES) * LANE_BITS) {1'b0}}, seg_old_q};

  always_comb begin
    window = '0;
    for (int k = 0; k < 2 * BEAT_LANES; k++) begin
      if (k < int'(fill_q)) begin
        window[k] = acc_q[k];
      end else begin
        window[k] = seg_pad[LCNT_W'(k)-LCNT_W'(fill_q)];
      end
    end
  end

  assign total = LCNT_W'(fill_q) + seg_old_lanes_q;

  // ==========================================================================
  // Beat and drop decisions
  // ==========================================================================

  logic                      is_open;
  logic                      ending;
  logic                      cand0;
  logic                      cand1;
  logic                      keep0;
  logic                      keep1;
  logic     [           1:0] need;
  logic     [       LEN_W:0] len_sum;
  logic                      over_next;
  logic     [     LEN_W-1:0] len_out;
  logic                      quiet;
  logic     [    QCNT_W-1:0] qfree;
  logic                      buf_room;
  logic                      queue_room;
  logic                      desc_room;
  logic                      drop_now;
  logic                      publish;
  logic                      discard;
  logic     [   BEATS_W-1:0] beats_next;
  logic     [BUF_ADDR_W-1:0] alloc_next;
  logic     [BUF_ADDR_W-1:0] alloc_plus1;
  end_rec_t                  rec;

  assign is_open = seg_valid_q && (state_q == FR_OPEN);
  assign ending = seg_valid_q && seg_eof_q && (state_q != FR_IDLE);
  assign cand0 = is_open && seg_cand0_q[fill_sel_q];
  assign cand1 = is_open && seg_cand1_q[fill_sel_q];
  assign keep0 = cand0 && left_some_q;
  assign keep1 = cand1 && left_pair_q;
  assign need = 2'(keep0) + 2'(keep1);

  // length saturates once the frame runs past its limit
  assign len_sum = len_q + (LEN_W + 1)'(seg_old_bytes_q);
  assign over_next = over_q || (len_sum > {1'b0, max_q});
  assign len_out = over_next ? max_q : len_sum[LEN_W-1:0];
  // A frame is empty exactly when nothing was added, because the limit is
  // never below 64. Testing that directly keeps the length add off the
  // drop decision.
  assign quiet = seg_cancel_q || (!over_q && (len_q == '0) && (seg_old_bytes_q == '0));

  // One queue slot is always kept back for the end entry of an open frame.
  assign qfree = QCNT_W'(QUEUE_DEPTH) - qcount_q + QCNT_W'(qcount_q != '0);
  assign buf_room = (need == 2'd2) ? (int'(used_q) < CFG.frame_words - 1)
                  : (need == 2'd0) || (int'(used_q) < CFG.frame_words);
  assign queue_room = ending ? (qfree >= QCNT_W'((need == 2'd2) ? 2 : 1))
                             : (qfree >= QCNT_W'(need) + 1'b1);
  assign desc_room = int'(desc_used_q) < CFG.desc_depth;

  always_comb begin
    drop_now = 1'b0;
    if (is_open && !(ending && quiet)) begin
      drop_now = !buf_room || !queue_room || (ending && !desc_room);
    end
  end

  assign publish     = ending && is_open && !quiet && !drop_now;
  assign discard     = ending && !publish;
  assign beats_next  = beats_q + BEATS_W'(drop_now ? 2'd0 : need);
  assign alloc_plus1 = next_addr(alloc_q);

  always_comb begin
    if (drop_now || (ending && !publish)) begin
      alloc_next = first_q;
    end else if (keep1) begin
      alloc_next = next_addr(alloc_plus1);
    end else if (keep0) begin
      alloc_next = alloc_plus1;
    end else begin
      alloc_next = alloc_q;
    end
  end

  always_comb begin
    rec           = '0;
    rec.num       = num_q;
    rec.addr      = first_q;
    rec.len       = len_out;
    rec.last_beat = BEAT_IDX_W'(beats_next - 1'b1);
    rec.err       = seg_err_q || over_next;
    rec.trunc     = over_next;
  end

  // ==========================================================================
  // Queue entries
  // ==========================================================================

  entry_t       entry0;
  entry_t       entry1;
  logic   [1:0] push_cnt;

  always_comb begin
    entry0         = '0;
    entry0.addr    = alloc_q;
    entry0.data    = window[BEAT_LANES-1:0];
    entry0.rec     = rec;
    entry1         = '0;
    entry1.we      = 1'b1;
    entry1.addr    = alloc_plus1;
    entry1.data    = window[2*BEAT_LANES-1:BEAT_LANES];
    entry1.last    = 1'b1;
    entry1.publish = 1'b1;
    entry1.rec     = rec;
    push_cnt       = 2'd0;
    if (discard) begin
      entry0.last = 1'b1;
      push_cnt    = 2'd1;
    end else if (publish) begin
      entry0.we      = keep0;
      entry0.last    = !keep1;
      entry0.publish = 1'b1;
      push_cnt       = keep1 ? 2'd2 : 2'd1;
    end else if (is_open && !drop_now && keep0) begin
      entry0.we = 1'b1;
      push_cnt  = 2'd1;
    end
  end

  // ==========================================================================
  // Frame state update
  // ==========================================================================

  logic [  LEN_W-1:0] max_eff;
  logic [ FILL_W-1:0] used_next;
  logic [DUSED_W-1:0] desc_used_next;
  logic               pop;
  logic [        1:0] pushed_beats;

  assign max_eff      = (max_len < MIN_MAX_LEN) ? MIN_MAX_LEN : max_len;
  assign left_next    = left_q - BEATS_W'(need);
  assign left_start   = BEATS_W'(({1'b0, max_eff} + (LEN_W + 1)'(31)) >> 5);
  assign pop          = (qcount_q != '0);
  assign pushed_beats = (push_cnt == 2'd2) ? 2'd2 : 2'(entry0.we && (push_cnt != 2'd0));

  // The occupancy is formed for every outcome from registers alone, and the
  // drop decision only selects one, to keep it off the carry chains. The
  // outcomes are kept, because synthesis otherwise shares one adder among
  // them and places the decision on its operand.
  logic               rewind;
  logic [        2:0] used_step;
  (* keep *)
  logic [ FILL_W-1:0] used_less;
  (* keep *)
  logic [ FILL_W-1:0] used_plus;
  (* keep *)
  logic [ FILL_W-1:0] used_plus2;
  (* keep *)
  logic [ FILL_W-1:0] used_back;
  (* keep *)
  logic [ FILL_W-1:0] used_back_less;
  logic [DUSED_W-1:0] desc_used_less;
  logic [DUSED_W-1:0] desc_used_plus;

  assign rewind         = drop_now || (ending && !publish && (state_q == FR_OPEN));
  assign used_step      = {pushed_beats, buf_release};
  assign used_less      = used_q - 1'b1;
  assign used_plus      = used_q + 1'b1;
  assign used_plus2     = used_q + FILL_W'(2);
  assign used_back      = used_q - FILL_W'(beats_q);
  assign used_back_less = used_q + ~FILL_W'(beats_q);
  assign desc_used_less = desc_used_q - 1'b1;
  assign desc_used_plus = desc_used_q + 1'b1;

  always_comb begin
    if (rewind) begin
      used_next = buf_release ? used_back_less : used_back;
    end else begin
      case (used_step)
        3'b001:  used_next = used_less;
        3'b010:  used_next = used_plus;
        3'b100:  used_next = used_plus2;
        3'b101:  used_next = used_plus;
        default: used_next = used_q;
      endcase
    end

    if (publish == desc_release) begin
      desc_used_next = desc_used_q;
    end else if (publish) begin
      desc_used_next = desc_used_plus;
    end else begin
      desc_used_next = desc_used_less;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q     <= FR_IDLE;
      fill_q      <= '0;
      fill_sel_q  <= '0;
      len_q       <= '0;
      over_q      <= 1'b0;
      beats_q     <= '0;
      left_q      <= '0;
      left_some_q <= 1'b0;
      left_pair_q <= 1'b0;
      max_q       <= '0;
      first_q     <= '0;
      num_q       <= '0;
      alloc_q     <= '0;
      used_q      <= '0;
      desc_used_q <= '0;
      drop        <= 1'b0;
    end else begin
      used_q      <= used_next;
      desc_used_q <= desc_used_next;
      alloc_q     <= alloc_next;
      drop        <= drop_now;

      if (seg_valid_q) begin
        if (ending) begin
          state_q <= FR_IDLE;
        end else if (drop_now) begin
          state_q <= FR_DROP;
        end else if (is_open) begin
          fill_q <= (total >= LCNT_W'(BEAT_LANES)) ? 2'(total - LCNT_W'(BEAT_LANES)) : 2'(total);
          fill_sel_q <= (total >= LCNT_W'(BEAT_LANES)) ? 2'(total - LCNT_W'(BEAT_LANES)) : 2'(total);
          len_q <= over_next ? len_q : len_sum;
          over_q <= over_next;
          beats_q <= beats_next;
          left_q <= left_q - BEATS_W'(need);
          left_some_q <= left_next != '0;
          left_pair_q <= left_next[BEATS_W-1:1] != '0;
        end

        if (seg_sof_q) begin
          state_q <= FR_OPEN;
          fill_q <= 2'(seg_new_lanes_q);
          fill_sel_q <= 2'(seg_new_lanes_q);
          len_q <= (LEN_W + 1)'({seg_new_lanes_q, 3'b000});
          over_q <= 1'b0;
          beats_q <= '0;
          max_q <= max_eff;
          left_q <= BEATS_W'(({1'b0, max_eff} + (LEN_W + 1)'(31)) >> 5);
          left_some_q <= left_start != '0;
          left_pair_q <= left_start[BEATS_W-1:1] != '0;
          first_q <= alloc_next;
          num_q <= seg_num_q;
        end
      end
    end
  end

  // beat lanes beyond the fill are don't-care but always known
  always_ff @(posedge clk) begin
    if (seg_valid_q) begin
      if (seg_sof_q) begin
        acc_q <= {lane_t'(0), seg_new_q};
      end else if (is_open) begin
        acc_q <= (total >= LCNT_W'(BEAT_LANES)) ? window[2*BEAT_LANES-1:BEAT_LANES]
                                                : window[BEAT_LANES-1:0];
      end
    end
  end

  // ==========================================================================
  // Write queue
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qwr_q    <= '0;
      qrd_q    <= '0;
      qcount_q <= '0;
    end else begin
      qwr_q    <= qwr_q + QPTR_W'(push_cnt);
      qrd_q    <= qrd_q + QPTR_W'(pop);
      qcount_q <= qcount_q + QCNT_W'(push_cnt) - QCNT_W'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (push_cnt != 2'd0) begin
      queue_q[qwr_q] <= entry0;
    end
    if (push_cnt == 2'd2) begin
      queue_q[qwr_q+1'b1] <= entry1;
    end
  end

  // ==========================================================================
  // Buffer writes and end entries
  // ==========================================================================

  // The queue head passes a register on its way to the frame buffer, so
  // every RAM input leaves a flop. An end entry leaves through the same
  // register with its publish flag, and the frame check delays it before it
  // becomes an end record.
  entry_t                     head;
  logic     [AXIS_DATA_W-1:0] head_data;
  logic     [      PAR_W-1:0] parity;
  logic                       buf_we_q;
  logic     [ BUF_ADDR_W-1:0] buf_waddr_q;
  logic     [      RAM_W-1:0] buf_wdata_q;
  logic                       publish_q;
  logic                       last_q;
  end_rec_t                   rec_q;

  assign head      = queue_q[qrd_q];
  assign head_data = head.data;

  always_comb begin
    for (int p = 0; p < PAR_W; p++) begin
      parity[p] = ^head_data[32*p+:32];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_we_q  <= 1'b0;
      publish_q <= 1'b0;
      last_q    <= 1'b0;
    end else begin
      buf_we_q  <= pop && head.we;
      publish_q <= pop && head.last && head.publish;
      last_q    <= pop && head.last;
    end
  end

  always_ff @(posedge clk) begin
    if (pop) begin
      buf_waddr_q <= head.addr;
      buf_wdata_q <= {parity, head_data};
      rec_q       <= head.rec;
    end
  end

  assign buf_we      = buf_we_q;
  assign buf_waddr   = buf_waddr_q;
  assign buf_wdata   = buf_wdata_q;
  assign end_valid   = last_q;
  assign end_publish = publish_q;
  assign end_rec     = rec_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    int'(qcount_q) + int'(push_cnt) - int'(pop) <= QUEUE_DEPTH);
  a_rewind_no_push :
  assert property (@(posedge clk) disable iff (!rst_n) rewind |-> pushed_beats == '0);
  a_buf_count :
  assert property (@(posedge clk) disable iff (!rst_n) int'(used_q) <= CFG.frame_words);
  a_desc_count :
  assert property (@(posedge clk) disable iff (!rst_n) int'(desc_used_q) <= CFG.desc_depth);
  a_release_owed :
  assert property (@(posedge clk) disable iff (!rst_n) buf_release |-> used_q != '0);
  a_desc_release_owed :
  assert property (@(posedge clk) disable iff (!rst_n) desc_release |-> desc_used_q != '0);
  a_fill_copy :
  assert property (@(posedge clk) disable iff (!rst_n) fill_sel_q == fill_q);
  a_left_decode :
  assert property (@(posedge clk) disable iff (!rst_n)
    left_some_q == (left_q != '0) && left_pair_q == (left_q[BEATS_W-1:1] != '0));
  a_beat_candidates :
  assert property (@(posedge clk) disable iff (!rst_n)
    is_open |-> cand0 == ((total >= LCNT_W'(BEAT_LANES)) || (seg_eof_q && (total != '0)))
             && cand1 == (seg_eof_q && (total > LCNT_W'(BEAT_LANES))));
  a_sof_while_open :
  assert property (@(posedge clk) disable iff (!rst_n)
    seg_valid_q && seg_sof_q && !seg_eof_q |-> state_q == FR_IDLE);
  a_quiet_length :
  assert property (@(posedge clk) disable iff (!rst_n)
    is_open |-> quiet == (seg_cancel_q || (len_out == '0)));
  a_empty_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
    ending && (state_q == FR_OPEN) && !seg_cancel_q |-> len_out != '0);
  // A start inside a frame ends that frame at the start block itself, so the
  // end may share the start's block, with an error and no bytes.
  a_word_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_valid && in.eof && in.sof |-> (in.eof_blk < in.sof_blk)
                                     || ((in.eof_blk == in.sof_blk) && in.eof_err
                                     && (in.eof_bytes == '0)));
  a_eof_block :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && in.eof |-> !in.dv[in.eof_blk]);

  // queue entries from the head on, for checks outside the writer
  entry_t [QUEUE_DEPTH-1:0] queue_slots;

  always_comb begin
    for (int j = 0; j < QUEUE_DEPTH; j++) begin
      queue_slots[j] = queue_q[qrd_q+QPTR_W'(j)];
    end
  end

  a_queue_pointers :
  assert property (@(posedge clk) disable iff (!rst_n)
    int'(qcount_q) <= QUEUE_DEPTH
    && int'(qwr_q) == (int'(qrd_q) + int'(qcount_q)) % QUEUE_DEPTH);
  a_state_code :
  assert property (@(posedge clk) disable iff (!rst_n) state_q inside {FR_IDLE, FR_OPEN, FR_DROP});
  a_alloc_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    int'(alloc_q) < CFG.frame_words && int'(first_q) < CFG.frame_words);
  a_open_alloc :
  assert property (@(posedge clk) disable iff (!rst_n)
    state_q == FR_OPEN |-> int'(alloc_q) == (int'(first_q) + int'(beats_q)) % CFG.frame_words
                           && int'(beats_q) <= int'(used_q));
  a_drop_alloc :
  assert property (@(posedge clk) disable iff (!rst_n) state_q == FR_DROP |-> alloc_q == first_q);
  a_open_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
    state_q == FR_OPEN |-> max_q >= MIN_MAX_LEN
                           && left_q + beats_q == BEATS_W'(({1'b0, max_q} + (LEN_W + 1)'(31)) >> 5));
  a_open_length :
  assert property (@(posedge clk) disable iff (!rst_n)
    state_q == FR_OPEN && !over_q |-> len_q <= {1'b0, max_q}
                                      && len_q == (LEN_W + 1)'({beats_q, fill_q, 3'b000}));
  a_over_length :
  assert property (@(posedge clk) disable iff (!rst_n)
    state_q == FR_OPEN && over_q |-> left_q == '0
                                     || int'({beats_q, fill_q, 3'b000}) > int'(max_q));
`endif

`ifdef FORMAL
  // queue entries from the head on, for checks outside the writer
  entry_t [QUEUE_DEPTH-1:0] queue_slots;

  always_comb begin
    for (int j = 0; j < QUEUE_DEPTH; j++) begin
      queue_slots[j] = queue_q[qrd_q+QPTR_W'(j)];
    end
  end

  f_queue_pointers :
  assert property (@(posedge clk)
    !rst_n || (int'(qcount_q) <= QUEUE_DEPTH
    && int'(qwr_q) == (int'(qrd_q) + int'(qcount_q)) % QUEUE_DEPTH));
  f_state_code :
  assert property (@(posedge clk) !rst_n || (state_q inside {FR_IDLE, FR_OPEN, FR_DROP}));
  f_alloc_range :
  assert property (@(posedge clk)
    !rst_n || (int'(alloc_q) < CFG.frame_words && int'(first_q) < CFG.frame_words));
  f_open_alloc :
  assert property (@(posedge clk)
    !rst_n || state_q != FR_OPEN
    || (int'(alloc_q) == (int'(first_q) + int'(beats_q)) % CFG.frame_words
    && int'(beats_q) <= int'(used_q)));
  f_drop_alloc :
  assert property (@(posedge clk) !rst_n || state_q != FR_DROP || alloc_q == first_q);
  f_open_limit :
  assert property (@(posedge clk)
    !rst_n || state_q != FR_OPEN || (max_q >= MIN_MAX_LEN
    && left_q + beats_q == BEATS_W'(({1'b0, max_q} + (LEN_W + 1)'(31)) >> 5)));
  f_open_length :
  assert property (@(posedge clk)
    !rst_n || state_q != FR_OPEN || over_q || (len_q <= {1'b0, max_q}
    && len_q == (LEN_W + 1)'({beats_q, fill_q, 3'b000})));
  f_over_length :
  assert property (@(posedge clk)
    !rst_n || state_q != FR_OPEN || !over_q || left_q == '0
    || int'({beats_q, fill_q, 3'b000}) > int'(max_q));
  f_buf_count :
  assert property (@(posedge clk) !rst_n || int'(used_q) <= CFG.frame_words);
  f_desc_count :
  assert property (@(posedge clk) !rst_n || int'(desc_used_q) <= CFG.desc_depth);
  f_fill_copy :
  assert property (@(posedge clk) !rst_n || fill_sel_q == fill_q);
  f_left_decode :
  assert property (@(posedge clk)
    !rst_n || (left_some_q == (left_q != '0) && left_pair_q == (left_q[BEATS_W-1:1] != '0)));
`endif

endmodule
