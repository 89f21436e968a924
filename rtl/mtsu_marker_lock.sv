// ============================================================================
// mtsu_marker_lock.sv : alignment marker lock for five slots
// ============================================================================

module mtsu_marker_lock
  import mtsu_pkg::*;
#(
  parameter cfg_t CFG = CFG_DEFAULT
) (
  input logic                  clk,
  input logic                  rst_n,
  input marker_cfg_t           marker_cfg,
  input logic                  fec_mode,
  input logic                  restart,
  input logic [INTERVAL_W-1:0] interval,

  input logic                      in_valid,
  input lane_blk_t                 in_blk,
  input logic      [    SLOTS-1:0] blk_lock,
  input logic      [PCS_LANES-1:0] port_held,
  input logic                      round_open,

  output logic                    out_valid,
  output ml_blk_t                 out_blk,
  output ml_map_t                 map,
  output logic    [PCS_LANES-1:0] held,
  output logic                    marker_seen,
  output logic    [    SLOTS-1:0] mismatch,
  output logic                    drop
);

  localparam int MISS_W = 2;
  localparam int MISS_MAX = 3;
  localparam int SLOT_IDX_W = $clog2(SLOTS);
  localparam int LANE_SPAN = 2 ** PCS_W;
  localparam bit FEC_BUILD = (CFG.fec != 0);

  // An FEC lane has interval x 5 chunks from one marker to the next.
  localparam int CHUNKS_PER_BLOCK = 5;
  localparam int COUNT_W = INTERVAL_W + 3;

  // blocks after a marker in which a later round window still counts for it
  localparam int EARLY_BLOCKS = CFG.deskew_depth + FAULT_MARGIN;
  localparam int EARLY_CHUNKS = EARLY_BLOCKS * CHUNKS_PER_BLOCK;

  // marker payload bytes
  localparam int M0_LSB = 0;
  localparam int M4_LSB = 32;

  // ==========================================================================
  // Mode and marker position
  // ==========================================================================

  // The mode is registered here to keep its fanout local, and restart is
  // taken straight from the port's register. Restart therefore falls in the
  // last cycle of the old mode, and the slots clear at the edge where the
  // mode and the due position change.
  logic                  mode_in;
  logic                  mode_q;
  logic [   COUNT_W-1:0] interval_wide;
  logic [   COUNT_W-1:0] due_pos_q;
  logic [   COUNT_W-1:0] early_last_q;

  assign mode_in       = FEC_BUILD && fec_mode;
  assign interval_wide = COUNT_W'(interval);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_q       <= 1'b0;
      due_pos_q    <= '0;
      early_last_q <= '0;
    end else begin
      mode_q <= mode_in;
      if (mode_in) begin
        due_pos_q    <= (interval_wide << 2) + interval_wide - COUNT_W'(2);
        early_last_q <= COUNT_W'(EARLY_CHUNKS - 1);
      end else begin
        due_pos_q    <= interval_wide - COUNT_W'(2);
        early_last_q <= COUNT_W'(EARLY_BLOCKS - 1);
      end
    end
  end

  // the table only, the interval comes from the port
  // verilator lint_off UNUSEDSIGNAL
  logic unused_interval;
  assign unused_interval = ^marker_cfg.interval;
  // verilator lint_on UNUSEDSIGNAL

  // ==========================================================================
  // Stage 1: input register
  // ==========================================================================

  logic      s1_valid_q;
  lane_blk_t s1_blk_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    s1_blk_q <= in_blk;
  end

  // ==========================================================================
  // Stage 2: table compare
  // ==========================================================================

  logic                 s1_ctrl_ok;
  logic [PCS_LANES-1:0] s1_pcs_hit;
  logic [ MARKER_W-1:0] s1_chunk_m;
  logic [ MARKER_W-1:0] s1_chunk_inv;
  logic                 s1_chunk_ok;
  logic [FEC_LANES-1:0] s1_fec_hit;
  logic [PCS_LANES-1:0] s1_hit;

  assign s1_ctrl_ok =
      (s1_blk_q.blk.hdr == HDR_CTRL) &&
      (s1_blk_q.blk.payload[M4_LSB+:MARKER_W] == ~s1_blk_q.blk.payload[M0_LSB+:MARKER_W]);

  always_comb begin
    for (int k = 0; k < PCS_LANES; k++) begin
      s1_pcs_hit[k] = s1_ctrl_ok &&
          (s1_blk_q.blk.payload[M0_LSB+:MARKER_W] == marker_cfg.table_m[k]);
    end
  end

  // an FEC chunk has no sync header, so the marker starts at chunk bit 0
  assign s1_chunk_m   = s1_blk_q.blk[M0_LSB+:MARKER_W];
  assign s1_chunk_inv = s1_blk_q.blk[M4_LSB+:MARKER_W];
  assign s1_chunk_ok  = (s1_chunk_inv == ~s1_chunk_m);

  always_comb begin
    for (int e = 0; e < FEC_LANES; e++) begin
      s1_fec_hit[e] = s1_chunk_ok && (s1_chunk_m == marker_cfg.table_m[e]);
    end
  end

  assign s1_hit = mode_q ? PCS_LANES'(s1_fec_hit) : s1_pcs_hit;

  logic                      s2_valid_q;
  lane_blk_t                 s2_blk_q;
  logic      [PCS_LANES-1:0] s2_hit_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid_q <= 1'b0;
      s2_hit_q   <= '0;
    end else begin
      s2_valid_q <= s1_valid_q;
      s2_hit_q   <= s1_valid_q ? s1_hit : '0;
    end
  end

  always_ff @(posedge clk) begin
    s2_blk_q <= s1_blk_q;
  end

  // ==========================================================================
  // Stage 3: lane encode
  // ==========================================================================

  logic [PCS_W-1:0] s2_hit_lane;

  // lowest matching entry
  always_comb begin
    s2_hit_lane = '0;
    for (int k = PCS_LANES - 1; k >= 0; k--) begin
      if (s2_hit_q[k]) begin
        s2_hit_lane = PCS_W'(k);
      end
    end
  end

  logic                  s3_valid_q;
  lane_blk_t             s3_blk_q;
  logic                  s3_hit_q;
  logic      [PCS_W-1:0] s3_hit_lane_q;
  logic                  s3_hit_free_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_valid_q    <= 1'b0;
      s3_hit_q      <= 1'b0;
      s3_hit_lane_q <= '0;
      s3_hit_free_q <= 1'b0;
    end else begin
      s3_valid_q    <= s2_valid_q;
      s3_hit_q      <= |s2_hit_q;
      s3_hit_lane_q <= s2_hit_lane;
      s3_hit_free_q <= !(|(s2_hit_q & port_held));
    end
  end

  always_ff @(posedge clk) begin
    s3_blk_q <= s2_blk_q;
  end

  // ==========================================================================
  // Stage 4: slot state
  // ==========================================================================

  logic [     SLOTS-1:0]              locked_q;
  logic [     SLOTS-1:0][  PCS_W-1:0] lane_q;
  logic [     SLOTS-1:0]              cand_q;
  logic [     SLOTS-1:0][  PCS_W-1:0] cand_lane_q;
  logic [     SLOTS-1:0][COUNT_W-1:0] pos_q;
  logic [     SLOTS-1:0]              due_q;
  logic [     SLOTS-1:0][ MISS_W-1:0] miss_q;
  logic [     SLOTS-1:0]              early_q;
  logic [     SLOTS-1:0]              cand_free_q;
  logic [     SLOTS-1:0]              promote;

  logic [SLOT_IDX_W-1:0]              slot;
  logic                               sel_locked;
  logic                               sel_due;
  logic                               sel_cand;
  logic [     PCS_W-1:0]              sel_lane;
  logic [     PCS_W-1:0]              sel_cand_lane;
  logic                               own_hit;
  logic                               cand_hit;
  logic                               data_blk;
  logic                               slip;
  logic                               mark;

  assign slot = s3_blk_q.slot[SLOT_IDX_W-1:0];

  // AND-OR select, so that a slot number past the last slot reads zero
  always_comb begin
    sel_locked    = 1'b0;
    sel_due       = 1'b0;
    sel_cand      = 1'b0;
    sel_lane      = '0;
    sel_cand_lane = '0;
    for (int s = 0; s < SLOTS; s++) begin
      if (slot == SLOT_IDX_W'(s)) begin
        sel_locked    = sel_locked | locked_q[s];
        sel_due       = sel_due | due_q[s];
        sel_cand      = sel_cand | cand_q[s];
        sel_lane      = sel_lane | lane_q[s];
        sel_cand_lane = sel_cand_lane | cand_lane_q[s];
      end
    end
  end

  assign own_hit  = s3_hit_q && (s3_hit_lane_q == sel_lane);
  assign cand_hit = s3_hit_q && sel_cand && (s3_hit_lane_q == sel_cand_lane);
  assign data_blk = !mode_q && (s3_blk_q.blk.hdr == HDR_DATA);

  // A locked slot has slipped when a data block sits at its expected position
  // or its own marker shows up anywhere else. Control and invalid headers at
  // the position stay counted mismatches, so a line error never drops lock.
  // FEC chunks have no header, and there only mismatches drop lock.
  assign slip     = sel_locked && (sel_due ? data_blk : (own_hit && !mode_q));

  // locked slots by position, the others and a slipped marker by content
  assign mark     = sel_locked ? (sel_due ? !data_blk : (own_hit && !mode_q)) : s3_hit_q;

  // A free lane's marker that leads every locked lane of the port finds the
  // round window still closed. It is kept as an early candidate and locks
  // when the window opens within EARLY_BLOCKS blocks of it, so the lead of
  // a returning lane costs no marker interval.
  for (genvar s = 0; s < SLOTS; s++) begin : g_promote
    assign promote[s] = early_q[s] && cand_free_q[s] && round_open &&
        !(s3_valid_q && (slot == SLOT_IDX_W'(s)) && s3_hit_q);
  end

  // Held flags are padded to the lane number's range and read as held past
  // the table, so no read passes their end and such a lane never promotes.
  logic [LANE_SPAN-1:0] held_pad;

  assign held_pad = {{(LANE_SPAN - PCS_LANES) {1'b1}}, port_held};

  logic [SLOTS-1:0] slot_clear;

  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    logic sel;
    logic new_cand;

    assign sel = s3_valid_q && (slot == SLOT_IDX_W'(s));
    assign new_cand = sel && !locked_q[s] && s3_hit_q;
    assign slot_clear[s] = !blk_lock[s] || restart || (mode_q && (s != 0));

    // The free flag is taken from the hit that sets the candidate, and from
    // port_held one cycle late otherwise, to keep port_held off the lock
    // path as in the direct relock.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        cand_free_q[s] <= 1'b0;
      end else if (new_cand) begin
        cand_free_q[s] <= s3_hit_free_q;
      end else begin
        cand_free_q[s] <= !held_pad[cand_lane_q[s]];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        locked_q[s]    <= 1'b0;
        lane_q[s]      <= '0;
        cand_q[s]      <= 1'b0;
        cand_lane_q[s] <= '0;
        pos_q[s]       <= '0;
        due_q[s]       <= 1'b0;
        miss_q[s]      <= '0;
        early_q[s]     <= 1'b0;
      end else if (slot_clear[s]) begin
        locked_q[s] <= 1'b0;
        cand_q[s]   <= 1'b0;
        due_q[s]    <= 1'b0;
        miss_q[s]   <= '0;
        early_q[s]  <= 1'b0;
      end else if (promote[s]) begin
        // The slot's block in stage 4 is still counted. It cannot be due,
        // because the early window ends long before the marker position.
        locked_q[s] <= 1'b1;
        lane_q[s]   <= cand_lane_q[s];
        cand_q[s]   <= 1'b0;
        early_q[s]  <= 1'b0;
        miss_q[s]   <= '0;
        if (sel) begin
          pos_q[s] <= pos_q[s] + 1'b1;
        end
      end else if (sel) begin
        if (locked_q[s] && due_q[s]) begin
          // expected marker position
          pos_q[s] <= '0;
          due_q[s] <= 1'b0;
          if (own_hit) begin
            miss_q[s] <= '0;
          end else if (data_blk) begin
            // slipped later
            locked_q[s] <= 1'b0;
            miss_q[s]   <= '0;
          end else if (miss_q[s] == MISS_W'(MISS_MAX)) begin
            locked_q[s] <= 1'b0;
            miss_q[s]   <= '0;
          end else begin
            miss_q[s] <= miss_q[s] + 1'b1;
          end
        end else if (locked_q[s] && own_hit && !mode_q) begin
          // Slipped earlier. Keep the marker as a candidate rather than
          // relocking on it, so that the port sees the lock drop.
          locked_q[s]    <= 1'b0;
          cand_q[s]      <= 1'b1;
          cand_lane_q[s] <= s3_hit_lane_q;
          pos_q[s]       <= '0;
          due_q[s]       <= 1'b0;
          miss_q[s]      <= '0;
          early_q[s]     <= 1'b0;
        end else if (new_cand) begin
          // marker by content
          pos_q[s] <= '0;
          due_q[s] <= 1'b0;
          if ((cand_hit && due_q[s]) || (s3_hit_free_q && round_open)) begin
            locked_q[s] <= 1'b1;
            lane_q[s]   <= s3_hit_lane_q;
            cand_q[s]   <= 1'b0;
            early_q[s]  <= 1'b0;
            miss_q[s]   <= '0;
          end else begin
            cand_q[s]      <= 1'b1;
            cand_lane_q[s] <= s3_hit_lane_q;
            early_q[s]     <= s3_hit_free_q;
          end
        end else begin
          pos_q[s] <= pos_q[s] + 1'b1;
          due_q[s] <= (pos_q[s] == due_pos_q);
          if (due_q[s]) begin
            cand_q[s] <= 1'b0;
          end
          if (pos_q[s] == early_last_q) begin
            early_q[s] <= 1'b0;
          end
        end
      end
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  // The FEC lane restarts its search after a lock lost to mismatches, and
  // after a candidate whose second marker is missing, because the front
  // end has locked on a false or slipped marker and would never unlock.
  logic sel_first;
  logic miss_drop;
  logic cand_drop;

  assign sel_first = s3_valid_q && (slot == '0);
  assign miss_drop = sel_first && locked_q[0] && due_q[0] && !own_hit &&
      (miss_q[0] == MISS_W'(MISS_MAX));
  assign cand_drop = sel_first && !locked_q[0] && cand_q[0] && due_q[0] && !s3_hit_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop <= 1'b0;
    end else begin
      drop <= mode_q && !slot_clear[0] && !promote[0] && (miss_drop || cand_drop);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid   <= 1'b0;
      marker_seen <= 1'b0;
      mismatch    <= '0;
    end else begin
      out_valid   <= s3_valid_q;
      marker_seen <= s3_valid_q && sel_locked && sel_due && !data_blk;
      for (int s = 0; s < SLOTS; s++) begin
        mismatch[s] <= s3_valid_q && (slot == SLOT_IDX_W'(s)) && sel_locked && sel_due &&
            !own_hit && !data_blk;
      end
    end
  end

  always_ff @(posedge clk) begin
    out_blk.slot   <= s3_blk_q.slot;
    out_blk.marker <= s3_valid_q && mark;
    out_blk.tag    <= s3_blk_q.tag;
    out_blk.blk    <= s3_blk_q.blk;
  end

  always_comb begin
    held = '0;
    for (int s = 0; s < SLOTS; s++) begin
      if (locked_q[s]) begin
        held[lane_q[s]] = 1'b1;
      end
    end
  end

  assign map.locked = locked_q;
  assign map.lane   = lane_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // verible-verilog-format: off
`ifndef SYNTHESIS
  localparam int LATENCY = 4;

  a_slot_range :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> int'(in_blk.slot) < SLOTS);

  a_mode_copy :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> mode_q == $past(mode_in));

  a_restart_clears :
  assert property (@(posedge clk) disable iff (!rst_n) restart |=> locked_q == '0 && cand_q == '0);

  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> ##LATENCY out_valid);

  a_no_extra :
  assert property (@(posedge clk) disable iff (!rst_n) s3_valid_q |-> $past(in_valid, LATENCY - 1));

  a_seen_marks :
  assert property (@(posedge clk) disable iff (!rst_n) marker_seen |-> out_valid && out_blk.marker);

  a_mismatch_not_data :
  assert property (@(posedge clk) disable iff (!rst_n) |mismatch && !$past(
    mode_q
  ) |-> out_blk.blk.hdr != HDR_DATA);

  a_drop_fec :
  assert property (@(posedge clk) disable iff (!rst_n) drop |-> $past(
    mode_q
  ) && !locked_q[0] && !cand_q[0] && (mismatch[0] || $past(
    cand_q[0]
  )));

  a_fec_one_slot :
  assert property (@(posedge clk) disable iff (!rst_n) mode_q && $past(
    mode_q
  ) |-> locked_q[SLOTS-1:1] == '0 && held[PCS_LANES-1:FEC_LANES] == '0);

  a_mismatch_marks :
  assert property (@(posedge clk) disable iff (!rst_n) |mismatch |-> $onehot(
    mismatch
  ) && marker_seen);

  for (genvar s = 0; s < SLOTS; s++) begin : g_check
    a_drop_on_block_lock :
    assert property (@(posedge clk) disable iff (!rst_n) !blk_lock[s] |=> !locked_q[s]);

    a_lock_at_marker :
    assert property (@(posedge clk) disable iff (!rst_n) $rose(
      locked_q[s]
    ) |-> (out_valid && out_blk.marker && (int'(out_blk.slot) == s)) || $past(
      promote[s]
    ));

    a_lock_rule :
    assert property (@(posedge clk) disable iff (!rst_n) $rose(
      locked_q[s]
    ) |-> $past(
      cand_q[s] && due_q[s] && (cand_lane_q[s] == s3_hit_lane_q)
    ) || $past(
      s3_hit_free_q && round_open
    ) || $past(
      promote[s]
    ));

    a_early_candidate :
    assert property (@(posedge clk) disable iff (!rst_n) early_q[s] |-> cand_q[s] && !locked_q[s] &&
                     !due_q[s] && (int'(pos_q[s]) < (mode_q ? EARLY_CHUNKS : EARLY_BLOCKS)));

    a_promote_lane :
    assert property (@(posedge clk) disable iff (!rst_n) promote[s] |=> locked_q[s] && (lane_q[s] == $past(
      cand_lane_q[s]
    )));

    a_drop_rule :
    assert property (@(posedge clk) disable iff (!rst_n) $fell(
      locked_q[s]
    ) |-> $past(
      slot_clear[s] || (s3_valid_q && (slot == SLOT_IDX_W'(s)) && slip)
    ) || (mismatch[s] && ($past(
      miss_q[s]
    ) == MISS_W'(MISS_MAX))));

    a_slip_drops :
    assert property (@(posedge clk) disable iff (!rst_n) s3_valid_q && (slot == SLOT_IDX_W'(s)) &&
                     slip |=> !locked_q[s] && !mismatch[s] && !marker_seen);
  end
`endif
  // verible-verilog-format: on

endmodule
