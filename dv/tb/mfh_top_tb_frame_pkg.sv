package mfh_top_tb_frame_pkg;
  import mfh_pkg::*;

  // EtherType of frames built without an explicit one
  int unsigned frame_ethertype = 'h88B5;

  // One frame as the MAC model sends it
  class tb_frame;
    logic [BEAT_W-1:0] data[$];
    logic [KEEP_W-1:0] keep_last;
    int start_cycle;  // earliest cycle of the first beat
    bit exact;  // first beat in exactly start_cycle
    int gap_pct;  // chance of an idle cycle before a beat
    int pause_beat;  // beat held back for pause_cycles
    int pause_cycles;
    string label;

    function new();
      start_cycle = 0;
      exact = 0;
      gap_pct = 0;
      pause_beat = -1;
      pause_cycles = 0;
      keep_last = '1;
    endfunction

    function int bytes();
      return 64 * (data.size() - 1) + $countones(keep_last);
    endfunction
  endclass

  function automatic logic [KEEP_W-1:0] keep_of(int unsigned count);
    logic [KEEP_W-1:0] keep;
    keep = '0;
    for (int b = 0; b < int'(KEEP_W); b++) keep[b] = (b < int'(count));
    return keep;
  endfunction

  function automatic mfh_hdr_t make_header(
      int unsigned msg, int unsigned stream, int unsigned symbol, int unsigned section,
      int unsigned start, int unsigned count, int unsigned seq, int unsigned ethertype);
    mfh_hdr_t h;
    h.dst_mac = 48'h02_00_00_00_00_01;
    h.src_mac = 48'h02_00_00_00_00_02;
    h.ethertype = 16'(ethertype);
    h.msg = 8'(msg);
    h.stream = 8'(stream);
    h.symbol = 16'(symbol);
    h.section = 8'(section);
    h.start_prb = 16'(start);
    h.prb_count = 16'(count);
    h.seq = 16'(seq);
    return h;
  endfunction

  // U-plane frame, RE j of the packet in lane (j + 8) mod 16 of beat (j + 8) / 16.
  // length_adjust moves the frame length away from 32 + 48 x count.
  function automatic tb_frame uplane(int unsigned stream, int unsigned symbol, int unsigned section,
                                     int unsigned start, int unsigned count, int unsigned seq,
                                     int length_adjust = 0, int unsigned ethertype = 0,
                                     int unsigned msg = 1);
    tb_frame f;
    int bytes, beats, res;
    logic [BEAT_W-1:0] beat;
    f = new();
    if (ethertype == 0) ethertype = frame_ethertype;
    bytes = 32 + 48 * int'(count) + length_adjust;
    if (bytes < 1) bytes = 1;
    beats = (bytes + 63) / 64;
    res   = (bytes - 32) / 4;
    for (int m = 0; m < beats; m++) begin
      beat = (m == 0) ?
          hdr_pack(make_header(msg, stream, symbol, section, start, count, seq, ethertype)) : '0;
      for (int lane = (m == 0 ? 8 : 0); lane < 16; lane++) begin
        int j = 16 * m + lane - 8;
        if (j < res) beat[32*lane+:32] = $urandom();
      end
      f.data.push_back(beat);
    end
    f.keep_last = keep_of(bytes - 64 * (beats - 1));
    f.label = $sformatf("U s%0d sym%0d sec%0d prb%0d+%0d seq%0d", stream, symbol, section, start,
                        count, seq);
    return f;
  endfunction

  // Header-only frame, padded to 60 bytes by the MAC unless told otherwise
  function automatic tb_frame cplane(int unsigned msg, int unsigned stream, int unsigned symbol,
                                     int unsigned section, int unsigned start, int unsigned count,
                                     int unsigned seq, int unsigned bytes = 60,
                                     int unsigned ethertype = 0);
    tb_frame f;
    logic [BEAT_W-1:0] beat;
    int beats;
    f = new();
    if (ethertype == 0) ethertype = frame_ethertype;
    beats = (int'(bytes) + 63) / 64;
    for (int m = 0; m < beats; m++) begin
      beat = (m == 0) ?
          hdr_pack(make_header(msg, stream, symbol, section, start, count, seq, ethertype)) : '0;
      f.data.push_back(beat);
    end
    f.keep_last = keep_of(bytes - 64 * (beats - 1));
    f.label = $sformatf("C%0d s%0d sym%0d sec%0d prb%0d+%0d seq%0d", msg, stream, symbol, section,
                        start, count, seq);
    return f;
  endfunction

endpackage
