// ============================================================================
// mtsu_deskew_align.sv : marker round window, alignment and port faults
// ============================================================================

module mtsu_deskew_align
  import mtsu_pkg::*;
#(
    parameter cfg_t CFG = CFG_DEFAULT
) (
    input logic clk,
    input logic rst_n,
    input logic enable,
    input logic fec_mode,
    input logic restart,

    input ml_map_t [LANES-1:0]            map,
    input logic    [LANES-1:0][SLOTS-1:0] mark_wr,
    input logic    [LANES-1:0][SLOTS-1:0] age_ok,
    input logic    [LANES-1:0][SLOTS-1:0] over,
    input logic                           round_fault,

    output logic                             aligned,
    output logic                             round_aligned,
    output logic                             row_aligned,
    output logic                             load,
    output logic                             fault,
    output logic [PCS_LANES-1:0][LANE_W-1:0] bank_of,
    output logic [PCS_LANES-1:0][SLOT_W-1:0] slot_of,
    output logic [FEC_LANES-1:0][LANE_W-1:0] fec_bank_of
);

  // Markers of one round reach the rings within (depth + 3) rounds of 8 core
  // cycles, the same window that the marker round tracker uses. The marker
  // chunks of one codeword span the same time in RS-FEC mode.
  localparam int WINDOW = (CFG.deskew_depth + FAULT_MARGIN) * 8;
  localparam int TIMER_W = $clog2(WINDOW);
  localparam int RINGS = LANES * SLOTS;

  // ==========================================================================
  // Map checks
  // ==========================================================================

  ml_map_t [    LANES-1:0]                               map_q;
  logic    [    LANES-1:0][    SLOTS-1:0][    PCS_W-1:0] lane_q;
  logic    [    LANES-1:0][    SLOTS-1:0][    PCS_W-1:0] cap_lane_q;
  logic                                                  map_ok_q;
  logic                                                  map_fault_q;
  logic    [PCS_LANES-1:0][   LANE_W-1:0]                inv_bank_q;
  logic    [PCS_LANES-1:0][   SLOT_W-1:0]                inv_slot_q;
  logic    [PCS_LANES-1:0][   LANE_W-1:0]                cap_bank_q;
  logic    [PCS_LANES-1:0][   SLOT_W-1:0]                cap_slot_q;

  logic    [    LANES-1:0][    SLOTS-1:0][PCS_LANES-1:0] lane_hot;
  logic    [PCS_LANES-1:0]                               lane_seen;
  logic    [PCS_LANES-1:0][   LANE_W-1:0]                inv_bank_d;
  logic    [PCS_LANES-1:0][   SLOT_W-1:0]                inv_slot_d;
  logic                                                  all_locked;
  logic                                                  lane_moved;

  logic    [    LANES-1:0][FEC_LANES-1:0]                fec_hot;
  logic    [FEC_LANES-1:0]                               fec_seen;
  logic    [FEC_LANES-1:0][   LANE_W-1:0]                fec_bank_d;
  logic    [FEC_LANES-1:0][   LANE_W-1:0]                fec_bank_q;
  logic    [FEC_LANES-1:0][   LANE_W-1:0]                cap_fec_bank_q;
  logic                                                  fec_locked;
  logic                                                  fec_moved;

  // lane one-hots, coverage and inverse map
  always_comb begin
    lane_seen  = '0;
    inv_bank_d = '0;
    inv_slot_d = '0;
    all_locked = 1'b1;
    lane_moved = 1'b0;
    for (int l = 0; l < LANES; l++) begin
      for (int s = 0; s < SLOTS; s++) begin
        lane_hot[l][s] = '0;
        for (int k = 0; k < PCS_LANES; k++) begin
          lane_hot[l][s][k] = map_q[l].locked[s] && (map_q[l].lane[s] == PCS_W'(k));
        end
        lane_seen |= lane_hot[l][s];
        for (int k = 0; k < PCS_LANES; k++) begin
          inv_bank_d[k] |= lane_hot[l][s][k] ? LANE_W'(l) : '0;
          inv_slot_d[k] |= lane_hot[l][s][k] ? SLOT_W'(s) : '0;
        end
        all_locked &= map_q[l].locked[s];
        lane_moved |= (map_q[l].lane[s] != cap_lane_q[l][s]);
      end
    end
  end

  // RS-FEC mode: slot 0 of each bank holds one FEC lane
  always_comb begin
    fec_seen   = '0;
    fec_bank_d = '0;
    fec_locked = 1'b1;
    fec_moved  = 1'b0;
    for (int l = 0; l < LANES; l++) begin
      for (int x = 0; x < FEC_LANES; x++) begin
        fec_hot[l][x] = map_q[l].locked[0] && (map_q[l].lane[0] == PCS_W'(x));
        fec_bank_d[x] |= fec_hot[l][x] ? LANE_W'(l) : '0;
      end
      fec_seen |= fec_hot[l];
      fec_locked &= map_q[l].locked[0];
      fec_moved |= (map_q[l].lane[0] != cap_lane_q[l][0]);
    end
  end

  // ==========================================================================
  // Round window
  // ==========================================================================

  logic               win_open_q;
  logic [TIMER_W-1:0] win_timer_q;
  logic [  RINGS-1:0] win_seen_q;
  logic               win_void_q;
  logic               win_hold_q;
  logic               armed_q;
  logic               aligned_q;
  logic               round_aligned_q;
  logic               row_aligned_q;
  logic               load_q;
  logic               fault_q;

  logic [  RINGS-1:0] used;
  logic [  RINGS-1:0] mark_hit;
  logic               ages_ok;
  logic               too_deep;
  logic               any_mark;
  logic               complete;
  logic               win_close;
  logic               decide;
  logic               align_go;
  logic               skew_fault;
  logic               fault_d;
  logic               aligned_d;

  // only ring 0 of each bank is in use in RS-FEC mode
  always_comb begin
    used = '1;
    if (fec_mode) begin
      used = '0;
      for (int l = 0; l < LANES; l++) begin
        used[l*SLOTS] = 1'b1;
      end
    end
  end

  assign mark_hit = mark_wr & used;
  assign ages_ok = &(age_ok | ~used);
  assign too_deep = |(over & used);
  assign any_mark = |mark_hit;
  assign complete = &(win_seen_q | ~used);
  assign win_close = win_open_q && (win_timer_q == '0);

  // complete round with a valid map: align, or fault when a ring is too deep
  assign decide     = win_open_q && !win_void_q && complete && enable && !aligned_q && !load_q
                      && map_ok_q;
  assign align_go = decide && ages_ok;
  assign skew_fault = (decide && !ages_ok)
                      || (win_close && !win_void_q && !complete && win_hold_q && armed_q
                          && enable && !aligned_q && !load_q);

  // a restart drops alignment without a fault
  assign fault_d = !restart
                   && (skew_fault || (aligned_q && (too_deep || map_fault_q || round_fault)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_open_q  <= 1'b0;
      win_timer_q <= '0;
      win_seen_q  <= '0;
      win_void_q  <= 1'b0;
      win_hold_q  <= 1'b0;
      armed_q     <= 1'b0;
    end else if (restart) begin
      win_open_q  <= 1'b0;
      win_timer_q <= '0;
      win_seen_q  <= '0;
      win_void_q  <= 1'b0;
      win_hold_q  <= 1'b0;
      armed_q     <= 1'b0;
    end else begin
      if (!win_open_q) begin
        if (any_mark) begin
          win_open_q  <= 1'b1;
          win_timer_q <= TIMER_W'(WINDOW - 1);
          win_seen_q  <= mark_hit;
          win_void_q  <= aligned_q || !enable;
          win_hold_q  <= map_ok_q;
        end
      end else begin
        win_timer_q <= win_timer_q - 1'b1;
        win_seen_q  <= win_seen_q | mark_hit;
        win_hold_q  <= win_hold_q && map_ok_q;
        if (decide || fault_d || aligned_q || !enable) begin
          win_void_q <= 1'b1;
        end
        if (win_close) begin
          win_open_q <= 1'b0;
        end
      end

      // an incomplete window faults only once a whole window has been seen
      if (!enable) begin
        armed_q <= 1'b0;
      end else if (win_close) begin
        armed_q <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Alignment state
  // ==========================================================================

  // The mode changes only with a restart, which clears alignment, so each
  // reader's own aligned flag is a register with no gate behind it.
  always_comb begin
    aligned_d = aligned_q;
    if (fault_d || !enable || restart) begin
      aligned_d = 1'b0;
    end else if (load_q) begin
      aligned_d = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_q           <= '0;
      lane_q          <= '0;
      map_ok_q        <= 1'b0;
      map_fault_q     <= 1'b0;
      inv_bank_q      <= '0;
      inv_slot_q      <= '0;
      cap_lane_q      <= '0;
      cap_bank_q      <= '0;
      cap_slot_q      <= '0;
      fec_bank_q      <= '0;
      cap_fec_bank_q  <= '0;
      aligned_q       <= 1'b0;
      round_aligned_q <= 1'b0;
      row_aligned_q   <= 1'b0;
      load_q          <= 1'b0;
      fault_q         <= 1'b0;
    end else begin
      map_q      <= map;
      inv_bank_q <= inv_bank_d;
      inv_slot_q <= inv_slot_d;
      fec_bank_q <= fec_bank_d;
      if (fec_mode) begin
        map_ok_q    <= &fec_seen;
        map_fault_q <= aligned_q && (!fec_locked || fec_moved);
      end else begin
        map_ok_q    <= &lane_seen;
        map_fault_q <= aligned_q && (!all_locked || lane_moved);
      end
      for (int l = 0; l < LANES; l++) begin
        lane_q[l] <= map_q[l].lane;
      end

      if (align_go) begin
        cap_lane_q <= lane_q;
        cap_bank_q <= inv_bank_q;
        cap_slot_q <= inv_slot_q;
        cap_fec_bank_q <= fec_bank_q;
      end

      load_q          <= align_go && !restart;
      fault_q         <= fault_d;
      aligned_q       <= aligned_d;
      round_aligned_q <= aligned_d && !fec_mode;
      row_aligned_q   <= aligned_d && fec_mode;
    end
  end

  assign aligned = aligned_q;
  assign round_aligned = round_aligned_q;
  assign row_aligned = row_aligned_q;
  assign load    = load_q;
  assign fault   = fault_q;
  assign bank_of = cap_bank_q;
  assign slot_of = cap_slot_q;
  assign fec_bank_of = cap_fec_bank_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_aligned_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) aligned_q |-> $past(enable));
  a_fault_drops :
  assert property (@(posedge clk) disable iff (!rst_n) fault_q |-> !aligned_q);
  a_reader_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
    round_aligned_q == (aligned_q && !fec_mode) && row_aligned_q == (aligned_q && fec_mode));
  a_load_once :
  assert property (@(posedge clk) disable iff (!rst_n) load_q |-> !aligned_q && !$past(load_q));
  a_align_map :
  assert property (@(posedge clk) disable iff (!rst_n) align_go |-> map_ok_q && complete);
  a_restart_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) restart |=> !aligned_q && !fault_q && !load_q);
  for (genvar i = 0; i < FEC_LANES; i++) begin : g_check
    for (genvar j = i + 1; j < FEC_LANES; j++) begin : g_pair
      a_fec_banks_distinct :
      assert property (@(posedge clk) disable iff (!rst_n)
        aligned_q && fec_mode |-> cap_fec_bank_q[i] != cap_fec_bank_q[j]);
    end
  end
  a_window_bound :
  assert property (@(posedge clk) disable iff (!rst_n) win_open_q |-> int'(win_timer_q) < WINDOW);
`endif

endmodule
