package mfh_ts_tb_env_pkg;
  import mfh_ts_pkg::*;
  import mfh_ts_tb_frame_pkg::*;
  import mfh_ts_tb_model_pkg::*;

  // TIME UNITS
  // True time and master time are counted in ticks of 2^-32 ns from cycle 0 of
  // the simulation, and the core's clock is exactly 3.125 ns.
  localparam wide_t TICKS_NS = wide_t'(1) <<< 32;
  localparam wide_t CYC_TICKS = wide_t'(64'd13_421_772_800);
  localparam wide_t TICKS_SEC = wide_t'(NS_SEC) <<< 32;
  localparam longint PPB = 64'd1_000_000_000;

  // MAC model latencies in cycles
  localparam int RX_DELIVER = 20;  // reference point to the first beat on the tap
  localparam int TX_TO_REF = 12;  // beat taken to its start of frame at the reference point
  localparam int TX_REPORT = 16;  // reference point to the report
  localparam int SETTLE = 160;  // an event has acted on every output by then
  localparam int STEP_WINDOW = 200;  // a servo step is taken by then
  localparam int HIST = 1024;  // cycles of PHC image kept
  localparam int DREQ_SLACK = 400;  // longest egress frame under backpressure, and latency

  // REGISTERS
  localparam int unsigned A_ID = 'h000;
  localparam int unsigned A_CTRL = 'h004;
  localparam int unsigned A_STATUS = 'h008;
  localparam int unsigned A_CMD = 'h00C;
  localparam int unsigned A_IRQ_STATUS = 'h010;
  localparam int unsigned A_IRQ_ENABLE = 'h014;
  localparam int unsigned A_STEP_SEC_LO = 'h020;
  localparam int unsigned A_STEP_SEC_HI = 'h024;
  localparam int unsigned A_STEP_NS = 'h028;
  localparam int unsigned A_STEP_FRAC = 'h02C;
  localparam int unsigned A_SNAP_SEC_LO = 'h030;
  localparam int unsigned A_INC_NS = 'h040;
  localparam int unsigned A_INC_FRAC = 'h044;
  localparam int unsigned A_RATE = 'h048;
  localparam int unsigned A_RATE_LIMIT = 'h04C;
  localparam int unsigned A_RX_LATENCY = 'h050;
  localparam int unsigned A_TX_LATENCY = 'h054;
  localparam int unsigned A_ASYMMETRY = 'h058;
  localparam int unsigned A_TIME_LEAD_NS = 'h05C;
  localparam int unsigned A_TIME_LEAD_FRAC = 'h060;
  localparam int unsigned A_PPS_WIDTH = 'h064;
  localparam int unsigned A_DOMAIN = 'h070;
  localparam int unsigned A_PARENT_CLOCK_LO = 'h074;
  localparam int unsigned A_PARENT_CLOCK_HI = 'h078;
  localparam int unsigned A_PARENT_PORT_NUM = 'h07C;
  localparam int unsigned A_OWN_CLOCK_LO = 'h080;
  localparam int unsigned A_OWN_CLOCK_HI = 'h084;
  localparam int unsigned A_OWN_PORT_NUM = 'h088;
  localparam int unsigned A_DST_MAC_LO = 'h08C;
  localparam int unsigned A_DST_MAC_HI = 'h090;
  localparam int unsigned A_SRC_MAC_LO = 'h094;
  localparam int unsigned A_SRC_MAC_HI = 'h098;
  localparam int unsigned A_VLAN_TCI = 'h09C;
  localparam int unsigned A_DREQ_INTERVAL = 'h0A0;
  localparam int unsigned A_SYNC_TIMEOUT = 'h0A4;
  localparam int unsigned A_PD_FILTER_SHIFT = 'h0B0;
  localparam int unsigned A_PD_OUTLIER = 'h0B4;
  localparam int unsigned A_PD_RESTART = 'h0B8;
  localparam int unsigned A_KP = 'h0BC;
  localparam int unsigned A_KP_SHIFT = 'h0C0;
  localparam int unsigned A_KI = 'h0C4;
  localparam int unsigned A_KI_SHIFT = 'h0C8;
  localparam int unsigned A_STEP_THRESH = 'h0CC;
  localparam int unsigned A_LOCK_THRESH = 'h0D0;
  localparam int unsigned A_UNLOCK_THRESH = 'h0D4;
  localparam int unsigned A_LOCK_COUNT = 'h0D8;
  localparam int unsigned A_T1 = 'h100;
  localparam int unsigned A_T2 = 'h110;
  localparam int unsigned A_T3 = 'h120;
  localparam int unsigned A_T4 = 'h130;
  localparam int unsigned A_MS = 'h140;
  localparam int unsigned A_SM = 'h148;
  localparam int unsigned A_PD = 'h150;
  localparam int unsigned A_OFFSET = 'h158;
  localparam int unsigned A_SAMPLE_RATE = 'h160;
  localparam int unsigned A_SAMPLE_FLAGS = 'h164;
  localparam int unsigned A_COUNTER = 'h200;

  localparam logic [31:0] CTRL_SERVO_EN = 32'h1;
  localparam logic [31:0] CTRL_STEP_EN = 32'h2;
  localparam logic [31:0] CTRL_DREQ_EN = 32'h4;
  localparam logic [31:0] CTRL_VLAN_EN = 32'h8;
  localparam logic [31:0] CMD_SET = 32'h1;
  localparam logic [31:0] CMD_ADJUST = 32'h2;
  localparam logic [31:0] CMD_SNAPSHOT = 32'h4;
  localparam logic [31:0] CMD_SAMPLE = 32'h8;

  // Recommended settings for N = 4,096 cycles between Syncs
  localparam logic [31:0] REC_KP = 32'd2_147_483_648;
  localparam logic [31:0] REC_KI = 32'd536_870_912;
  localparam int REC_SHIFT = 28;

  function automatic wide_t ns_ticks(longint ns);
    return wide_t'(ns) <<< 32;
  endfunction

  function automatic wide_t ps_ticks(longint ps);
    return floor_div(wide_t'(ps) <<< 32, 1000);
  endfunction

  // PHC time as ticks
  function automatic wide_t time_ticks(mfh_ts_time_t t);
    return (wide_t'({1'b0, t.sec}) * wide_t'(NS_SEC) + wide_t'({1'b0, t.ns})) * TICKS_NS +
        wide_t'({1'b0, t.frac});
  endfunction

  function automatic string ticks_ns(wide_t t);
    wide_t a;
    a = t < 0 ? -t : t;
    return $sformatf(
        "%s%0d.%06d ns", t < 0 ? "-" : "", a >>> 32, ((a & 32'hFFFF_FFFF) * 1000000) >>> 32
    );
  endfunction

  // Adds an increment and a floor-form adjustment to a PHC time
  function automatic mfh_ts_time_t phc_add(mfh_ts_time_t t, logic [INC_W-1:0] inc, mfh_ts_step_t a);
    wide_t frac;
    wide_t ns;
    mfh_ts_time_t r;
    frac = wide_t'({1'b0, t.frac}) + wide_t'(inc[FRAC_W-1:0]) + wide_t'({1'b0, a.frac});
    ns = wide_t'({1'b0, t.ns}) + wide_t'(inc[INC_W-1:FRAC_W]) + wide_t'({1'b0, a.ns}) + (frac >>> 32);
    r.sec = t.sec + a.sec;
    while (ns >= wide_t'(NS_SEC)) begin
      ns = ns - wide_t'(NS_SEC);
      r.sec = r.sec + 1;
    end
    r.ns   = NS_W'(ns);
    r.frac = FRAC_W'(frac);
    return r;
  endfunction

  // MASTER
  // Its time runs at ppb parts per billion from the core's clock. Every
  // timestamp is exact to 2^-32 ns before noise and the wire's rounding.
  class ts_master;
    wide_t start;  // master time at true time 0
    longint ppb;
    bit two_step;
    longint noise_ticks;  // uniform noise amplitude
    int sync_interval;  // cycles
    logic [79:0] port;
    logic [7:0] domain;
    bit vlan;
    logic [15:0] vlan_tci;
    logic [SEQ_W-1:0] seq;
    bit sending;
    wide_t next_sync;  // true time of the next Sync
    int fu_delay;  // cycles from a Sync to its Follow_Up
    bit drop_next_follow_up;
    int follow_up_seq_delta;  // added to the next Follow_Up's sequenceId
    bit dup_next_resp;  // the next Delay_Resp is sent twice
    int resp_delay;  // cycles from a Delay_Req to its Delay_Resp
    longint residence_max;  // 2^-16 ns, corrected delay added per frame
    int syncs_sent;
    int resp_sent;

    function new();
      start = '0;
      ppb = 0;
      two_step = 0;
      noise_ticks = 0;
      sync_interval = 4096;
      port = 80'h00_1B_19_FF_FE_00_00_01_00_01;
      domain = 8'd24;
      vlan = 0;
      vlan_tci = 16'h0064;
      seq = '0;
      sending = 0;
      fu_delay = 300;
      resp_delay = 320;
      residence_max = 0;
      drop_next_follow_up = 0;
      follow_up_seq_delta = 0;
      dup_next_resp = 0;
      syncs_sent = 0;
      resp_sent = 0;
    endfunction

    function wide_t time_at(wide_t tau);
      return start + tau + floor_div(tau * wide_t'(ppb), wide_t'(PPB));
    endfunction

    function wide_t noise();
      if (noise_ticks == 0) return '0;
      return wide_t'($urandom_range(32'(2 * noise_ticks))) - wide_t'(noise_ticks);
    endfunction

    // Splits a time into a wire timestamp and the remainder in 2^-16 ns
    function void split(wide_t v, output logic [47:0] sec, output logic [31:0] ns,
                        output longint frac16);
      wide_t whole;
      whole = floor_div(v, TICKS_NS);
      sec = 48'(floor_div(whole, wide_t'(NS_SEC)));
      ns = 32'(floor_mod(whole, wide_t'(NS_SEC)));
      frac16 = longint'((v - whole * TICKS_NS) >>> 16);
    endfunction
  endclass

  // A frame travelling to the RX tap
  class rx_item;
    ts_frame f;
    wide_t line;  // true time at the slave's line
    int ref_cycle;
    mfh_ts_rx_ts_t rx_ts;
    bit ts_valid;
    int deliver;
    bit is_sync;
    int sync_index;
    wide_t exact;  // PHC time at the line, 2^-32 ns
    bit exact_valid;
  endclass

  // A Delay_Req on its way through the MAC
  class tx_item;
    logic [SEQ_W-1:0] seq;
    int ref_cycle;
    int sub_cycle;  // 1/2^16 cycle of the reference point
    int report_cycle;
    mfh_ts_tx_report_t report;
    bit lose_report;
    bit lose_link;
    wide_t exact;
    bit exact_valid;
  endclass

  typedef struct packed {
    logic [TS_BEAT_W-1:0] data;
    logic [TS_KEEP_W-1:0] keep;
    logic last;
    logic user;
  } eg_beat_t;

  class ts_env;
    virtual mfh_ts_tb_if vif;
    ts_model model;
    ts_master master;
    mfh_ts_cfg_t cfg;
    string test_name;
    int max_cycles;
    int bench_errors;
    string bench_messages[$];
    bit apb_busy;

    // link and MAC
    wide_t link_ms;  // master to slave, true ticks
    wide_t link_sm;
    longint rx_lat_true;  // 2^-16 ns, line to reference point
    longint tx_lat_true;
    rx_item rx_line[$];  // sorted by line time
    rx_item rx_ready[$];  // latched, waiting for the tap
    rx_item rx_cur;
    int rx_beat;
    int rx_gap_pct;
    int rx_other_pct;  // chance per Sync interval of a frame of another protocol
    int rx_drop_pct;
    int other_before_sync_pct;  // chance of a frame of another protocol just before a Sync
    int other_drop_pct;  // such a frame is dropped by the MAC after its latch
    int other_bad_pct;  // or marked bad on its last beat
    int other_dropped;
    int other_bad;
    tx_item tx_pending[$];
    bit lose_next_report;
    bit lose_next_link;
    bit lose_all_links;  // the master answers no Delay_Req
    int report_delay_next;  // extra cycles before the next report
    bit tready_hold;  // the MAC holds tready low
    ts_frame eg_queue[$];  // frames a test sends, ahead of the random ones
    bit eg_queue_user[$];
    int eg_queue_start[$];
    rx_item rx_log[$];  // every Sync the MAC latched, with its exact line time

    // egress source and MAC transmit
    int eg_load_pct;
    int eg_gap_pct;
    int tready_pct;
    ts_frame eg_frame;
    logic eg_user;
    int eg_beat;
    bit eg_taken;
    eg_beat_t eg_expect[$];
    bit m_in_frame;
    bit m_prev_stall;
    eg_beat_t m_prev_beat;
    mfh_ts_tx_user_t m_prev_user;
    int eg_beats_in;
    int eg_beats_out;
    bit eg_external;  // another bench drives and checks the egress stream
    int dreq_senstamps_before;

    // PHC image
    bit img_valid;
    mfh_ts_time_t img;
    logic [EPOCH_W-1:0] img_epoch;
    logic [INC_W-1:0] img_inc;  // increment of the cycle just sampled
    int sw_step_cycle;  // cycle the PHC takes software's command
    bit sw_step_set;
    mfh_ts_step_t sw_step_value;
    int step_cycles[$];  // cycles in which a step was taken
    int steps_seen;
    int sw_collide_cycle;  // software command taken while a servo step was pending
    int steps_dropped_seen;

    // time error
    int te_from_cycle;
    longint te_max_abs;  // ticks
    int te_fail_cycles;
    int te_checked;
    int sync_index_from;  // Sync number from which the error must hold

    // measured figures
    int ts_rx_checked;
    int ts_tx_checked;
    longint ts_err_min;
    longint ts_err_max;
    int readbacks;
    int lock_cycle;
    int first_sync_cycle;
    int sync_cycles[$];  // tap cycle of each Sync delivered

    function void bench_error(string text);
      bench_errors++;
      if (bench_messages.size() < 30)
        bench_messages.push_back($sformatf("cycle %0d: %s", vif.cyc, text));
      if (bench_errors <= 40) $display("BENCH ERROR cycle %0d: %s", vif.cyc, text);
    endfunction

    function new();
      model  = new();
      master = new();
      cfg_reset();
      max_cycles = 400000;
      link_ms = ns_ticks(500);
      link_sm = ns_ticks(500);
      rx_lat_true = 64'd2_629_517;  // 40.12 ns
      tx_lat_true = 64'd3_411_005;  // 52.05 ns
      rx_gap_pct = 0;
      rx_other_pct = 30;
      rx_drop_pct = 0;
      eg_load_pct = 2;
      eg_gap_pct = 10;
      tready_pct = 80;
      te_from_cycle = 32'h7FFF_FFFF;
      sync_index_from = 0;
      te_max_abs = 0;
      ts_err_min = 64'sh7FFF_FFFF_FFFF_FFFF;
      ts_err_max = -64'sh7FFF_FFFF_FFFF_FFFF;
      lock_cycle = -1;
      first_sync_cycle = -1;
      sw_step_cycle = -1;
      first_after_reset = -1;
      rst_seen_low = 0;
      sw_collide_cycle = -1;
      apb_busy = 0;
    endfunction

    function void cfg_reset();
      cfg = '0;
      cfg.inc_nominal = {8'd3, 32'h2000_0000};
      cfg.rate_limit = RATE_LIMIT_MAX;
      cfg.time_lead = {8'd31, 32'h4000_0000};
      cfg.domain = 8'd24;
      cfg.dst_mac = 48'h0180_C200_000E;
      cfg.pd_shift = 4'd4;
      cfg.step_thresh = 32'd65_536_000;
      cfg.lock_thresh = 32'd65_536;
      cfg.unlock_thresh = 32'd262_144;
      cfg.lock_count = 8'd8;
      model.cfg = cfg;
    endfunction

    function wide_t tau(int cycle);
      return wide_t'(cycle) * CYC_TICKS;
    endfunction

    // Configuration as seen from the cycle after a write
    function void apply_write(int unsigned addr, logic [31:0] d);
      case (addr)
        A_INC_NS: cfg.inc_nominal[INC_W-1:FRAC_W] = d[7:0];
        A_INC_FRAC: cfg.inc_nominal[FRAC_W-1:0] = d;
        A_RATE_LIMIT: cfg.rate_limit = {8'h0, d[23:0]};
        A_RX_LATENCY: cfg.rx_latency = d;
        A_TX_LATENCY: cfg.tx_latency = d;
        A_ASYMMETRY: cfg.asymmetry = d;
        A_TIME_LEAD_NS: cfg.time_lead[INC_W-1:FRAC_W] = d[7:0];
        A_TIME_LEAD_FRAC: cfg.time_lead[FRAC_W-1:0] = d;
        A_PPS_WIDTH: cfg.pps_width = d;
        A_DOMAIN: cfg.domain = d[7:0];
        A_PARENT_CLOCK_LO: cfg.parent_port[47:16] = d;
        A_PARENT_CLOCK_HI: cfg.parent_port[79:48] = d;
        A_PARENT_PORT_NUM: cfg.parent_port[15:0] = d[15:0];
        A_OWN_CLOCK_LO: cfg.own_port[47:16] = d;
        A_OWN_CLOCK_HI: cfg.own_port[79:48] = d;
        A_OWN_PORT_NUM: cfg.own_port[15:0] = d[15:0];
        A_DST_MAC_LO: cfg.dst_mac[31:0] = d;
        A_DST_MAC_HI: cfg.dst_mac[47:32] = d[15:0];
        A_SRC_MAC_LO: cfg.src_mac[31:0] = d;
        A_SRC_MAC_HI: cfg.src_mac[47:32] = d[15:0];
        A_VLAN_TCI: cfg.vlan_tci = d[15:0];
        A_DREQ_INTERVAL: cfg.dreq_interval = d;
        A_SYNC_TIMEOUT: cfg.sync_timeout = d;
        A_PD_FILTER_SHIFT: cfg.pd_shift = d[3:0];
        A_PD_OUTLIER: cfg.pd_outlier = d;
        A_PD_RESTART: cfg.pd_restart = d[7:0];
        A_KP: cfg.kp = d;
        A_KP_SHIFT: cfg.kp_shift = d[5:0];
        A_KI: cfg.ki = d;
        A_KI_SHIFT: cfg.ki_shift = d[5:0];
        A_STEP_THRESH: cfg.step_thresh = d;
        A_LOCK_THRESH: cfg.lock_thresh = d;
        A_UNLOCK_THRESH: cfg.unlock_thresh = d;
        A_LOCK_COUNT: cfg.lock_count = d[7:0];
        default: ;
      endcase
    endfunction

    // APB DRIVER
    logic [31:0] apb_rdata_seen;
    logic apb_err_seen;
    logic apb_ready_seen;
    logic [31:0] step_regs[4];

    task apb_access(input bit write, input int unsigned addr, input logic [31:0] wdata,
                    output logic [31:0] rdata, output logic err, output int access_cycle);
      while (apb_busy) @(negedge vif.clk);
      apb_busy = 1;
      @(negedge vif.clk);
      vif.psel_i = 1;
      vif.penable_i = 0;
      vif.pwrite_i = write;
      vif.paddr_i = TS_APB_AW'(addr);
      vif.pwdata_i = wdata;
      vif.pstrb_i = write ? 4'hF : 4'h0;
      vif.pprot_i = 3'b000;
      @(negedge vif.clk);
      vif.penable_i = 1;
      access_cycle  = vif.cyc;
      @(negedge vif.clk);
      rdata = apb_rdata_seen;
      err   = apb_err_seen;
      if (apb_ready_seen !== 1'b1)
        bench_error($sformatf("pready_o low in the access cycle at 0x%03x", addr));
      vif.psel_i = 0;
      vif.penable_i = 0;
      vif.pwrite_i = 0;
      apb_busy = 0;
    endtask

    task wr(input int unsigned addr, input logic [31:0] data, input bit expect_err = 0);
      logic [31:0] rdata;
      logic err;
      int c;
      apb_access(1, addr, data, rdata, err, c);
      if (err !== expect_err)
        bench_error($sformatf(
                    "write 0x%03x = 0x%08x: PSLVERR %0b, expected %0b", addr, data, err, expect_err
                    ));
      if (expect_err) return;
      note_write(addr, data, c);
    endtask

    // Bench and model bookkeeping of a write taken in access cycle c
    function void note_write(int unsigned addr, logic [31:0] data, int c);
      apply_write(addr, data);
      if (addr == A_CTRL) begin
        model.ctrl_write(c, data);
        cfg.servo_en = data[0];
        cfg.step_en  = data[1];
        cfg.dreq_en  = data[2];
        cfg.vlan_en  = data[3];
      end
      model.cfg = cfg;
      if (addr == A_RATE) model.rate_write(c, data);
      if (addr >= A_STEP_SEC_LO && addr <= A_STEP_FRAC) step_regs[(addr-A_STEP_SEC_LO)/4] = data;
      if (addr == A_CMD && (data[0] || data[1])) begin
        sw_step_cycle = c + 1;
        sw_step_set = data[0];
        sw_step_value.set = data[0];
        sw_step_value.sec = {step_regs[1][15:0], step_regs[0]};
        sw_step_value.ns = step_regs[2][NS_W-1:0];
        sw_step_value.frac = step_regs[3];
        model.sw_step(c + 1);
      end
    endfunction

    task rd(input int unsigned addr, output logic [31:0] data, input bit expect_err = 0);
      logic err;
      int   c;
      apb_access(0, addr, 0, data, err, c);
      if (err !== expect_err)
        bench_error($sformatf("read 0x%03x: PSLVERR %0b, expected %0b", addr, err, expect_err));
    endtask

    task wait_cycle(int c);
      while (vif.cyc < c) @(negedge vif.clk);
    endtask

    task wait_cycles(int n);
      repeat (n) @(negedge vif.clk);
    endtask

    // RESET AND SET-UP
    task apply_reset(int cycles = 4);
      @(negedge vif.clk);
      vif.rst_ni = 0;
      img_valid  = 0;
      repeat (cycles) @(negedge vif.clk);
      vif.rst_ni = 1;
      cfg_reset();
      model.reset();
      model.cfg = cfg;
      step_regs = '{default: '0};
      wait_cycles(4);
    endtask

    task write_port(int unsigned lo, logic [79:0] port);
      wr(lo, port[47:16]);
      wr(lo + 4, port[79:48]);
      wr(lo + 8, {16'h0, port[15:0]});
    endtask

    // Identities, addresses, latencies and the recommended gains
    task program_core(int unsigned dreq_interval, longint asymmetry = 0);
      write_port(A_PARENT_CLOCK_LO, master.port);
      write_port(A_OWN_CLOCK_LO, 80'h02_00_00_FF_FE_00_00_0A_00_01);
      wr(A_DOMAIN, {24'h0, master.domain});
      wr(A_SRC_MAC_LO, 32'h0000_000A);
      wr(A_SRC_MAC_HI, 32'h0000_0200);
      wr(A_VLAN_TCI, {16'h0, master.vlan_tci});
      wr(A_RX_LATENCY, 32'(rx_lat_true));
      wr(A_TX_LATENCY, 32'(tx_lat_true));
      wr(A_ASYMMETRY, 32'(asymmetry));
      wr(A_KP, REC_KP);
      wr(A_KP_SHIFT, REC_SHIFT);
      wr(A_KI, REC_KI);
      wr(A_KI_SHIFT, REC_SHIFT);
      wr(A_DREQ_INTERVAL, dreq_interval);
      wr(A_SYNC_TIMEOUT, 32'(3 * master.sync_interval));
    endtask

    // Sets the PHC so that it reads the master's time plus offset
    task set_phc_near_master(wide_t offset);
      int c;
      wide_t v;
      mfh_ts_time_t t;
      c = vif.cyc + 40;
      v = master.time_at(tau(c + 1)) + offset;
      t.sec = SEC_W'(floor_div(v, TICKS_SEC));
      v = floor_mod(v, TICKS_SEC);
      t.ns = NS_W'(v >>> 32);
      t.frac = FRAC_W'(v);
      wr(A_STEP_SEC_LO, t.sec[31:0]);
      wr(A_STEP_SEC_HI, {16'h0, t.sec[47:32]});
      wr(A_STEP_NS, {2'b0, t.ns});
      wr(A_STEP_FRAC, t.frac);
      // the access cycle is two cycles on, and the PHC takes the command in the next
      wait_cycle(c - 3);
      wr(A_CMD, CMD_SET);
      if (sw_step_cycle != c)
        bench_error($sformatf("SET taken in cycle %0d, planned for %0d", sw_step_cycle, c));
    endtask

    // Starts the master's Syncs from the next cycle on
    function void start_master();
      master.sending   = 1;
      master.next_sync = tau(vif.cyc + 8) + rand_ticks(CYC_TICKS);
    endfunction

    // MASTER AND LINK
    function void line_push(rx_item it);
      int i;
      it.ref_cycle = int'(floor_div(it.line + (wide_t'(rx_lat_true) <<< 16), CYC_TICKS));
      if (it.ref_cycle <= vif.cyc) bench_error("frame reaches the reference point in the past");
      i = rx_line.size();
      while (i > 0 && rx_line[i-1].line > it.line) i--;
      rx_line.insert(i, it);
    endfunction

    function void master_tick(int c);
      while (master.sending && master.next_sync < tau(
          c + 4
      )) begin
        wide_t t1;
        wide_t res;
        logic [47:0] sec;
        logic [31:0] ns;
        longint frac16;
        longint res16;
        ptp_msg m;
        rx_item it;
        t1 = master.time_at(master.next_sync) + master.noise();
        master.split(t1, sec, ns, frac16);
        res16 = master.residence_max > 0 ? longint'($urandom_range(32'(master.residence_max))) : 0;
        res   = wide_t'(res16) <<< 16;
        if (!master.two_step) begin
          m = sync_msg(
              master.port,
              master.domain,
              master.seq,
              0,
              sec,
              ns,
              frac16 + res16,
              master.vlan,
              master.vlan_tci
          );
        end else begin
          longint split_corr;
          split_corr = longint'($urandom_range(1000)) - 500;
          // the Sync's own origin is rough, the Follow_Up carries the precise one
          m = sync_msg(
              master.port,
              master.domain,
              master.seq,
              1,
              sec,
              (ns / 1000) * 1000,
              res16 + split_corr,
              master.vlan,
              master.vlan_tci
          );
          begin
            ptp_msg fu;
            rx_item fi;
            fu = follow_up_msg(
                master.port,
                master.domain,
                master.seq + SEQ_W'(master.follow_up_seq_delta),
                sec,
                ns,
                frac16 - split_corr,
                master.vlan,
                master.vlan_tci
            );
            master.follow_up_seq_delta = 0;
            fi = new();
            fi.f = fu.build();
            fi.line = master.next_sync + CYC_TICKS * master.fu_delay + link_ms;
            if (!master.drop_next_follow_up) line_push(fi);
            master.drop_next_follow_up = 0;
          end
        end
        if (other_before_sync_pct > 0 && $urandom_range(99) < other_before_sync_pct) begin
          rx_item other;
          other = new();
          other.f = random_frame($urandom_range(60, 1500));
          other.line = master.next_sync + link_ms - ns_ticks($urandom_range(150, 300));
          other.f.drop = ($urandom_range(99) < other_drop_pct);
          other.f.bad = !other.f.drop && ($urandom_range(99) < other_bad_pct);
          if (other.f.drop) other_dropped++;
          if (other.f.bad) other_bad++;
          line_push(other);
        end
        it = new();
        it.f = m.build();
        it.line = master.next_sync + link_ms + res;
        it.is_sync = 1;
        it.sync_index = master.syncs_sent;
        line_push(it);
        master.syncs_sent++;
        master.seq++;
        master.next_sync = master.next_sync + CYC_TICKS * (master.sync_interval - 1) +
            rand_ticks(2 * CYC_TICKS);
      end
    endfunction

    // The master receives a Delay_Req at true time arrive and answers it
    function void master_delay_req(logic [SEQ_W-1:0] seq, wide_t arrive);
      wide_t t4;
      logic [47:0] sec;
      logic [31:0] ns;
      longint frac16;
      longint res16;
      ptp_msg m;
      rx_item it;
      res16 = master.residence_max > 0 ? longint'($urandom_range(32'(master.residence_max))) : 0;
      arrive = arrive + (wide_t'(res16) <<< 16);
      t4 = master.time_at(arrive) + master.noise();
      master.split(t4, sec, ns, frac16);
      m = delay_resp_msg(
          master.port,
          master.domain,
          seq,
          sec,
          ns,
          res16 - frac16,
          cfg.own_port,
          master.vlan,
          master.vlan_tci
      );
      it = new();
      it.f = m.build();
      it.line = arrive + CYC_TICKS * master.resp_delay + link_ms;
      line_push(it);
      master.resp_sent++;
      if (master.dup_next_resp) begin
        rx_item again;
        again = new();
        again.f = m.build();
        again.line = it.line + CYC_TICKS * 400;
        line_push(again);
        master.dup_next_resp = 0;
      end
    endfunction

    // RX MAC: latch at the reference point, then queue for the tap
    function void rx_mac_tick(int c, mfh_ts_bus_t bus, logic [INC_W-1:0] inc);
      while (rx_line.size() > 0 && rx_line[0].ref_cycle <= c) begin
        rx_item it;
        wide_t  sub;
        it = rx_line.pop_front();
        if (it.ref_cycle < c) bench_error("RX frame latched late");
        sub = it.line + (wide_t'(rx_lat_true) <<< 16) - tau(c);
        it.rx_ts.valid = 1'b1;
        it.rx_ts.phase = PHASE_W'((sub * 256) / CYC_TICKS);
        it.rx_ts.stamp = bus.stamp;
        it.exact = time_ticks(img) + (sub * wide_t'(inc)) / CYC_TICKS -
            (wide_t'(rx_lat_true) <<< 16);
        it.exact_valid = img_valid;
        it.deliver = c + RX_DELIVER;
        if (it.is_sync) rx_log.push_back(it);
        if (!it.is_sync && $urandom_range(99) < rx_drop_pct) it.f.drop = 1;
        if (it.f.drop) continue;
        rx_ready.push_back(it);
      end
    endfunction

    // A frame sent on the tap from cycle deliver on with the given sideband
    function void inject_rx(ts_frame f, int deliver, mfh_ts_rx_ts_t rx_ts);
      rx_item it;
      int i;
      it = new();
      it.f = f;
      it.rx_ts = rx_ts;
      it.deliver = deliver;
      i = rx_ready.size();
      while (i > 0 && rx_ready[i-1].deliver > deliver) i--;
      rx_ready.insert(i, it);
    endfunction

    // A frame that reaches the slave's line at true time line, latched by the MAC model
    function rx_item inject_rx_line(ts_frame f, wide_t line, bit is_sync = 0);
      rx_item it;
      it = new();
      it.f = f;
      it.line = line;
      it.is_sync = is_sync;
      line_push(it);
      return it;
    endfunction

    // A report with any tag in cycle c, for no Delay_Req
    function void inject_report(int c, mfh_ts_tx_report_t report);
      tx_item it;
      it = new();
      it.seq = report.tag;
      it.ref_cycle = -1;
      it.report_cycle = c;
      it.report = report;
      it.lose_link = 1;
      tx_pending.push_back(it);
    endfunction

    // An egress frame from cycle start on, ahead of the random ones
    function void eg_send(ts_frame f, bit discard = 0, int start = 0);
      eg_queue.push_back(f);
      eg_queue_user.push_back(discard);
      eg_queue_start.push_back(start);
    endfunction

    // A frame of another protocol now and then
    function void rx_other_tick(int c);
      if (rx_other_pct > 0 && $urandom_range(
              master.sync_interval - 1
          ) < rx_other_pct && rx_ready.size() < 4) begin
        rx_item it;
        it = new();
        it.f = random_frame($urandom_range(60, 1500));
        it.rx_ts.valid = 1'b1;
        it.rx_ts.phase = 8'($urandom());
        it.rx_ts.stamp = vif.time_bus_o.stamp;
        it.deliver = c + RX_DELIVER;
        rx_ready.push_back(it);
      end
    endfunction

    // Drives the tap for the cycle after the falling edge
    function void rx_drive();
      vif.rx_tvalid_i = 0;
      vif.rx_tlast_i = 0;
      vif.rx_tuser_i = 0;
      vif.rx_tkeep_i = '0;
      vif.rx_ts_i = '0;
      if (rx_cur == null && rx_ready.size() > 0 && rx_ready[0].deliver <= vif.cyc) begin
        rx_cur  = rx_ready.pop_front();
        rx_beat = 0;
      end
      if (rx_cur == null) return;
      if (rx_beat > 0 && rx_gap_pct > 0 && $urandom_range(99) < rx_gap_pct) return;
      vif.rx_tvalid_i = 1;
      vif.rx_tdata_i  = rx_cur.f.data[rx_beat];
      vif.rx_tlast_i  = (rx_beat == rx_cur.f.data.size() - 1);
      vif.rx_tkeep_i  = vif.rx_tlast_i ? rx_cur.f.keep_last : '1;
      vif.rx_tuser_i  = vif.rx_tlast_i && rx_cur.f.bad;
      if (rx_beat == 0) vif.rx_ts_i = rx_cur.rx_ts;
    endfunction

    // The beat driven in cycle c has been taken
    function void rx_sample(int c);
      rx_outcome_e outcome;
      int stamps_before;
      if (rx_cur == null || vif.rx_tvalid_i !== 1'b1) return;
      if (rx_beat == 0 && rx_cur.is_sync) begin
        sync_cycles.push_back(c);
        if (first_sync_cycle < 0) first_sync_cycle = c;
        if (sync_index_from > 0 && sync_cycles.size() == sync_index_from) te_from_cycle = c;
      end
      rx_beat++;
      if (rx_beat < rx_cur.f.data.size()) return;
      stamps_before = model.t2_log.size();
      outcome = model.rx_frame(c, rx_cur.f, rx_cur.rx_ts, rx_cur.f.bad);
      if (model.t2_log.size() > stamps_before && rx_cur.exact_valid) rx_stamp_check(rx_cur);
      rx_cur = null;
    endfunction

    function wide_t rand_ticks(wide_t span);
      return wide_t'({$urandom(), $urandom()}) % span;
    endfunction

    // Timestamp against the exact line time
    function void check_stamp(string what, mfh_ts_stamp_t s, wide_t exact, logic [INC_W-1:0] inc,
                              longint rate);
      wide_t got;
      wide_t err;
      wide_t hi;
      wide_t lo;
      wide_t r;
      r = rate < 0 ? -wide_t'(rate) : wide_t'(rate);
      got = (wide_t'({1'b0, s.sec}) * wide_t'(NS_SEC) + wide_t'({1'b0, s.ns})) * TICKS_NS +
          (wide_t'({1'b0, s.frac}) <<< 16);
      err = exact - got;
      // one phase step, the interpolation at this rate and two 2^-16 ns roundings
      hi = (wide_t'(inc) + r) / 256 + r + 2 * 65536;
      lo = -r - 1;
      if (err > hi || err < lo)
        bench_error($sformatf(
                    "%s %s is %s from the exact line time (allowed %s to %s)",
                    what,
                    stamp_str(
                        s
                    ),
                    ticks_ns(
                        err
                    ),
                    ticks_ns(
                        lo
                    ),
                    ticks_ns(
                        hi
                    )
                    ));
      if (longint'(err) < ts_err_min) ts_err_min = longint'(err);
      if (longint'(err) > ts_err_max) ts_err_max = longint'(err);
    endfunction

    function void rx_stamp_check(rx_item it);
      if (step_in(it.ref_cycle)) return;
      check_stamp("t2", model.t2_log[$], it.exact, model.cfg.inc_nominal, longint'($signed(
                  rate_at(it.ref_cycle))));
      ts_rx_checked++;
    endfunction

    function bit step_in(int c);
      foreach (step_cycles[i]) if (step_cycles[i] == c) return 1;
      return 0;
    endfunction

    logic [RATE_W-1:0] rate_hist[HIST];
    function logic [RATE_W-1:0] rate_at(int c);
      return rate_hist[c%HIST];
    endfunction

    // The k-th Delay_Req is due k DREQ_INTERVALs after the first Sync and
    // leaves after the exchange's latency and the egress frame it waits for
    bit dreq_timing_check;
    int dreq_late_max;
    function void dreq_timing(int c);
      int due;
      due = first_sync_cycle + (model.dreq_count + 1) * int'(cfg.dreq_interval);
      if (c - due > dreq_late_max) dreq_late_max = c - due;
      if (first_sync_cycle < 0 || c < due || c > due + DREQ_SLACK)
        bench_error($sformatf(
                    "Delay_Req %0d in cycle %0d, due in cycle %0d", model.dreq_count, c, due));
    endfunction

    // TX MAC
    function void tx_mac_tick(int c, mfh_ts_bus_t bus, logic [INC_W-1:0] inc);
      foreach (tx_pending[i]) begin
        tx_item it;
        it = tx_pending[i];
        if (it.ref_cycle == c) begin
          wide_t sub;
          sub = (CYC_TICKS * it.sub_cycle) >>> 16;
          it.report.tag = it.seq;
          it.report.phase = PHASE_W'(it.sub_cycle >> 8);
          it.report.stamp = bus.stamp;
          it.exact = time_ticks(img) + (sub * wide_t'(inc)) / CYC_TICKS +
              (wide_t'(tx_lat_true) <<< 16);
          it.exact_valid = img_valid;
          if (!it.lose_link)
            master_delay_req(it.seq, tau(c) + sub + (wide_t'(tx_lat_true) <<< 16) + link_sm);
        end
      end
    endfunction

    function void tx_report_drive();
      vif.tx_ts_valid_i = 0;
      vif.tx_ts_i = '0;
      foreach (tx_pending[i]) begin
        if (tx_pending[i].report_cycle == vif.cyc && !tx_pending[i].lose_report) begin
          vif.tx_ts_valid_i = 1;
          vif.tx_ts_i = tx_pending[i].report;
        end
      end
    endfunction

    function void tx_report_sample(int c);
      for (int i = 0; i < tx_pending.size(); i++) begin
        tx_item it;
        it = tx_pending[i];
        if (it.report_cycle != c) continue;
        if (!it.lose_report) begin
          int stamps_before;
          stamps_before = model.t3_log.size();
          model.tx_report(c, it.report);
          if (model.t3_log.size() > stamps_before && it.exact_valid && !step_in(it.ref_cycle)) begin
            check_stamp("t3", model.t3_log[$], it.exact, model.cfg.inc_nominal, longint'($signed(
                        rate_at(it.ref_cycle))));
            ts_tx_checked++;
          end
        end
        tx_pending.delete(i);
        i--;
      end
    endfunction

    // EGRESS SOURCE
    function void eg_drive();
      bit taken;
      taken = eg_taken;
      eg_taken = 0;
      if (taken && eg_frame != null) begin
        eg_beat++;
        if (eg_beat == eg_frame.data.size()) eg_frame = null;
      end else if (vif.s_axis_tvalid_i === 1'b1 && eg_frame != null) begin
        return;
      end
      if (eg_frame == null && eg_queue.size() > 0 && eg_queue_start[0] <= vif.cyc) begin
        eg_frame = eg_queue.pop_front();
        eg_user  = eg_queue_user.pop_front();
        void'(eg_queue_start.pop_front());
        eg_beat = 0;
      end
      if (eg_frame == null && eg_queue.size() == 0 && eg_load_pct > 0 && $urandom_range(
              999
          ) < 10 * eg_load_pct) begin
        eg_frame = random_frame($urandom_range(1, 24 * 64));
        eg_user  = ($urandom_range(19) == 0);
        eg_beat  = 0;
      end
      if (eg_frame == null || (eg_beat > 0 && $urandom_range(99) < eg_gap_pct)) begin
        vif.s_axis_tvalid_i = 0;
        vif.s_axis_tlast_i  = 0;
        return;
      end
      vif.s_axis_tvalid_i = 1;
      vif.s_axis_tdata_i  = eg_frame.data[eg_beat];
      vif.s_axis_tlast_i  = (eg_beat == eg_frame.data.size() - 1);
      vif.s_axis_tkeep_i  = vif.s_axis_tlast_i ? eg_frame.keep_last : '1;
      vif.s_axis_tuser_i  = eg_user;
    endfunction

    function void tready_drive();
      vif.m_axis_tready_i = !tready_hold && ($urandom_range(99) < tready_pct);
    endfunction

    // Egress beats in order and unchanged, Delay_Reqs only between frames
    function void eg_sample(int c);
      eg_beat_t beat;
      if (vif.s_axis_tvalid_i === 1'b1 && vif.s_axis_tready_o === 1'b1 && eg_frame != null) begin
        eg_expect.push_back('{vif.s_axis_tdata_i, vif.s_axis_tkeep_i, vif.s_axis_tlast_i,
                            vif.s_axis_tuser_i});
        eg_taken = 1;
        eg_beats_in++;
      end
      beat = '{
          vif.m_axis_tdata_o,
          vif.m_axis_tkeep_o,
          vif.m_axis_tlast_o,
          vif.m_axis_tuser_o.discard
      };
      if (m_prev_stall && (vif.m_axis_tvalid_o !== 1'b1 || beat !== m_prev_beat ||
                           vif.m_axis_tuser_o !== m_prev_user))
        bench_error("MAC beat changed or withdrawn while stalled");
      m_prev_stall = (vif.m_axis_tvalid_o === 1'b1) && !vif.m_axis_tready_i;
      m_prev_beat  = beat;
      m_prev_user  = vif.m_axis_tuser_o;
      if (vif.m_axis_tvalid_o !== 1'b1 || vif.m_axis_tready_i !== 1'b1) return;
      if (vif.m_axis_tuser_o.ts_req) begin
        dreq_t  d;
        tx_item it;
        beat_t  want;
        if (m_in_frame) bench_error("Delay_Req inside an egress frame");
        want = delay_req_beat(
            cfg.dst_mac,
            cfg.src_mac,
            cfg.vlan_en,
            cfg.vlan_tci,
            cfg.domain,
            cfg.own_port,
            vif.m_axis_tuser_o.tag
        );
        if (!decode_delay_req(vif.m_axis_tdata_o, vif.m_axis_tkeep_o, d))
          bench_error("Delay_Req beat is not PTP");
        if (d.seq_id != vif.m_axis_tuser_o.tag)
          bench_error($sformatf(
                      "Delay_Req tag %0d, sequenceId %0d", vif.m_axis_tuser_o.tag, d.seq_id));
        if (vif.m_axis_tdata_o !== want || vif.m_axis_tkeep_o !== delay_req_keep(
                cfg.vlan_en
            ) || vif.m_axis_tlast_o !== 1'b1 || vif.m_axis_tuser_o.discard !== 1'b0)
          bench_error($sformatf("Delay_Req %0d differs from its frame", d.seq_id));
        if (dreq_timing_check) dreq_timing(c);
        model.dreq_sent(c, vif.m_axis_tuser_o.tag);
        dreq_senstamps_before++;
        it = new();
        it.seq = vif.m_axis_tuser_o.tag;
        it.ref_cycle = c + TX_TO_REF;
        it.sub_cycle = $urandom_range(65535);
        it.report_cycle = it.ref_cycle + TX_REPORT + report_delay_next;
        report_delay_next = 0;
        it.lose_report = lose_next_report;
        it.lose_link = lose_next_link || lose_next_report || lose_all_links;
        lose_next_report = 0;
        lose_next_link = 0;
        tx_pending.push_back(it);
        return;
      end
      if (vif.m_axis_tuser_o.tag !== '0) bench_error("egress beat with a timestamp tag");
      if (eg_external) begin
        m_in_frame = !beat.last;
        return;
      end
      if (eg_expect.size() == 0) begin
        bench_error("MAC beat with no egress beat behind it");
        return;
      end
      if (beat !== eg_expect[0])
        bench_error($sformatf("egress beat %0d changed on its way to the MAC", eg_beats_out));
      void'(eg_expect.pop_front());
      eg_beats_out++;
      m_in_frame = !beat.last;
    endfunction

    // PHC IMAGE AND TIME ERROR
    // The image carries the PHC's 32-bit fraction. It follows the count and
    // the steps the bench and the model know of, and is compared in full with
    // the bus every cycle.
    mfh_ts_time_t tns_img[8];
    bit tns_valid[8];
    bit tns_step[8];
    logic [INC_W-1:0] tns_lead[8];
    bit rst_seen_low;
    int first_after_reset;  // first cycle after the internal reset, rst_ni rise + 2

    function void phc_tick(int c, mfh_ts_bus_t bus, logic [RATE_W-1:0] rate);
      mfh_ts_time_t want;
      logic [INC_W-1:0] inc_prev;
      rate_hist[c%HIST] = rate;
      inc_prev = img_inc;
      img_inc = cfg.inc_nominal + INC_W'(signed'(rate));
      tns_lead[c%8] = cfg.time_lead;
      tns_valid[c%8] = 0;

      // the synchronizer holds the core in reset for two cycles after rst_ni rises
      if (vif.rst_ni !== 1'b1) begin
        img_valid = 0;
        rst_seen_low = 1;
        return;
      end
      if (rst_seen_low) begin
        rst_seen_low = 0;
        first_after_reset = c + 2;
        img_valid = 0;
        steps_seen = 0;
        sw_step_cycle = -1;
        sw_collide_cycle = -1;
        step_cycles.delete();
      end
      if (c < first_after_reset) return;
      if (c == first_after_reset) begin
        if (bus.step !== 1'b1 || bus.stamp !== '0)
          bench_error(
              $sformatf(
              "first cycle after reset shows %s with step bit %0b", stamp_str(bus.stamp), bus.step
              ));
        img = '0;
        img_epoch = '0;
        img_valid = 1;
        model.irq_event(2, c, c);
        tns_valid[c%8] = 1;
        tns_img[c%8] = img;
        tns_step[c%8] = 1;
        return;
      end
      if (!img_valid || $isunknown(bus)) begin
        if ($isunknown(bus)) bench_error("time bus unknown");
        return;
      end

      if (!bus.step) begin
        want = phc_add(img, inc_prev, '0);
        if (bus.stamp.epoch != img_epoch) bench_error("epoch changed without a step");
        if (sw_step_cycle == c - 1) bench_error("software step not taken");
      end else begin
        mfh_ts_step_t a;
        steps_seen++;
        model.irq_event(2, c, c);
        step_cycles.push_back(c - 1);
        if (step_cycles.size() > 64) void'(step_cycles.pop_front());
        if (sw_step_cycle == c - 1) begin
          if (sw_step_set)
            want = '{sec: sw_step_value.sec, ns: sw_step_value.ns, frac: sw_step_value.frac};
          else want = phc_add(img, inc_prev, sw_step_value);
          // a servo step pending now may have met this command in its cycle
          if (model.steps.size() > 0) sw_collide_cycle = c - 1;
        end else if (model.step_taken(c - 1, a)) begin
          want = phc_add(img, inc_prev, a);
        end else begin
          bench_error("PHC stepped with no step requested");
          want = '{sec: bus.stamp.sec, ns: bus.stamp.ns, frac: {bus.stamp.frac, img.frac[15:0]}};
        end
        if (bus.stamp.epoch != img_epoch + 1'b1)
          bench_error($sformatf("step cycle with epoch %0d after %0d", bus.stamp.epoch, img_epoch));
      end
      // A servo step that never came was dropped for a software command taken
      // while it was pending. Otherwise the PHC lost it.
      if (model.steps.size() > 0 && c - model.step_cycles[0] > STEP_WINDOW) begin
        if (sw_collide_cycle >= model.step_cycles[0]) begin
          model.step_dropped(sw_collide_cycle);
          steps_dropped_seen++;
        end else begin
          bench_error("servo step not taken by the PHC");
          void'(model.steps.pop_front());
          void'(model.step_cycles.pop_front());
        end
      end
      img_epoch = bus.stamp.epoch;
      if (bus.stamp.sec != want.sec || bus.stamp.ns != want.ns ||
          bus.stamp.frac != want.frac[FRAC_W-1:SFRAC_W]) begin
        bench_error($sformatf(
                    "time bus %s, expected %0d.%09d+%0d/65536 (step bit %0b)",
                    stamp_str(
                        bus.stamp
                    ),
                    want.sec,
                    want.ns,
                    want.frac[FRAC_W-1:SFRAC_W],
                    bus.step
                    ));
        want = '{sec: bus.stamp.sec, ns: bus.stamp.ns, frac: {bus.stamp.frac, want.frac[15:0]}};
      end
      img = want;
      tns_valid[c%8] = 1;
      tns_img[c%8] = img;
      tns_step[c%8] = bus.step;
    endfunction

    // time_ns_o and time_step_o follow the PHC four cycles later, with the
    // lead of that cycle, and are 0 for the first four cycles after reset
    function void time_ns_check(int c);
      int p;
      wide_t v;
      bit step;
      p = (c - int'(TIME_NS_LATENCY)) % 8;
      if (first_after_reset <= 0 || c < first_after_reset - 2) return;
      if (c - int'(TIME_NS_LATENCY) < first_after_reset) begin
        v = 0;
        step = 0;
      end else begin
        if (!tns_valid[p]) return;
        v = (time_ticks(tns_img[p]) + wide_t'(tns_lead[p])) >>> 32;
        step = tns_step[p];
      end
      if (vif.time_ns_o !== 64'(v) || vif.time_step_o !== step)
        bench_error($sformatf(
                    "time_ns_o %0d step %0b, expected %0d step %0b",
                    vif.time_ns_o,
                    vif.time_step_o,
                    64'(v),
                    step
                    ));
    endfunction

    function void time_error_tick(int c);
      wide_t  te;
      longint a;
      if (!img_valid || c < te_from_cycle) return;
      te = time_ticks(img) - master.time_at(tau(c));
      a  = te < 0 ? -longint'(te) : longint'(te);
      te_checked++;
      if (a > te_max_abs) te_max_abs = a;
      if (te >= TICKS_NS || te <= -TICKS_NS) begin
        te_fail_cycles++;
        if (te_fail_cycles <= 5) bench_error($sformatf("time error %s", ticks_ns(te)));
      end
    endfunction

    // Outputs the model settles: rate_o and lock_o
    bit settled_hold;  // a test settles the model itself where the core may order two events either way

    function void settled_check(int c);
      if (settled_hold || c - model.last_event_cycle < SETTLE || model.steps.size() > 0) return;
      if (vif.rate_o !== RATE_W'(model.rate))
        bench_error($sformatf("rate_o %0d, expected %0d", $signed(vif.rate_o), model.rate));
      if (vif.lock_o !== (model.state == SERVO_LOCKED))
        bench_error($sformatf("lock_o %0b in state %s", vif.lock_o, model.state.name()));
    endfunction

    // SAMPLER
    // Runs at the edge that ends cycle c with the values of that cycle
    function void sample (int c);
      mfh_ts_bus_t bus;
      bus = vif.time_bus_o;
      apb_rdata_seen = vif.prdata_o;
      apb_err_seen = vif.pslverr_o;
      apb_ready_seen = vif.pready_o;
      phc_tick(c, bus, vif.rate_o);
      if (vif.rst_ni !== 1'b1) return;
      time_ns_check(c);
      model.tick(c);
      master_tick(c);
      rx_mac_tick(c, bus, img_inc);
      tx_mac_tick(c, bus, img_inc);
      rx_other_tick(c);
      rx_sample(c);
      tx_report_sample(c);
      eg_sample(c);
      time_error_tick(c);
      if (c > 16) settled_check(c);
      if (lock_cycle < 0 && vif.lock_o === 1'b1) lock_cycle = c;
    endfunction

    function void drive();
      rx_drive();
      tx_report_drive();
      eg_drive();
      tready_drive();
    endfunction

    // SAMPLE READBACK
    // Next cycle in which an event may reach the core
    function int next_event();
      int n;
      n = 32'h7FFF_FFFF;
      if (rx_cur != null) n = vif.cyc;
      if (rx_ready.size() > 0 && rx_ready[0].deliver < n) n = rx_ready[0].deliver;
      if (rx_line.size() > 0 && rx_line[0].ref_cycle + RX_DELIVER < n)
        n = rx_line[0].ref_cycle + RX_DELIVER;
      if (master.sending) begin
        int s;
        s = int'((master.next_sync + link_ms) / CYC_TICKS) + RX_DELIVER;
        if (s < n) n = s;
      end
      foreach (tx_pending[i]) if (tx_pending[i].report_cycle < n) n = tx_pending[i].report_cycle;
      if (model.dreq_count > 0 && cfg.dreq_en && cfg.dreq_interval != 0 &&
          model.dreq_last_cycle + int'(cfg.dreq_interval) - 64 < n)
        n = model.dreq_last_cycle + int'(cfg.dreq_interval) - 64;
      if (model.dreq_count == 0 && model.sync_seen && cfg.dreq_en && cfg.dreq_interval != 0 &&
          model.first_sync_cycle + int'(cfg.dreq_interval) - 64 < n)
        n = model.first_sync_cycle + int'(cfg.dreq_interval) - 64;
      if (model.timeout_armed && cfg.sync_timeout != 0 &&
          model.last_sync_cycle + int'(cfg.sync_timeout) < n)
        n = model.last_sync_cycle + int'(cfg.sync_timeout);
      return n;
    endfunction

    // Waits for a quiet stretch of span cycles with nothing in flight before it
    task wait_quiet(int span, int give_up = 100000);
      int start;
      start = vif.cyc;
      while ((vif.cyc - model.last_event_cycle < SETTLE || next_event() - vif.cyc < span ||
              model.steps.size() > 0) && vif.cyc - start < give_up)
        @(negedge vif.clk);
      if (vif.cyc - start >= give_up) bench_error("no quiet stretch for a readback");
    endtask

    function void cmp(string what, logic [31:0] got, logic [31:0] want);
      if (got !== want) bench_error($sformatf("%s reads 0x%08x, expected 0x%08x", what, got, want));
    endfunction

    task check_stamp_regs(string what, int unsigned a, mfh_ts_stamp_t s);
      logic [31:0] v;
      rd(a, v);
      cmp({what, "_SEC_LO"}, v, s.sec[31:0]);
      rd(a + 4, v);
      cmp({what, "_SEC_HI"}, v, {14'h0, s.epoch, s.sec[47:32]});
      rd(a + 8, v);
      cmp({what, "_NS"}, v, {2'b0, s.ns});
      rd(a + 12, v);
      cmp({what, "_FRAC"}, v, {16'h0, s.frac});
    endtask

    task check_diff_regs(string what, int unsigned a, logic [DIFF_W-1:0] d);
      logic [31:0] v;
      rd(a, v);
      cmp({what, "_LO"}, v, d[31:0]);
      rd(a + 4, v);
      cmp({what, "_HI"}, v, {{16{d[DIFF_W-1]}}, d[47:32]});
    endtask

    // CMD.SAMPLE and a read of every last-sample register and STATUS
    task readback();
      mfh_ts_last_t want;
      mfh_ts_state_e state;
      logic [EPOCH_W-1:0] epoch;
      logic [31:0] v;
      bit pd_valid, ms_valid, await_fu, dreq_out;
      wait_quiet(200);
      want = model.last;
      state = model.state;
      epoch = model.epoch;
      pd_valid = model.pd_valid;
      ms_valid = model.ex_ms_valid();
      await_fu = model.await_fu;
      dreq_out = model.dreq_out;
      wr(A_CMD, CMD_SAMPLE);
      rd(A_STATUS, v);
      cmp("STATUS", v, {24'h0, dreq_out, await_fu, ms_valid, pd_valid, epoch, state});
      check_stamp_regs("T1", A_T1, want.t1);
      check_stamp_regs("T2", A_T2, want.t2);
      check_stamp_regs("T3", A_T3, want.t3);
      check_stamp_regs("T4", A_T4, want.t4);
      if (!want.ms_far) check_diff_regs("MS", A_MS, want.ms);
      if (!want.sm_far) check_diff_regs("SM", A_SM, want.sm);
      check_diff_regs("PD", A_PD, want.path_delay);
      check_diff_regs("OFFSET", A_OFFSET, want.offset);
      rd(A_SAMPLE_RATE, v);
      cmp("SAMPLE_RATE", v, want.rate);
      rd(A_SAMPLE_FLAGS, v);
      cmp("SAMPLE_FLAGS", v, {29'h0, want.offset_valid, want.sm_far, want.ms_far});
      readbacks++;
    endtask

    // Reads every counter in a quiet stretch and compares it with the model
    task check_counters();
      logic [31:0] v;
      wait_quiet(4 * TS_COUNTERS + 40);
      for (int c = 0; c < TS_COUNTERS; c++) begin
        rd(A_COUNTER + 4 * c, v);
        if (v !== 32'(model.counters[c]))
          bench_error($sformatf(
                      "counter %s reads %0d, expected %0d", mfh_ts_cnt_e'(c), v, model.counters[c]
                      ));
      end
    endtask

    // Reads back after every sample until the master has sent count Syncs
    task run_syncs(int count, bit readback_each = 1);
      int seen;
      seen = model.sample_count;
      while (master.syncs_sent < count) begin
        if (readback_each && model.sample_count != seen) begin
          seen = model.sample_count;
          readback();
        end else @(negedge vif.clk);
      end
    endtask

    function void init();
      vif.rst_ni = 0;
      vif.rx_tvalid_i = 0;
      vif.rx_tdata_i = '0;
      vif.rx_tkeep_i = '0;
      vif.rx_tlast_i = 0;
      vif.rx_tuser_i = 0;
      vif.rx_ts_i = '0;
      vif.s_axis_tvalid_i = 0;
      vif.s_axis_tdata_i = '0;
      vif.s_axis_tkeep_i = '0;
      vif.s_axis_tlast_i = 0;
      vif.s_axis_tuser_i = 0;
      vif.m_axis_tready_i = 0;
      vif.tx_ts_valid_i = 0;
      vif.tx_ts_i = '0;
      vif.psel_i = 0;
      vif.penable_i = 0;
      vif.pwrite_i = 0;
      vif.paddr_i = '0;
      vif.pwdata_i = '0;
      vif.pstrb_i = '0;
      vif.pprot_i = '0;
    endfunction

    // RESULT
    task finish_test(string extra_fail = "");
      string reason;
      master.sending = 0;
      check_counters();
      $display(
          "INFO %s cycles %0d, Syncs %0d, Delay_Reqs %0d, Delay_Resps %0d, samples %0d (ms %0d, sm %0d, offsets %0d), servo steps %0d, readbacks %0d",
          test_name, vif.cyc, master.syncs_sent, dreq_senstamps_before, master.resp_sent,
          model.sample_count, model.stat_ms, model.stat_sm, model.stat_offsets, model.stat_steps,
          readbacks);
      if (other_dropped + other_bad > 0)
        $display(
            "INFO %s frames just before a Sync: %0d dropped by the MAC, %0d marked bad",
            test_name,
            other_dropped,
            other_bad
        );
      $display("INFO %s timestamps checked: RX %0d, TX %0d, error from %s to %s", test_name,
               ts_rx_checked, ts_tx_checked, ticks_ns(ts_err_min), ticks_ns(ts_err_max));
      if (te_checked > 0)
        $display(
            "INFO %s time error over %0d cycles from cycle %0d: max |TE| %s, cycles over 1 ns %0d",
            test_name,
            te_checked,
            te_from_cycle,
            ticks_ns(
                te_max_abs
            ),
            te_fail_cycles
        );
      if (dreq_timing_check)
        $display(
            "INFO %s Delay_Reqs left at most %0d cycles after their due cycle",
            test_name,
            dreq_late_max
        );
      $display("INFO %s egress beats in %0d out %0d, state %s, rate %0d, lock cycle %0d",
               test_name, eg_beats_in, eg_beats_out, model.state.name(), model.rate, lock_cycle);
      begin
        string line;
        line = "";
        for (int c = 0; c < TS_COUNTERS; c++)
        if (model.counters[c] != 0)
          line = {line, $sformatf(" %s %0d", mfh_ts_cnt_e'(c), model.counters[c])};
        $display("INFO %s counters:%s", test_name, line);
      end
      if (eg_expect.size() > 4)
        bench_error($sformatf("%0d egress beats never left", eg_expect.size()));
      reason = extra_fail;
      if (reason == "" && model.errors > 0) reason = model.messages[0];
      if (reason == "" && bench_errors > 0) reason = bench_messages[0];
      if (reason == "") $display("PASS %s", test_name);
      else
        $display(
            "FAIL %s %s (%0d bench errors, %0d model errors)",
            test_name,
            reason,
            bench_errors,
            model.errors
        );
    endtask

    `include "mfh_ts_tb_err_tests.svh"
    `include "mfh_ts_tb_probe_tests.svh"
    `include "mfh_ts_tb_tests.svh"
  endclass

endpackage
