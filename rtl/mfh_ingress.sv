// Fronthaul receive path: frame checks, sequence state and DL row writes.
module mfh_ingress
  import mfh_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic             [  BEAT_W-1:0] s_axis_tdata_i,
    input  logic             [  KEEP_W-1:0] s_axis_tkeep_i,
    input  logic                            s_axis_tlast_i,
    input  logic                            s_axis_tvalid_i,
    output logic                            s_axis_tready_o,
    input  mfh_cfg_t                        cfg_active_i,
    input  mfh_cfg_derived_t                cfg_derived_i,
    input  logic                            running_i,
    input  logic             [   SYM_W-1:0] next_open_symbol_i,
    input  logic                            next_open_valid_i,
    input  mfh_dl_ctx_t      [DL_SLOTS-1:0] dl_ctx_i,
    input  mfh_slot_state_e  [DL_SLOTS-1:0] slot_state_i,
    output mfh_st_req_t                     st_req_o,
    input  mfh_st_rsp_t                     st_rsp_i,
    output logic                            wr_valid_o,
    output logic             [         1:0] wr_slot_o,
    output logic             [ LAYER_W-1:0] wr_layer_o,
    output logic signed      [    KS_W-1:0] wr_k_o,
    output logic             [   LANES-1:0] wr_lane_en_o,
    output logic             [  BEAT_W-1:0] wr_data_o,
    input  logic                            wr_discard_i,
    output mfh_dl_cnt_ev_t                  cnt_ev_o
);

  `include "mfh_assert.svh"

  localparam int unsigned TABLE_LATENCY = 2;  // st_req_o to st_rsp_i
  localparam int unsigned SEQ_CLASSES = 3;
  localparam int unsigned SEQ_ENTRIES = SEQ_CLASSES * LAYERS;
  localparam int unsigned SEQ_IDX_W = $clog2(SEQ_ENTRIES);
  localparam int unsigned KEEP_CNT_W = $clog2(KEEP_W + 1);
  localparam int unsigned LEN_W = 16;
  localparam int unsigned BEAT_IDX_W = 9;
  localparam int unsigned RE_IDX_W = K_W;  // unsigned RE index, 12 x PRB
  localparam int unsigned U_BYTES_W = 22;  // 18 + 48 x 16-bit count
  localparam int unsigned DELAY = 4;  // beat registers behind the input register
  localparam int unsigned REC_DELAY = 3;  // decision records behind the check stage
  localparam logic signed [KS_W-1:0] BEAT_RES = KS_W'(LANES);
  localparam logic [LANES-1:0] FIRST_BEAT_LANES = {{(LANES - HDR_LANES) {1'b1}}, {HDR_LANES{1'b0}}};
  localparam int unsigned TAG_W = 2;  // packets in flight from the write stage to the discard
  localparam int unsigned TAGS = 1 << TAG_W;

  // Decision of one frame, carried alongside its first beat
  typedef struct packed {
    logic                   valid;
    logic                   table_pending;  // outcome comes from the section table
    mfh_rx_outcome_e        outcome;
    logic                   uplane;         // outcome waits for the length at the last beat
    logic [1:0]             slot;
    logic [LAYER_W-1:0]     layer;
    logic [SYM_W-1:0]       symbol;
    logic signed [KS_W-1:0] k_first;
    logic signed [KS_W-1:0] remaining;      // REs from lane 0 of the first beat to the end
    logic [BEAT_IDX_W-1:0]  last_beat;
    logic [KEEP_CNT_W-1:0]  last_keep;
    logic [RE_IDX_W-1:0]    re_low;
    logic [RE_IDX_W-1:0]    re_high;
  } record_t;

  function automatic logic [KEEP_CNT_W-1:0] popcount(input logic [KEEP_W-1:0] bits);
    logic [KEEP_CNT_W-1:0] count;
    count = '0;
    for (int i = 0; i < KEEP_W; i++) begin
      count += KEEP_CNT_W'(bits[i]);
    end
    return count;
  endfunction

  function automatic mfh_dl_cnt_ev_t outcome_event(input mfh_rx_outcome_e outcome);
    mfh_dl_cnt_ev_t ev;
    ev          = '0;
    ev.rx_frame = 1'b1;
    unique case (outcome)
      RX_ACCEPT_U:   ev.rx_accept_u = 1'b1;
      RX_ACCEPT_C:   ev.rx_accept_c = 1'b1;
      RX_MALFORMED:  ev.rx_malformed = 1'b1;
      RX_EARLY:      ev.rx_early = 1'b1;
      RX_LATE:       ev.rx_late = 1'b1;
      RX_DUPLICATE:  ev.rx_duplicate = 1'b1;
      RX_OUT_OF_SEQ: ev.rx_out_of_seq = 1'b1;
      RX_UNMATCHED:  ev.rx_unmatched = 1'b1;
      default:       ev.rx_conflict = 1'b1;
    endcase
    return ev;
  endfunction

  // The port takes a beat in every cycle outside reset, including the first
  assign s_axis_tready_o = rst_ni;

  // INPUT REGISTER
  logic                       in_frame_q;
  logic                       in_valid_q;
  logic                       in_sop_q;
  logic                       in_last_q;
  logic        [  BEAT_W-1:0] in_data_q;
  logic        [  KEEP_W-1:0] in_keep_q;
  mfh_dl_ctx_t [DL_SLOTS-1:0] in_ctx_q;
  logic                       in_running_q;
  logic        [   SYM_W-1:0] in_next_open_q;
  logic                       in_next_open_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_frame_q <= 1'b0;
      in_valid_q <= 1'b0;
      in_sop_q   <= 1'b0;
      in_last_q  <= 1'b0;
    end else begin
      if (s_axis_tvalid_i) begin
        in_frame_q <= !s_axis_tlast_i;
      end
      in_valid_q <= s_axis_tvalid_i;
      in_sop_q   <= s_axis_tvalid_i && !in_frame_q;
      in_last_q  <= s_axis_tlast_i;
    end
  end

  // A context is live only while its slot is RECEIVING. The slot state comes
  // from the buffer's registers and is applied here rather than in the
  // section table, so that it reaches the ingress through no other unit.
  mfh_dl_ctx_t [DL_SLOTS-1:0] dl_ctx;

  always_comb begin
    for (int s = 0; s < DL_SLOTS; s++) begin
      dl_ctx[s]       = dl_ctx_i[s];
      dl_ctx[s].valid = dl_ctx_i[s].valid && (slot_state_i[s] == SLOT_RECEIVING);
      dl_ctx[s].open  = dl_ctx_i[s].open && (slot_state_i[s] == SLOT_RECEIVING);
    end
  end

  // Window state is sampled in the cycle of the first beat
  always_ff @(posedge clk_i) begin
    in_data_q            <= s_axis_tdata_i;
    in_keep_q            <= s_axis_tkeep_i;
    in_ctx_q             <= dl_ctx;
    in_running_q         <= running_i;
    in_next_open_q       <= next_open_symbol_i;
    in_next_open_valid_q <= next_open_valid_i;
  end

  // PARSE AND FORMAT CHECK
  mfh_hdr_t                  hdr;
  logic     [KEEP_CNT_W-1:0] keep_count;
  logic                      is_uplane;
  logic                      is_dl_cplane;
  logic                      is_ul_cplane;
  logic     [ U_BYTES_W-1:0] uplane_bytes;
  logic                      format_bad;

  assign hdr = hdr_unpack(in_data_q);
  assign keep_count = popcount(in_keep_q);
  assign is_uplane = hdr.msg == MSG_DL_UPLANE;
  assign is_dl_cplane = hdr.msg == MSG_DL_CPLANE;
  assign is_ul_cplane = hdr.msg == MSG_UL_CPLANE;
  assign uplane_bytes = (U_BYTES_W'(hdr.prb_count) << 5) + (U_BYTES_W'(hdr.prb_count) << 4)
      + U_BYTES_W'(HDR_BYTES - 14);

  always_comb begin
    format_bad = 1'b0;
    if (hdr.ethertype != cfg_active_i.ethertype) format_bad = 1'b1;
    if (!(is_uplane || is_dl_cplane || is_ul_cplane)) format_bad = 1'b1;
    if (hdr.stream >= 8'(LAYERS)) format_bad = 1'b1;
    if (hdr.prb_count == '0) format_bad = 1'b1;
    if (is_uplane && (uplane_bytes > U_BYTES_W'(cfg_active_i.mtu))) format_bad = 1'b1;
    if ((is_dl_cplane || is_ul_cplane) && !(in_last_q && (keep_count >= KEEP_CNT_W'(CTRL_FRAME_MIN))
        && (keep_count <= KEEP_CNT_W'(CTRL_FRAME_MAX)))) begin
      format_bad = 1'b1;
    end
  end

  // WINDOW MATCH
  logic [DL_SLOTS-1:0] window_match;
  logic [         1:0] window_slot;
  logic                window_early;

  always_comb begin
    window_slot = '0;
    for (int s = DL_SLOTS - 1; s >= 0; s--) begin
      window_match[s] = in_ctx_q[s].valid && in_ctx_q[s].open && (in_ctx_q[s].symbol == hdr.symbol);
      if (window_match[s]) window_slot = 2'(s);
    end
  end

  assign window_early = !in_running_q || !in_next_open_valid_q || sym_at_or_after(
      hdr.symbol, in_next_open_q
  );

  // CHECK STAGE REGISTERS
  logic                         check_valid_q;
  logic                         check_format_bad_q;
  logic                         check_in_window_q;
  logic                         check_early_q;
  logic           [        1:0] check_slot_q;
  mfh_sym_cfg_t                 check_cfg_q;
  mfh_seq_class_e               check_class_q;
  logic                         check_uplane_q;
  logic                         check_cplane_q;
  logic                         check_ul_q;
  logic           [LAYER_W-1:0] check_stream_q;
  logic           [  SYM_W-1:0] check_symbol_q;
  logic           [ SECT_W-1:0] check_section_q;
  logic           [       15:0] check_start_q;
  logic           [       15:0] check_count_q;
  logic           [       16:0] check_end_q;
  logic           [  SEQ_W-1:0] check_seq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_valid_q <= 1'b0;
    end else begin
      check_valid_q <= in_valid_q && in_sop_q;
    end
  end

  always_ff @(posedge clk_i) begin
    check_format_bad_q <= format_bad;
    check_in_window_q  <= |window_match;
    check_early_q      <= window_early;
    check_slot_q       <= window_slot;
    check_cfg_q        <= in_ctx_q[window_slot].cfg;
    check_class_q      <= is_uplane ? SEQ_DL_U : (is_dl_cplane ? SEQ_DL_C : SEQ_UL_C);
    check_uplane_q     <= is_uplane;
    check_cplane_q     <= is_dl_cplane || is_ul_cplane;
    check_ul_q         <= is_ul_cplane;
    check_stream_q     <= hdr.stream[LAYER_W-1:0];
    check_symbol_q     <= hdr.symbol;
    check_section_q    <= hdr.section;
    check_start_q      <= hdr.start_prb;
    check_count_q      <= hdr.prb_count;
    check_end_q        <= 17'(hdr.start_prb) + 17'(hdr.prb_count);
    check_seq_q        <= hdr.seq;
  end

  // RANGE CHECK
  logic range_bad;

  assign range_bad = (LAYER_CNT_W'(check_stream_q) >= check_cfg_q.layers)
      || (check_end_q > 17'(check_cfg_q.prbs));

  // SEQUENCE STATE
  // Read, compare and write back in one cycle, so that the next frame of the
  // same stream, one cycle behind, already sees this frame's update.
  logic [SEQ_ENTRIES-1:0][SEQ_W-1:0] seq_expected_q;
  logic [SEQ_ENTRIES-1:0]            seq_seen_q;
  logic [  SEQ_IDX_W-1:0]            seq_index;
  logic [      SEQ_W-1:0]            seq_distance;
  logic                              seq_duplicate;
  logic                              seq_out_of_order;
  logic                              seq_update;

  assign seq_index = {check_class_q, check_stream_q};
  assign seq_distance = seq_expected_q[seq_index] - check_seq_q;
  assign seq_duplicate    = seq_seen_q[seq_index] && (seq_distance != '0)
      && (seq_distance <= SEQ_W'(SEQ_DUP_SPAN));
  assign seq_out_of_order = seq_seen_q[seq_index] && (seq_distance > SEQ_W'(SEQ_DUP_SPAN));
  assign seq_update = check_valid_q && !check_format_bad_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_expected_q <= '0;
      seq_seen_q     <= '0;
    end else if (seq_update) begin
      seq_seen_q[seq_index] <= 1'b1;
      if (!seq_duplicate) begin
        seq_expected_q[seq_index] <= check_seq_q + 1'b1;
      end
    end
  end

  // DECISION BEFORE THE TABLE
  mfh_rx_outcome_e check_outcome;
  logic            table_request;

  always_comb begin
    table_request = 1'b0;
    if (check_format_bad_q) check_outcome = RX_MALFORMED;
    else if (!check_in_window_q) check_outcome = check_early_q ? RX_EARLY : RX_LATE;
    else if (range_bad) check_outcome = RX_MALFORMED;
    else if (seq_duplicate) check_outcome = RX_DUPLICATE;
    else if (seq_out_of_order) check_outcome = RX_OUT_OF_SEQ;
    else begin
      check_outcome = check_cplane_q ? RX_ACCEPT_C : RX_ACCEPT_U;
      table_request = 1'b1;
    end
  end

  // ROW-WRITE GEOMETRY
  logic    [   PRB_W-1:0] start_prb;
  logic    [   PRB_W-1:0] prb_count;
  logic    [RE_IDX_W-1:0] re_low;
  logic    [RE_IDX_W-1:0] re_count;
  logic    [   LEN_W-1:0] frame_len_m1;
  record_t                record;

  assign start_prb    = check_start_q[PRB_W-1:0];
  assign prb_count    = check_count_q[PRB_W-1:0];
  assign re_low       = (RE_IDX_W'(start_prb) << 3) + (RE_IDX_W'(start_prb) << 2);
  assign re_count     = (RE_IDX_W'(prb_count) << 3) + (RE_IDX_W'(prb_count) << 2);
  assign frame_len_m1 = (LEN_W'(re_count) << 2) + LEN_W'(HDR_BYTES - 1);

  always_comb begin
    record.valid         = check_valid_q;
    record.table_pending = table_request;
    record.outcome       = check_outcome;
    record.uplane        = check_uplane_q && !check_format_bad_q;
    record.slot          = check_slot_q;
    record.layer         = check_stream_q;
    record.symbol        = check_symbol_q;
    record.k_first       = $signed(KS_W'(re_low)) - $signed(KS_W'(HDR_LANES));
    record.remaining     = $signed(KS_W'(re_count)) + $signed(KS_W'(HDR_LANES));
    record.last_beat     = BEAT_IDX_W'(frame_len_m1 >> 6);
    record.last_keep     = KEEP_CNT_W'(frame_len_m1[5:0]) + 1'b1;
    record.re_low        = re_low;
    record.re_high       = re_low + re_count;
  end

  // SECTION TABLE REQUEST
  mfh_st_req_t st_req_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      st_req_q <= '0;
    end else begin
      st_req_q.valid     <= check_valid_q && table_request;
      st_req_q.cplane    <= check_cplane_q;
      st_req_q.ul        <= check_ul_q;
      st_req_q.slot      <= check_slot_q;
      st_req_q.symbol    <= check_symbol_q;
      st_req_q.stream    <= check_stream_q;
      st_req_q.section   <= check_section_q;
      st_req_q.start_prb <= start_prb;
      st_req_q.prb_count <= prb_count;
    end
  end

  assign st_req_o = st_req_q;

  // PAYLOAD DELAY LINE
  // The first beat reaches the write stage together with the table answer.
  typedef struct packed {
    logic valid;
    logic sop;
    logic last;
  } beat_flags_t;

  typedef struct packed {
    logic [KEEP_CNT_W-1:0] keep_count;
    logic [BEAT_W-1:0]     data;
  } beat_data_t;

  beat_flags_t [    DELAY-1:0] beat_flags_q;
  beat_data_t  [    DELAY-1:0] beat_data_q;
  record_t     [REC_DELAY-1:0] record_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_flags_q <= '0;
      record_q     <= '0;
    end else begin
      beat_flags_q <= {beat_flags_q[DELAY-2:0], in_valid_q, in_sop_q, in_last_q};
      record_q     <= {record_q[REC_DELAY-2:0], record};
    end
  end

  always_ff @(posedge clk_i) begin
    beat_data_q <= {beat_data_q[DELAY-2:0], keep_count, in_data_q};
  end

  // WRITE STAGE
  // State of the frame in flight, taken from the record at its first beat
  typedef struct packed {
    logic                   uplane;
    mfh_rx_outcome_e        outcome;
    logic [1:0]             slot;
    logic [SYM_W-1:0]       symbol;
    logic                   cut;
    logic [TAG_W-1:0]       tag;
    logic [LAYER_W-1:0]     layer;
    logic signed [KS_W-1:0] k;
    logic signed [KS_W-1:0] remaining;
    logic [BEAT_IDX_W-1:0]  beat;
    logic [BEAT_IDX_W-1:0]  last_beat;
    logic [KEEP_CNT_W-1:0]  last_keep;
    logic [RE_IDX_W-1:0]    re_low;
    logic [RE_IDX_W-1:0]    re_high;
  } frame_t;

  beat_flags_t                 beat;
  beat_data_t                  beat_data;
  record_t                     head;
  mfh_rx_outcome_e             decision;
  frame_t                      frame_q;
  frame_t                      cur;
  logic                        frame_open_q;  // last beat not yet through the write stage
  logic            [LANES-1:0] lanes;
  logic                        length_ok;
  logic                        due;
  logic                        cut;
  logic                        write;
  logic                        emit;
  mfh_rx_outcome_e             emit_outcome;

  assign beat      = beat_flags_q[DELAY-1];
  assign beat_data = beat_data_q[DELAY-1];
  assign head      = record_q[REC_DELAY-1];
  assign decision  = head.table_pending ? st_rsp_i.outcome : head.outcome;

  // The first beat takes its frame's fields from the record, later beats from
  // the frame registers.
  always_comb begin
    cur = frame_q;
    if (beat.sop) begin
      cur.uplane    = head.uplane;
      cur.outcome   = decision;
      cur.slot      = head.slot;
      cur.symbol    = head.symbol;
      cur.cut       = 1'b0;
      cur.tag       = frame_q.tag + 1'b1;
      cur.layer     = head.layer;
      cur.k         = head.k_first;
      cur.remaining = head.remaining;
      cur.beat      = '0;
      cur.last_beat = head.last_beat;
      cur.last_keep = head.last_keep;
      cur.re_low    = head.re_low;
      cur.re_high   = head.re_high;
    end
  end

  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      lanes[i] = (cur.remaining > $signed(KS_W'(i))) && (!beat.sop || FIRST_BEAT_LANES[i]);
    end
  end

  // A frame whose length turns out wrong keeps the rows it wrote before its
  // last beat. The last beat itself is not written. A length that fills its
  // last data beat may also end on one more beat with no bytes.
  assign length_ok = ((cur.beat == cur.last_beat) && (beat_data.keep_count == cur.last_keep))
      || ((cur.beat == cur.last_beat + 1'b1) && (beat_data.keep_count == '0)
      && (cur.last_keep == KEEP_CNT_W'(KEEP_W)));
  assign due = beat.valid && cur.uplane && (cur.outcome == RX_ACCEPT_U) && (|lanes)
      && !(beat.last && !length_ok);

  // CONTEXT WATCH
  // A packet whose context is freed, in a beat cycle or while the MAC holds
  // tvalid low, is cut for good. Its slot may already belong to a later
  // symbol when the tail arrives, and the buffer alone cannot tell.
  function automatic logic context_live(input mfh_dl_ctx_t [DL_SLOTS-1:0] ctx,
                                        input logic [1:0] slot, input logic [SYM_W-1:0] symbol);
    logic live;
    live = 1'b0;
    for (int s = 0; s < DL_SLOTS; s++) begin
      if (slot == 2'(s)) live = ctx[s].valid && (ctx[s].symbol == symbol);
    end
    return live;
  endfunction

  assign cut   = cur.cut || !context_live(dl_ctx, cur.slot, cur.symbol);
  assign write = due && !cut;

  // Cut while REs of its range are still to come, in a beat or in a stall
  logic frame_live;
  logic frame_waiting;
  logic cut_count;

  assign frame_live = context_live(dl_ctx, frame_q.slot, frame_q.symbol);
  assign frame_waiting = frame_open_q && frame_q.uplane && (frame_q.outcome == RX_ACCEPT_U)
      && (frame_q.remaining > 0);
  assign cut_count = beat.valid ? (due && cut && !cur.cut)
      : (frame_waiting && !frame_q.cut && !frame_live);

  always_comb begin
    emit         = 1'b0;
    emit_outcome = cur.outcome;
    if (beat.valid && beat.sop && !head.uplane) begin
      emit = 1'b1;
    end
    if (beat.valid && beat.last && cur.uplane) begin
      emit         = 1'b1;
      emit_outcome = length_ok ? cur.outcome : RX_MALFORMED;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_q         <= '0;
      frame_q.outcome <= RX_MALFORMED;
      frame_open_q    <= 1'b0;
    end else if (beat.valid) begin
      frame_q           <= cur;
      frame_q.cut       <= cut;
      frame_q.k         <= cur.k + BEAT_RES;
      // Held once it runs out, so a long frame cannot wrap it
      frame_q.remaining <= (cur.remaining > 0) ? cur.remaining - BEAT_RES : cur.remaining;
      frame_q.beat      <= (&cur.beat) ? cur.beat : cur.beat + 1'b1;
      frame_open_q      <= !beat.last;
    end else begin
      frame_q.cut <= frame_q.cut || !frame_live;
    end
  end

  // ROW WRITE OUTPUT
  logic                       wr_valid_q;
  logic        [   TAG_W-1:0] wr_tag_q;
  logic        [         1:0] wr_slot_q;
  logic        [ LAYER_W-1:0] wr_layer_q;
  logic signed [    KS_W-1:0] wr_k_q;
  logic        [   LANES-1:0] wr_lane_en_q;
  logic        [  BEAT_W-1:0] wr_data_q;
  logic        [RE_IDX_W-1:0] wr_re_low_q;
  logic        [RE_IDX_W-1:0] wr_re_high_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_valid_q   <= 1'b0;
      wr_lane_en_q <= '0;
    end else begin
      wr_valid_q   <= write;
      wr_lane_en_q <= write ? lanes : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    wr_slot_q    <= cur.slot;
    wr_tag_q     <= cur.tag;
    wr_layer_q   <= cur.layer;
    wr_k_q       <= cur.k;
    wr_data_q    <= beat_data.data;
    wr_re_low_q  <= cur.re_low;
    wr_re_high_q <= cur.re_high;
  end

  assign wr_valid_o   = wr_valid_q;
  assign wr_slot_o    = wr_slot_q;
  assign wr_layer_o   = wr_layer_q;
  assign wr_k_o       = wr_k_q;
  assign wr_lane_en_o = wr_lane_en_q;
  assign wr_data_o    = wr_data_q;

  // UNDERRUN
  // A packet is counted once. One cut with REs still to come is counted in
  // the cycle of the cut. One whose last writes were already on their way is
  // counted when the buffer discards the first of them, CTB_WR_LAT cycles
  // after the write. Tags tell the packets in that window apart.
  logic [CTB_WR_LAT-1:0]            sent_write_q;
  logic [CTB_WR_LAT-1:0][TAG_W-1:0] sent_tag_q;
  logic [      TAGS-1:0]            counted_q;
  logic [     TAG_W-1:0]            cut_tag;
  logic [     TAG_W-1:0]            lost_tag;
  logic                             lost_count;
  logic [           1:0]            underrun;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_write_q <= '0;
    end else begin
      sent_write_q <= {sent_write_q[CTB_WR_LAT-2:0], wr_valid_q};
    end
  end

  always_ff @(posedge clk_i) begin
    sent_tag_q <= {sent_tag_q[CTB_WR_LAT-2:0], wr_tag_q};
  end

  assign cut_tag = beat.valid ? cur.tag : frame_q.tag;
  assign lost_tag = sent_tag_q[CTB_WR_LAT-1];
  assign lost_count = wr_discard_i && !counted_q[lost_tag] && !(cut_count && (cut_tag == lost_tag));
  assign underrun = 2'(cut_count) + 2'(lost_count);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      counted_q <= '0;
    end else begin
      for (int tag = 0; tag < TAGS; tag++) begin
        if ((cut_count && cut_tag == TAG_W'(tag)) || (lost_count && lost_tag == TAG_W'(tag))) begin
          counted_q[tag] <= 1'b1;
        end else if (beat.valid && beat.sop && (cur.tag == TAG_W'(tag))) begin
          counted_q[tag] <= 1'b0;
        end
      end
    end
  end

  // COUNTER EVENTS
  mfh_dl_cnt_ev_t cnt_ev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cnt_ev_q <= '0;
    end else begin
      cnt_ev_q             <= emit ? outcome_event(emit_outcome) : '0;
      cnt_ev_q.dl_underrun <= underrun;
    end
  end

  assign cnt_ev_o = cnt_ev_q;

  logic unused_inputs;
  assign unused_inputs = ^{cfg_active_i, cfg_derived_i, hdr.dst_mac, hdr.src_mac, hdr.stream,
                           check_start_q[15:PRB_W], check_count_q[15:PRB_W]};

  // ASSERTIONS
  logic [9:0] frames_open_q;
  logic [LANES-1:0] lanes_in_range;
  logic [8:0] outcome_bits;

  assign outcome_bits = {
    cnt_ev_q.rx_accept_u,
    cnt_ev_q.rx_accept_c,
    cnt_ev_q.rx_malformed,
    cnt_ev_q.rx_early,
    cnt_ev_q.rx_late,
    cnt_ev_q.rx_duplicate,
    cnt_ev_q.rx_out_of_seq,
    cnt_ev_q.rx_unmatched,
    cnt_ev_q.rx_conflict
  };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frames_open_q <= '0;
    end else begin
      frames_open_q <= frames_open_q + 10'(s_axis_tvalid_i && !in_frame_q) - 10'(cnt_ev_q.rx_frame);
    end
  end

  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      lanes_in_range[i] = ($signed({1'b0, wr_re_low_q}) <= wr_k_q + $signed(KS_W'(i))) &&
          (wr_k_q + $signed(KS_W'(i)) < $signed({1'b0, wr_re_high_q}));
    end
  end

  `MFH_ASSERT(TreadyOutsideReset, s_axis_tready_o, clk_i, rst_ni)
  `MFH_ASSERT(OneOutcomePerFrame, $onehot0(outcome_bits) && (cnt_ev_q.rx_frame == |outcome_bits),
              clk_i, rst_ni)
  `MFH_ASSERT(FramesInFlightBounded, frames_open_q <= 10'(2 * (DELAY + 2)), clk_i, rst_ni)
  `MFH_ASSERT(LanesInPacket, !wr_valid_q || ((wr_lane_en_q & ~lanes_in_range) == '0), clk_i, rst_ni)
  `MFH_ASSERT(WriteHasLanes, !wr_valid_q || (wr_lane_en_q != '0), clk_i, rst_ni)
  `MFH_ASSERT(TableLatency, st_rsp_i.valid == $past(st_req_q.valid, TABLE_LATENCY), clk_i, rst_ni)
  `MFH_ASSERT(DiscardFollowsWrite, !wr_discard_i || sent_write_q[CTB_WR_LAT-1], clk_i, rst_ni)
  `MFH_ASSERT(RecordWithFirstBeat, (beat.valid && beat.sop) == head.valid, clk_i, rst_ni)
  `MFH_ASSERT(WindowMatchUnique, !(in_valid_q && in_sop_q) || $onehot0(window_match), clk_i, rst_ni)
  `MFH_ASSERT(TableSlotInRange, !st_req_q.valid || (st_req_q.slot < 2'(DL_SLOTS)), clk_i, rst_ni)

endmodule
