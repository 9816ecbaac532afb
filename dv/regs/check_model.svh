// Configuration check written from the check-code table of the interface specification.

function automatic longint unsigned shortest_span(set_t s, int unsigned j);
  longint unsigned best;
  best = 64'hFFFF_FFFF_FFFF;
  for (int unsigned i = 0; i < 14; i++) begin
    longint unsigned later;
    longint unsigned span;
    if (i + j >= 14) begin
      later = longint'(s[8'h40 + 4 * (i + j - 14)]) + longint'(s[8'h04]);
    end else begin
      later = longint'(s[8'h40 + 4 * (i + j)]);
    end
    span = later - longint'(s[8'h40 + 4 * i]);
    if (span < best) best = span;
  end
  return best;
endfunction

// A cycle counts as 3.125 x 513 / 512 ns, that is 12,825 / 4,096 ns. Every rule that
// compares cycles with time is evaluated in 1/4,096 ns, where both sides are whole.
localparam longint unsigned CYCLE_UNITS = 12825;
localparam longint unsigned NS_UNITS = 4096;

// Clear time of a DL slot in cycles, 3,312 at 275 PRBs and 768 at 64
function automatic longint unsigned clear_cycles();
  return 16 * ((12 * longint'(MAX_PRB_P) + 15) / 16);
endfunction

function automatic int unsigned model_code(set_t s, output int unsigned max_pkt_prbs);
  int unsigned     layers;
  int unsigned     prbs;
  int unsigned     mtu;
  longint unsigned period;
  longint unsigned advance;
  longint unsigned early;
  longint unsigned late;
  longint unsigned lead;
  longint unsigned rate;
  longint unsigned overhead;
  longint unsigned max_deadline;
  longint unsigned min_deadline;
  longint unsigned tx_open;
  longint unsigned start_ns;
  int unsigned     beats;
  longint unsigned k;
  longint unsigned packets;
  longint unsigned bytes;

  layers   = s[8'h00][20:16];
  prbs     = s[8'h00][8:0];
  period   = s[8'h04];
  advance  = s[8'h08];
  early    = s[8'h0C];
  late     = s[8'h10];
  lead     = s[8'h14];
  mtu      = s[8'h18][13:0];
  rate     = s[8'h34][15:0];
  overhead = s[8'h38][7:0];
  tx_open  = s[8'h30];
  max_deadline = 0;
  min_deadline = 64'hFFFF_FFFF;
  for (int unsigned i = 0; i < 16; i++) begin
    if (s[8'h80 + 4 * i] > max_deadline) max_deadline = s[8'h80 + 4 * i];
    if (s[8'h80 + 4 * i] < min_deadline) min_deadline = s[8'h80 + 4 * i];
  end
  max_pkt_prbs = 0;

  if (layers < 1 || layers > 16) return 1;
  if (prbs < 1 || prbs > MAX_PRB_P) return 2;
  if (mtu < 66 || mtu > 9000) return 3;
  if (rate < 1 || rate > 625) return 12;
  for (int unsigned i = 0; i < 13; i++) begin
    if (s[8'h40 + 4 * i] >= s[8'h40 + 4 * (i + 1)]) return 4;
  end
  if (longint'(s[8'h40 + 4 * 13]) >= period) return 4;
  if (lead < 40 || lead > 1000) return 5;
  max_pkt_prbs = (mtu - 18) / 48;
  beats = (32 + 48 * max_pkt_prbs + 63) / 64;
  if (late * NS_UNITS < lead * NS_UNITS + longint'(beats + 16) * CYCLE_UNITS) return 6;
  if (early <= late) return 7;
  k = 12 * prbs;
  // Signed, because the clear and play-out may outlast Tmin(3)
  if (longint'(early * NS_UNITS) >
      longint'(shortest_span(s, 3) * NS_UNITS) - longint'((k + clear_cycles() + 16) * CYCLE_UNITS))
    return 8;
  if (early + advance + max_deadline + 10 >= shortest_span(s, 4)) return 9;
  packets = layers * ((prbs + max_pkt_prbs - 1) / max_pkt_prbs);
  bytes   = layers * prbs * 48 + packets * (32 + overhead);
  // 16 x bytes / rate x cycle > Tmin(1), with rate moved to the right-hand side
  if (16 * bytes * CYCLE_UNITS > shortest_span(s, 1) * rate * NS_UNITS) return 10;
  if (k * CYCLE_UNITS + lead * NS_UNITS > shortest_span(s, 1) * NS_UNITS) return 11;
  // UL_START_LAT is 8 cycles, and their time is rounded up to whole ns
  start_ns = ((7 + longint'(beats)) * CYCLE_UNITS + NS_UNITS - 1) / NS_UNITS;
  if (tx_open + start_ns > min_deadline) return 13;
  return 0;
endfunction

// The reset values pass every rule
function automatic set_t good_set();
  return reset_set();
endfunction

// Evenly spaced offsets, so that every Tmin(j) is j x spacing
function automatic void even_offsets(ref set_t s, input int unsigned spacing);
  for (int unsigned i = 0; i < 14; i++) s[8'h40 + 4 * i] = i * spacing;
  s[8'h04] = 14 * spacing;
endfunction

// Rule 14, while the schedule runs: rule 9 with the larger figures of the active
// and the new set, against the shorter spans of both and across their slot boundary
function automatic int unsigned model_changeover_code(set_t s, set_t active);
  int unsigned     mpp;
  int unsigned     own;
  longint unsigned lead_time;
  longint unsigned deadline;
  longint unsigned limit;
  own = model_code(s, mpp);
  if (own != 0) return own;
  lead_time = longint'(s[8'h0C]) + longint'(s[8'h08]);
  if (longint'(active[8'h0C]) + longint'(active[8'h08]) > lead_time) begin
    lead_time = longint'(active[8'h0C]) + longint'(active[8'h08]);
  end
  deadline = 0;
  for (int unsigned i = 0; i < 16; i++) begin
    if (s[8'h80 + 4 * i] > deadline) deadline = s[8'h80 + 4 * i];
    if (active[8'h80 + 4 * i] > deadline) deadline = active[8'h80 + 4 * i];
  end
  limit = shortest_span(s, 4);
  if (shortest_span(active, 4) < limit) limit = shortest_span(active, 4);
  for (int unsigned i = 10; i < 14; i++) begin
    longint unsigned span;
    span = longint'(active[8'h04]) - longint'(active[8'h40 + 4 * i])
        + longint'(s[8'h40 + 4 * (i - 10)]);
    if (span < limit) limit = span;
  end
  if (lead_time + deadline + 10 >= limit) return 14;
  return 0;
endfunction
