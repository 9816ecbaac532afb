// Shared types, widths and constants of the Mevagissey-FH fronthaul scheduler.
package mfh_pkg;

  // SIZES
  parameter int unsigned MAX_PRB = 275;
  parameter int unsigned LAYERS = 16;
  parameter int unsigned LANES = 16;  // REs per beat, also banks per slot
  parameter int unsigned RE_W = 32;  // 16-bit I low, 16-bit Q high
  parameter int unsigned BEAT_W = LANES * RE_W;
  parameter int unsigned KEEP_W = BEAT_W / 8;
  parameter int unsigned RE_PER_PRB = 12;
  parameter int unsigned PRB_BYTES = 48;
  parameter int unsigned HDR_BYTES = 32;
  parameter int unsigned HDR_LANES = HDR_BYTES / 4;  // first payload RE sits in lane 8
  parameter int unsigned DL_SLOTS = 3;
  parameter int unsigned UL_SLOTS = 2;
  parameter int unsigned UL_CONTEXTS = 4;
  parameter int unsigned SYMBOLS_PER_SLOT = 14;
  parameter int unsigned SECTIONS_PER_STREAM = 4;  // section[1:0] selects the entry
  parameter int unsigned MAX_MTU = 9000;
  parameter int unsigned MIN_MTU = 66;
  parameter int unsigned TIME_LATENCY = 6;  // cycles from time_ns_i to block time
  parameter int unsigned STEP_HOLDOFF_NS = 11000;  // first window after a step or enable
  parameter int unsigned CTB_WR_LAT = 2;  // wr_valid_i to wr_discard_o, cycles

  // WIDTHS
  parameter int unsigned LAYER_W = $clog2(LAYERS);
  parameter int unsigned LAYER_CNT_W = $clog2(LAYERS + 1);
  parameter int unsigned PRB_W = $clog2(MAX_PRB + 1);
  parameter int unsigned MAX_K = RE_PER_PRB * MAX_PRB;
  parameter int unsigned K_W = $clog2(MAX_K + 1);
  parameter int unsigned KS_W = K_W + 1;  // signed row start, may be negative
  parameter int unsigned ROW_WORDS = (MAX_K + LANES - 1) / LANES;  // W = 207
  parameter int unsigned BANK_DEPTH = LAYERS * ROW_WORDS;  // 3,312
  parameter int unsigned BANK_AW = $clog2(BANK_DEPTH);
  parameter int unsigned SYM_W = 16;
  parameter int unsigned SEQ_W = 16;
  parameter int unsigned SECT_W = 8;
  parameter int unsigned TIME_W = 64;
  parameter int unsigned DELTA_W = 32;  // window and deadline differences
  parameter int unsigned SLOT_NUM_W = 32;
  parameter int unsigned SYM_IDX_W = 4;
  parameter int unsigned MTU_W = 14;
  parameter int unsigned CNT_W = 32;
  parameter int unsigned SEQ_DUP_SPAN = 64;  // duplicates lie at most this far behind

  // APB
  parameter int unsigned APB_AW = 12;
  parameter int unsigned APB_DW = 32;

  // HEADER
  // Byte 0 is the first byte on the wire and sits in tdata[7:0]. Multi-byte
  // fields are big-endian, as on the wire.
  parameter int unsigned HDR_OFS_DA = 0;
  parameter int unsigned HDR_OFS_SA = 6;
  parameter int unsigned HDR_OFS_ETYPE = 12;
  parameter int unsigned HDR_OFS_MSG = 14;
  parameter int unsigned HDR_OFS_STREAM = 15;
  parameter int unsigned HDR_OFS_SYMBOL = 16;
  parameter int unsigned HDR_OFS_SECTION = 18;
  parameter int unsigned HDR_OFS_START = 20;
  parameter int unsigned HDR_OFS_COUNT = 22;
  parameter int unsigned HDR_OFS_SEQ = 24;
  parameter logic [15:0] ETYPE_DEFAULT = 16'h88B5;
  parameter int unsigned CTRL_FRAME_MIN = 32;
  parameter int unsigned CTRL_FRAME_MAX = 60;

  typedef enum logic [7:0] {
    MSG_DL_UPLANE = 8'h01,
    MSG_DL_CPLANE = 8'h02,
    MSG_UL_CPLANE = 8'h03,
    MSG_UL_UPLANE = 8'h04
  } mfh_msg_e;

  // Header fields as parsed from the first beat
  typedef struct packed {
    logic [47:0] dst_mac;
    logic [47:0] src_mac;
    logic [15:0] ethertype;
    logic [7:0] msg;
    logic [7:0] stream;
    logic [SYM_W-1:0] symbol;
    logic [SECT_W-1:0] section;
    logic [15:0] start_prb;
    logic [15:0] prb_count;
    logic [SEQ_W-1:0] seq;
  } mfh_hdr_t;

  // Extract the header from the first beat of a frame
  function automatic mfh_hdr_t hdr_unpack(input logic [BEAT_W-1:0] beat);
    mfh_hdr_t hdr;
    for (int b = 0; b < 6; b++) begin
      hdr.dst_mac[8*(5-b)+:8] = beat[8*(HDR_OFS_DA+b)+:8];
      hdr.src_mac[8*(5-b)+:8] = beat[8*(HDR_OFS_SA+b)+:8];
    end
    hdr.ethertype = {beat[8*HDR_OFS_ETYPE+:8], beat[8*(HDR_OFS_ETYPE+1)+:8]};
    hdr.msg = beat[8*HDR_OFS_MSG+:8];
    hdr.stream = beat[8*HDR_OFS_STREAM+:8];
    hdr.symbol = {beat[8*HDR_OFS_SYMBOL+:8], beat[8*(HDR_OFS_SYMBOL+1)+:8]};
    hdr.section = beat[8*HDR_OFS_SECTION+:8];
    hdr.start_prb = {beat[8*HDR_OFS_START+:8], beat[8*(HDR_OFS_START+1)+:8]};
    hdr.prb_count = {beat[8*HDR_OFS_COUNT+:8], beat[8*(HDR_OFS_COUNT+1)+:8]};
    hdr.seq = {beat[8*HDR_OFS_SEQ+:8], beat[8*(HDR_OFS_SEQ+1)+:8]};
    return hdr;
  endfunction

  // Place a header into the low 32 bytes of a beat, reserved bytes zero
  function automatic logic [BEAT_W-1:0] hdr_pack(input mfh_hdr_t hdr);
    logic [BEAT_W-1:0] beat;
    beat = '0;
    for (int b = 0; b < 6; b++) begin
      beat[8*(HDR_OFS_DA+b)+:8] = hdr.dst_mac[8*(5-b)+:8];
      beat[8*(HDR_OFS_SA+b)+:8] = hdr.src_mac[8*(5-b)+:8];
    end
    beat[8*HDR_OFS_ETYPE+:8] = hdr.ethertype[15:8];
    beat[8*(HDR_OFS_ETYPE+1)+:8] = hdr.ethertype[7:0];
    beat[8*HDR_OFS_MSG+:8] = hdr.msg;
    beat[8*HDR_OFS_STREAM+:8] = hdr.stream;
    beat[8*HDR_OFS_SYMBOL+:8] = hdr.symbol[15:8];
    beat[8*(HDR_OFS_SYMBOL+1)+:8] = hdr.symbol[7:0];
    beat[8*HDR_OFS_SECTION+:8] = hdr.section;
    beat[8*HDR_OFS_START+:8] = hdr.start_prb[15:8];
    beat[8*(HDR_OFS_START+1)+:8] = hdr.start_prb[7:0];
    beat[8*HDR_OFS_COUNT+:8] = hdr.prb_count[15:8];
    beat[8*(HDR_OFS_COUNT+1)+:8] = hdr.prb_count[7:0];
    beat[8*HDR_OFS_SEQ+:8] = hdr.seq[15:8];
    beat[8*(HDR_OFS_SEQ+1)+:8] = hdr.seq[7:0];
    return beat;
  endfunction

  // SLOT STATES
  // DL ring: CLEAR, FREE, RECEIVING, PLAYING, CLEAR. UL ring: FREE, FILLING, FULL, FREE.
  typedef enum logic [2:0] {
    SLOT_FREE = 3'd0,
    SLOT_CLEAR = 3'd1,
    SLOT_RECEIVING = 3'd2,
    SLOT_PLAYING = 3'd3,
    SLOT_FILLING = 3'd4,
    SLOT_FULL = 3'd5
  } mfh_slot_state_e;

  // INGRESS OUTCOMES
  // Exactly one outcome per received frame
  typedef enum logic [3:0] {
    RX_ACCEPT_U = 4'd0,
    RX_ACCEPT_C = 4'd1,
    RX_MALFORMED = 4'd2,
    RX_EARLY = 4'd3,
    RX_LATE = 4'd4,
    RX_DUPLICATE = 4'd5,
    RX_OUT_OF_SEQ = 4'd6,
    RX_UNMATCHED = 4'd7,
    RX_CONFLICT = 4'd8
  } mfh_rx_outcome_e;

  // Sequence state index: message type by stream
  typedef enum logic [1:0] {
    SEQ_DL_U = 2'd0,
    SEQ_DL_C = 2'd1,
    SEQ_UL_C = 2'd2
  } mfh_seq_class_e;

  // CONFIGURATION
  // Per-symbol fields, carried with each symbol from the generator on
  typedef struct packed {
    logic [LAYER_CNT_W-1:0] layers;  // 1 to 16
    logic [PRB_W-1:0] prbs;  // 1 to MAX_PRB_P of the build
  } mfh_sym_cfg_t;

  // One register set, shadow or active
  typedef struct packed {
    logic [LAYER_CNT_W-1:0] layers;
    logic [PRB_W-1:0] prbs;
    logic [DELTA_W-1:0] slot_period_ns;
    logic [SYMBOLS_PER_SLOT-1:0][DELTA_W-1:0] sym_offset_ns;
    logic [DELTA_W-1:0] playout_advance_ns;
    logic [DELTA_W-1:0] rx_early_ns;
    logic [DELTA_W-1:0] rx_late_ns;
    logic [DELTA_W-1:0] prefetch_lead_ns;
    logic [MTU_W-1:0] mtu;
    logic [15:0] ethertype;
    logic [47:0] dst_mac;
    logic [47:0] src_mac;
    logic [DELTA_W-1:0] ul_tx_open_ns;
    logic [LAYERS-1:0][DELTA_W-1:0] ul_deadline_ns;
    logic [15:0] pacer_rate;  // 1/16 byte per cycle
    logic [7:0] pacer_overhead;  // bytes per packet
  } mfh_cfg_t;

  // Values derived once per commit
  typedef struct packed {
    logic [PRB_W-1:0] max_pkt_prbs;  // floor((MTU - 18) / 48)
  } mfh_cfg_derived_t;

  // TIMEBASE EVENTS
  // Every event is asserted in the cycle before its instant is reached, so a
  // register loaded from it changes on the exact cycle of the instant.
  typedef struct packed {
    logic valid;
    logic [SYM_W-1:0] symbol;
    mfh_sym_cfg_t cfg;
  } mfh_sym_ev_t;

  // Counter events, one pulse or count per cycle each
  typedef struct packed {
    logic rx_frame;
    logic rx_accept_u;
    logic rx_accept_c;
    logic rx_malformed;
    logic rx_early;
    logic rx_late;
    logic rx_duplicate;
    logic rx_out_of_seq;
    logic rx_unmatched;
    logic rx_conflict;
    logic [6:0] dl_missing;  // sections, counted at prefetch
    logic [1:0] dl_underrun;  // packets, a cut and a discard can meet in one cycle
    logic [2:0] abandoned;  // symbols
    logic dl_played;
    logic time_step;
  } mfh_dl_cnt_ev_t;

  // DL context as seen by the ingress, one per DL slot
  typedef struct packed {
    logic valid;  // allocated at window open, freed at prefetch
    logic open;  // receive window open
    logic [SYM_W-1:0] symbol;
    mfh_sym_cfg_t cfg;
  } mfh_dl_ctx_t;

  // Section table request from the ingress, one per frame that reaches check 5
  typedef struct packed {
    logic valid;
    logic cplane;  // store a descriptor, else match a U-plane packet
    logic ul;  // UL C-plane descriptor
    logic [1:0] slot;  // DL context
    logic [SYM_W-1:0] symbol;  // checked against the context, which may have been freed
    logic [LAYER_W-1:0] stream;
    logic [SECT_W-1:0] section;
    logic [PRB_W-1:0] start_prb;
    logic [PRB_W-1:0] prb_count;
  } mfh_st_req_t;

  // Section table answer, a fixed number of cycles after the request
  typedef struct packed {
    logic valid;
    mfh_rx_outcome_e outcome;  // accept, conflict, unmatched or duplicate
  } mfh_st_rsp_t;

  // UPLINK
  parameter int unsigned UL_CTX_W = $clog2(UL_CONTEXTS);
  parameter int unsigned UL_ENTRIES = LAYERS * SECTIONS_PER_STREAM;  // per context
  parameter int unsigned UL_ENTRY_W = $clog2(UL_ENTRIES);
  parameter int unsigned UL_START_LAT = 8;  // packet start to its first beat, tready high
  parameter int unsigned UL_CHOICE_LAT = 16;  // eligibility changes seen within this
  parameter int unsigned FRAME_BYTES_W = 14;  // up to 9,032 bytes
  parameter int unsigned FRAME_BEATS_W = 8;  // up to 142 beats
  parameter int unsigned PACER_W = 18;  // bucket in 1/16 byte, holds one largest charge

  // UL context as seen by the scheduler and the egress
  typedef struct packed {
    logic valid;  // allocated at window open, not yet freed
    logic full;  // every column in its slot, sections may be sent
    logic [1:0] slot;  // UL slot, meaningful while full
    logic [SYM_W-1:0] symbol;
    logic [TIME_W-1:0] start_ns;  // S(n)
    mfh_sym_cfg_t cfg;
  } mfh_ul_ctx_t;

  // Static fields of one UL descriptor, kept in RAM
  typedef struct packed {
    logic [SECT_W-1:0] section;
    logic [PRB_W-1:0]  start_prb;
    logic [PRB_W-1:0]  prb_count;
  } mfh_ul_desc_t;

  // One UL packet, handed from the scheduler to the egress at its start
  typedef struct packed {
    logic [UL_CTX_W-1:0] ctx;
    logic [1:0] slot;
    logic [LAYER_W-1:0] stream;
    logic [SYM_W-1:0] symbol;
    logic [SECT_W-1:0] section;
    logic [PRB_W-1:0] start_prb;
    logic [PRB_W-1:0] prb_count;
  } mfh_ul_pkt_t;

  // UL counter events, one cycle each
  typedef struct packed {
    logic ul_incomplete;  // combiner symbols discarded or overlong
    logic [6:0] ul_late;  // sections
    logic [6:0] ul_overrun;  // sections
    logic ul_packet;  // good frames sent
    logic [FRAME_BYTES_W-1:0] ul_bytes;  // their bytes
    logic ul_killed;  // frames ended with tuser
  } mfh_ul_cnt_ev_t;

  // HELPERS
  // Serial comparison of symbol numbers: a is at or after b
  function automatic logic sym_at_or_after(input logic [SYM_W-1:0] a, input logic [SYM_W-1:0] b);
    logic [SYM_W-1:0] diff;
    diff = a - b;
    return ~diff[SYM_W-1];
  endfunction

  // Allocation answer of a slot ring. mfh_top forms the DL answer from the
  // ring's registered free flag with this same rule.
  function automatic logic ring_alloc_ok(input logic alloc, input logic abandon,
                                         input logic alloc_free);
    return alloc && !abandon && alloc_free;
  endfunction

  // Slots an abandon takes from a ring, from its occupancy
  function automatic logic [2:0] ring_abandon_count(input logic abandon,
                                                    input logic [2:0] occupancy);
    return abandon ? occupancy : 3'd0;
  endfunction

endpackage
