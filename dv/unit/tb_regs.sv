// ============================================================================
// tb_regs.sv : unit testbench of the register block
// ============================================================================

`timescale 1ns / 1fs

module tb;
  import mtsu_pkg::*;

  parameter int PORTS = 2;

  localparam cfg_t CFG = '{ports: PORTS, deskew_depth: 64, frame_words: 512, desc_depth: 256, fec: 1};

  localparam realtime HALF_PERIOD = 0.869565;
  localparam int WATCHDOG = 200000;
  localparam int COUNTERS = 41;
  localparam int IRQ_SOURCES = 8;
  localparam int REF_COUNTERS = 14;

  // cycles of STEP_CTRL.BUSY from the step pulse
  localparam int STEP_BUSY = 64;

  localparam int SERVO_STEP_COUNTER = 10;
  localparam int RANDOM_OPS = 3000;

  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;

  // reset values of the register table
  localparam ref_cfg_t REF_CFG_RESET = '{
      pps_en: 1'b0,
      cal_log2: 5'd12,
      window: 32'h0003_0d40,
      min_width: 32'h64,
      guard: 32'h3e8,
      reanchor: 4'd3,
      mbx_en: 1'b0
  };

  localparam servo_cfg_t SERVO_CFG_RESET = '{
      en: 1'b0,
      src: 1'b0,
      kp: 32'h53a,
      ki: 32'h23e,
      slope_gain: 32'h3bc,
      step_thresh: 32'h3e8,
      step_count: 4'd3,
      outlier_thresh: 32'h0,
      outlier_count: 4'd3,
      interval: 32'h3b9a_ca00,
      holdover: 32'hb2d0_5e00
  };

  localparam port_cfg_t PORT_CFG_RESET = '{
      enable: 1'b0,
      max_len: 14'd9600,
      latency: '0,
      asym: '0
  };

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================

  logic clk;
  logic rst_n;
  logic drv_rst_n;

  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD) clk = ~clk;
  end

  axil_req_t                req;
  axil_rsp_t                rsp;
  lane_cfg_t                lane_cfg;
  marker_cfg_t              marker_cfg;
  trk_cfg_t                 trk_cfg;
  tod_cfg_t                 tod_cfg;
  port_cfg_t   [ PORTS-1:0] port_cfg;
  logic                     step_valid;
  step_t                    step;
  tod_t                     tod;
  logic        [RATE_W-1:0] rate;
  port_stat_t  [ PORTS-1:0] stat;
  port_evt_t   [ PORTS-1:0] evt;
  logic                     irq;
  logic                     sw_step;
  ref_cfg_t                 ref_cfg;
  logic                     cal_start;
  logic                     cal_abort;
  mbx_req_t                 mbx;
  servo_cfg_t               servo_cfg;
  logic                     servo_step_req;
  step_t                    servo_step;
  logic                     servo_step_ack;
  logic        [RATE_W-1:0] servo_rate;
  ref_stat_t                ref_stat;
  ref_evt_t                 ref_evt;
  servo_stat_t              servo_stat;
  servo_evt_t               servo_evt;

  mtsu_regs #(
      .CFG(CFG)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .axil_req      (req),
      .axil_rsp      (rsp),
      .lane_cfg      (lane_cfg),
      .marker_cfg    (marker_cfg),
      .trk_cfg       (trk_cfg),
      .tod_cfg       (tod_cfg),
      .port_cfg      (port_cfg),
      .step_valid    (step_valid),
      .step          (step),
      .sw_step       (sw_step),
      .ref_cfg       (ref_cfg),
      .cal_start     (cal_start),
      .cal_abort     (cal_abort),
      .mbx           (mbx),
      .servo_cfg     (servo_cfg),
      .servo_step_req(servo_step_req),
      .servo_step    (servo_step),
      .servo_step_ack(servo_step_ack),
      .servo_rate    (servo_rate),
      .tod           (tod),
      .rate          (rate),
      .port_stat     (stat),
      .port_evt      (evt),
      .ref_stat      (ref_stat),
      .ref_evt       (ref_evt),
      .servo_stat    (servo_stat),
      .servo_evt     (servo_evt),
      .irq           (irq)
  );

  int cyc;
  int errors;

  always @(posedge clk) begin
    cyc <= cyc + 1;
    if (cyc > WATCHDOG) begin
      $fatal(1, "watchdog: test hung at cycle %0d", cyc);
    end
  end

  task automatic fail(input string msg);
    errors++;
    $error("cycle %0d: %s", cyc, msg);
  endtask

  // ==========================================================================
  // Register map model
  // ==========================================================================

  typedef enum int {
    K_UNMAPPED,
    K_CONST,
    K_RW,
    K_STAGE,
    K_APPLY,
    K_IRQ_STATUS,
    K_APPLIED_LO,
    K_APPLIED_HI,
    K_SNAP_NS,
    K_SNAP,
    K_STEP_CTRL,
    K_LIVE,
    K_COUNTER,
    K_REF_IRQ_STATUS,
    K_REF_CTRL,
    K_REF_LIVE,
    K_RC_LO,
    K_RC_HI,
    K_REF_COUNTER
  } kind_e;

  function automatic int page_of(input int addr);
    return addr >> 12;
  endfunction

  function automatic int ofs_of(input int addr);
    return addr & 32'hffc;
  endfunction

  function automatic kind_e kind(input int addr);
    int page = page_of(addr);
    int ofs = ofs_of(addr);
    if (page == 0) begin
      case (ofs)
        'h000, 'h004, 'h008, 'h00c: return K_CONST;
        'h010: return K_IRQ_STATUS;
        'h014, 'h020, 'h024, 'h030, 'h034, 'h050, 'h054, 'h058, 'h05c, 'h090, 'h094, 'h098:
        return K_RW;
        'h040, 'h048: return K_STAGE;
        'h044, 'h04c: return K_APPLY;
        'h060: return K_APPLIED_LO;
        'h064: return K_APPLIED_HI;
        'h070: return K_SNAP_NS;
        'h074, 'h078, 'h07c, 'h080, 'h084: return K_SNAP;
        'h09c: return K_STEP_CTRL;
        'h018: return K_REF_IRQ_STATUS;
        'h01c, 'h200, 'h204, 'h208, 'h20c, 'h210, 'h214, 'h218, 'h21c, 'h220, 'h224: return K_RW;
        'h304, 'h308, 'h30c, 'h310, 'h330, 'h334, 'h338, 'h33c: return K_RW;
        'h300: return K_REF_CTRL;
        'h230, 'h314: return K_REF_LIVE;
        'h234, 'h23c, 'h244, 'h318, 'h320: return K_RC_LO;
        'h238, 'h240, 'h248, 'h31c, 'h324: return K_RC_HI;
        default: begin
          if (ofs >= 'h100 && ofs <= 'h14c) return K_RW;
          if (ofs >= 'h250 && ofs <= 'h260) return K_REF_COUNTER;
          if (ofs >= 'h340 && ofs <= 'h360) return K_REF_COUNTER;
          return K_UNMAPPED;
        end
      endcase
    end
    if (page > PORTS) return K_UNMAPPED;
    if (ofs <= 'h010) return K_RW;
    if (ofs inside {'h014, 'h020, 'h024, 'h028}) return K_LIVE;
    if (ofs >= 'h030 && ofs <= 'h03c) return K_LIVE;
    if (ofs >= 'h040 && ofs <= 'h050) return K_LIVE;
    if (ofs >= 'h080 && ofs <= 'h0cc) return K_LIVE;
    if (ofs >= 'h100 && ofs <= 'h14c) return K_LIVE;
    if (ofs >= 'h180 && ofs <= 'h1cc) return K_COUNTER;
    if (ofs >= 'h200 && ofs <= 'h20c) return K_COUNTER;
    if (ofs >= 'h240 && ofs <= 'h268) return K_COUNTER;
    if (ofs inside {'h270, 'h274}) return K_COUNTER;
    if (ofs >= 'h280 && ofs <= 'h28c) return K_COUNTER;
    return K_UNMAPPED;
  endfunction

  function automatic logic [31:0] irq_built();
    logic [31:0] mask = '0;
    for (int p = 0; p < PORTS; p++) mask[8*p+:IRQ_SOURCES] = '1;
    return mask;
  endfunction

  function automatic logic [31:0] rw_mask(input int addr);
    int ofs = ofs_of(addr);
    if (page_of(addr) != 0) begin
      case (ofs)
        'h000:   return 32'h1;
        'h004:   return 32'h3fff;
        'h010:   return 32'h7;
        default: return 32'hffff_ffff;
      endcase
    end
    case (ofs)
      'h014: return irq_built();
      'h020: return 32'h03ff_ffff;
      'h024: return 32'h0000_ffff;
      'h030: return 32'hffff_1f1f;
      'h034: return 32'h000f_ffff;
      'h040, 'h048, 'h050, 'h094: return 32'hffff_ffff;
      'h044, 'h04c: return 32'h0000_0fff;
      'h054, 'h058, 'h090: return 32'h3fff_ffff;
      'h05c, 'h098: return 32'h0000_ffff;
      'h01c: return 32'h0000_07ff;
      'h200: return 32'h0000_0003;
      'h214, 'h21c, 'h310: return 32'h0000_000f;
      'h204, 'h208, 'h20c, 'h210, 'h218, 'h220, 'h224: return 32'hffff_ffff;
      'h304, 'h308, 'h30c, 'h334: return 32'hffff_ffff;
      'h330: return 32'h0000_0001;
      'h338, 'h33c: return 32'h0000_ffff;
      default: return 32'h00ff_ffff;
    endcase
  endfunction

  function automatic logic [31:0] reset_value(input int addr);
    int ofs = ofs_of(addr);
    if (page_of(addr) != 0) return (ofs == 'h004) ? 32'h2580 : 32'h0;
    case (ofs)
      'h000: return 32'h4d54_5355;
      'h004: return 32'h0001_0000;
      'h008: return (64 << 8) | PORTS;
      'h00c: return (256 << 16) | 512;
      'h020: return 32'h0040_1040;
      'h024: return 32'h0000_4000;
      'h030: return 32'h199a_1409;
      'h034: return 32'h0000_4000;
      'h040, 'h048: return 32'h37a6_f4df;
      'h044, 'h04c: return 32'h0000_01bd;
      'h050: return 32'h0b65_c6d6;
      'h054: return 32'h3b9a_ca00;
      'h058: return 32'h0001_86a0;
      'h05c: return 32'h0000_028f;
      'h204: return 32'h0000_053a;
      'h208: return 32'h0000_023e;
      'h20c: return 32'h0000_03bc;
      'h210: return 32'h0000_03e8;
      'h214: return 32'h0000_0003;
      'h21c: return 32'h0000_0003;
      'h220: return 32'h3b9a_ca00;
      'h224: return 32'hb2d0_5e00;
      'h300: return 32'h000c_0000;
      'h304: return 32'h0003_0d40;
      'h308: return 32'h0000_0064;
      'h30c: return 32'h0000_03e8;
      'h310: return 32'h0000_0003;
      default: return 32'h0;
    endcase
  endfunction

  function automatic logic [31:0] strb_mask(input logic [3:0] strb);
    logic [31:0] mask;
    for (int b = 0; b < 4; b++) mask[8*b+:8] = {8{strb[b]}};
    return mask;
  endfunction

  // every mapped address, for the reset checks
  int all_addr[$];
  int rw_addr [$];

  function automatic void build_address_lists();
    all_addr.delete();
    rw_addr.delete();
    for (int page = 0; page <= MAX_PORTS; page++) begin
      for (int ofs = 0; ofs < 'h400; ofs += 4) begin
        int a = (page << 12) | ofs;
        if (kind(a) != K_UNMAPPED) all_addr.push_back(a);
        if (kind(a) inside {K_RW, K_STAGE, K_APPLY, K_REF_CTRL}) rw_addr.push_back(a);
      end
    end
  endfunction

  // model state
  logic        [31:0] mdl            [int];
  logic        [31:0] stage_rate;
  logic        [31:0] stage_nominal;
  logic        [31:0] irq_status;
  tod_t               snap_mdl;
  logic        [11:0] applied_mdl;
  int unsigned        cnt            [       PORTS] [COUNTERS];
  int unsigned        ref_cnt        [REF_COUNTERS];
  logic        [10:0] ref_irq_status;
  logic        [31:0] rc_hi          [int];

  function automatic void model_reset();
    mdl.delete();
    foreach (all_addr[i]) mdl[all_addr[i]] = reset_value(all_addr[i]);
    stage_rate    = 32'h37a6_f4df;
    stage_nominal = 32'h37a6_f4df;
    irq_status    = '0;
    snap_mdl      = '0;
    applied_mdl   = '0;
    foreach (cnt[p, c]) cnt[p][c] = 0;
    foreach (ref_cnt[c]) ref_cnt[c] = 0;
    ref_irq_status = '0;
    rc_hi.delete();
    foreach (all_addr[i]) if (kind(all_addr[i]) == K_RC_HI) rc_hi[all_addr[i]] = '0;
  endfunction

  // CAL_LOG2 is held to 8..16
  function automatic logic [31:0] ref_ctrl_value(input logic [31:0] value);
    logic [4:0] log2 = value[20:16];
    if (log2 < 8) log2 = 8;
    if (log2 > 16) log2 = 16;
    return {11'd0, log2, 15'd0, value[0]};
  endfunction

  function automatic int group_of(input int addr);
    int ofs = ofs_of(addr);
    if (page_of(addr) == 0 && ofs inside {'h040, 'h044}) return 'h040;
    if (page_of(addr) == 0 && ofs inside {'h048, 'h04c}) return 'h048;
    return addr & 32'hfffc;
  endfunction

  function automatic void model_write(input int addr, input logic [31:0] data,
                                      input logic [3:0] strb);
    logic [31:0] m = strb_mask(strb);
    int          a = addr & 32'hfffc;
    case (kind(
        a
    ))
      K_RW: mdl[a] = (mdl[a] & ~(m & rw_mask(a))) | (data & m & rw_mask(a));
      K_STAGE: begin
        if (ofs_of(a) == 'h040) stage_rate = (stage_rate & ~m) | (data & m);
        else stage_nominal = (stage_nominal & ~m) | (data & m);
      end
      K_APPLY: begin
        mdl[a]   = ((mdl[a] & ~m) | (data & m)) & 32'hfff;
        mdl[a-4] = (ofs_of(a) == 'h044) ? stage_rate : stage_nominal;
      end
      K_REF_CTRL: mdl[a] = ref_ctrl_value((mdl[a] & ~m) | (data & m));
      default: ;
    endcase
  endfunction

  function automatic int ref_counter_index(input int ofs);
    if (ofs >= 'h340) return (ofs - 'h340) / 4;
    return 9 + (ofs - 'h250) / 4;
  endfunction

  // reference and servo status as the document lays it out
  function automatic logic [31:0] ref_live_value(input int addr);
    logic [31:0] v = '0;
    if (ofs_of(addr) == 'h230) begin
      v[1:0]  = servo_stat.state;
      v[7:4]  = servo_stat.step_run;
      v[11:8] = servo_stat.outlier_run;
      v[16]   = servo_stat.step_wait;
    end else begin
      v[0]    = ref_stat.anchored;
      v[1]    = ref_stat.cal_busy;
      v[2]    = ref_stat.cal_valid;
      v[7:4]  = ref_stat.run;
      v[15:8] = ref_stat.code;
    end
    return v;
  endfunction

  // low word of an RC pair and the high word it captures
  function automatic logic [63:0] rc_pair(input int addr);
    case (ofs_of(
        addr
    ))
      'h234:   return 64'(servo_stat.offset);
      'h23c:   return 64'(servo_stat.freq);
      'h244:   return 64'(servo_stat.adj);
      'h318:   return 64'(ref_stat.offset);
      default: return ref_stat.tb;
    endcase
  endfunction

  function automatic int counter_index(input int ofs);
    if (ofs >= 'h280) return 37 + (ofs - 'h280) / 4;
    if (ofs >= 'h270) return 35 + (ofs - 'h270) / 4;
    if (ofs >= 'h240) return 24 + (ofs - 'h240) / 4;
    if (ofs >= 'h200) return 20 + (ofs - 'h200) / 4;
    return (ofs - 'h180) / 4;
  endfunction

  // live status as the document lays it out
  function automatic logic [31:0] live_value(input int addr);
    int                p = page_of(addr) - 1;
    int                ofs = ofs_of(addr);
    port_stat_t        s = stat[p];
    logic       [31:0] v = '0;
    if (ofs == 'h020) begin
      v[0] = s.aligned;
      v[1] = s.offsets_valid;
      for (int l = 0; l < 4; l++) begin
        v[4+l] = s.trk_acquired[l];
        v[8+l] = s.trk_degraded[l];
      end
    end else if (ofs == 'h014) begin
      v[0] = s.fec_mode;
      for (int l = 0; l < 4; l++) begin
        v[1+l]     = s.fec_lock[l];
        v[5+2*l+:2] = s.map[l].lane[0][1:0];
      end
      v[13] = s.fec_mode && s.aligned;
      v[14] = s.interval_rounded;
    end else if (ofs == 'h024) begin
      for (int l = 0; l < 4; l++) for (int k = 0; k < 5; k++) v[5*l+k] = s.blk_lock[l][k];
    end else if (ofs == 'h028) begin
      for (int l = 0; l < 4; l++) for (int k = 0; k < 5; k++) v[5*l+k] = s.map[l].locked[k];
    end else if (ofs >= 'h030 && ofs <= 'h03c) begin
      for (int k = 0; k < 5; k++) v[5*k+:5] = s.map[(ofs-'h030)/4].lane[k];
    end else if (ofs >= 'h040 && ofs <= 'h050) begin
      for (int m = 0; m < 4; m++) v[8*m+:8] = s.skew[4*((ofs-'h040)/4)+m];
    end else if (ofs >= 'h080 && ofs <= 'h0cc) begin
      v = s.offset[(ofs-'h080)/4];
    end else begin
      int i = (ofs - 'h100) / 4;
      v = {16'h0, s.hdr_err[i/5][i%5]};
    end
    return v;
  endfunction

  // ==========================================================================
  // Stimulus of the status, event and time inputs
  // ==========================================================================

  bit                 evt_random;
  bit                 stat_random;
  int unsigned        evt_rate = 24;
  longint             tod_k;
  logic        [15:0] tod_epoch;
  longint             tod_sec_ofs;
  int                 step_seen;

  function automatic tod_t make_tod(input longint k, input logic [15:0] epoch,
                                    input longint sec_ofs);
    tod_t t;
    t.tb    = {k[47:0], k[15:0] ^ 16'h5a5a};
    t.sec   = 48'(k * 3 + 5 + sec_ofs);
    t.ns    = 30'(k * 7);
    t.frac  = k[15:0] ^ 16'hc3c3;
    t.epoch = epoch;
    return t;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tod_k       <= 0;
      tod_epoch   <= '0;
      tod_sec_ofs <= 0;
      tod         <= '0;
      rate        <= RATE_NOMINAL;
    end else begin
      tod_k <= tod_k + 1;
      if (step_valid) begin
        tod_epoch <= tod_epoch + 1'b1;
        tod_sec_ofs <= tod_sec_ofs + (step.neg ? -longint'(step.sec) : longint'(step.sec));
        tod <= make_tod(
            tod_k + 1,
            tod_epoch + 1'b1,
            tod_sec_ofs + (step.neg ? -longint'(step.sec) : longint'(step.sec))
        );
      end else begin
        tod <= make_tod(tod_k + 1, tod_epoch, tod_sec_ofs);
      end
      if ($urandom_range(15) == 0) rate <= RATE_W'({$urandom, $urandom});
    end
  end

  // directed tests drive evt themselves while evt_random is clear
  bit         evt_was_random;
  port_evt_t  evt_draw;
  port_stat_t stat_draw;

  always @(posedge clk) begin
    for (int p = 0; p < PORTS; p++) begin
      if (evt_random) begin
        for (int b = 0; b < $bits(port_evt_t); b++) begin
          evt_draw[b] = ($urandom_range(evt_rate - 1) == 0);
        end
        // a decoded word holds at most four error blocks
        evt_draw.blk_err = ($urandom_range(evt_rate - 1) == 0) ?
            BLK_ERR_W'($urandom_range(1, WORD_BLOCKS)) : '0;
        evt[p] <= evt_draw;
      end else if (evt_was_random) begin
        evt[p] <= '0;
      end
      if (stat_random && $urandom_range(7) == 0) begin
        for (int w = 0; w < $bits(port_stat_t); w += 32) stat_draw[w+:32] = $urandom;
        stat[p] <= stat_draw;
      end
    end
    evt_was_random <= evt_random;
  end

  // reference capture and servo status and events
  ref_evt_t    ref_evt_draw;
  servo_evt_t  servo_evt_draw;
  ref_stat_t   ref_stat_draw;
  servo_stat_t servo_stat_draw;

  always @(posedge clk) begin
    if (evt_random) begin
      for (int b = 0; b < $bits(ref_evt_t); b++) begin
        ref_evt_draw[b] = ($urandom_range(evt_rate - 1) == 0);
      end
      for (int b = 0; b < $bits(servo_evt_t); b++) begin
        servo_evt_draw[b] = ($urandom_range(evt_rate - 1) == 0);
      end
      ref_evt   <= ref_evt_draw;
      servo_evt <= servo_evt_draw;
    end else if (evt_was_random) begin
      ref_evt   <= '0;
      servo_evt <= '0;
    end
    if (stat_random && $urandom_range(7) == 0) begin
      for (int w = 0; w < $bits(ref_stat_t); w += 32) ref_stat_draw[w+:32] = $urandom;
      for (int w = 0; w < $bits(servo_stat_t); w += 32) servo_stat_draw[w+:32] = $urandom;
      ref_stat   <= ref_stat_draw;
      servo_stat <= servo_stat_draw;
    end
    if (stat_random && $urandom_range(3) == 0) servo_rate <= RATE_W'({$urandom, $urandom});
  end

  // The servo holds its request until it is acknowledged, and drops it
  // when a software step is issued.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      servo_step_req <= 1'b0;
    end else if (servo_step_ack || sw_step) begin
      servo_step_req <= 1'b0;
    end
  end

  // ==========================================================================
  // AXI4-Lite driver
  // ==========================================================================

  typedef struct {
    int          addr;
    logic [31:0] data;
    logic [3:0]  strb;
  } wr_t;

  typedef struct {
    int          addr;
    logic [31:0] data;
    logic [1:0]  resp;
    bit          check;
    bit          defer;
  } rd_exp_t;

  wr_t wr_list[$];
  int  rd_list[$];
  int aw_idx, w_idx, b_idx, ar_idx, r_idx;
  int aw_done, w_done, wr_done;
  int      gap_max;
  int      stall_max;
  int      wr_open   [int];
  rd_exp_t rd_exp    [$];
  int last_aw_cyc, last_w_cyc, last_ar_cyc;
  int          aw_cyc_of  [int];
  int          w_cyc_of   [int];
  logic [ 1:0] last_bresp;
  logic [31:0] last_rdata;
  logic [ 1:0] last_rresp;

  function automatic int gap();
    return (gap_max == 0) ? 0 : $urandom_range(gap_max);
  endfunction

  function automatic void driver_reset();
    wr_list.delete();
    rd_list.delete();
    rd_exp.delete();
    wr_open.delete();
    aw_idx  = 0;
    w_idx   = 0;
    b_idx   = 0;
    ar_idx  = 0;
    r_idx   = 0;
    aw_done = 0;
    w_done  = 0;
    wr_done = 0;
    aw_cyc_of.delete();
    w_cyc_of.delete();
  endfunction

  // address, data and read address channels
  int aw_next;
  int w_next;
  int ar_next;

  always @(posedge clk or negedge drv_rst_n) begin
    if (!drv_rst_n) begin
      req.awvalid <= 1'b0;
      req.wvalid  <= 1'b0;
      req.arvalid <= 1'b0;
      req.awaddr  <= '0;
      req.awprot  <= '0;
      req.wdata   <= '0;
      req.wstrb   <= '0;
      req.araddr  <= '0;
      req.arprot  <= '0;
    end else begin
      aw_next = aw_idx;
      w_next  = w_idx;
      ar_next = ar_idx;
      if (req.awvalid && rsp.awready) begin
        aw_next           = aw_idx + 1;
        last_aw_cyc       = cyc;
        aw_cyc_of[aw_idx] = cyc;
      end
      if (req.wvalid && rsp.wready) begin
        w_next          = w_idx + 1;
        last_w_cyc      = cyc;
        w_cyc_of[w_idx] = cyc;
      end
      if (req.arvalid && rsp.arready) begin
        ar_next     = ar_idx + 1;
        last_ar_cyc = cyc;
      end
      aw_idx = aw_next;
      w_idx  = w_next;
      ar_idx = ar_next;

      if (req.awvalid && !rsp.awready) begin
      end else if (aw_idx < wr_list.size() && gap() == 0) begin
        req.awvalid <= 1'b1;
        req.awaddr  <= 16'(wr_list[aw_idx].addr);
        req.awprot  <= 3'($urandom);
      end else begin
        req.awvalid <= 1'b0;
      end

      if (req.wvalid && !rsp.wready) begin
      end else if (w_idx < wr_list.size() && gap() == 0) begin
        req.wvalid <= 1'b1;
        req.wdata  <= wr_list[w_idx].data;
        req.wstrb  <= wr_list[w_idx].strb;
      end else begin
        req.wvalid <= 1'b0;
      end

      if (req.arvalid && !rsp.arready) begin
      end else if (ar_idx < rd_list.size() && gap() == 0) begin
        req.arvalid <= 1'b1;
        req.araddr  <= 16'(rd_list[ar_idx]);
        req.arprot  <= 3'($urandom);
      end else begin
        req.arvalid <= 1'b0;
      end
    end
  end

  // response channels
  always @(posedge clk or negedge drv_rst_n) begin
    if (!drv_rst_n) begin
      req.bready <= 1'b0;
      req.rready <= 1'b0;
    end else begin
      req.bready <= (stall_max == 0) || ($urandom_range(stall_max) == 0);
      req.rready <= (stall_max == 0) || ($urandom_range(stall_max) == 0);
    end
  end

  // ==========================================================================
  // Monitor and checks
  // ==========================================================================

  function automatic logic [1:0] expected_bresp(input int addr);
    return (kind(addr) == K_UNMAPPED) ? SLVERR : OKAY;
  endfunction

  function automatic rd_exp_t expect_read(input int addr);
    rd_exp_t e;
    int      a = addr & 32'hfffc;
    int      p = page_of(a) - 1;
    e.addr  = addr;
    e.data  = '0;
    e.resp  = OKAY;
    e.check = 1'b1;
    e.defer = 1'b0;
    case (kind(
        a
    ))
      K_UNMAPPED: e.resp = SLVERR;
      K_CONST, K_RW, K_STAGE, K_APPLY, K_REF_CTRL: begin
        e.data  = mdl[a];
        e.check = !wr_open.exists(group_of(a)) || wr_open[group_of(a)] == 0;
      end
      K_IRQ_STATUS: e.data = irq_status;
      K_REF_IRQ_STATUS: e.data = 32'(ref_irq_status);
      K_APPLIED_LO, K_APPLIED_HI, K_LIVE, K_STEP_CTRL, K_REF_LIVE, K_RC_LO: e.defer = 1'b1;
      K_RC_HI: e.data = rc_hi[a];
      K_REF_COUNTER: e.data = ref_cnt[ref_counter_index(ofs_of(a))];
      K_SNAP_NS: begin
        snap_mdl = tod;
        e.data   = 32'(snap_mdl.ns);
      end
      K_SNAP: begin
        case (ofs_of(
            a
        ))
          'h074:   e.data = {snap_mdl.epoch, snap_mdl.frac};
          'h078:   e.data = snap_mdl.sec[31:0];
          'h07c:   e.data = 32'(snap_mdl.sec[47:32]);
          'h080:   e.data = snap_mdl.tb[31:0];
          default: e.data = snap_mdl.tb[63:32];
        endcase
      end
      K_COUNTER: e.data = cnt[p][counter_index(ofs_of(a))];
      default: ;
    endcase
    return e;
  endfunction

  // deferred values are those sampled in the cycle after the handshake
  int                      defer_idx;
  int                      defer_addr;
  wr_t                     b_item;
  rd_exp_t                 r_item;
  logic     [COUNTERS-1:0] evt_vec;
  int                      last_step_cyc;
  logic     [        63:0] pair;
  logic     [  RATE_W-1:0] servo_rate_prev;

  // outputs toward the reference capture unit and the servo, as seen
  int                      cal_start_seen;
  int                      cal_abort_seen;
  int                      last_cal_start_cyc;
  int                      sw_step_seen;
  int                      last_sw_step_cyc;
  int                      ack_seen;
  int                      last_ack_cyc;
  mbx_req_t                commits            [$];
  int                      commit_cyc         [$];

  always @(posedge clk) begin
    if (!rst_n) begin
      defer_idx = -1;
    end else begin
      // deferred sample of the previous read
      if (defer_idx >= 0) begin
        defer_addr = rd_exp[defer_idx].addr & 32'hfffc;
        case (kind(
            defer_addr
        ))
          K_APPLIED_LO: begin
            rd_exp[defer_idx].data = rate[31:0];
            applied_mdl = rate[43:32];
          end
          K_APPLIED_HI: rd_exp[defer_idx].data = 32'(applied_mdl);
          K_LIVE: rd_exp[defer_idx].data = live_value(defer_addr);
          K_REF_LIVE: rd_exp[defer_idx].data = ref_live_value(defer_addr);
          K_RC_LO: begin
            pair = rc_pair(defer_addr);
            rd_exp[defer_idx].data = pair[31:0];
            rc_hi[defer_addr+4] = pair[63:32];
          end
          default: rd_exp[defer_idx].check = 1'b0;
        endcase
        defer_idx = -1;
      end

      // read accepted in this cycle
      if (req.arvalid && rsp.arready) begin
        rd_exp.push_back(expect_read(int'(req.araddr)));
        if (rd_exp[$].defer) defer_idx = rd_exp.size() - 1;
      end

      // A clear takes effect with the later of its two handshakes, ahead of
      // the events of the same cycle, which the document lets win.
      if (req.awvalid && rsp.awready) aw_done++;
      if (req.wvalid && rsp.wready) w_done++;
      while (wr_done < aw_done && wr_done < w_done) begin
        if (kind(wr_list[wr_done].addr) == K_IRQ_STATUS) begin
          irq_status &= ~(wr_list[wr_done].data & strb_mask(wr_list[wr_done].strb));
        end
        if (kind(wr_list[wr_done].addr) == K_REF_IRQ_STATUS) begin
          ref_irq_status &= ~11'(wr_list[wr_done].data & strb_mask(wr_list[wr_done].strb));
        end
        wr_done++;
      end

      // events of this cycle count after the handshake above
      for (int p = 0; p < PORTS; p++) begin
        evt_vec = {
          evt[p].fcs_err,
          evt[p].stamp_invalid,
          evt[p].perr,
          evt[p].resync,
          evt[p].trunc,
          evt[p].cancel,
          evt[p].drop,
          evt[p].frame_err,
          evt[p].frame,
          1'b0,
          evt[p].port_fault,
          evt[p].gray_jump,
          evt[p].mismatch
        };
        for (int c = 0; c < 35; c++) if (evt_vec[c]) cnt[p][c]++;
        // BLK_ERR_CNT, counter 25, adds the error blocks of the word
        cnt[p][25] += evt[p].blk_err;
        if (evt[p].fec.done && evt[p].fec.corrected) cnt[p][35]++;
        if (evt[p].fec.done && evt[p].fec.uncorrectable) cnt[p][36]++;
        if (evt[p].fec.done) for (int x = 0; x < 4; x++) cnt[p][37+x] += evt[p].fec.sym[x];
        if (evt[p].fec.done && evt[p].fec.uncorrectable) irq_status[8*p+6] = 1'b1;
        if (evt[p].fec_align_loss) irq_status[8*p+7] = 1'b1;
        if (evt[p].port_fault) irq_status[8*p+0] = 1'b1;
        if (evt[p].drop) irq_status[8*p+1] = 1'b1;
        if (evt[p].perr) irq_status[8*p+2] = 1'b1;
        if (|evt[p].gray_jump) irq_status[8*p+3] = 1'b1;
        if (evt[p].resync) irq_status[8*p+4] = 1'b1;
        if (evt[p].fcs_err) irq_status[8*p+5] = 1'b1;
      end

      // reference capture and servo events, in the order of the register map
      if (ref_evt.accept) ref_cnt[0]++;
      if (ref_evt.missing) ref_cnt[1]++;
      if (ref_evt.early) ref_cnt[2]++;
      if (ref_evt.glitch) ref_cnt[3]++;
      if (ref_evt.reanchor) ref_cnt[4]++;
      if (ref_evt.mbx_accept) ref_cnt[5]++;
      if (ref_evt.mbx_reject) ref_cnt[6]++;
      if (ref_evt.mbx_overwrite) ref_cnt[7]++;
      if (ref_evt.cal_done) ref_cnt[8]++;
      if (servo_evt.update) ref_cnt[9]++;
      if (servo_step_ack) ref_cnt[SERVO_STEP_COUNTER]++;
      if (servo_evt.outlier) ref_cnt[11]++;
      if (servo_evt.hold_enter) ref_cnt[12]++;
      if (servo_evt.stale) ref_cnt[13]++;
      if (ref_evt.accept) ref_irq_status[0] = 1'b1;
      if (ref_evt.missing) ref_irq_status[1] = 1'b1;
      if (ref_evt.early) ref_irq_status[2] = 1'b1;
      if (ref_evt.glitch) ref_irq_status[3] = 1'b1;
      if (ref_evt.reanchor) ref_irq_status[4] = 1'b1;
      if (ref_evt.mbx_accept) ref_irq_status[5] = 1'b1;
      if (ref_evt.mbx_reject) ref_irq_status[6] = 1'b1;
      if (ref_evt.cal_done) ref_irq_status[7] = 1'b1;
      if (servo_step_ack) ref_irq_status[8] = 1'b1;
      if (servo_evt.hold_enter) ref_irq_status[9] = 1'b1;
      if (servo_evt.hold_leave) ref_irq_status[10] = 1'b1;

      // pulses toward the units
      if (cal_start) begin
        cal_start_seen++;
        last_cal_start_cyc = cyc;
      end
      if (cal_abort) cal_abort_seen++;
      if (cal_start && cal_abort) fail("CAL_START and CAL_ABORT pulses together");
      if (mbx.commit) begin
        commits.push_back(mbx);
        commit_cyc.push_back(cyc);
      end
      if (sw_step) begin
        sw_step_seen++;
        last_sw_step_cyc = cyc;
        if (!step_valid) fail("sw_step without a step pulse");
      end
      if (servo_step_ack) begin
        ack_seen++;
        last_ack_cyc = cyc;
        if (!step_valid || step !== servo_step) fail("servo step acknowledged but not issued");
        if (sw_step) fail("servo and software step in one pulse");
      end
      if (step_valid && !sw_step && !servo_step_ack) fail("step pulse of no source");

      // The applied rate follows the servo while SERVO_CTRL.EN is set and
      // RATE otherwise, one cycle later. Checked while no write to either is
      // in flight.
      if ((!wr_open.exists(
              'h200
          ) || wr_open['h200] == 0) && (!wr_open.exists(
              'h040
          ) || wr_open['h040] == 0)) begin
        if (tod_cfg.rate !== (mdl['h200][0] ? servo_rate_prev : {mdl['h044][11:0], mdl['h040]}))
        begin
          fail($sformatf("rate mux gave 0x%011x with SERVO_CTRL 0x%0x", tod_cfg.rate, mdl['h200]));
        end
      end
      servo_rate_prev = servo_rate;

      // write response
      if (rsp.bvalid && req.bready) begin
        b_item     = wr_list[b_idx];
        last_bresp = rsp.bresp;
        if (kind(b_item.addr) != K_STEP_CTRL && rsp.bresp !== expected_bresp(b_item.addr)) begin
          fail($sformatf("BRESP %0d for write to 0x%04x", rsp.bresp, b_item.addr));
        end
        if (rsp.bresp === OKAY) model_write(b_item.addr, b_item.data, b_item.strb);
        wr_open[group_of(b_item.addr)]--;
        b_idx++;
      end

      // read response
      if (rsp.rvalid && req.rready) begin
        r_item = rd_exp.pop_front();
        if (defer_idx > 0) defer_idx--;
        last_rdata = rsp.rdata;
        last_rresp = rsp.rresp;
        if (rsp.rresp !== r_item.resp) begin
          fail($sformatf("RRESP %0d for read of 0x%04x", rsp.rresp, r_item.addr));
        end
        if (r_item.check && rsp.rdata !== r_item.data) begin
          fail($sformatf(
               "read 0x%04x returned 0x%08x, expected 0x%08x", r_item.addr, rsp.rdata, r_item.data
               ));
        end
        r_idx++;
      end

      if (step_valid) begin
        step_seen++;
        last_step_cyc = cyc;
      end
    end
  end

  // ==========================================================================
  // Test steps
  // ==========================================================================

  task automatic post_write(input int addr, input logic [31:0] data, input logic [3:0] strb = 4'hf);
    wr_t w;
    w.addr = addr;
    w.data = data;
    w.strb = strb;
    wr_list.push_back(w);
    if (!wr_open.exists(group_of(addr))) wr_open[group_of(addr)] = 0;
    wr_open[group_of(addr)]++;
  endtask

  task automatic post_read(input int addr);
    rd_list.push_back(addr);
  endtask

  task automatic drain();
    while (b_idx < wr_list.size() || r_idx < rd_list.size()) @(posedge clk);
    @(posedge clk);
  endtask

  task automatic write_reg(input int addr, input logic [31:0] data);
    post_write(addr, data);
    drain();
  endtask

  task automatic read_reg(input int addr, output logic [31:0] data);
    post_read(addr);
    drain();
    data = last_rdata;
  endtask

  task automatic reset_dut(input int cycles);
    #(HALF_PERIOD / 3);
    rst_n     = 1'b0;
    drv_rst_n = 1'b0;
    driver_reset();
    model_reset();
    repeat (cycles) begin
      @(posedge clk);
      if (rsp.awready || rsp.wready || rsp.arready || rsp.bvalid || rsp.rvalid) begin
        fail("ready or response in reset");
      end
      if (step_valid || irq) fail("step or irq in reset");
      if (sw_step || servo_step_ack || cal_start || cal_abort || mbx.commit) begin
        fail("pulse toward the reference units in reset");
      end
      if (ref_cfg !== REF_CFG_RESET || servo_cfg !== SERVO_CFG_RESET) begin
        fail("reference or servo configuration not at reset values");
      end
      if (lane_cfg !== LANE_CFG_DEFAULT || trk_cfg !== TRK_CFG_DEFAULT
          || tod_cfg !== TOD_CFG_DEFAULT || marker_cfg.interval !== 16'd16384
          || marker_cfg.table_m !== '0) begin
        fail("configuration outputs not at reset values");
      end
      for (int p = 0; p < PORTS; p++) begin
        if (port_cfg[p] !== PORT_CFG_RESET) fail("port configuration not at reset value");
      end
    end
  endtask

  // The driver leaves reset one edge early so that its requests are valid
  // in the first cycle in which the block is out of reset.
  task automatic release_with_access(input int rd_addr, input int wr_addr,
                                     input logic [31:0] wr_data);
    int release_cyc;
    gap_max   = 0;
    stall_max = 0;
    post_read(rd_addr);
    post_write(wr_addr, wr_data);
    @(posedge clk);
    drv_rst_n <= 1'b1;
    @(posedge clk);
    rst_n <= 1'b1;
    release_cyc = cyc + 1;
    drain();
    if (last_ar_cyc != release_cyc || last_aw_cyc != release_cyc || last_w_cyc != release_cyc) begin
      fail($sformatf(
           "first-cycle access not accepted at once (release %0d, ar %0d aw %0d)",
           release_cyc,
           last_ar_cyc,
           last_aw_cyc
           ));
    end
  endtask

  task automatic check_reset_values();
    evt_random = 1'b0;
    foreach (all_addr[i]) begin
      if (kind(
              all_addr[i]
          ) inside {K_CONST, K_RW, K_STAGE, K_APPLY, K_IRQ_STATUS, K_COUNTER, K_SNAP, K_SNAP_NS,
                    K_LIVE, K_APPLIED_LO, K_REF_IRQ_STATUS, K_REF_CTRL, K_REF_LIVE, K_RC_LO,
                    K_RC_HI, K_REF_COUNTER}) begin
        post_read(all_addr[i]);
      end
    end
    drain();
  endtask

  function automatic int avoid_side_effects(input int addr);
    return (kind(addr) inside {K_STEP_CTRL, K_IRQ_STATUS, K_REF_IRQ_STATUS}) ? 'h0ffc : addr;
  endfunction

  task automatic random_traffic(input int ops, input bit with_events);
    evt_random  = with_events;
    stat_random = 1'b1;
    for (int i = 0; i < ops; i++) begin
      int choice;
      int a;
      choice = $urandom_range(9);
      if (choice < 4) begin
        a = rw_addr[$urandom_range(rw_addr.size()-1)];
        post_write(a | $urandom_range(3), $urandom, 4'($urandom));
      end else if (choice == 4) begin
        a = avoid_side_effects(all_addr[$urandom_range(all_addr.size()-1)]);
        post_write(a, $urandom, 4'($urandom));
      end else if (choice == 5) begin
        a = ($urandom_range(15) << 12) | ($urandom_range(1023) << 2);
        post_write(avoid_side_effects(a), $urandom);
        post_read(($urandom_range(15) << 12) | ($urandom_range(1023) << 2));
      end else begin
        post_read(all_addr[$urandom_range(all_addr.size()-1)]);
      end
      if (i % 64 == 63) begin
        while (wr_list.size() - b_idx > 32 || rd_list.size() - r_idx > 32) @(posedge clk);
      end
    end
    drain();
    evt_random = 1'b0;
  endtask

  // post requests at the negedge of cycle c, so they are accepted in c + 1
  task automatic access_at(input int c, input bit do_write, input int waddr,
                           input logic [31:0] wdata, input int rdelay, input int raddr,
                           output int handshake_cyc);
    gap_max   = 0;
    stall_max = 0;
    @(negedge clk);
    while (cyc < c) @(negedge clk);
    if (c >= 0 && cyc != c) fail($sformatf("access planned for cycle %0d came late", c));
    handshake_cyc = cyc + 1;
    if (do_write) post_write(waddr, wdata);
    if (rdelay == 0) post_read(raddr);
    if (rdelay > 0) begin
      repeat (rdelay) @(negedge clk);
      post_read(raddr);
    end
  endtask

  // interrupt sources of a port, in IRQ_STATUS order
  localparam int SRC_FAULT = 0;
  localparam int SRC_DROP = 1;
  localparam int SRC_PERR = 2;
  localparam int SRC_GRAY = 3;
  localparam int SRC_RESYNC = 4;
  localparam int SRC_FCS = 5;
  localparam int SRC_UNCORR = 6;
  localparam int SRC_FEC_ALIGN = 7;

  task automatic drive_event(input int port, input int source, input logic value);
    case (source)
      SRC_FAULT: evt[port].port_fault <= value;
      SRC_DROP: evt[port].drop <= value;
      SRC_PERR: evt[port].perr <= value;
      SRC_GRAY: evt[port].gray_jump[2] <= value;
      SRC_RESYNC: evt[port].resync <= value;
      SRC_UNCORR: begin
        evt[port].fec.done          <= value;
        evt[port].fec.uncorrectable <= value;
      end
      SRC_FEC_ALIGN: evt[port].fec_align_loss <= value;
      default: evt[port].fcs_err <= value;
    endcase
  endtask

  // event pulse in the cycle after the next clock edge
  task automatic pulse_event(input int port, input int source);
    @(posedge clk);
    drive_event(port, source, 1'b1);
    @(posedge clk);
    evt[port] <= '0;
  endtask

  task automatic test_read_write_order();
    int h;
    write_reg('h1004, 32'h111);
    access_at(-1, 1'b1, 'h1004, 32'h222, 0, 'h1004, h);
    drain();
    if (last_aw_cyc != h || last_w_cyc != h || last_ar_cyc != h)
      fail("order test not in one cycle");
    if (last_rdata !== 32'h111) fail($sformatf("same-cycle read gave 0x%08x", last_rdata));
    access_at(-1, 1'b1, 'h1004, 32'h333, 1, 'h1004, h);
    drain();
    if (last_ar_cyc != h + 1) fail("order test read not one cycle later");
    if (last_rdata !== 32'h333) fail($sformatf("next-cycle read gave 0x%08x", last_rdata));
  endtask

  // An event and the AR handshake of a read of its counter in one cycle:
  // the read returns the count before the event, and a read one cycle
  // later includes it.
  task automatic counter_same_cycle(input int addr, input int source, input string name);
    int          h;
    int          port;
    logic [31:0] count_old;
    logic [31:0] count_new;
    port       = page_of(addr) - 1;
    evt_random = 1'b0;
    repeat (2) @(posedge clk);
    read_reg(addr, count_old);
    access_at(-1, 1'b0, 0, 0, 0, addr, h);
    pulse_event(port, source);
    drain();
    if (last_ar_cyc != h) fail($sformatf("%s read not accepted in the event cycle", name));
    if (last_rdata !== count_old) fail($sformatf("%s event in the read cycle was counted", name));
    read_reg(addr, count_new);
    if (count_new !== count_old + 1) fail($sformatf("%s event not counted", name));
    @(posedge clk);
    drive_event(port, source, 1'b1);
    access_at(-1, 1'b0, 0, 0, 0, addr, h);
    @(posedge clk);
    drive_event(port, source, 1'b0);
    drain();
    if (last_rdata !== count_new + 1) begin
      fail($sformatf("%s event one cycle before the read was not counted", name));
    end
  endtask

  task automatic test_counter_same_cycle();
    counter_same_cycle('h1250, SRC_DROP, "DROP_CNT");
    counter_same_cycle('h1268, SRC_FCS, "FCS_ERR_CNT");
    if (PORTS > 1) counter_same_cycle('h2268, SRC_FCS, "port 1 FCS_ERR_CNT");
  endtask

  // FCS_ERR_CNT counts one per pulse, back to back and with gaps, and
  // counts the pulses of its own port only.
  task automatic test_fcs_count();
    logic [31:0] count_start[PORTS];
    logic [31:0] count_end;
    int          pulses;
    evt_random = 1'b0;
    repeat (2) @(posedge clk);
    for (int p = 0; p < PORTS; p++) read_reg('h1268 + 'h1000 * p, count_start[p]);
    pulses = 0;
    @(posedge clk);
    for (int i = 0; i < 200; i++) begin
      logic pulse;
      pulse = (i < 40) || ($urandom_range(2) == 0);
      evt[0].fcs_err <= pulse;
      if (pulse) pulses++;
      @(posedge clk);
    end
    evt[0].fcs_err <= 1'b0;
    repeat (3) @(posedge clk);
    read_reg('h1268, count_end);
    if (count_end !== count_start[0] + 32'(pulses)) begin
      fail($sformatf(
           "FCS_ERR_CNT 0x%08x count_end %0d pulses from 0x%08x", count_end, pulses, count_start[0]
           ));
    end
    for (int p = 1; p < PORTS; p++) begin
      read_reg('h1268 + 'h1000 * p, count_end);
      if (count_end !== count_start[p])
        fail($sformatf("port %0d FCS_ERR_CNT moved with port 0", p));
    end
  endtask

  // Drop events on every cycle bring DROP_CNT of port 0 up to the carry
  // between its 16-bit halves, then random events and back-to-back reads
  // cover the crossing.
  task automatic test_counter_carry();
    int idx;
    idx        = counter_index('h250);
    evt_random = 1'b0;
    gap_max    = 0;
    stall_max  = 0;
    @(posedge clk);
    evt[0].drop <= 1'b1;
    while ((cnt[0][idx] & 'hffff) < 'hfff8) @(posedge clk);
    for (int i = 0; i < 32; i++) begin
      evt[0].drop <= 1'($urandom_range(1));
      post_read('h1250);
      @(posedge clk);
    end
    evt[0].drop <= 1'b0;
    drain();
    if ((cnt[0][idx] & 'hffff) >= 'hfff8) fail("carry window did not cross the half boundary");
    post_read('h1250);
    drain();
  endtask

  task automatic test_irq();
    logic [31:0] v;
    int          h;
    int          c;
    evt_random = 1'b0;
    repeat (2) @(posedge clk);
    write_reg('h001c, 32'h0);
    write_reg('h0010, 32'hffff_ffff);
    write_reg('h0014, 32'hffff_ffff);
    for (int p = 0; p < PORTS; p++) begin
      for (int src = 0; src < IRQ_SOURCES; src++) begin
        @(negedge clk);
        pulse_event(p, src);
        @(negedge clk);
        if (irq !== 1'b0 && p == 0 && src == 0) fail("irq one cycle after the event");
        @(negedge clk);
        if (irq !== 1'b0 && p == 0 && src == 0) fail("irq two cycles after the event");
        @(negedge clk);
        if (irq !== 1'b1) fail($sformatf("irq low three cycles after event %0d.%0d", p, src));
      end
    end
    read_reg('h0010, v);
    if (v !== irq_built()) fail($sformatf("IRQ_STATUS 0x%08x", v));

    // mask gates the output
    write_reg('h0014, 32'h0);
    repeat (2) @(posedge clk);
    if (irq !== 1'b0) fail("irq with mask clear");
    write_reg('h0014, 32'hffff_ffff);
    write_reg('h0010, 32'h0000_0001);
    read_reg('h0010, v);
    if (v !== (irq_built() & ~32'h1)) fail("W1C did not clear bit 0 only");
    write_reg('h0010, 32'hffff_ffff);
    repeat (2) @(posedge clk);
    if (irq !== 1'b0) fail("irq after clearing all");

    // event in the cycle of the later handshake wins over the clear
    access_at(-1, 1'b1, 'h0010, 32'h2, -1, 0, h);
    pulse_event(0, 1);
    drain();
    if (last_aw_cyc != h) fail("W1C not accepted in the expected cycle");
    read_reg('h0010, v);
    if (v[1] !== 1'b1) fail("event lost to a clear in the same cycle");

    // an event one cycle earlier is cleared
    write_reg('h0010, 32'h2);
    @(posedge clk);
    evt[0].drop <= 1'b1;
    c = cyc + 1;
    access_at(-1, 1'b1, 'h0010, 32'h2, -1, 0, h);
    @(posedge clk);
    evt[0].drop <= 1'b0;
    drain();
    if (last_aw_cyc != c + 1) fail("early-event W1C misplaced");
    read_reg('h0010, v);
    if (v[1] !== 1'b0) fail("event one cycle before the clear survived");
  endtask

  // The FCS source of each port alone in IRQ_MASK: the other sources leave
  // irq low, its own event raises irq three cycles later, and a write of
  // one to its bit clears it alone.
  task automatic fcs_irq_alone(input int port);
    logic [31:0] v;
    logic [31:0] expect_status;
    logic [31:0] fcs_bit;
    int          h;
    fcs_bit       = 32'h1 << (8 * port + 5);
    expect_status = '0;
    evt_random    = 1'b0;
    repeat (2) @(posedge clk);
    write_reg('h001c, 32'h0);
    write_reg('h0010, 32'hffff_ffff);
    write_reg('h0014, fcs_bit);
    read_reg('h0014, v);
    if (v !== fcs_bit) fail($sformatf("IRQ_MASK 0x%08x, written 0x%08x", v, fcs_bit));

    // every other source of every port
    for (int p = 0; p < PORTS; p++) begin
      for (int src = 0; src < IRQ_SOURCES; src++) begin
        if (p == port && src == SRC_FCS) continue;
        pulse_event(p, src);
        expect_status |= 32'h1 << (8 * p + src);
      end
    end
    repeat (4) @(posedge clk);
    if (irq !== 1'b0) fail($sformatf("irq with only port %0d FCS enabled and not set", port));
    read_reg('h0010, v);
    if (v !== expect_status) begin
      fail($sformatf("IRQ_STATUS 0x%08x, expected 0x%08x", v, expect_status));
    end

    // own event, irq from e + 3
    @(negedge clk);
    pulse_event(port, SRC_FCS);
    @(negedge clk);
    if (irq !== 1'b0) fail($sformatf("port %0d FCS: irq one cycle after the event", port));
    @(negedge clk);
    if (irq !== 1'b0) fail($sformatf("port %0d FCS: irq two cycles after the event", port));
    @(negedge clk);
    if (irq !== 1'b1) fail($sformatf("port %0d FCS: irq low three cycles after the event", port));
    expect_status |= fcs_bit;
    read_reg('h0010, v);
    if (v !== expect_status) begin
      fail($sformatf("IRQ_STATUS 0x%08x after FCS, expected 0x%08x", v, expect_status));
    end

    // writing zero keeps it, the mask gates it
    write_reg('h0010, ~fcs_bit);
    read_reg('h0010, v);
    if (v !== fcs_bit) fail($sformatf("write of zero to the FCS bit gave 0x%08x", v));
    write_reg('h0014, 32'h0);
    repeat (2) @(posedge clk);
    if (irq !== 1'b0) fail($sformatf("port %0d FCS: irq with mask clear", port));
    write_reg('h0014, fcs_bit);
    repeat (2) @(posedge clk);
    if (irq !== 1'b1) fail($sformatf("port %0d FCS: irq low with mask set again", port));

    // event and clear in one cycle: the event wins
    access_at(-1, 1'b1, 'h0010, fcs_bit, -1, 0, h);
    pulse_event(port, SRC_FCS);
    drain();
    if (last_aw_cyc != h) fail("FCS W1C not accepted in the expected cycle");
    read_reg('h0010, v);
    if (v !== fcs_bit) fail($sformatf("FCS event lost to a clear in the same cycle, 0x%08x", v));

    // write one clears it
    write_reg('h0010, fcs_bit);
    read_reg('h0010, v);
    if (v !== 32'h0) fail($sformatf("W1C of the FCS bit left 0x%08x", v));
    repeat (2) @(posedge clk);
    if (irq !== 1'b0) fail($sformatf("port %0d FCS: irq after W1C", port));
  endtask

  task automatic test_fcs_irq();
    for (int p = 0; p < PORTS; p++) fcs_irq_alone(p);
    write_reg('h0014, 32'h0);
  endtask

  task automatic test_step();
    int          h;
    int          pulse;
    int          seen;
    logic [31:0] v;
    write_reg('h0090, 32'd123456789);
    write_reg('h0094, 32'h89ab_cdef);
    write_reg('h0098, 32'h0000_0123);
    seen = step_seen;
    access_at(-1, 1'b1, 'h009c, 32'h3, -1, 0, h);
    drain();
    pulse = last_step_cyc;
    if (pulse != h + 2) fail($sformatf("step pulse in cycle %0d, write in %0d", pulse, h));
    if (step_seen != seen + 1) fail("step pulse count");
    if (step !== step_t'{neg: 1'b1, sec: 48'h0123_89ab_cdef, ns: 30'd123456789}) begin
      fail("step value");
    end
    if (last_bresp !== OKAY) fail("first step refused");
    read_reg('h009c, v);
    if (v !== 32'h8000_0002) fail($sformatf("STEP_CTRL while busy 0x%08x", v));

    // last busy cycle refuses, first free cycle accepts
    access_at(pulse + STEP_BUSY - 3, 1'b1, 'h009c, 32'h1, -1, 0, h);
    drain();
    if (last_bresp !== SLVERR) fail("request in the last busy cycle not refused");
    if (step_seen != seen + 1) fail("refused request pulsed");
    repeat (STEP_BUSY + 4) @(posedge clk);
    write_reg('h0090, 32'd5);
    if (step.ns !== 30'd123456789) fail("issued step changed by a register write");
    access_at(-1, 1'b1, 'h009c, 32'h1, -1, 0, h);
    drain();
    pulse = last_step_cyc;
    if (last_bresp !== OKAY || step_seen != seen + 2) fail("second step missing");
    if (step !== step_t'{neg: 1'b0, sec: 48'h0123_89ab_cdef, ns: 30'd5})
      fail("second step value");
    access_at(pulse + STEP_BUSY - 2, 1'b1, 'h009c, 32'h1, -1, 0, h);
    drain();
    if (last_bresp !== OKAY || step_seen != seen + 3) fail("request after busy refused");
    read_reg('h009c, v);
    if (v[0] !== 1'b0) fail("ISSUE reads as one");
    repeat (20) @(posedge clk);
  endtask

  // snapshot reads in bursts, with steps in between
  task automatic test_snapshot();
    gap_max   = 0;
    stall_max = 2;
    for (int i = 0; i < 40; i++) begin
      post_read('h0070);
      for (int j = 0; j < 5; j++) post_read('h0074 + 4 * j);
      if (i % 8 == 3) post_write('h009c, 32'h1);
      repeat (8) @(posedge clk);
    end
    drain();
  endtask


  // ==========================================================================
  // Reference capture and servo registers
  // ==========================================================================

  task automatic check_unit_cfg();
    ref_cfg_t   r;
    servo_cfg_t v;
    r.pps_en         = mdl['h300][0];
    r.cal_log2       = mdl['h300][20:16];
    r.window         = mdl['h304];
    r.min_width      = mdl['h308];
    r.guard          = mdl['h30c];
    r.reanchor       = mdl['h310][3:0];
    r.mbx_en         = mdl['h330][0];
    v.en             = mdl['h200][0];
    v.src            = mdl['h200][1];
    v.kp             = mdl['h204];
    v.ki             = mdl['h208];
    v.slope_gain     = mdl['h20c];
    v.step_thresh    = mdl['h210];
    v.step_count     = mdl['h214][3:0];
    v.outlier_thresh = mdl['h218];
    v.outlier_count  = mdl['h21c][3:0];
    v.interval       = mdl['h220];
    v.holdover       = mdl['h224];
    if (ref_cfg !== r) fail("ref_cfg differs from the registers");
    if (servo_cfg !== v) fail("servo_cfg differs from the registers");
  endtask

  // core edge at which write idx takes effect, without response backpressure
  function automatic int effect_cycle(input int idx);
    return ((aw_cyc_of[idx] > w_cyc_of[idx]) ? aw_cyc_of[idx] : w_cyc_of[idx]) + 1;
  endfunction

  task automatic test_ref_ctrl();
    logic [31:0] v;
    int          start_count;
    int          abort_count;
    int          idx;
    int          log2_values [7] = '{0, 7, 8, 12, 16, 17, 31};
    evt_random = 1'b0;
    gap_max    = 0;
    stall_max  = 0;
    foreach (log2_values[i]) begin
      write_reg('h300, (log2_values[i] << 16) | 1);
      read_reg('h300, v);
      if (v !== ref_ctrl_value((log2_values[i] << 16) | 1)) begin
        fail($sformatf("CAL_LOG2 %0d read back 0x%08x", log2_values[i], v));
      end
    end

    // write-only bits, one pulse per write, and START taking ABORT
    start_count = cal_start_seen;
    abort_count = cal_abort_seen;
    post_write('h300, 32'h000c_0100);
    idx = wr_list.size() - 1;
    drain();
    if (cal_start_seen != start_count + 1) fail("CAL_START gave no pulse");
    if (last_cal_start_cyc != effect_cycle(idx) + 1) begin
      fail(
          $sformatf(
          "CAL_START pulse in cycle %0d, write effect in %0d", last_cal_start_cyc, effect_cycle(idx)
          ));
    end
    read_reg('h300, v);
    if (v !== 32'h000c_0000) fail($sformatf("REF_CTRL reads 0x%08x after CAL_START", v));
    write_reg('h300, 32'h000c_0200);
    if (cal_abort_seen != abort_count + 1) fail("CAL_ABORT gave no pulse");
    read_reg('h300, v);
    if (v !== 32'h000c_0000) fail($sformatf("REF_CTRL reads 0x%08x after CAL_ABORT", v));
    write_reg('h300, 32'h000c_0301);
    if (cal_start_seen != start_count + 2 || cal_abort_seen != abort_count + 1) begin
      fail("CAL_START with CAL_ABORT did not start alone");
    end
    post_write('h300, 32'h0000_0300, 4'b1101);
    drain();
    if (cal_start_seen != start_count + 2 || cal_abort_seen != abort_count + 1) begin
      fail("pulse from a write without byte 1");
    end
    check_unit_cfg();
  endtask

  task automatic test_mailbox();
    int          first;
    int          seq_idx[2];
    logic [31:0] v;
    evt_random = 1'b0;
    gap_max    = 0;
    stall_max  = 0;
    write_reg('h330, 32'h1);
    first = commits.size();

    // back to back, and an offset write right behind the commit
    post_write('h334, 32'hdead_beef);
    post_write('h338, 32'h1234_8765);
    post_write('h33c, 32'hffff_0042);
    seq_idx[0] = wr_list.size() - 1;
    post_write('h334, 32'h0bad_f00d);
    post_write('h33c, 32'h0000_ff43, 4'b0001);
    seq_idx[1] = wr_list.size() - 1;
    drain();

    if (commits.size() != first + 2) begin
      fail($sformatf("%0d mailbox commits, expected 2", commits.size() - first));
    end else begin
      if (commits[first].offset !== 48'h8765_dead_beef || commits[first].seq !== 16'h0042) begin
        fail($sformatf("first commit 0x%012x seq 0x%04x", commits[first].offset, commits[first].seq
             ));
      end
      if (commits[first+1].offset !== 48'h8765_0bad_f00d || commits[first+1].seq !== 16'h0043) begin
        fail($sformatf(
             "second commit 0x%012x seq 0x%04x", commits[first+1].offset, commits[first+1].seq));
      end
      for (int i = 0; i < 2; i++) begin
        if (commit_cyc[first+i] != effect_cycle(seq_idx[i])) begin
          fail($sformatf(
               "commit in cycle %0d, MBX_SEQ write effect in %0d",
               commit_cyc[first+i],
               effect_cycle(
                   seq_idx[i]
               )
               ));
        end
      end
    end
    read_reg('h33c, v);
    if (v !== 32'h0000_0043) fail($sformatf("MBX_SEQ reads 0x%08x", v));
    check_unit_cfg();
  endtask

  // event pulse of REF_IRQ_STATUS bit src in the cycle after the next edge
  task automatic pulse_ref_event(input int source);
    @(posedge clk);
    case (source)
      0: ref_evt.accept <= 1'b1;
      1: ref_evt.missing <= 1'b1;
      2: ref_evt.early <= 1'b1;
      3: ref_evt.glitch <= 1'b1;
      4: ref_evt.reanchor <= 1'b1;
      5: ref_evt.mbx_accept <= 1'b1;
      6: ref_evt.mbx_reject <= 1'b1;
      7: ref_evt.cal_done <= 1'b1;
      9: servo_evt.hold_enter <= 1'b1;
      default: servo_evt.hold_leave <= 1'b1;
    endcase
    @(posedge clk);
    ref_evt   <= '0;
    servo_evt <= '0;
  endtask

  task automatic test_ref_irq();
    logic [31:0] v;
    int          h;
    evt_random = 1'b0;
    repeat (2) @(posedge clk);
    write_reg('h0014, 32'h0);
    write_reg('h0018, 32'h7ff);
    write_reg('h001c, 32'hffff_ffff);
    repeat (3) @(posedge clk);
    if (irq !== 1'b0) fail("irq with REF_IRQ_STATUS clear");
    for (int src = 0; src < 11; src++) begin
      if (src == 8) continue;
      @(negedge clk);
      pulse_ref_event(src);
      @(negedge clk);
      if (irq !== 1'b0 && src == 0) fail("irq one cycle after the reference event");
      @(negedge clk);
      if (irq !== 1'b0 && src == 0) fail("irq two cycles after the reference event");
      @(negedge clk);
      if (irq !== 1'b1) fail($sformatf("irq low three cycles after reference event %0d", src));
    end
    read_reg('h0018, v);
    if (v !== 32'h0000_06ff) fail($sformatf("REF_IRQ_STATUS 0x%08x", v));

    // mask and W1C
    write_reg('h001c, 32'h0);
    repeat (2) @(posedge clk);
    if (irq !== 1'b0) fail("irq with REF_IRQ_MASK clear");
    write_reg('h001c, 32'h7ff);
    write_reg('h0018, 32'h0000_0001);
    read_reg('h0018, v);
    if (v !== 32'h0000_06fe) fail("REF_IRQ_STATUS W1C did not clear bit 0 only");
    write_reg('h0018, 32'hffff_ffff);
    repeat (2) @(posedge clk);
    if (irq !== 1'b0) fail("irq after clearing REF_IRQ_STATUS");

    // event in the cycle of the later handshake wins over the clear
    access_at(-1, 1'b1, 'h0018, 32'h2, -1, 0, h);
    pulse_ref_event(1);
    drain();
    read_reg('h0018, v);
    if (v[1] !== 1'b1) fail("reference event lost to a clear in the same cycle");
    write_reg('h0018, 32'h7ff);
  endtask

  // RC pairs: the high word read later returns the copy captured by the
  // low word read, whatever the status did in between
  task automatic test_rc_capture();
    int pairs[5] = '{'h234, 'h23c, 'h244, 'h318, 'h320};
    evt_random  = 1'b0;
    stat_random = 1'b0;
    gap_max     = 0;
    stall_max   = 0;
    foreach (pairs[i]) begin
      @(posedge clk);
      for (int w = 0; w < $bits(ref_stat_t); w += 32) ref_stat_draw[w+:32] = $urandom;
      for (int w = 0; w < $bits(servo_stat_t); w += 32) servo_stat_draw[w+:32] = $urandom;
      ref_stat   <= ref_stat_draw;
      servo_stat <= servo_stat_draw;
      repeat (2) @(posedge clk);
      post_read(pairs[i]);
      repeat (3) @(posedge clk);
      ref_stat   <= ~ref_stat_draw;
      servo_stat <= ~servo_stat_draw;
      repeat (2) @(posedge clk);
      post_read(pairs[i] + 4);
      post_read('h230);
      post_read('h314);
      drain();
    end
  endtask

  task automatic check_rate_follows_servo(input string msg);
    logic [RATE_W-1:0] previous;
    for (int i = 0; i < 8; i++) begin
      @(negedge clk);
      previous = servo_rate;
      @(negedge clk);
      if (tod_cfg.rate !== previous) fail(msg);
    end
  endtask

  task automatic test_rate_mux();
    logic [31:0] v;
    evt_random  = 1'b0;
    stat_random = 1'b1;
    gap_max     = 0;
    stall_max   = 0;
    write_reg('h0040, 32'h1234_5678);
    write_reg('h0044, 32'h0000_01bc);
    write_reg('h0200, 32'h1);
    repeat (20) @(posedge clk);
    check_rate_follows_servo("rate not taken from the servo while enabled");

    // rate writes under the servo are stored and read back
    write_reg('h0040, 32'h0bad_cafe);
    write_reg('h0044, 32'h0000_01be);
    repeat (10) @(posedge clk);
    check_rate_follows_servo("rate write reached the counter under the servo");
    read_reg('h0040, v);
    if (v !== 32'h0bad_cafe) fail("RATE_LO under the servo not read back");
    write_reg('h0200, 32'h0);
    @(posedge clk);
    if (tod_cfg.rate !== 44'h1be_0bad_cafe) fail("RATE not applied after the servo was disabled");
    stat_random = 1'b0;
  endtask

  task automatic servo_request(input step_t value, output int visible_cyc);
    @(posedge clk);
    servo_step     <= value;
    servo_step_req <= 1'b1;
    visible_cyc = cyc + 1;
  endtask

  function automatic step_t sw_step_value(input logic neg);
    return '{neg: neg, sec: {mdl['h098][15:0], mdl['h094]}, ns: mdl['h090][29:0]};
  endfunction

  task automatic expect_no_servo_step(input int acks, input string name);
    repeat (40) @(posedge clk);
    if (ack_seen != acks) fail($sformatf("%s: cancelled servo step was issued", name));
    if (servo_step_req) fail($sformatf("%s: servo request not dropped", name));
  endtask

  // A servo step is issued in the first cycle in which BUSY is clear and no
  // software step takes effect, and its pulse follows in the next cycle.
  task automatic test_step_arbitration();
    step_t        servo_value;
    int           r;
    int           h;
    int           pulse;
    int           acks;
    int           steps;
    int           sws;
    logic  [31:0] v;
    evt_random  = 1'b0;
    stat_random = 1'b0;
    gap_max     = 0;
    stall_max   = 0;
    write_reg('h0090, 32'd7);
    write_reg('h0094, 32'd1);
    write_reg('h0098, 32'd0);
    repeat (40) @(posedge clk);

    // servo step alone
    acks        = ack_seen;
    steps       = step_seen;
    sws         = sw_step_seen;
    servo_value = '{neg: 1'b1, sec: 48'd1, ns: 30'd999_999_999};
    servo_request(servo_value, r);
    repeat (4) @(posedge clk);
    if (ack_seen != acks + 1 || step_seen != steps + 1 || sw_step_seen != sws) begin
      fail("servo step alone not issued once");
    end
    if (last_ack_cyc != r + 1 || last_step_cyc != r + 1) begin
      fail($sformatf("servo step pulse in cycle %0d, request from %0d", last_step_cyc, r));
    end
    if (step !== servo_value) fail("servo step value");
    pulse = last_step_cyc;
    read_reg('h009c, v);
    if (v[31] !== 1'b1) fail("BUSY clear after a servo step");

    // software ISSUE during the servo step's BUSY is refused
    access_at(pulse + 10, 1'b1, 'h009c, 32'h1, -1, 0, h);
    drain();
    if (last_bresp !== SLVERR) fail("ISSUE during a servo step's BUSY not refused");
    if (step_seen != steps + 1) fail("refused ISSUE pulsed");
    access_at(pulse + STEP_BUSY - 2, 1'b1, 'h009c, 32'h1, -1, 0, h);
    drain();
    if (last_bresp !== OKAY) fail("ISSUE after a servo step's BUSY refused");
    if (last_sw_step_cyc != pulse + STEP_BUSY + 1 || sw_step_seen != sws + 1) begin
      fail($sformatf(
           "software step pulse in cycle %0d after servo pulse %0d", last_sw_step_cyc, pulse));
    end
    if (step !== sw_step_value(1'b0)) fail("software step value after a servo step");
    pulse       = last_sw_step_cyc;

    // servo step waits while BUSY
    acks        = ack_seen;
    servo_value = '{neg: 1'b0, sec: 48'd0, ns: 30'd123};
    repeat (2) @(posedge clk);
    servo_request(servo_value, r);
    while (cyc < pulse + STEP_BUSY + 4) @(posedge clk);
    if (ack_seen != acks + 1) fail("waiting servo step not issued");
    if (last_ack_cyc != pulse + STEP_BUSY + 1) begin
      fail($sformatf("waiting servo step pulse in cycle %0d, BUSY from %0d", last_ack_cyc, pulse));
    end
    if (step !== servo_value) fail("waiting servo step value");
    pulse = last_ack_cyc;
    sws   = sw_step_seen;
    access_at(pulse + STEP_BUSY - 3, 1'b1, 'h009c, 32'h1, -1, 0, h);
    drain();
    if (last_bresp !== SLVERR) fail("ISSUE in the last BUSY cycle of a servo step not refused");
    if (sw_step_seen != sws) fail("refused ISSUE pulsed");

    // software step and servo request in one cycle, BUSY clear
    repeat (40) @(posedge clk);
    acks  = ack_seen;
    sws   = sw_step_seen;
    steps = step_seen;
    access_at(-1, 1'b1, 'h009c, 32'h3, -1, 0, h);
    @(posedge clk);
    servo_request('{neg: 1'b0, sec: 48'd2, ns: 30'd5}, r);
    if (r != h + 1) fail($sformatf("tie set up wrong, request %0d, handshake %0d", r, h));
    repeat (3) @(posedge clk);
    if (sw_step_seen != sws + 1 || last_sw_step_cyc != h + 2) fail("software step lost a tie");
    if (step !== sw_step_value(1'b1)) fail("tie step value");
    pulse = last_sw_step_cyc;

    // servo step waiting in BUSY, software step in the first free cycle
    servo_request('{neg: 1'b1, sec: 48'd0, ns: 30'd77}, r);
    access_at(pulse + STEP_BUSY - 2, 1'b1, 'h009c, 32'h1, -1, 0, h);
    drain();
    if (last_bresp !== OKAY) fail("ISSUE in the first free cycle refused");
    if (sw_step_seen != sws + 2 || last_sw_step_cyc != pulse + STEP_BUSY + 1) begin
      fail("software step at the end of BUSY not issued");
    end
    expect_no_servo_step(acks, "software step at the end of BUSY");
    if (step_seen != steps + 2) fail("step pulses in the tie cases");

    // servo step counter and interrupt
    post_read('h0254);
    post_read('h0018);
    drain();
  endtask

  // ==========================================================================
  // Main sequence
  // ==========================================================================

  initial begin
    logic [31:0] v;
    errors     = 0;
    defer_idx  = -1;
    cyc        = 0;
    step_seen  = 0;
    evt        = '0;
    stat       = '0;
    ref_evt    = '0;
    servo_evt  = '0;
    ref_stat   = '0;
    servo_stat = '0;
    servo_step = '0;
    servo_rate = RATE_NOMINAL;
    evt_random = 1'b0;
    gap_max    = 0;
    stall_max  = 0;
    // reset is asserted by an edge after time zero, for two-state simulators
    rst_n      = 1'b1;
    drv_rst_n  = 1'b1;
    build_address_lists();
    model_reset();
    driver_reset();

    // reset and first-cycle access
    reset_dut(4);
    release_with_access('h0000, 'h1008, 32'h1234_5678);
    $display("cycle %0d: reset values", cyc);
    check_reset_values();
    read_reg('h1008, v);
    if (v !== 32'h1234_5678) fail("first-cycle write lost");

    $display("cycle %0d: random traffic", cyc);
    // register access under random order and stalls
    gap_max   = 3;
    stall_max = 3;
    random_traffic(RANDOM_OPS, 1'b1);
    gap_max   = 0;
    stall_max = 0;
    random_traffic(RANDOM_OPS / 2, 1'b1);
    gap_max   = 1;
    stall_max = 6;
    random_traffic(RANDOM_OPS / 2, 1'b1);

    // directed cases
    $display("cycle %0d: read and write order", cyc);
    test_read_write_order();
    $display("cycle %0d: counter and event", cyc);
    test_counter_same_cycle();
    $display("cycle %0d: counter carry", cyc);
    test_counter_carry();
    $display("cycle %0d: interrupts", cyc);
    test_irq();
    $display("cycle %0d: FCS error counter", cyc);
    test_fcs_count();
    $display("cycle %0d: FCS interrupt", cyc);
    test_fcs_irq();
    $display("cycle %0d: step request", cyc);
    test_step();
    $display("cycle %0d: snapshot", cyc);
    test_snapshot();
    check_unit_cfg();
    $display("cycle %0d: reference control", cyc);
    test_ref_ctrl();
    $display("cycle %0d: mailbox commit", cyc);
    test_mailbox();
    $display("cycle %0d: reference interrupts", cyc);
    test_ref_irq();
    $display("cycle %0d: high word captures", cyc);
    test_rc_capture();
    $display("cycle %0d: rate under the servo", cyc);
    test_rate_mux();
    $display("cycle %0d: step arbitration", cyc);
    test_step_arbitration();

    $display("cycle %0d: reset in traffic", cyc);
    // reset in mid-traffic, then access in the first cycle
    gap_max   = 2;
    stall_max = 2;
    fork
      random_traffic(RANDOM_OPS, 1'b1);
      begin
        repeat (300 + $urandom_range(200)) @(posedge clk);
      end
    join_any
    disable fork;
    evt_random = 1'b0;
    reset_dut(3);
    release_with_access('h0070, 'h0024, 32'h0000_0400);
    check_reset_values();
    gap_max   = 2;
    stall_max = 2;
    random_traffic(RANDOM_OPS / 2, 1'b1);
    check_unit_cfg();

    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
