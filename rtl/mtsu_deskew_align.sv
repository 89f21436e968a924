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

    input ml_map_t [LANES-1:0]            map,
    input logic    [LANES-1:0][SLOTS-1:0] mark_wr,
    input logic    [LANES-1:0][SLOTS-1:0] age_ok,
    input logic    [LANES-1:0][SLOTS-1:0] over,
    input logic                           round_fault,

    output logic                             aligned,
    output logic                             load,
    output logic                             fault,
    output logic [PCS_LANES-1:0][LANE_W-1:0] bank_of,
    output logic [PCS_LANES-1:0][SLOT_W-1:0] slot_of
);

  // Markers of one round reach the rings within (depth + 3) rounds of 8 core
  // cycles, the same window that the marker round tracker uses.
  localparam int WINDOW = (CFG.deskew_depth + FAULT_MARGIN) * 8;
  localparam int TIMER_W = $clog2(WINDOW);
  localparam int RINGS = LANES * SLOTS;

  // ==========================================================================
  // Map checks
  // ==========================================================================

  ml_map_t [    LANES-1:0]                            map_q;
  logic    [    LANES-1:0][ SLOTS-1:0][    PCS_W-1:0] lane_q;
  logic    [    LANES-1:0][ SLOTS-1:0][    PCS_W-1:0] cap_lane_q;
  logic                                               map_ok_q;
  logic                                               map_fault_q;
  logic    [PCS_LANES-1:0][LANE_W-1:0]                inv_bank_q;
  logic    [PCS_LANES-1:0][SLOT_W-1:0]                inv_slot_q;
  logic    [PCS_LANES-1:0][LANE_W-1:0]                cap_bank_q;
  logic    [PCS_LANES-1:0][SLOT_W-1:0]                cap_slot_q;

  logic    [    LANES-1:0][ SLOTS-1:0][PCS_LANES-1:0] lane_hot;
  logic    [PCS_LANES-1:0]                            lane_seen;
  logic    [PCS_LANES-1:0][LANE_W-1:0]                inv_bank_d;
  logic    [PCS_LANES-1:0][SLOT_W-1:0]                inv_slot_d;
  logic                                               all_locked;
  logic                                               lane_moved;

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
  logic               load_q;
  logic               fault_q;

  logic [  RINGS-1:0] mark_hit;
  logic               any_mark;
  logic               complete;
  logic               win_close;
  logic               decide;
  logic               align_go;
  logic               skew_fault;
  logic               fault_d;

  assign mark_hit = mark_wr;
  assign any_mark = |mark_hit;
  assign complete = &win_seen_q;
  assign win_close = win_open_q && (win_timer_q == '0);

  // complete round with a valid map: align, or fault when a ring is too deep
  assign decide     = win_open_q && !win_void_q && complete && enable && !aligned_q && !load_q
                      && map_ok_q;
  assign align_go = decide && (&age_ok);
  assign skew_fault = (decide && !(&age_ok))
                      || (win_close && !win_void_q && !complete && win_hold_q && armed_q
                          && enable && !aligned_q && !load_q);

  assign fault_d = skew_fault || (aligned_q && ((|over) || map_fault_q || round_fault));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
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

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_q       <= '0;
      lane_q      <= '0;
      map_ok_q    <= 1'b0;
      map_fault_q <= 1'b0;
      inv_bank_q  <= '0;
      inv_slot_q  <= '0;
      cap_lane_q  <= '0;
      cap_bank_q  <= '0;
      cap_slot_q  <= '0;
      aligned_q   <= 1'b0;
      load_q      <= 1'b0;
      fault_q     <= 1'b0;
    end else begin
      map_q       <= map;
      map_ok_q    <= &lane_seen;
      map_fault_q <= aligned_q && (!all_locked || lane_moved);
      inv_bank_q  <= inv_bank_d;
      inv_slot_q  <= inv_slot_d;
      for (int l = 0; l < LANES; l++) begin
        lane_q[l] <= map_q[l].lane;
      end

      if (align_go) begin
        cap_lane_q <= lane_q;
        cap_bank_q <= inv_bank_q;
        cap_slot_q <= inv_slot_q;
      end

      load_q  <= align_go;
      fault_q <= fault_d;
      if (fault_d || !enable) begin
        aligned_q <= 1'b0;
      end else if (load_q) begin
        aligned_q <= 1'b1;
      end
    end
  end

  assign aligned = aligned_q;
  assign load    = load_q;
  assign fault   = fault_q;
  assign bank_of = cap_bank_q;
  assign slot_of = cap_slot_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_aligned_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) aligned_q |-> $past(enable));
  a_fault_drops :
  assert property (@(posedge clk) disable iff (!rst_n) fault_q |-> !aligned_q);
  a_load_once :
  assert property (@(posedge clk) disable iff (!rst_n) load_q |-> !aligned_q && !$past(load_q));
  a_align_map :
  assert property (@(posedge clk) disable iff (!rst_n) align_go |-> map_ok_q && complete);
  a_window_bound :
  assert property (@(posedge clk) disable iff (!rst_n) win_open_q |-> int'(win_timer_q) < WINDOW);
`endif

endmodule
