`ifndef MFH_TB_MAX_PRB
`define MFH_TB_MAX_PRB 275
`endif

package mfh_top_tb_cfg_pkg;

  // BUILD SIZE
  // MAX_PRB_P of the block under test, and the DL slot clear time it gives
  localparam int unsigned TB_MAX_PRB = `MFH_TB_MAX_PRB;
  localparam int CLEAR_CYCLES = 16 * ((12 * TB_MAX_PRB + 15) / 16);

  // A cycle of the configuration check in PTP ns, 3.125 x 513 / 512, as a
  // fraction over CHECK_DEN. The margin covers PTP time up to 1,953 ppm fast.
  localparam longint CHECK_NUM = 12825;
  localparam longint CHECK_DEN = 4096;

  // REGISTER MAP
  localparam int unsigned A_ID = 'h000;
  localparam int unsigned A_CTRL = 'h004;
  localparam int unsigned A_STATUS = 'h008;
  localparam int unsigned A_APPLIED_SLOT = 'h00C;
  localparam int unsigned A_IRQ_STATUS = 'h010;
  localparam int unsigned A_IRQ_ENABLE = 'h014;
  localparam int unsigned A_CHECK_CODE = 'h018;
  localparam int unsigned A_MAX_PKT_PRBS = 'h01C;
  localparam int unsigned A_SHADOW = 'h100;
  localparam int unsigned A_ACTIVE = 'h200;
  localparam int unsigned A_COUNTER = 'h300;
  localparam int unsigned ID_VALUE = 32'h4D46_4801;

  localparam int unsigned CFG_WORDS = 48;  // 0x100 to 0x1BC
  localparam int unsigned W_CARRIER = 0;
  localparam int unsigned W_SLOT_PERIOD = 1;
  localparam int unsigned W_PLAYOUT_ADVANCE = 2;
  localparam int unsigned W_RX_EARLY = 3;
  localparam int unsigned W_RX_LATE = 4;
  localparam int unsigned W_PREFETCH_LEAD = 5;
  localparam int unsigned W_MTU = 6;
  localparam int unsigned W_ETHERTYPE = 7;
  localparam int unsigned W_MAC_DA_LO = 8;
  localparam int unsigned W_MAC_DA_HI = 9;
  localparam int unsigned W_MAC_SA_LO = 10;
  localparam int unsigned W_MAC_SA_HI = 11;
  localparam int unsigned W_UL_TX_OPEN = 12;
  localparam int unsigned W_PACER_RATE = 13;
  localparam int unsigned W_PACER_OVERHEAD = 14;
  localparam int unsigned W_SYM_OFFSET = 16;
  localparam int unsigned W_UL_DEADLINE = 32;

  localparam int unsigned CTRL_ENABLE = 1;
  localparam int unsigned CTRL_COMMIT = 2;
  localparam int unsigned STATUS_RUNNING = 1;
  localparam int unsigned STATUS_BUSY = 2;
  localparam int unsigned STATUS_READY = 4;
  localparam int unsigned IRQ_APPLIED = 1;
  localparam int unsigned IRQ_REFUSED = 2;
  localparam int unsigned IRQ_TIME_STEP = 4;

  // COUNTERS
  localparam int unsigned NUM_COUNTERS = 21;
  localparam int unsigned C_RX_FRAMES = 0;
  localparam int unsigned C_RX_ACCEPT_U = 1;
  localparam int unsigned C_RX_ACCEPT_C = 2;
  localparam int unsigned C_RX_MALFORMED = 3;
  localparam int unsigned C_RX_EARLY = 4;
  localparam int unsigned C_RX_LATE = 5;
  localparam int unsigned C_RX_DUPLICATE = 6;
  localparam int unsigned C_RX_OUT_OF_SEQ = 7;
  localparam int unsigned C_RX_UNMATCHED = 8;
  localparam int unsigned C_RX_CONFLICT = 9;
  localparam int unsigned C_DL_MISSING = 10;
  localparam int unsigned C_DL_UNDERRUN = 11;
  localparam int unsigned C_ABANDONED = 12;
  localparam int unsigned C_DL_PLAYED = 13;
  localparam int unsigned C_TIME_STEPS = 14;
  localparam int unsigned C_UL_INCOMPLETE = 15;
  localparam int unsigned C_UL_LATE = 16;
  localparam int unsigned C_UL_OVERRUN = 17;
  localparam int unsigned C_UL_PACKETS = 18;
  localparam int unsigned C_UL_BYTES = 19;
  localparam int unsigned C_UL_KILLED = 20;
  localparam int unsigned UL_START_LAT_CYCLES = 8;

  function automatic string counter_name(int unsigned c);
    string names[NUM_COUNTERS] = '{
        "RX_FRAMES",
        "RX_ACCEPT_U",
        "RX_ACCEPT_C",
        "RX_MALFORMED",
        "RX_EARLY",
        "RX_LATE",
        "RX_DUPLICATE",
        "RX_OUT_OF_SEQ",
        "RX_UNMATCHED",
        "RX_CONFLICT",
        "DL_MISSING",
        "DL_UNDERRUN",
        "ABANDONED",
        "DL_PLAYED",
        "TIME_STEPS",
        "UL_INCOMPLETE",
        "UL_LATE",
        "UL_OVERRUN",
        "UL_PACKETS",
        "UL_BYTES",
        "UL_KILLED"
    };
    return names[c];
  endfunction

  // Offsets of 30 kHz normal cyclic prefix, the reset table
  function automatic longint unsigned normal_cp_offset(int unsigned i);
    longint unsigned table_ns[14] = '{
        0,
        36198,
        71875,
        107552,
        143229,
        178906,
        214583,
        250260,
        285937,
        321614,
        357291,
        392968,
        428645,
        464322
    };
    return table_ns[i];
  endfunction

  // Word index of a shadow address, -1 when the address is not a register
  function automatic int cfg_word(int unsigned offset);
    int word;
    word = int'(offset / 4);
    if (word == 15 || word == 30 || word == 31 || word >= int'(CFG_WORDS)) return -1;
    return word;
  endfunction

  // Implemented bits of a configuration word
  function automatic logic [31:0] cfg_mask(int unsigned word);
    case (word)
      W_CARRIER: return 32'h001F_01FF;
      W_MTU: return 32'h0000_3FFF;
      W_ETHERTYPE, W_MAC_DA_HI, W_MAC_SA_HI, W_PACER_RATE: return 32'h0000_FFFF;
      W_PACER_OVERHEAD: return 32'h0000_00FF;
      default: return 32'hFFFF_FFFF;
    endcase
  endfunction

  // ONE REGISTER SET
  class tb_cfg;
    logic [31:0] w[CFG_WORDS];

    function new();
      set_reset();
    endfunction

    function void set_reset();
      foreach (w[i]) w[i] = '0;
      w[W_CARRIER] = 32'h0010_0000 | 32'(TB_MAX_PRB);
      w[W_SLOT_PERIOD] = 500000;
      w[W_PLAYOUT_ADVANCE] = 15000;
      w[W_RX_EARLY] = 60000;
      w[W_RX_LATE] = 2000;
      w[W_PREFETCH_LEAD] = 50;
      w[W_MTU] = 9000;
      w[W_ETHERTYPE] = 32'h88B5;
      w[W_PACER_RATE] = 625;
      w[W_PACER_OVERHEAD] = 24;
      for (int i = 0; i < 14; i++) w[W_SYM_OFFSET+i] = 32'(normal_cp_offset(i));
      for (int s = 0; s < 16; s++) w[W_UL_DEADLINE+s] = 50000;
    endfunction

    function tb_cfg copy();
      tb_cfg c = new();
      c.w = w;
      return c;
    endfunction

    function int unsigned prbs();
      return int'(w[W_CARRIER][8:0]);
    endfunction
    function int unsigned layers();
      return int'(w[W_CARRIER][20:16]);
    endfunction
    function int unsigned k_res();
      return 12 * prbs();
    endfunction
    function longint unsigned period();
      return longint'(w[W_SLOT_PERIOD]);
    endfunction
    function longint unsigned offset(int unsigned i);
      return longint'(w[W_SYM_OFFSET+i]);
    endfunction
    function longint unsigned pa();
      return longint'(w[W_PLAYOUT_ADVANCE]);
    endfunction
    function longint unsigned rx_early();
      return longint'(w[W_RX_EARLY]);
    endfunction
    function longint unsigned rx_late();
      return longint'(w[W_RX_LATE]);
    endfunction
    function longint unsigned lead();
      return longint'(w[W_PREFETCH_LEAD]);
    endfunction
    function int unsigned mtu();
      return int'(w[W_MTU][13:0]);
    endfunction
    function int unsigned ethertype();
      return int'(w[W_ETHERTYPE][15:0]);
    endfunction
    function int unsigned max_pkt_prbs();
      if (mtu() < 18) return 0;
      return (mtu() - 18) / 48;
    endfunction

    function void set_carrier(int unsigned prb_count, int unsigned layer_count);
      w[W_CARRIER] = (32'(layer_count) << 16) | 32'(prb_count);
    endfunction

    // Evenly spaced offsets with a slot of 14 symbols
    function void set_even(longint unsigned spacing_ns);
      for (int i = 0; i < 14; i++) w[W_SYM_OFFSET+i] = 32'(i * spacing_ns);
      w[W_SLOT_PERIOD] = 32'(14 * spacing_ns);
    endfunction

    // Shortest distance from a symbol start to the start j symbols later
    function longint tmin(int unsigned j);
      longint best = -1;
      for (int i = 0; i < 14; i++) begin
        longint unsigned a, b;
        a = offset(i);
        b = offset((i + j) % 14) + period() * ((i + j) / 14);
        if (best < 0 || longint'(b - a) < best) best = longint'(b - a);
      end
      return best;
    endfunction

    function longint unsigned max_deadline();
      longint unsigned m = 0;
      for (int s = 0; s < 16; s++) if (longint'(w[W_UL_DEADLINE+s]) > m) m = longint'(w[W_UL_DEADLINE+s]);
      return m;
    endfunction

    // Rule 9 from the last symbols of the active set into this one
    function bit changeover_fails(tb_cfg active);
      longint x, d, t, span;
      x = longint'(rx_early() + pa());
      if (longint'(active.rx_early() + active.pa()) > x) x = longint'(active.rx_early() + active.pa());
      d = longint'(max_deadline());
      if (longint'(active.max_deadline()) > d) d = longint'(active.max_deadline());
      t = tmin(4);
      if (active.tmin(4) < t) t = active.tmin(4);
      for (int i = 10; i <= 13; i++) begin
        span = longint'(active.period()) - longint'(active.offset(i)) + longint'(offset(i - 10));
        if (span < t) t = span;
      end
      return x + d + 10 >= t;
    endfunction

    // First failing rule of the configuration check, zero when it passes.
    // Code 14 needs the active set and applies only while the schedule runs.
    // With nominal set, a cycle counts 3.125 ns, rule 2 takes 275 PRBs and
    // rule 8 a clear of 3,312 cycles. The bench prints that code beside the
    // real one where they differ, and checks nothing against it.
    function int check_code(tb_cfg active = null, bit nominal = 0);
      longint unsigned l, p, k, beats, packets, bytes, max_deadline, min_deadline;
      longint num, den, start_ns;
      int unsigned mpp;
      num = nominal ? 25 : CHECK_NUM;
      den = nominal ? 8 : CHECK_DEN;
      l = layers();
      p = prbs();
      if (l < 1 || l > 16) return 1;
      if (p < 1 || p > (nominal ? 275 : TB_MAX_PRB)) return 2;
      if (mtu() < 66 || mtu() > 9000) return 3;
      if (w[W_PACER_RATE][15:0] < 1 || w[W_PACER_RATE][15:0] > 625) return 12;
      for (int i = 1; i < 14; i++) if (offset(i) <= offset(i - 1)) return 4;
      if (offset(13) >= period()) return 4;
      if (lead() < 40 || lead() > 1000) return 5;
      mpp   = max_pkt_prbs();
      beats = (32 + 48 * longint'(mpp) + 63) / 64;
      if (den * longint'(rx_late()) < den * longint'(lead()) + num * longint'(beats + 16)) return 6;
      if (rx_early() <= rx_late()) return 7;
      k = 12 * p;
      if (den * longint'(rx_early()) >
          den * tmin(3) - num * longint'(k + (nominal ? 3312 : CLEAR_CYCLES) + 16))
        return 8;
      max_deadline = 0;
      for (int s = 0; s < 16; s++)
      if (longint'(w[W_UL_DEADLINE+s]) > max_deadline) max_deadline = longint'(w[W_UL_DEADLINE+s]);
      if (rx_early() + pa() + max_deadline + 10 >= longint'(tmin(4))) return 9;
      packets = l * ((p + mpp - 1) / mpp);
      bytes   = l * p * 48 + packets * (32 + longint'(w[W_PACER_OVERHEAD][7:0]));
      if (16 * num * longint'(bytes) > den * tmin(1) * longint'(w[W_PACER_RATE][15:0])) return 10;
      if (num * longint'(k) + den * longint'(lead()) > den * tmin(1)) return 11;
      min_deadline = longint'(w[W_UL_DEADLINE]);
      for (int s = 1; s < 16; s++)
      if (longint'(w[W_UL_DEADLINE+s]) < min_deadline) min_deadline = longint'(w[W_UL_DEADLINE+s]);
      start_ns = (num * longint'(longint'(UL_START_LAT_CYCLES) + beats - 1) + den - 1) / den;
      if (longint'(w[W_UL_TX_OPEN]) + start_ns > longint'(min_deadline)) return 13;
      if (active != null && changeover_fails(active)) return 14;
      return 0;
    endfunction
  endclass

endpackage
