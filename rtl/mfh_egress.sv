// Uplink frame assembly, per-stream sequence numbers and AXI4-Stream transmit.
module mfh_egress
  import mfh_pkg::*;
(
    input logic     clk_i,
    input logic     rst_ni,
    input mfh_cfg_t cfg_active_i,

    // Packets from the scheduler, reported in the cycle after their start
    input  logic                          pkt_valid_i,
    output logic                          pkt_ready_o,  // a start in this cycle is taken
    input  mfh_ul_pkt_t                   pkt_i,
    input  mfh_ul_ctx_t [UL_CONTEXTS-1:0] ctx_i,
    output logic        [UL_CONTEXTS-1:0] busy_o,

    // UL buffer row reads
    output logic                      rd_valid_o,
    input  logic                      rd_ready_i,
    output logic        [        1:0] rd_slot_o,
    output logic        [LAYER_W-1:0] rd_layer_o,
    output logic signed [   KS_W-1:0] rd_k_o,
    input  logic        [ BEAT_W-1:0] rd_data_i,
    input  logic                      rd_data_valid_i,
    output logic                      rd_data_ready_o,
    input  logic                      rd_discard_i,

    // MAC transmit
    output logic [BEAT_W-1:0] m_axis_tdata_o,
    output logic [KEEP_W-1:0] m_axis_tkeep_o,
    output logic              m_axis_tlast_o,
    output logic              m_axis_tuser_o,
    output logic              m_axis_tvalid_o,
    input  logic              m_axis_tready_i,

    // Counter events
    output logic                     packet_o,
    output logic [FRAME_BYTES_W-1:0] bytes_o,
    output logic                     killed_o
);

  `include "mfh_assert.svh"

  // Frames from their reported start until the last beat is assembled. Five
  // keep two-beat frames back to back, because room is judged two cycles
  // before the push.
  localparam int unsigned QUEUE_DEPTH = 5;
  localparam int unsigned QUEUE_PTR_W = $clog2(QUEUE_DEPTH);
  localparam int unsigned QUEUE_CNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam logic [QUEUE_PTR_W-1:0] QUEUE_LAST = QUEUE_PTR_W'(QUEUE_DEPTH - 1);

  // The UL buffer grants a read while fewer than six are held or in flight.
  // The count is mirrored here so that a packet is accepted only when its
  // first read is sure of a credit in the next cycle.
  localparam int unsigned RD_CREDITS = 6;
  localparam int unsigned RD_CNT_W = $clog2(RD_CREDITS + 1);

  // Output register plus two skid entries. The read side loads a beat only
  // while fewer than three are held.
  localparam int unsigned OUT_DEPTH = 3;
  localparam int unsigned OUT_CNT_W = $clog2(OUT_DEPTH + 1);

  // A killed frame still walks its remaining beats, one per cycle, and each
  // step becomes a zero beat as late as a read's data would arrive. Frames
  // after it then leave with the same timing as after a whole frame.
  localparam int unsigned RD_LAT = 5;  // accepted read to its data at the buffer output
  localparam int unsigned ZERO_STAGES = RD_LAT - 1;  // plus the count register

  // A packet starts only while at most UL_START_LAT beats wait ahead of it,
  // one per cycle until its own first beat.
  localparam int unsigned AHEAD_W = FRAME_BEATS_W + 3;

  // Reads of earlier packets left when a start is taken. The first read of
  // a packet comes two cycles after its start.
  localparam int unsigned READS_BEFORE_FIRST = 2;

  localparam int unsigned TAIL_W = $clog2(KEEP_W);  // bytes of a partial last beat
  localparam int unsigned ROW_STEP = LANES;

  typedef struct packed {
    mfh_hdr_t                 hdr;
    logic [FRAME_BYTES_W-1:0] bytes;
    logic [FRAME_BEATS_W-1:0] beats;
  } frame_t;

  // A frame may read while its context is live and full in its own slot
  logic [UL_CONTEXTS-1:0] ctx_full;
  logic [UL_CONTEXTS-1:0][1:0] ctx_slot;
  logic [UL_CONTEXTS-1:0][SYM_W-1:0] ctx_symbol;

  always_comb begin
    for (int ctx = 0; ctx < UL_CONTEXTS; ctx++) begin
      ctx_full[ctx]   = ctx_i[ctx].valid && ctx_i[ctx].full;
      ctx_slot[ctx]   = ctx_i[ctx].slot;
      ctx_symbol[ctx] = ctx_i[ctx].symbol;
    end
  end

  // Header fields of the set active in the start cycle
  logic [47:0] dst_mac_q;
  logic [47:0] src_mac_q;
  logic [15:0] ethertype_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dst_mac_q   <= '0;
      src_mac_q   <= '0;
      ethertype_q <= '0;
    end else begin
      dst_mac_q   <= cfg_active_i.dst_mac;
      src_mac_q   <= cfg_active_i.src_mac;
      ethertype_q <= cfg_active_i.ethertype;
    end
  end

  // PACKET START
  logic                                       start;
  logic                                       start_live;
  logic        [FRAME_BYTES_W-1:0]            start_bytes;
  logic        [FRAME_BYTES_W-1:0]            start_payload;
  logic        [FRAME_BYTES_W-1:0]            start_bytes_up;
  logic        [FRAME_BEATS_W-1:0]            start_beats;
  logic signed [         KS_W-1:0]            start_k;
  mfh_hdr_t                                   start_hdr;
  logic        [       LAYERS-1:0][SEQ_W-1:0] seq_q;

  assign start = pkt_valid_i;
  assign start_live     = ctx_full[pkt_i.ctx] && (ctx_slot[pkt_i.ctx] == pkt_i.slot)
                        && (ctx_symbol[pkt_i.ctx] == pkt_i.symbol);
  assign start_payload = FRAME_BYTES_W'(pkt_i.prb_count) * FRAME_BYTES_W'(PRB_BYTES);
  assign start_bytes = FRAME_BYTES_W'(HDR_BYTES) + start_payload;
  assign start_bytes_up = start_bytes + FRAME_BYTES_W'(KEEP_W - 1);
  assign start_beats = FRAME_BEATS_W'(start_bytes_up >> TAIL_W);
  assign start_k = KS_W'(pkt_i.start_prb) * KS_W'(RE_PER_PRB) - KS_W'(HDR_LANES);

  always_comb begin
    start_hdr           = '0;
    start_hdr.dst_mac   = dst_mac_q;
    start_hdr.src_mac   = src_mac_q;
    start_hdr.ethertype = ethertype_q;
    start_hdr.msg       = MSG_UL_UPLANE;
    start_hdr.stream    = 8'(pkt_i.stream);
    start_hdr.symbol    = pkt_i.symbol;
    start_hdr.section   = pkt_i.section;
    start_hdr.start_prb = 16'(pkt_i.start_prb);
    start_hdr.prb_count = 16'(pkt_i.prb_count);
    start_hdr.seq       = seq_q[pkt_i.stream];
  end

  // SEQUENCE NUMBERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int stream = 0; stream < LAYERS; stream++) begin
        seq_q[stream] <= '0;
      end
    end else if (start) begin
      seq_q[pkt_i.stream] <= seq_q[pkt_i.stream] + SEQ_W'(1);
    end
  end

  // FRAME QUEUE
  // One entry per frame from its start until its last beat is assembled.
  // The issuer counts the reads of its entry, and done marks that no more
  // will come, either all of them or a kill.
  frame_t [QUEUE_DEPTH-1:0]                    queue_q;
  logic   [QUEUE_DEPTH-1:0][FRAME_BEATS_W-1:0] queue_reads_q;
  logic   [QUEUE_DEPTH-1:0]                    queue_done_q;
  logic   [QUEUE_PTR_W-1:0]                    queue_head_q;
  logic   [QUEUE_PTR_W-1:0]                    queue_tail_q;
  logic   [QUEUE_CNT_W-1:0]                    queue_count_q;
  logic   [QUEUE_CNT_W-1:0]                    queue_count_d;
  logic                                        queue_pop;

  // READ ISSUER
  // A reported start loads the issuer when it is free. When backpressure has
  // stalled the reads of the packet before, it waits in one spare register.
  // The slot is checked against the contexts every cycle, and a kill stops
  // the reads from the next cycle. The buffer drops a read that reaches a
  // released slot, and its data then comes back as zero.
  typedef struct packed {
    logic                     dead;
    logic [UL_CTX_W-1:0]      ctx;
    logic [1:0]               slot;
    logic [SYM_W-1:0]         symbol;
    logic [LAYER_W-1:0]       layer;
    logic signed [KS_W-1:0]   k;
    logic [FRAME_BEATS_W-1:0] left;
    logic [QUEUE_PTR_W-1:0]   entry;
  } issue_t;

  issue_t                     issue_q;
  issue_t                     wait_q;
  issue_t                     start_issue;
  logic                       issue_active_q;
  logic                       wait_valid_q;
  logic                       issue_live;
  logic                       issue_kill;
  logic                       wait_live;
  logic                       wait_kill;
  logic                       issue_step;
  logic                       issue_last;
  logic                       issue_free;
  logic                       load_wait;
  logic                       load_start;
  logic                       start_waits;
  logic                       zero_step;
  logic                       rd_accept;
  logic                       rd_pop;
  logic   [     RD_CNT_W-1:0] rd_outstanding_q;
  logic   [     RD_CNT_W-1:0] rd_outstanding_d;
  logic                       rd_credit_q;
  logic                       wait_valid_d;
  logic                       issue_active_d;
  logic   [FRAME_BEATS_W-1:0] issue_left_d;

  always_comb begin
    start_issue        = '0;
    start_issue.dead   = !start_live;
    start_issue.ctx    = pkt_i.ctx;
    start_issue.slot   = pkt_i.slot;
    start_issue.symbol = pkt_i.symbol;
    start_issue.layer  = pkt_i.stream;
    start_issue.k      = start_k;
    start_issue.left   = start_beats;
    start_issue.entry  = queue_tail_q;
  end

  assign issue_live = ctx_full[issue_q.ctx] && (ctx_slot[issue_q.ctx] == issue_q.slot)
                    && (ctx_symbol[issue_q.ctx] == issue_q.symbol);
  assign issue_kill = issue_active_q && !issue_q.dead && !issue_live;
  assign wait_live = ctx_full[wait_q.ctx] && (ctx_slot[wait_q.ctx] == wait_q.slot)
                   && (ctx_symbol[wait_q.ctx] == wait_q.symbol);
  assign wait_kill = wait_valid_q && !wait_q.dead && !wait_live;
  assign rd_valid_o = issue_active_q && !issue_q.dead;
  assign rd_slot_o = issue_q.slot;
  assign rd_layer_o = issue_q.layer;
  assign rd_k_o = issue_q.k;
  assign rd_accept = rd_valid_o && rd_ready_i;
  assign zero_step = issue_active_q && issue_q.dead;
  assign issue_step = rd_accept || zero_step;
  assign issue_last = issue_step && (issue_q.left == FRAME_BEATS_W'(1));
  assign issue_free = !issue_active_q || issue_last;

  assign load_wait = wait_valid_q && issue_free;
  assign load_start = start && issue_free && !wait_valid_q;
  assign start_waits = start && !load_start;

  assign rd_outstanding_d = rd_outstanding_q + RD_CNT_W'(rd_accept) - RD_CNT_W'(rd_pop);

  always_comb begin
    wait_valid_d   = (wait_valid_q && !load_wait) || start_waits;
    issue_active_d = load_wait || load_start || (issue_active_q && !issue_last);
    if (load_wait) issue_left_d = wait_q.left;
    else if (load_start) issue_left_d = start_beats;
    else if (issue_active_q) issue_left_d = issue_q.left - FRAME_BEATS_W'(issue_step);
    else issue_left_d = '0;
    if (!issue_active_d) issue_left_d = '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_active_q   <= 1'b0;
      issue_q          <= '0;
      wait_valid_q     <= 1'b0;
      wait_q           <= '0;
      rd_outstanding_q <= '0;
      rd_credit_q      <= 1'b0;
    end else begin
      rd_outstanding_q <= rd_outstanding_d;
      rd_credit_q      <= (rd_outstanding_d < RD_CNT_W'(RD_CREDITS));
      issue_active_q   <= issue_active_d;
      wait_valid_q     <= wait_valid_d;

      if (start_waits) begin
        wait_q <= start_issue;
      end else if (wait_kill) begin
        wait_q.dead <= 1'b1;
      end

      if (load_wait) begin
        issue_q <= wait_q;
      end else if (load_start) begin
        issue_q <= start_issue;
      end else begin
        if (issue_kill) begin
          issue_q.dead <= 1'b1;
        end
        if (issue_step) begin
          issue_q.k    <= issue_q.k + KS_W'(ROW_STEP);
          issue_q.left <= issue_q.left - FRAME_BEATS_W'(1);
        end
      end
    end
  end

  // Frame fields
  always_ff @(posedge clk_i) begin
    if (start) begin
      queue_q[queue_tail_q] <= '{hdr: start_hdr, bytes: start_bytes, beats: start_beats};
    end
  end

  // Queue pointers, read counts and done flags
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int entry = 0; entry < QUEUE_DEPTH; entry++) begin
        queue_reads_q[entry] <= '0;
      end
      queue_done_q  <= '0;
      queue_head_q  <= '0;
      queue_tail_q  <= '0;
      queue_count_q <= '0;
    end else begin
      if (rd_accept) begin
        queue_reads_q[issue_q.entry] <= queue_reads_q[issue_q.entry] + FRAME_BEATS_W'(1);
      end
      if ((rd_accept && issue_last) || issue_kill) begin
        queue_done_q[issue_q.entry] <= 1'b1;
      end
      if (wait_kill) begin
        queue_done_q[wait_q.entry] <= 1'b1;
      end
      if (start) begin
        queue_reads_q[queue_tail_q] <= '0;
        queue_done_q[queue_tail_q] <= !start_live;
        queue_tail_q <= (queue_tail_q == QUEUE_LAST) ? '0 : queue_tail_q + QUEUE_PTR_W'(1);
      end
      if (queue_pop) begin
        queue_head_q <= (queue_head_q == QUEUE_LAST) ? '0 : queue_head_q + QUEUE_PTR_W'(1);
      end
      queue_count_q <= queue_count_d;
    end
  end

  // BUSY
  // A context stays busy until its last read has passed the bank stage, two
  // cycles after the read is accepted. The scheduler holds the bit up to the
  // cycle a start is reported.
  logic                rd_stage1_q;
  logic                rd_stage2_q;
  logic [UL_CTX_W-1:0] rd_stage1_ctx_q;
  logic [UL_CTX_W-1:0] rd_stage2_ctx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_stage1_q     <= 1'b0;
      rd_stage2_q     <= 1'b0;
      rd_stage1_ctx_q <= '0;
      rd_stage2_ctx_q <= '0;
    end else begin
      rd_stage1_q     <= rd_accept;
      rd_stage2_q     <= rd_stage1_q;
      rd_stage1_ctx_q <= issue_q.ctx;
      rd_stage2_ctx_q <= rd_stage1_ctx_q;
    end
  end

  always_comb begin
    for (int ctx = 0; ctx < UL_CONTEXTS; ctx++) begin
      busy_o[ctx] = (wait_valid_q && !wait_q.dead && (wait_q.ctx == UL_CTX_W'(ctx)))
                  || (issue_active_q && !issue_q.dead && (issue_q.ctx == UL_CTX_W'(ctx)))
                  || (rd_stage1_q && (rd_stage1_ctx_q == UL_CTX_W'(ctx)))
                  || (rd_stage2_q && (rd_stage2_ctx_q == UL_CTX_W'(ctx)));
    end
  end

  // BEAT ASSEMBLY
  // Beats of the head frame are taken in order. A beat whose read was issued
  // waits for its data, and a beat left without a read by a kill is zero.
  // Each beat goes straight into the output entries.
  frame_t                     head;
  logic   [FRAME_BEATS_W-1:0] head_reads;
  logic                       head_valid;
  logic                       head_done;
  logic   [FRAME_BEATS_W-1:0] beat_q;
  logic                       beat_first;
  logic                       beat_last;
  logic                       beat_read;
  logic                       beat_zero;
  logic                       beat_fire;
  logic                       beat_user;
  logic                       frame_discard_q;
  logic   [       TAIL_W-1:0] tail_bytes;
  logic   [       KEEP_W-1:0] tail_keep;
  logic   [        LANES-1:0] lane_en;
  logic   [       BEAT_W-1:0] beat_data;
  logic   [       KEEP_W-1:0] beat_keep;
  logic                       room;
  logic   [  ZERO_STAGES-1:0] zero_pipe_q;
  logic   [FRAME_BEATS_W-1:0] zero_ready_q;  // zero beats due, not yet assembled
  logic   [      AHEAD_W-1:0] ahead_q;  // beats of reported starts not yet taken
  logic   [      AHEAD_W-1:0] ahead_d;
  logic   [    OUT_CNT_W-1:0] out_count_q;
  logic   [    OUT_CNT_W-1:0] out_count_d;
  logic                       out_take;

  assign head = queue_q[queue_head_q];
  assign head_reads = queue_reads_q[queue_head_q];
  assign head_done = queue_done_q[queue_head_q];
  assign head_valid = (queue_count_q != '0);
  assign beat_first = (beat_q == '0);
  assign beat_last = (beat_q == head.beats - FRAME_BEATS_W'(1));
  assign beat_read = head_valid && (beat_q < head_reads);
  assign beat_zero = head_valid && head_done && !(beat_q < head_reads) && (zero_ready_q != '0);
  assign room = (out_count_q < OUT_CNT_W'(OUT_DEPTH));

  assign rd_data_ready_o = room && beat_read;
  assign rd_pop = rd_data_valid_i && rd_data_ready_o;
  assign beat_fire = room && (beat_read ? rd_data_valid_i : beat_zero);
  assign queue_pop = beat_fire && beat_last;

  // A frame with fewer reads than beats was killed. One that read a slot
  // already released is marked in the same way, because its data is gone.
  assign beat_user = (head_reads != head.beats) || frame_discard_q || (beat_read && rd_discard_i);

  assign tail_bytes = head.bytes[TAIL_W-1:0];

  always_comb begin
    for (int byte_index = 0; byte_index < KEEP_W; byte_index++) begin
      tail_keep[byte_index] = (tail_bytes == '0) || (TAIL_W'(byte_index) < tail_bytes);
    end
    for (int lane = 0; lane < LANES; lane++) begin
      lane_en[lane] = beat_read && !(beat_first && (lane < HDR_LANES))
                    && !(beat_last && (tail_bytes != '0) && (TAIL_W'(4 * lane) >= tail_bytes));
    end
    beat_data = beat_first ? hdr_pack(head.hdr) : '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (lane_en[lane]) begin
        beat_data[RE_W*lane+:RE_W] = rd_data_i[RE_W*lane+:RE_W];
      end
    end
    beat_keep = beat_last ? tail_keep : '1;
  end

  assign queue_count_d = queue_count_q + QUEUE_CNT_W'(start) - QUEUE_CNT_W'(queue_pop);
  assign ahead_d = ahead_q + (start ? AHEAD_W'(start_beats) : '0) - AHEAD_W'(out_take);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q          <= '0;
      frame_discard_q <= 1'b0;
      zero_pipe_q     <= '0;
      zero_ready_q    <= '0;
      ahead_q         <= '0;
    end else begin
      zero_pipe_q <= {zero_pipe_q[ZERO_STAGES-2:0], zero_step};
      zero_ready_q <= zero_ready_q + FRAME_BEATS_W'(zero_pipe_q[ZERO_STAGES-1])
                    - FRAME_BEATS_W'(beat_fire && !beat_read);
      ahead_q <= ahead_d;
      if (beat_fire) begin
        beat_q          <= beat_last ? '0 : beat_q + FRAME_BEATS_W'(1);
        frame_discard_q <= !beat_last && (frame_discard_q || (beat_read && rd_discard_i));
      end
    end
  end

  // START READINESS
  // Set for the next cycle when a start there would find room for its frame
  // and a free spare register, the reads before it ending by its first read,
  // and at most UL_START_LAT beats ahead of it. A read credit and a free
  // output entry in that cycle keep the reads flowing while tready stays
  // high, so that the first beat leaves on time. A start reported in this
  // cycle is counted. The scheduler never starts in the cycle after a start.
  logic pkt_ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pkt_ready_q <= 1'b0;
    end else begin
      pkt_ready_q <= (queue_count_d != QUEUE_CNT_W'(QUEUE_DEPTH)) && !wait_valid_d
                   && (issue_left_d <= FRAME_BEATS_W'(READS_BEFORE_FIRST))
                   && (ahead_d <= AHEAD_W'(UL_START_LAT))
                   && (rd_outstanding_d < RD_CNT_W'(RD_CREDITS))
                   && (out_count_d < OUT_CNT_W'(OUT_DEPTH));
    end
  end

  assign pkt_ready_o = pkt_ready_q;

  // OUTPUT REGISTER AND SKID
  // Entry 0 drives the port, and the entries shift down when it is taken.
  logic [OUT_DEPTH-1:0][       BEAT_W-1:0] out_data_q;
  logic [OUT_DEPTH-1:0][       KEEP_W-1:0] out_keep_q;
  logic [OUT_DEPTH-1:0]                    out_last_q;
  logic [OUT_DEPTH-1:0]                    out_user_q;
  logic [OUT_DEPTH-1:0][FRAME_BYTES_W-1:0] out_bytes_q;
  logic [OUT_CNT_W-1:0]                    out_fill;

  assign m_axis_tvalid_o = (out_count_q != '0);
  assign m_axis_tdata_o  = out_data_q[0];
  assign m_axis_tkeep_o  = out_keep_q[0];
  assign m_axis_tlast_o  = out_last_q[0];
  assign m_axis_tuser_o  = out_user_q[0];
  assign out_take        = m_axis_tvalid_o && m_axis_tready_i;
  assign out_fill        = out_count_q - OUT_CNT_W'(out_take);
  assign out_count_d     = out_fill + OUT_CNT_W'(beat_fire);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_count_q <= '0;
      out_last_q  <= '0;
      out_user_q  <= '0;
      for (int entry = 0; entry < OUT_DEPTH; entry++) begin
        out_keep_q[entry]  <= '0;
        out_bytes_q[entry] <= '0;
      end
    end else begin
      out_count_q <= out_count_d;
      for (int entry = 0; entry < OUT_DEPTH; entry++) begin
        if (beat_fire && (out_fill == OUT_CNT_W'(entry))) begin
          out_keep_q[entry]  <= beat_keep;
          out_last_q[entry]  <= beat_last;
          out_user_q[entry]  <= beat_last && beat_user;
          out_bytes_q[entry] <= head.bytes;
        end else if (out_take && (entry < OUT_DEPTH - 1)) begin
          out_keep_q[entry]  <= out_keep_q[entry+1];
          out_last_q[entry]  <= out_last_q[entry+1];
          out_user_q[entry]  <= out_user_q[entry+1];
          out_bytes_q[entry] <= out_bytes_q[entry+1];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int entry = 0; entry < OUT_DEPTH; entry++) begin
      if (beat_fire && (out_fill == OUT_CNT_W'(entry))) begin
        out_data_q[entry] <= beat_data;
      end else if (out_take && (entry < OUT_DEPTH - 1)) begin
        out_data_q[entry] <= out_data_q[entry+1];
      end
    end
  end

  // The context's start time and snapshot and most of the active set are
  // read by other units.
  logic unused_inputs;
  assign unused_inputs = ^{cfg_active_i, ctx_i};

  // COUNTER EVENTS
  assign packet_o = out_take && m_axis_tlast_o && !m_axis_tuser_o;
  assign bytes_o = packet_o ? out_bytes_q[0] : '0;
  assign killed_o = out_take && m_axis_tlast_o && m_axis_tuser_o;

`ifndef SYNTHESIS
  // CHECKER STATE
  // Port observer: the next beat taken starts a frame, and the sequence
  // number each stream's next frame must carry.
  logic              out_first_q;
  logic [ SEQ_W-1:0] out_expect_q     [LAYERS];
  logic [       7:0] out_stream;
  logic [ SEQ_W-1:0] out_seq;
  logic              out_stall_q;
  logic [BEAT_W-1:0] out_data_held_q;
  logic [KEEP_W+1:0] out_ctrl_held_q;
  logic              issue_killed_q;
  logic              seq_in_flight_ok;

  logic              out_held;
  logic              out_seq_next;
  logic              keep_contiguous;

  assign out_stream = m_axis_tdata_o[8*HDR_OFS_STREAM+:8];
  assign out_seq    = {m_axis_tdata_o[8*HDR_OFS_SEQ+:8], m_axis_tdata_o[8*(HDR_OFS_SEQ+1)+:8]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_first_q    <= 1'b1;
      out_stall_q    <= 1'b0;
      issue_killed_q <= 1'b0;
      for (int stream = 0; stream < LAYERS; stream++) begin
        out_expect_q[stream] <= '0;
      end
    end else begin
      out_stall_q <= m_axis_tvalid_o && !m_axis_tready_i;
      if (out_take) begin
        out_first_q <= m_axis_tlast_o;
        if (out_first_q) begin
          out_expect_q[out_stream[LAYER_W-1:0]] <= out_seq + SEQ_W'(1);
        end
      end
      if (load_wait) begin
        issue_killed_q <= wait_q.dead;
      end else if (load_start) begin
        issue_killed_q <= !start_live;
      end else if (issue_kill) begin
        issue_killed_q <= 1'b1;
      end
    end
  end

  assign out_held = (m_axis_tdata_o == out_data_held_q)
                  && ({m_axis_tkeep_o, m_axis_tlast_o, m_axis_tuser_o} == out_ctrl_held_q);
  assign out_seq_next = (out_stream[7:LAYER_W] == '0)
                      && (out_seq == out_expect_q[out_stream[LAYER_W-1:0]]);
  assign keep_contiguous = m_axis_tkeep_o[0]
                         && ((m_axis_tkeep_o & (m_axis_tkeep_o + KEEP_W'(1))) == '0);

  always_ff @(posedge clk_i) begin
    out_data_held_q <= m_axis_tdata_o;
    out_ctrl_held_q <= {m_axis_tkeep_o, m_axis_tlast_o, m_axis_tuser_o};
  end

  // Every header between the reported start and the port, in order,
  // carries the next number of its stream, and the last one is seq_q - 1.
  // The slot ahead of the head frame ends a frame exactly when the head
  // frame is at its first beat.
  always_comb begin
    logic                   frame_edge;
    logic [      SEQ_W-1:0] expect_seq;
    logic [            7:0] stream_byte;
    logic [      SEQ_W-1:0] seq_field;
    logic [QUEUE_PTR_W-1:0] entry;

    frame_edge = 1'b0;
    expect_seq = '0;
    stream_byte = '0;
    seq_field = '0;
    entry = '0;
    seq_in_flight_ok = (queue_count_q <= QUEUE_CNT_W'(QUEUE_DEPTH));
    seq_in_flight_ok &= (32'(queue_tail_q) == (32'(queue_head_q) + 32'(queue_count_q)) % QUEUE_DEPTH);
    seq_in_flight_ok &= (queue_count_q != '0) ? (beat_q < head.beats) : beat_first;

    frame_edge = out_first_q;
    for (int index = 0; index < OUT_DEPTH; index++) begin
      if (OUT_CNT_W'(index) < out_count_q) begin
        frame_edge = out_last_q[index];
      end
    end
    seq_in_flight_ok &= (frame_edge == beat_first);

    for (int stream = 0; stream < LAYERS; stream++) begin
      expect_seq = out_expect_q[stream];
      frame_edge = out_first_q;
      for (int index = 0; index < OUT_DEPTH; index++) begin
        if (OUT_CNT_W'(index) < out_count_q) begin
          stream_byte = out_data_q[index][8*HDR_OFS_STREAM+:8];
          seq_field = {
            out_data_q[index][8*HDR_OFS_SEQ+:8], out_data_q[index][8*(HDR_OFS_SEQ+1)+:8]
          };
          if (frame_edge) begin
            seq_in_flight_ok &= (stream_byte[7:LAYER_W] == '0);
            if (stream_byte == 8'(stream)) begin
              seq_in_flight_ok &= (seq_field == expect_seq);
              expect_seq = expect_seq + SEQ_W'(1);
            end
          end
          frame_edge = out_last_q[index];
        end
      end
      for (int index = 0; index < QUEUE_DEPTH; index++) begin
        entry = QUEUE_PTR_W'((32'(queue_head_q) + 32'(index)) % QUEUE_DEPTH);
        if (QUEUE_CNT_W'(index) < queue_count_q) begin
          seq_in_flight_ok &= (queue_q[entry].beats != '0);
          seq_in_flight_ok &= (queue_q[entry].hdr.stream[7:LAYER_W] == '0);
          if ((index != 0 || beat_first) && (queue_q[entry].hdr.stream == 8'(stream))) begin
            seq_in_flight_ok &= (queue_q[entry].hdr.seq == expect_seq);
            expect_seq = expect_seq + SEQ_W'(1);
          end
        end
      end
      seq_in_flight_ok &= (seq_q[stream] == expect_seq);
    end
  end
`endif

  // ASSERTIONS
  // AXI4-Stream: a beat is held with its data until taken
  `MFH_ASSERT(AxisHold, !out_stall_q || (m_axis_tvalid_o && out_held), clk_i, rst_ni)
  `MFH_ASSERT(KeepContiguous, !m_axis_tvalid_o || keep_contiguous, clk_i, rst_ni)
  `MFH_ASSERT(KeepFullBeforeLast, !m_axis_tvalid_o || m_axis_tlast_o || (&m_axis_tkeep_o), clk_i,
              rst_ni)

  // Sequence: each stream's next frame carries the last one's number plus one
  `MFH_ASSERT(SeqRisesByOne, !(out_take && out_first_q) || out_seq_next, clk_i, rst_ni)
  `MFH_ASSERT(SeqInFlight, seq_in_flight_ok, clk_i, rst_ni)

  // Reads: none for a frame once a kill has been seen. The read of the
  // cycle in which it is seen is dropped by the buffer.
  `MFH_ASSERT(NoReadAfterKill, !rd_valid_o || !issue_killed_q, clk_i, rst_ni)

  // Read port: the buffer's credit matches the mirrored count, and data
  // arrives only for an accepted read
  `MFH_ASSERT(CreditMirrored, rd_ready_i == rd_credit_q, clk_i, rst_ni)
  `MFH_ASSERT(DataOnlyForReads, !rd_data_valid_i || (rd_outstanding_q != '0), clk_i, rst_ni)
  `MFH_ASSERT(PacketFits, !pkt_valid_i || (pkt_i.prb_count <= PRB_W'(MAX_PRB)), clk_i, rst_ni)

  // Queues: the frame queue and the output entries never overflow
  `MFH_ASSERT(QueueNoOverflow, !start || (queue_count_q < QUEUE_CNT_W'(QUEUE_DEPTH)), clk_i, rst_ni)
  `MFH_ASSERT(OutputNoOverflow, !beat_fire || (out_fill < OUT_CNT_W'(OUT_DEPTH)), clk_i, rst_ni)
  `MFH_ASSERT(WaitNoOverflow, !(start_waits && wait_valid_q), clk_i, rst_ni)
  `MFH_ASSERT(StartWhenReady, !pkt_valid_i || $past(pkt_ready_o), clk_i, rst_ni)
  `MFH_ASSERT(CreditsBounded, rd_outstanding_q <= RD_CNT_W'(RD_CREDITS), clk_i, rst_ni)
  `MFH_ASSERT_KNOWN(ControlKnown, {pkt_valid_i, rd_ready_i, rd_data_valid_i, m_axis_tready_i},
                    clk_i, rst_ni)

endmodule
