// Fronthaul burst scheduler top level: 16 layers, one 100 Gb/s port.
module mfh_top
  import mfh_pkg::*;
#(
    parameter int unsigned MAX_PRB_P = MAX_PRB
) (
    input logic clk_i,
    input logic rst_ni,

    // PTP time
    input logic [TIME_W-1:0] time_ns_i,
    input logic              time_step_i,

    // MAC receive (AXIS)
    input  logic [BEAT_W-1:0] s_axis_tdata_i,
    input  logic [KEEP_W-1:0] s_axis_tkeep_i,
    input  logic              s_axis_tlast_i,
    input  logic              s_axis_tvalid_i,
    output logic              s_axis_tready_o,

    // MAC transmit (AXIS)
    output logic [BEAT_W-1:0] m_axis_tdata_o,
    output logic [KEEP_W-1:0] m_axis_tkeep_o,
    output logic              m_axis_tlast_o,
    output logic              m_axis_tuser_o,
    output logic              m_axis_tvalid_o,
    input  logic              m_axis_tready_i,

    // Precoder
    output logic [BEAT_W-1:0] pre_data_o,
    output logic              pre_valid_o,
    output logic              pre_first_o,
    output logic              pre_last_o,
    output logic              pre_abort_o,
    output logic [ SYM_W-1:0] pre_symbol_o,

    // Combiner
    input  logic [BEAT_W-1:0] comb_data_i,
    input  logic              comb_valid_i,
    input  logic              comb_first_i,
    input  logic [ SYM_W-1:0] comb_symbol_i,
    output logic              comb_ready_o,

    // APB4
    input  logic                psel_i,
    input  logic                penable_i,
    input  logic                pwrite_i,
    input  logic [  APB_AW-1:0] paddr_i,
    input  logic [  APB_DW-1:0] pwdata_i,
    input  logic [APB_DW/8-1:0] pstrb_i,
    input  logic [         2:0] pprot_i,
    output logic [  APB_DW-1:0] prdata_o,
    output logic                pready_o,
    output logic                pslverr_o,

    // Interrupt
    output logic irq_o
);

  `include "mfh_assert.svh"

  // RESET
  logic rst_n;

  mfh_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // REGISTERS
  logic                              enable;
  mfh_cfg_t                          cfg_active;
  mfh_cfg_derived_t                  cfg_derived;
  logic                              cfg_pending_valid;
  mfh_cfg_t                          cfg_pending;
  mfh_cfg_derived_t                  cfg_pending_derived;
  logic                              cfg_apply;
  logic             [SLOT_NUM_W-1:0] cfg_apply_slot;
  logic                              tb_running;
  logic                              dl_ring_ready;
  mfh_dl_cnt_ev_t                    dl_cnt_ev;
  mfh_ul_cnt_ev_t                    ul_cnt_ev;

  mfh_regs #(
      .MAX_PRB_P(MAX_PRB_P)
  ) u_regs (
      .clk_i                (clk_i),
      .rst_ni               (rst_n),
      .psel_i               (psel_i),
      .penable_i            (penable_i),
      .pwrite_i             (pwrite_i),
      .paddr_i              (paddr_i),
      .pwdata_i             (pwdata_i),
      .pstrb_i              (pstrb_i),
      .pprot_i              (pprot_i),
      .prdata_o             (prdata_o),
      .pready_o             (pready_o),
      .pslverr_o            (pslverr_o),
      .irq_o                (irq_o),
      .enable_o             (enable),
      .cfg_active_o         (cfg_active),
      .cfg_derived_o        (cfg_derived),
      .cfg_pending_valid_o  (cfg_pending_valid),
      .cfg_pending_o        (cfg_pending),
      .cfg_pending_derived_o(cfg_pending_derived),
      .cfg_apply_i          (cfg_apply),
      .cfg_apply_slot_i     (cfg_apply_slot),
      .tb_running_i         (tb_running),
      .ring_ready_i         (dl_ring_ready),
      .dl_cnt_ev_i          (dl_cnt_ev),
      .ul_cnt_ev_i          (ul_cnt_ev)
  );

  // TIMEBASE
  mfh_sym_ev_t              tb_dl_open;
  logic        [TIME_W-1:0] ev_dl_open_start;
  mfh_sym_ev_t              tb_dl_close;
  mfh_sym_ev_t              ev_prefetch_next;
  mfh_sym_ev_t              ev_playout_next;
  mfh_sym_ev_t              ev_sym_start;
  logic                     tb_abandon;
  logic                     tb_step;
  logic        [       2:0] tb_abandoned;
  logic        [ SYM_W-1:0] next_open_symbol;
  logic                     next_open_valid;
  logic        [TIME_W-1:0] block_time;
  logic        [TIME_W-1:0] block_time_ahead;

  mfh_timebase u_timebase (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .time_ns_i          (time_ns_i),
      .time_step_i        (time_step_i),
      .enable_i           (enable),
      .cfg_active_i       (cfg_active),
      .cfg_pending_valid_i(cfg_pending_valid),
      .cfg_pending_i      (cfg_pending),
      .cfg_apply_o        (cfg_apply),
      .cfg_apply_slot_o   (cfg_apply_slot),
      .running_o          (tb_running),
      .block_time_o       (block_time),
      .block_time_ahead_o (block_time_ahead),
      .ev_dl_open_o       (tb_dl_open),
      .ev_dl_open_start_o (ev_dl_open_start),
      .ev_dl_close_o      (tb_dl_close),
      .ev_prefetch_next_o (ev_prefetch_next),
      .ev_playout_next_o  (ev_playout_next),
      .ev_sym_start_o     (ev_sym_start),
      .ev_abandon_o       (tb_abandon),
      .step_o             (tb_step),
      .abandoned_o        (tb_abandoned),
      .next_open_symbol_o (next_open_symbol),
      .next_open_valid_o  (next_open_valid)
  );

  // SCHEDULE STOP
  // A cleared ENABLE abandons the schedule in the cycle the timebase first
  // sees it, and the window events of that cycle are withdrawn. This is done
  // here from the timebase's and the registers' flops so that no path runs
  // through the timebase. The play-out applies the abandon to the events
  // announced to it.
  logic        schedule_stop;
  logic        ev_abandon;
  mfh_sym_ev_t ev_dl_open;
  mfh_sym_ev_t ev_dl_close;

  assign schedule_stop = tb_running & ~enable;
  assign ev_abandon    = tb_abandon | schedule_stop;

  always_comb begin
    ev_dl_open        = tb_dl_open;
    ev_dl_open.valid  = tb_dl_open.valid & ~schedule_stop;
    ev_dl_close       = tb_dl_close;
    ev_dl_close.valid = tb_dl_close.valid & ~schedule_stop;
  end

  // DOWNLINK CORNER-TURN BUFFER
  logic                                      dl_alloc_ok;
  logic            [         1:0]            dl_alloc_slot;
  logic                                      dl_advance;
  logic            [         1:0]            dl_advance_slot;
  logic                                      dl_release;
  logic            [         1:0]            dl_release_slot;
  logic            [DL_SLOTS-1:0]            dl_release_mask;
  mfh_slot_state_e [DL_SLOTS-1:0]            dl_slot_state;
  logic            [DL_SLOTS-1:0][SYM_W-1:0] dl_slot_symbol;
  logic            [         2:0]            dl_ring_abandoned;
  logic                                      dl_alloc_free;
  logic            [         2:0]            dl_occupancy;
  logic                                      dl_wr_valid;
  logic            [         1:0]            dl_wr_slot;
  logic            [ LAYER_W-1:0]            dl_wr_layer;
  logic signed     [    KS_W-1:0]            dl_wr_k;
  logic            [   LANES-1:0]            dl_wr_lane_en;
  logic            [  BEAT_W-1:0]            dl_wr_data;
  logic                                      dl_wr_discard;
  logic                                      dl_rd_valid;
  logic                                      dl_rd_ready;
  logic            [         1:0]            dl_rd_slot;
  logic signed     [    KS_W-1:0]            dl_rd_k;
  logic            [  BEAT_W-1:0]            dl_rd_data;
  logic                                      dl_rd_data_valid;
  logic                                      dl_rd_data_ready;
  logic                                      dl_rd_discard;

  // The play-out releases one slot at a time
  assign dl_release_mask = dl_release ? (DL_SLOTS'(1) << dl_release_slot) : '0;

  mfh_ctb #(
      .SLOTS     (DL_SLOTS),
      .WRITE_ROWS(1'b1),
      .MAX_PRB_P (MAX_PRB_P)
  ) u_dl_ctb (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .alloc_i        (ev_dl_open.valid),
      .alloc_symbol_i (ev_dl_open.symbol),
      .alloc_ok_o     (dl_alloc_ok),
      .alloc_slot_o   (dl_alloc_slot),
      .advance_i      (dl_advance),
      .advance_slot_i (dl_advance_slot),
      .release_i      (dl_release_mask),
      .abandon_i      (ev_abandon),
      .slot_state_o   (dl_slot_state),
      .slot_symbol_o  (dl_slot_symbol),
      .abandoned_o    (dl_ring_abandoned),
      .alloc_free_o   (dl_alloc_free),
      .occupancy_o    (dl_occupancy),
      .ready_o        (dl_ring_ready),
      .wr_valid_i     (dl_wr_valid),
      .wr_slot_i      (dl_wr_slot),
      .wr_layer_i     (dl_wr_layer),
      .wr_k_i         (dl_wr_k),
      .wr_lane_en_i   (dl_wr_lane_en),
      .wr_data_i      (dl_wr_data),
      .wr_discard_o   (dl_wr_discard),
      .rd_valid_i     (dl_rd_valid),
      .rd_ready_o     (dl_rd_ready),
      .rd_slot_i      (dl_rd_slot),
      .rd_layer_i     ('0),
      .rd_k_i         (dl_rd_k),
      .rd_data_o      (dl_rd_data),
      .rd_data_valid_o(dl_rd_data_valid),
      .rd_data_ready_i(dl_rd_data_ready),
      .rd_discard_o   (dl_rd_discard)
  );

  // DL ALLOCATION ANSWER
  // Formed here by the ring's own rule from its registered outputs, so that
  // the timebase's events reach the section table, the UL contexts and the
  // counters through no other unit
  logic       dl_open_ok;
  logic [2:0] dl_abandon_count;

  assign dl_open_ok       = ring_alloc_ok(ev_dl_open.valid, ev_abandon, dl_alloc_free);
  assign dl_abandon_count = ring_abandon_count(ev_abandon, dl_occupancy);

  `MFH_ASSERT(DlAnswerIsRings,
              (dl_open_ok == dl_alloc_ok) && (dl_abandon_count == dl_ring_abandoned), clk_i, rst_n)

  // SECTION TABLE
  mfh_dl_ctx_t [DL_SLOTS-1:0] dl_ctx;
  mfh_st_req_t                st_req;
  mfh_st_rsp_t                st_rsp;
  mfh_st_rsp_t                dl_st_rsp;
  mfh_st_rsp_t                ul_st_rsp;
  logic                       play_start;
  logic                       playout_play_start;
  logic        [         1:0] play_start_slot;
  logic        [         6:0] dl_missing;

  mfh_sect_table u_sect_table (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .ev_dl_open_i     (ev_dl_open),
      .dl_open_ok_i     (dl_open_ok),
      .dl_open_slot_i   (dl_alloc_slot),
      .ev_dl_close_i    (ev_dl_close),
      .play_start_i     (play_start),
      .play_start_slot_i(play_start_slot),
      .slot_state_i     (dl_slot_state),
      .dl_ctx_o         (dl_ctx),
      .st_req_i         (st_req),
      .st_rsp_o         (dl_st_rsp),
      .missing_o        (dl_missing)
  );

  // DL and UL requests are answered by their own tables, one per cycle
  assign st_rsp = dl_st_rsp.valid ? dl_st_rsp : ul_st_rsp;

  // INGRESS
  mfh_dl_cnt_ev_t ingress_cnt_ev;

  mfh_ingress u_ingress (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .s_axis_tdata_i    (s_axis_tdata_i),
      .s_axis_tkeep_i    (s_axis_tkeep_i),
      .s_axis_tlast_i    (s_axis_tlast_i),
      .s_axis_tvalid_i   (s_axis_tvalid_i),
      .s_axis_tready_o   (s_axis_tready_o),
      .cfg_active_i      (cfg_active),
      .cfg_derived_i     (cfg_derived),
      .running_i         (tb_running),
      .next_open_symbol_i(next_open_symbol),
      .next_open_valid_i (next_open_valid),
      .dl_ctx_i          (dl_ctx),
      .slot_state_i      (dl_slot_state),
      .st_req_o          (st_req),
      .st_rsp_i          (st_rsp),
      .wr_valid_o        (dl_wr_valid),
      .wr_slot_o         (dl_wr_slot),
      .wr_layer_o        (dl_wr_layer),
      .wr_k_o            (dl_wr_k),
      .wr_lane_en_o      (dl_wr_lane_en),
      .wr_data_o         (dl_wr_data),
      .wr_discard_i      (dl_wr_discard),
      .cnt_ev_o          (ingress_cnt_ev)
  );

  // PLAY-OUT
  logic [2:0] playout_refused;
  logic [2:0] playout_abandoned;
  logic       playout_played;

  mfh_playout u_playout (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .ev_prefetch_next_i(ev_prefetch_next),
      .ev_playout_next_i (ev_playout_next),
      .ev_abandon_i      (ev_abandon),
      .slot_state_i      (dl_slot_state),
      .slot_symbol_i     (dl_slot_symbol),
      .advance_o         (dl_advance),
      .advance_slot_o    (dl_advance_slot),
      .release_o         (dl_release),
      .release_slot_o    (dl_release_slot),
      .play_start_o      (playout_play_start),
      .play_start_slot_o (play_start_slot),
      .rd_valid_o        (dl_rd_valid),
      .rd_ready_i        (dl_rd_ready),
      .rd_slot_o         (dl_rd_slot),
      .rd_k_o            (dl_rd_k),
      .rd_data_i         (dl_rd_data),
      .rd_data_valid_i   (dl_rd_data_valid),
      .rd_data_ready_o   (dl_rd_data_ready),
      .rd_discard_i      (dl_rd_discard),
      .pre_data_o        (pre_data_o),
      .pre_valid_o       (pre_valid_o),
      .pre_first_o       (pre_first_o),
      .pre_last_o        (pre_last_o),
      .pre_abort_o       (pre_abort_o),
      .pre_symbol_o      (pre_symbol_o),
      .abandoned_o       (playout_refused),
      .played_o          (playout_played)
  );

  // PLAY-OUT REQUESTS IN AN ABANDON
  // The play-out's requests come from registers decided a cycle ahead. An
  // abandon seen in their cycle takes the slot, so the ring ignores them,
  // and here the prefetch and the refusal count are dropped with it.
  assign play_start        = playout_play_start & ~ev_abandon;
  assign playout_abandoned = ev_abandon ? '0 : playout_refused;

  // DOWNLINK COUNTER EVENTS
  logic [2:0] open_abandoned;

  assign open_abandoned = {2'b00, ev_dl_open.valid & ~dl_open_ok};

  always_comb begin
    dl_cnt_ev            = ingress_cnt_ev;
    dl_cnt_ev.dl_missing = dl_missing;
    dl_cnt_ev.abandoned  = tb_abandoned + dl_abandon_count + playout_abandoned + open_abandoned;
    dl_cnt_ev.dl_played  = playout_played;
    dl_cnt_ev.time_step  = tb_step;
  end

  // The skipped symbols of a step count in a cycle with no other abandon,
  // because no window opens in the 11,000 ns after the step
  `MFH_ASSERT(
      DlAbandonSumFits,
      5'(tb_abandoned) + 5'(dl_abandon_count) + 5'(playout_abandoned) + 5'(open_abandoned) <= 5'd7,
      clk_i, rst_n)

  // UPLINK CONTEXTS AND COMBINER INTAKE
  mfh_slot_state_e [   UL_SLOTS-1:0]                 ul_slot_state;
  logic            [   UL_SLOTS-1:0][     SYM_W-1:0] ul_slot_symbol;
  logic                                              ul_alloc;
  logic            [      SYM_W-1:0]                 ul_alloc_symbol;
  logic                                              ul_alloc_ok;
  logic            [            1:0]                 ul_alloc_slot;
  logic                                              ul_advance;
  logic            [            1:0]                 ul_advance_slot;
  logic            [   UL_SLOTS-1:0]                 ul_release;
  logic                                              ul_abandon;
  logic            [            2:0]                 ul_ring_abandoned;
  logic                                              ul_alloc_free;
  logic            [            2:0]                 ul_occupancy;
  logic                                              ul_ring_ready;
  logic                                              ul_wr_valid;
  logic            [            1:0]                 ul_wr_slot;
  logic signed     [       KS_W-1:0]                 ul_wr_k;
  logic            [      LANES-1:0]                 ul_wr_lane_en;
  logic            [     BEAT_W-1:0]                 ul_wr_data;
  logic                                              ul_wr_discard;
  mfh_ul_ctx_t     [UL_CONTEXTS-1:0]                 ul_ctx;
  logic            [UL_CONTEXTS-1:0][UL_ENTRIES-1:0] ul_pending;
  logic                                              desc_rd_valid;
  logic            [   UL_CTX_W-1:0]                 desc_rd_ctx;
  logic            [ UL_ENTRY_W-1:0]                 desc_rd_entry;
  logic                                              desc_rd_ack;
  mfh_ul_desc_t                                      desc_rd_data;
  logic                                              sect_done;
  logic            [   UL_CTX_W-1:0]                 sect_done_ctx;
  logic            [ UL_ENTRY_W-1:0]                 sect_done_entry;
  logic            [UL_CONTEXTS-1:0]                 sched_busy;
  logic            [UL_CONTEXTS-1:0]                 egress_busy;
  logic                                              ctx_incomplete;
  logic            [            6:0]                 ctx_late;
  logic            [            6:0]                 ctx_overrun;

  mfh_ul_ctx u_ul_ctx (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .ev_dl_open_i       (ev_dl_open),
      .dl_open_ok_i       (dl_open_ok),
      .ev_dl_open_start_i (ev_dl_open_start),
      .ev_abandon_i       (ev_abandon),
      .block_time_ahead_i (block_time_ahead),
      .cfg_active_i       (cfg_active),
      .st_req_i           (st_req),
      .st_rsp_o           (ul_st_rsp),
      .comb_data_i        (comb_data_i),
      .comb_valid_i       (comb_valid_i),
      .comb_first_i       (comb_first_i),
      .comb_symbol_i      (comb_symbol_i),
      .comb_ready_o       (comb_ready_o),
      .ring_alloc_o       (ul_alloc),
      .ring_alloc_symbol_o(ul_alloc_symbol),
      .ring_alloc_ok_i    (ul_alloc_ok),
      .ring_alloc_slot_i  (ul_alloc_slot),
      .ring_advance_o     (ul_advance),
      .ring_advance_slot_o(ul_advance_slot),
      .ring_release_o     (ul_release),
      .ring_abandon_o     (ul_abandon),
      .slot_state_i       (ul_slot_state),
      .slot_symbol_i      (ul_slot_symbol),
      .wr_valid_o         (ul_wr_valid),
      .wr_slot_o          (ul_wr_slot),
      .wr_k_o             (ul_wr_k),
      .wr_lane_en_o       (ul_wr_lane_en),
      .wr_data_o          (ul_wr_data),
      .wr_discard_i       (ul_wr_discard),
      .ctx_o              (ul_ctx),
      .pending_o          (ul_pending),
      .desc_rd_valid_i    (desc_rd_valid),
      .desc_rd_ctx_i      (desc_rd_ctx),
      .desc_rd_entry_i    (desc_rd_entry),
      .desc_rd_ack_o      (desc_rd_ack),
      .desc_rd_data_o     (desc_rd_data),
      .sect_done_i        (sect_done),
      .sect_done_ctx_i    (sect_done_ctx),
      .sect_done_entry_i  (sect_done_entry),
      .busy_i             (sched_busy | egress_busy),
      .incomplete_o       (ctx_incomplete),
      .late_o             (ctx_late),
      .overrun_o          (ctx_overrun)
  );

  // UPLINK CORNER-TURN BUFFER
  logic                      ul_rd_valid;
  logic                      ul_rd_ready;
  logic        [        1:0] ul_rd_slot;
  logic        [LAYER_W-1:0] ul_rd_layer;
  logic signed [   KS_W-1:0] ul_rd_k;
  logic        [ BEAT_W-1:0] ul_rd_data;
  logic                      ul_rd_data_valid;
  logic                      ul_rd_data_ready;
  logic                      ul_rd_discard;

  mfh_ctb #(
      .SLOTS     (UL_SLOTS),
      .WRITE_ROWS(1'b0),
      .MAX_PRB_P (MAX_PRB_P)
  ) u_ul_ctb (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .alloc_i        (ul_alloc),
      .alloc_symbol_i (ul_alloc_symbol),
      .alloc_ok_o     (ul_alloc_ok),
      .alloc_slot_o   (ul_alloc_slot),
      .advance_i      (ul_advance),
      .advance_slot_i (ul_advance_slot),
      .release_i      (ul_release),
      .abandon_i      (ev_abandon),
      .slot_state_o   (ul_slot_state),
      .slot_symbol_o  (ul_slot_symbol),
      .abandoned_o    (ul_ring_abandoned),
      .alloc_free_o   (ul_alloc_free),
      .occupancy_o    (ul_occupancy),
      .ready_o        (ul_ring_ready),
      .wr_valid_i     (ul_wr_valid),
      .wr_slot_i      (ul_wr_slot),
      .wr_layer_i     ('0),
      .wr_k_i         (ul_wr_k),
      .wr_lane_en_i   (ul_wr_lane_en),
      .wr_data_i      (ul_wr_data),
      .wr_discard_o   (ul_wr_discard),
      .rd_valid_i     (ul_rd_valid),
      .rd_ready_o     (ul_rd_ready),
      .rd_slot_i      (ul_rd_slot),
      .rd_layer_i     (ul_rd_layer),
      .rd_k_i         (ul_rd_k),
      .rd_data_o      (ul_rd_data),
      .rd_data_valid_o(ul_rd_data_valid),
      .rd_data_ready_i(ul_rd_data_ready),
      .rd_discard_o   (ul_rd_discard)
  );

  // UPLINK SCHEDULER AND PACER
  logic        [FRAME_BYTES_W-1:0] pace_bytes;
  logic        [      PACER_W-1:0] pace_level;
  logic                            pace_take;
  logic                            pkt_valid;
  logic                            pkt_ready;
  mfh_ul_pkt_t                     pkt;
  logic                            sched_late;

  mfh_ul_sched u_ul_sched (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .cfg_active_i     (cfg_active),
      .cfg_derived_i    (cfg_derived),
      .block_time_i     (block_time),
      .ctx_i            (ul_ctx),
      .pending_i        (ul_pending),
      .desc_rd_valid_o  (desc_rd_valid),
      .desc_rd_ctx_o    (desc_rd_ctx),
      .desc_rd_entry_o  (desc_rd_entry),
      .desc_rd_ack_i    (desc_rd_ack),
      .desc_rd_data_i   (desc_rd_data),
      .sect_done_o      (sect_done),
      .sect_done_ctx_o  (sect_done_ctx),
      .sect_done_entry_o(sect_done_entry),
      .busy_o           (sched_busy),
      .pace_bytes_o     (pace_bytes),
      .pace_level_i     (pace_level),
      .pace_take_o      (pace_take),
      .pkt_valid_o      (pkt_valid),
      .pkt_ready_i      (pkt_ready),
      .pkt_o            (pkt),
      .late_o           (sched_late)
  );

  mfh_pacer u_pacer (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .rate_i        (cfg_active.pacer_rate),
      .overhead_i    (cfg_active.pacer_overhead),
      .max_pkt_prbs_i(cfg_derived.max_pkt_prbs),
      .frame_bytes_i (pace_bytes),
      .level_o       (pace_level),
      .take_i        (pace_take)
  );

  // EGRESS
  logic                     egress_packet;
  logic [FRAME_BYTES_W-1:0] egress_bytes;
  logic                     egress_killed;

  mfh_egress u_egress (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .cfg_active_i   (cfg_active),
      .pkt_valid_i    (pkt_valid),
      .pkt_ready_o    (pkt_ready),
      .pkt_i          (pkt),
      .ctx_i          (ul_ctx),
      .busy_o         (egress_busy),
      .rd_valid_o     (ul_rd_valid),
      .rd_ready_i     (ul_rd_ready),
      .rd_slot_o      (ul_rd_slot),
      .rd_layer_o     (ul_rd_layer),
      .rd_k_o         (ul_rd_k),
      .rd_data_i      (ul_rd_data),
      .rd_data_valid_i(ul_rd_data_valid),
      .rd_data_ready_o(ul_rd_data_ready),
      .rd_discard_i   (ul_rd_discard),
      .m_axis_tdata_o (m_axis_tdata_o),
      .m_axis_tkeep_o (m_axis_tkeep_o),
      .m_axis_tlast_o (m_axis_tlast_o),
      .m_axis_tuser_o (m_axis_tuser_o),
      .m_axis_tvalid_o(m_axis_tvalid_o),
      .m_axis_tready_i(m_axis_tready_i),
      .packet_o       (egress_packet),
      .bytes_o        (egress_bytes),
      .killed_o       (egress_killed)
  );

  // UPLINK COUNTER EVENTS
  always_comb begin
    ul_cnt_ev               = '0;
    ul_cnt_ev.ul_incomplete = ctx_incomplete;
    ul_cnt_ev.ul_late       = ctx_late + 7'(sched_late);
    ul_cnt_ev.ul_overrun    = ctx_overrun;
    ul_cnt_ev.ul_packet     = egress_packet;
    ul_cnt_ev.ul_bytes      = egress_bytes;
    ul_cnt_ev.ul_killed     = egress_killed;
  end

  // Outputs that no unit reads. The UL ring never clears, so its ready and
  // abandon count carry nothing. It takes the abandon from the timebase
  // itself rather than through the UL contexts, which keeps that path
  // inside two units. The DL ring's own answer and count are formed above.
  logic unused_ring;
  assign unused_ring = ^{ul_ring_abandoned, ul_ring_ready, ev_sym_start, ev_playout_next.cfg,
                         cfg_pending_derived, ul_abandon, ul_alloc_free, ul_occupancy, dl_alloc_ok,
                         dl_ring_abandoned};

endmodule
