// ============================================================================
// mtsu_stamp.sv : stamp calculator for one port
// ============================================================================

module mtsu_stamp
  import mtsu_pkg::*;
(
  input logic clk,
  input logic rst_n,

  input port_cfg_t             port_cfg,
  input rate_hist_t            hist,
  input trk_t      [LANES-1:0] trk,
  input logic      [LANES-1:0] trk_reacq,
  input logic                  aligned,
  input logic                  fault,
  input logic                  fec_mode,
  input logic                  restart,

  input logic       start_valid,
  input start_rec_t start,
  input logic       mrk_valid,
  input mrk_word_t  mrk,

  output logic                              stamp_valid,
  output stamp_t                            stamp,
  output logic                              zstep_req,
  output logic                              offsets_valid,
  output logic   [PCS_LANES-1:0][OFS_W-1:0] offset,
  output logic                              stamp_invalid
);

  localparam int PROD_W = TAG_W + UI_W - (UI_FRAC_W - TB_FRAC_W);
  localparam int MAP_LAT = 8;
  localparam int CONV_LAT = 13;
  localparam int STAMP_LAT = 1 + MAP_LAT + 2 + CONV_LAT;
  localparam int MRK_DEPTH = 8;
  localparam int CHECK_TOL = 4;
  localparam int DEPTH_TOL = 4;
  localparam int CHUNK_DEPTH_TOL = 20;
  localparam int IDX_W = $clog2(WORD_BLOCKS);
  localparam int MRK_W = $bits(mrk_word_t);

  localparam logic signed [CDEPTH_W:0] BLOCK_TOL_S = (CDEPTH_W + 1)'(DEPTH_TOL);
  localparam logic signed [CDEPTH_W:0] CHUNK_TOL_S = (CDEPTH_W + 1)'(CHUNK_DEPTH_TOL);
  localparam logic [PCS_W-1:0] PCS_LAST = PCS_W'(PCS_LANES - 1);
  localparam logic [PCS_W-1:0] FEC_LAST = PCS_W'(FEC_LANES - 1);

  // One aggregate bit is 65536 / 103.125 tb units. With 13 fraction bits the
  // constant is 2^22 + 2^20 - 2^15 - 2^12 + 2^2 + 1, and the truncated term
  // of every PCS lane k equals k x AGG_BLOCK_TB exactly.
  localparam int POS_FRAC_W = 13;
  localparam int POS_PROD_W = APOS_W + 23;
  localparam int POS_TERM_W = POS_PROD_W - POS_FRAC_W;
  localparam int POS_DELAY = MAP_LAT - 3;
  localparam logic [POS_PROD_W-1:0] AGG_BIT_FINE = POS_PROD_W'(5206021);

  typedef logic [POS_PROD_W-1:0] pos_prod_t;

  typedef struct packed {
    logic                marker;
    logic [NUM_W-1:0]    num;
    logic [PCS_W-1:0]    lane;
    logic [CDEPTH_W-1:0] depth;
    logic                fault;
    logic                acquired;
    logic                degraded;
  } side_t;

  // ==========================================================================
  // Offset clear events
  // ==========================================================================

  // Mode and restart are registered together, off the clear fanout, so the
  // clear comes in the first cycle of the new mode.
  logic aligned_q;
  logic fec_mode_q;
  logic restart_q;
  logic clear;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aligned_q  <= 1'b0;
      fec_mode_q <= 1'b0;
      restart_q  <= 1'b0;
    end else begin
      aligned_q  <= aligned;
      fec_mode_q <= fec_mode;
      restart_q  <= restart;
    end
  end

  assign clear = fault || (aligned != aligned_q) || restart_q || (|trk_reacq);

  // ==========================================================================
  // Start records
  // ==========================================================================

  // A start is registered before it meets the tracker mux. A clear in its
  // arrival cycle needs no mark, because the set is empty when it is read.
  logic       start_valid_q;
  start_rec_t start_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_valid_q <= 1'b0;
    end else begin
      start_valid_q <= start_valid;
    end
  end

  always_ff @(posedge clk) begin
    start_q <= start;
  end

  // ==========================================================================
  // Marker word queue
  // ==========================================================================

  // Words are registered before the queue so that a word arriving with a
  // clear survives the flush and starts the next round.
  logic                                mrk_valid_q;
  mrk_word_t                           mrk_q;
  logic                                mrk_ready;
  logic                                head_valid;
  logic      [              MRK_W-1:0] head_data;
  mrk_word_t                           head;
  logic      [$clog2(MRK_DEPTH+1)-1:0] mrk_count;
  logic      [              IDX_W-1:0] feed_idx_q;
  logic                                hold_q;
  logic                                mrk_feed;
  logic                                mrk_pop;
  logic      [              PCS_W-1:0] feed_lane;
  logic      [              PCS_W-1:0] last_lane;
  logic                                round_end;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mrk_valid_q <= 1'b0;
    end else begin
      mrk_valid_q <= mrk_valid;
    end
  end

  always_ff @(posedge clk) begin
    mrk_q <= mrk;
  end

  mtsu_fifo #(
    .WIDTH(MRK_W),
    .DEPTH(MRK_DEPTH)
  ) u_mrk_fifo (
    .clk      (clk),
    .rst_n    (rst_n),
    .flush    (clear),
    .in_valid (mrk_valid_q),
    .in_ready (mrk_ready),
    .in_data  (mrk_q),
    .out_valid(head_valid),
    .out_ready(mrk_pop),
    .out_data (head_data),
    .count    (mrk_count)
  );

  // an RS-FEC marker codeword is one word of FEC lanes 0 to 3
  assign head      = mrk_word_t'(head_data);
  assign feed_lane = {head.word, feed_idx_q};
  assign last_lane = fec_mode_q ? FEC_LAST : PCS_LAST;
  assign mrk_feed  = head_valid && !start_valid_q && !hold_q;
  assign mrk_pop   = mrk_feed && (feed_idx_q == IDX_W'(WORD_BLOCKS - 1));

  // the last lane of a round holds the queue until its set is done
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      feed_idx_q <= '0;
      hold_q     <= 1'b0;
    end else if (clear) begin
      feed_idx_q <= '0;
      hold_q     <= 1'b0;
    end else begin
      if (mrk_feed) begin
        feed_idx_q <= feed_idx_q + 1'b1;
      end
      if (round_end) begin
        hold_q <= 1'b0;
      end
      if (mrk_feed && feed_lane == last_lane) begin
        hold_q <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Mapping, starts first
  // ==========================================================================

  logic               map_in_valid;
  logic  [LANE_W-1:0] entry_phys;
  tag_t               entry_tag;
  trk_t               entry_trk;
  side_t              entry_side;
  logic               map_valid;
  logic               map_hit;
  side_t              map_side;
  logic  [  TB_W-1:0] map_t_last;
  logic  [PROD_W-1:0] map_prod;
  logic               map_neg;

  assign map_in_valid = start_valid_q || mrk_feed;
  assign entry_phys   = start_valid_q ? start_q.phys : head.phys[feed_idx_q];
  assign entry_tag    = start_valid_q ? start_q.tag : head.tag[feed_idx_q];
  assign entry_trk    = trk[entry_phys];

  always_comb begin
    entry_side.marker   = !start_valid_q;
    entry_side.num      = start_q.num;
    entry_side.lane     = start_valid_q ? start_q.lane : feed_lane;
    entry_side.depth    = start_valid_q ? start_q.depth : head.depth[feed_idx_q];
    entry_side.fault    = start_valid_q ? start_q.fault : head.perr[feed_idx_q];
    entry_side.acquired = entry_trk.acquired;
    entry_side.degraded = entry_trk.degraded;
  end

  mtsu_stamp_map #(
    .side_t(side_t),
    .PROD_W(PROD_W)
  ) u_map (
    .clk       (clk),
    .rst_n     (rst_n),
    .clear     (clear),
    .in_valid  (map_in_valid),
    .in_tag    (entry_tag),
    .in_trk    (entry_trk),
    .in_side   (entry_side),
    .out_valid (map_valid),
    .out_hit   (map_hit),
    .out_side  (map_side),
    .out_t_last(map_t_last),
    .out_prod  (map_prod),
    .out_neg   (map_neg)
  );

  // ==========================================================================
  // Position term, pos x one aggregate bit
  // ==========================================================================

  // The start's position waits so that the term lands with the mapped time.
  logic      [APOS_W-1:0] pos_q       [POS_DELAY];
  logic      [APOS_W-1:0] pos_in;
  pos_prod_t [       6:0] pos_operand;
  pos_prod_t [       1:0] pos_reduced;
  pos_prod_t              pos_sum_q;
  pos_prod_t              pos_carry_q;
  pos_prod_t              pos_prod;
  logic      [ OFS_W-1:0] position;

  always_ff @(posedge clk) begin
    pos_q[0] <= start_q.pos;
    for (int i = 1; i < POS_DELAY; i++) begin
      pos_q[i] <= pos_q[i-1];
    end
  end

  assign pos_in = pos_q[POS_DELAY-1];

  // two subtracted digits, their increments in one constant
  always_comb begin
    pos_operand[0] = pos_prod_t'(pos_in) << 22;
    pos_operand[1] = pos_prod_t'(pos_in) << 20;
    pos_operand[2] = ~(pos_prod_t'(pos_in) << 15);
    pos_operand[3] = ~(pos_prod_t'(pos_in) << 12);
    pos_operand[4] = pos_prod_t'(pos_in) << 2;
    pos_operand[5] = pos_prod_t'(pos_in);
    pos_operand[6] = pos_prod_t'(2);
  end

  // seven to five to four to three to two
  mtsu_csa_tree #(
    .WIDTH   (POS_PROD_W),
    .OPERANDS(7)
  ) u_pos_tree (
    .in (pos_operand),
    .out(pos_reduced)
  );

  always_ff @(posedge clk) begin
    pos_sum_q   <= pos_reduced[0];
    pos_carry_q <= pos_reduced[1];
  end

  mtsu_stamp_add #(
    .WIDTH(POS_PROD_W),
    .SEG_W(16)
  ) u_position (
    .clk(clk),
    .a  (pos_sum_q),
    .b  (pos_carry_q),
    .cin(1'b0),
    .sum(pos_prod)
  );

  // truncated to whole tb units
  assign position = OFS_W'(pos_prod[POS_FRAC_W+:POS_TERM_W]);

  // ==========================================================================
  // Deskew offsets
  // ==========================================================================

  logic                                  ofs_valid;
  status_e                               ofs_status;
  logic                                  set_valid;
  status_e                               set_status;
  logic    [PCS_LANES-1:0][   OFS_W-1:0] set_offset;
  logic    [PCS_LANES-1:0]               set_check;
  logic    [PCS_LANES-1:0][CDEPTH_W-1:0] set_depth;

  assign ofs_valid = map_valid && map_side.marker && !map_hit;

  always_comb begin
    if (!map_side.acquired || map_side.fault) begin
      ofs_status = STAT_INVALID;
    end else if (map_side.degraded) begin
      ofs_status = STAT_DEGRADED;
    end else begin
      ofs_status = STAT_VALID;
    end
  end

  mtsu_stamp_offsets #(
    .CHECK_TOL(CHECK_TOL)
  ) u_offsets (
    .clk       (clk),
    .rst_n     (rst_n),
    .clear     (clear),
    .fec_mode  (fec_mode_q),
    .in_valid  (ofs_valid),
    .in_lane   (map_side.lane),
    .in_depth  (map_side.depth),
    .in_status (ofs_status),
    .in_t_last (map_t_last[OFS_W-1:0]),
    .in_prod   (map_prod[OFS_W-1:0]),
    .in_neg    (map_neg),
    .round_end (round_end),
    .set_valid (set_valid),
    .set_status(set_status),
    .set_offset(set_offset),
    .set_check (set_check),
    .set_depth (set_depth)
  );

  assign offsets_valid = set_valid && (set_status != STAT_INVALID);
  assign offset        = set_offset;

  // ==========================================================================
  // Offset lookup
  // ==========================================================================

  logic                   look_valid_q;
  logic                   look_poison_q;
  logic    [   NUM_W-1:0] look_num_q;
  logic    [    TB_W-1:0] look_t_last_q;
  logic    [  PROD_W-1:0] look_prod_q;
  logic                   look_neg_q;
  logic    [   OFS_W-1:0] look_offset_q;
  logic    [   OFS_W-1:0] look_position_q;
  logic    [CDEPTH_W-1:0] look_depth_q;
  logic    [CDEPTH_W-1:0] look_mrk_depth_q;
  logic                   look_check_q;
  logic                   look_fault_q;
  logic                   look_acquired_q;
  logic                   look_degraded_q;
  logic                   look_set_valid_q;
  status_e                look_set_status_q;

  // lane select, zero for a lane number past the last lane
  logic    [   OFS_W-1:0] lane_offset;
  logic                   lane_check;
  logic    [CDEPTH_W-1:0] lane_mrk_depth;

  always_comb begin
    lane_offset    = '0;
    lane_check     = 1'b0;
    lane_mrk_depth = '0;
    for (int k = 0; k < PCS_LANES; k++) begin
      if (map_side.lane == PCS_W'(k)) begin
        lane_offset    = set_offset[k];
        lane_check     = set_check[k];
        lane_mrk_depth = set_depth[k];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      look_valid_q  <= 1'b0;
      look_poison_q <= 1'b0;
    end else begin
      look_valid_q  <= map_valid && !map_side.marker;
      look_poison_q <= map_hit || clear;
    end
  end

  always_ff @(posedge clk) begin
    look_num_q        <= map_side.num;
    look_t_last_q     <= map_t_last;
    look_prod_q       <= map_prod;
    look_neg_q        <= map_neg;
    look_offset_q     <= lane_offset;
    look_check_q      <= lane_check;
    look_mrk_depth_q  <= lane_mrk_depth;
    look_position_q   <= position;
    look_depth_q      <= map_side.depth;
    look_fault_q      <= map_side.fault;
    look_acquired_q   <= map_side.acquired;
    look_degraded_q   <= map_side.degraded;
    look_set_valid_q  <= set_valid;
    look_set_status_q <= set_status;
  end

  // ==========================================================================
  // Stamp status
  // ==========================================================================

  logic signed [CDEPTH_W:0] depth_diff;
  logic signed [CDEPTH_W:0] depth_tol;
  logic                     depth_ok;
  status_e                  start_status;
  logic                     status_valid_q;
  logic                     status_poison_q;
  logic        [ NUM_W-1:0] status_num_q;
  status_e                  status_q;
  logic        [  TB_W-1:0] status_t_last_q;
  logic        [PROD_W-1:0] status_prod_q;
  logic                     status_neg_q;
  logic        [ OFS_W-1:0] status_offset_q;
  logic        [ OFS_W-1:0] status_position_q;

  // depths count blocks in PCS mode and chunks in RS-FEC mode
  assign depth_diff = $signed({1'b0, look_depth_q}) - $signed({1'b0, look_mrk_depth_q});
  assign depth_tol  = fec_mode_q ? CHUNK_TOL_S : BLOCK_TOL_S;
  assign depth_ok   = (depth_diff <= depth_tol) && (depth_diff >= -depth_tol);

  always_comb begin
    if (!look_acquired_q || look_fault_q || !look_set_valid_q
        || (look_set_status_q == STAT_INVALID) || !look_check_q || !depth_ok) begin
      start_status = STAT_INVALID;
    end else if (look_degraded_q || (look_set_status_q == STAT_DEGRADED)) begin
      start_status = STAT_DEGRADED;
    end else begin
      start_status = STAT_VALID;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_valid_q  <= 1'b0;
      status_poison_q <= 1'b0;
    end else begin
      status_valid_q  <= look_valid_q;
      status_poison_q <= look_poison_q || clear;
    end
  end

  always_ff @(posedge clk) begin
    status_num_q      <= look_num_q;
    status_q          <= start_status;
    status_t_last_q   <= look_t_last_q;
    status_prod_q     <= look_prod_q;
    status_neg_q      <= look_neg_q;
    status_offset_q   <= look_offset_q;
    status_position_q <= look_position_q;
  end

  // ==========================================================================
  // Conversion to time of day
  // ==========================================================================

  mtsu_stamp_convert #(
    .PROD_W(PROD_W)
  ) u_convert (
    .clk          (clk),
    .rst_n        (rst_n),
    .clear        (clear),
    .port_cfg     (port_cfg),
    .hist         (hist),
    .in_valid     (status_valid_q),
    .in_poison    (status_poison_q),
    .in_num       (status_num_q),
    .in_status    (status_q),
    .in_t_last    (status_t_last_q),
    .in_prod      (status_prod_q),
    .in_neg       (status_neg_q),
    .in_offset    (status_offset_q),
    .in_position  (status_position_q),
    .stamp_valid  (stamp_valid),
    .stamp        (stamp),
    .stamp_invalid(stamp_invalid),
    .zstep_req    (zstep_req)
  );

  // configuration fields used elsewhere in the port, and the fraction of the
  // position term
  logic unused_cfg;
  assign unused_cfg = ^{port_cfg.enable, port_cfg.max_len, mrk_count, pos_prod[POS_FRAC_W-1:0]};

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (STAMP_LAT <= 64)
    else $fatal(1, "stamp latency above 64 cycles");
    assert (AGG_BIT_FINE == (POS_PROD_W'(1) << 22) + (POS_PROD_W'(1) << 20) - (POS_PROD_W'(1) << 15)
            - (POS_PROD_W'(1) << 12) + POS_PROD_W'(5))
    else $fatal(1, "position operands do not match the constant");
    for (int k = 0; k < PCS_LANES; k++) begin
      assert (((POS_PROD_W'(POS_PCS_BLOCK * k) * AGG_BIT_FINE) >> POS_FRAC_W)
              == POS_PROD_W'(k) * POS_PROD_W'(AGG_BLOCK_TB))
      else $fatal(1, "position term of PCS lane %0d moved", k);
    end
  end

  // The pipeline has a fixed latency, so the start is found STAMP_LAT back.
  // The deep $past and the reset that disables it are testbench-only logic.
  /* verilator lint_off TICKCOUNT */
  /* verilator lint_off SYNCASYNCNET */
  a_one_stamp_per_start :
  assert property (@(posedge clk) disable iff (!rst_n) start_valid |-> ##STAMP_LAT stamp_valid);
  a_no_stray_stamp :
  assert property (@(posedge clk) disable iff (!rst_n) stamp_valid |-> $past(
      start_valid, STAMP_LAT
  ));
  a_stamp_order :
  assert property (@(posedge clk) disable iff (!rst_n) stamp_valid |-> stamp.num == $past(
      start.num, STAMP_LAT
  ));
  /* verilator lint_on SYNCASYNCNET */
  /* verilator lint_on TICKCOUNT */
  a_mode_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
    $past(rst_n) |-> fec_mode_q == $past(fec_mode));

  // The port holds its restart low in reset, so no clear may follow a reset.
  a_restart_copy :
  assert property (@(posedge clk) disable iff (!rst_n) restart_q == $past(restart));
  a_offsets_cleared :
  assert property (@(posedge clk) disable iff (!rst_n) clear |=> !offsets_valid && offset == '0);
  a_marker_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) mrk_valid_q |-> mrk_ready);
  a_start_first :
  assert property (@(posedge clk) disable iff (!rst_n) start_valid_q |-> !mrk_feed);
  a_position_product :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      $past(pos_in, 3)
  ) |-> pos_prod == pos_prod_t'($past(pos_in, 3)) * AGG_BIT_FINE);
  a_position_range :
  assert property (@(posedge clk) disable iff (!rst_n) start_valid_q |-> start_q.pos < APOS_W'(CW_BITS));
  a_fec_marker_word :
  assert property (@(posedge clk) disable iff (!rst_n)
    mrk_valid_q && fec_mode_q && !$past(clear) |-> mrk_q.word == '0);
  a_start_known :
  assert property (@(posedge clk) disable iff (!rst_n) start_valid_q |-> !$isunknown(
      {start_q, trk[start_q.phys]}
  ));
`endif

endmodule
