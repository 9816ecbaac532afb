// Unit testbench of the ingress and section table against a model of the receive rules.
module tb_ingress;
  import mfh_pkg::*;
  import mfh_unit_result_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 2_000_000;
  localparam int unsigned DRAIN_CYCLES = 40;
  localparam int unsigned ETYPE = 32'h88B5;
  localparam int unsigned PIPE = 16;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #2 clk = ~clk;

  // DEVICE UNDER TEST
  logic             [  BEAT_W-1:0] tdata;
  logic             [  KEEP_W-1:0] tkeep;
  logic                            tlast;
  logic                            tvalid;
  logic                            tready;
  mfh_cfg_t                        cfg;
  mfh_cfg_derived_t                cfg_derived;
  logic                            running;
  logic             [   SYM_W-1:0] next_open_symbol;
  logic                            next_open_valid;
  mfh_dl_ctx_t      [DL_SLOTS-1:0] dl_ctx;
  mfh_st_req_t                     st_req;
  mfh_st_rsp_t                     st_rsp;
  mfh_st_rsp_t                     dl_rsp;
  mfh_st_rsp_t                     ul_rsp;
  logic                            wr_valid;
  logic             [         1:0] wr_slot;
  logic             [ LAYER_W-1:0] wr_layer;
  logic signed      [    KS_W-1:0] wr_k;
  logic             [   LANES-1:0] wr_lane_en;
  logic             [  BEAT_W-1:0] wr_data;
  logic                            wr_discard;
  mfh_dl_cnt_ev_t                  cnt_ev;
  mfh_sym_ev_t                     ev_open;
  mfh_sym_ev_t                     ev_close;
  logic                            open_ok;
  logic             [         1:0] open_slot;
  logic                            play_start;
  logic             [         1:0] play_slot;
  mfh_slot_state_e  [DL_SLOTS-1:0] slot_state;
  logic             [         6:0] missing;

  mfh_ingress u_ingress (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .s_axis_tdata_i    (tdata),
      .s_axis_tkeep_i    (tkeep),
      .s_axis_tlast_i    (tlast),
      .s_axis_tvalid_i   (tvalid),
      .s_axis_tready_o   (tready),
      .cfg_active_i      (cfg),
      .cfg_derived_i     (cfg_derived),
      .running_i         (running),
      .next_open_symbol_i(next_open_symbol),
      .next_open_valid_i (next_open_valid),
      .dl_ctx_i          (dl_ctx),
      .slot_state_i      (slot_state),
      .st_req_o          (st_req),
      .st_rsp_i          (st_rsp),
      .wr_valid_o        (wr_valid),
      .wr_slot_o         (wr_slot),
      .wr_layer_o        (wr_layer),
      .wr_k_o            (wr_k),
      .wr_lane_en_o      (wr_lane_en),
      .wr_data_o         (wr_data),
      .wr_discard_i      (wr_discard),
      .cnt_ev_o          (cnt_ev)
  );

  mfh_sect_table u_table (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .ev_dl_open_i     (ev_open),
      .dl_open_ok_i     (open_ok),
      .dl_open_slot_i   (open_slot),
      .ev_dl_close_i    (ev_close),
      .play_start_i     (play_start),
      .play_start_slot_i(play_slot),
      .slot_state_i     (slot_state),
      .dl_ctx_o         (dl_ctx),
      .st_req_i         (st_req),
      .st_rsp_o         (dl_rsp),
      .missing_o        (missing)
  );

  // UL descriptors are answered by the UL contexts of the top level. This
  // bench stores every one that reaches them, two cycles after the request.
  logic [1:0] ul_req_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ul_req_q <= '0;
    end else begin
      ul_req_q <= {ul_req_q[0], st_req.valid && st_req.ul};
    end
  end

  assign ul_rsp.valid   = ul_req_q[1];
  assign ul_rsp.outcome = RX_ACCEPT_C;
  assign st_rsp         = dl_rsp.valid ? dl_rsp : ul_rsp;

  // FRAMES
  class wire_frame;
    byte unsigned bytes[];  // whole beats, bytes past the length are filler
    int length;
    bit empty_last;  // one more beat with tkeep all zero ends the frame
    int id;
    int want;  // outcome written by hand in a directed test, or -1
  endclass

  typedef struct {
    bit valid;
    bit sop;
    bit last;
    logic [BEAT_W-1:0] data;
    logic [KEEP_W-1:0] keep;
    int frame;
  } drive_beat_t;

  // An outcome is queued in frame order, and filled in at the table lookup
  class exp_outcome;
    int frame;
    mfh_rx_outcome_e outcome;
    bit resolved;
  endclass

  typedef struct {
    int frame;
    int slot;
    int layer;
    int k;
    logic [LANES-1:0] lanes;
    logic [BEAT_W-1:0] data;
    int m;
    bit optional;  // checked after its slot left RECEIVING, so it must not come
  } exp_write_t;

  typedef struct {
    int cycle;
    int count;
  } exp_missing_t;

  drive_beat_t  beat_q[$];
  wire_frame    frame_q[$];
  exp_outcome   exp_outcome_q[$];
  exp_write_t   exp_write_q[$];
  exp_missing_t exp_missing_q[$];

  // Accepted packets and the cycles their beats were taken, for the underrun
  // rule. A beat is checked against its slot 5 cycles after it is taken and
  // reaches the banks 8 cycles after.
  class pkt_track;
    int frame;
    int slot;
    int beats;
    bit has_res[];  // the beat's position holds REs of the packet's range
    bit would_write[];
    bit counted;
  endclass

  pkt_track pkt_q[$];
  int       taken_cyc[int][$];
  int       exp_underrun_cyc[$];

  // MODEL STATE
  typedef struct {
    bit valid;
    bit open;
    int symbol;
    int layers;
    int prbs;
  } model_ctx_t;

  typedef struct {
    bit valid;
    int section;
    int start;
    int count;
    int received;
    int next_prb;
  } model_entry_t;

  model_ctx_t   m_ctx             [DL_SLOTS];
  model_entry_t m_entry           [DL_SLOTS] [64];
  int           m_seq_expected    [       3] [16];
  bit           m_seq_seen        [       3] [16];
  int           m_mtu;
  int           m_ethertype;
  bit           m_running;
  int           m_next_open;
  bit           m_next_open_valid;

  // Events driven in one cycle take effect in the next
  typedef enum int {
    PEND_OPEN,
    PEND_CLOSE,
    PEND_PLAY,
    PEND_SLOT
  } pend_kind_e;

  typedef struct {
    pend_kind_e kind;
    int slot;
    int symbol;
    int layers;
    int prbs;
    bit ok;
    int next_symbol;
    mfh_slot_state_e state;
  } pend_t;

  pend_t req_q           [ $];  // requested by the scenario for the next cycle
  pend_t pend_q          [ $];  // driven this cycle, applied to the model next cycle

  // BOOKKEEPING
  int    cyc;
  int    frame_count;
  string test_name;
  int    test_errors;
  int    checks;
  int    exp_underrun;
  int    seen_underrun;
  // The buffer model: a write reaches the banks CTB_WR_LAT cycles after the
  // ingress sends it and is discarded when its slot is not RECEIVING then
  bit    bank_pipe_valid [16];
  int    bank_pipe_slot  [16];
  int    outcome_seen    [ 9];
  int    seed;
  bit    release_pending;
  int    writes_seen;

  function automatic void error(string msg);
    if (test_errors < 8) $display("  %s, cycle %0d: %s", test_name, cyc, msg);
    test_errors++;
  endfunction

  // MODEL
  // A directed test also states each frame's outcome, which guards the model
  function automatic void check_want(wire_frame f, mfh_rx_outcome_e outcome);
    mfh_rx_outcome_e want;
    if (f.want < 0) return;
    want = mfh_rx_outcome_e'(f.want);
    if (want != outcome) begin
      error($sformatf(
            "frame %0d: model says %s, the test expects %s", f.id, outcome.name(), want.name()));
    end
  endfunction

  function automatic int be16(wire_frame f, int offset);
    return (int'(f.bytes[offset]) << 8) | int'(f.bytes[offset+1]);
  endfunction

  function automatic bit at_or_after(int a, int b);
    return ((a - b) & 32'hFFFF) < 32'h8000;
  endfunction

  function automatic int beats_of(int length);
    return (length <= 64) ? 1 : (length + 63) / 64;
  endfunction

  function automatic int frame_beats(wire_frame f);
    return f.empty_last ? f.length / 64 + 1 : beats_of(f.length);
  endfunction

  function automatic logic [BEAT_W-1:0] beat_data(wire_frame f, int m);
    logic [BEAT_W-1:0] data;
    for (int b = 0; b < 64; b++) data[8*b+:8] = f.bytes[64*m+b];
    return data;
  endfunction

  // The table answers from its state at the lookup, 4 cycles after the first
  // beat. A context that dies at or before it refuses the frame.
  class table_lookup;
    wire_frame f;
    exp_outcome eo;
    int due;
    int slot;
    int msg;
    int stream;
    int symbol;
    int section;
    int start;
    int count;
  endclass

  table_lookup lookup_q[$];

  function automatic void resolve(wire_frame f, exp_outcome eo, mfh_rx_outcome_e outcome);
    eo.outcome  = outcome;
    eo.resolved = 1'b1;
    check_want(f, outcome);
  endfunction

  // Decide a frame as the specification does, in the cycle of its first beat
  function automatic void model_frame(wire_frame f);
    int ethertype = be16(f, 12);
    int msg = int'(f.bytes[14]);
    int stream = int'(f.bytes[15]);
    int symbol = be16(f, 16);
    int start = be16(f, 20);
    int count = be16(f, 22);
    int seq = be16(f, 24);
    int beats = frame_beats(f);
    bit uplane = msg == 1;
    bit cplane = (msg == 2) || (msg == 3);
    bit bad_format;
    int slot = -1;
    int cls;
    int distance;
    bit duplicate;
    bit out_of_seq;
    mfh_rx_outcome_e outcome;
    exp_outcome eo = new;

    eo.frame = f.id;
    exp_outcome_q.push_back(eo);
    bad_format = (ethertype != m_ethertype) || !(uplane || cplane) || (stream > 15) || (count == 0)
        || (uplane && (18 + 48 * count > m_mtu))
        || (cplane && !((beats == 1) && (f.length >= 32) && (f.length <= 60)));
    if (bad_format) begin
      resolve(f, eo, RX_MALFORMED);
      return;
    end

    // Sequence state is updated whatever checks 2, 3 and 5 decide
    cls = uplane ? 0 : ((msg == 2) ? 1 : 2);
    distance = (m_seq_expected[cls][stream] - seq) & 32'hFFFF;
    duplicate = m_seq_seen[cls][stream] && (distance >= 1) && (distance <= 64);
    out_of_seq = m_seq_seen[cls][stream] && (distance > 64);
    m_seq_seen[cls][stream] = 1'b1;
    if (!duplicate) m_seq_expected[cls][stream] = (seq + 1) & 32'hFFFF;

    for (int s = DL_SLOTS - 1; s >= 0; s--) begin
      if (m_ctx[s].valid && m_ctx[s].open && (m_ctx[s].symbol == symbol)) slot = s;
    end

    if (slot < 0) begin
      if (!m_running || !m_next_open_valid || at_or_after(symbol, m_next_open)) outcome = RX_EARLY;
      else outcome = RX_LATE;
    end else if ((stream >= m_ctx[slot].layers) || (start + count > m_ctx[slot].prbs)) begin
      outcome = RX_MALFORMED;
    end else if (duplicate) begin
      outcome = RX_DUPLICATE;
    end else if (out_of_seq) begin
      outcome = RX_OUT_OF_SEQ;
    end else if (msg == 3) begin
      outcome = RX_ACCEPT_C;
    end else begin
      table_lookup l = new;
      l.f = f;
      l.eo = eo;
      l.due = cyc + 4;
      l.slot = slot;
      l.msg = msg;
      l.stream = stream;
      l.symbol = symbol;
      l.section = int'(f.bytes[18]);
      l.start = start;
      l.count = count;
      lookup_q.push_back(l);
      return;
    end
    if (uplane && (f.length != 32 + 48 * count)) outcome = RX_MALFORMED;
    resolve(f, eo, outcome);
  endfunction

  // Table lookups due in this cycle, in frame order
  function automatic void model_lookups();
    while ((lookup_q.size() != 0) && (lookup_q[0].due <= cyc)) begin
      table_lookup l = lookup_q.pop_front();
      int e = l.stream * 4 + (l.section & 3);
      bit live = m_ctx[l.slot].valid && (m_ctx[l.slot].symbol == l.symbol);
      bit length_ok = l.f.length == 32 + 48 * l.count;
      int beats = frame_beats(l.f);
      mfh_rx_outcome_e outcome;
      if (l.msg == 2) begin
        if (!live || m_entry[l.slot][e].valid) begin
          outcome = RX_CONFLICT;
        end else begin
          m_entry[l.slot][e] = '{1'b1, l.section, l.start, l.count, 0, l.start};
          outcome = RX_ACCEPT_C;
        end
      end else begin
        model_entry_t d = m_entry[l.slot][e];
        if (!live || !d.valid || (d.section != l.section) || (l.start < d.start)
            || (l.start + l.count > d.start + d.count)) begin
          outcome = RX_UNMATCHED;
        end else if (l.start < d.next_prb) begin
          outcome = RX_DUPLICATE;
        end else begin
          m_entry[l.slot][e].received = d.received + l.count;
          m_entry[l.slot][e].next_prb = l.start + l.count;
          outcome = RX_ACCEPT_U;
        end
      end

      // Row writes of an accepted packet. With a wrong length the last beat
      // is not written and the outcome becomes malformed.
      if (outcome == RX_ACCEPT_U) begin
        pkt_track pt = new;
        pt.frame = l.f.id;
        pt.slot = l.slot;
        pt.beats = beats;
        pt.has_res = new[beats];
        pt.would_write = new[beats];
        pt.counted = 1'b0;
        for (int m = 0; m < beats; m++) begin
          pt.has_res[m] = 1'b0;
          for (int i = 0; i < LANES; i++) begin
            int j = 16 * m - 8 + i;
            if ((j >= 0) && (j < 12 * l.count)) pt.has_res[m] = 1'b1;
          end
          pt.would_write[m] = pt.has_res[m] && !((m == beats - 1) && !length_ok);
        end
        pkt_q.push_back(pt);
        for (int m = 0; m < beats; m++) begin
          exp_write_t w;
          logic [LANES-1:0] lanes = '0;
          for (int i = 0; i < LANES; i++) begin
            int j = 16 * m - 8 + i;
            lanes[i] = (j >= 0) && (j < 12 * l.count);
          end
          if ((lanes != '0) && !((m == beats - 1) && !length_ok)) begin
            w.frame    = l.f.id;
            w.slot     = l.slot;
            w.layer    = l.stream;
            w.k        = 12 * l.start - 8 + 16 * m;
            w.lanes    = lanes;
            w.data     = beat_data(l.f, m);
            w.m        = m;
            w.optional = 1'b0;
            exp_write_q.push_back(w);
          end
        end
      end
      if ((l.msg == 1) && !length_ok) outcome = RX_MALFORMED;
      resolve(l.f, l.eo, outcome);
    end
  endfunction

  // Beats of packets whose slot has just left RECEIVING may be cut. Each
  // accepted packet that loses a beat is counted once: in this cycle when a
  // beat it would write is checked now or later, otherwise when its first
  // lost beat reaches the banks.
  function automatic void mark_cut(int slot);
    int c = cyc;
    foreach (exp_write_q[i]) begin
      exp_write_t w = exp_write_q[i];
      bit taken = taken_cyc.exists(w.frame) && (taken_cyc[w.frame].size() > w.m);
      if ((w.slot == slot) && (!taken || (taken_cyc[w.frame][w.m] + 5 >= c))) begin
        exp_write_q[i].optional = 1'b1;
      end
    end
    foreach (pkt_q[p]) begin
      pkt_track pt = pkt_q[p];
      bit lost = 1'b0;
      bit now = 1'b0;
      int first_lost = -1;
      if ((pt.slot != slot) || pt.counted) continue;
      for (int m = 0; m < pt.beats; m++) begin
        bit taken = taken_cyc.exists(pt.frame) && (taken_cyc[pt.frame].size() > m);
        int t = taken ? taken_cyc[pt.frame][m] : c;
        if (!taken || (t > c - 5)) begin
          if (pt.has_res[m]) begin
            lost = 1'b1;
            now  = 1'b1;
          end
        end else if (t == c - 5) begin
          if (pt.would_write[m]) begin
            lost = 1'b1;
            now  = 1'b1;
          end
        end else if (pt.would_write[m] && (t + 8 >= c)) begin
          lost = 1'b1;
          if (first_lost < 0) first_lost = t;
        end
      end
      if (lost) begin
        pt.counted = 1'b1;
        exp_underrun_cyc.push_back(now ? c : first_lost + 8);
      end
    end

    // Packets wholly in the banks can no longer be cut
    for (int p = pkt_q.size() - 1; p >= 0; p--) begin
      int f = pkt_q[p].frame;
      if (pkt_q[p].counted || (taken_cyc.exists(f) && (taken_cyc[f].size() == pkt_q[p].beats)
          && (taken_cyc[f][pkt_q[p].beats-1] + 8 < c))) begin
        taken_cyc.delete(f);
        pkt_q.delete(p);
      end
    end
  endfunction

  function automatic int model_missing(int slot);
    int count = 0;
    for (int e = 0; e < 64; e++) begin
      if (m_entry[slot][e].valid && (m_entry[slot][e].received != m_entry[slot][e].count)) count++;
    end
    return count;
  endfunction

  function automatic void model_reset();
    foreach (m_ctx[s]) m_ctx[s] = '{0, 0, 0, 0, 0};
    foreach (m_entry[s, e]) m_entry[s][e].valid = 1'b0;
    foreach (m_seq_seen[c, s]) begin
      m_seq_seen[c][s] = 1'b0;
      m_seq_expected[c][s] = 0;
    end
  endfunction

  // Events driven in the previous cycle reach the model
  function automatic void apply_pending();
    foreach (pend_q[i]) begin
      pend_t p = pend_q[i];
      case (p.kind)
        PEND_OPEN: begin
          if (p.ok) begin
            m_ctx[p.slot] = '{1'b1, 1'b1, p.symbol, p.layers, p.prbs};
            for (int e = 0; e < 64; e++) m_entry[p.slot][e].valid = 1'b0;
            slot_state[p.slot] = SLOT_RECEIVING;
          end
          m_next_open = p.next_symbol & 32'hFFFF;
          m_next_open_valid = 1'b1;
        end
        PEND_CLOSE: begin
          foreach (m_ctx[s])
          if (m_ctx[s].valid && (m_ctx[s].symbol == p.symbol)) m_ctx[s].open = 1'b0;
        end
        PEND_PLAY: begin
          exp_missing_t em;
          em.cycle = cyc;
          em.count = model_missing(p.slot);
          exp_missing_q.push_back(em);
          m_ctx[p.slot].valid = 1'b0;
          m_ctx[p.slot].open  = 1'b0;
          slot_state[p.slot]  = SLOT_PLAYING;
          mark_cut(p.slot);
        end
        PEND_SLOT: begin
          // The context dies in the cycle its slot leaves RECEIVING
          if ((slot_state[p.slot] == SLOT_RECEIVING) && (p.state != SLOT_RECEIVING)) begin
            m_ctx[p.slot].valid = 1'b0;
            m_ctx[p.slot].open  = 1'b0;
            mark_cut(p.slot);
          end
          slot_state[p.slot] = p.state;
        end
        default: ;
      endcase
    end
    pend_q.delete();
  endfunction

  // OUTPUT CHECKS
  function automatic mfh_rx_outcome_e decode_outcome(mfh_dl_cnt_ev_t ev, output int bits);
    // one flag per outcome, in the order of mfh_rx_outcome_e
    logic [8:0] flags;
    mfh_rx_outcome_e o = RX_ACCEPT_U;
    flags = {ev.rx_conflict, ev.rx_unmatched, ev.rx_out_of_seq, ev.rx_duplicate, ev.rx_late,
             ev.rx_early, ev.rx_malformed, ev.rx_accept_c, ev.rx_accept_u};
    bits = $countones(flags);
    for (int i = 0; i < 9; i++) if (flags[i]) o = mfh_rx_outcome_e'(i);
    return o;
  endfunction

  function automatic void check_outputs();
    int bits;
    mfh_rx_outcome_e o;

    if (tready !== rst_n) error($sformatf("tready %b with reset %b", tready, rst_n));
    if (!rst_n) return;

    o = decode_outcome(cnt_ev, bits);
    if (bits > 1) error("more than one outcome in a cycle");
    if (cnt_ev.rx_frame != (bits == 1)) error("rx_frame without exactly one outcome");
    if ((cnt_ev.dl_missing != 0) || (cnt_ev.abandoned != 0) || cnt_ev.dl_played || cnt_ev.time_step) begin
      error("ingress drives a counter field it does not own");
    end
    if (bits == 1) begin
      checks++;
      outcome_seen[int'(o)]++;
      if (exp_outcome_q.size() == 0) begin
        error($sformatf("unexpected outcome %s", o.name()));
      end else begin
        exp_outcome eo = exp_outcome_q.pop_front();
        if (!eo.resolved) begin
          error($sformatf("frame %0d: outcome %s before its table lookup", eo.frame, o.name()));
        end else if (eo.outcome != o) begin
          error($sformatf(
                "frame %0d: outcome %s, expected %s", eo.frame, o.name(), eo.outcome.name()));
        end
      end
    end
    begin
      int expected = 0;
      for (int i = exp_underrun_cyc.size() - 1; i >= 0; i--) begin
        if (exp_underrun_cyc[i] == cyc - 1) begin
          expected++;
          exp_underrun_cyc.delete(i);
        end else if (exp_underrun_cyc[i] < cyc - 1) begin
          error($sformatf("underrun due in cycle %0d never counted", exp_underrun_cyc[i]));
          exp_underrun_cyc.delete(i);
        end
      end
      if (int'(cnt_ev.dl_underrun) != expected) begin
        error($sformatf("%0d underruns counted in cycle %0d, expected %0d", cnt_ev.dl_underrun,
                        cyc - 1, expected));
      end
      seen_underrun += int'(cnt_ev.dl_underrun);
    end

    // Expected writes of a cut packet may be missing. Any that do come must
    // meet a slot that has stopped receiving, so the buffer drops them.
    if (wr_valid) begin
      bit same = 1'b0;
      exp_write_t w;
      logic [BEAT_W-1:0] mask;
      checks++;
      writes_seen++;
      bank_pipe_valid[4'((cyc+CTB_WR_LAT)%PIPE)] = 1'b1;
      bank_pipe_slot[4'((cyc+CTB_WR_LAT)%PIPE)]  = int'(wr_slot);
      while (exp_write_q.size() != 0) begin
        w = exp_write_q[0];
        mask = '0;
        for (int i = 0; i < LANES; i++) mask[32*i+:32] = {32{w.lanes[i]}};
        same = (int'(wr_slot) == w.slot) && (int'(wr_layer) == w.layer) && (int'(wr_k) == w.k)
            && (wr_lane_en == w.lanes) && ((wr_data & mask) == (w.data & mask));
        if (same || !w.optional) break;
        void'(exp_write_q.pop_front());
      end
      if (exp_write_q.size() == 0) begin
        error($sformatf("unexpected row write slot %0d layer %0d k %0d", wr_slot, wr_layer, wr_k));
      end else begin
        void'(exp_write_q.pop_front());
        if (!same) begin
          error($sformatf(
                "frame %0d: write slot %0d layer %0d k %0d lanes %h, expected %0d %0d %0d %h",
                w.frame,
                wr_slot,
                wr_layer,
                wr_k,
                wr_lane_en,
                w.slot,
                w.layer,
                w.k,
                w.lanes
                ));
        end else if (w.optional) begin
          error($sformatf(
                "frame %0d: write of a cut packet reached receiving slot %0d", w.frame, wr_slot));
        end
      end
    end

    if ((exp_missing_q.size() != 0) && (exp_missing_q[0].cycle == cyc)) begin
      exp_missing_t em = exp_missing_q.pop_front();
      checks++;
      if (int'(missing) != em.count)
        error($sformatf("missing %0d, expected %0d", missing, em.count));
    end else if (missing != 0) begin
      error($sformatf("missing %0d outside a prefetch", missing));
    end
  endfunction

  // CYCLE
  function automatic void drive_events();
    ev_open    = '0;
    ev_close   = '0;
    open_ok    = 1'b0;
    open_slot  = '0;
    play_start = 1'b0;
    play_slot  = '0;
    foreach (req_q[i]) begin
      pend_t p = req_q[i];
      case (p.kind)
        PEND_OPEN: begin
          ev_open.valid      = 1'b1;
          ev_open.symbol     = SYM_W'(p.symbol);
          ev_open.cfg.layers = LAYER_CNT_W'(p.layers);
          ev_open.cfg.prbs   = PRB_W'(p.prbs);
          open_ok            = p.ok;
          open_slot          = 2'(p.slot);
        end
        PEND_CLOSE: begin
          ev_close.valid  = 1'b1;
          ev_close.symbol = SYM_W'(p.symbol);
        end
        PEND_PLAY: begin
          play_start = 1'b1;
          play_slot  = 2'(p.slot);
        end
        default: ;
      endcase
      pend_q.push_back(p);
    end
    req_q.delete();
  endfunction

  function automatic void drive_beat();
    drive_beat_t b;
    tvalid = 1'b0;
    tlast  = 1'b0;
    tdata  = {16{$urandom}};
    tkeep  = {2{$urandom}};
    if (!rst_n || (beat_q.size() == 0)) return;
    b = beat_q.pop_front();
    if (!b.valid) return;
    tvalid = 1'b1;
    tlast  = b.last;
    tdata  = b.data;
    tkeep  = b.keep;
    if (b.sop) model_frame(frame_q.pop_front());
    taken_cyc[b.frame].push_back(cyc);
  endfunction

  task automatic bench_step();
    cyc++;
    if (cyc > int'(WATCHDOG_CYCLES)) begin
      $display("FAIL ingress_watchdog cycle limit reached in %s", test_name);
      print_totals(1);
      $finish;
    end
    // Let tready follow the released reset before it is checked
    if (release_pending) begin
      rst_n = 1'b1;
      release_pending = 1'b0;
      #0.5;
    end
    apply_pending();
    model_lookups();
    check_outputs();
    drive_events();
    running                    = m_running;
    next_open_symbol           = SYM_W'(m_next_open);
    next_open_valid            = m_next_open_valid;
    cfg.mtu                    = MTU_W'(m_mtu);
    cfg.ethertype              = 16'(m_ethertype);
    wr_discard = bank_pipe_valid[4'(cyc%PIPE)]
        && (slot_state[bank_pipe_slot[4'(cyc%PIPE)]] != SLOT_RECEIVING);
    bank_pipe_valid[4'(cyc%PIPE)] = 1'b0;
    expand_sends();
    drive_beat();
  endtask

  // The cycle process does every cycle's checks and driving, and the tests
  // wait for it. Tests only queue work, so the model is compiled once.
  event cycle_done;
  bit   bench_on;

  always @(negedge clk) begin
    if (bench_on) begin
      bench_step();
      ->cycle_done;
    end
  end

  task automatic cycle();
    @(cycle_done);
  endtask

  task automatic cycles(int n);
    repeat (n) cycle();
  endtask

  // STIMULUS HELPERS
  int seq_next[3][16];

  function automatic wire_frame build(int msg, int stream, int symbol, int section, int start,
                                      int count, int seq, int length = -1, int ethertype = ETYPE);
    wire_frame f = new;
    int beats;
    if (length < 0) length = (msg == 1) ? 32 + 48 * count : 60;
    beats = beats_of(length);
    f.length = length;
    f.empty_last = 1'b0;
    f.id = frame_count++;
    f.want = -1;
    f.bytes = new[64 * beats];
    foreach (f.bytes[i]) f.bytes[i] = 8'($urandom);
    f.bytes[12] = 8'(ethertype >> 8);
    f.bytes[13] = 8'(ethertype);
    f.bytes[14] = 8'(msg);
    f.bytes[15] = 8'(stream);
    f.bytes[16] = 8'(symbol >> 8);
    f.bytes[17] = 8'(symbol);
    f.bytes[18] = 8'(section);
    f.bytes[20] = 8'(start >> 8);
    f.bytes[21] = 8'(start);
    f.bytes[22] = 8'(count >> 8);
    f.bytes[23] = 8'(count);
    f.bytes[24] = 8'(seq >> 8);
    f.bytes[25] = 8'(seq);
    return f;
  endfunction

  // The frame ends on one more beat that carries no bytes. Its length must
  // fill the beat before.
  function automatic wire_frame empty_end(wire_frame f);
    byte unsigned bytes[] = f.bytes;
    f.empty_last = 1'b1;
    f.bytes = new[64 * frame_beats(f)];
    foreach (f.bytes[i]) f.bytes[i] = (i < bytes.size()) ? bytes[i] : 8'($urandom);
    return f;
  endfunction

  function automatic int next_seq(int msg, int stream);
    int cls = (msg == 1) ? 0 : ((msg == 2) ? 1 : 2);
    int s = seq_next[cls][stream&15];
    seq_next[cls][stream&15] = (s + 1) & 32'hFFFF;
    return s;
  endfunction

  // Beats of one frame on the MAC port. Gaps are idle cycles.
  function automatic void push_beats(wire_frame f, int gap_before, int gap_percent, int stall_after,
                                     int stall_cycles);
    int beats = frame_beats(f);
    drive_beat_t idle = '{default: '0};
    idle.frame = -1;
    repeat (gap_before) beat_q.push_back(idle);
    for (int m = 0; m < beats; m++) begin
      drive_beat_t b;
      int tail = f.length - 64 * m;
      b.valid = 1'b1;
      b.sop   = m == 0;
      b.last  = m == beats - 1;
      b.data  = beat_data(f, m);
      b.keep  = b.last ? ((tail >= 64) ? '1 : ((KEEP_W'(1) << tail) - 1'b1)) : {2{$urandom}};
      if (b.last && f.empty_last) b.keep = '0;
      b.frame = f.id;
      beat_q.push_back(b);
      if (m == stall_after) repeat (stall_cycles) beat_q.push_back(idle);
      if (!b.last && ($urandom_range(99) < gap_percent)) begin
        repeat ($urandom_range(3, 1)) beat_q.push_back(idle);
      end
    end
    frame_q.push_back(f);
  endfunction

  // A frame queued by a test, built and turned into beats by the cycle process
  class send_req;
    wire_frame f;  // null when the frame is built from the fields below
    int msg;
    int stream;
    int symbol;
    int section;
    int start;
    int count;
    int seq;
    int length;
    int ethertype;
    int want;
    int gap_before;
    int gap_percent;
    int stall_after;
    int stall_cycles;
  endclass

  send_req send_q[$];

  function automatic void send(wire_frame f, int gap_before = 0, int gap_percent = 0,
                               int stall_after = -1, int stall_cycles = 0);
    send_req r = new;
    r.f = f;
    r.gap_before = gap_before;
    r.gap_percent = gap_percent;
    r.stall_after = stall_after;
    r.stall_cycles = stall_cycles;
    send_q.push_back(r);
  endfunction

  function automatic void expand_sends();
    while (send_q.size() != 0) begin
      send_req   r = send_q.pop_front();
      wire_frame f = r.f;
      if (f == null) begin
        f = build(r.msg, r.stream, r.symbol, r.section, r.start, r.count, r.seq, r.length,
                  r.ethertype);
        f.want = r.want;
      end
      push_beats(f, r.gap_before, r.gap_percent, r.stall_after, r.stall_cycles);
    end
  endfunction


  function automatic int peek_seq(int msg, int stream);
    int cls = (msg == 1) ? 0 : ((msg == 2) ? 1 : 2);
    return seq_next[cls][stream&15];
  endfunction

  // A directed frame with its outcome written by hand. A seq of -1 takes the
  // stream's next number, -2 repeats it without advancing.
  function automatic void tx(mfh_rx_outcome_e want, int msg, int stream, int symbol, int section,
                             int start, int count, int length = -1, int seq = -1, int gap = 0,
                             int ethertype = ETYPE);
    send_req r = new;
    if (seq == -1) seq = next_seq(msg, stream);
    else if (seq == -2) seq = peek_seq(msg, stream);
    r.f = null;
    r.msg = msg;
    r.stream = stream;
    r.symbol = symbol;
    r.section = section;
    r.start = start;
    r.count = count;
    r.seq = seq;
    r.length = length;
    r.ethertype = ethertype;
    r.want = int'(want);
    r.gap_before = gap;
    r.gap_percent = 0;
    r.stall_after = -1;
    r.stall_cycles = 0;
    send_q.push_back(r);
  endfunction

  function automatic void open_window(int slot, int symbol, int layers = 16, int prbs = 275,
                                      bit ok = 1'b1);
    pend_t p;
    p.kind = PEND_OPEN;
    p.slot = slot;
    p.symbol = symbol & 32'hFFFF;
    p.layers = layers;
    p.prbs = prbs;
    p.ok = ok;
    p.next_symbol = (symbol + 1) & 32'hFFFF;
    req_q.push_back(p);
  endfunction

  function automatic void close_window(int symbol);
    pend_t p;
    p.kind   = PEND_CLOSE;
    p.symbol = symbol & 32'hFFFF;
    req_q.push_back(p);
  endfunction

  function automatic void play(int slot);
    pend_t p;
    p.kind = PEND_PLAY;
    p.slot = slot;
    req_q.push_back(p);
  endfunction

  function automatic void set_slot(int slot, mfh_slot_state_e state);
    pend_t p;
    p.kind  = PEND_SLOT;
    p.slot  = slot;
    p.state = state;
    req_q.push_back(p);
  endfunction

  task automatic wait_idle();
    while ((beat_q.size() != 0) || (send_q.size() != 0)) cycle();
    cycles(DRAIN_CYCLES);
  endtask

  // TEST FRAME
  task automatic do_reset(int hold = 4);
    rst_n = 1'b0;
    beat_q.delete();
    frame_q.delete();
    send_q.delete();
    exp_outcome_q.delete();
    lookup_q.delete();
    exp_write_q.delete();
    exp_missing_q.delete();
    pkt_q.delete();
    taken_cyc.delete();
    exp_underrun_cyc.delete();
    req_q.delete();
    pend_q.delete();
    foreach (bank_pipe_valid[i]) bank_pipe_valid[i] = 1'b0;
    model_reset();
    for (int s = 0; s < DL_SLOTS; s++) slot_state[s] = SLOT_FREE;
    foreach (seq_next[c, s]) seq_next[c][s] = $urandom_range(32'hFFFF);
    m_running = 1'b1;
    m_next_open = 0;
    m_next_open_valid = 1'b1;
    m_mtu = 9000;
    m_ethertype = ETYPE;
    cycles(hold);
    release_pending = 1'b1;
  endtask

  task automatic begin_test(string name);
    test_name = name;
    test_errors = 0;
    exp_underrun = 0;
    seen_underrun = 0;
    foreach (outcome_seen[i]) outcome_seen[i] = 0;
    writes_seen = 0;
    do_reset();
  endtask

  task automatic end_test();
    wait_idle();
    if (exp_outcome_q.size() != 0) begin
      error($sformatf("%0d outcomes never came", exp_outcome_q.size()));
    end
    for (int i = exp_write_q.size() - 1; i >= 0; i--) begin
      if (exp_write_q[i].optional) exp_write_q.delete(i);
    end
    if (exp_write_q.size() != 0) error($sformatf("%0d row writes never came", exp_write_q.size()));
    if (exp_missing_q.size() != 0) error("a missing count never came");
    if (exp_underrun_cyc.size() != 0) error("an underrun never came");
    if (seen_underrun != exp_underrun) begin
      error($sformatf("%0d underruns, expected %0d", seen_underrun, exp_underrun));
    end
    $display(
        "  %s outcomes: accept_u %0d, accept_c %0d, malformed %0d, early %0d, late %0d, duplicate %0d, out_of_seq %0d, unmatched %0d, conflict %0d, writes %0d",
        test_name, outcome_seen[0], outcome_seen[1], outcome_seen[2], outcome_seen[3],
        outcome_seen[4], outcome_seen[5], outcome_seen[6], outcome_seen[7], outcome_seen[8],
        writes_seen);
    test_result(test_name, count_failure(test_errors));
  endtask

  `include "tests_ingress.svh"

  // MAIN
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cfg = '0;
    cfg_derived = '0;
    tdata = '0;
    tkeep = '0;
    tlast = 1'b0;
    tvalid = 1'b0;
    running = 1'b0;
    next_open_symbol = '0;
    next_open_valid = 1'b0;
    ev_open = '0;
    ev_close = '0;
    open_ok = 1'b0;
    open_slot = '0;
    play_start = 1'b0;
    play_slot = '0;
    wr_discard = 1'b0;
    for (int s = 0; s < DL_SLOTS; s++) slot_state[s] = SLOT_FREE;
    cyc = 0;
    bench_on = 1'b1;
    run_tests();
    $display("checks made: %0d", checks);
    print_totals();
    if (failed != 0) $fatal(1, "ingress unit tests failed");
    $finish;
  end

endmodule
