-- Imst-DSM atomic pipeline and bank arbitration

const
  BUDGET  : 5;
  RELOAD  : 2;
  SEQMAX  : 2 * BUDGET;

  -- Each rule of the design can be turned off to show the failure it prevents.
  FIX_FP_INTERLOCK     : true;
  FIX_POISON_FORWARD   : true;
  FIX_SAME_ADDR_HOLD   : true;
  FIX_PAIR_GRANT       : true;
  FIX_SCRUB_RMW        : true;
  FIX_PARK_AT_WRITEBACK : true;
  FIX_HELD_OPERAND_RELOAD : true;
  FIX_POISON_PER_WORD  : true;

type
  word_t  : 0..1;
  val_t   : 0..3;
  queue_t : 0..1;
  owner_t : 0..3;
  seq_t   : 0..SEQMAX;
  last_t  : -1..SEQMAX;
  wake_t  : 0..BUDGET;
  budget_t : 0..BUDGET;

  kind_t : enum { K_ADD, K_FADD, K_CAS, K_ADD64, K_LD32, K_ST32, K_LD64, K_ST64,
                  K_SCRUB, K_ARRIVE, K_WAIT };
  mode_t : enum { M_FORWARD, M_PLAIN, M_BARRIER };
  ecc_t  : enum { E_OK, E_SINGLE, E_DOUBLE };
  src_t  : enum { SRC_S3, SRC_S4, SRC_WB, SRC_READ };

  cell_t : record
    val : val_t;
    ecc : ecc_t;
  end;

  qop_t : record
    valid  : boolean;
    kind   : kind_t;
    word   : word_t;
    done   : array [word_t] of boolean;
    stale  : boolean;
    torn   : boolean;
  end;

  pop_t : record
    valid   : boolean;
    kind    : kind_t;
    word    : word_t;
    seq     : seq_t;
    v       : array [word_t] of val_t;
    bad     : array [word_t] of boolean;
    pois    : boolean;
    res     : array [word_t] of val_t;
    cap     : val_t;
    exp     : array [word_t] of val_t;
    exppois : boolean;
    exppark : boolean;
    expwake : wake_t;
  end;

  wb_t : record
    valid : array [word_t] of boolean;
    val   : array [word_t] of val_t;
    pois  : array [word_t] of boolean;
  end;

  scrub_t : record
    valid : boolean;
    word  : word_t;
    cap   : val_t;
  end;

var
  mode    : mode_t;
  mem     : array [word_t] of cell_t;
  q       : array [queue_t] of qop_t;
  scrub   : scrub_t;
  p2      : pop_t;
  p3      : pop_t;
  p4      : pop_t;
  wb      : wb_t;
  parked  : wake_t;
  budget  : budget_t;
  injected : boolean;

  -- serial-order reference
  ref     : array [word_t] of val_t;
  refpois : array [word_t] of boolean;
  refpark : wake_t;
  serial  : seq_t;
  lastw   : array [word_t] of last_t;

-- Operation classes

function is_wide(k : kind_t) : boolean;
begin
  return k = K_ADD64 | k = K_LD64 | k = K_ST64 | k = K_ARRIVE | k = K_WAIT;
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
  return k = K_ARRIVE | k = K_WAIT;
end;

function in_menu(m : mode_t; k : kind_t; w : word_t) : boolean;
begin
  if is_wide(k) & w != 0 then
    return false;
  endif;
  switch m
  case M_FORWARD:
    return k = K_ADD | k = K_FADD | k = K_ADD64 | (k = K_CAS & w = 0);
  case M_PLAIN:
    return (k = K_ADD & w = 0) | ((k = K_LD32 | k = K_ST32) & w = 0)
           | k = K_LD64 | k = K_ST64;
  else
    return k = K_ARRIVE | k = K_WAIT;
  endswitch;
end;

function q_touches(i : queue_t; w : word_t) : boolean;
begin
  return q[i].valid & (is_wide(q[i].kind) | q[i].word = w);
end;

function p_touches(p : pop_t; w : word_t) : boolean;
begin
  if !p.valid then
    return false;
  endif;
  return is_wide(p.kind) | p.word = w;
end;

function store_value(k : kind_t; w : word_t) : val_t;
begin
  if k = K_ST32 then
    return 3;
  endif;
  return w + 1;
end;

-- New value of the words an operation touches, from its old value. An FP add
-- adds two and an integer add one, modulo four. The 64-bit add carries from
-- the low word into the high word. A barrier keeps its pending arrivals in the
-- low word and its phase in the high word.
function compute(p : pop_t; old : array [word_t] of val_t) : array [word_t] of val_t;
var res : array [word_t] of val_t;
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
    if FIX_SCRUB_RMW then
      res[p.word] := old[p.word];
    else
      res[p.word] := p.cap;
    endif;
  case K_ARRIVE:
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

-- Forwarding table

-- Youngest older source of word w for the operation in S2. The S3 result is
-- taken combinationally, the S4 result from its register, and the write-back
-- register holds the word written in the previous cycle.
function s2_source(w : word_t; oldwb : wb_t) : src_t;
begin
  if p_touches(p3, w) then
    return SRC_S3;
  elsif p_touches(p4, w) then
    return SRC_S4;
  elsif oldwb.valid[w] then
    return SRC_WB;
  endif;
  return SRC_READ;
end;

-- An operation holds in S2 while the result it needs is an FP add not yet
-- rounded, which is in S3 or S4.
function s2_stalls() : boolean;
var s : src_t;
begin
  if !p2.valid | !FIX_FP_INTERLOCK then
    return false;
  endif;
  for w : word_t do
    if p_touches(p2, w) then
      s := s2_source(w, wb);
      if s = SRC_S3 & is_fp(p3.kind) then
        return true;
      endif;
      if s = SRC_S4 & is_fp(p4.kind) then
        return true;
      endif;
    endif;
  endfor;
  return false;
end;

-- Take word w for the operation in S2 from an older operation on it. A
-- poisoned operation writes nothing, so it passes on its own operand with that
-- word's poison.
procedure forward(src : pop_t; w : word_t);
begin
  if src.pois & FIX_POISON_FORWARD & FIX_POISON_PER_WORD then
    p2.v[w] := src.v[w];
    p2.bad[w] := src.bad[w];
  elsif src.pois & FIX_POISON_FORWARD then
    p2.v[w] := src.v[w];
    p2.bad[w] := true;
  elsif is_fp(src.kind) then
    p2.v[w] := (src.res[w] + 3) % 4;
    p2.bad[w] := false;
  else
    p2.v[w] := src.res[w];
    p2.bad[w] := false;
  endif;
end;

-- Bank grants

function wb_busy(b : word_t) : boolean;
begin
  return p_touches(p4, b);
end;

function held(b : word_t) : boolean;
begin
  return FIX_SAME_ADDR_HOLD & (p_touches(p2, b) | p_touches(p3, b));
end;

function wants(o : owner_t; b : word_t) : boolean;
begin
  switch o
  case 1, 2:
    if !q_touches(o - 1, b) then
      return false;
    endif;
    if is_plain(q[o - 1].kind) then
      return !q[o - 1].done[b];
    endif;
    return true;
  case 3:
    return scrub.valid & scrub.word = b;
  else
    return false;
  endswitch;
end;

function to_pipe(o : owner_t) : boolean;
begin
  return o = 3 | ((o = 1 | o = 2) & !is_plain(q[o - 1].kind));
end;

function valid_grant(g0 : owner_t; g1 : owner_t) : boolean;
var g : array [word_t] of owner_t;
    wide : boolean;
begin
  g[0] := g0;
  g[1] := g1;
  for b : word_t do
    if g[b] != 0 then
      if wb_busy(b) | !wants(g[b], b) then
        return false;
      endif;
      if !to_pipe(g[b]) & held(b) then
        return false;
      endif;
      if g[b] = 3 then
        wide := false;
      else
        wide := is_wide(q[g[b] - 1].kind);
      endif;
      -- Both words of a pipeline operation enter S1 together, and the
      -- pair grant does the same for plain accesses.
      if wide & (to_pipe(g[b]) | FIX_PAIR_GRANT
                 | is_store(q[g[b] - 1].kind)) then
        if wants(g[b], 1 - b) & g[1 - b] != g[b] then
          return false;
        endif;
      endif;
    endif;
  endfor;
  -- One operation enters S1 per cycle, and only when S2 moves on.
  if to_pipe(g0) & to_pipe(g1) & g0 != g1 then
    return false;
  endif;
  if (to_pipe(g0) | to_pipe(g1)) & p2.valid & s2_stalls() then
    return false;
  endif;
  return true;
end;

-- Reference

procedure order_write(w : word_t; s : seq_t);
begin
  if s <= lastw[w] then
    error "writes to one word landed out of serial order";
  endif;
  lastw[w] := s;
end;

-- A load granted one word at a time is torn when one update changes both a
-- word it has read and one it has not, or changes a word it has not read
-- after a word it has read has changed.
procedure note_write(touched : array [word_t] of boolean);
var read_hit : boolean;
    unread_hit : boolean;
begin
  for i : queue_t do
    if q[i].valid then
      if q[i].kind = K_LD64 & (q[i].done[0] | q[i].done[1]) then
        read_hit := false;
        unread_hit := false;
        for w : word_t do
          if touched[w] then
            if q[i].done[w] then
              read_hit := true;
            else
              unread_hit := true;
            endif;
          endif;
        endfor;
        if unread_hit & (read_hit | q[i].stale) then
          q[i].torn := true;
        endif;
        if read_hit then
          q[i].stale := true;
        endif;
      endif;
    endif;
  endfor;
end;

-- Serialize an operation entering S1 and record what it must return.
procedure serialize(var p : pop_t);
var touched_bad : boolean;
    newv : array [word_t] of val_t;
    touched : array [word_t] of boolean;
begin
  p.seq := serial;
  serial := serial + 1;
  touched_bad := false;
  for w : word_t do
    if p_touches(p, w) & refpois[w] then
      touched_bad := true;
    endif;
  endfor;
  undefine p.exp;
  p.exppark := false;
  p.expwake := 0;
  p.exppois := touched_bad;
  if touched_bad then
    if is_barrier(p.kind) then
      p.expwake := refpark;
      refpark := 0;
    endif;
    return;
  endif;
  for w : word_t do
    if p_touches(p, w) then
      p.exp[w] := ref[w];
    endif;
  endfor;
  if p.kind = K_WAIT then
    if ref[1] % 2 = 0 then
      p.exppark := true;
      refpark := refpark + 1;
    endif;
  endif;
  if p.kind = K_ARRIVE & ref[0] = 1 then
    p.expwake := refpark;
    refpark := 0;
  endif;
  if p.kind != K_SCRUB then
    newv := compute(p, ref);
    for w : word_t do
      touched[w] := p_touches(p, w);
      if touched[w] then
        ref[w] := newv[w];
      endif;
    endfor;
    note_write(touched);
  endif;
end;

procedure wake_parked(expected : wake_t);
begin
  if parked != expected then
    error "barrier update woke a different number of waits than the serial order";
  endif;
  parked := 0;
end;

-- Write-back stage: result check, bank write and barrier park and wake.
procedure writeback();
var flip : boolean;
begin
  if p4.exppois != p4.pois then
    error "poison differs from the serial order";
  endif;
  if !p4.pois then
    for w : word_t do
      if p_touches(p4, w) then
        if p4.kind != K_SCRUB & p4.v[w] != p4.exp[w] then
          error "atomic returned a value other than the serial order gives";
        endif;
        mem[w].val := p4.res[w];
        mem[w].ecc := E_OK;
        order_write(w, p4.seq);
      endif;
    endfor;
  endif;
  for w : word_t do
    if p_touches(p4, w) then
      wb.valid[w] := true;
      if p4.pois & FIX_POISON_FORWARD then
        wb.val[w] := p4.v[w];
        wb.pois[w] := p4.bad[w] | !FIX_POISON_PER_WORD;
      else
        wb.val[w] := p4.res[w];
        wb.pois[w] := false;
      endif;
    endif;
  endfor;
  if is_barrier(p4.kind) then
    if p4.pois then
      wake_parked(p4.expwake);
    elsif p4.kind = K_WAIT then
      if (p4.v[1] % 2 = 0) != p4.exppark then
        error "wait parked against the serial order";
      endif;
      if p4.exppark then
        parked := parked + 1;
      endif;
    else
      flip := p4.v[0] = 1;
      if FIX_PARK_AT_WRITEBACK then
        if flip then
          wake_parked(p4.expwake);
        elsif p4.expwake != 0 then
          error "barrier update woke nothing where the serial order wakes";
        endif;
      endif;
    endif;
  endif;
end;

-- A load that corrects a single-bit error asks for a scrub. A request that
-- finds the scrub register full is dropped, since the next read asks again.
procedure request_scrub(w : word_t);
begin
  if !scrub.valid then
    scrub.valid := true;
    scrub.word := w;
    if FIX_SCRUB_RMW then
      undefine scrub.cap;
    else
      scrub.cap := mem[w].val;
    endif;
  endif;
end;

procedure plain_grant(i : queue_t; b : word_t);
begin
  if is_store(q[i].kind) then
    mem[b].val := store_value(q[i].kind, b);
    mem[b].ecc := E_OK;
  else
    if (mem[b].ecc = E_DOUBLE) != refpois[b] then
      error "load poison differs from the serial order";
    endif;
    if !refpois[b] & mem[b].val != ref[b] then
      error "load returned a value other than the serial order gives";
    endif;
    if mem[b].ecc = E_SINGLE then
      request_scrub(b);
    endif;
  endif;
  q[i].done[b] := true;
end;

procedure plain_complete(i : queue_t);
var touched : array [word_t] of boolean;
begin
  for w : word_t do
    if q_touches(i, w) then
      if !q[i].done[w] then
        return;
      endif;
    endif;
  endfor;
  if is_store(q[i].kind) then
    for w : word_t do
      if q_touches(i, w) then
        order_write(w, serial);
        ref[w] := store_value(q[i].kind, w);
        refpois[w] := false;
      endif;
    endfor;
    for w : word_t do
      touched[w] := q_touches(i, w);
    endfor;
    note_write(touched);
    serial := serial + 1;
  elsif q[i].kind = K_LD64 & q[i].torn then
    error "64-bit load returned a torn pair";
  endif;
  q[i].valid := false;
  undefine q[i].kind;
  undefine q[i].word;
  undefine q[i].done;
  undefine q[i].stale;
  undefine q[i].torn;
end;

procedure enter_s1(o : owner_t; var p : pop_t);
begin
  p.valid := true;
  if o = 3 then
    p.kind := K_SCRUB;
    p.word := scrub.word;
    if FIX_SCRUB_RMW then
      undefine p.cap;
    else
      p.cap := scrub.cap;
    endif;
    scrub.valid := false;
    undefine scrub.word;
    undefine scrub.cap;
  else
    p.kind := q[o - 1].kind;
    if is_wide(p.kind) then
      undefine p.word;
    else
      p.word := q[o - 1].word;
    endif;
    undefine p.cap;
    q[o - 1].valid := false;
    undefine q[o - 1].kind;
    undefine q[o - 1].word;
  endif;
  undefine p.v;
  undefine p.bad;
  for w : word_t do
    if p_touches(p, w) then
      p.v[w] := mem[w].val;
      p.bad[w] := mem[w].ecc = E_DOUBLE;
    endif;
  endfor;
  undefine p.pois;
  undefine p.res;
  serialize(p);
end;

function idle() : boolean;
begin
  return !q[0].valid & !q[1].valid & !scrub.valid
         & !p2.valid & !p3.valid & !p4.valid;
end;

procedure clear_op(var p : pop_t);
begin
  undefine p;
  p.valid := false;
end;

procedure start(m : mode_t);
begin
  mode := m;
  for w : word_t do
    mem[w].ecc := E_OK;
    lastw[w] := -1;
    refpois[w] := false;
  endfor;
  if m = M_BARRIER then
    mem[0].val := RELOAD;
    mem[1].val := 0;
  else
    mem[0].val := 0;
    mem[1].val := 0;
  endif;
  for w : word_t do
    ref[w] := mem[w].val;
  endfor;
  for i : queue_t do
    undefine q[i];
    q[i].valid := false;
  endfor;
  undefine scrub;
  scrub.valid := false;
  clear_op(p2);
  clear_op(p3);
  clear_op(p4);
  undefine wb;
  for w : word_t do
    wb.valid[w] := false;
  endfor;
  parked := 0;
  refpark := 0;
  budget := BUDGET;
  injected := false;
  serial := 0;
end;

startstate "forwarding mix"
begin
  start(M_FORWARD);
end;

startstate "plain access mix"
begin
  start(M_PLAIN);
end;

startstate "barrier mix"
begin
  start(M_BARRIER);
end;

-- Requests arrive at the remote and local queue heads.
ruleset i : queue_t; k : kind_t; w : word_t do
  rule "request arrives"
    !q[i].valid & budget > 0 & in_menu(mode, k, w)
  ==>
  begin
    q[i].valid := true;
    q[i].kind := k;
    if is_wide(k) then
      undefine q[i].word;
    else
      q[i].word := w;
    endif;
    for b : word_t do
      q[i].done[b] := false;
    endfor;
    if k = K_LD64 then
      q[i].stale := false;
      q[i].torn := false;
    else
      undefine q[i].stale;
      undefine q[i].torn;
    endif;
    budget := budget - 1;
  endrule;
endruleset;

-- Faults: a single-bit error for the plain mix, an uncorrectable error on a
-- word no operation holds for the other two.
ruleset w : word_t do
  rule "bit error in a word"
    !injected & mem[w].ecc = E_OK
    & (mode = M_PLAIN
       | (!p_touches(p2, w) & !p_touches(p3, w) & !p_touches(p4, w)
          & !(mode = M_FORWARD & w = 1)))
  ==>
  begin
    injected := true;
    if mode = M_PLAIN then
      mem[w].ecc := E_SINGLE;
    else
      mem[w].ecc := E_DOUBLE;
      refpois[w] := true;
    endif;
  endrule;
endruleset;

-- One clock cycle. Grant g0 and g1 name the owner of each bank: none, the
-- remote queue, the local queue or the scrub register.
ruleset g0 : owner_t; g1 : owner_t do
  rule "clock"
    valid_grant(g0, g1)
  ==>
  var oldwb : wb_t;
      start_parked : wake_t;
      stall : boolean;
      s : src_t;
      g : array [word_t] of owner_t;
      piped : array [word_t] of boolean;
      entered : pop_t;
      flip : boolean;
  begin
    oldwb := wb;
    start_parked := parked;
    stall := s2_stalls();
    g[0] := g0;
    g[1] := g1;

    -- write back
    undefine wb;
    for w : word_t do
      wb.valid[w] := false;
    endfor;
    if p4.valid then
      writeback();
    endif;

    -- execute
    if p3.valid then
      p3.res := compute(p3, p3.v);
      if !FIX_PARK_AT_WRITEBACK & p3.kind = K_ARRIVE & !p3.pois then
        flip := p3.v[0] = 1;
        if flip then
          if start_parked != p3.expwake then
            error "barrier update woke a different number of waits than the serial order";
          endif;
          parked := parked - start_parked;
        elsif p3.expwake != 0 then
          error "barrier update woke nothing where the serial order wakes";
        endif;
      endif;
    endif;

    -- correct and forward
    -- A held operation keeps loading every word that has a source, so it
    -- never falls back to its own read once that source has written.
    if p2.valid & (!stall | FIX_HELD_OPERAND_RELOAD) then
      for w : word_t do
        if p_touches(p2, w) then
          s := s2_source(w, oldwb);
          switch s
          case SRC_S3:
            if !(FIX_FP_INTERLOCK & is_fp(p3.kind)) then
              forward(p3, w);
            endif;
          case SRC_S4:
            if !(FIX_FP_INTERLOCK & is_fp(p4.kind)) then
              forward(p4, w);
            endif;
          case SRC_WB:
            p2.v[w] := oldwb.val[w];
            p2.bad[w] := oldwb.pois[w];
          case SRC_READ:
          endswitch;
        endif;
      endfor;
    endif;
    if p2.valid & !stall then
      p2.pois := false;
      for w : word_t do
        if p_touches(p2, w) then
          p2.pois := p2.pois | p2.bad[w];
        endif;
      endfor;
    endif;

    -- bank read and plain accesses
    clear_op(entered);
    for b : word_t do
      piped[b] := to_pipe(g[b]);
    endfor;
    for b : word_t do
      if g[b] != 0 then
        if piped[b] then
          if !entered.valid then
            enter_s1(g[b], entered);
          endif;
        else
          plain_grant(g[b] - 1, b);
        endif;
      endif;
    endfor;
    for i : queue_t do
      if q[i].valid then
        if is_plain(q[i].kind) then
          plain_complete(i);
        endif;
      endif;
    endfor;

    -- advance
    p4 := p3;
    if stall then
      clear_op(p3);
    else
      p3 := p2;
      p2 := entered;
    endif;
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

cover "an integer result is forwarded from S3"
  p2.valid & p3.valid & !is_wide(p2.kind) & p_touches(p3, p2.word)
  & !is_fp(p3.kind);

cover "an integer result is forwarded from S4"
  p2.valid & p4.valid & !is_wide(p2.kind) & p_touches(p4, p2.word)
  & !p_touches(p3, p2.word) & !is_fp(p4.kind);

cover "a 64-bit operation takes its words from S3 and S4"
  p2.valid & p3.valid & p4.valid & is_wide(p2.kind)
  & !is_wide(p3.kind) & !is_wide(p4.kind) & p3.word != p4.word;

cover "an operation waits on an FP add in S3"
  p2.valid & p3.valid & is_fp(p3.kind)
  & (is_wide(p2.kind) | p_touches(p3, p2.word));

cover "an operation waits on an FP add in S4"
  p2.valid & p4.valid & is_fp(p4.kind) & !p3.valid
  & (is_wide(p2.kind) | p_touches(p4, p2.word));

cover "an operation takes the write-back register"
  p2.valid & !p3.valid & !p4.valid
  & exists w : word_t do wb.valid[w] & p_touches(p2, w) endexists;

cover "poison is forwarded"
  p2.valid & p3.valid & p3.pois
  & exists w : word_t do p_touches(p2, w) & p_touches(p3, w) endexists;

cover "a plain access waits on the same-address hold"
  exists i : queue_t do
    q[i].valid & is_plain(q[i].kind)
    & exists w : word_t do
        q_touches(i, w) & (p_touches(p2, w) | p_touches(p3, w))
      endexists
  endexists;

cover "two 64-bit plain accesses meet on the pair"
  q[0].valid & q[1].valid & q[0].kind = K_ST64 & q[1].kind = K_LD64;

cover "a scrub enters the pipeline"
  p2.valid & p2.kind = K_SCRUB;

cover "a store meets a pending scrub"
  scrub.valid & exists i : queue_t do
    q[i].valid & q[i].kind = K_ST32
  endexists;

cover "a wait parks"
  parked > 0;

cover "a phase flip wakes a parked wait"
  p4.valid & p4.kind = K_ARRIVE & !p4.pois & p4.v[0] = 1 & parked > 0;

cover "poison wakes a parked wait"
  p4.valid & is_barrier(p4.kind) & p4.pois & parked > 0;

cover "a wait parks in the cycle an arrive flips the phase"
  p4.valid & p4.kind = K_WAIT & p3.valid & p3.kind = K_ARRIVE;
