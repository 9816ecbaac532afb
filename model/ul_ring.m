-- UL slot ring with combiner writes and frame read-out, one rule per clock cycle.

const
  SLOTS: 2;
  NSYM: 5;            -- symbol labels, more than can be live at once
  NCTX: 2;            -- live UL contexts
  K: 2;               -- columns per symbol, also beats per frame
  NSEC: 2;            -- sections per symbol
  WLAT: 2;            -- combiner beat to bank write, cycles

type
  slot_t: 0..SLOTS-1;
  sym_t: scalarset(NSYM);
  col_t: 0..K-1;
  state_t: enum {S_FREE, S_FILLING, S_FULL};
  kind_t: enum {ZERO, GARBAGE, OWNED};
  comb_t: enum {C_IDLE, C_FIRST, C_FIRST_NO_CTX, C_BEAT};
  pick_t: 0..NCTX-1;
  mask_t: 0..(1 << NCTX) - 1;   -- one bit per live context, in label order

  data_t: record
    kind: kind_t;
    tag: sym_t;                -- OWNED only
  end;

  slot_rec: record
    state: state_t;
    sym: sym_t;                -- S_FILLING and S_FULL only
    landed: 0..K;              -- S_FILLING only, column writes that reached the banks
    pending: 0..NSEC;          -- S_FULL only, sections not yet started
    cell: array [col_t] of data_t;
  end;

  write_rec: record
    valid: boolean;
    slot: slot_t;
    k: col_t;
    tag: sym_t;
  end;

  read_rec: record
    valid: boolean;
    slot: slot_t;
    k: col_t;
  end;

var
  -- CONTEXTS
  ctx: array [sym_t] of boolean;
  hold: boolean;              -- after a step no context until the pipelines are empty

  -- RING
  slot: array [slot_t] of slot_rec;
  fill_ptr: slot_t;           -- slot the next first beat takes

  -- COMBINER
  comb_active: boolean;
  comb_slot: slot_t;
  comb_sym: sym_t;
  comb_k: col_t;
  wpipe: array [0..WLAT-1] of write_rec;

  -- FRAME ON THE WIRE
  frame_active: boolean;
  frame_slot: slot_t;
  frame_sym: sym_t;
  frame_k: 0..K;              -- next column to read
  frame_sent: 0..K;           -- beats out of the bank
  frame_killed: boolean;      -- finishes with zero payload and tuser
  rd_stage: read_rec;

function ctx_count(): 0..NSYM;
var n: 0..NSYM;
begin
  n := 0;
  for s: sym_t do
    if ctx[s] then n := n + 1; endif;
  endfor;
  return n;
end;

function in_slot(s: sym_t): boolean;
begin
  for i: slot_t do
    if slot[i].state != S_FREE then
      if slot[i].sym = s then return true; endif;
    endif;
  endfor;
  return false;
end;

-- The n-th live context in label order, enough to reach every choice
function nth_ctx(n: pick_t): sym_t;
var m: 0..NSYM;
begin
  m := 0;
  for s: sym_t do
    if ctx[s] then
      if m = n then return s; endif;
      m := m + 1;
    endif;
  endfor;
  error "no such context";
end;

function in_mask(m: mask_t; n: pick_t): boolean;
begin
  return (m >> n) % 2 = 1;
end;

procedure free_slot(i: slot_t);
begin
  ctx[slot[i].sym] := false;
  slot[i].state := S_FREE;
  undefine slot[i].sym;
  undefine slot[i].landed;
  undefine slot[i].pending;
end;

procedure stop_combiner();
begin
  comb_active := false;
  undefine comb_slot;
  undefine comb_sym;
  undefine comb_k;
end;

-- Every context that falls due in a cycle is freed in it, so any set of
-- live contexts may expire together, also with a window open. The open
-- counts the contexts live before the cycle, so it never gets one freed in it.
ruleset comb: comb_t; cpick: pick_t; open: boolean; expire: mask_t; step: boolean;
        go: boolean; pick: slot_t; ready: boolean do
rule "cycle"
  (step -> comb = C_IDLE & !go & !open & expire = 0) &
  (open -> !hold & ctx_count() < NCTX) &
  (expire < (1 << ctx_count())) &
  (comb = C_FIRST -> cpick < ctx_count()) &
  (comb != C_FIRST -> cpick = 0) &
  (comb = C_BEAT -> comb_active) &
  (!go -> pick = 0) &
  (go -> !frame_active & slot[pick].state = S_FULL) &
  (go -> slot[pick].pending > 0)
==>
var
  landing: write_rec;
  d: data_t;
  k: col_t;
  csym: sym_t;
  esym: array [pick_t] of sym_t;
  fresh: sym_t;
  st: boolean;
  start_sym: sym_t;
begin
  st := step;
  undefine start_sym;
  if go then start_sym := slot[pick].sym; endif;
  undefine csym;
  undefine esym;
  undefine fresh;
  if comb = C_FIRST then csym := nth_ctx(cpick); endif;
  for n: pick_t do
    if in_mask(expire, n) then esym[n] := nth_ctx(n); endif;
  endfor;
  if open then
    -- Any unused label will do, symmetry makes them equivalent
    for s: sym_t do
      if isundefined(fresh) & !ctx[s] & !in_slot(s) then fresh := s; endif;
    endfor;
    assert !isundefined(fresh) "no free symbol label";
  endif;

  -- BANK READ
  -- The CTB checks the registered slot state only
  if rd_stage.valid then
    if slot[rd_stage.slot].state = S_FULL then
      d := slot[rd_stage.slot].cell[rd_stage.k];
    else
      d.kind := ZERO;
      undefine d.tag;
    endif;
    assert rd_stage.k = frame_sent "beat out of order";
    if !frame_killed then
      assert d.kind = OWNED "good frame carries a word that was never written";
      assert d.tag = frame_sym "good frame carries data of another symbol";
    endif;
    frame_sent := frame_sent + 1;
    if frame_sent = K then
      -- Last beat, tuser is frame_killed
      if !frame_killed then
        if slot[frame_slot].state = S_FULL then
          if slot[frame_slot].pending = 0 then free_slot(frame_slot); endif;
        endif;
      endif;
      frame_active := false;
      undefine frame_slot;
      undefine frame_sym;
      undefine frame_k;
      undefine frame_sent;
      undefine frame_killed;
    endif;
  endif;
  undefine rd_stage;
  rd_stage.valid := false;

  -- READ REQUEST
  if frame_active & ready then
    if frame_k < K then
      rd_stage.valid := true;
      rd_stage.slot := frame_slot;
      rd_stage.k := frame_k;
      frame_k := frame_k + 1;
    endif;
  endif;

  -- WRITE PIPELINE
  -- A column lands only in a FILLING slot, the slot is FULL once the K-th lands
  landing := wpipe[WLAT - 1];
  for i: 0..WLAT-1 do
    if i > 0 then wpipe[WLAT - i] := wpipe[WLAT - 1 - i]; endif;
  endfor;
  undefine wpipe[0];
  wpipe[0].valid := false;
  if landing.valid then
    if slot[landing.slot].state = S_FILLING then
      slot[landing.slot].cell[landing.k].kind := OWNED;
      slot[landing.slot].cell[landing.k].tag := landing.tag;
      if slot[landing.slot].sym = landing.tag then
        slot[landing.slot].landed := slot[landing.slot].landed + 1;
        if slot[landing.slot].landed = K then
          slot[landing.slot].state := S_FULL;
          slot[landing.slot].pending := NSEC;
          undefine slot[landing.slot].landed;
        endif;
      endif;
    endif;
  endif;

  -- COMBINER
  if comb = C_FIRST | comb = C_FIRST_NO_CTX then
    if comb_active then
      -- Incomplete symbol, its slot is reused by the new one
      free_slot(comb_slot);
      stop_combiner();
    endif;
    if comb = C_FIRST & ctx[csym] & !in_slot(csym) then
      if slot[fill_ptr].state = S_FULL then
        -- Overrun, pending sections of the older symbol are dropped
        free_slot(fill_ptr);
      endif;
      if slot[fill_ptr].state = S_FREE then
        slot[fill_ptr].state := S_FILLING;
        slot[fill_ptr].sym := csym;
        slot[fill_ptr].landed := 0;
        comb_active := true;
        comb_slot := fill_ptr;
        comb_sym := csym;
        comb_k := 0;
      endif;
    endif;
  endif;
  if comb_active & comb != C_IDLE then
    k := comb_k;
    wpipe[0].valid := true;
    wpipe[0].slot := comb_slot;
    wpipe[0].k := k;
    wpipe[0].tag := comb_sym;
    if k = K - 1 then
      fill_ptr := (comb_slot + 1) % SLOTS;
      stop_combiner();
    else
      comb_k := k + 1;
    endif;
  endif;

  -- CONTEXTS
  -- A slot holds at most one of the expiring symbols, so both slots can be
  -- released in one cycle
  for n: pick_t do
    if in_mask(expire, n) then
      for i: slot_t do
        if slot[i].state != S_FREE then
          if slot[i].sym = esym[n] then free_slot(i); endif;
        endif;
      endfor;
      if comb_active then
        if comb_sym = esym[n] then stop_combiner(); endif;
      endif;
      ctx[esym[n]] := false;
    endif;
  endfor;
  if open then ctx[fresh] := true; endif;

  -- TIME STEP
  if st then
    for i: slot_t do
      if slot[i].state != S_FREE then free_slot(i); endif;
    endfor;
    for s: sym_t do ctx[s] := false; endfor;
    stop_combiner();
    hold := true;
  endif;
  if hold then
    hold := wpipe[0].valid | wpipe[WLAT - 1].valid | rd_stage.valid;
  endif;

  -- SCHEDULER
  -- The start is decided on the registered state, a slot released in the
  -- same cycle kills the new frame at once
  if go then
    frame_active := true;
    frame_slot := pick;
    frame_sym := start_sym;
    frame_k := 0;
    frame_sent := 0;
    frame_killed := false;
    if slot[pick].state = S_FULL then
      slot[pick].pending := slot[pick].pending - 1;
    endif;
  endif;

  -- A released slot kills the frame on the wire, whatever took the slot
  if frame_active then
    if slot[frame_slot].state != S_FULL then
      frame_killed := true;
    elsif slot[frame_slot].sym != frame_sym then
      frame_killed := true;
    endif;
  endif;
end;
end;

startstate "reset"
begin
  for s: sym_t do ctx[s] := false; endfor;
  hold := false;
  for i: slot_t do
    slot[i].state := S_FREE;
    undefine slot[i].sym;
    undefine slot[i].landed;
    undefine slot[i].pending;
    for k: col_t do
      slot[i].cell[k].kind := GARBAGE;
      undefine slot[i].cell[k].tag;
    endfor;
  endfor;
  fill_ptr := 0;
  stop_combiner();
  for i: 0..WLAT-1 do
    undefine wpipe[i];
    wpipe[i].valid := false;
  endfor;
  frame_active := false;
  undefine frame_slot;
  undefine frame_sym;
  undefine frame_k;
  undefine frame_sent;
  undefine frame_killed;
  undefine rd_stage;
  rd_stage.valid := false;
end;

-- PROPERTIES
invariant "one slot per symbol"
  forall s: slot_t do forall t: slot_t do
    (s != t & slot[s].state != S_FREE & slot[t].state != S_FREE)
      -> slot[s].sym != slot[t].sym
  end end;

invariant "a slot in use has a live context"
  forall s: slot_t do
    slot[s].state != S_FREE -> ctx[slot[s].sym]
  end;

invariant "a FULL slot holds exactly its own symbol"
  forall s: slot_t do
    slot[s].state = S_FULL ->
      forall k: col_t do
        slot[s].cell[k].kind = OWNED & slot[s].cell[k].tag = slot[s].sym
      end
  end;

invariant "a good frame reads only a FULL slot of its symbol"
  (frame_active & !frame_killed) ->
    (slot[frame_slot].state = S_FULL & slot[frame_slot].sym = frame_sym);

liveness "every slot can return to FREE"
  forall s: slot_t do slot[s].state = S_FREE end & !frame_active & !comb_active;

liveness "a frame can always be sent"
  frame_active & !frame_killed;
