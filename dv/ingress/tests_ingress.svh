  task automatic flush(int extra = 12);
        while ((beat_q.size() != 0) || (send_q.size() != 0)) cycle();
    cycles(extra);
  endtask

  // CHECK 1 AND THE MTU
  task automatic test_format();
    begin_test("ingress_format");
    open_window(0, 100);
    cycles(2);

    // Header-only frames of 32 to 60 bytes are good, anything else is not
    tx(RX_ACCEPT_C, 2, 0, 100, 0, 0, 10, 32);
    tx(RX_ACCEPT_C, 2, 1, 100, 0, 0, 10, 45);
    tx(RX_ACCEPT_C, 2, 2, 100, 0, 0, 10, 60);
    tx(RX_MALFORMED, 2, 3, 100, 0, 0, 10, 31, -2);
    tx(RX_MALFORMED, 2, 3, 100, 1, 0, 10, 61, -2);
    tx(RX_MALFORMED, 2, 3, 100, 2, 0, 10, 100, -2);
    tx(RX_MALFORMED, 3, 3, 100, 2, 0, 10, 61, -2);
    // A malformed frame leaves the sequence alone
    tx(RX_ACCEPT_C, 2, 3, 100, 0, 0, 10, 60);
    tx(RX_MALFORMED, 2, 4, 100, 0, 0, 10, -1, -2, 0, 32'h0800);
    tx(RX_MALFORMED, 0, 5, 100, 0, 0, 10, 60, 0);
    tx(RX_MALFORMED, 4, 5, 100, 0, 0, 10, 60, 0);
    tx(RX_MALFORMED, 5, 5, 100, 0, 0, 10, 60, 0);
    tx(RX_MALFORMED, 255, 5, 100, 0, 0, 10, 60, 0);
    tx(RX_MALFORMED, 2, 16, 100, 0, 0, 10, 60, 0);
    tx(RX_MALFORMED, 1, 200, 100, 0, 0, 4, -1, 0);
    tx(RX_MALFORMED, 2, 6, 100, 0, 0, 0, 60, -2);
    tx(RX_MALFORMED, 1, 6, 100, 0, 0, 0, -1, -2);

    // MTU 9,000: a whole-carrier descriptor, 187-PRB packets only
    tx(RX_ACCEPT_C, 2, 7, 100, 0, 0, 275);
    tx(RX_MALFORMED, 1, 7, 100, 0, 0, 188, -1, -2);
    tx(RX_ACCEPT_U, 1, 7, 100, 0, 0, 187);
    tx(RX_ACCEPT_U, 1, 7, 100, 0, 187, 88);
    flush();

    // MTU 1,500: 30-PRB packets
    m_mtu = 1500;
    cycles(2);
    tx(RX_ACCEPT_C, 2, 8, 100, 0, 0, 275);
    tx(RX_MALFORMED, 1, 8, 100, 0, 0, 31, -1, -2);
    for (int p = 0; p < 9; p++) tx(RX_ACCEPT_U, 1, 8, 100, 0, 30 * p, 30);
    tx(RX_ACCEPT_U, 1, 8, 100, 0, 270, 5);
    flush();

    // Streams 0 to 3 are incomplete, 7 and 8 complete
    play(0);
    cycles(4);
    end_test();
  endtask

  // CHECK 2
  task automatic test_window();
    begin_test("ingress_window");
    m_running = 1'b0;
    cycle();
    tx(RX_EARLY, 2, 0, 5, 0, 0, 1);
    tx(RX_EARLY, 2, 0, 32'h8005, 1, 0, 1);
    flush(2);

    m_running = 1'b1;
    m_next_open = 10;
    cycle();
    tx(RX_EARLY, 2, 1, 10, 0, 0, 1);
    tx(RX_EARLY, 2, 1, 12, 1, 0, 1);
    tx(RX_LATE, 2, 1, 9, 2, 0, 1);
    tx(RX_EARLY, 2, 1, 10 + 32'h7FFF, 3, 0, 1);
    tx(RX_LATE, 2, 1, 10 + 32'h8000, 0, 0, 1);
    flush(2);
    m_next_open_valid = 1'b0;
    cycle();
    tx(RX_EARLY, 2, 1, 3, 0, 0, 1);
    flush(2);
    m_next_open_valid = 1'b1;
    m_next_open = 20;

    // Window open in the cycle of the first beat is inside the window
    tx(RX_EARLY, 2, 2, 20, 0, 0, 1);
    tx(RX_ACCEPT_C, 2, 3, 20, 0, 0, 1);
    open_window(0, 20);
    flush(4);
    tx(RX_UNMATCHED, 1, 0, 20, 3, 0, 1);
    flush(2);

    // Window close in the cycle of the first beat is late
    tx(RX_ACCEPT_C, 2, 4, 20, 0, 0, 1);
    tx(RX_LATE, 2, 5, 20, 0, 0, 1);
    tx(RX_LATE, 1, 0, 20, 0, 0, 1);
    close_window(20);
    flush(4);

    // A symbol that got no slot finds no window
    open_window(2, 21, 16, 275, 1'b0);
    cycles(2);
    tx(RX_LATE, 2, 6, 21, 0, 0, 1);
    flush(2);

    // The late U-plane frame above moved its stream's sequence on
    open_window(1, 22);
    cycles(2);
    tx(RX_ACCEPT_C, 2, 0, 22, 0, 0, 4);
    tx(RX_ACCEPT_U, 1, 0, 22, 0, 0, 4);
    flush();
    end_test();
  endtask

  // CHECK 3 AND THE ORDER OF CHECKS
  task automatic test_range();
    int seq;
    begin_test("ingress_range_order");
    open_window(0, 30, 4, 100);
    cycle();
    open_window(1, 32, 16, 275);
    cycles(2);

    tx(RX_MALFORMED, 2, 4, 30, 0, 0, 1);
    tx(RX_MALFORMED, 2, 3, 30, 0, 90, 11);
    tx(RX_ACCEPT_C, 2, 3, 30, 0, 90, 10);
    // Window before range, range before sequence, sequence before the table
    tx(RX_EARLY, 2, 5, 40, 0, 200, 90);
    seq = peek_seq(2, 4);
    tx(RX_MALFORMED, 2, 4, 30, 1, 0, 1, -1, (seq - 1) & 32'hFFFF);
    tx(RX_DUPLICATE, 2, 3, 30, 2, 0, 1, -1, (peek_seq(2, 3) - 1) & 32'hFFFF);
    tx(RX_ACCEPT_C, 2, 3, 30, 2, 0, 1);
    tx(RX_CONFLICT, 2, 3, 30, 2, 0, 1);

    // Unmatched and range-failed frames still move the sequence on
    tx(RX_UNMATCHED, 1, 5, 32, 0, 0, 2);
    tx(RX_MALFORMED, 1, 5, 30, 0, 0, 2);
    tx(RX_ACCEPT_C, 2, 5, 32, 0, 0, 2);
    tx(RX_ACCEPT_U, 1, 5, 32, 0, 0, 2);
    flush();
    end_test();
  endtask

  // CHECK 4
  task automatic test_sequence();
    begin_test("ingress_sequence");
    open_window(0, 40);
    cycles(2);

    // UL descriptors are not kept, so only the sequence decides them
    tx(RX_ACCEPT_C, 3, 0, 40, 0, 0, 1, -1, 1000);
    tx(RX_ACCEPT_C, 3, 0, 40, 0, 0, 1, -1, 1001);
    tx(RX_DUPLICATE, 3, 0, 40, 0, 0, 1, -1, 1001);
    tx(RX_DUPLICATE, 3, 0, 40, 0, 0, 1, -1, 938);
    tx(RX_ACCEPT_C, 3, 0, 40, 0, 0, 1, -1, 1002);
    tx(RX_OUT_OF_SEQ, 3, 0, 40, 0, 0, 1, -1, 938);
    tx(RX_ACCEPT_C, 3, 0, 40, 0, 0, 1, -1, 939);
    // DU restart
    tx(RX_OUT_OF_SEQ, 3, 0, 40, 0, 0, 1, -1, 0);
    tx(RX_ACCEPT_C, 3, 0, 40, 0, 0, 1, -1, 1);
    tx(RX_ACCEPT_C, 3, 0, 40, 0, 0, 1, -1, 2);
    // Stray number far ahead
    tx(RX_ACCEPT_C, 3, 0, 40, 0, 0, 1, -1, 3);
    tx(RX_OUT_OF_SEQ, 3, 0, 40, 0, 0, 1, -1, 30000);
    tx(RX_OUT_OF_SEQ, 3, 0, 40, 0, 0, 1, -1, 4);
    tx(RX_ACCEPT_C, 3, 0, 40, 0, 0, 1, -1, 5);
    tx(RX_ACCEPT_C, 3, 0, 40, 0, 0, 1, -1, 6);
    tx(RX_OUT_OF_SEQ, 3, 0, 40, 0, 0, 1, -1, 9);
    tx(RX_ACCEPT_C, 3, 0, 40, 0, 0, 1, -1, 10);
    tx(RX_DUPLICATE, 3, 0, 40, 0, 0, 1, -1, 65535);
    // Wrap of the 16-bit number
    tx(RX_ACCEPT_C, 3, 1, 40, 0, 0, 1, -1, 65534);
    tx(RX_ACCEPT_C, 3, 1, 40, 0, 0, 1, -1, 65535);
    tx(RX_ACCEPT_C, 3, 1, 40, 0, 0, 1, -1, 0);
    tx(RX_DUPLICATE, 3, 1, 40, 0, 0, 1, -1, 65535);
    tx(RX_ACCEPT_C, 3, 1, 40, 0, 0, 1, -1, 1);
    // Message types keep their own numbers
    tx(RX_ACCEPT_C, 2, 2, 40, 0, 0, 1, -1, 500);
    tx(RX_ACCEPT_C, 3, 2, 40, 0, 0, 1, -1, 7);
    tx(RX_ACCEPT_C, 2, 2, 40, 1, 0, 1, -1, 501);
    tx(RX_ACCEPT_C, 3, 3, 40, 0, 0, 1, -1, 32'h1234);
    flush(2);
    // One stream, one-beat frames in consecutive cycles
    tx(RX_ACCEPT_C, 3, 4, 40, 0, 0, 1, -1, 10);
    tx(RX_ACCEPT_C, 3, 4, 40, 0, 0, 1, -1, 11);
    tx(RX_DUPLICATE, 3, 4, 40, 0, 0, 1, -1, 11);
    tx(RX_ACCEPT_C, 3, 4, 40, 0, 0, 1, -1, 12);
    tx(RX_OUT_OF_SEQ, 3, 4, 40, 0, 0, 1, -1, 200);
    tx(RX_ACCEPT_C, 3, 4, 40, 0, 0, 1, -1, 201);
    tx(RX_DUPLICATE, 3, 4, 40, 0, 0, 1, -1, 138);
    tx(RX_OUT_OF_SEQ, 3, 4, 40, 0, 0, 1, -1, 137);
    flush();
    end_test();
  endtask

  // CHECK 5
  task automatic test_descriptor();
    begin_test("ingress_descriptor");
    open_window(0, 50);
    cycle();
    open_window(1, 51);
    cycles(2);

    tx(RX_ACCEPT_C, 2, 0, 50, 5, 10, 20);
    tx(RX_CONFLICT, 2, 0, 50, 9, 10, 20);
    tx(RX_CONFLICT, 2, 0, 50, 5, 10, 20);
    tx(RX_UNMATCHED, 1, 0, 50, 9, 10, 5);
    tx(RX_UNMATCHED, 1, 0, 50, 6, 10, 5);
    tx(RX_UNMATCHED, 1, 0, 50, 5, 5, 5);
    tx(RX_UNMATCHED, 1, 0, 50, 5, 25, 6);
    tx(RX_ACCEPT_U, 1, 0, 50, 5, 10, 5);
    // A repeated packet is a duplicate, a gap leaves the section short
    tx(RX_DUPLICATE, 1, 0, 50, 5, 10, 5);
    tx(RX_DUPLICATE, 1, 0, 50, 5, 12, 3);
    tx(RX_ACCEPT_U, 1, 0, 50, 5, 15, 5);
    tx(RX_ACCEPT_U, 1, 0, 50, 5, 25, 5);
    tx(RX_DUPLICATE, 1, 0, 50, 5, 20, 5);
    tx(RX_ACCEPT_C, 2, 0, 51, 5, 0, 8);
    tx(RX_ACCEPT_U, 1, 0, 51, 5, 0, 8);
    tx(RX_ACCEPT_C, 2, 1, 50, 0, 0, 4);
    tx(RX_ACCEPT_C, 2, 2, 50, 3, 100, 2);
    tx(RX_ACCEPT_U, 1, 2, 50, 3, 100, 2);
    // Overlapping descriptors of different entries both take data
    tx(RX_ACCEPT_C, 2, 2, 50, 0, 99, 4);
    tx(RX_ACCEPT_U, 1, 2, 50, 0, 99, 4);
    flush();

    play(0);
    cycles(3);
    play(1);
    cycles(3);
    tx(RX_LATE, 1, 0, 50, 5, 30, 1);
    open_window(0, 53);
    cycles(2);
    tx(RX_UNMATCHED, 1, 0, 53, 5, 10, 5);
    tx(RX_ACCEPT_C, 2, 0, 53, 5, 10, 5);
    tx(RX_ACCEPT_U, 1, 0, 53, 5, 10, 5);
    flush();
    play(0);
    cycles(3);
    end_test();
  endtask

  // LENGTH AT THE LAST BEAT
  task automatic test_length();
    begin_test("ingress_length");
    open_window(0, 60);
    cycles(2);

    tx(RX_ACCEPT_C, 2, 0, 60, 0, 0, 40);
    tx(RX_ACCEPT_C, 2, 1, 60, 0, 0, 10);
    tx(RX_ACCEPT_C, 2, 2, 60, 0, 0, 10);
    tx(RX_ACCEPT_U, 1, 0, 60, 0, 0, 10);
    // One beat short, rows before the last beat stay
    tx(RX_MALFORMED, 1, 0, 60, 0, 10, 10, 32 + 480 - 64);
    // The table took the short frame's PRBs
    tx(RX_DUPLICATE, 1, 0, 60, 0, 10, 10);
    tx(RX_MALFORMED, 1, 0, 60, 0, 20, 10, 32 + 480 + 64);
    tx(RX_MALFORMED, 1, 0, 60, 0, 30, 10, 32 + 480 - 1);
    tx(RX_ACCEPT_U, 1, 1, 60, 0, 0, 1);
    tx(RX_MALFORMED, 1, 1, 60, 0, 1, 1, 64);
    tx(RX_MALFORMED, 1, 1, 60, 0, 2, 2, 200);
    tx(RX_MALFORMED, 1, 1, 60, 0, 4, 1, 81);
    tx(RX_ACCEPT_U, 1, 2, 60, 0, 0, 10);
    // Length decides before the window
    tx(RX_MALFORMED, 1, 3, 99, 0, 0, 10, 100);
    flush();
    end_test();
  endtask

  // EMPTY LAST BEAT
  task automatic test_empty_last_beat();
    wire_frame f;
    begin_test("ingress_empty_last_beat");
    open_window(0, 65);
    cycles(2);

    // 32 + 48 x count is a whole number of beats for counts of 2 mod 4
    tx(RX_ACCEPT_C, 2, 0, 65, 0, 0, 275);
    for (int count = 2; count <= 14; count += 4) begin
      f = empty_end(build(1, 0, 65, 0, 12 * count, count, next_seq(1, 0)));
      f.want = int'(RX_ACCEPT_U);
      send(f);
    end
    f = empty_end(build(1, 0, 65, 0, 186, 14, next_seq(1, 0)));
    f.want = int'(RX_ACCEPT_U);
    send(f, 0, 50);

    // A length that does not fit is malformed whichever beat is empty
    f = empty_end(build(1, 0, 65, 0, 200, 2, next_seq(1, 0), 64));
    f.want = int'(RX_MALFORMED);
    send(f);
    f = empty_end(build(1, 0, 65, 0, 210, 2, next_seq(1, 0), 192));
    f.want = int'(RX_MALFORMED);
    send(f);
    tx(RX_ACCEPT_U, 1, 0, 65, 0, 220, 3);

    // A header-only frame with an empty last beat is 64 bytes long
    f = empty_end(build(2, 1, 65, 0, 0, 10, next_seq(2, 1), 64));
    f.want = int'(RX_MALFORMED);
    send(f);
    tx(RX_ACCEPT_C, 2, 1, 65, 0, 0, 10, 60, -2);
    tx(RX_ACCEPT_U, 1, 1, 65, 0, 0, 10);
    flush();
    end_test();
  endtask

  // ONE-BEAT FRAMES EVERY CYCLE
  task automatic test_back_to_back();
    begin_test("ingress_back_to_back");
    open_window(0, 70);
    cycle();
    open_window(1, 71);
    cycles(2);

    for (int stream = 0; stream < 16; stream++) begin
      for (int section = 0; section < 4; section++) begin
        tx(RX_ACCEPT_C, 2, stream, 70, section, section, 1);
      end
    end
    tx(RX_CONFLICT, 2, 0, 70, 0, 0, 1);
    // Descriptor and packet of one entry in consecutive cycles
    tx(RX_ACCEPT_C, 2, 0, 71, 0, 0, 20);
    tx(RX_ACCEPT_U, 1, 0, 71, 0, 0, 2);
    tx(RX_ACCEPT_U, 1, 0, 71, 0, 2, 1);
    tx(RX_ACCEPT_U, 1, 0, 71, 0, 3, 1);
    tx(RX_DUPLICATE, 1, 0, 71, 0, 3, 1);
    tx(RX_UNMATCHED, 1, 1, 71, 0, 0, 1);
    tx(RX_ACCEPT_C, 2, 1, 71, 0, 0, 1);
    tx(RX_ACCEPT_U, 1, 1, 71, 0, 0, 1);

    // Mixed one-beat frames, decided by the model alone
    for (int i = 0; i < 200; i++) begin
      int kind = $urandom_range(5);
      int stream = $urandom_range(15);
      case (kind)
        0: send(build(2, stream, 71, $urandom_range(255), $urandom_range(200), $urandom_range(75, 1),
                      next_seq(2, stream)));
        1: send(build(3, stream, 71, 0, 0, 1, next_seq(3, stream)));
        2: send(build(2, stream, 71, 0, 0, 1, next_seq(2, stream), 61));
        3: send(build(2, stream, 72 + $urandom_range(3), 0, 0, 1, next_seq(2, stream)));
        4: send(build(2, stream, 60 + $urandom_range(9), 0, 0, 1, next_seq(2, stream)));
        default: send(build(3, stream, 71, 0, 0, 1, $urandom_range(32'hFFFF)));
      endcase
    end
    flush();
    play(0);
    cycles(3);
    play(1);
    cycles(3);
    end_test();
  endtask

  // UNDERRUN
  task automatic test_underrun();
    begin_test("ingress_underrun");
    open_window(0, 80);
    cycle();
    open_window(1, 81);
    cycles(2);
    tx(RX_ACCEPT_C, 2, 0, 80, 0, 0, 275);
    tx(RX_ACCEPT_C, 2, 0, 81, 0, 0, 275);
    tx(RX_ACCEPT_C, 2, 1, 81, 0, 0, 275);
    flush();

    // The slot leaves RECEIVING under a 141-beat packet
    tx(RX_ACCEPT_U, 1, 0, 80, 0, 0, 187);
    cycles(40);
    set_slot(0, SLOT_PLAYING);
    flush();
    exp_underrun = 1;

    // Whole packets, then one cut, then one whose slot has gone
    tx(RX_ACCEPT_U, 1, 0, 81, 0, 0, 187);
    tx(RX_ACCEPT_U, 1, 0, 81, 0, 187, 88);
    tx(RX_ACCEPT_U, 1, 1, 81, 0, 0, 187);
    flush();
    tx(RX_ACCEPT_U, 1, 1, 81, 0, 187, 88);
    cycles(30);
    set_slot(1, SLOT_CLEAR);
    flush();
    exp_underrun = 2;
        tx(RX_LATE, 1, 0, 80, 0, 0, 10);
    tx(RX_LATE, 1, 1, 81, 0, 0, 10);
    flush();
    end_test();
  endtask

  // A packet stalled by the MAC while its slot is played, cleared and given
  // to a later symbol. Its tail must not land in the new symbol.
  task automatic test_stalled_packet();
    wire_frame f;
    begin_test("ingress_stalled_packet");
    open_window(2, 82, 2, 16);
    cycles(2);
    tx(RX_ACCEPT_C, 2, 0, 82, 0, 0, 16);
    flush();
    f = build(1, 0, 82, 0, 0, 16, next_seq(1, 0));
    f.want = int'(RX_ACCEPT_U);
    send(f, 0, 0, 5, 400);
    cycles(30);
    close_window(82);
    cycles(5);
    play(2);
    cycles(5);
    set_slot(2, SLOT_CLEAR);
    cycles(50);
    set_slot(2, SLOT_FREE);
    cycles(5);
    open_window(2, 85, 2, 16);
    cycles(5);
    exp_underrun = 1;
    flush();
        // The new symbol takes its own traffic on the same slot and layer
    tx(RX_ACCEPT_C, 2, 0, 85, 0, 0, 16);
    tx(RX_ACCEPT_U, 1, 0, 85, 0, 0, 16);
    tx(RX_ACCEPT_C, 2, 1, 85, 0, 0, 16);
    flush();

    // After a backward time step the same symbol number can get the same
    // slot again, so only the watch during the stall can cut the tail.
    f = build(1, 1, 85, 0, 0, 16, next_seq(1, 1));
    f.want = int'(RX_ACCEPT_U);
    send(f, 0, 0, 5, 300);
    cycles(30);
    set_slot(2, SLOT_CLEAR);
    cycles(20);
    set_slot(2, SLOT_FREE);
    cycles(5);
    open_window(2, 85, 2, 16);
    cycles(5);
    exp_underrun = 2;
    flush();
    end_test();
  endtask

  // A slot abandoned between a frame's first beat and its table lookup
  task automatic test_lookup_race();
    begin_test("ingress_lookup_race");
    open_window(0, 110);
    cycle();
    open_window(1, 111);
    cycles(2);
    tx(RX_ACCEPT_C, 2, 0, 110, 0, 0, 20);
    tx(RX_ACCEPT_C, 2, 0, 111, 0, 0, 20);
    flush();
    // The slot leaves RECEIVING 2 cycles after the packet's first beat and in
    // the cycle of the descriptor's, which then finds its window closed
    tx(RX_UNMATCHED, 1, 0, 110, 0, 0, 2);
    tx(RX_LATE, 2, 1, 110, 0, 0, 2);
    cycle();
    set_slot(0, SLOT_CLEAR);
    flush();
    // Abandoned after the lookup, the packet is accepted and cut
    tx(RX_ACCEPT_U, 1, 0, 111, 0, 0, 20);
    cycles(7);
    set_slot(1, SLOT_CLEAR);
    exp_underrun = 1;
    flush();
    end_test();
  endtask

  // A slot that leaves RECEIVING d cycles after a frame's first beat: up to
  // 4 the frame is refused at the table, from 5 on it is decided as usual and
  // an accepted packet is cut.
  task automatic test_abandon_offsets();
    int symbol = 120;
    int underruns = 0;
    begin_test("ingress_abandon_offsets");
    for (int d = 1; d <= 9; d++) begin
      for (int kind = 0; kind < 2; kind++) begin
        bit uplane = kind == 0;
        mfh_rx_outcome_e want;
        if (uplane) want = (d <= 4) ? RX_UNMATCHED : RX_ACCEPT_U;
        else want = (d <= 4) ? RX_CONFLICT : RX_ACCEPT_C;
        open_window(0, symbol);
        cycles(2);
        if (uplane) begin
          tx(RX_ACCEPT_C, 2, 3, symbol, 1, 0, 40);
          flush();
          tx(want, 1, 3, symbol, 1, 0, 40);
        end else begin
          tx(want, 2, 3, symbol, 1, 0, 40);
        end
        // The first beat is taken in the next cycle, and a slot change
        // requested now takes effect one cycle after its request
        if (d == 1) begin
          set_slot(0, SLOT_CLEAR);
          cycle();
        end else begin
          cycle();
          cycles(d - 2);
          set_slot(0, SLOT_CLEAR);
        end
        if (uplane && (d >= 5)) underruns++;
        flush(24);
        set_slot(0, SLOT_FREE);
        cycles(2);
        symbol++;
      end
    end
    exp_underrun = underruns;
    end_test();
  endtask

  // A packet held back by the MAC is counted in the cycle its slot is taken,
  // long before its tail comes
  task automatic test_stalled_count_cycle();
    wire_frame f;
    int count_before;
    begin_test("ingress_stalled_count_cycle");
    open_window(1, 130, 16, 100);
    cycles(2);
    tx(RX_ACCEPT_C, 2, 2, 130, 0, 0, 100);
    flush();
    f = build(1, 2, 130, 0, 0, 100, next_seq(1, 2));
    f.want = int'(RX_ACCEPT_U);
    send(f, 0, 0, 20, 600);
    cycles(60);
    count_before = seen_underrun;
    set_slot(1, SLOT_PLAYING);
    cycles(4);
    if (seen_underrun != count_before + 1) error("stalled packet not counted at its cut");
    cycles(100);
    if (seen_underrun != count_before + 1) error("stalled packet counted twice");
    exp_underrun = 1;
    flush();
    end_test();
  endtask

  // UL DESCRIPTORS
  task automatic test_ul_cplane();
    begin_test("ingress_ul_cplane");
    open_window(0, 90);
    cycles(2);
    tx(RX_ACCEPT_C, 3, 0, 90, 0, 0, 20);
    tx(RX_ACCEPT_C, 3, 0, 90, 0, 0, 20);
    tx(RX_UNMATCHED, 1, 0, 90, 0, 0, 2);
    tx(RX_ACCEPT_C, 2, 0, 90, 0, 0, 20);
    tx(RX_ACCEPT_C, 3, 0, 90, 4, 0, 275);
    tx(RX_MALFORMED, 3, 0, 90, 4, 0, 276);
    flush();
    end_test();
  endtask

  // RESET
  task automatic test_reset();
    wire_frame f;
    int tail_beats;
    begin_test("ingress_reset");
    // A frame in the first cycle after reset
    tx(RX_EARLY, 2, 0, 100, 0, 0, 1);
    cycle();
    if (!tready) error("tready low in the first cycle after reset");
    open_window(0, 100);
    cycles(2);
    tx(RX_ACCEPT_C, 2, 0, 100, 1, 0, 275);
    flush();

    // Reset under a long packet. The MAC goes on with the tail, which is
    // then a frame of its own.
    f = build(1, 0, 100, 1, 0, 187, next_seq(1, 0));
    send(f);
    cycles(50);
    tail_beats = beats_of(f.length) - 50;
    do_reset(3);
    begin
      wire_frame tail = new;
      tail.id = frame_count++;
      tail.want = int'(RX_MALFORMED);
      tail.length = f.length - 64 * (beats_of(f.length) - tail_beats);
      tail.bytes = new[64 * tail_beats];
      foreach (tail.bytes[i]) tail.bytes[i] = f.bytes[64 * (beats_of(f.length) - tail_beats) + i];
      // Keep the tail's stray header clear of a good EtherType
      tail.bytes[12] = 8'h00;
      send(tail);
    end
    // Sequence numbers and descriptors are forgotten
    open_window(2, 100);
    tx(RX_ACCEPT_C, 2, 0, 100, 1, 0, 275, -1, 12345);
    tx(RX_ACCEPT_U, 1, 0, 100, 1, 0, 20, -1, 777);
    flush();

    // Reset with nothing in flight, traffic in the first cycle after it
    do_reset(2);
    tx(RX_EARLY, 3, 0, 5, 0, 0, 1);
    tx(RX_EARLY, 1, 0, 5, 0, 0, 1);
    flush();
    end_test();
  endtask

  // RANDOM TRAFFIC
  typedef struct {
    bit sent;
    int section;
    int start;
    int count;
    int next_prb;
  } gen_desc_t;

  gen_desc_t gen_desc[DL_SLOTS][64];
  bit        gen_open[DL_SLOTS];
  int        gen_symbol[DL_SLOTS];
  int        gen_layers[DL_SLOTS];
  int        gen_prbs[DL_SLOTS];

  function automatic int pick_seq(int msg, int stream);
    int r = $urandom_range(99);
    if (r < 96) return next_seq(msg, stream);
    if (r < 98) return (peek_seq(msg, stream) - $urandom_range(70, 1)) & 32'hFFFF;
    return $urandom_range(32'hFFFF);
  endfunction

  function automatic void random_frame(int base, int newest, int max_pkt);
    int open_slots[$];
    int slot;
    int r = $urandom_range(99);
    int gap = ($urandom_range(1) == 0) ? 0 : $urandom_range(4, 1);
    int stream;
    int entry;

    foreach (gen_open[s]) if (gen_open[s]) open_slots.push_back(s);
    if ((open_slots.size() == 0) || (r < 4)) begin
      int symbol = (base + newest + $urandom_range(6) - 3) & 32'hFFFF;
      stream = $urandom_range(15);
      send(build(2, stream, symbol, 0, 0, 1, next_seq(2, stream)), gap, 5);
      return;
    end
    slot = open_slots[$urandom_range(open_slots.size() - 1)];
    stream = ($urandom_range(19) == 0) ? $urandom_range(15) : $urandom_range(gen_layers[slot] - 1);

    if (r < 7) begin
      // Malformed in one of several ways
      case ($urandom_range(3))
        0: send(build(2, stream, gen_symbol[slot], 0, 0, 1, 0, 70), gap, 5);
        1: send(build(1, stream, gen_symbol[slot], 0, 0, max_pkt + 1, 0), gap, 5);
        2: send(build(7, stream, gen_symbol[slot], 0, 0, 1, 0), gap, 5);
        default: send(build(2, stream, gen_symbol[slot], 0, 0, 0, 0), gap, 5);
      endcase
    end else if ((r < 35) || (r < 70 && !gen_desc[slot][stream*4].sent)) begin
      int section = $urandom_range(255);
      int start = $urandom_range(gen_prbs[slot] - 1);
      int count = $urandom_range(gen_prbs[slot] - start, 1);
      if ($urandom_range(29) == 0) count++;
      entry = stream * 4 + (section & 3);
      if (!gen_desc[slot][entry].sent) begin
        gen_desc[slot][entry] = '{1'b1, section, start, count, start};
      end
      send(build(2, stream, gen_symbol[slot], section, start, count, pick_seq(2, stream)), gap, 5);
    end else if (r < 38) begin
      send(build(3, stream, gen_symbol[slot], $urandom_range(255), 0, 1, pick_seq(3, stream)), gap, 5);
    end else begin
      int tries = 0;
      entry = stream * 4 + $urandom_range(3);
      while ((!gen_desc[slot][entry].sent
              || (gen_desc[slot][entry].next_prb >= gen_desc[slot][entry].start
                  + gen_desc[slot][entry].count)) && (tries < 8)) begin
        entry = $urandom_range(63);
        tries++;
      end
      if (!gen_desc[slot][entry].sent) begin
        send(build(1, stream, gen_symbol[slot], 0, 0, 1, pick_seq(1, stream)), gap, 5);
      end else begin
        gen_desc_t d = gen_desc[slot][entry];
        int left = d.start + d.count - d.next_prb;
        int start = d.next_prb;
        int count;
        int length = -1;
        int p = $urandom_range(99);
        wire_frame f;
        stream = entry / 4;
        if (left <= 0) left = 1;
        count = $urandom_range((left < 24) ? left : 24, 1);
        if ($urandom_range(19) == 0) count = left;
        if (count > max_pkt) count = max_pkt;
        if (p < 4) start = (start > 2) ? start - 2 : start;
        else if (p < 8) start = start + 1;
        if (p >= 4) gen_desc[slot][entry].next_prb = start + count;
        if ($urandom_range(49) == 0) length = 32 + 48 * count + $urandom_range(40) - 20;
        f = build(1, stream, gen_symbol[slot], d.section, start, count, pick_seq(1, stream), length);
        if ((f.length % 64 == 0) && ($urandom_range(3) == 0)) f = empty_end(f);
        send(f, gap, 5);
      end
    end
  endfunction

  task automatic test_random(string name, int symbols, int mtu, bit full_size);
    int period = 500;
    int base = $urandom_range(32'hFFFF);
    int max_pkt = (mtu - 18) / 48;
    int total = period * (symbols + 3);
    begin_test(name);
    m_mtu = mtu;
    m_next_open = base;
    foreach (gen_open[s]) gen_open[s] = 1'b0;
    for (int t = 0; t < total; t++) begin
      int n = t / period;
      int phase = t % period;
      // Window open, close, prefetch and slot release of each symbol
      if ((phase == 0) && (n < symbols)) begin
        int slot = n % DL_SLOTS;
        gen_layers[slot] = full_size ? 16 : $urandom_range(16, 1);
        gen_prbs[slot] = full_size ? 275 : $urandom_range(275, 1);
        gen_symbol[slot] = (base + n) & 32'hFFFF;
        gen_open[slot] = 1'b1;
        for (int e = 0; e < 64; e++) gen_desc[slot][e].sent = 1'b0;
        open_window(slot, base + n, gen_layers[slot], gen_prbs[slot]);
      end
      if ((phase == 250) && (n >= 2) && (n - 2 < symbols)) begin
        close_window(base + n - 2);
        gen_open[(n - 2) % DL_SLOTS] = 1'b0;
      end
      if ((phase == 450) && (n >= 2) && (n - 2 < symbols)) play((n - 2) % DL_SLOTS);
      if ((phase == 460) && (n >= 2) && (n - 2 < symbols)) set_slot((n - 2) % DL_SLOTS, SLOT_CLEAR);
      if ((phase == 490) && (n >= 2) && (n - 2 < symbols)) set_slot((n - 2) % DL_SLOTS, SLOT_FREE);
      if ((beat_q.size() + send_q.size() < 3) && (n < symbols + 2)) random_frame(base, n, max_pkt);
      cycle();
    end
    end_test();
  endtask

  task automatic run_tests();
    test_format();
    test_window();
    test_range();
    test_sequence();
    test_descriptor();
    test_length();
    test_empty_last_beat();
    test_back_to_back();
    test_underrun();
    test_stalled_packet();
    test_lookup_race();
    test_abandon_offsets();
    test_stalled_count_cycle();
    test_ul_cplane();
    test_reset();
    test_random("ingress_random_full", 24, 9000, 1'b1);
    test_random("ingress_random_mtu1500", 24, 1500, 1'b0);
    test_random("ingress_random_mixed", 24, 9000, 1'b0);
  endtask
