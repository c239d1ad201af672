-- Imst-DSM target bank pipeline

const
  BUDGET  : 5;
  RELOAD  : 2;
  NONE    : 4;
  NOSLOT  : 6;

type
  -- Words 0 and 1 are an aligned 8-byte pair in banks 0 and 1. Word 2 is
  -- another row of bank 0.
  word_t  : 0..2;
  bank_t  : 0..1;
  val_t   : 0..3;
  head_t  : 0..1;       -- remote (ordered) head, local head
  src_t   : 0..3;       -- operation sources: remote head, local head,
                        -- scrub queue, bulk update register
  opsel_t : 0..4;       -- granted operation source, NONE for none
  psel_t  : 0..2;       -- plain grant of a bank: none, remote, local

  -- Offer slots: two for each head (2h and 2h+1), then the scrub queue and
  -- the bulk update register with one each.
  slot_t  : 0..5;
  pick_t  : 0..NOSLOT;
  picks_t : array [head_t] of pick_t;
  wake_t  : 0..BUDGET;
  budget_t : 0..BUDGET;
  tk_t    : 0..BUDGET + 1;

  kind_t : enum { K_ADD, K_FADD, K_CAS, K_ADD64, K_LD32, K_ST32, K_LD64, K_ST64,
                  K_SCRUB, K_ARRIVE, K_WAIT, K_BYTES };
  mode_t : enum { M_FORWARD, M_HOLD, M_SCRUB, M_BARRIER };
  ecc_t  : enum { E_OK, E_SINGLE, E_DOUBLE };

  cell_t : record
    val : val_t;
    ecc : ecc_t;
  end;

  -- An entry in an offer slot or behind a head. tk is its tag and its place
  -- in program order. done marks the words whose grant the head has seen.
  req_t : record
    valid : boolean;
    kind  : kind_t;
    word  : word_t;
    tk    : tk_t;
    done  : array [word_t] of boolean;
    cap   : val_t;
  end;

  -- Offer register of a slot: the words asked for, and for an operation the
  -- sources whose grant in this cycle it must not follow in the next.
  offer_t : record
    words : array [word_t] of boolean;
    mask  : array [src_t] of boolean;
  end;

  -- Bank port register of a plain access, which is also the arbiter's record
  -- of the grant for the removal and for the heads.
  bp_t : record
    valid : boolean;
    slot  : slot_t;
    word  : word_t;
    store : boolean;
    val   : val_t;
    tk    : tk_t;
  end;

  pop_t : record
    valid   : boolean;
    slot    : slot_t;
    kind    : kind_t;
    word    : word_t;
    tk      : tk_t;
    v       : array [bank_t] of val_t;
    bad     : array [bank_t] of boolean;
    pois    : boolean;
    res     : array [bank_t] of val_t;
    cap     : val_t;
    expwake : wake_t;
  end;

  dec_t : record
    valid : boolean;
    word  : word_t;
  end;

  bulk_t : record
    valid : boolean;
    tk    : tk_t;
  end;

var
  mode    : mode_t;
  mem     : array [word_t] of cell_t;
  e       : array [slot_t] of req_t;      -- offer slots
  n       : array [head_t] of req_t;      -- next entry of each queue
  off     : array [slot_t] of offer_t;    -- offer registers
  bp      : array [bank_t] of bp_t;       -- fault:late_load
  bulk    : bulk_t;                       -- counted bulk flit at the bulk head
  p1      : pop_t;                        -- bank port register of an operation
  p2      : pop_t;                        -- correct and forward
  p3      : pop_t;                        -- execute
  p4      : pop_t;                        -- round and encode
  p5      : pop_t;                        -- write-back register
  parked  : wake_t;
  budget  : budget_t;
  injected : boolean;
  dec     : dec_t;                        -- read decode of a load
  stalled : boolean;                      -- last cycle granted nothing

  -- serial-order reference
  ref     : array [word_t] of val_t;
  refpois : array [word_t] of boolean;
  refpark : wake_t;
  lastser : array [src_t] of tk_t;

-- Operation classes

function is_wide(k : kind_t) : boolean;
begin
  return k = K_ADD64 | k = K_LD64 | k = K_ST64 | k = K_ARRIVE | k = K_WAIT
         | k = K_BYTES;
end;

function is_plain(k : kind_t) : boolean;
begin
  return k = K_LD32 | k = K_ST32 | k = K_LD64 | k = K_ST64;
end;

function is_store(k : kind_t) : boolean;
begin
  return k = K_ST32 | k = K_ST64;
end;

function is_fp(k : kind_t) : boolean;
begin
  return k = K_FADD;
end;

function is_barrier(k : kind_t) : boolean;
begin
  return k = K_ARRIVE | k = K_WAIT | k = K_BYTES;
end;

function bank_of(w : word_t) : bank_t;
begin
  return w % 2;
end;

function touches(k : kind_t; wd : word_t; w : word_t) : boolean;
begin
  if is_wide(k) then
    return w <= 1;
  endif;
  return wd = w;
end;

function in_menu(m : mode_t; h : head_t; k : kind_t; w : word_t) : boolean;
begin
  if is_wide(k) & w != 0 then
    return false;
  endif;
  switch m
  case M_FORWARD:
    return w <= 1 & (k = K_ADD | k = K_FADD | k = K_ADD64 | (k = K_CAS & w = 0));
  case M_HOLD:
    if h = 0 then
      return (k = K_CAS | k = K_ST32) & w = 0 | (k = K_ST32 & w = 2);  -- fault:hold_offer
    endif;
    return (k = K_CAS | k = K_LD32 | k = K_ST32) & w = 0 | (k = K_ST32 & w = 2);
  case M_SCRUB:
    if h = 0 then
      return (k = K_ST32 & w = 0) | k = K_LD64 | k = K_ST64;
    endif;
    return (k = K_LD32 | k = K_ST32) & w = 0 | k = K_LD64;
  else
    return k = K_ARRIVE | (k = K_WAIT & h = 1);
  endswitch;
end;

function src_of(s : slot_t) : src_t;
begin
  if s <= 3 then
    return s / 2;
  endif;
  return s - 2;
end;

-- The operation records below are passed as var parameters, only to avoid a
-- copy on every call, which took most of the run time.
function p_touches(var p : pop_t; w : word_t) : boolean;
begin
  if !p.valid then
    return false;
  endif;
  return touches(p.kind, p.word, w);
end;

function p_on_bank(var p : pop_t; b : bank_t) : boolean;
begin
  return exists w : word_t do p_touches(p, w) & bank_of(w) = b endexists;
end;

function e_touches(s : slot_t; w : word_t) : boolean;
begin
  if !e[s].valid then
    return false;
  endif;
  return touches(e[s].kind, e[s].word, w);
end;

function is_op_slot(s : slot_t) : boolean;
begin
  return e[s].valid & !is_plain(e[s].kind);
end;

function overlap(k1 : kind_t; w1 : word_t; k2 : kind_t; w2 : word_t) : boolean;
begin
  return exists w : word_t do touches(k1, w1, w) & touches(k2, w2, w) endexists;
end;

function p_overlap(var a : pop_t; var b : pop_t) : boolean;
begin
  return a.valid & b.valid & overlap(a.kind, a.word, b.kind, b.word);
end;

function store_value(k : kind_t; w : word_t) : val_t;
begin
  if k = K_ST32 then
    return 2;
  endif;
  return w + 1;
end;

-- New value of the words an operation touches, from its old value. An FP add
-- adds two and an integer add one, modulo four. A CAS swaps in 3 when the
-- word is 0. The 64-bit add carries from the low word into the high word. A
-- barrier keeps its pending count in the low word and its phase in the high
-- word. An arrive and a bulk byte update both take one off the count.
function compute(p : pop_t; old : array [bank_t] of val_t) : array [bank_t] of val_t;
var res : array [bank_t] of val_t;
begin
  undefine res;
  switch p.kind
  case K_ADD:
    res[p.word] := (old[p.word] + 1) % 4;
  case K_FADD:
    res[p.word] := (old[p.word] + 2) % 4;
  case K_CAS:
    if old[p.word] = 0 then
      res[p.word] := 3;
    else
      res[p.word] := old[p.word];
    endif;
  case K_ADD64:
    res[0] := (old[0] + 1) % 4;
    if old[0] = 3 then
      res[1] := (old[1] + 1) % 4;
    else
      res[1] := old[1];
    endif;
  case K_SCRUB:
    res[p.word] := old[p.word];  -- fault:scrub_rmw
  case K_ARRIVE, K_BYTES:
    if old[0] = 1 then
      res[0] := RELOAD;
      res[1] := (old[1] + 1) % 2;
    else
      res[0] := (old[0] + 3) % 4;
      res[1] := old[1];
    endif;
  case K_WAIT:
    res[0] := old[0];
    res[1] := old[1];
  else
    error "compute on a plain access";
  endswitch;
  return res;
end;

-- Offer stage, read from flops only

-- Whether slot s offers an operation on word w in this cycle
function op_offers(s : slot_t; w : word_t) : boolean;
begin
  return is_op_slot(s) & off[s].words[w];
end;

-- The same-address hold of a plain access to word w. It reads the operation
-- in its bank port register and the atomic stages, never an offer slot.
function held(w : word_t) : boolean;
begin
  -- fault:hold_offer
  -- fault:late_load
  return p_touches(p1, w) | p_touches(p2, w) | p_touches(p3, w)
         | p_touches(p4, w);
end;

-- An operation is not offered while an FP operation on one of its words is in
-- P1, because it would reach P2 with that operation in P4, before rounding.
function fp_wait(k : kind_t; wd : word_t) : boolean;
begin
  return p1.valid & is_fp(p1.kind) & overlap(k, wd, p1.kind, p1.word);  -- fault:fp_wait
end;

-- Grant stage

-- Word w of slot s was granted in the cycle before, as the arbiter's own
-- registers show.
function granted_last(s : slot_t; w : word_t) : boolean;
begin
  if bp[bank_of(w)].valid then
    if bp[bank_of(w)].slot = s & bp[bank_of(w)].word = w then
      return true;
    endif;
  endif;
  if p1.valid then
    if p1.slot = s then
      return true;
    endif;
  endif;
  return false;
end;

function offered(s : slot_t; w : word_t) : boolean;
begin
  return off[s].words[w] & !granted_last(s, w);  -- fault:removal
end;

-- The entry in slot s has no word left once last cycle's grants are removed.
function complete(s : slot_t) : boolean;
begin
  return forall w : word_t do
           !e_touches(s, w) | e[s].done[w] | granted_last(s, w)
         endforall;
end;

-- The slot of head h that the arbiter considers: the older entry until it is
-- complete, then the younger one.
function head_slot(h : head_t) : pick_t;
var first : slot_t;
    second : slot_t;
begin
  first := 2 * h;
  second := 2 * h + 1;
  if !e[first].valid then
    if e[second].valid then
      return second;
    endif;
    return NOSLOT;
  endif;
  if !e[second].valid then
    return first;
  endif;
  if e[second].tk > e[first].tk then
    first := 2 * h + 1;
    second := 2 * h;
  endif;
  if !complete(first) then  -- fault:first_complete
    return first;
  endif;
  return second;
end;

function head_picks() : picks_t;
var pick : picks_t;
begin
  for h : head_t do
    pick[h] := head_slot(h);
  endfor;
  return pick;
end;

-- The slot of source s's operation, given the slots picked in the heads
function op_slot(var pick : picks_t; s : src_t) : pick_t;
var slot : pick_t;
begin
  if s <= 1 then
    slot := pick[s];
  else
    slot := s + 2;
  endif;
  if slot = NOSLOT then
    return NOSLOT;
  endif;
  if !is_op_slot(slot) then
    return NOSLOT;
  endif;
  return slot;
end;

function plain_slot(var pick : picks_t; h : head_t) : pick_t;
begin
  if pick[h] = NOSLOT then
    return NOSLOT;
  endif;
  if !e[pick[h]].valid | !is_plain(e[pick[h]].kind) then
    return NOSLOT;
  endif;
  return pick[h];
end;

-- Head h offers a plain word on bank b.
function offers_on(var pick : picks_t; h : head_t; b : bank_t) : boolean;
var slot : pick_t;
begin
  slot := plain_slot(pick, h);
  if slot = NOSLOT then
    return false;
  endif;
  return exists w : word_t do offered(slot, w) & bank_of(w) = b endexists;
end;

-- The banks that the pipeline writes back in the next cycle.
function reserved(b : bank_t) : boolean;
begin
  return p_touches(p4, b);  -- fault:reserve
end;

-- No plain access is granted on the banks of the operation granted in the
-- cycle before, because its offer was decided without seeing that operation.
function refused(b : bank_t) : boolean;
begin
  return p_on_bank(p1, b);  -- fault:refusal
end;

function valid_grant(var pick : picks_t; op : opsel_t; g0 : psel_t; g1 : psel_t) : boolean;
var g : array [bank_t] of psel_t;
    h : head_t;
    slot : pick_t;
begin
  g[0] := g0;
  g[1] := g1;
  if op != NONE then
    slot := op_slot(pick, op);
    if slot = NOSLOT then
      return false;
    endif;
    if !exists w : word_t do offered(slot, w) endexists then
      return false;
    endif;
    -- The operation must not follow a source it depends on by one cycle.
    if p1.valid then
      if off[slot].mask[src_of(p1.slot)] then
        return false;
      endif;
    endif;
    for b : bank_t do
      if e_touches(slot, b) then
        if reserved(b) | g[b] != 0 then
          return false;
        endif;
      endif;
    endfor;
  endif;
  for b : bank_t do
    if g[b] != 0 then
      h := g[b] - 1;
      if reserved(b) | refused(b) | !offers_on(pick, h, b) then
        return false;
      endif;
      -- Pair rule: both words of a plain 64-bit access are granted together.
      if offers_on(pick, h, 1 - b) & g[1 - b] != g[b]
         & is_wide(e[plain_slot(pick, h)].kind) then
        return false;
      endif;
    endif;
  endfor;
  return true;
end;

-- A quick test on the raw offer registers, which rules out most grants
-- before the slots are picked
function may_grant(op : opsel_t; g0 : psel_t; g1 : psel_t) : boolean;
begin
  if op <= 1 then
    if !is_op_slot(2 * op) & !is_op_slot(2 * op + 1) then
      return false;
    endif;
  elsif op != NONE then
    if !e[op + 2].valid then
      return false;
    endif;
  endif;
  if g0 != 0 then
    if !off[2 * g0 - 2].words[0] & !off[2 * g0 - 2].words[2]
       & !off[2 * g0 - 1].words[0] & !off[2 * g0 - 1].words[2] then
      return false;
    endif;
  endif;
  if g1 != 0 then
    if !off[2 * g1 - 2].words[1] & !off[2 * g1 - 1].words[1] then
      return false;
    endif;
  endif;
  return true;
end;

-- The arbiter is work-conserving: no bank is left idle that a requester in
-- the grant could still have, and an operation that could still enter does.
function maximal_grant(op : opsel_t; g0 : psel_t; g1 : psel_t) : boolean;
var pick : picks_t;
begin
  if !may_grant(op, g0, g1) then
    return false;
  endif;
  pick := head_picks();
  if !valid_grant(pick, op, g0, g1) then
    return false;
  endif;
  if op = NONE then
    if exists s : src_t do valid_grant(pick, s, g0, g1) endexists then
      return false;
    endif;
  endif;
  for h : psel_t do
    if h != 0 then
      if g0 = 0 & valid_grant(pick, op, h, g1) then
        return false;
      endif;
      if g1 = 0 & valid_grant(pick, op, g0, h) then
        return false;
      endif;
      if g0 = 0 & g1 = 0 & valid_grant(pick, op, h, h) then
        return false;
      endif;
    endif;
  endfor;
  return true;
end;

-- Reference

procedure order_source(s : src_t; tk : tk_t);
begin
  if tk > lastser[s] then
    error "one source's accesses took effect out of program order";
  endif;
  lastser[s] := tk;
end;

-- Serialize an operation in execute, where its operand is final, and check
-- the operand and its poison against the serial order. No plain access to its
-- words may take effect between its bank read and its write-back.
procedure serialize(var p : pop_t);
var touched_bad : boolean;
begin
  touched_bad := false;
  for w : bank_t do
    if p_touches(p, w) & refpois[w] then
      touched_bad := true;
    endif;
  endfor;
  if p.pois != touched_bad then
    error "poison differs from the serial order";
  endif;
  if is_barrier(p.kind) then
    p.expwake := 0;
  else
    undefine p.expwake;
  endif;
  if touched_bad then
    if is_barrier(p.kind) then
      p.expwake := refpark;
      refpark := 0;
    endif;
    return;
  endif;
  for w : bank_t do
    if p_touches(p, w) then
      if p.kind != K_SCRUB & p.v[w] != ref[w] then
        error "atomic returned a value other than the serial order gives";
      endif;
    endif;
  endfor;
  if p.kind = K_WAIT & ref[1] % 2 = 0 then
    refpark := refpark + 1;
  endif;
  if (p.kind = K_ARRIVE | p.kind = K_BYTES) & ref[0] = 1 then
    p.expwake := refpark;
    refpark := 0;
  endif;
  if p.kind != K_SCRUB then
    for w : bank_t do
      if p_touches(p, w) then
        ref[w] := p.res[w];
      endif;
    endfor;
  endif;
end;

procedure wake_parked(expected : wake_t);
begin
  if parked != expected then
    error "barrier update woke a different number of waits than the serial order";
  endif;
  parked := 0;
end;

-- Bank stage, write-back half: bank write, park and wake
procedure writeback();
var flip : boolean;
begin
  if !p5.pois then
    for w : bank_t do
      if p_touches(p5, w) then
        mem[w].val := p5.res[w];
        mem[w].ecc := E_OK;
      endif;
    endfor;
  endif;
  if is_barrier(p5.kind) then
    if p5.pois then
      wake_parked(p5.expwake);
    elsif p5.kind = K_WAIT then
      if p5.v[1] % 2 = 0 then
        parked := parked + 1;
      endif;
    else
      flip := p5.v[0] = 1;
      if flip then
        wake_parked(p5.expwake);  -- fault:park_at_writeback
      elsif p5.expwake != 0 then
        error "barrier update woke nothing where the serial order wakes";
      endif;
    endif;
  endif;
end;

-- Bank stage, plain half: the access that a bank port register drives
procedure plain_access(var port : bp_t);
var w : word_t;
begin
  w := port.word;
  order_source(src_of(port.slot), port.tk);
  if port.store then
    mem[w].val := port.val;
    mem[w].ecc := E_OK;
    ref[w] := port.val;
    refpois[w] := false;
  else
    if (mem[w].ecc = E_DOUBLE) != refpois[w] then
      error "load poison differs from the serial order";
    endif;
    if !refpois[w] & mem[w].val != ref[w] then
      error "load returned a value other than the serial order gives";
    endif;
    if mem[w].ecc = E_SINGLE then
      dec.valid := true;
      dec.word := w;
    endif;
  endif;
end;

-- Bank stage: drive each macro from the write-back register where P5 writes
-- it and otherwise from its bank port register, and return the operation's
-- read. Reads see the memory of the start of the cycle.
procedure bank_stage(var port : array [bank_t] of bp_t; var rd : pop_t; var next : pop_t);
begin
  for b : bank_t do
    if p_on_bank(p5, b) & (port[b].valid | p_on_bank(rd, b)) then
      error "the write-back and a bank port drove one macro";
    endif;
  endfor;

  next := rd;
  if rd.valid then
    undefine next.v;
    undefine next.bad;
    for b : bank_t do
      if p_touches(rd, b) then
        next.v[b] := mem[b].val;
        next.bad[b] := mem[b].ecc = E_DOUBLE;
      endif;
    endfor;
    if src_of(rd.slot) != 2 then
      order_source(src_of(rd.slot), rd.tk);
    endif;
    undefine next.slot;
    undefine next.tk;
  endif;

  for b : bank_t do
    if port[b].valid then
      plain_access(port[b]);
    endif;
  endfor;
  if p5.valid then
    writeback();
  endif;
end;

-- A load that corrects a single-bit error queues a scrub. A request that
-- finds the scrub queue full is dropped, since the next read asks again.
procedure request_scrub(var r : req_t; w : word_t);
begin
  if !r.valid then
    r.valid := true;
    r.kind := K_SCRUB;
    r.word := w;
    r.tk := 0;
    for x : word_t do
      r.done[x] := false;
    endfor;
    undefine r.cap;  -- fault:scrub_capture
  endif;
end;

-- Take word w for an operation from an older one. A poisoned operation writes
-- nothing, so it passes on its own operand with that word's poison. An FP
-- result is final only in P5. Taken earlier it is wrong.
procedure forward(var p : pop_t; src : pop_t; w : bank_t; rounded : boolean);
begin
  if src.pois then  -- fault:poison_forward
    p.v[w] := src.v[w];
    p.bad[w] := src.bad[w];  -- fault:poison_per_word
  elsif is_fp(src.kind) & !rounded then
    p.v[w] := (src.res[w] + 3) % 4;
    p.bad[w] := false;
  else
    p.v[w] := src.res[w];
    p.bad[w] := false;
  endif;
end;

-- Mark a grant seen by its head. The tag must still be in the slot, and the
-- word not yet granted.
procedure see_grant(var r : req_t; tk : tk_t; w : word_t);
begin
  if !r.valid then
    error "a word was granted twice";
  endif;
  if r.tk != tk | r.done[w] then
    error "a word was granted twice";
  endif;
  r.done[w] := true;
end;

procedure clear_op(var p : pop_t);
begin
  undefine p;
  p.valid := false;
end;

procedure clear_req(var r : req_t);
begin
  undefine r;
  r.valid := false;
end;

procedure clear_offer(var o : offer_t);
begin
  undefine o;
  for w : word_t do
    o.words[w] := false;
  endfor;
end;

procedure load_entry(var r : req_t; k : kind_t; w : word_t; tk : tk_t);
begin
  r.valid := true;
  r.kind := k;
  r.word := w;
  r.tk := tk;
  for x : word_t do
    r.done[x] := false;
  endfor;
  undefine r.cap;
end;

function idle() : boolean;
begin
  return (forall s : slot_t do !e[s].valid endforall)
         & !n[0].valid & !n[1].valid & !dec.valid & !bulk.valid
         & !bp[0].valid & !bp[1].valid
         & !p1.valid & !p2.valid & !p3.valid & !p4.valid & !p5.valid;
end;

procedure start(m : mode_t);
begin
  mode := m;
  for w : word_t do
    mem[w].ecc := E_OK;
    refpois[w] := false;
    mem[w].val := 0;
  endfor;
  if m = M_BARRIER then
    mem[0].val := RELOAD;
  endif;
  for w : word_t do
    ref[w] := mem[w].val;
  endfor;
  for s : slot_t do
    clear_req(e[s]);
    clear_offer(off[s]);
  endfor;
  for h : head_t do
    clear_req(n[h]);
  endfor;
  for s : src_t do
    lastser[s] := BUDGET + 1;
  endfor;
  for b : bank_t do
    undefine bp[b];
    bp[b].valid := false;  -- fault:late_load
  endfor;
  undefine bulk;
  bulk.valid := false;
  clear_op(p1);
  clear_op(p2);
  clear_op(p3);
  clear_op(p4);
  clear_op(p5);
  parked := 0;
  refpark := 0;
  switch m
  case M_FORWARD:
    budget := BUDGET - 2;
  else
    budget := BUDGET - 1;
  endswitch;
  injected := false;
  undefine dec;
  dec.valid := false;
  stalled := false;
end;

startstate "forwarding mix"
begin
  start(M_FORWARD);
end;

startstate "hold mix"
begin
  start(M_HOLD);
end;

startstate "scrub and pair mix"
begin
  start(M_SCRUB);
end;

startstate "barrier mix"
begin
  start(M_BARRIER);
end;

-- Requests arrive behind the remote and local heads, in program order.
ruleset h : head_t; k : kind_t; w : word_t do
  rule "request arrives"
    !n[h].valid & budget > 0 & in_menu(mode, h, k, w)
  ==>
  begin
    if is_wide(k) then
      load_entry(n[h], k, 0, budget);
    else
      load_entry(n[h], k, w, budget);
    endif;
    budget := budget - 1;
  endrule;
endruleset;

-- A counted bulk flit reaches the bulk head. Its data words are elsewhere.
rule "bulk flit arrives"
  mode = M_BARRIER & !bulk.valid & budget > 0
==>
begin
  bulk.valid := true;
  bulk.tk := budget;
  budget := budget - 1;
endrule;

-- Faults: a single-bit error for the scrub mix, and for the forwarding and
-- barrier mixes an uncorrectable error on a word that no operation has read
-- and not yet written.
ruleset w : word_t do
  rule "bit error in a word"
    !injected & mem[w].ecc = E_OK & mode != M_HOLD
    & w <= 1
    & (mode = M_SCRUB
       | ( !p_touches(p2, w) & !p_touches(p3, w) & !p_touches(p4, w)
          & !p_touches(p5, w) & !(mode = M_FORWARD & w = 1)))
  ==>
  begin
    injected := true;
    if mode = M_SCRUB then
      mem[w].ecc := E_SINGLE;
    else
      mem[w].ecc := E_DOUBLE;
      refpois[w] := true;
    endif;
  endrule;
endruleset;

-- One clock cycle. op names the operation source granted (NONE for none), g0
-- and g1 the head granted each bank for a plain access (0 for none). Every
-- legal grant that leaves no requester out is explored, so every order of
-- the work-conserving arbiter, the remote share included, is a subset.
ruleset op : opsel_t; g0 : psel_t; g1 : psel_t do
  rule "clock"
    maximal_grant(op, g0, g1)
  ==>
  var g : array [bank_t] of psel_t;
      h : head_t;
      slot : pick_t;
      pick : picks_t;
      n1 : pop_t;
      n2 : pop_t;
      n3 : pop_t;
      n4 : pop_t;
      n5 : pop_t;
      nbp : array [bank_t] of bp_t;
      ne : array [slot_t] of req_t;
      noff : array [slot_t] of offer_t;
      anyheld : boolean;
      odec : dec_t;
  begin
    -- Check progress. With nothing granted and nothing in flight, every
    -- waiting entry is offered unheld in the next cycle, except a scrub queued
    -- in the last one, so a second such cycle can only be a deadlock.
    if op = NONE & g0 = 0 & g1 = 0 & !bp[0].valid & !bp[1].valid
       & !p1.valid & !p2.valid & !p3.valid & !p4.valid & !p5.valid
       & !dec.valid & exists s : slot_t do e[s].valid endexists then
      if stalled then
        error "a request waits with nothing in flight and nothing granted";
      endif;
      stalled := true;
    else
      stalled := false;
    endif;

    odec := dec;
    undefine dec;
    dec.valid := false;
    g[0] := g0;
    g[1] := g1;

    -- Drive the banks
    bank_stage(bp, p1, n2);  -- fault:late_load

    -- Round and encode into the write-back register
    n5 := p4;

    -- Execute. An integer operation takes the result of the operation one
    -- ahead (now in P4) at its input. An FP operation aligned its operand in
    -- P2 and takes nothing here.
    n4 := p3;
    if p3.valid then
      if !is_fp(p3.kind) then
        for b : bank_t do
          if p_touches(p3, b) & p_touches(p4, b) then
            forward(n4, p4, b, false);
          endif;
        endfor;
      endif;
      n4.pois := false;
      for b : bank_t do
        if p_touches(p3, b) then
          n4.pois := n4.pois | n4.bad[b];
        endif;
      endfor;
      n4.res := compute(n4, n4.v);
      serialize(n4);
      -- fault:wake_at_execute
      -- Only a poisoned operation forwards its operand, and only a barrier
      -- operation needs it at write-back.
      if !n4.pois then
        undefine n4.bad;
        if !is_barrier(n4.kind) then
          undefine n4.v;
        endif;
      endif;
    endif;

    -- Correct the read and take the youngest older operation on each word:
    -- two ahead from P4, three ahead from the write-back register.
    n3 := p2;
    if p2.valid then
      for b : bank_t do
        if p_touches(p2, b) then
          if p_touches(p4, b) then
            forward(n3, p4, b, false);
          elsif p_touches(p5, b) then
            forward(n3, p5, b, true);
          endif;
        endif;
      endfor;
    endif;

    -- Grant: load the bank port registers from the offers
    pick := head_picks();
    clear_op(n1);
    for b : bank_t do
      undefine nbp[b];
      nbp[b].valid := false;
    endfor;
    if op != NONE then
      slot := op_slot(pick, op);
      n1.valid := true;
      n1.slot := slot;
      n1.kind := e[slot].kind;
      n1.word := e[slot].word;
      n1.tk := e[slot].tk;
      undefine n1.cap;  -- fault:scrub_capture
    endif;
    for b : bank_t do
      if g[b] != 0 then
        slot := plain_slot(pick, g[b] - 1);
        for x : word_t do
          if offered(slot, x) & bank_of(x) = b then
            nbp[b].word := x;
          endif;
        endfor;
        nbp[b].valid := true;
        nbp[b].slot := slot;
        nbp[b].store := is_store(e[slot].kind);
        if nbp[b].store then
          nbp[b].val := store_value(e[slot].kind, nbp[b].word);
        else
          undefine nbp[b].val;
        endif;
        nbp[b].tk := e[slot].tk;
      endif;
    endfor;

    -- Heads see last cycle's grants
    ne := e;
    for b : bank_t do
      if bp[b].valid then
        see_grant(ne[bp[b].slot], bp[b].tk, bp[b].word);
      endif;
    endfor;
    if p1.valid then
      for x : word_t do
        if p_touches(p1, x) then
          see_grant(ne[p1.slot], p1.tk, x);
        endif;
      endfor;
    endif;

    -- Free the slots whose last grant was seen, and move entries up into free
    -- slots
    for s : slot_t do
      if ne[s].valid then
        if forall x : word_t do
             !touches(ne[s].kind, ne[s].word, x) | ne[s].done[x]
           endforall then
          clear_req(ne[s]);
        endif;
      endif;
    endfor;
    for hh : head_t do
      if n[hh].valid then
        if !ne[2 * hh].valid then
          ne[2 * hh] := n[hh];
          clear_req(n[hh]);
        elsif !ne[2 * hh + 1].valid then
          ne[2 * hh + 1] := n[hh];
          clear_req(n[hh]);
        endif;
      endif;
    endfor;
    if bulk.valid & !ne[5].valid then
      load_entry(ne[5], K_BYTES, 0, bulk.tk);
      undefine bulk;
      bulk.valid := false;
    endif;

    -- Decide the offers of the next cycle from the slots and this cycle's
    -- flops
    for s : slot_t do
      clear_offer(noff[s]);
      if ne[s].valid then
        if is_plain(ne[s].kind) then
          anyheld := false;
          for x : word_t do
            if touches(ne[s].kind, ne[s].word, x) & held(x) then
              anyheld := true;
            endif;
          endfor;
          for x : word_t do
            -- A held word of a 64-bit access holds its partner.
            noff[s].words[x] := touches(ne[s].kind, ne[s].word, x)
                                & !ne[s].done[x]
                                & !(anyheld & is_wide(ne[s].kind)) & !held(x);
          endfor;
        elsif !fp_wait(ne[s].kind, ne[s].word) then
          for x : word_t do
            noff[s].words[x] := touches(ne[s].kind, ne[s].word, x);
          endfor;
          for t : src_t do
            noff[s].mask[t] := false;
          endfor;
          for t : slot_t do
            if t != s & is_op_slot(t) then
              if (exists x : word_t do
                    op_offers(t, x) & touches(ne[s].kind, ne[s].word, x)
                  endexists)
                 & (is_fp(e[t].kind) | is_fp(ne[s].kind)) then
                noff[s].mask[src_of(t)] := true;  -- fault:fp_wait
              endif;
            endif;
          endfor;
        endif;
      endif;
    endfor;

    -- Queue a scrub from the read decode of the last cycle's loads. It is
    -- offered from the cycle after next.
    if odec.valid then
      request_scrub(ne[4], odec.word);
    endif;

    -- Commit the registers
    bp := nbp;  -- fault:late_load
    p5 := n5;
    p4 := n4;
    p3 := n3;
    p2 := n2;
    p1 := n1;
    e := ne;
    off := noff;
  endrule;
endruleset;

-- Properties

function plain_refused() : boolean;
var pick : picks_t;
begin
  pick := head_picks();
  return exists h : head_t do
           exists b : bank_t do
             offers_on(pick, h, b) & refused(b) & !reserved(b)
           endexists
         endexists;
end;

invariant "memory matches the serial order when the pipeline is idle"
  !idle()
  | forall w : word_t do
      (refpois[w] & mem[w].ecc = E_DOUBLE)
      | (!refpois[w] & mem[w].ecc != E_DOUBLE & mem[w].val = ref[w])
    endforall;

invariant "parked waits match the serial order when the pipeline is idle"
  !idle() | parked = refpark;

-- Scenarios that must be reached

cover "an integer result is taken one ahead at the execute input"
  p3.valid & p4.valid & !is_fp(p3.kind) & !is_fp(p4.kind) & !p4.pois
  & p_overlap(p3, p4);

cover "an integer result is taken two ahead from P4"
  p2.valid & p4.valid & !is_fp(p4.kind) & !p4.pois & p_overlap(p2, p4);

cover "a result is taken three ahead from the write-back register"
  p2.valid & p5.valid & !p5.pois & p_overlap(p2, p5) & !p_overlap(p2, p4);

cover "an operation takes a rounded FP result three ahead"
  p2.valid & p5.valid & is_fp(p5.kind) & !p5.pois & p_overlap(p2, p5);

cover "an FP operation follows an integer one two ahead"
  p2.valid & p4.valid & is_fp(p2.kind) & !is_fp(p4.kind) & p_overlap(p2, p4);

cover "a 64-bit operation takes its words from two operations"
  p2.valid & is_wide(p2.kind) & p4.valid & p5.valid
  & !is_wide(p4.kind) & !is_wide(p5.kind) & p4.word != p5.word;

cover "an operation waits for an FP result"
  exists s : slot_t do
    is_op_slot(s) & !off[s].words[e[s].word] & p2.valid & is_fp(p2.kind)
    & overlap(e[s].kind, e[s].word, p2.kind, p2.word)
  endexists;

cover "one head's two slots hold a load and then an atomic on its word"
  exists h : head_t do
    exists s : slot_t do
      src_of(s) = h & s <= 3 & e[s].valid & e[s].kind = K_LD32
      & is_op_slot(2 * h + 1 - s % 2) & e[2 * h + 1 - s % 2].tk < e[s].tk
      & e[2 * h + 1 - s % 2].word = e[s].word
    endexists
  endexists;

cover "both heads hold a plain access and then an atomic on one word"
  forall h : head_t do
    exists s : slot_t do
      src_of(s) = h & s <= 3 & e[s].valid & is_plain(e[s].kind)
      & e[s].word = 0 & is_op_slot(2 * h + 1 - s % 2)
      & e[2 * h + 1 - s % 2].tk < e[s].tk
    endexists
  endforall;

cover "the arbiter removes a word granted in the cycle before"
  (bp[0].valid | bp[1].valid | p1.valid)
  & exists s : slot_t do
      exists w : word_t do
        off[s].words[w] & granted_last(s, w)
      endexists
    endexists;

cover "a second entry is offered while its head waits to see the first one's grant"
  (bp[0].valid | bp[1].valid | p1.valid)
  & exists s : slot_t do
      s <= 3 & e[s].valid & e[2 * (s / 2) + 1 - s % 2].valid
      & e[2 * (s / 2) + 1 - s % 2].tk < e[s].tk & complete(s)
      & exists w : word_t do offered(2 * (s / 2) + 1 - s % 2, w) endexists
    endexists;

cover "a plain access is refused on the bank of last cycle's operation"
  p1.valid & plain_refused();

cover "a plain access on the write-back bank meets the reservation"
  p4.valid & p_touches(p4, 0)
  & exists s : slot_t do off[s].words[2] & !is_op_slot(s) endexists;

cover "two 64-bit plain accesses meet on the pair"
  exists s : slot_t do
    exists t : slot_t do
      s <= 1 & t >= 2 & t <= 3 & e[s].valid & e[t].valid
      & e[s].kind = K_ST64 & e[t].kind = K_LD64
    endexists
  endexists;

cover "a scrub enters the pipeline"
  p1.valid & p1.slot = 4;

cover "a store meets a pending scrub"
  e[4].valid & exists s : slot_t do
    s <= 3 & e[s].valid & e[s].kind = K_ST32 & e[s].word = e[4].word
  endexists;

cover "a wait parks"
  parked > 0;

cover "a phase flip wakes a parked wait"
  p5.valid & !p5.pois & (p5.kind = K_ARRIVE | p5.kind = K_BYTES)
  & p5.v[0] = 1 & parked > 0;

cover "poison wakes a parked wait"
  p5.valid & is_barrier(p5.kind) & p5.pois & parked > 0;

cover "a bulk update flips the phase"
  p5.valid & !p5.pois & p5.kind = K_BYTES & p5.v[0] = 1;

cover "the bulk head waits for its update register"
  bulk.valid & e[5].valid;
