// APB4 register file: shadow and active configuration, commit, interrupts and counters.
module mfh_regs
  import mfh_pkg::*;
#(
    parameter int unsigned MAX_PRB_P = MAX_PRB  // carrier the buffers hold
) (
    input logic clk_i,
    input logic rst_ni,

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
    output logic                irq_o,

    // Configuration
    output logic                              enable_o,
    output mfh_cfg_t                          cfg_active_o,
    output mfh_cfg_derived_t                  cfg_derived_o,
    output logic                              cfg_pending_valid_o,
    output mfh_cfg_t                          cfg_pending_o,
    output mfh_cfg_derived_t                  cfg_pending_derived_o,
    input  logic                              cfg_apply_i,
    input  logic             [SLOT_NUM_W-1:0] cfg_apply_slot_i,

    // Status and events
    input logic           tb_running_i,
    input logic           ring_ready_i,
    input mfh_dl_cnt_ev_t dl_cnt_ev_i,
    input mfh_ul_cnt_ev_t ul_cnt_ev_i
);

  `include "mfh_assert.svh"

  // REGISTER MAP
  localparam logic [APB_AW-1:0] ADDR_ID = 12'h000;
  localparam logic [APB_AW-1:0] ADDR_CTRL = 12'h004;
  localparam logic [APB_AW-1:0] ADDR_STATUS = 12'h008;
  localparam logic [APB_AW-1:0] ADDR_APPLIED_SLOT = 12'h00C;
  localparam logic [APB_AW-1:0] ADDR_IRQ_STATUS = 12'h010;
  localparam logic [APB_AW-1:0] ADDR_IRQ_ENABLE = 12'h014;
  localparam logic [APB_AW-1:0] ADDR_CHECK_CODE = 12'h018;
  localparam logic [APB_AW-1:0] ADDR_MAX_PKT_PRBS = 12'h01C;
  localparam logic [3:0] PAGE_SHADOW = 4'h1;
  localparam logic [3:0] PAGE_ACTIVE = 4'h2;
  localparam logic [3:0] PAGE_COUNTER = 4'h3;

  localparam logic [APB_DW-1:0] BLOCK_ID = 32'h4D46_4801;

  // Byte offsets inside a configuration set
  localparam logic [7:0] CFG_CARRIER = 8'h00;
  localparam logic [7:0] CFG_SLOT_PERIOD = 8'h04;
  localparam logic [7:0] CFG_PLAYOUT_ADVANCE = 8'h08;
  localparam logic [7:0] CFG_RX_EARLY = 8'h0C;
  localparam logic [7:0] CFG_RX_LATE = 8'h10;
  localparam logic [7:0] CFG_PREFETCH_LEAD = 8'h14;
  localparam logic [7:0] CFG_MTU = 8'h18;
  localparam logic [7:0] CFG_ETHERTYPE = 8'h1C;
  localparam logic [7:0] CFG_MAC_DA_LO = 8'h20;
  localparam logic [7:0] CFG_MAC_DA_HI = 8'h24;
  localparam logic [7:0] CFG_MAC_SA_LO = 8'h28;
  localparam logic [7:0] CFG_MAC_SA_HI = 8'h2C;
  localparam logic [7:0] CFG_UL_TX_OPEN = 8'h30;
  localparam logic [7:0] CFG_PACER_RATE = 8'h34;
  localparam logic [7:0] CFG_PACER_OVERHEAD = 8'h38;
  localparam logic [7:0] CFG_SYM_OFFSET = 8'h40;
  localparam logic [7:0] CFG_UL_DEADLINE = 8'h80;

  localparam int unsigned COUNTERS = 21;
  localparam int unsigned CNT_INC_W = FRAME_BYTES_W;  // UL_BYTES takes a whole frame at once
  localparam int unsigned IRQS = 6;
  localparam int unsigned IRQ_APPLIED = 0;
  localparam int unsigned IRQ_REFUSED = 1;
  localparam int unsigned IRQ_TIME_STEP = 2;
  localparam int unsigned IRQ_UL_LATE = 3;
  localparam int unsigned IRQ_UL_OVERRUN = 4;
  localparam int unsigned IRQ_UL_INCOMPLETE = 5;

  // RESET VALUES
  localparam logic [SYMBOLS_PER_SLOT-1:0][DELTA_W-1:0] RESET_OFFSETS = {
    32'd464322,
    32'd428645,
    32'd392968,
    32'd357291,
    32'd321614,
    32'd285937,
    32'd250260,
    32'd214583,
    32'd178906,
    32'd143229,
    32'd107552,
    32'd71875,
    32'd36198,
    32'd0
  };
  localparam logic [PRB_W-1:0] RESET_MAX_PKT_PRBS = PRB_W'(187);

  function automatic mfh_cfg_t cfg_reset();
    mfh_cfg_t cfg;
    cfg                    = '0;
    cfg.layers             = LAYER_CNT_W'(LAYERS);
    cfg.prbs               = PRB_W'(MAX_PRB_P);
    cfg.slot_period_ns     = 32'd500000;
    cfg.sym_offset_ns      = RESET_OFFSETS;
    cfg.playout_advance_ns = 32'd15000;
    cfg.rx_early_ns        = 32'd60000;
    cfg.rx_late_ns         = 32'd2000;
    cfg.prefetch_lead_ns   = 32'd50;
    cfg.mtu                = MTU_W'(MAX_MTU);
    cfg.ethertype          = ETYPE_DEFAULT;
    for (int s = 0; s < LAYERS; s++) begin
      cfg.ul_deadline_ns[s] = 32'd50000;
    end
    cfg.pacer_rate     = 16'd625;
    cfg.pacer_overhead = 8'd24;
    return cfg;
  endfunction

  // CONFIGURATION WORDS
  function automatic logic cfg_mapped(input logic [7:0] offset);
    return (offset <= CFG_PACER_OVERHEAD) ||
           (offset >= CFG_SYM_OFFSET && offset < CFG_SYM_OFFSET + 8'(4 * SYMBOLS_PER_SLOT)) ||
           (offset >= CFG_UL_DEADLINE && offset < CFG_UL_DEADLINE + 8'(4 * LAYERS));
  endfunction

  function automatic logic [APB_DW-1:0] cfg_read(input mfh_cfg_t cfg, input logic [7:0] offset);
    logic [APB_DW-1:0] data;
    data = '0;
    if (offset >= CFG_UL_DEADLINE) begin
      data = cfg.ul_deadline_ns[offset[5:2]];
    end else if (offset >= CFG_SYM_OFFSET) begin
      if (offset[5:2] < 4'(SYMBOLS_PER_SLOT)) begin
        data = cfg.sym_offset_ns[offset[5:2]];
      end
    end else begin
      unique case (offset)
        CFG_CARRIER: begin
          data[PRB_W-1:0]       = cfg.prbs;
          data[16+:LAYER_CNT_W] = cfg.layers;
        end
        CFG_SLOT_PERIOD:     data = cfg.slot_period_ns;
        CFG_PLAYOUT_ADVANCE: data = cfg.playout_advance_ns;
        CFG_RX_EARLY:        data = cfg.rx_early_ns;
        CFG_RX_LATE:         data = cfg.rx_late_ns;
        CFG_PREFETCH_LEAD:   data = cfg.prefetch_lead_ns;
        CFG_MTU:             data[MTU_W-1:0] = cfg.mtu;
        CFG_ETHERTYPE:       data[15:0] = cfg.ethertype;
        CFG_MAC_DA_LO:       data = cfg.dst_mac[31:0];
        CFG_MAC_DA_HI:       data[15:0] = cfg.dst_mac[47:32];
        CFG_MAC_SA_LO:       data = cfg.src_mac[31:0];
        CFG_MAC_SA_HI:       data[15:0] = cfg.src_mac[47:32];
        CFG_UL_TX_OPEN:      data = cfg.ul_tx_open_ns;
        CFG_PACER_RATE:      data[15:0] = cfg.pacer_rate;
        CFG_PACER_OVERHEAD:  data[7:0] = cfg.pacer_overhead;
        default:             data = '0;
      endcase
    end
    return data;
  endfunction

  function automatic mfh_cfg_t cfg_write(input mfh_cfg_t cfg, input logic [7:0] offset,
                                         input logic [APB_DW-1:0] wdata,
                                         input logic [APB_DW/8-1:0] strb);
    mfh_cfg_t              next;
    logic     [APB_DW-1:0] mask;
    logic     [APB_DW-1:0] data;
    for (int b = 0; b < APB_DW / 8; b++) begin
      mask[8*b+:8] = {8{strb[b]}};
    end
    data = (cfg_read(cfg, offset) & ~mask) | (wdata & mask);
    next = cfg;
    if (offset >= CFG_UL_DEADLINE) begin
      next.ul_deadline_ns[offset[5:2]] = data;
    end else if (offset >= CFG_SYM_OFFSET) begin
      if (offset[5:2] < 4'(SYMBOLS_PER_SLOT)) begin
        next.sym_offset_ns[offset[5:2]] = data;
      end
    end else begin
      unique case (offset)
        CFG_CARRIER: begin
          next.prbs   = data[PRB_W-1:0];
          next.layers = data[16+:LAYER_CNT_W];
        end
        CFG_SLOT_PERIOD:     next.slot_period_ns = data;
        CFG_PLAYOUT_ADVANCE: next.playout_advance_ns = data;
        CFG_RX_EARLY:        next.rx_early_ns = data;
        CFG_RX_LATE:         next.rx_late_ns = data;
        CFG_PREFETCH_LEAD:   next.prefetch_lead_ns = data;
        CFG_MTU:             next.mtu = data[MTU_W-1:0];
        CFG_ETHERTYPE:       next.ethertype = data[15:0];
        CFG_MAC_DA_LO:       next.dst_mac[31:0] = data;
        CFG_MAC_DA_HI:       next.dst_mac[47:32] = data[15:0];
        CFG_MAC_SA_LO:       next.src_mac[31:0] = data;
        CFG_MAC_SA_HI:       next.src_mac[47:32] = data[15:0];
        CFG_UL_TX_OPEN:      next.ul_tx_open_ns = data;
        CFG_PACER_RATE:      next.pacer_rate = data[15:0];
        CFG_PACER_OVERHEAD:  next.pacer_overhead = data[7:0];
        default:             ;
      endcase
    end
    return next;
  endfunction

  // APB DECODE
  logic                access;
  logic                wr_access;
  logic [  APB_AW-1:0] addr;
  logic [         3:0] page;
  logic [         7:0] offset;
  logic [APB_DW/8-1:0] strb;

  assign access    = psel_i & penable_i;
  assign wr_access = access & pwrite_i;
  assign addr      = {paddr_i[APB_AW-1:2], 2'b00};
  assign page      = addr[11:8];
  assign offset    = addr[7:0];
  assign strb      = pstrb_i;

  logic       busy_q;
  logic       mapped;
  logic       read_only;
  logic       is_shadow;
  logic       is_counter;
  logic [4:0] counter_index;
  logic       commit_request;
  logic       error;

  assign is_shadow = (page == PAGE_SHADOW) & cfg_mapped(offset);
  assign counter_index = offset[6:2];
  assign is_counter = (page == PAGE_COUNTER) & (offset[7] == 1'b0) & (counter_index < 5'(COUNTERS));
  assign commit_request = (addr == ADDR_CTRL) & pwdata_i[1] & strb[0];

  always_comb begin
    mapped    = 1'b0;
    read_only = 1'b0;
    if (page == 4'h0) begin
      unique case (addr)
        ADDR_ID, ADDR_STATUS, ADDR_APPLIED_SLOT, ADDR_CHECK_CODE, ADDR_MAX_PKT_PRBS: begin
          mapped    = 1'b1;
          read_only = 1'b1;
        end
        ADDR_CTRL, ADDR_IRQ_STATUS, ADDR_IRQ_ENABLE: mapped = 1'b1;
        default: ;
      endcase
    end else if (page == PAGE_ACTIVE) begin
      mapped    = cfg_mapped(offset);
      read_only = 1'b1;
    end else begin
      mapped = is_shadow | is_counter;
    end
  end

  // A commit in progress locks the shadow set and refuses a second commit
  assign error = ~mapped |
                 (pwrite_i & read_only) |
                 (pwrite_i & busy_q & (is_shadow | commit_request));

  logic do_write;

  assign do_write = wr_access & ~error;

  // CONTROL
  logic                              enable_q;
  logic             [      IRQS-1:0] irq_status_q;
  logic             [      IRQS-1:0] irq_enable_q;
  logic             [           3:0] check_code_q;
  logic             [SLOT_NUM_W-1:0] applied_slot_q;
  logic                              pending_valid_q;
  logic                              check_start_q;

  mfh_cfg_t                          shadow_q;
  mfh_cfg_t                          active_q;
  mfh_cfg_derived_t                  derived_q;
  mfh_cfg_derived_t                  pending_derived_q;

  // CONFIGURATION CHECK
  logic                              check_done;
  logic             [           3:0] check_code;
  mfh_cfg_derived_t                  check_derived;

  mfh_cfg_check #(
      .MAX_PRB_P(MAX_PRB_P)
  ) u_check (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (check_start_q),
      .cfg_i       (shadow_q),
      .cfg_active_i(active_q),
      .running_i   (tb_running_i),
      .done_o      (check_done),
      .code_o      (check_code),
      .derived_o   (check_derived)
  );

  logic check_pass;
  logic apply_now;
  logic apply_pending;
  logic applied;

  assign check_pass    = check_done & (check_code == 4'd0);
  assign apply_now     = check_pass & ~tb_running_i;
  assign apply_pending = pending_valid_q & (cfg_apply_i | ~tb_running_i);
  assign applied       = apply_now | apply_pending;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q          <= 1'b0;
      busy_q            <= 1'b0;
      check_start_q     <= 1'b0;
      check_code_q      <= '0;
      pending_valid_q   <= 1'b0;
      applied_slot_q    <= '0;
      shadow_q          <= cfg_reset();
      active_q          <= cfg_reset();
      derived_q         <= '{max_pkt_prbs: RESET_MAX_PKT_PRBS};
      pending_derived_q <= '{max_pkt_prbs: RESET_MAX_PKT_PRBS};
      irq_enable_q      <= '0;
    end else begin
      check_start_q <= 1'b0;

      // Writes
      if (do_write && addr == ADDR_CTRL && strb[0]) begin
        enable_q <= pwdata_i[0];
        if (pwdata_i[1]) begin
          busy_q        <= 1'b1;
          check_start_q <= 1'b1;
        end
      end
      if (do_write && addr == ADDR_IRQ_ENABLE && strb[0]) begin
        irq_enable_q <= pwdata_i[IRQS-1:0];
      end
      if (do_write && is_shadow) begin
        shadow_q <= cfg_write(shadow_q, offset, pwdata_i, strb);
      end

      // Check result
      if (check_done) begin
        if (check_code != 4'd0) begin
          busy_q       <= 1'b0;
          check_code_q <= check_code;
        end else if (!tb_running_i) begin
          busy_q    <= 1'b0;
          active_q  <= shadow_q;
          derived_q <= check_derived;
        end else begin
          pending_valid_q   <= 1'b1;
          pending_derived_q <= check_derived;
        end
      end

      // A waiting set becomes active at the timebase's slot boundary, or at
      // once when the schedule has stopped
      if (apply_pending) begin
        busy_q          <= 1'b0;
        pending_valid_q <= 1'b0;
        active_q        <= shadow_q;
        derived_q       <= pending_derived_q;
      end
      if (cfg_apply_i) begin
        applied_slot_q <= cfg_apply_slot_i;
      end
    end
  end

  // INTERRUPTS
  logic [IRQS-1:0] irq_set;
  logic [IRQS-1:0] irq_clear;

  assign irq_set[IRQ_APPLIED] = applied;
  assign irq_set[IRQ_REFUSED] = check_done & (check_code != 4'd0);
  assign irq_set[IRQ_TIME_STEP] = dl_cnt_ev_i.time_step;
  assign irq_set[IRQ_UL_LATE] = ul_cnt_ev_i.ul_late != '0;
  assign irq_set[IRQ_UL_OVERRUN] = ul_cnt_ev_i.ul_overrun != '0;
  assign irq_set[IRQ_UL_INCOMPLETE] = ul_cnt_ev_i.ul_incomplete;
  assign irq_clear = (do_write && addr == ADDR_IRQ_STATUS && strb[0]) ? pwdata_i[IRQS-1:0] : '0;

  // A new event wins over a clear in the same cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
    end
  end

  assign irq_o = |(irq_status_q & irq_enable_q);

  // COUNTERS
  logic [COUNTERS-1:0][CNT_INC_W-1:0] counter_inc;
  logic [COUNTERS-1:0]                counter_clear;
  logic [COUNTERS-1:0][    CNT_W-1:0] counter_value;

  always_comb begin
    counter_inc     = '0;
    counter_inc[0]  = CNT_INC_W'(dl_cnt_ev_i.rx_frame);
    counter_inc[1]  = CNT_INC_W'(dl_cnt_ev_i.rx_accept_u);
    counter_inc[2]  = CNT_INC_W'(dl_cnt_ev_i.rx_accept_c);
    counter_inc[3]  = CNT_INC_W'(dl_cnt_ev_i.rx_malformed);
    counter_inc[4]  = CNT_INC_W'(dl_cnt_ev_i.rx_early);
    counter_inc[5]  = CNT_INC_W'(dl_cnt_ev_i.rx_late);
    counter_inc[6]  = CNT_INC_W'(dl_cnt_ev_i.rx_duplicate);
    counter_inc[7]  = CNT_INC_W'(dl_cnt_ev_i.rx_out_of_seq);
    counter_inc[8]  = CNT_INC_W'(dl_cnt_ev_i.rx_unmatched);
    counter_inc[9]  = CNT_INC_W'(dl_cnt_ev_i.rx_conflict);
    counter_inc[10] = CNT_INC_W'(dl_cnt_ev_i.dl_missing);
    counter_inc[11] = CNT_INC_W'(dl_cnt_ev_i.dl_underrun);
    counter_inc[12] = CNT_INC_W'(dl_cnt_ev_i.abandoned);
    counter_inc[13] = CNT_INC_W'(dl_cnt_ev_i.dl_played);
    counter_inc[14] = CNT_INC_W'(dl_cnt_ev_i.time_step);
    counter_inc[15] = CNT_INC_W'(ul_cnt_ev_i.ul_incomplete);
    counter_inc[16] = CNT_INC_W'(ul_cnt_ev_i.ul_late);
    counter_inc[17] = CNT_INC_W'(ul_cnt_ev_i.ul_overrun);
    counter_inc[18] = CNT_INC_W'(ul_cnt_ev_i.ul_packet);
    counter_inc[19] = CNT_INC_W'(ul_cnt_ev_i.ul_bytes);
    counter_inc[20] = CNT_INC_W'(ul_cnt_ev_i.ul_killed);
  end

  always_comb begin
    counter_clear = '0;
    if (do_write && is_counter) begin
      counter_clear[counter_index] = 1'b1;
    end
  end

  mfh_counters #(
      .COUNTERS(COUNTERS),
      .WIDTH   (CNT_W),
      .INC_W   (CNT_INC_W)
  ) u_counters (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .inc_i  (counter_inc),
      .clear_i(counter_clear),
      .count_o(counter_value)
  );

  // READ DATA
  logic [APB_DW-1:0] read_data;

  always_comb begin
    read_data = '0;
    unique case (page)
      4'h0: begin
        unique case (addr)
          ADDR_ID:           read_data = BLOCK_ID;
          ADDR_CTRL:         read_data = {31'b0, enable_q};
          ADDR_STATUS:       read_data = {29'b0, ring_ready_i, busy_q, tb_running_i};
          ADDR_APPLIED_SLOT: read_data = applied_slot_q;
          ADDR_IRQ_STATUS:   read_data = APB_DW'(irq_status_q);
          ADDR_IRQ_ENABLE:   read_data = APB_DW'(irq_enable_q);
          ADDR_CHECK_CODE:   read_data = APB_DW'(check_code_q);
          ADDR_MAX_PKT_PRBS: read_data = APB_DW'(derived_q.max_pkt_prbs);
          default:           read_data = '0;
        endcase
      end
      PAGE_SHADOW:  read_data = cfg_read(shadow_q, offset);
      PAGE_ACTIVE:  read_data = cfg_read(active_q, offset);
      PAGE_COUNTER: read_data = is_counter ? counter_value[counter_index] : '0;
      default:      read_data = '0;
    endcase
  end

  assign prdata_o              = (access && !pwrite_i && !error) ? read_data : '0;
  assign pslverr_o             = access & error;
  // Zero wait states: ready in every cycle the synchronized reset is released
  assign pready_o              = rst_ni;

  // OUTPUTS
  assign enable_o              = enable_q;
  assign cfg_active_o          = active_q;
  assign cfg_derived_o         = derived_q;
  assign cfg_pending_valid_o   = pending_valid_q;
  assign cfg_pending_o         = shadow_q;
  assign cfg_pending_derived_o = pending_derived_q;

  logic unused_apb;
  assign unused_apb = ^{pprot_i, paddr_i[1:0]};

  // ASSERTIONS
  `MFH_ASSERT(PendingIsBusy, !pending_valid_q || busy_q, clk_i, rst_ni)
  `MFH_ASSERT_NEVER(ShadowWriteBusy, do_write && is_shadow && busy_q, clk_i, rst_ni)
  `MFH_ASSERT_NEVER(CheckDoneIdle, check_done && !busy_q, clk_i, rst_ni)
  `MFH_ASSERT_NEVER(PslverrOutsideAccess, pslverr_o && !(psel_i && penable_i), clk_i, rst_ni)
  `MFH_ASSERT(PreadyHigh, pready_o, clk_i, rst_ni)

endmodule
