-- Imst-DSM target bank path and atomic pipeline, cycle by cycle
--
-- Three registered stages: offer (every head registers what it asks for in
-- the next cycle from its own registers), grant (the arbiter reads only offer
-- registers and its own registers and loads the bank port registers) and bank
-- (each macro is driven from its bank port register or from the write-back
-- register of the atomic pipeline). The atomic pipeline has five stages:
-- P1 bank read, P2 correction and forwarding, P3 execute, P4 rounding and ECC
-- encode, P5 the write-back register that drives the macro.
--
-- Faults of the design review are applied to copies by model/run.sh. Lines
-- that a fault edits carry a "fault:" comment naming it.

const
  BUDGET  : 5;
  RELOAD  : 2;
  NONE    : 4;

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

  -- An entry of a queue head or of the entry behind it.
  req_t : record
    valid : boolean;
    kind  : kind_t;
    word  : word_t;
    tk    : tk_t;
    done  : array [word_t] of boolean;
  end;

  -- Offer register of an operation source: the one operation with its words,
  -- and the sources whose grant in this cycle it must not follow in the next.
  ooff_t : record
    valid : boolean;
    kind  : kind_t;
    word  : word_t;
    mask  : array [src_t] of boolean;
  end;

  -- Bank port register of a plain access.
  bp_t : record
    valid : boolean;
    head  : head_t;
    word  : word_t;
    store : boolean;
    val   : val_t;
    tk    : tk_t;
  end;

  pop_t : record
    valid   : boolean;
    src     : src_t;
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

  scrub_t : record
    valid : boolean;
    word  : word_t;
    cap   : val_t;
  end;

  upd_t : record
    valid : boolean;
    tk    : tk_t;
  end;

var
  mode    : mode_t;
  mem     : array [word_t] of cell_t;
  q       : array [head_t] of req_t;      -- queue heads
  n       : array [head_t] of req_t;      -- entries behind the heads
  poff    : array [head_t] of array [word_t] of boolean;  -- plain offers
  ooff    : array [src_t] of ooff_t;      -- operation offers
  bp      : array [bank_t] of bp_t;       -- bank port registers (plain)
  scrub   : scrub_t;
  bulk    : upd_t;                        -- counted bulk flit at the bulk head
  upd     : upd_t;                        -- bulk update register
  p1      : pop_t;                        -- bank read (the op's bank port)
  p2      : pop_t;                        -- correct and forward
  p3      : pop_t;                        -- execute
  p4      : pop_t;                        -- round and encode
  p5      : pop_t;                        -- write-back register
  parked  : wake_t;
  budget  : budget_t;
  injected : boolean;
  dec     : scrub_t;                      -- read decode of a load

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
      return (k = K_CAS & w = 0) | (k = K_ST32 & w = 2);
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

function p_touches(p : pop_t; w : word_t) : boolean;
begin
  if !p.valid then
    return false;
  endif;
  return touches(p.kind, p.word, w);
end;

function o_touches(o : ooff_t; w : word_t) : boolean;
begin
  if !o.valid then
    return false;
  endif;
  return touches(o.kind, o.word, w);
end;

function overlap(k1 : kind_t; w1 : word_t; k2 : kind_t; w2 : word_t) : boolean;
begin
  return exists w : word_t do touches(k1, w1, w) & touches(k2, w2, w) endexists;
end;

function p_overlap(a : pop_t; b : pop_t) : boolean;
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
-- word; an arrive and a bulk byte update both take one off the count.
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

-- Operation sources

function src_valid(s : src_t) : boolean;
begin
  switch s
  case 0, 1:
    return q[s].valid & !is_plain(q[s].kind);
  case 2:
    return scrub.valid;
  else
    return upd.valid;
  endswitch;
end;

function src_kind(s : src_t) : kind_t;
begin
  switch s
  case 0, 1:
    return q[s].kind;
  case 2:
    return K_SCRUB;
  else
    return K_BYTES;
  endswitch;
end;

function src_word(s : src_t) : word_t;
begin
  if s = 2 then
    return scrub.word;
  endif;
  if s <= 1 then
    if !is_wide(q[s].kind) then
      return q[s].word;
    endif;
  endif;
  return 0;
end;

-- Offer stage, read from flops only (the registers of the cycle before).

-- The same-address hold of a plain access to word w.
function held(w : word_t) : boolean;
begin
  return (exists s : src_t do o_touches(ooff[s], w) endexists)  -- fault:hold_offer
         | p_touches(p1, w) | p_touches(p2, w) | p_touches(p3, w)
         | p_touches(p4, w);
end;

-- An operation is not offered while an FP operation on one of its words is in
-- P1, because it would reach P2 with that operation in P4, before rounding.
function fp_wait(k : kind_t; wd : word_t) : boolean;
begin
  return p1.valid & is_fp(p1.kind) & overlap(k, wd, p1.kind, p1.word);  -- fault:fp_wait
end;

-- Grant stage

-- The banks that the pipeline writes back in the next cycle.
function reserved(b : bank_t) : boolean;
begin
  return p_touches(p4, b);  -- fault:reserve
end;

-- The word of head h's plain request on bank b, if it offers one.
function offers_on(h : head_t; b : bank_t) : boolean;
begin
  return exists w : word_t do poff[h][w] & bank_of(w) = b endexists;
end;

function valid_grant(op : opsel_t; g0 : psel_t; g1 : psel_t) : boolean;
var g : array [bank_t] of psel_t;
    h : head_t;
begin
  g[0] := g0;
  g[1] := g1;
  if op != NONE then
    if !ooff[op].valid then
      return false;
    endif;
    -- The operation must not follow a source it depends on by one cycle.
    if p1.valid then
      if ooff[op].mask[p1.src] then
        return false;
      endif;
    endif;
    for b : bank_t do
      if touches(ooff[op].kind, ooff[op].word, b) then
        if reserved(b) | g[b] != 0 then
          return false;
        endif;
      endif;
    endfor;
  endif;
  for b : bank_t do
    if g[b] != 0 then
      h := g[b] - 1;
      if reserved(b) | !offers_on(h, b) then
        return false;
      endif;
      -- Pair rule: both words of a plain 64-bit access are granted together.
      if offers_on(h, 1 - b) & g[1 - b] != g[b] & is_wide(q[h].kind) then
        return false;
      endif;
    endif;
  endfor;
  return true;
end;

-- The arbiter is work-conserving: no bank is left idle that a requester in
-- the grant could still have, and an operation that could still enter does.
function maximal_grant(op : opsel_t; g0 : psel_t; g1 : psel_t) : boolean;
begin
  if !valid_grant(op, g0, g1) then
    return false;
  endif;
  if op = NONE then
    if exists s : src_t do valid_grant(s, g0, g1) endexists then
      return false;
    endif;
  endif;
  for h : psel_t do
    if h != 0 then
      if g0 = 0 & valid_grant(op, h, g1) then
        return false;
      endif;
      if g1 = 0 & valid_grant(op, g0, h) then
        return false;
      endif;
      if g0 = 0 & g1 = 0 & valid_grant(op, h, h) then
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

-- Bank stage, write-back half: result check, bank write, park and wake.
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

-- A load that corrects a single-bit error queues a scrub. A request that
-- finds the scrub queue full is dropped, since the next read asks again.
procedure request_scrub(w : word_t);
begin
  if !scrub.valid then
    scrub.valid := true;
    scrub.word := w;
    undefine scrub.cap;  -- fault:scrub_capture
  endif;
end;

-- Bank stage, plain half: the access that the bank port register drives.
procedure plain_access(b : bank_t);
var w : word_t;
begin
  w := bp[b].word;
  order_source(bp[b].head, bp[b].tk);
  if bp[b].store then
    mem[w].val := bp[b].val;
    mem[w].ecc := E_OK;
    ref[w] := bp[b].val;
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

-- Take word w for an operation from an older one. A poisoned operation writes
-- nothing, so it passes on its own operand with that word's poison. An FP
-- result is final only in P5; taken earlier it is wrong.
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

function idle() : boolean;
begin
  return !q[0].valid & !q[1].valid & !n[0].valid & !n[1].valid
         & !scrub.valid & !dec.valid & !bulk.valid & !upd.valid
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
  for h : head_t do
    clear_req(q[h]);
    clear_req(n[h]);
    for w : word_t do
      poff[h][w] := false;
    endfor;
  endfor;
  for s : src_t do
    undefine ooff[s];
    ooff[s].valid := false;
    lastser[s] := BUDGET + 1;
  endfor;
  for b : bank_t do
    undefine bp[b];
    bp[b].valid := false;
  endfor;
  undefine scrub;
  scrub.valid := false;
  undefine bulk;
  bulk.valid := false;
  undefine upd;
  upd.valid := false;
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
  case M_HOLD:
    budget := BUDGET - 1;
  else
    budget := BUDGET - 1;
  endswitch;
  injected := false;
  undefine dec;
  dec.valid := false;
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
    n[h].valid := true;
    n[h].kind := k;
    if is_wide(k) then
      n[h].word := 0;
    else
      n[h].word := w;
    endif;
    n[h].tk := budget;
    undefine n[h].done;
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
      drives : array [bank_t] of boolean;
      h : head_t;
      w : word_t;
      n1 : pop_t;
      n2 : pop_t;
      n3 : pop_t;
      n4 : pop_t;
      n5 : pop_t;
      nbp : array [bank_t] of bp_t;
      npoff : array [head_t] of array [word_t] of boolean;
      nooff : array [src_t] of ooff_t;
      anyheld : boolean;
      odec : scrub_t;
  begin
    odec := dec;
    undefine dec;
    dec.valid := false;
    g[0] := g0;
    g[1] := g1;

    -- Bank stage. A macro is driven by the write-back register where P5
    -- writes it, and otherwise by its bank port register. Reads see the
    -- memory of the start of the cycle.
    for b : bank_t do
      drives[b] := p_touches(p5, b);
      if drives[b] & (bp[b].valid | p_touches(p1, b)) then
        error "the write-back and a bank port drove one macro";
      endif;
    endfor;
    n2 := p1;
    if p1.valid then
      undefine n2.v;
      undefine n2.bad;
      for b : bank_t do
        if p_touches(p1, b) then
          n2.v[b] := mem[b].val;
          n2.bad[b] := mem[b].ecc = E_DOUBLE;
        endif;
      endfor;
      if p1.src <= 1 then
        order_source(p1.src, p1.tk);
      elsif p1.src = 3 then
        order_source(3, p1.tk);
      endif;
      undefine n2.src;
      undefine n2.tk;
    endif;
    for b : bank_t do
      if bp[b].valid & !drives[b] then
        plain_access(b);
      endif;
    endfor;
    if p5.valid then
      writeback();
    endif;

    -- Atomic pipeline. P4 rounds and encodes into the write-back register.
    n5 := p4;

    -- P3 executes. An integer operation takes the result of the operation
    -- one ahead (now in P4) at its input. An FP operation aligned its
    -- operand in P2 and takes nothing here.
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

    -- P2 corrects the read and takes the youngest older operation on each
    -- word: two ahead from P4, three ahead from the write-back register.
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

    -- Grant stage: load the bank port registers and clear the granted words
    -- in their heads.
    clear_op(n1);
    for b : bank_t do
      undefine nbp[b];
      nbp[b].valid := false;
    endfor;
    if op != NONE then
      n1.valid := true;
      n1.src := op;
      n1.kind := ooff[op].kind;
      if is_wide(n1.kind) then
        n1.word := 0;
      else
        n1.word := ooff[op].word;
      endif;
      switch op
      case 0, 1:
        n1.tk := q[op].tk;
        clear_req(q[op]);
      case 2:
        undefine n1.tk;
        undefine n1.cap;  -- fault:scrub_capture
        undefine scrub;
        scrub.valid := false;
      else
        n1.tk := upd.tk;
        undefine upd;
        upd.valid := false;
      endswitch;
    endif;
    for b : bank_t do
      if g[b] != 0 then
        h := g[b] - 1;
        for x : word_t do
          if poff[h][x] & bank_of(x) = b then
            w := x;
          endif;
        endfor;
        nbp[b].valid := true;
        nbp[b].head := h;
        nbp[b].word := w;
        nbp[b].store := is_store(q[h].kind);
        if nbp[b].store then
          nbp[b].val := store_value(q[h].kind, w);
        else
          undefine nbp[b].val;
        endif;
        nbp[b].tk := q[h].tk;
        q[h].done[w] := true;
      endif;
    endfor;
    for hh : head_t do
      if q[hh].valid then
        if is_plain(q[hh].kind) then
          if forall x : word_t do
               !touches(q[hh].kind, q[hh].word, x) | q[hh].done[x]
             endforall then
            clear_req(q[hh]);
          endif;
        endif;
      endif;
      -- A head that retires is followed by its next entry in the same cycle.
      if !q[hh].valid & n[hh].valid then
        q[hh] := n[hh];
        for x : word_t do
          q[hh].done[x] := false;
        endfor;
        clear_req(n[hh]);
      endif;
    endfor;
    -- The bulk head hands its count to a free update register.
    if bulk.valid & !upd.valid then
      upd := bulk;
      undefine bulk;
      bulk.valid := false;
    endif;

    -- Offer stage for the next cycle, from the heads and the flops of this
    -- cycle.
    for hh : head_t do
      for x : word_t do
        npoff[hh][x] := false;
      endfor;
      if q[hh].valid then
        if is_plain(q[hh].kind) then
          anyheld := false;
          for x : word_t do
            if touches(q[hh].kind, q[hh].word, x) & held(x) then
              anyheld := true;
            endif;
          endfor;
          for x : word_t do
            -- A held word of a 64-bit access holds its partner.
            npoff[hh][x] := touches(q[hh].kind, q[hh].word, x) & !q[hh].done[x]
                            & !(anyheld & is_wide(q[hh].kind)) & !held(x);
          endfor;
        endif;
      endif;
    endfor;
    for s : src_t do
      undefine nooff[s];
      nooff[s].valid := false;
      if src_valid(s) then
        if !fp_wait(src_kind(s), src_word(s)) then
          nooff[s].valid := true;
          nooff[s].kind := src_kind(s);
          nooff[s].word := src_word(s);
          for t : src_t do
            nooff[s].mask[t] := false;
            if ooff[t].valid then
              if overlap(ooff[t].kind, ooff[t].word, nooff[s].kind, src_word(s))
                 & (is_fp(ooff[t].kind) | is_fp(nooff[s].kind)) then
                nooff[s].mask[t] := true;  -- fault:fp_wait
              endif;
            endif;
          endfor;
        endif;
      endif;
    endfor;

    -- The read decode of the last cycle's loads queues a scrub of a
    -- corrected word, offered from the cycle after next.
    if odec.valid then
      request_scrub(odec.word);
    endif;

    -- Commit the registers.
    p5 := n5;
    p4 := n4;
    p3 := n3;
    p2 := n2;
    p1 := n1;
    bp := nbp;
    poff := npoff;
    ooff := nooff;
  endrule;
endruleset;

-- Properties

invariant "memory matches the serial order when the pipeline is idle"
  !idle()
  | forall w : word_t do
      (refpois[w] & mem[w].ecc = E_DOUBLE)
      | (!refpois[w] & mem[w].ecc != E_DOUBLE & mem[w].val = ref[w])
    endforall;

invariant "parked waits match the serial order when the pipeline is idle"
  !idle() | parked = refpark;

liveness "the pipeline drains"
  idle();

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
  exists s : src_t do
    src_valid(s) & !ooff[s].valid & p2.valid & is_fp(p2.kind)
    & overlap(src_kind(s), src_word(s), p2.kind, p2.word)
  endexists;

cover "poison is forwarded"
  p2.valid & p4.valid & p4.pois & p_overlap(p2, p4);

cover "a plain access is held by an operation's offer register"
  exists h : head_t do
    q[h].valid & is_plain(q[h].kind)
    & exists s : src_t do
        exists w : word_t do
          o_touches(ooff[s], w) & touches(q[h].kind, q[h].word, w)
          & !q[h].done[w]
        endexists
      endexists
  endexists;

cover "a plain access on the write-back bank meets the reservation"
  p4.valid & p_touches(p4, 0) & exists h : head_t do poff[h][2] endexists;

cover "two 64-bit plain accesses meet on the pair"
  q[0].valid & q[1].valid & q[0].kind = K_ST64 & q[1].kind = K_LD64;

cover "a scrub enters the pipeline"
  p1.valid & p1.src = 2;

cover "a store meets a pending scrub"
  scrub.valid & exists h : head_t do
    q[h].valid & q[h].kind = K_ST32 & q[h].word = scrub.word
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
  bulk.valid & upd.valid;
