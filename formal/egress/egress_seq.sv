// Egress sequence proof: each stream's frames leave the port numbered 0, 1, 2 and onwards.
module egress_seq
  import mfh_pkg::*;
(
    input logic                          clk_i,
    input logic                          rst_ni,
    input mfh_cfg_t                      cfg_active_i,
    input logic                          pkt_valid_i,
    input mfh_ul_pkt_t                   pkt_i,
    input mfh_ul_ctx_t [UL_CONTEXTS-1:0] ctx_i,
    input logic        [     BEAT_W-1:0] rd_data_i,
    input logic                          rd_data_offer_i,  // buffer shows a held beat
    input logic                          rd_discard_i,
    input logic                          m_axis_tready_i,
    input logic        [    LAYER_W-1:0] watch_i           // stream under watch, held
);

  localparam int unsigned RD_CREDITS = 6;  // UL buffer reads held or in flight

  // RESET
  // The trace starts in reset, and reset may come back at any cycle.
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) init_q <= 1'b0;

  InitInReset :
  assume property (@(posedge clk_i) (!init_q || !rst_ni));

  // The scheduler never hands over a packet past the carrier
  PacketFits :
  assume property (@(posedge clk_i) (pkt_i.prb_count <= PRB_W'(MAX_PRB)));

  // DUT
  logic                            pkt_ready;
  logic        [  UL_CONTEXTS-1:0] busy;
  logic                            rd_valid;
  logic                            rd_ready;
  logic        [              1:0] rd_slot;
  logic        [      LAYER_W-1:0] rd_layer;
  logic signed [         KS_W-1:0] rd_k;
  logic                            rd_data_valid;
  logic                            rd_data_ready;
  logic        [       BEAT_W-1:0] tdata;
  logic        [       KEEP_W-1:0] tkeep;
  logic                            tlast;
  logic                            tuser;
  logic                            tvalid;
  logic                            packet;
  logic        [FRAME_BYTES_W-1:0] bytes;
  logic                            killed;

  mfh_egress dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cfg_active_i   (cfg_active_i),
      .pkt_valid_i    (pkt_valid_i),
      .pkt_ready_o    (pkt_ready),
      .pkt_i          (pkt_i),
      .ctx_i          (ctx_i),
      .busy_o         (busy),
      .rd_valid_o     (rd_valid),
      .rd_ready_i     (rd_ready),
      .rd_slot_o      (rd_slot),
      .rd_layer_o     (rd_layer),
      .rd_k_o         (rd_k),
      .rd_data_i      (rd_data_i),
      .rd_data_valid_i(rd_data_valid),
      .rd_data_ready_o(rd_data_ready),
      .rd_discard_i   (rd_discard_i),
      .m_axis_tdata_o (tdata),
      .m_axis_tkeep_o (tkeep),
      .m_axis_tlast_o (tlast),
      .m_axis_tuser_o (tuser),
      .m_axis_tvalid_o(tvalid),
      .m_axis_tready_i(m_axis_tready_i),
      .packet_o       (packet),
      .bytes_o        (bytes),
      .killed_o       (killed)
  );

  // The scheduler starts only in a cycle with pkt_ready high and never in
  // the cycle after a start, and reports each start in the next cycle
  logic pkt_ready_seen_q;
  logic pkt_valid_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pkt_ready_seen_q <= 1'b0;
      pkt_valid_seen_q <= 1'b0;
    end else begin
      pkt_ready_seen_q <= pkt_ready;
      pkt_valid_seen_q <= pkt_valid_i;
    end
  end

  StartOnReady :
  assume property (@(posedge clk_i) (!pkt_valid_i || (pkt_ready_seen_q && !pkt_valid_seen_q)));

  // READ PORT
  // Credit as the UL buffer gives it: granted while fewer than six reads
  // are held or in flight, from a register. A beat may be shown at any time
  // after its read was accepted.
  logic [2:0] held_q;
  logic [2:0] held_d;
  logic       credit_q;

  assign held_d        = held_q + 3'(rd_valid && rd_ready) - 3'(rd_data_valid && rd_data_ready);
  assign rd_ready      = credit_q;
  assign rd_data_valid = rd_data_offer_i && (held_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q   <= '0;
      credit_q <= 1'b0;
    end else begin
      held_q   <= held_d;
      credit_q <= (held_d < 3'(RD_CREDITS));
    end
  end

  // SEQUENCE CHECKER
  // One stream, chosen freely and held, stands for all of them, because
  // the framer treats every stream alike. The register has no reset and no
  // initial value, so its first value is free.
  logic [LAYER_W-1:0] watch_q;

  always_ff @(posedge clk_i) watch_q <= watch_i;

  WatchHeld :
  assume property (@(posedge clk_i) (watch_i == watch_q));

  logic             first_q;  // the next beat taken starts a frame
  logic [SEQ_W-1:0] expect_q;  // number of the watched stream's next frame
  logic             take;
  logic [      7:0] stream;
  logic [SEQ_W-1:0] seq;

  assign take   = tvalid && m_axis_tready_i;
  assign stream = tdata[8*HDR_OFS_STREAM+:8];
  assign seq    = {tdata[8*HDR_OFS_SEQ+:8], tdata[8*(HDR_OFS_SEQ+1)+:8]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q  <= 1'b1;
      expect_q <= '0;
    end else if (take) begin
      first_q <= tlast;
      if (first_q && (stream == 8'(watch_i))) begin
        expect_q <= seq + SEQ_W'(1);
      end
    end
  end

  // Immediate assertions check the current cycle, so induction needs one step
  always_comb begin
    if (rst_ni && take && first_q) begin
      SeqStrict :
      assert ((stream[7:LAYER_W] == '0) && ((stream != 8'(watch_i)) || (seq == expect_q)));
    end
  end

  // The property is reached: a third frame of one stream, and a killed frame
  CoverThirdFrame :
  cover property (@(posedge clk_i) (rst_ni && take && first_q
      && (stream == 8'(watch_i)) && (seq == 16'd2)));
  CoverKilled :
  cover property (@(posedge clk_i) (rst_ni && take && tlast && tuser));

  // INDUCTION STRENGTHENING
  // Every header between the reported start and the port, in order,
  // carries the next number of its stream, the last one seq_q - 1. The
  // position ahead of the head frame ends a frame exactly when the head
  // frame is at its first beat. The module asserts the same for every
  // stream in simulation.
  localparam int unsigned QUEUE_DEPTH = 5;
  localparam int unsigned OUT_DEPTH = 3;

  logic in_flight_ok;

  always_comb begin
    logic             edge_before;
    logic [      3:0] rank;  // headers of the watched stream so far
    logic [      7:0] header_stream;
    logic [SEQ_W-1:0] header_seq;
    logic [      2:0] entry;
    logic [      2:0] head;

    head = dut.queue_head_q;
    in_flight_ok = (dut.out_count_q <= 2'(OUT_DEPTH));
    in_flight_ok &= !dut.pkt_ready_q || ((dut.queue_count_q != 3'(QUEUE_DEPTH)) && !dut.wait_valid_q);
    in_flight_ok &= !pkt_ready_seen_q || pkt_valid_seen_q
        || ((dut.queue_count_q != 3'(QUEUE_DEPTH)) && !dut.wait_valid_q);
    in_flight_ok &= (dut.queue_count_q <= 3'(QUEUE_DEPTH));
    in_flight_ok &= (head < 3'(QUEUE_DEPTH)) && (dut.queue_tail_q < 3'(QUEUE_DEPTH));
    in_flight_ok &= (4'(dut.queue_tail_q) == ((4'(head) + 4'(dut.queue_count_q) >= 4'(QUEUE_DEPTH))
                     ? 4'(head) + 4'(dut.queue_count_q) - 4'(QUEUE_DEPTH)
                     : 4'(head) + 4'(dut.queue_count_q)));
    in_flight_ok &= (dut.queue_count_q != '0) ? (dut.beat_q < dut.queue_q[head].beats)
                                              : (dut.beat_q == '0);

    edge_before = first_q;
    rank = '0;
    header_stream = '0;
    header_seq = '0;
    entry = '0;
    for (int index = 0; index < OUT_DEPTH; index++) begin
      if (2'(index) < dut.out_count_q) begin
        header_stream = dut.out_data_q[index][8*HDR_OFS_STREAM+:8];
        header_seq = {
          dut.out_data_q[index][8*HDR_OFS_SEQ+:8], dut.out_data_q[index][8*(HDR_OFS_SEQ+1)+:8]
        };
        if (edge_before) begin
          in_flight_ok &= (header_stream[7:LAYER_W] == '0);
          if (header_stream == 8'(watch_i)) begin
            in_flight_ok &= (header_seq == expect_q + SEQ_W'(rank));
            rank = rank + 4'd1;
          end
        end
        edge_before = dut.out_last_q[index];
      end
    end
    in_flight_ok &= (edge_before == (dut.beat_q == '0));

    for (int index = 0; index < QUEUE_DEPTH; index++) begin
      entry = (4'(head) + 4'(index) >= 4'(QUEUE_DEPTH)) ? 3'(4'(head) + 4'(index) - 4'(QUEUE_DEPTH))
                                                        : 3'(4'(head) + 4'(index));
      if (3'(index) < dut.queue_count_q) begin
        in_flight_ok &= (dut.queue_q[entry].beats != '0);
        in_flight_ok &= (dut.queue_q[entry].hdr.stream[7:LAYER_W] == '0);
        if ((index != 0 || dut.beat_q == '0) && (dut.queue_q[entry].hdr.stream == 8'(watch_i)))
        begin
          in_flight_ok &= (dut.queue_q[entry].hdr.seq == expect_q + SEQ_W'(rank));
          rank = rank + 4'd1;
        end
      end
    end
    in_flight_ok &= (dut.seq_q[watch_i] == expect_q + SEQ_W'(rank));
  end

  always_comb begin
    if (rst_ni) begin
      InFlight : assert (in_flight_ok);
    end
  end

  logic unused_outputs;
  assign unused_outputs = ^{pkt_ready, busy, rd_slot, rd_layer, rd_k, tkeep, tuser, packet, bytes,
                            killed};

endmodule
