-- Imst-DSM message protocol

const
  NODES   : 3;
  SECTORS : 2;
  QDEPTH  : 2;
  RDEPTH  : 4;
  PROGLEN : 9;
  CMAX    : 3;
  RELOAD  : 2;
  EXPECT_UNITS : 2;
  POISON_NODE  : 2;

  -- Each rule of the design can be turned off to show the failure it prevents.
  FIX_EPOCH_REENTRY    : true;
  FIX_LOCAL_COUNT      : true;
  FIX_BULK_COUNT       : true;
  FIX_BULK_ACK_ORDER   : true;
  FIX_BYTES_AFTER_WRITE : true;
  FIX_BULK_READ_LOCAL  : true;
  FIX_POISON_WAKE      : true;
  FIX_EXIT_DRAIN       : true;

type
  node_t   : 0..NODES-1;
  pc_t     : 0..PROGLEN;
  last_t   : -1..PROGLEN;
  epoch_t  : 0..1;
  sector_t : 0..SECTORS-1;
  blast_t  : -1..SECTORS-1;
  sent_t   : 0..SECTORS;
  val_t    : 0..2;
  count_t  : 0..CMAX;
  qidx_t   : 0..QDEPTH-1;
  qcnt_t   : 0..QDEPTH;
  ridx_t   : 0..RDEPTH-1;
  rcnt_t   : 0..RDEPTH;
  bytes_t  : -2..2;
  arr_t    : 0..RELOAD;
  phase_t  : 0..1;

  op_t : enum { OP_ST, OP_STL, OP_REL_BLOCK, OP_REL_CLUSTER, OP_BULK, OP_CAS,
                OP_ARRIVE, OP_EXPECT, OP_WAIT, OP_CHECK, OP_EXIT };

  okind_t : enum { K_ST, K_CAS, K_ARRIVE };
  oflit_t : record
    src   : node_t;
    dst   : node_t;
    kind  : okind_t;
    op    : pc_t;
    epoch : epoch_t;
  end;

  bflit_t : record
    src     : node_t;
    idx     : sector_t;
    data    : val_t;
    epoch   : epoch_t;
    written : boolean;
  end;

  lkind_t : enum { L_ST, L_EXPECT, L_WAIT, L_BREAD };
  lentry_t : record
    kind  : lkind_t;
    op    : pc_t;
    epoch : epoch_t;
  end;

  rkind_t : enum { R_WACK, R_CASR, R_BACK };
  rsp_t : record
    from  : node_t;
    kind  : rkind_t;
    op    : pc_t;
    epoch : epoch_t;
    err   : boolean;
  end;

  oqueue_t : record
    e : array [qidx_t] of oflit_t;
    n : qcnt_t;
  end;
  bqueue_t : record
    e : array [qidx_t] of bflit_t;
    n : qcnt_t;
  end;
  lqueue_t : record
    e : array [qidx_t] of lentry_t;
    n : qcnt_t;
  end;
  rqueue_t : record
    e : array [ridx_t] of rsp_t;
    n : rcnt_t;
  end;

  wstate_t : enum { W_RUN, W_FLIP, W_DRAIN, W_BAR, W_EXIT, W_DONE };
  warp_t : record
    pc       : pc_t;
    st       : wstate_t;
    left     : epoch_t;
    poisoned : boolean;
  end;

  cphase_t : enum { C_IDLE, C_READ, C_SEND, C_WAIT };
  copy_t : record
    ph      : cphase_t;
    next    : sent_t;
    data    : array [sector_t] of val_t;
    epoch   : epoch_t;
    ackpend : array [node_t] of boolean;
  end;

  oin_t : record
    valid : boolean;
    f     : oflit_t;
  end;
  bin_t : record
    valid : boolean;
    f     : bflit_t;
  end;

  bar_t : record
    phase  : phase_t;
    arr    : arr_t;
    bytes  : bytes_t;
    poison : boolean;
  end;

  tstate_t : enum { T_LIVE, T_HOLD, T_EXITED };

var
  warp   : array [node_t] of warp_t;
  ep     : array [node_t] of epoch_t;
  cnt    : array [node_t] of array [node_t] of array [epoch_t] of count_t;
  pend   : array [node_t] of array [pc_t] of boolean;
  copy   : array [node_t] of copy_t;
  oin    : array [node_t] of oin_t;
  bin    : array [node_t] of bin_t;
  oq     : array [node_t] of oqueue_t;
  bq     : array [node_t] of bqueue_t;
  lq     : array [node_t] of lqueue_t;
  rq     : array [node_t] of rqueue_t;
  mem    : array [node_t] of array [sector_t] of val_t;
  bar    : array [node_t] of bar_t;
  parked : array [node_t] of boolean;
  berr   : array [node_t] of array [node_t] of boolean;
  tst    : array [node_t] of tstate_t;

  -- checker state
  g_done  : array [node_t] of array [pc_t] of boolean;
  g_bw    : array [node_t] of array [node_t] of sent_t;
  g_olast : array [node_t] of array [node_t] of last_t;
  g_blast : array [node_t] of array [node_t] of blast_t;
  g_inj   : boolean;

-- Programs

-- Node 0 stores to node 2, stores on its local port, releases at block and
-- then cluster scope, stores the copy source on its local port, multicasts a
-- two-flit copy with a barrier offset to nodes 1 and 2, sends a CAS to node 1,
-- releases at cluster scope and exits. Node 1 arrives on node 2's barrier and
-- exits. Node 2 expects the bytes of the copy, waits on phase 0, checks that
-- the line holds the copy and exits.
function prog(n : node_t; pc : pc_t) : op_t;
begin
  switch n
  case 0:
    switch pc
    case 0: return OP_ST;
    case 1: return OP_STL;
    case 2: return OP_REL_BLOCK;
    case 3: return OP_REL_CLUSTER;
    case 4: return OP_STL;
    case 5: return OP_BULK;
    case 6: return OP_CAS;
    case 7: return OP_REL_CLUSTER;
    else return OP_EXIT;
    endswitch;
  case 1:
    switch pc
    case 0: return OP_ARRIVE;
    else return OP_EXIT;
    endswitch;
  else
    switch pc
    case 0: return OP_EXPECT;
    case 1: return OP_WAIT;
    case 2: return OP_CHECK;
    else return OP_EXIT;
    endswitch;
  endswitch;
end;

function target(n : node_t; pc : pc_t) : node_t;
begin
  switch prog(n, pc)
  case OP_CAS: return 1;
  else return 2;
  endswitch;
end;

function store_value(n : node_t; pc : pc_t) : val_t;
begin
  if n = 0 & pc = 4 then
    return 2;
  endif;
  return 1;
end;

function in_mask(s : node_t; d : node_t) : boolean;
begin
  return d != 0;
end;

function has_txbar(s : node_t) : boolean;
begin
  return s = 0;
end;

function in_scope(n : node_t; pc : pc_t; d : node_t) : boolean;
begin
  if prog(n, pc) = OP_REL_BLOCK then
    return d = n;
  endif;
  return true;
end;

function is_ordered(o : op_t) : boolean;
begin
  return o = OP_ST | o = OP_CAS | o = OP_ARRIVE;
end;

-- Queue helpers

procedure o_pop(var q : oqueue_t);
begin
  for i := 0 to QDEPTH - 2 do
    if i + 1 < q.n then
      q.e[i] := q.e[i + 1];
    endif;
  endfor;
  q.n := q.n - 1;
  undefine q.e[q.n];
end;

procedure b_remove(var q : bqueue_t; at : qidx_t);
begin
  for i := 0 to QDEPTH - 2 do
    if i >= at & i + 1 < q.n then
      q.e[i] := q.e[i + 1];
    endif;
  endfor;
  q.n := q.n - 1;
  undefine q.e[q.n];
end;

procedure l_pop(var q : lqueue_t);
begin
  for i := 0 to QDEPTH - 2 do
    if i + 1 < q.n then
      q.e[i] := q.e[i + 1];
    endif;
  endfor;
  q.n := q.n - 1;
  undefine q.e[q.n];
end;

procedure l_push(n : node_t; k : lkind_t; op : pc_t; e : epoch_t);
begin
  assert lq[n].n < QDEPTH "local queue overflow";
  lq[n].e[lq[n].n].kind := k;
  lq[n].e[lq[n].n].op := op;
  if k = L_ST | k = L_EXPECT then
    lq[n].e[lq[n].n].epoch := e;
  endif;
  lq[n].n := lq[n].n + 1;
end;

procedure r_pop(var q : rqueue_t);
begin
  for i := 0 to RDEPTH - 2 do
    if i + 1 < q.n then
      q.e[i] := q.e[i + 1];
    endif;
  endfor;
  q.n := q.n - 1;
  undefine q.e[q.n];
end;

procedure respond(dest : node_t; from : node_t; k : rkind_t; op : pc_t;
                  e : epoch_t; err : boolean);
begin
  -- A full response queue means the reservation at issue was wrong.
  assert rq[dest].n < RDEPTH "response queue overflow";
  rq[dest].e[rq[dest].n].from := from;
  rq[dest].e[rq[dest].n].kind := k;
  if k != R_BACK then
    rq[dest].e[rq[dest].n].op := op;
  endif;
  rq[dest].e[rq[dest].n].epoch := e;
  rq[dest].e[rq[dest].n].err := err;
  rq[dest].n := rq[dest].n + 1;
end;

procedure count_up(n : node_t; d : node_t; e : epoch_t);
begin
  assert cnt[n][d][e] < CMAX "acknowledgment counter overflow";
  cnt[n][d][e] := cnt[n][d][e] + 1;
end;

procedure count_down(n : node_t; d : node_t; e : epoch_t);
begin
  if cnt[n][d][e] = 0 then
    error "acknowledgment with its counter at zero";
  endif;
  cnt[n][d][e] := cnt[n][d][e] - 1;
end;

-- Checker functions

-- Copy flits with a barrier offset to node d that have not been written yet.
function bytes_in_flight(d : node_t) : 0..NODES * SECTORS;
var c : 0..NODES * SECTORS;
begin
  c := 0;
  for s : node_t do
    if has_txbar(s) & in_mask(s, d) then
      if copy[s].ph = C_READ then
        c := c + SECTORS;
      elsif copy[s].ph = C_SEND then
        c := c + SECTORS - copy[s].next;
      endif;
      if bin[s].valid then
        c := c + 1;
      endif;
    endif;
  endfor;
  for i : qidx_t do
    if i < bq[d].n then
      if has_txbar(bq[d].e[i].src) & !bq[d].e[i].written then
        c := c + 1;
      endif;
    endif;
  endfor;
  return c;
end;

-- Every acknowledgment counter equals its writes and atomics not yet
-- acknowledged, counted from the flits, queue entries and responses.
function counters_match() : boolean;
var c : array [node_t] of array [node_t] of array [epoch_t] of 0..CMAX + 8;
    r : rsp_t;
begin
  for n : node_t do
    for d : node_t do
      for e : epoch_t do
        c[n][d][e] := 0;
      endfor;
    endfor;
  endfor;
  for n : node_t do
    if oin[n].valid then
      c[n][oin[n].f.dst][oin[n].f.epoch] := c[n][oin[n].f.dst][oin[n].f.epoch] + 1;
    endif;
    for i : qidx_t do
      if i < oq[n].n then
        c[oq[n].e[i].src][n][oq[n].e[i].epoch] := c[oq[n].e[i].src][n][oq[n].e[i].epoch] + 1;
      endif;
      if i < lq[n].n then
        if lq[n].e[i].kind = L_EXPECT
           | (lq[n].e[i].kind = L_ST & FIX_LOCAL_COUNT) then
          c[n][n][lq[n].e[i].epoch] := c[n][n][lq[n].e[i].epoch] + 1;
        endif;
      endif;
    endfor;
    for i : ridx_t do
      if i < rq[n].n then
        r := rq[n].e[i];
        if r.kind != R_BACK then
          c[n][r.from][r.epoch] := c[n][r.from][r.epoch] + 1;
        endif;
      endif;
    endfor;
    if FIX_BULK_COUNT & copy[n].ph != C_IDLE then
      for d : node_t do
        if copy[n].ackpend[d] then
          c[n][d][copy[n].epoch] := c[n][d][copy[n].epoch] + 1;
        endif;
      endfor;
    endif;
  endfor;
  for n : node_t do
    for d : node_t do
      for e : epoch_t do
        if c[n][d][e] != cnt[n][d][e] then
          return false;
        endif;
      endfor;
    endfor;
  endfor;
  return true;
end;

-- Every access of n before pc to a destination in the release scope is done.
function release_covered(n : node_t; pc : pc_t) : boolean;
var o : op_t;
begin
  for j : pc_t do
    if j < pc then
      o := prog(n, j);
      if is_ordered(o) then
        if in_scope(n, pc, target(n, j)) & !g_done[n][j] then
          return false;
        endif;
      elsif o = OP_STL | o = OP_EXPECT then
        if !g_done[n][j] then
          return false;
        endif;
      elsif o = OP_BULK then
        for d : node_t do
          if in_mask(n, d) & in_scope(n, pc, d) & g_bw[n][d] != SECTORS then
            return false;
          endif;
        endfor;
      endif;
    endif;
  endfor;
  return true;
end;

function copy_begun(s : node_t) : boolean;
begin
  return copy[s].ph = C_WAIT | (copy[s].ph = C_SEND & copy[s].next > 0);
end;

function held_by_exit(d : node_t) : boolean;
begin
  return FIX_EXIT_DRAIN & tst[d] = T_HOLD;
end;

function copy_held(s : node_t) : boolean;
begin
  for d : node_t do
    if in_mask(s, d) & held_by_exit(d) then
      return true;
    endif;
  endfor;
  return false;
end;

-- Source s has nothing sent toward d that d has not answered.
function drained_toward(s : node_t; d : node_t) : boolean;
begin
  for j : pc_t do
    if pend[s][j] then
      if target(s, j) = d then
        return false;
      endif;
    endif;
  endfor;
  if copy_begun(s) & in_mask(s, d) then
    if copy[s].ackpend[d] then
      return false;
    endif;
  endif;
  return true;
end;

function node_quiet(n : node_t) : boolean;
begin
  for d : node_t do
    for e : epoch_t do
      if cnt[n][d][e] != 0 then
        return false;
      endif;
    endfor;
  endfor;
  for j : pc_t do
    if pend[n][j] then
      return false;
    endif;
  endfor;
  return copy[n].ph = C_IDLE & lq[n].n = 0 & !oin[n].valid & !bin[n].valid;
end;

-- Nodes 1 and 2 start once node 0's first releases are done, because those
-- releases touch none of their state.
function started(n : node_t) : boolean;
begin
  return n = 0 | warp[0].st = W_DONE | warp[0].pc >= 4;
end;

function can_issue(n : node_t) : boolean;
var o : op_t;
begin
  if !started(n) then
    return false;
  endif;
  o := prog(n, warp[n].pc);
  if is_ordered(o) then
    return !oin[n].valid & !held_by_exit(target(n, warp[n].pc));
  endif;
  switch o
  case OP_STL, OP_EXPECT, OP_WAIT:
    return lq[n].n < QDEPTH;
  case OP_BULK:
    return copy[n].ph = C_IDLE & (!FIX_BULK_READ_LOCAL | lq[n].n < QDEPTH);
  else
    return true;
  endswitch;
end;

-- Barrier and wait handling

procedure wake(n : node_t; poisoned : boolean);
begin
  if warp[n].st != W_BAR then
    error "wake with no wait pending";
  endif;
  warp[n].st := W_RUN;
  warp[n].pc := warp[n].pc + 1;
  warp[n].poisoned := poisoned;
  parked[n] := false;
end;

procedure bar_update(n : node_t; darr : -1..0; dbytes : -1..EXPECT_UNITS);
begin
  if bar[n].poison then
    return;
  endif;
  bar[n].arr := bar[n].arr + darr;
  bar[n].bytes := bar[n].bytes + dbytes;
  if bar[n].arr = 0 & bar[n].bytes = 0 then
    if bytes_in_flight(n) != 0 then
      error "barrier phase completed with bytes pending";
    endif;
    bar[n].phase := 1 - bar[n].phase;
    bar[n].arr := RELOAD;
    if parked[n] then
      wake(n, false);
    endif;
  endif;
end;

procedure send_bulk_ack(n : node_t; s : node_t; e : epoch_t);
begin
  if g_bw[s][n] != SECTORS then
    error "bulk acknowledgment sent before every flit of the copy was written";
  endif;
  respond(s, n, R_BACK, 0, e, berr[n][s]);
  berr[n][s] := false;
end;

procedure do_exit(n : node_t);
begin
  for s : node_t do
    if oin[s].valid then
      if oin[s].f.dst = n then
        error "block exited with an inbound request in the network";
      endif;
    endif;
    if bin[s].valid & in_mask(s, n) then
      error "block exited with an inbound copy flit in the network";
    endif;
    if copy_begun(s) & in_mask(s, n) then
      if g_bw[s][n] != SECTORS then
        error "block exited with a copy partly written";
      endif;
    endif;
  endfor;
  if oq[n].n != 0 | bq[n].n != 0 then
    error "block exited with requests queued at its target";
  endif;
  tst[n] := T_EXITED;
  warp[n].st := W_DONE;
  undefine warp[n].pc;
  undefine ep[n];
  undefine mem[n];
  undefine bar[n];
  parked[n] := false;
end;

startstate "launch"
begin
  for n : node_t do
    warp[n].pc := 0;
    warp[n].st := W_RUN;
    undefine warp[n].left;
    undefine warp[n].poisoned;
    ep[n] := 0;
    copy[n].ph := C_IDLE;
    undefine copy[n].next;
    undefine copy[n].data;
    undefine copy[n].epoch;
    undefine copy[n].ackpend;
    oin[n].valid := false;
    undefine oin[n].f;
    bin[n].valid := false;
    undefine bin[n].f;
    oq[n].n := 0;
    undefine oq[n].e;
    bq[n].n := 0;
    undefine bq[n].e;
    lq[n].n := 0;
    undefine lq[n].e;
    rq[n].n := 0;
    undefine rq[n].e;
    for k : sector_t do
      mem[n][k] := 0;
    endfor;
    bar[n].phase := 0;
    bar[n].arr := RELOAD;
    bar[n].bytes := 0;
    bar[n].poison := false;
    parked[n] := false;
    tst[n] := T_LIVE;
    for d : node_t do
      for e : epoch_t do
        cnt[n][d][e] := 0;
      endfor;
      berr[n][d] := false;
      g_bw[n][d] := 0;
      g_olast[n][d] := -1;
      g_blast[n][d] := -1;
    endfor;
    for j : pc_t do
      pend[n][j] := false;
      g_done[n][j] := false;
    endfor;
  endfor;
  g_inj := false;
end;

-- Warp issue

ruleset n : node_t do
  rule "issue"
    warp[n].st = W_RUN & can_issue(n)
  ==>
  var o : op_t;
      pc : pc_t;
      d : node_t;
  begin
    pc := warp[n].pc;
    o := prog(n, pc);
    switch o
    case OP_ST, OP_CAS, OP_ARRIVE:
      d := target(n, pc);
      oin[n].valid := true;
      oin[n].f.src := n;
      oin[n].f.dst := d;
      if o = OP_ST then
        oin[n].f.kind := K_ST;
      elsif o = OP_CAS then
        oin[n].f.kind := K_CAS;
      else
        oin[n].f.kind := K_ARRIVE;
      endif;
      oin[n].f.op := pc;
      oin[n].f.epoch := ep[n];
      pend[n][pc] := true;
      count_up(n, d, ep[n]);
      warp[n].pc := pc + 1;
    case OP_STL:
      l_push(n, L_ST, pc, ep[n]);
      if FIX_LOCAL_COUNT then
        count_up(n, n, ep[n]);
      endif;
      warp[n].pc := pc + 1;
    case OP_EXPECT:
      l_push(n, L_EXPECT, pc, ep[n]);
      count_up(n, n, ep[n]);
      warp[n].pc := pc + 1;
    case OP_WAIT:
      l_push(n, L_WAIT, pc, 0);
      warp[n].st := W_BAR;
    case OP_REL_BLOCK, OP_REL_CLUSTER:
      warp[n].st := W_FLIP;
    case OP_BULK:
      copy[n].epoch := ep[n];
      for k : node_t do
        copy[n].ackpend[k] := in_mask(n, k);
        if in_mask(n, k) & FIX_BULK_COUNT then
          count_up(n, k, ep[n]);
        endif;
      endfor;
      copy[n].next := 0;
      if FIX_BULK_READ_LOCAL then
        copy[n].ph := C_READ;
        l_push(n, L_BREAD, pc, 0);
      else
        copy[n].ph := C_SEND;
        for k : sector_t do
          copy[n].data[k] := mem[n][k];
        endfor;
      endif;
      warp[n].pc := pc + 1;
    case OP_CHECK:
      if !warp[n].poisoned then
        for k : sector_t do
          if mem[n][k] != 2 then
            error "barrier wait returned and the line does not hold the copy data";
          endif;
        endfor;
      endif;
      undefine warp[n].poisoned;
      warp[n].pc := pc + 1;
    case OP_EXIT:
      warp[n].st := W_EXIT;
    endswitch;
  endrule;
endruleset;

-- Releases

ruleset n : node_t do
  rule "release flips the epoch"
    warp[n].st = W_FLIP
    & (!FIX_EPOCH_REENTRY
       | forall d : node_t do cnt[n][d][1 - ep[n]] = 0 endforall)
  ==>
  begin
    warp[n].left := ep[n];
    ep[n] := 1 - ep[n];
    warp[n].st := W_DRAIN;
  endrule;

  rule "release completes"
    warp[n].st = W_DRAIN
    & forall d : node_t do
        !in_scope(n, warp[n].pc, d) | cnt[n][d][warp[n].left] = 0
      endforall
  ==>
  begin
    if !release_covered(n, warp[n].pc) then
      error "release completed with an earlier write of its scope unacknowledged";
    endif;
    warp[n].pc := warp[n].pc + 1;
    warp[n].st := W_RUN;
    undefine warp[n].left;
  endrule;
endruleset;

-- Bulk engine

ruleset n : node_t do
  rule "copy sends a flit"
    copy[n].ph = C_SEND & !bin[n].valid
    & (copy[n].next > 0 | !copy_held(n))
  ==>
  begin
    bin[n].valid := true;
    bin[n].f.src := n;
    bin[n].f.idx := copy[n].next;
    bin[n].f.data := copy[n].data[copy[n].next];
    bin[n].f.epoch := copy[n].epoch;
    bin[n].f.written := false;
    copy[n].next := copy[n].next + 1;
    if copy[n].next = SECTORS then
      copy[n].ph := C_WAIT;
      undefine copy[n].data;
    endif;
  endrule;
endruleset;

-- Request network

ruleset s : node_t do
  rule "ordered flit reaches its target"
    oin[s].valid & oq[oin[s].f.dst].n < QDEPTH
  ==>
  var d : node_t;
  begin
    d := oin[s].f.dst;
    if oin[s].f.op <= g_olast[d][s] then
      error "ordered channel reordered or duplicated a flit";
    endif;
    g_olast[d][s] := oin[s].f.op;
    oq[d].e[oq[d].n] := oin[s].f;
    oq[d].n := oq[d].n + 1;
    oin[s].valid := false;
    undefine oin[s].f;
  endrule;
endruleset;

ruleset s : node_t do
  rule "replicator forks a flit"
    bin[s].valid
    & forall d : node_t do !in_mask(s, d) | bq[d].n < QDEPTH endforall
  ==>
  begin
    for d : node_t do
      if in_mask(s, d) then
        if bin[s].f.idx != g_blast[d][s] + 1 then
          error "bulk channel reordered, lost or duplicated a flit";
        endif;
        if bin[s].f.idx = SECTORS - 1 then
          g_blast[d][s] := -1;
        else
          g_blast[d][s] := bin[s].f.idx;
        endif;
        assert bq[d].n < QDEPTH "bulk queue overflow";
        bq[d].e[bq[d].n] := bin[s].f;
        bq[d].n := bq[d].n + 1;
        if !FIX_BYTES_AFTER_WRITE & has_txbar(s) & tst[d] != T_EXITED then
          bar_update(d, 0, -1);
        endif;
      endif;
    endfor;
    bin[s].valid := false;
    undefine bin[s].f;
  endrule;
endruleset;

-- Target

ruleset n : node_t do
  rule "target serves an ordered flit"
    oq[n].n > 0
  ==>
  var f : oflit_t;
      err : boolean;
  begin
    f := oq[n].e[0];
    err := tst[n] = T_EXITED;
    switch f.kind
    case K_ST:
      if !err then
        mem[n][0] := store_value(f.src, f.op);
      endif;
      respond(f.src, n, R_WACK, f.op, f.epoch, err);
    case K_CAS:
      if !err then
        if mem[n][0] = 0 then
          mem[n][0] := 1;
        endif;
      endif;
      respond(f.src, n, R_CASR, f.op, f.epoch, err);
    case K_ARRIVE:
      if !err then
        err := bar[n].poison;
        bar_update(n, -1, 0);
      endif;
      respond(f.src, n, R_WACK, f.op, f.epoch, err);
    endswitch;
    g_done[f.src][f.op] := true;
    o_pop(oq[n]);
  endrule;

  rule "target serves the local queue"
    lq[n].n > 0
  ==>
  var l : lentry_t;
  begin
    l := lq[n].e[0];
    switch l.kind
    case L_ST:
      for k : sector_t do
        mem[n][k] := store_value(n, l.op);
      endfor;
      g_done[n][l.op] := true;
      if FIX_LOCAL_COUNT then
        count_down(n, n, l.epoch);
      endif;
    case L_EXPECT:
      bar_update(n, -1, EXPECT_UNITS);
      g_done[n][l.op] := true;
      count_down(n, n, l.epoch);
    case L_WAIT:
      if bar[n].poison then
        wake(n, true);
      elsif bar[n].phase != 0 then
        wake(n, false);
      else
        parked[n] := true;
      endif;
    case L_BREAD:
      if copy[n].ph != C_READ then
        error "bulk read with no copy waiting for it";
      endif;
      for k : sector_t do
        copy[n].data[k] := mem[n][k];
      endfor;
      copy[n].ph := C_SEND;
    endswitch;
    l_pop(lq[n]);
  endrule;
endruleset;

-- Bank replay lets the second bulk entry write before the first when the two
-- touch different words.
ruleset n : node_t; i : qidx_t do
  rule "target writes a bulk flit"
    i < bq[n].n & !bq[n].e[i].written
    & (i = 0 | bq[n].e[0].src != bq[n].e[i].src
       | bq[n].e[0].idx != bq[n].e[i].idx)
  ==>
  var f : bflit_t;
  begin
    f := bq[n].e[i];
    bq[n].e[i].written := true;
    g_bw[f.src][n] := g_bw[f.src][n] + 1;
    if tst[n] = T_EXITED then
      berr[n][f.src] := true;
    else
      mem[n][f.idx] := f.data;
      if FIX_BYTES_AFTER_WRITE & has_txbar(f.src) then
        bar_update(n, 0, -1);
      endif;
    endif;
    if !FIX_BULK_ACK_ORDER then
      b_remove(bq[n], i);
      if f.idx = SECTORS - 1 then
        send_bulk_ack(n, f.src, f.epoch);
      endif;
    endif;
  endrule;
endruleset;

ruleset n : node_t do
  rule "target retires a bulk flit"
    FIX_BULK_ACK_ORDER & bq[n].n > 0 & bq[n].e[0].written
  ==>
  var f : bflit_t;
  begin
    f := bq[n].e[0];
    b_remove(bq[n], 0);
    if f.idx = SECTORS - 1 then
      send_bulk_ack(n, f.src, f.epoch);
    endif;
  endrule;
endruleset;

-- Responses at the source

ruleset n : node_t do
  rule "source takes a response"
    rq[n].n > 0
  ==>
  var r : rsp_t;
      done : boolean;
  begin
    r := rq[n].e[0];
    switch r.kind
    case R_WACK, R_CASR:
      if !pend[n][r.op] then
        error "response for no request in flight";
      endif;
      pend[n][r.op] := false;
      count_down(n, r.from, r.epoch);
    case R_BACK:
      if copy[n].ph != C_WAIT then
        error "bulk acknowledgment with no copy waiting";
      endif;
      if !copy[n].ackpend[r.from] then
        error "second bulk acknowledgment from one destination";
      endif;
      copy[n].ackpend[r.from] := false;
      if FIX_BULK_COUNT then
        count_down(n, r.from, r.epoch);
      endif;
      done := true;
      for d : node_t do
        if copy[n].ackpend[d] then
          done := false;
        endif;
      endfor;
      if done then
        copy[n].ph := C_IDLE;
        undefine copy[n].next;
        undefine copy[n].epoch;
        undefine copy[n].ackpend;
      endif;
    endswitch;
    r_pop(rq[n]);
  endrule;
endruleset;

-- Block exit

ruleset n : node_t do
  rule "exit request finds the node quiet"
    warp[n].st = W_EXIT & tst[n] = T_LIVE & node_quiet(n)
    & (FIX_EXIT_DRAIN | (oq[n].n = 0 & bq[n].n = 0))
  ==>
  begin
    if FIX_EXIT_DRAIN then
      tst[n] := T_HOLD;
    else
      do_exit(n);
    endif;
  endrule;

  rule "held sources have drained toward the exiting node"
    tst[n] = T_HOLD & oq[n].n = 0 & bq[n].n = 0
    & forall s : node_t do drained_toward(s, n) endforall
  ==>
  begin
    do_exit(n);
  endrule;
endruleset;

-- Faults

rule "uncorrectable error on the barrier word"
  !g_inj & warp[POISON_NODE].st = W_BAR
==>
begin
  g_inj := true;
  bar[POISON_NODE].poison := true;
  if FIX_POISON_WAKE & parked[POISON_NODE] then
    wake(POISON_NODE, true);
  endif;
endrule;

rule "every block has exited"
  forall n : node_t do tst[n] = T_EXITED endforall
==>
begin
endrule;

-- Properties

invariant "every acknowledgment counter equals the writes in flight"
  counters_match();

invariant "a parked wait belongs to a waiting warp"
  forall n : node_t do
    !parked[n] | warp[n].st = W_BAR
  endforall;

invariant "nothing is lost once every block has exited"
  !forall n : node_t do tst[n] = T_EXITED endforall
  | (forall n : node_t do
       forall j : pc_t do
         !(j < PROGLEN & is_ordered(prog(n, j))) | g_done[n][j]
       endforall
     endforall
     & forall d : node_t do
         !in_mask(0, d) | g_bw[0][d] = SECTORS
       endforall);

liveness "every parked wait is woken"
  forall n : node_t do !parked[n] endforall;

liveness "every block exits"
  forall n : node_t do tst[n] = T_EXITED endforall;

-- Scenarios that must be reached

cover "a block release completes with a remote store in flight"
  warp[0].st = W_RUN & warp[0].pc = 3 & !g_done[0][0];

cover "a cluster release waits to re-enter an epoch"
  warp[0].st = W_FLIP & warp[0].pc = 3 & cnt[0][2][0] > 0;

cover "copy bytes land before the expect"
  tst[2] != T_EXITED & bar[2].bytes < 0;

cover "bank replay writes the later bulk flit first"
  exists n : node_t do
    bq[n].n = 2 & bq[n].e[1].written & !bq[n].e[0].written
  endexists;

cover "a wait parks"
  parked[2];

cover "a wait returns after the phase completes"
  warp[2].st = W_RUN & warp[2].pc = 2 & !warp[2].poisoned;

cover "a wait returns poison"
  warp[2].st = W_RUN & warp[2].pc = 2 & warp[2].poisoned;

cover "an exiting node holds a CAS at its source"
  tst[1] = T_HOLD & warp[0].st = W_RUN & warp[0].pc = 6;

cover "a CAS completes at a live target"
  exists i : ridx_t do
    i < rq[0].n & rq[0].e[i].kind = R_CASR & !rq[0].e[i].err
  endexists;

cover "a CAS fails at an exited target"
  exists i : ridx_t do
    i < rq[0].n & rq[0].e[i].kind = R_CASR & rq[0].e[i].err
  endexists;

cover "a copy fails at an exited target"
  berr[1][0];
