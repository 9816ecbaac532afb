// Section descriptors of the DL symbol contexts and their U-plane matching.
module mfh_sect_table
  import mfh_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  mfh_sym_ev_t                    ev_dl_open_i,
    input  logic                           dl_open_ok_i,
    input  logic            [         1:0] dl_open_slot_i,
    input  mfh_sym_ev_t                    ev_dl_close_i,
    input  logic                           play_start_i,
    input  logic            [         1:0] play_start_slot_i,
    input  mfh_slot_state_e [DL_SLOTS-1:0] slot_state_i,
    output mfh_dl_ctx_t     [DL_SLOTS-1:0] dl_ctx_o,
    input  mfh_st_req_t                    st_req_i,
    output mfh_st_rsp_t                    st_rsp_o,
    output logic            [         6:0] missing_o
);

  `include "mfh_assert.svh"

  localparam int unsigned ENTRIES = LAYERS * SECTIONS_PER_STREAM;
  localparam int unsigned ENTRY_W = $clog2(ENTRIES);
  localparam int unsigned TABLE_DEPTH = DL_SLOTS * ENTRIES;
  localparam int unsigned INDEX_W = 2 + ENTRY_W;
  localparam int unsigned OUTSTANDING_W = $clog2(ENTRIES + 1);
  localparam int unsigned END_W = PRB_W + 1;

  // Static fields, kept in RAM
  typedef struct packed {
    logic [SECT_W-1:0] section;
    logic [PRB_W-1:0]  start_prb;
    logic [PRB_W-1:0]  prb_count;
  } desc_t;

  // CONTEXTS
  // Events come one cycle ahead of their instant, so the registered context
  // changes in exactly the cycle of the instant.
  mfh_dl_ctx_t [DL_SLOTS-1:0] ctx_q;
  logic        [DL_SLOTS-1:0] receiving_q;
  logic        [DL_SLOTS-1:0] allocate;
  logic        [DL_SLOTS-1:0] release_ctx;
  logic        [DL_SLOTS-1:0] close_ctx;

  always_comb begin
    for (int s = 0; s < DL_SLOTS; s++) begin
      allocate[s] = ev_dl_open_i.valid && dl_open_ok_i && (dl_open_slot_i == 2'(s));
      // Freed at the prefetch, or whenever the slot stops receiving
      release_ctx[s] = (play_start_i && (play_start_slot_i == 2'(s)))
          || (receiving_q[s] && (slot_state_i[s] != SLOT_RECEIVING));
      close_ctx[s]   = ev_dl_close_i.valid && ctx_q[s].valid
          && (ctx_q[s].symbol == ev_dl_close_i.symbol);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_q       <= '0;
      receiving_q <= '0;
    end else begin
      for (int s = 0; s < DL_SLOTS; s++) begin
        receiving_q[s] <= slot_state_i[s] == SLOT_RECEIVING;
        if (allocate[s]) begin
          ctx_q[s].valid  <= 1'b1;
          ctx_q[s].open   <= 1'b1;
          ctx_q[s].symbol <= ev_dl_open_i.symbol;
          ctx_q[s].cfg    <= ev_dl_open_i.cfg;
        end else if (release_ctx[s]) begin
          ctx_q[s].valid <= 1'b0;
          ctx_q[s].open  <= 1'b0;
        end else if (close_ctx[s]) begin
          ctx_q[s].open <= 1'b0;
        end
      end
    end
  end

  // A context stops being live in the cycle its slot leaves RECEIVING, one
  // cycle before the register is cleared, so that an abandon closes the
  // window and the lookups in the same cycle as the buffer refuses writes.
  mfh_dl_ctx_t [DL_SLOTS-1:0] ctx_live;

  always_comb begin
    for (int s = 0; s < DL_SLOTS; s++) begin
      ctx_live[s]       = ctx_q[s];
      ctx_live[s].valid = ctx_q[s].valid && (slot_state_i[s] == SLOT_RECEIVING);
      ctx_live[s].open  = ctx_q[s].open && (slot_state_i[s] == SLOT_RECEIVING);
    end
  end

  // The ingress applies the slot state to its own copy
  assign dl_ctx_o = ctx_q;

  // REQUEST STAGE
  // A descriptor is stored, or a U-plane packet's descriptor read, in the
  // cycle of the request. The single RAM port is enough because each request
  // makes exactly one access.
  logic            [    ENTRY_W-1:0]                    req_entry;
  logic            [    INDEX_W-1:0]                    req_index;
  logic                                                 req_live;
  logic                                                 store;
  logic                                                 ram_en;
  desc_t                                                ram_wdata;
  desc_t                                                ram_rdata;
  mfh_rx_outcome_e                                      cplane_outcome;

  logic            [   DL_SLOTS-1:0][      ENTRIES-1:0] entry_valid_q;
  logic            [TABLE_DEPTH-1:0][        PRB_W-1:0] received_q;
  logic            [TABLE_DEPTH-1:0][        PRB_W-1:0] next_prb_q;
  logic            [   DL_SLOTS-1:0][OUTSTANDING_W-1:0] outstanding_q;

  assign req_entry = {st_req_i.stream, st_req_i.section[1:0]};
  assign req_index = {st_req_i.slot, req_entry};
  assign req_live = ctx_live[st_req_i.slot].valid
      && (ctx_live[st_req_i.slot].symbol == st_req_i.symbol);

  // UL C-plane descriptors are kept and answered by the UL contexts
  assign store = st_req_i.valid && st_req_i.cplane && !st_req_i.ul && req_live
      && !entry_valid_q[st_req_i.slot][req_entry];
  assign ram_en = st_req_i.valid && !st_req_i.ul && (store || !st_req_i.cplane);

  always_comb begin
    ram_wdata.section   = st_req_i.section;
    ram_wdata.start_prb = st_req_i.start_prb;
    ram_wdata.prb_count = st_req_i.prb_count;
    if (store) cplane_outcome = RX_ACCEPT_C;
    else cplane_outcome = RX_CONFLICT;
  end

  mfh_sram_sp #(
      .DEPTH(TABLE_DEPTH),
      .WIDTH($bits(desc_t))
  ) u_desc_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (ram_en),
      .we_i   (store),
      .addr_i (req_index),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  // MATCH STAGE
  // Received count and next PRB are read and written back in this cycle, so
  // the next packet of the section, one cycle behind, sees this update.
  mfh_st_req_t                   match_req_q;
  mfh_rx_outcome_e               match_cplane_outcome_q;
  logic            [ENTRY_W-1:0] match_entry;
  logic            [INDEX_W-1:0] match_index;
  logic                          match_live;
  logic            [  END_W-1:0] desc_end;
  logic            [  END_W-1:0] packet_end;
  logic            [  PRB_W-1:0] received;
  logic            [  PRB_W-1:0] next_prb;
  logic                          hit;
  logic                          accept;
  logic                          complete;
  mfh_rx_outcome_e               match_outcome;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      match_req_q            <= '0;
      match_cplane_outcome_q <= RX_CONFLICT;
    end else begin
      match_req_q            <= st_req_i;
      match_cplane_outcome_q <= cplane_outcome;
    end
  end

  assign match_entry = {match_req_q.stream, match_req_q.section[1:0]};
  assign match_index = {match_req_q.slot, match_entry};
  assign match_live  = ctx_live[match_req_q.slot].valid
      && (ctx_live[match_req_q.slot].symbol == match_req_q.symbol);
  assign desc_end = END_W'(ram_rdata.start_prb) + END_W'(ram_rdata.prb_count);
  assign packet_end = END_W'(match_req_q.start_prb) + END_W'(match_req_q.prb_count);
  assign received = received_q[match_index];
  assign next_prb = next_prb_q[match_index];

  assign hit = match_req_q.valid && !match_req_q.cplane && match_live
      && entry_valid_q[match_req_q.slot][match_entry]
      && (ram_rdata.section == match_req_q.section)
      && (match_req_q.start_prb >= ram_rdata.start_prb) && (packet_end <= desc_end);
  assign accept = hit && (match_req_q.start_prb >= next_prb);
  assign complete = accept && ((END_W'(received) + END_W'(match_req_q.prb_count))
      == END_W'(ram_rdata.prb_count));

  always_comb begin
    // A descriptor stored into a context that dies before its answer is refused
    if (match_req_q.cplane) match_outcome = match_live ? match_cplane_outcome_q : RX_CONFLICT;
    else if (!hit) match_outcome = RX_UNMATCHED;
    else if (!accept) match_outcome = RX_DUPLICATE;
    else match_outcome = RX_ACCEPT_U;
  end

  // ENTRY STATE
  // Received count and next PRB are loaded by the store and read only behind
  // a valid entry, so they need no reset.
  always_ff @(posedge clk_i) begin
    if (store) begin
      received_q[req_index] <= '0;
      next_prb_q[req_index] <= st_req_i.start_prb;
    end
    if (accept) begin
      received_q[match_index] <= received + match_req_q.prb_count;
      next_prb_q[match_index] <= PRB_W'(packet_end);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_valid_q <= '0;
      outstanding_q <= '0;
    end else begin
      if (store) begin
        entry_valid_q[st_req_i.slot][req_entry] <= 1'b1;
      end
      for (int s = 0; s < DL_SLOTS; s++) begin
        if (allocate[s]) begin
          entry_valid_q[s] <= '0;
          outstanding_q[s] <= '0;
        end else begin
          outstanding_q[s] <= outstanding_q[s]
              + OUTSTANDING_W'(store && (st_req_i.slot == 2'(s)))
              - OUTSTANDING_W'(complete && (match_req_q.slot == 2'(s)));
        end
      end
    end
  end

  // RESPONSE
  mfh_st_rsp_t st_rsp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      st_rsp_q <= '0;
    end else begin
      st_rsp_q.valid   <= match_req_q.valid && !match_req_q.ul;
      st_rsp_q.outcome <= match_outcome;
    end
  end

  assign st_rsp_o = st_rsp_q;

  // MISSING SECTIONS
  // The outstanding count is kept until the slot is allocated again, so it
  // is still there whichever comes first, the prefetch or the slot change.
  logic [6:0] missing_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      missing_q <= '0;
    end else begin
      missing_q <= play_start_i ? 7'(outstanding_q[play_start_slot_i]) : '0;
    end
  end

  assign missing_o = missing_q;

  logic unused_req;
  assign unused_req = ^{st_req_i.section[SECT_W-1:2], match_req_q.section[SECT_W-1:2], match_req_q.ul,
                       ev_dl_close_i.cfg};

  // ASSERTIONS
  logic [DL_SLOTS-1:0] outstanding_ok;
  logic                symbols_distinct;

  always_comb begin
    symbols_distinct = 1'b1;
    for (int s = 0; s < DL_SLOTS; s++) begin
      outstanding_ok[s] = outstanding_q[s] <= OUTSTANDING_W'(ENTRIES);
      for (int t = s + 1; t < DL_SLOTS; t++) begin
        if (ctx_q[s].valid && ctx_q[t].valid && (ctx_q[s].symbol == ctx_q[t].symbol)) begin
          symbols_distinct = 1'b0;
        end
      end
    end
  end

  `MFH_ASSERT(RequestSlotInRange, !st_req_i.valid || (st_req_i.slot < 2'(DL_SLOTS)), clk_i, rst_ni)
  `MFH_ASSERT(PlayStartSlotInRange, !play_start_i || (play_start_slot_i < 2'(DL_SLOTS)), clk_i,
              rst_ni)
  `MFH_ASSERT(OpenSlotInRange,
              !(ev_dl_open_i.valid && dl_open_ok_i) || (dl_open_slot_i < 2'(DL_SLOTS)), clk_i,
              rst_ni)
  `MFH_ASSERT(OutstandingBound, &outstanding_ok, clk_i, rst_ni)
  `MFH_ASSERT(CompleteWasOutstanding, !complete || (outstanding_q[match_req_q.slot] != '0), clk_i,
              rst_ni)
  `MFH_ASSERT(
      ReceivedWithinCount,
      !accept || ((END_W'(received) + END_W'(match_req_q.prb_count)) <= END_W'(ram_rdata.prb_count)),
      clk_i, rst_ni)
  `MFH_ASSERT(ContextSymbolsDistinct, symbols_distinct, clk_i, rst_ni)
  for (genvar s = 0; s < DL_SLOTS; s++) begin : g_ctx_assert
    `MFH_ASSERT(OpenOnlyWhenValid, !ctx_q[s].open || ctx_q[s].valid, clk_i, rst_ni)
  end

endmodule
