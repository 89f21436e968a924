// ============================================================================
// mtsu_tb_time_mon.svh : step requests and PPS output against the model
// ============================================================================

  // ==========================================================================
  // Model imports
  // ==========================================================================

  import "DPI-C" function void mtsu_pps_model_start(input longint release_edge,
                                                    input longint rate);
  import "DPI-C" function longint mtsu_pps_model_anchor(input longint n,
                                                        input longint tb_visible);
  import "DPI-C" function void mtsu_pps_model_write(input int which, input longint at_edge,
                                                    input longint value);
  import "DPI-C" function void mtsu_pps_model_step(input longint at_edge, input int neg,
                                                   input longint sec, input longint ns);
  import "DPI-C" function void mtsu_pps_model_run(input longint n);
  import "DPI-C" function int mtsu_pps_model_events();
  import "DPI-C" function void mtsu_pps_model_event(input int i, output longint at_edge,
                                                    output int level, output int code);
  import "DPI-C" function longint mtsu_pps_model_tod(input longint n);
  import "DPI-C" function longint mtsu_pps_model_period();
  import "DPI-C" function int mtsu_pps_model_ambiguous();
  import "DPI-C" function longint mtsu_pps_model_peek_tod(input longint n);
  import "DPI-C" function longint mtsu_pps_model_peek_reach(input longint from,
                                                            input longint tick_ns);
  import "DPI-C" function longint mtsu_pps_model_peek_rise(input longint from,
                                                           input longint limit);
  import "DPI-C" function longint mtsu_pps_model_rate(input longint n);
  import "DPI-C" function longint mtsu_pps_model_rate_align(input longint n,
                                                            input longint tb_visible,
                                                            input longint first,
                                                            input longint last);

  localparam int TT_PERIOD  = 0;
  localparam int TT_WIDTH   = 1;
  localparam int TT_DELAY   = 2;
  localparam int TT_RATE    = 3;
  localparam int TT_NOMINAL = 4;
  localparam int TT_LIMIT   = 5;

  // rate registers
  localparam logic [15:0] R_NOMINAL_LO = 16'h048;
  localparam logic [15:0] R_NOMINAL_HI = 16'h04C;
  localparam logic [15:0] R_RATE_LIMIT = 16'h050;
  localparam logic [15:0] R_APPLIED_LO = 16'h060;
  localparam logic [15:0] R_APPLIED_HI = 16'h064;

  localparam int TT_LAND_EDGES = 59;
  localparam int TT_RATE_EDGES = 32;

  // ==========================================================================
  // Write requests seen on the register port
  // ==========================================================================

  // Each write is followed from its handshakes to its response. The edge
  // at which it takes effect is the one ending the cycle after the later
  // handshake (register map, section 5.1).
  typedef struct {
    logic [15:0] addr;
    logic [31:0] data;
    longint      at_edge;
  } tt_write_t;

  typedef struct {
    longint at_edge;
    bit     neg;
    longint sec;
    longint ns;
  } tt_step_t;

  bit          tt_aw_seen;
  bit          tt_w_seen;
  logic [15:0] tt_aw_addr;
  logic [31:0] tt_w_data;
  longint      tt_aw_edge;
  longint      tt_w_edge;
  tt_write_t   tt_writes         [$];
  longint      tt_step_ns_reg;
  longint      tt_step_sec_reg;
  logic [31:0] tt_rate_lo_reg;
  logic [31:0] tt_nominal_lo_reg;
  tt_step_t    tt_steps          [$];
  int          tt_refused;
  longint      tt_release_edge;
  logic        tt_rst_q = 1'b0;

  // last accepted software step, for the servo's stale-sample rule
  longint      tt_sw_step_edge = -1;

  // ==========================================================================
  // PPS output and time-of-day bus as seen
  // ==========================================================================

  longint      tt_level_edge     [$];
  bit          tt_level_value    [$];
  longint      tt_code_edge      [$];
  int          tt_code_value     [$];
  longint      tt_epoch_edge     [$];
  logic        tt_pps_q;
  logic [7:0]  tt_code_q;
  logic [EPOCH_W-1:0] tt_epoch_q;

  function automatic longint tt_edge_of(input real t_ns);
    return longint'($floor(t_ns / CORE_PERIOD_NS + 0.5));
  endfunction

  function automatic void tt_write_done(input tt_write_t wr, input logic [1:0] resp);
    if (resp != 2'b00) begin
      if (wr.addr == R_STEP_CTRL && wr.data[0]) begin
        tt_refused++;
      end
      return;
    end
    case (wr.addr)
      R_REF_PERIOD: mtsu_pps_model_write(TT_PERIOD, wr.at_edge, longint'(wr.data[29:0]));
      R_PPS_WIDTH:  mtsu_pps_model_write(TT_WIDTH, wr.at_edge, longint'(wr.data[29:0]));
      R_DELAY_STEP: mtsu_pps_model_write(TT_DELAY, wr.at_edge, longint'(wr.data[15:0]));
      R_RATE_LO:    tt_rate_lo_reg = wr.data;
      R_RATE_HI:    mtsu_pps_model_write(TT_RATE, wr.at_edge,
                                         longint'({wr.data[11:0], tt_rate_lo_reg}));
      R_NOMINAL_LO: tt_nominal_lo_reg = wr.data;
      R_NOMINAL_HI: mtsu_pps_model_write(TT_NOMINAL, wr.at_edge,
                                         longint'({wr.data[11:0], tt_nominal_lo_reg}));
      R_RATE_LIMIT: mtsu_pps_model_write(TT_LIMIT, wr.at_edge, longint'(wr.data));
      R_STEP_NS:    tt_step_ns_reg = longint'(wr.data[29:0]);
      R_STEP_SEC_LO: tt_step_sec_reg = (tt_step_sec_reg & 64'hFFFF_0000_0000) | longint'(wr.data);
      R_STEP_SEC_HI: tt_step_sec_reg = (tt_step_sec_reg & 64'hFFFF_FFFF) |
                                       (longint'(wr.data[15:0]) << 32);
      R_STEP_CTRL: begin
        if (wr.data[0]) begin
          tt_step_t st;

          st.at_edge = wr.at_edge;
          st.neg = wr.data[1];
          st.sec = tt_step_sec_reg;
          st.ns = tt_step_ns_reg;
          tt_steps.push_back(st);
          tt_sw_step_edge = wr.at_edge;
          mtsu_pps_model_step(st.at_edge, int'(st.neg), st.sec, st.ns);
        end
      end
      default: ;
    endcase
  endfunction

  always @(negedge clk) begin
    longint n;

    n = longint'(core_cycles);
    if (rst_n !== 1'b1) begin
      tt_aw_seen = 1'b0;
      tt_w_seen = 1'b0;
      tt_writes.delete();
      tt_step_ns_reg = 0;
      tt_step_sec_reg = 0;
      tt_rate_lo_reg = RATE_NOMINAL[31:0];
      tt_nominal_lo_reg = RATE_NOMINAL[31:0];
    end else begin
      // new session after each core reset: the model starts on the first edge
      if (tt_rst_q !== 1'b1) begin
        tt_release_edge = n + 1;
        tt_steps.delete();
        tt_level_edge.delete();
        tt_level_value.delete();
        tt_code_edge.delete();
        tt_code_value.delete();
        tt_epoch_edge.delete();
        tt_pps_q = 1'b0;
        tt_code_q = 8'h0;
        tt_epoch_q = '0;
        tt_sw_step_edge = -1;
        mtsu_pps_model_start(tt_release_edge, longint'(RATE_NOMINAL));
      end
      if (axil_req.awvalid && axil_rsp.awready === 1'b1) begin
        tt_aw_seen = 1'b1;
        tt_aw_addr = axil_req.awaddr & 16'hFFFC;
        tt_aw_edge = n;
      end
      if (axil_req.wvalid && axil_rsp.wready === 1'b1) begin
        tt_w_seen = 1'b1;
        tt_w_data = axil_req.wdata;
        tt_w_edge = n;
      end
      if (tt_aw_seen && tt_w_seen) begin
        tt_write_t wr;

        wr.addr = tt_aw_addr;
        wr.data = tt_w_data;
        wr.at_edge = ((tt_aw_edge > tt_w_edge) ? tt_aw_edge : tt_w_edge) + 2;
        tt_writes.push_back(wr);
        tt_aw_seen = 1'b0;
        tt_w_seen = 1'b0;
      end
      if (axil_rsp.bvalid === 1'b1 && axil_req.bready && tt_writes.size() != 0) begin
        tt_write_done(tt_writes.pop_front(), axil_rsp.bresp);
      end

      // transitions after edge n
      if (pps_out !== tt_pps_q) begin
        tt_level_edge.push_back(n);
        tt_level_value.push_back(pps_out === 1'b1);
        tt_pps_q = pps_out;
      end
      if (pps_code_out !== tt_code_q) begin
        tt_code_edge.push_back(n);
        tt_code_value.push_back(int'(pps_code_out));
        tt_code_q = pps_code_out;
      end
      if (`MTSU_TOD_BUS.epoch !== tt_epoch_q) begin
        tt_epoch_edge.push_back(n);
        tt_epoch_q = `MTSU_TOD_BUS.epoch;
      end
    end
    tt_rst_q = rst_n;
  end

  // ==========================================================================
  // Checks
  // ==========================================================================

  function automatic int tt_code_at(input longint n);
    int code = 0;

    foreach (tt_code_edge[i]) begin
      if (tt_code_edge[i] <= n) begin
        code = tt_code_value[i];
      end
    end
    return code;
  endfunction

  // pps_out and pps_code_out on edges first to last against the model. A
  // rise on the edge of the previous fall shows no transition, so only its
  // code is compared.
  function automatic int tt_pps_compare(input string name, input longint first,
                                        input longint last);
    longint exp_edge   [$];
    bit     exp_value  [$];
    longint seen_edge  [$];
    bit     seen_value [$];
    int     errors = 0;
    int     rises = 0;
    int     events;
    int     i;
    int     j;

    mtsu_pps_model_run(last);
    if (mtsu_pps_model_ambiguous() != 0) begin
      tb_error($sformatf("%s: the model has a tick within 200 cycles of the core reset release",
                         name));
      errors++;
    end
    events = mtsu_pps_model_events();
    for (int k = 0; k < events; k++) begin
      longint at_edge;
      int     level;
      int     code;

      mtsu_pps_model_event(k, at_edge, level, code);
      if (at_edge < first || at_edge > last) begin
        continue;
      end
      if (level != 0) begin
        int seen_code = tt_code_at(at_edge);
        longint fall = -1;

        rises++;
        for (int m = k + 1; m < events; m++) begin
          longint e2;
          int     l2;
          int     c2;

          mtsu_pps_model_event(m, e2, l2, c2);
          if (l2 != 2) begin
            fall = (l2 == 0) ? e2 : -1;
            break;
          end
        end
        $display("%s: pulse at edge %0d (%0d after the window opened), code %0d, model code %0d, falls at edge %0d%s",
                 name, at_edge, at_edge - first, seen_code, code, fall,
                 level == 2 ? ", rising on the previous fall" : "");
        if (seen_code != code) begin
          tb_error($sformatf("%s: pulse at edge %0d has code %0d, the model %0d", name, at_edge,
                             seen_code, code));
          errors++;
        end
      end
      if (level != 2) begin
        exp_edge.push_back(at_edge);
        exp_value.push_back(level == 1);
      end
    end
    foreach (tt_level_edge[k]) begin
      if (tt_level_edge[k] >= first && tt_level_edge[k] <= last) begin
        seen_edge.push_back(tt_level_edge[k]);
        seen_value.push_back(tt_level_value[k]);
      end
    end

    // both lists in edge order
    i = 0;
    j = 0;
    while (i < exp_edge.size() || j < seen_edge.size()) begin
      if (i < exp_edge.size() && j < seen_edge.size() && exp_edge[i] == seen_edge[j] &&
          exp_value[i] == seen_value[j]) begin
        i++;
        j++;
      end else if (j >= seen_edge.size() ||
                   (i < exp_edge.size() && exp_edge[i] <= seen_edge[j])) begin
        tb_error($sformatf("%s: pps_out %s expected at edge %0d (%0d after the window opened) is missing",
                           name, exp_value[i] ? "rise" : "fall", exp_edge[i],
                           exp_edge[i] - first));
        errors++;
        i++;
      end else begin
        tb_error($sformatf("%s: pps_out %s at edge %0d (%0d after the window opened) not in the model",
                           name, seen_value[j] ? "rise" : "fall", seen_edge[j],
                           seen_edge[j] - first));
        errors++;
        j++;
      end
    end
    $display("%s: %0d pulses in the model from edge %0d to %0d, %0d mismatches", name, rises,
             first, last, errors);
    return errors;
  endfunction

  // Each accepted step lands on the epoch change 59 edges after its ISSUE
  // write took effect (interface specification, section 7.2).
  function automatic int tt_landing_check(input string name);
    int errors = 0;

    foreach (tt_steps[i]) begin
      longint land = tt_steps[i].at_edge + TT_LAND_EDGES;
      bit     found = 1'b0;

      if (land > longint'(core_cycles)) begin
        continue;
      end
      foreach (tt_epoch_edge[k]) begin
        if (tt_epoch_edge[k] == land) begin
          found = 1'b1;
        end
      end
      if (!found) begin
        longint near = -1;

        foreach (tt_epoch_edge[k]) begin
          if (tt_epoch_edge[k] > tt_steps[i].at_edge && near < 0) begin
            near = tt_epoch_edge[k];
          end
        end
        tb_error($sformatf("%s: step %s%0d s %0d ns requested at edge %0d landed at edge %0d, %0d expected",
                           name, tt_steps[i].neg ? "-" : "+", tt_steps[i].sec, tt_steps[i].ns,
                           tt_steps[i].at_edge, near, land));
        errors++;
      end
    end
    return errors;
  endfunction

  // snapshot against the model, bit for bit
  function automatic void tt_snapshot_check(input string name, input snap_t s);
    longint n = tt_edge_of(s.t_ns);
    longint value;
    longint seen;

    mtsu_pps_model_run(n);
    value = mtsu_pps_model_tod(n);
    seen = (s.sec * 64'd1_000_000_000 + longint'(s.ns)) * 64'd65536 + longint'(s.frac);
    if (seen != value) begin
      tb_error($sformatf("%s: snapshot at edge %0d shows %0d s %0d ns %0d frac, the model %.5f ns",
                         name, n, s.sec, s.ns, s.frac, real'(value) / 65536.0));
    end
  endfunction

  task automatic tt_snapshot(input string name, output snap_t s);
    snapshot(s);
    tt_snapshot_check(name, s);
  endtask

  // the model's time base from a snapshot, once after each core reset
  task automatic tt_anchor(input string name);
    snap_t  s;
    longint start;

    snapshot(s);
    start = mtsu_pps_model_anchor(tt_edge_of(s.t_ns), s.tbase);
    $display("%s: time base advancing from edge %0d, %0d edges after the core reset release",
             name, start, start - tt_release_edge);
    tt_snapshot_check(name, s);
  endtask

  // Writes placed so that they take effect at edge target. The bus goes
  // from a call at the falling edge after edge e to effect at edge e + 3.
  task automatic tt_wait_write(input string what, input longint target);
    if (longint'(core_cycles) != target - 3) begin
      @(negedge clk);
    end
    while (longint'(core_cycles) < target - 3) begin
      @(negedge clk);
    end
    if (longint'(core_cycles) != target - 3) begin
      tb_error($sformatf("%s called at edge %0d, too late for edge %0d", what, core_cycles,
                         target));
    end
  endtask

  // one write at edge target
  task automatic tt_write_at(input logic [15:0] addr, input logic [31:0] data,
                             input longint target);
    tt_wait_write($sformatf("write to %h", addr), target);
    reg_write(addr, data);
  endtask

  // Two writes placed so that they take effect at edges target and
  // target + gap, for gaps too short for two writes one after the other
  task automatic tt_write_pair_at(input logic [15:0] addr_first, input logic [31:0] data_first,
                                  input logic [15:0] addr_second,
                                  input logic [31:0] data_second, input longint target,
                                  input int gap);
    logic [1:0] resp_first;
    logic [1:0] resp_second;

    tt_wait_write($sformatf("write pair to %h and %h", addr_first, addr_second), target);
    u_axil.write_pair(addr_first, data_first, addr_second, data_second, gap, resp_first,
                      resp_second);
    if (resp_first != 2'b00 || resp_second != 2'b00) begin
      tb_error($sformatf("write pair to %h and %h responded %0d and %0d", addr_first,
                         addr_second, resp_first, resp_second));
    end
  endtask

  task automatic tt_load_step(input longint amount);
    longint magnitude = amount < 0 ? -amount : amount;

    reg_write(R_STEP_NS, 32'(magnitude % 1_000_000_000));
    reg_write(R_STEP_SEC_LO, 32'(magnitude / 1_000_000_000));
    reg_write(R_STEP_SEC_HI, 32'h0);
  endtask

  // STEP_CTRL write placed at edge target, with the monitor told first
  task automatic tt_issue_at(input longint amount, input longint target);
    longint magnitude = amount < 0 ? -amount : amount;

    @(negedge clk);
    while (longint'(core_cycles) < target - 3) begin
      @(negedge clk);
    end
    u_tod_mon.expect_step(amount < 0, magnitude / 1_000_000_000, magnitude % 1_000_000_000);
    tt_write_at(R_STEP_CTRL, {30'h0, amount < 0, 1'b1}, target);
    if (tt_steps.size() == 0 || tt_steps[$].at_edge != target) begin
      tb_error($sformatf("step not requested at edge %0d", target));
    end
  endtask
