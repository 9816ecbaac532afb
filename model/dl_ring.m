-- DL slot ring with its write and read pipelines, one rule per clock cycle.

const
  SLOTS: 3;
  NSYM: 7;            -- symbol labels, more than can be live at once
  K: 3;               -- beats per symbol
  QCAP: 3;            -- read requests in flight plus buffered beats
  WLAT: 2;            -- write stages from the ingress decision to the banks
  CLEAR_CYCLES: 3;    -- longer than the write pipeline, as the real clear is
  LEAD: 3;            -- prefetch to play-out, cycles
  TBMAX: 3;           -- symbols live in the timebase
  BEATS: 2;           -- payload beats per packet

type
  slot_t: 0..SLOTS-1;
  sym_t: scalarset(NSYM);  -- labels only, order is kept by the timebase list
  kind_t: enum {ZERO, GARBAGE, OWNED};
  data_t: record
    kind: kind_t;
    tag: sym_t;                -- OWNED only, the symbol that wrote the word
  end;
  beat_t: record
    data: data_t;
    sym: sym_t;                -- symbol and RE the read was issued for
    k: 0..K-1;
  end;
  entry_t: 0..TBMAX-1;
  state_t: enum {S_CLEAR, S_FREE, S_RECEIVING, S_PLAYING};
  phase_t: enum {OPENED, CLOSED, FETCHED};
  play_t: enum {IDLE, FILL, SEND};
  mac_t: enum {M_IDLE, M_HDR, M_BEAT};

  slot_rec: record
    state: state_t;
    sym: sym_t;                -- S_RECEIVING and S_PLAYING only
    clear_count: 0..CLEAR_CYCLES;  -- S_CLEAR only
    cell: data_t;
  end;

  entry_rec: record
    sym: sym_t;
    phase: phase_t;
    lead: 0..LEAD;             -- FETCHED only
  end;

  write_rec: record
    valid: boolean;
    slot: slot_t;
    tag: sym_t;
  end;

  read_rec: record
    valid: boolean;
    slot: slot_t;
    sym: sym_t;
    k: 0..K-1;
  end;

var
  -- TIMEBASE
  tb_n: 0..TBMAX;
  tb: array [entry_t] of entry_rec;
  tb_hold: boolean;           -- after a step no window opens until every slot is S_FREE

  -- RING
  slot: array [slot_t] of slot_rec;
  alloc_ptr: slot_t;

  -- INGRESS
  pkt_active: boolean;
  pkt_slot: slot_t;
  pkt_sym: sym_t;
  pkt_left: 0..BEATS;
  pkt_cut: boolean;
  wpipe: array [0..WLAT-1] of write_rec;

  -- CTB READ PATH
  rd_stage: read_rec;         -- request between address and bank read
  rq_n: 0..QCAP;
  rq: array [0..QCAP-1] of beat_t;

  -- PLAY-OUT
  pst: play_t;
  pslot: slot_t;
  psym: sym_t;
  issued: 0..K;
  taken: 0..K;
  drop: 0..2*QCAP;
  guard_pending: boolean;
  guard_slot: slot_t;

function in_use(s: sym_t): boolean;
begin
  for i: entry_t do
    if i < tb_n then
      if tb[i].sym = s then return true; endif;
    endif;
  endfor;
  for i: slot_t do
    if slot[i].state = S_RECEIVING | slot[i].state = S_PLAYING then
      if slot[i].sym = s then return true; endif;
    endif;
    if slot[i].cell.kind = OWNED then
      if slot[i].cell.tag = s then return true; endif;
    endif;
  endfor;
  if pkt_active then
    if pkt_sym = s then return true; endif;
  endif;
  for i: 0..WLAT-1 do
    if wpipe[i].valid then
      if wpipe[i].tag = s then return true; endif;
    endif;
  endfor;
  if pst != IDLE then
    if psym = s then return true; endif;
  endif;
  if rd_stage.valid then
    if rd_stage.sym = s then return true; endif;
  endif;
  for i: 0..QCAP-1 do
    if i < rq_n then
      if rq[i].sym = s then return true; endif;
      if rq[i].data.kind = OWNED then
        if rq[i].data.tag = s then return true; endif;
      endif;
    endif;
  endfor;
  return false;
end;

function first_phase(p: phase_t): 0..TBMAX;
begin
  for i: entry_t do
    if i < tb_n then
      if tb[i].phase = p then return i; endif;
    endif;
  endfor;
  return TBMAX;
end;

function find_slot(s: sym_t; st: state_t): 0..SLOTS;
begin
  for i: slot_t do
    if slot[i].state = st then
      if slot[i].sym = s then return i; endif;
    endif;
  endfor;
  return SLOTS;
end;

procedure drop_head();
begin
  for i: entry_t do
    if i + 1 < tb_n then
      tb[i] := tb[i + 1];
    endif;
  endfor;
  tb_n := tb_n - 1;
  undefine tb[tb_n];
end;

procedure pop_beat(var d: beat_t);
begin
  d := rq[0];
  for i: 0..QCAP-1 do
    if i + 1 < rq_n then
      rq[i] := rq[i + 1];
    endif;
  endfor;
  rq_n := rq_n - 1;
  undefine rq[rq_n];
end;

procedure set_idle();
begin
  pst := IDLE;
  undefine pslot;
  undefine psym;
  undefine issued;
  undefine taken;
end;

ruleset op: boolean; cl: boolean; pf: boolean; po: boolean; st: boolean;
        mac: mac_t; hdr: entry_t do
rule "cycle"
  -- legal input combinations
  (st -> !op & !cl & !pf & !po) &
  (op -> tb_n < TBMAX & !tb_hold) &
  (cl -> first_phase(OPENED) < TBMAX) &
  (pf -> first_phase(CLOSED) < TBMAX) &
  (po -> tb_n > 0 & tb[0].phase = FETCHED & tb[0].lead = LEAD) &
  (mac != M_HDR -> hdr = 0) &
  (mac = M_HDR -> hdr < tb_n & !pkt_active) &
  (mac = M_BEAT -> pkt_active)
==>
var
  alloc_ok: boolean;
  open_sym: sym_t;
  advance: boolean;
  advance_slot: slot_t;
  release: boolean;
  release_slot: slot_t;
  fs: 0..SLOTS;
  e: 0..TBMAX;
  d: beat_t;
  rd_ready: boolean;
  issue: boolean;
  take_send: boolean;
  last: boolean;
  landing: write_rec;
  bank_data: beat_t;
begin
  advance := false;
  release := false;
  undefine advance_slot;
  undefine release_slot;

  -- READ REQUEST HANDSHAKE
  -- The ready is taken from registered state only. A read accepted in the
  -- cycle of an abandon is dropped with the others.
  rd_ready := (rd_stage.valid ? 1 : 0) + rq_n < QCAP;
  issue := false;
  if pst != IDLE then
    issue := issued < K & rd_ready;
  endif;
  if issue then
    assert slot[pslot].state = S_PLAYING "read issued to a slot that is not S_PLAYING";
  endif;

  -- WINDOW OPEN
  alloc_ok := false;
  undefine open_sym;
  if op then
    -- Any unused label will do, symmetry makes them equivalent
    for l: sym_t do
      if isundefined(open_sym) & !in_use(l) then open_sym := l; endif;
    endfor;
    assert !isundefined(open_sym) "no free symbol label";
    alloc_ok := slot[alloc_ptr].state = S_FREE;
  endif;

  -- PLAY-OUT CONTROL
  -- Drain beats of an aborted symbol first, they are ahead in the queue
  while drop > 0 & rq_n > 0 do
    pop_beat(d);
    drop := drop - 1;
  endwhile;

  take_send := false;
  last := false;
  if pst = SEND then
    assert drop = 0 "old beats still queued during a send";
    assert rq_n > 0 "gap in the play-out";
    take_send := true;
  elsif pst = FILL & po then
    if tb[0].sym = psym then
      assert drop = 0 "old beats still queued at the play-out instant";
      assert rq_n > 0 "first beat not ready at the play-out instant";
      take_send := true;
    endif;
  endif;

  if take_send then
    pop_beat(d);
    assert d.sym = psym & d.k = taken "beat out of order";
    assert d.data.kind = ZERO | (d.data.kind = OWNED & d.data.tag = psym) "stale data played";
    taken := taken + 1;
    last := taken = K;
  endif;

  -- Abandon on a step, the beat loaded now leaves as the aborted one
  if st then
    guard_pending := false;
    undefine guard_slot;
    if pst != IDLE then
      drop := drop + issued - taken + (issue ? 1 : 0);
    endif;
  elsif guard_pending then
    release := true;
    release_slot := guard_slot;
    guard_pending := false;
    undefine guard_slot;
  endif;

  if st then
  elsif last then
    assert !release "end of play-out meets a pending guard release";
    release := true;
    release_slot := pslot;
    set_idle();
  elsif pst = FILL & po & take_send then
    pst := SEND;
  endif;

  if pf then
    e := first_phase(CLOSED);
    fs := find_slot(tb[e].sym, S_RECEIVING);
    if fs < SLOTS then
      if pst != IDLE | last then
        -- Prefetch guard, the previous play-out ends at or after this
        -- instant. The ring has one release port, so a guard release that
        -- meets the end of a play-out waits one cycle.
        if release then
          assert !guard_pending "second guard release pending";
          guard_pending := true;
          guard_slot := fs;
        else
          release := true;
          release_slot := fs;
        endif;
      else
        advance := true;
        advance_slot := fs;
      endif;
    endif;
  endif;

  -- CTB READ PIPELINE
  if rd_stage.valid then
    if slot[rd_stage.slot].state = S_PLAYING then
      bank_data.data := slot[rd_stage.slot].cell;
    else
      bank_data.data.kind := ZERO;
      undefine bank_data.data.tag;
    endif;
    bank_data.sym := rd_stage.sym;
    bank_data.k := rd_stage.k;
    rq[rq_n] := bank_data;
    rq_n := rq_n + 1;
  endif;
  if issue then
    rd_stage.valid := true;
    rd_stage.slot := pslot;
    rd_stage.sym := psym;
    rd_stage.k := issued;
    issued := issued + 1;
  else
    undefine rd_stage;
    rd_stage.valid := false;
  endif;
  if st & pst != IDLE then set_idle(); endif;

  -- WRITE PIPELINE
  -- A write lands only in a slot that is S_RECEIVING in this cycle
  landing := wpipe[WLAT - 1];
  for i: 0..WLAT-1 do
    if i > 0 then wpipe[WLAT - i] := wpipe[WLAT - 1 - i]; endif;
  endfor;
  wpipe[0].valid := false;
  undefine wpipe[0].slot;
  undefine wpipe[0].tag;
  if landing.valid then
    if slot[landing.slot].state = S_RECEIVING then
      slot[landing.slot].cell.kind := OWNED;
      slot[landing.slot].cell.tag := landing.tag;
    elsif pkt_active then
      if pkt_slot = landing.slot & pkt_sym = landing.tag then
        pkt_cut := true;
      endif;
    endif;
  endif;

  -- INGRESS
  -- Every beat checks that its slot still holds the packet's symbol
  if mac = M_HDR then
    if tb[hdr].phase = OPENED then
      fs := find_slot(tb[hdr].sym, S_RECEIVING);
      if fs < SLOTS then
        pkt_active := true;
        pkt_slot := fs;
        pkt_sym := tb[hdr].sym;
        pkt_left := BEATS;
        pkt_cut := false;
      endif;
    endif;
  elsif mac = M_BEAT then
    if !pkt_cut & find_slot(pkt_sym, S_RECEIVING) != pkt_slot then
      pkt_cut := true;
    endif;
    if !pkt_cut then
      wpipe[0].valid := true;
      wpipe[0].slot := pkt_slot;
      wpipe[0].tag := pkt_sym;
    endif;
    pkt_left := pkt_left - 1;
    if pkt_left = 0 then
      pkt_active := false;
      undefine pkt_slot;
      undefine pkt_sym;
      undefine pkt_left;
      undefine pkt_cut;
    endif;
  endif;

  -- RING
  -- Abandon wins over release, release over advance
  if release then
    assert slot[release_slot].state = S_RECEIVING | slot[release_slot].state = S_PLAYING
      "release of a slot not S_RECEIVING or S_PLAYING";
  endif;
  if advance then
    assert slot[advance_slot].state = S_RECEIVING "advance of a slot not S_RECEIVING";
  endif;
  for i: slot_t do
    if slot[i].state = S_CLEAR then
      if slot[i].clear_count = 0 then
        slot[i].cell.kind := ZERO;
        undefine slot[i].cell.tag;
      endif;
      if slot[i].clear_count + 1 = CLEAR_CYCLES then
        slot[i].state := S_FREE;
        undefine slot[i].clear_count;
      else
        slot[i].clear_count := slot[i].clear_count + 1;
      endif;
    elsif st & (slot[i].state = S_RECEIVING | slot[i].state = S_PLAYING) then
      slot[i].state := S_CLEAR;
      slot[i].clear_count := 0;
      undefine slot[i].sym;
    elsif release & i = release_slot then
      slot[i].state := S_CLEAR;
      slot[i].clear_count := 0;
      undefine slot[i].sym;
    elsif advance & i = advance_slot then
      slot[i].state := S_PLAYING;
    elsif alloc_ok & i = alloc_ptr then
      slot[i].state := S_RECEIVING;
      slot[i].sym := open_sym;
    endif;
  endfor;
  if alloc_ok then alloc_ptr := (alloc_ptr + 1) % SLOTS; endif;

  if advance then
    pst := FILL;
    pslot := advance_slot;
    psym := slot[advance_slot].sym;
    issued := 0;
    taken := 0;
  endif;

  -- TIMEBASE
  for i: entry_t do
    if i < tb_n then
      if tb[i].phase = FETCHED & tb[i].lead < LEAD then
        tb[i].lead := tb[i].lead + 1;
      endif;
    endif;
  endfor;
  if cl then tb[first_phase(OPENED)].phase := CLOSED; endif;
  if pf then
    e := first_phase(CLOSED);
    tb[e].phase := FETCHED;
    tb[e].lead := 0;
  endif;
  if po then drop_head(); endif;
  if op then
    tb[tb_n].sym := open_sym;
    tb[tb_n].phase := OPENED;
    undefine tb[tb_n].lead;
    tb_n := tb_n + 1;
  endif;
  if st then
    for i: entry_t do undefine tb[i]; endfor;
    tb_n := 0;
    tb_hold := true;
  endif;
  if tb_hold then
    tb_hold := false;
    for i: slot_t do
      if slot[i].state != S_FREE then tb_hold := true; endif;
    endfor;
  endif;
end;
end;

startstate "reset"
begin
  tb_n := 0;
  for i: entry_t do undefine tb[i]; endfor;
  tb_hold := false;
  for i: slot_t do
    slot[i].state := S_CLEAR;
    undefine slot[i].sym;
    slot[i].clear_count := 0;
    slot[i].cell.kind := GARBAGE;
    undefine slot[i].cell.tag;
  endfor;
  alloc_ptr := 0;
  pkt_active := false;
  undefine pkt_slot;
  undefine pkt_sym;
  undefine pkt_left;
  undefine pkt_cut;
  for i: 0..WLAT-1 do
    wpipe[i].valid := false;
    undefine wpipe[i].slot;
    undefine wpipe[i].tag;
  endfor;
  undefine rd_stage;
  rd_stage.valid := false;
  rq_n := 0;
  for i: 0..QCAP-1 do undefine rq[i]; endfor;
  set_idle();
  drop := 0;
  guard_pending := false;
  undefine guard_slot;
end;

-- PROPERTIES
invariant "one slot per symbol"
  forall s: slot_t do forall t: slot_t do
    (s != t & (slot[s].state = S_RECEIVING | slot[s].state = S_PLAYING)
            & (slot[t].state = S_RECEIVING | slot[t].state = S_PLAYING))
      -> slot[s].sym != slot[t].sym
  end end;

invariant "at most one slot S_PLAYING"
  forall s: slot_t do forall t: slot_t do
    (s != t & slot[s].state = S_PLAYING) -> slot[t].state != S_PLAYING
  end end;

invariant "play-out owns its slot"
  pst != IDLE -> (slot[pslot].state = S_PLAYING & slot[pslot].sym = psym);

invariant "a S_PLAYING slot belongs to the play-out"
  forall s: slot_t do
    slot[s].state = S_PLAYING -> (pst != IDLE & pslot = s)
  end;

invariant "no garbage in a slot that can be written or read"
  forall s: slot_t do
    (slot[s].state = S_RECEIVING | slot[s].state = S_PLAYING | slot[s].state = S_FREE)
      -> slot[s].cell.kind != GARBAGE
  end;

invariant "a received slot holds only its own writes or zero"
  forall s: slot_t do
    (slot[s].state = S_RECEIVING | slot[s].state = S_PLAYING)
      -> (slot[s].cell.kind = ZERO | (slot[s].cell.kind = OWNED & slot[s].cell.tag = slot[s].sym))
  end;

liveness "every slot can return to S_FREE"
  forall s: slot_t do slot[s].state = S_FREE end & pst = IDLE & rq_n = 0;

liveness "a symbol can always be played"
  pst = SEND;
