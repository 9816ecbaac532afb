package ctb_model_pkg;

  import mfh_pkg::*;

  localparam int MODEL_LANES = 16;
  localparam int WR_LAT = CTB_WR_LAT;
  localparam int RD_BANK_LAT = 2;  // request accepted to its bank-enable cycle

  typedef logic [RE_W-1:0] re_t;
  typedef re_t lanes_t[MODEL_LANES];

  typedef struct {
    longint                 cycle;
    int                     slot;
    int                     layer;
    int                     k;
    logic [MODEL_LANES-1:0] lane_en;
    lanes_t                 data;
  } access_t;

  typedef struct {
    lanes_t data;
    bit     known[MODEL_LANES];
    bit     discard;
    longint issue_cycle;
  } beat_t;

  class ctb_model;
    int slots;
    bit dl;  // row writes, column reads, clear engine
    int max_k;
    int clear_cycles;

    mfh_slot_state_e state[4];
    logic [SYM_W-1:0] symbol[4];
    int clear_count[4];
    int pointer;
    bit ready;

    // Element store and whether the element holds a value this model knows
    re_t mem[][][];
    bit known[][][];

    access_t writes[$];
    access_t reads[$];
    beat_t expected[$];
    longint cycle;

    // Statistics
    longint writes_landed;
    longint writes_discarded;
    longint reads_discarded;
    longint unknown_lanes;

    function new(int slots, bit dl, int max_k, int clear_cycles);
      this.slots        = slots;
      this.dl           = dl;
      this.max_k        = max_k;
      this.clear_cycles = clear_cycles;
      mem               = new[slots];
      known             = new[slots];
      for (int s = 0; s < slots; s++) begin
        mem[s]   = new[MODEL_LANES];
        known[s] = new[MODEL_LANES];
        for (int l = 0; l < MODEL_LANES; l++) begin
          mem[s][l]   = new[max_k];
          known[s][l] = new[max_k];
        end
      end
      reset();
    endfunction

    function mfh_slot_state_e fill_state();
      return dl ? SLOT_RECEIVING : SLOT_FILLING;
    endfunction

    function mfh_slot_state_e drain_state();
      return dl ? SLOT_PLAYING : SLOT_FULL;
    endfunction

    function bit occupied(int s);
      return state[s] == fill_state() || state[s] == drain_state();
    endfunction

    // Contents survive a reset. A DL slot is cleared afterwards, an UL slot
    // keeps whatever it held.
    function void reset();
      for (int s = 0; s < 4; s++) begin
        state[s]       = (s < slots && dl) ? SLOT_CLEAR : SLOT_FREE;
        symbol[s]      = '0;
        clear_count[s] = 0;
      end
      pointer = 0;
      ready   = 0;
      writes.delete();
      reads.delete();
      expected.delete();
      cycle = 0;
      for (int s = 0; s < slots; s++) begin
        if (dl) zero_slot(s);
      end
    endfunction

    function void forget_all();
      for (int s = 0; s < slots; s++)
      for (int l = 0; l < MODEL_LANES; l++) for (int k = 0; k < max_k; k++) known[s][l][k] = 0;
    endfunction

    function void zero_slot(int s);
      for (int l = 0; l < MODEL_LANES; l++) begin
        for (int k = 0; k < max_k; k++) begin
          mem[s][l][k]   = '0;
          known[s][l][k] = 1;
        end
      end
    endfunction

    // PREDICTIONS FOR THE CURRENT CYCLE
    function bit alloc_ok(bit alloc, bit abandon);
      return alloc && !abandon && ready && state[pointer] == SLOT_FREE;
    endfunction

    function int abandoned(bit abandon);
      int count = 0;
      if (abandon) for (int s = 0; s < slots; s++) if (occupied(s)) count++;
      return count;
    endfunction

    function bit wr_discard();
      foreach (writes[i]) begin
        if (writes[i].cycle == cycle - WR_LAT) begin
          return !(writes[i].slot < slots && state[writes[i].slot] == fill_state());
        end
      end
      return 0;
    endfunction

    // ELEMENT MAPPING
    function void apply_write(access_t w);
      for (int lane = 0; lane < MODEL_LANES; lane++) begin
        int l;
        int k;
        if (!w.lane_en[lane]) continue;
        l = dl ? w.layer : lane;
        k = dl ? w.k + lane : w.k;
        if (k < 0 || k >= max_k) continue;
        mem[w.slot][l][k]   = w.data[lane];
        known[w.slot][l][k] = 1;
      end
    endfunction

    function beat_t read_beat(access_t r, bit discard);
      beat_t beat;
      beat.discard     = discard;
      beat.issue_cycle = r.cycle;
      for (int lane = 0; lane < MODEL_LANES; lane++) begin
        int l;
        int k;
        l = dl ? lane : r.layer;
        k = dl ? r.k : r.k + lane;
        beat.data[lane] = '0;
        beat.known[lane] = 1;
        if (discard || k < 0 || k >= max_k) beat.data[lane] = '0;
        else if (known[r.slot][l][k]) beat.data[lane] = mem[r.slot][l][k];
        else beat.known[lane] = 0;
      end
      return beat;
    endfunction

    // ONE CLOCK EDGE
    function void step(bit alloc, logic [SYM_W-1:0] alloc_symbol, bit advance, int advance_slot,
                       bit release_slot_valid, int release_slot, bit abandon, bit wr_valid,
                       access_t wr, bit rd_accept, access_t rd);
      mfh_slot_state_e next[4];
      bit grant;
      bit allocated;

      allocated = alloc_ok(alloc, abandon);

      // Accesses reaching their bank-enable cycle now
      while (writes.size() > 0 && writes[0].cycle == cycle - WR_LAT) begin
        access_t w = writes.pop_front();
        if (w.slot < slots && state[w.slot] == fill_state()) begin
          apply_write(w);
          writes_landed++;
        end else begin
          writes_discarded++;
        end
      end
      while (reads.size() > 0 && reads[0].cycle == cycle - RD_BANK_LAT) begin
        access_t r = reads.pop_front();
        grant = r.slot < slots && state[r.slot] == drain_state();
        if (!grant) reads_discarded++;
        expected.push_back(read_beat(r, !grant));
      end

      if (wr_valid) begin
        wr.cycle = cycle;
        writes.push_back(wr);
      end
      if (rd_accept) begin
        rd.cycle = cycle;
        reads.push_back(rd);
      end

      // Ring
      for (int s = 0; s < slots; s++) next[s] = state[s];
      for (int s = 0; s < slots; s++) begin
        if (abandon && occupied(s)) begin
          next[s] = dl ? SLOT_CLEAR : SLOT_FREE;
        end else if (release_slot_valid && release_slot == s && occupied(s)) begin
          next[s] = dl ? SLOT_CLEAR : SLOT_FREE;
        end else if (advance && advance_slot == s && state[s] == fill_state()) begin
          next[s] = drain_state();
        end else if (allocated && pointer == s) begin
          next[s]   = fill_state();
          symbol[s] = alloc_symbol;
        end else if (state[s] == SLOT_CLEAR) begin
          if (clear_count[s] == clear_cycles - 1) next[s] = SLOT_FREE;
        end
      end

      begin
        bit any_clear = 0;
        for (int s = 0; s < slots; s++) if (state[s] == SLOT_CLEAR) any_clear = 1;
        if (!any_clear) ready = 1;
      end
      if (allocated) pointer = (pointer + 1) % slots;

      for (int s = 0; s < slots; s++) begin
        if (next[s] == SLOT_CLEAR && state[s] != SLOT_CLEAR) begin
          // Nothing can reach a slot while it clears, so zero it at once
          zero_slot(s);
          clear_count[s] = 0;
        end else if (state[s] == SLOT_CLEAR) begin
          clear_count[s]++;
        end
        state[s] = next[s];
      end
      cycle++;
    endfunction

  endclass

endpackage
