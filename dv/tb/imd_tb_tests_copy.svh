// Barrier, bulk copy, multicast and error-log tests, included in imd_tb_top

// Warps from WaitWarpFirst up are kept for parked waits, so queued work never stalls behind one
localparam int unsigned WaitWarpFirst = 48;
localparam int unsigned BarrierBase = 'h3F00;

int unsigned copy_warp[Sms];

// Instruction builders
function automatic instr_t copy_instr(int unsigned sm, op_e op, int unsigned size = 0);
  instr_t in = '0;
  in.op = op;
  in.size = 3'(size);
  in.warp = WarpW'(copy_warp[sm]);
  copy_warp[sm] = (copy_warp[sm] + 1) % WaitWarpFirst;
  in.active = '1;
  return in;
endfunction

function automatic instr_t txbar_op(int unsigned sm, op_e op, int unsigned rank, int unsigned offset,
                                   int unsigned bytes = 0);
  instr_t in = copy_instr(sm, op);
  in.active = '0;
  in.addr = cluster_addr(rank, offset);
  in.bytes = bytes;
  return in;
endfunction

// The rank bits of a wait's address are ignored, so they carry junk
function automatic instr_t wait_op(int unsigned warp, int unsigned offset, bit phase);
  instr_t in = '0;
  in.op = OpTxbarWait;
  in.warp = WarpW'(warp);
  in.addr = {RankW'($urandom), OffsetW'(offset)};
  in.phase = phase;
  return in;
endfunction

function automatic instr_t bulk_op(int unsigned sm, logic [MaxSms-1:0] mask,
                                  int unsigned destination, int unsigned source,
                                  int unsigned bytes, bit txbar_en = 1'b0,
                                  int unsigned txbar = 0);
  instr_t in = copy_instr(sm, OpBulk);
  in.rank_mask = mask;
  in.addr = {RankW'($urandom), OffsetW'(destination)};
  in.source_offset = OffsetW'(source);
  in.bytes = bytes;
  in.txbar_en = txbar_en;
  in.txbar = OffsetW'(txbar);
  return in;
endfunction

// One store of 32 lanes of 4 bytes, optionally counted into a barrier
function automatic instr_t store128(int unsigned sm, int unsigned rank, int unsigned offset,
                                    bit txbar_en = 1'b0, int unsigned txbar = 0);
  instr_t in = copy_instr(sm, OpStore, 2);
  in.data = random_beats();
  for (int l = 0; l < Lanes; l++) in.lane_addr[l] = cluster_addr(rank, offset + 4 * l);
  in.txbar_en = txbar_en;
  in.txbar = OffsetW'(txbar);
  return in;
endfunction

function automatic instr_t load128(int unsigned sm, int unsigned rank, int unsigned offset);
  instr_t in = copy_instr(sm, OpLoad, 2);
  for (int l = 0; l < Lanes; l++) in.lane_addr[l] = cluster_addr(rank, offset + 4 * l);
  return in;
endfunction

function automatic int unsigned rank_of(int unsigned sm, int unsigned phys);
  for (int r = 0; r < node[sm].size; r++) if (node[sm].rank_map[r] == phys) return r;
  return 0;
endfunction

// Setup shared by the tests of this file
// +no_txbar models a design whose barrier engine has not landed, to run the copy tests alone
task automatic copy_setup();
  txbar_built = !$test$plusargs("no_txbar");
  bulk_built  = 1'b1;
  for (int sm = 0; sm < Sms; sm++) copy_warp[sm] = 0;
  launch_all(1'b0);
endtask

// Local port helpers
task automatic local_wait_idle(int unsigned sm, longint unsigned limit = 20000);
  longint unsigned start = cycle;
  while (lmem_q[sm].size() != 0 || lmem_busy[sm] || lexp_q[sm].size() != 0) begin
    @(posedge clk);
    if (cycle - start > limit) begin
      tb_error($sformatf("SM %0d: local requests not answered within %0d cycles", sm, limit));
      return;
    end
  end
  @(negedge clk);
endtask

// Wait until the local port has taken every queued request
task automatic local_accepted(int unsigned sm);
  longint unsigned start = cycle;
  while ((lmem_q[sm].size() != 0 || lmem_busy[sm]) && cycle - start < 5000) @(posedge clk);
endtask

// Fill a range of an SM's memory with random words through its local port
task automatic fill_random(int unsigned sm, int unsigned offset, int unsigned bytes);
  for (int base = 0; base < int'(bytes); base += 4 * Lanes) begin
    lmem_req_t req = bank_sweep_local((offset + base) / 4, 1'b1);
    if (bytes - base < 4 * Lanes) req.active = (Lanes'(1) << ((bytes - base) / 4)) - 1;
    lmem_q[sm].push_back(req);
  end
  local_wait_idle(sm);
endtask

// Read a range through the local port, so the scoreboard compares it with the model
task automatic read_range(int unsigned sm, int unsigned offset, int unsigned bytes);
  for (int base = 0; base < int'(bytes); base += 4 * Lanes) begin
    lmem_req_t req = bank_sweep_local((offset + base) / 4, 1'b0);
    if (bytes - base < 4 * Lanes) req.active = (Lanes'(1) << ((bytes - base) / 4)) - 1;
    lmem_q[sm].push_back(req);
  end
  local_wait_idle(sm);
endtask

task automatic barrier_store(int unsigned sm, int unsigned offset, logic [63:0] value);
  lmem_req_t req = bank_sweep_local(offset / 4, 1'b1);
  req.active  = 32'h3;
  req.data[0] = value[31:0];
  req.data[1] = value[63:32];
  local_and_wait(sm, req);
endtask

task automatic barrier_init(int unsigned sm, int unsigned offset, int unsigned count);
  barrier_store(sm, offset, barrier_value(1'b0, count, count, 0));
endtask

// Compare a barrier with a hand-computed value, in the model and in the design
task automatic expect_barrier(int unsigned sm, int unsigned offset, logic [63:0] expected,
                              string what);
  lmem_req_t req = bank_sweep_local(offset / 4, 1'b0);
  logic [63:0] seen;
  if (barrier_image(sm, offset) !== expected) begin
    tb_error($sformatf("%s: model holds %h for the barrier at SM %0d offset %h, expected %h",
                       what, barrier_image(sm, offset), sm, offset, expected));
  end
  req.active = 32'h3;
  lmem_seen[sm].delete();
  lmem_capture = 1'b1;
  local_and_wait(sm, req);
  lmem_capture = 1'b0;
  if (lmem_seen[sm].size() == 0) begin
    tb_error($sformatf("%s: no local response for the barrier read", what));
    return;
  end
  seen = {lmem_seen[sm][$].data[1], lmem_seen[sm][$].data[0]};
  lmem_seen[sm].delete();
  if (seen !== expected) begin
    tb_error($sformatf("%s: barrier at SM %0d offset %h holds %h, expected %h", what, sm, offset,
                       seen, expected));
  end
endtask

// Wait until one warp's completion has been taken
task automatic wait_warp_done(int unsigned sm, int unsigned warp, longint unsigned limit,
                              string what);
  longint unsigned start = cycle;
  while (issue_q[sm].size() != 0 || driver_busy[sm] || wpending[sm][warp]) begin
    @(posedge clk);
    if (cycle - start > limit) begin
      tb_error($sformatf("%s: SM %0d warp %0d not complete within %0d cycles", what, sm, warp,
                         limit));
      return;
    end
  end
  @(negedge clk);
endtask

// Wait until an SM's queued instructions have all been accepted
task automatic wait_accepted(int unsigned sm, longint unsigned limit = 5000);
  longint unsigned start = cycle;
  while (issue_q[sm].size() != 0 || driver_busy[sm]) begin
    @(posedge clk);
    if (cycle - start > limit) begin
      tb_error($sformatf("SM %0d: instructions not accepted within %0d cycles", sm, limit));
      return;
    end
  end
  @(negedge clk);
endtask

// A wait that must stay parked for a while
task automatic expect_parked(int unsigned sm, int unsigned first_warp, int unsigned count,
                             string what, int unsigned hold = 200);
  wait_accepted(sm);
  repeat (hold) @(posedge clk);
  for (int w = first_warp; w < first_warp + count; w++) begin
    if (!wpending[sm][w]) tb_error($sformatf("%s: SM %0d warp %0d returned while parked", what, sm, w));
  end
endtask

// The model's expected completion status, checked against a hand-derived one
function automatic void expect_status(int unsigned sm, instr_t in, status_e status, string what);
  if (wexp[sm][in.warp].op != in.op || wexp[sm][in.warp].status != status) begin
    tb_error($sformatf("%s: model expects %s for SM %0d warp %0d, the specification %s", what,
                       wexp[sm][in.warp].status.name(), sm, in.warp, status.name()));
  end
endfunction

// Wake beats of one SM since an index of the wake record
function automatic int unsigned wakes_since(int unsigned sm, int unsigned first,
                                            ref logic [Warps-1:0] masks[$]);
  masks.delete();
  for (int i = first; i < wake_log.size(); i++) if (wake_log[i].sm == sm) masks.push_back(wake_log[i].mask);
  return masks.size();
endfunction

// Transaction barriers

// Bytes landing before the expect, a zero byte count with arrivals pending, data through a barrier
task automatic test_txbar_early();
  int unsigned owner;
  int unsigned producer;
  int unsigned rank;
  int unsigned data = 'h1000;
  instr_t in;
  copy_setup();
  producer = node[0].rank_map[0];
  owner = node[0].rank_map[node[0].size-1];
  rank = node[0].size - 1;

  // Stores land before the expect
  tb_note($sformatf("stores from SM %0d counted into SM %0d before the expect", producer, owner));
  barrier_init(owner, BarrierBase, 1);
  issue_q[producer].push_back(store128(producer, rank, data, 1'b1, BarrierBase));
  issue_q[producer].push_back(store128(producer, rank, data + 128, 1'b1, BarrierBase));
  wait_idle(5000, 50);
  expect_barrier(owner, BarrierBase, barrier_value(1'b0, 1, 1, -256), "bytes before the expect");
  issue_q[owner].push_back(wait_op(WaitWarpFirst, BarrierBase, 1'b0));
  expect_parked(owner, WaitWarpFirst, 1, "wait with 256 bytes owed");
  issue_q[owner].push_back(txbar_op(owner, OpTxbarExpect, node[owner].rank, BarrierBase, 256));
  wait_warp_done(owner, WaitWarpFirst, 3000, "wait after the late expect");
  expect_barrier(owner, BarrierBase, barrier_value(1'b1, 1, 1, 0), "after the late expect");
  issue_and_wait(owner, load128(owner, node[owner].rank, data));

  // Bulk bytes before the expect
  tb_note("a copy counted before the expect");
  fill_random(producer, 'h2000, 512);
  barrier_init(owner, BarrierBase + 8, 1);
  in = bulk_op(producer, 1 << rank, 'h1800, 'h2000, 512, 1'b1, BarrierBase + 8);
  issue_and_wait(producer, in, 5000);
  expect_status(producer, in, StOk, "copy to a barrier");
  expect_barrier(owner, BarrierBase + 8, barrier_value(1'b0, 1, 1, -512), "copy before the expect");
  issue_q[owner].push_back(wait_op(WaitWarpFirst + 1, BarrierBase + 8, 1'b0));
  expect_parked(owner, WaitWarpFirst + 1, 1, "wait with 512 bytes owed");
  issue_q[owner].push_back(txbar_op(owner, OpTxbarExpect, node[owner].rank, BarrierBase + 8, 512));
  wait_warp_done(owner, WaitWarpFirst + 1, 3000, "wait after the expect of a copy");
  expect_barrier(owner, BarrierBase + 8, barrier_value(1'b1, 1, 1, 0), "copy then expect");
  read_range(owner, 'h1800, 512);

  // Bytes reach zero with an arrival pending: no flip until the arrive
  tb_note("byte count at zero with an arrival pending");
  barrier_init(owner, BarrierBase + 16, 2);
  issue_q[producer].push_back(store128(producer, rank, data + 256, 1'b1, BarrierBase + 16));
  wait_idle(5000, 50);
  issue_and_wait(producer, txbar_op(producer, OpTxbarExpect, rank, BarrierBase + 16, 128));
  wait_idle(5000, 50);
  expect_barrier(owner, BarrierBase + 16, barrier_value(1'b0, 2, 1, 0), "zero bytes, one arrival");
  issue_and_wait(producer, txbar_op(producer, OpTxbarArrive, rank, BarrierBase + 16));
  wait_idle(5000, 50);
  expect_barrier(owner, BarrierBase + 16, barrier_value(1'b1, 2, 2, 0), "after the last arrival");

  // Data through a barrier: the expect and the wait first, the data after
  tb_note("data signaled through a barrier");
  for (int i = 0; i < 8; i++) begin
    int unsigned barrier = BarrierBase + 24 + 8 * (i % 4);
    int unsigned x = data + 512 + 4 * i;
    instr_t store = one_lane(producer, OpStore, 2, rank, x, 32'h1 + i);
    barrier_init(owner, barrier, 1);
    store.warp = WarpW'(copy_warp[producer]);
    copy_warp[producer] = (copy_warp[producer] + 1) % WaitWarpFirst;
    store.txbar_en = 1'b1;
    store.txbar = OffsetW'(barrier);
    issue_q[owner].push_back(txbar_op(owner, OpTxbarExpect, node[owner].rank, barrier, 4));
    issue_q[owner].push_back(wait_op(WaitWarpFirst + 2, barrier, 1'b0));
    repeat ($urandom_range(30)) @(posedge clk);
    issue_q[producer].push_back(store);
    wait_warp_done(owner, WaitWarpFirst + 2, 3000, "wait for a one-word store");
    begin
      instr_t load = copy_instr(owner, OpLoad, 2);
      load.active = 1;
      load.lane_addr[0] = cluster_addr(node[owner].rank, x);
      issue_and_wait(owner, load);
      if (wseen[owner][load.warp].data[0][0] != 32'h1 + i)
        tb_error($sformatf("load after the wake returned %h, expected %h",
                           wseen[owner][load.warp].data[0][0], 32'h1 + i));
    end
  end
  wait_idle(5000);
  check_error_log("after barrier traffic");
  check_all_memory();
endtask

// A local store that initializes a barrier, then at once an own-rank expect, and a local store
// then a bulk read of it
task automatic test_txbar_own_expect();
  int unsigned owner;
  int unsigned peer;
  int unsigned peer_rank;
  copy_setup();
  owner = node[0].rank_map[0];
  peer_rank = (node[0].size > 1) ? 1 : 0;
  peer = node[0].rank_map[peer_rank];
  for (int i = 0; i < 16; i++) begin
    int unsigned barrier = BarrierBase + 8 * (i % 8);
    lmem_req_t conflicts = '0;
    lmem_req_t init = bank_sweep_local(barrier / 4, 1'b1);
    int unsigned data = 'h1000 + 128 * i;

    // Leave a stale barrier behind, then queue conflicting reads on its bank
    barrier_store(owner, barrier, barrier_value(1'b1, 5, 3, 'h7777));
    conflicts.active = '1;
    for (int l = 0; l < Lanes; l++) conflicts.word[l] = WordOffsetW'(barrier / 4 + Cfg.banks * (l + 1));
    init.active  = 32'h3;
    init.data[0] = 0;
    init.data[1] = barrier_value(1'b0, 1, 1, 0) >> 32;

    // Present the expect 0 to 7 cycles after the local port took the init, as program order asks
    lmem_q[owner].push_back(conflicts);
    lmem_q[owner].push_back(init);
    local_accepted(owner);
    repeat (i % 8) @(posedge clk);
    issue_q[owner].push_back(txbar_op(owner, OpTxbarExpect, node[owner].rank, barrier, 128));
    issue_q[owner].push_back(wait_op(WaitWarpFirst, barrier, 1'b0));

    // Send the peer's counted store once the init is performed, because a peer's store and the
    // owner's local store meet on the barrier word in free order
    local_wait_idle(owner);
    issue_q[peer].push_back(store128(peer, node[owner].rank, data, 1'b1, barrier));
    wait_warp_done(owner, WaitWarpFirst, 5000, $sformatf("wait after an own-rank expect, round %0d", i));
    wait_idle(5000, 20);
    expect_barrier(owner, barrier, barrier_value(1'b1, 1, 1, 0), "local init then own-rank expect");
  end

  // A local store and then a bulk read of it
  tb_note("local stores read by a copy right behind them");
  for (int i = 0; i < 8; i++) begin
    lmem_req_t conflicts = '0;
    lmem_req_t update = bank_sweep_local('h2000 / 4 + 32 * i, 1'b1);
    conflicts.active = '1;
    for (int l = 0; l < Lanes; l++) conflicts.word[l] = WordOffsetW'('h2000 / 4 + 32 * i + Cfg.banks * (l + 8));
    lmem_q[owner].push_back(conflicts);
    lmem_q[owner].push_back(update);
    local_accepted(owner);
    repeat (i % 4) @(posedge clk);
    issue_q[owner].push_back(bulk_op(owner, 1 << peer_rank, 'h3000 + 128 * i, 'h2000 + 128 * i, 128));
    wait_idle(5000, 20);
  end
  read_range(peer, 'h3000, 1024);
  check_error_log("after own-rank barrier and copy traffic");
  check_all_memory();
endtask

// An uncorrectable error on a barrier with warps parked on it
task automatic test_txbar_poison();
  int unsigned owner;
  int unsigned arriving;
  int unsigned barrier = BarrierBase;
  int unsigned first_wake;
  logic [Warps-1:0] masks[$];
  lmem_req_t req;
  copy_setup();
  arriving = node[0].rank_map[0];
  owner = node[0].rank_map[node[0].size-1];
  clear_error_log();

  barrier_init(owner, barrier, 2);
  for (int w = 0; w < 3; w++) issue_q[owner].push_back(wait_op(WaitWarpFirst + w, barrier, 1'b0));
  expect_parked(owner, WaitWarpFirst, 3, "three waits on a live barrier");

  // Rewrite the high word with its own value while the fault is armed
  arm_fault(owner, 1'b1);
  req = bank_sweep_local(barrier / 4 + 1, 1'b1);
  req.active = 1;
  req.data[0] = barrier_value(1'b0, 2, 2, 0) >> 32;
  local_and_wait(owner, req);
  if (Cfg.ecc) wait_fault_taken();

  // The next update finds the barrier uncorrectable and wakes every waiter
  first_wake = wake_log.size();
  issue_q[arriving].push_back(txbar_op(arriving, OpTxbarArrive, rank_of(arriving, owner), barrier));
  if (Cfg.ecc) begin
    for (int w = 0; w < 3; w++) wait_warp_done(owner, WaitWarpFirst + w, 3000, "poisoned barrier");
    for (int w = 0; w < 3; w++) begin
      if (wseen[owner][WaitWarpFirst+w].status != StPoison)
        tb_error($sformatf("warp %0d woken with %s, expected StPoison", WaitWarpFirst + w,
                           wseen[owner][WaitWarpFirst+w].status.name()));
    end
    void'(wakes_since(owner, first_wake, masks));
    tb_note($sformatf("three waiters woken with poison in %0d beats", masks.size()));
    wait_idle(3000, 50);
    check_error_log("after the poisoned update");

    // A new wait finds the poison at once
    issue_q[owner].push_back(wait_op(WaitWarpFirst + 4, barrier, 1'b0));
    wait_warp_done(owner, WaitWarpFirst + 4, 3000, "wait on a poisoned barrier");
    if (wseen[owner][WaitWarpFirst+4].status != StPoison)
      tb_error("wait on a poisoned barrier did not return StPoison");
    wait_idle(3000, 50);
    check_error_log("after a wait on the poisoned barrier");
    clear_error_log();

    // Full-word writes repair it
    barrier_init(owner, barrier, 2);
    for (int w = 0; w < 3; w++) issue_q[owner].push_back(wait_op(WaitWarpFirst + w, barrier, 1'b0));
    expect_parked(owner, WaitWarpFirst, 3, "waits on the repaired barrier");
    issue_q[arriving].push_back(txbar_op(arriving, OpTxbarArrive, rank_of(arriving, owner), barrier));
  end
  issue_q[arriving].push_back(txbar_op(arriving, OpTxbarArrive, rank_of(arriving, owner), barrier));
  for (int w = 0; w < 3; w++) wait_warp_done(owner, WaitWarpFirst + w, 3000, "barrier flip");
  wait_idle(3000, 50);
  expect_barrier(owner, barrier, barrier_value(1'b1, 2, 2, 0), "after two arrivals");
  check_error_log("after the flip");
  check_all_memory();
endtask

// Every warp of an SM parked, woken by one beat, and one more wait on the freed entries
task automatic test_txbar_waiters();
  int unsigned owner;
  int unsigned arriving;
  int unsigned barrier = BarrierBase;
  int unsigned done_barrier = BarrierBase + 8;
  int unsigned first_wake;
  logic [Warps-1:0] masks[$];
  copy_setup();
  owner = node[0].rank_map[0];
  arriving = node[0].rank_map[node[0].size-1];

  barrier_init(owner, barrier, 1);
  barrier_init(owner, done_barrier, 1);
  issue_and_wait(owner, txbar_op(owner, OpTxbarArrive, node[owner].rank, done_barrier));
  wait_idle(2000, 20);
  expect_barrier(owner, done_barrier, barrier_value(1'b1, 1, 1, 0), "completed barrier");

  // Park 63 warps, then a wait on the completed barrier returns at once
  for (int w = 0; w < Warps - 1; w++) issue_q[owner].push_back(wait_op(w, barrier, 1'b0));
  expect_parked(owner, 0, Warps - 1, "63 waits", 300);
  first_wake = wake_log.size();
  issue_q[owner].push_back(wait_op(Warps - 1, done_barrier, 1'b0));
  wait_warp_done(owner, Warps - 1, 500, "wait on a completed barrier with 63 parked");
  if (wakes_since(owner, first_wake, masks) != 1 || masks[0] != (64'h1 << (Warps - 1)))
    tb_error($sformatf("wait on a completed barrier: %0d beats, first mask %h", masks.size(),
                       masks.size() ? masks[0] : 0));

  // The 64th waiter fills the table, and one arrival wakes them all in one beat
  issue_q[owner].push_back(wait_op(Warps - 1, barrier, 1'b0));
  expect_parked(owner, 0, Warps, "64 waits");
  first_wake = wake_log.size();
  issue_q[arriving].push_back(txbar_op(arriving, OpTxbarArrive, rank_of(arriving, owner), barrier));
  for (int w = 0; w < Warps; w++) wait_warp_done(owner, w, 3000, "64 waiters");
  if (wakes_since(owner, first_wake, masks) != 1 || masks[0] != '1)
    tb_error($sformatf("64 waiters woken in %0d beats, first mask %h", masks.size(),
                       masks.size() ? masks[0] : 0));

  // One more wait reuses a freed entry and parks on the next phase
  issue_q[owner].push_back(wait_op(7, barrier, 1'b1));
  expect_parked(owner, 7, 1, "wait after the table drained");
  first_wake = wake_log.size();
  issue_q[arriving].push_back(txbar_op(arriving, OpTxbarArrive, rank_of(arriving, owner), barrier));
  wait_warp_done(owner, 7, 3000, "wait after the table drained");
  if (wakes_since(owner, first_wake, masks) != 1 || masks[0] != 64'h80)
    tb_error($sformatf("last waiter woken in %0d beats, first mask %h", masks.size(),
                       masks.size() ? masks[0] : 0));
  wait_idle(3000, 50);
  expect_barrier(owner, barrier, barrier_value(1'b0, 1, 1, 0), "after two flips");
  check_error_log("after the waiter table test");
endtask

// Waits parked at different times on two barriers, each flip waking exactly its own warps
task automatic test_txbar_wake_mask();
  int unsigned first_wake;
  int unsigned producer;
  logic [Warps-1:0] masks[$];
  copy_setup();
  producer = node[0].rank_map[0];
  for (int sm = 0; sm < node[0].size; sm++) begin
    int unsigned owner = node[0].rank_map[sm];
    barrier_init(owner, BarrierBase, 2);
    barrier_init(owner, BarrierBase + 8, 2);
  end

  // Each member parks eight warps on each of its two barriers, at staggered times
  for (int w = 0; w < 8; w++) begin
    for (int sm = 0; sm < node[0].size; sm++) begin
      int unsigned owner = node[0].rank_map[sm];
      issue_q[owner].push_back(wait_op(WaitWarpFirst + w, BarrierBase, 1'b0));
      issue_q[owner].push_back(wait_op(WaitWarpFirst + 8 + w, BarrierBase + 8, 1'b0));
    end
    repeat ($urandom_range(20)) @(posedge clk);
  end
  for (int sm = 0; sm < node[0].size; sm++)
    expect_parked(node[0].rank_map[sm], WaitWarpFirst, 16, "sixteen waits", 100);

  // One arrival of two changes nothing
  first_wake = wake_log.size();
  for (int sm = 0; sm < node[0].size; sm++)
    issue_q[producer].push_back(txbar_op(producer, OpTxbarArrive, sm, BarrierBase));
  wait_accepted(producer);
  repeat (200) @(posedge clk);
  if (wake_log.size() != first_wake) tb_error("a wake after the first of two arrivals");

  // The second arrival wakes the first barrier's eight warps in one beat per SM
  for (int sm = 0; sm < node[0].size; sm++)
    issue_q[producer].push_back(txbar_op(producer, OpTxbarArrive, sm, BarrierBase));
  for (int sm = 0; sm < node[0].size; sm++) begin
    int unsigned owner = node[0].rank_map[sm];
    for (int w = 0; w < 8; w++) wait_warp_done(owner, WaitWarpFirst + w, 3000, "first barrier");
    if (wakes_since(owner, first_wake, masks) != 1 || masks[0] != (64'hff << WaitWarpFirst))
      tb_error($sformatf("SM %0d: first barrier woke %0d beats, first mask %h", owner,
                         masks.size(), masks.size() ? masks[0] : 0));
    expect_parked(owner, WaitWarpFirst + 8, 8, "second barrier", 1);
  end

  // The second barrier completes through an expect, counted stores and an own-rank arrive
  first_wake = wake_log.size();
  for (int sm = 0; sm < node[0].size; sm++) begin
    int unsigned owner = node[0].rank_map[sm];
    issue_q[producer].push_back(txbar_op(producer, OpTxbarExpect, sm, BarrierBase + 8, 256));
    issue_q[producer].push_back(store128(producer, sm, 'h1000, 1'b1, BarrierBase + 8));
    issue_q[producer].push_back(store128(producer, sm, 'h1080, 1'b1, BarrierBase + 8));
    issue_q[owner].push_back(txbar_op(owner, OpTxbarArrive, node[owner].rank, BarrierBase + 8));
  end
  for (int sm = 0; sm < node[0].size; sm++) begin
    int unsigned owner = node[0].rank_map[sm];
    for (int w = 8; w < 16; w++) wait_warp_done(owner, WaitWarpFirst + w, 3000, "second barrier");
    if (wakes_since(owner, first_wake, masks) != 1 || masks[0] != (64'hff << (WaitWarpFirst + 8)))
      tb_error($sformatf("SM %0d: second barrier woke %0d beats, first mask %h", owner,
                         masks.size(), masks.size() ? masks[0] : 0));
  end
  wait_idle(3000, 50);
  for (int sm = 0; sm < node[0].size; sm++) begin
    expect_barrier(node[0].rank_map[sm], BarrierBase, barrier_value(1'b1, 2, 2, 0), "first barrier");
    expect_barrier(node[0].rank_map[sm], BarrierBase + 8, barrier_value(1'b1, 2, 2, 0),
                   "second barrier");
  end
  check_error_log("after the wake tests");
endtask

// Bulk copies and multicast

// A 16 KiB multicast to four ranks, each consumer waiting on its barrier
task automatic test_mcast16k();
  int unsigned size = node[0].size;
  int unsigned producer;
  int unsigned source;
  int unsigned destination = 'h4000;
  int unsigned bytes = 16384;
  logic [MaxSms-1:0] mask;
  int unsigned consumers[$];
  copy_setup();
  size = node[0].size;
  producer = node[0].rank_map[0];
  mask = (size >= 8) ? 16'h00F0 : 16'((1 << size) - 1);
  source = (size >= 8) ? 'h0 : 'h8000;
  for (int r = 0; r < MaxSms; r++) if (mask[r]) consumers.push_back(node[0].rank_map[r]);
  tb_note($sformatf("16 KiB from SM %0d to ranks %h (SMs %p)", producer, mask, consumers));

  for (int round = 0; round < 2; round++) begin
    bit phase = round[0];
    instr_t copy;
    fill_random(producer, source, bytes);
    if (round == 0) foreach (consumers[c]) barrier_init(consumers[c], BarrierBase, 1);

    // Round 0 expects before the copy, round 1 after it
    foreach (consumers[c]) begin
      if (round == 0)
        issue_q[consumers[c]].push_back(txbar_op(consumers[c], OpTxbarExpect, node[consumers[c]].rank,
                                                 BarrierBase, bytes));
      issue_q[consumers[c]].push_back(wait_op(WaitWarpFirst, BarrierBase, phase));
    end
    foreach (consumers[c]) expect_parked(consumers[c], WaitWarpFirst, 1, "consumer", 1);
    copy = bulk_op(producer, mask, destination, source, bytes, 1'b1, BarrierBase);
    if (!Cfg.mcast && $countones(mask) > 1) begin
      issue_and_wait(producer, copy, 2000);
      expect_status(producer, copy, StUnsupported, "multicast without MCAST");
      foreach (consumers[c]) begin
        copy = bulk_op(producer, 1 << node[consumers[c]].rank, destination, source, bytes, 1'b1,
                       BarrierBase);
        issue_q[producer].push_back(copy);
      end
    end else begin
      issue_q[producer].push_back(copy);
    end
    if (round == 1) begin
      repeat ($urandom_range(200, 20)) @(posedge clk);
      foreach (consumers[c])
        issue_q[consumers[c]].push_back(txbar_op(consumers[c], OpTxbarExpect, node[consumers[c]].rank,
                                                 BarrierBase, bytes));
    end
    foreach (consumers[c]) wait_warp_done(consumers[c], WaitWarpFirst, 20000, "consumer wait");
    wait_idle(20000, 20);
    foreach (consumers[c]) begin
      expect_barrier(consumers[c], BarrierBase, barrier_value(!phase, 1, 1, 0), "consumer barrier");
      for (int w = 0; w < bytes / 4; w++) begin
        if (mem[consumers[c]][destination/4+w] != mem[producer][source/4+w]) begin
          tb_error($sformatf("model: SM %0d word %0d differs from the source", consumers[c], w));
          break;
        end
      end
      read_range(consumers[c], destination, bytes);
    end
  end
  check_error_log("after the multicasts");
endtask

// Multicasts with overlapping masks from every member at once
task automatic test_mcast_overlap();
  int unsigned size;
  int unsigned source = 'h0;
  int unsigned destination = 'h4000;
  copy_setup();
  size = node[0].size;
  for (int round = 0; round < 6; round++) begin
    bit same_range = round[0];
    logic [MaxSms-1:0] masks[Sms];
    int unsigned bytes[Sms];
    instr_t copies[Sms];
    for (int r = 0; r < size; r++) begin
      int unsigned sm = node[0].rank_map[r];
      do masks[r] = MaxSms'($urandom) & MaxSms'((1 << size) - 1);
      while ($countones(masks[r]) < 2 || (round % 3 == 0 && !masks[r][0]));
      bytes[r] = 16 * $urandom_range(256, 1);
      fill_random(sm, source, bytes[r]);
    end

    // Same destination words from every source: each word ends with one source's value
    if (same_range) begin
      for (int r = 0; r < size; r++) begin
        for (int w = 0; w < 1024; w++) ref_share_word(node[0].rank_map[r], destination / 4 + w);
      end
    end

    // Every destination counts each source's bytes into its own barrier and waits for it
    for (int d = 0; d < size; d++) begin
      int unsigned owner = node[0].rank_map[d];
      for (int r = 0; r < size; r++) begin
        if (!masks[r][d] || !Cfg.mcast) continue;
        barrier_init(owner, BarrierBase + 8 * r, 1);
        issue_q[owner].push_back(txbar_op(owner, OpTxbarExpect, d, BarrierBase + 8 * r, bytes[r]));
        issue_q[owner].push_back(wait_op(WaitWarpFirst + r, BarrierBase + 8 * r, 1'b0));
      end
    end
    for (int r = 0; r < size; r++) begin
      int unsigned sm = node[0].rank_map[r];
      copies[r] = bulk_op(sm, masks[r], same_range ? destination : destination + 4096 * r, source,
                          bytes[r], 1'b1, BarrierBase + 8 * r);
      issue_q[sm].push_back(copies[r]);
    end
    wait_idle(40000, 20);
    for (int r = 0; r < size; r++)
      expect_status(node[0].rank_map[r], copies[r], Cfg.mcast ? StOk : StUnsupported, "multicast");

    // Read every destination, then settle the shared words on what the design holds
    for (int d = 0; d < size; d++) begin
      int unsigned owner = node[0].rank_map[d];
      if (same_range) begin
        final_check = 1'b1;
        lmem_capture = 1'b1;
        lmem_seen[owner].delete();
        read_range(owner, destination, 4096);
        lmem_capture = 1'b0;
        final_check = 1'b0;
        for (int i = 0; i < lmem_seen[owner].size(); i++) begin
          for (int l = 0; l < Lanes; l++)
            ref_unshare_word(owner, destination / 4 + Lanes * i + l, lmem_seen[owner][i].data[l]);
        end
        lmem_seen[owner].delete();
      end else begin
        read_range(owner, destination, 4096 * size);
      end
      for (int r = 0; r < size; r++) begin
        if (masks[r][d] && Cfg.mcast)
          expect_barrier(owner, BarrierBase + 8 * r, barrier_value(1'b1, 1, 1, 0), "per-source barrier");
      end
    end
  end
  check_error_log("after overlapping multicasts");
endtask

// Eight copies in flight from one SM, and a ninth that waits at the issue port
task automatic test_copy_eight();
  int unsigned producer;
  int unsigned target_rank;
  int unsigned bytes = 4096;
  longint unsigned accepted[$];
  longint unsigned completed[$];
  longint unsigned start;
  copy_setup();
  producer = node[0].rank_map[0];
  target_rank = 1 % node[0].size;
  fill_random(producer, 0, 9 * bytes);
  for (int i = 0; i < 9; i++) issue_q[producer].push_back(bulk_op(producer, 1 << target_rank, i * bytes, i * bytes, bytes));

  // Record command beats taken and completion beats sent
  start = cycle;
  while ((accepted.size() < 9 || completed.size() < 9) && cycle - start < 40000) begin
    @(posedge clk);
    if (issue_valid[producer] && issue_ready[producer] && issue_beat[producer].cmd.op == OpBulk)
      accepted.push_back(cycle);
    if (wrsp_valid[producer] && wrsp_ready[producer] && wrsp[producer].op == OpBulk)
      completed.push_back(cycle);
  end
  if (accepted.size() < 9 || completed.size() < 9) begin
    tb_error($sformatf("%0d copies accepted and %0d completed within 40000 cycles", accepted.size(),
                       completed.size()));
  end else begin
    tb_note($sformatf("eight copies accepted over %0d cycles, first completion after %0d, ninth accepted after %0d",
                      accepted[7] - accepted[0], completed[0] - accepted[0], accepted[8] - accepted[0]));
    if (accepted[7] >= completed[0])
      tb_error("the eighth copy waited for a completion although only seven were in flight");
    if (accepted[8] < accepted[0] + bytes / FlitBytes)
      tb_error($sformatf("ninth copy accepted %0d cycles after the first, before any copy could finish",
                         accepted[8] - accepted[0]));
  end
  wait_idle(40000, 20);
  read_range(node[0].rank_map[target_rank], 0, 9 * bytes);
  check_error_log("after nine copies");
endtask

// The largest copy, 64 KiB
task automatic test_copy_64k();
  int unsigned producer;
  int unsigned consumer;
  int unsigned consumer_rank;
  instr_t in;
  copy_setup();
  producer = node[0].rank_map[0];
  consumer_rank = 1 % node[0].size;
  consumer = node[0].rank_map[consumer_rank];
  fill_random(producer, 0, 65536);
  in = bulk_op(producer, 1 << consumer_rank, 0, 0, 65536);
  issue_and_wait(producer, in, 40000);
  expect_status(producer, in, StOk, "64 KiB copy");
  wait_idle(5000, 20);
  read_range(consumer, 0, 65536);

  // Counted into a barrier placed above the copy, and an own-rank copy, where memory allows
  if (MemBytes >= 131072) begin
    barrier_init(consumer, 'h10000, 1);
    issue_q[consumer].push_back(txbar_op(consumer, OpTxbarExpect, consumer_rank, 'h10000, 65536));
    issue_q[consumer].push_back(wait_op(WaitWarpFirst, 'h10000, 1'b0));
    fill_random(producer, 0, 65536);
    issue_q[producer].push_back(bulk_op(producer, 1 << consumer_rank, 0, 0, 65536, 1'b1, 'h10000));
    issue_q[producer].push_back(bulk_op(producer, 1 << node[producer].rank, 'h10000, 0, 65536));
    wait_warp_done(consumer, WaitWarpFirst, 40000, "wait for 64 KiB");
    wait_idle(40000, 20);
    expect_barrier(consumer, 'h10000, barrier_value(1'b1, 1, 1, 0), "after 64 KiB");
    read_range(consumer, 0, 65536);
    read_range(producer, 'h10000, 65536);
  end
  check_error_log("after 64 KiB copies");
endtask

// One copy with bad or boundary arguments, checked for its status
task automatic args_case(int unsigned producer, logic [MaxSms-1:0] mask, int unsigned destination,
                         int unsigned source, int unsigned bytes, bit txbar_en, int unsigned txbar,
                         status_e status, string name);
  instr_t in = bulk_op(producer, mask, destination, source, bytes, txbar_en, txbar);
  if (status == StOk && txbar_en) barrier_init(node[0].rank_map[1], txbar, 2);
  issue_and_wait(producer, in, 20000);
  expect_status(producer, in, status, name);
  tb_note($sformatf("%s: %s", name, wseen[producer][in.warp].status.name()));
endtask

// Every argument check and their order
task automatic test_copy_args();
  int unsigned producer;
  int unsigned size;
  int unsigned top = MemBytes;
  copy_setup();
  producer = node[0].rank_map[0];
  size = node[0].size;
  fill_random(producer, 0, 1024);

  // Multicast without MCAST outranks every other check
  if (!Cfg.mcast) begin
    args_case(producer, 16'h3, 'h1000, 0, 256, 0, 0, StUnsupported, "multicast");
    args_case(producer, 16'h3, 'h1000, 0, 0, 0, 0, StUnsupported, "multicast of size 0");
    args_case(producer, 16'h8001, 'h1000, 0, 256, 0, 0, StUnsupported, "multicast to a bad rank");
  end
  args_case(producer, 16'h0, 'h1000, 0, 256, 0, 0, StBulkArgs, "empty mask");
  args_case(producer, 16'h2, 'h1000, 0, 0, 0, 0, StBulkArgs, "size 0");
  args_case(producer, 16'h2, 'h1000, 0, 65536 + 16, 0, 0, StBulkArgs, "size above 64 KiB");
  args_case(producer, 16'h2, 'h1000, 8, 256, 0, 0, StBulkArgs, "source not a multiple of 16");
  args_case(producer, 16'h2, 'h1004, 0, 256, 0, 0, StBulkArgs, "destination not a multiple of 16");
  args_case(producer, 16'h2, 'h1000, 0, 264, 0, 0, StBulkArgs, "size not a multiple of 16");
  args_case(producer, 16'h2, 'h1000, 0, 256, 1, 'h3F04, StBulkArgs, "barrier not a multiple of 8");
  args_case(producer, 16'h8000, 'h1000, 0, 0, 0, 0, StBulkArgs, "size 0 to a bad rank");
  if (size < MaxSms) begin
    args_case(producer, 16'(1 << size), 'h1000, 0, 256, 0, 0, StRank, "rank at the cluster size");
    args_case(producer, 16'h8000, top - 16, 0, 256, 0, 0, StRank, "bad rank past the end");
    if (Cfg.mcast)
      args_case(producer, 16'(1 << size) | 16'h1, 'h1000, 0, 256, 0, 0, StRank,
                "multicast with a bad rank");
  end
  args_case(producer, 16'h2, 'h1000, top - 16, 32, 0, 0, StRange, "source past the end");
  args_case(producer, 16'h2, top - 16, 0, 32, 0, 0, StRange, "destination past the end");
  args_case(producer, 16'h2, 0, top - 65536, 65536, 0, 0, StOk, "64 KiB up to the end");
  args_case(producer, 16'h2, top - 16, 0, 16, 0, 0, StOk, "last 16 bytes");
  if (MemBytes < (1 << OffsetW))
    args_case(producer, 16'h2, 'h1000, 0, 256, 1, MemBytes, StRange, "barrier past the end");
  args_case(producer, 16'h2, 'h1000, 0, 256, 1, MemBytes - 8, StOk, "barrier in the last 8 bytes");
  wait_idle(5000, 20);
  check_error_log("after bad copies");
  check_all_memory();
endtask

// A copy's acknowledgment must not overtake an earlier flit of it held by bank conflicts
task automatic test_copy_ack_order();
  int unsigned producer;
  int unsigned consumer;
  int unsigned consumer_rank;
  int unsigned local_first = 'h8000 / 4;
  copy_setup();
  producer = node[0].rank_map[0];
  consumer_rank = 1 % node[0].size;
  consumer = node[0].rank_map[consumer_rank];
  apb_write(RegRemoteShare, 1);
  fill_random(producer, 0, 'h4000);

  for (int round = 0; round < 8; round++) begin
    int unsigned bytes = 16 * $urandom_range(256, 32);
    int unsigned source = 16 * $urandom_range(('h4000 - bytes) / 16);
    int unsigned destination = 16 * $urandom_range(('h4000 - bytes) / 16);
    instr_t copy = bulk_op(producer, 1 << consumer_rank, destination, source, bytes);
    instr_t first;

    // Saturate the consumer's banks with conflicting local traffic
    lmem_gap_max[consumer] = 0;
    for (int i = 0; i < 400; i++) begin
      lmem_req_t req = random_local(consumer, local_first, 'h4000 / 4, 0);
      for (int l = 0; l < Lanes; l++)
        req.word[l] = WordOffsetW'(local_first + (l % 8) + Cfg.banks * $urandom_range(127));
      lmem_q[consumer].push_back(req);
    end
    repeat (50) @(posedge clk);

    // Loads of every copied byte right behind the completion, the first on the copy's warp
    issue_q[producer].push_back(copy);
    for (int base = 0; base < int'(bytes); base += 128) begin
      instr_t load = load128(producer, consumer_rank, destination + base);
      if (bytes - base < 128) load.active = (Lanes'(1) << ((bytes - base) / 4)) - 1;
      if (base == 0) load.warp = copy.warp;
      issue_q[producer].push_back(load);
    end
    wait_warp_done(producer, copy.warp, 30000, "copy under bank conflicts");
    lmem_q[consumer].delete();
    for (int base = 0; base < int'(bytes); base += 128) begin
      lmem_req_t req = bank_sweep_local((destination + base) / 4, 1'b0);
      if (bytes - base < 128) req.active = (Lanes'(1) << ((bytes - base) / 4)) - 1;
      lmem_q[consumer].push_back(req);
    end
    wait_idle(30000, 20);
  end
  apb_write(RegRemoteShare, 4);
  check_error_log("after copies under bank conflicts");
endtask

// Bulk bandwidth: unicast to an idle SM, with the barrier on the data's banks, and multicast
task automatic timed_copy(int unsigned sm, instr_t in, output longint unsigned cycles);
  longint unsigned start = 0;
  longint unsigned limit = cycle + 200000;
  cycles = 0;
  issue_q[sm].push_back(in);
  while (cycle < limit) begin
    @(posedge clk);
    if (start == 0 && issue_valid[sm] && issue_ready[sm] && issue_beat[sm].cmd.op == OpBulk)
      start = cycle;
    if (start != 0 && wrsp_valid[sm] && wrsp[sm].op == OpBulk && wrsp[sm].warp == in.warp) begin
      cycles = cycle - start;
      break;
    end
  end
  if (cycles == 0) tb_error("timed copy did not complete");
  wait_idle(20000, 20);
endtask

task automatic test_copy_bandwidth();
  int unsigned producer;
  int unsigned consumer;
  int unsigned consumer_rank;
  int unsigned size;
  longint unsigned cycles;
  real plain_rate;
  real counted_rate;
  logic [MaxSms-1:0] others;
  instr_t in;
  copy_setup();
  size = node[0].size;
  producer = node[0].rank_map[0];
  consumer_rank = 1 % size;
  consumer = node[0].rank_map[consumer_rank];
  fill_random(producer, 0, 65536);

  // Unicast of 16 KiB to an idle SM
  in = bulk_op(producer, 1 << consumer_rank, 0, 0, 16384);
  timed_copy(producer, in, cycles);
  expect_status(producer, in, StOk, "unicast");
  plain_rate = 16384.0 / real'(cycles);
  $display("MEASURE copy_unicast16k %s: %0.2f B/cycle (%0d cycles for 16384 B, link 32 B/cycle)",
           config_name, plain_rate, cycles);

  // The same with the barrier on the banks of the data
  barrier_init(consumer, 16384, 1);
  issue_and_wait(consumer, txbar_op(consumer, OpTxbarExpect, consumer_rank, 16384, 16384));
  in = bulk_op(producer, 1 << consumer_rank, 0, 0, 16384, 1'b1, 16384);
  timed_copy(producer, in, cycles);
  expect_barrier(consumer, 16384, barrier_value(1'b1, 1, 1, 0), "barrier on the data banks");
  counted_rate = 16384.0 / real'(cycles);
  $display("MEASURE copy_unicast16k_txbar %s: %0.2f B/cycle (%0d cycles, barrier on the data banks)",
           config_name, counted_rate, cycles);

  // The counted copy must keep 90% of the plain copy's rate
  $display("MEASURE copy_txbar_ratio %s: %0.1f%% of the uncounted copy (target 90%%)", config_name,
           100.0 * counted_rate / plain_rate);
  if (counted_rate < 0.9 * plain_rate) begin
    tb_error($sformatf("copy counted into a barrier at %0.2f B/cycle, below 90%% of %0.2f B/cycle",
                       counted_rate, plain_rate));
  end

  // Multicast of 64 KiB to every other rank
  others = MaxSms'((1 << size) - 1) & ~MaxSms'(1);
  in = bulk_op(producer, others, 0, 0, 65536);
  timed_copy(producer, in, cycles);
  if (Cfg.mcast || size == 2) begin
    expect_status(producer, in, StOk, "multicast");
    $display("MEASURE copy_mcast64k_%0d %s: %0.2f B/cycle to each of %0d SMs (%0d cycles for 65536 B)",
             size - 1, config_name, 65536.0 / real'(cycles), size - 1, cycles);
    for (int r = 1; r < size; r++) read_range(node[0].rank_map[r], 0, 65536);
  end else begin
    expect_status(producer, in, StUnsupported, "multicast without MCAST");
  end
  check_error_log("after the bandwidth copies");
endtask

// The tile case: a 16 KiB multicast counted into every destination's barrier, against the same
// copy uncounted. Each destination reads its tile as soon as its wait completes.
task automatic test_copy_tile();
  int unsigned size;
  int unsigned producer;
  int unsigned source = 'h0;
  int unsigned destination = 'h4000;
  int unsigned barrier = BarrierBase;
  int unsigned bytes = 16384;
  logic [MaxSms-1:0] mask;
  int unsigned consumers[$];
  longint unsigned cycles;
  real plain_rate;
  instr_t in;
  copy_setup();
  size = node[0].size;
  producer = node[0].rank_map[0];
  mask = (size >= 8) ? 16'h00F0 : MaxSms'((1 << size) - 1) & ~MaxSms'(1);
  for (int r = 0; r < MaxSms; r++) if (mask[r]) consumers.push_back(node[0].rank_map[r]);
  tb_note($sformatf("16 KiB tile from SM %0d to ranks %h (SMs %p), barrier at %h", producer, mask,
                    consumers, barrier));
  if (!Cfg.mcast && $countones(mask) > 1) begin
    in = bulk_op(producer, mask, destination, source, bytes);
    issue_and_wait(producer, in, 2000);
    expect_status(producer, in, StUnsupported, "multicast without MCAST");
    check_error_log("after the refused tile");
    return;
  end

  // Time the copy uncounted
  fill_random(producer, source, bytes);
  in = bulk_op(producer, mask, destination, source, bytes);
  timed_copy(producer, in, cycles);
  expect_status(producer, in, StOk, "uncounted tile");
  plain_rate = real'(bytes) / real'(cycles);
  $display("MEASURE copy_tile_plain %s: %0.2f B/cycle to each of %0d SMs (%0d cycles for %0d B)",
           config_name, plain_rate, consumers.size(), cycles, bytes);
  foreach (consumers[c]) read_range(consumers[c], destination, bytes);

  // Count the same copy into each destination's barrier, in both phases
  foreach (consumers[c]) barrier_init(consumers[c], barrier, 1);
  for (int round = 0; round < 2; round++) begin
    bit phase = round[0];
    longint unsigned start;
    longint unsigned last_wake;
    int unsigned first_wake;
    real counted_rate;
    real ready_rate;
    logic [Warps-1:0] masks[$];
    fill_random(producer, source, bytes);
    foreach (consumers[c]) begin
      issue_q[consumers[c]].push_back(txbar_op(consumers[c], OpTxbarExpect, node[consumers[c]].rank,
                                               barrier, bytes));
      issue_q[consumers[c]].push_back(wait_op(WaitWarpFirst, barrier, phase));
    end
    foreach (consumers[c]) expect_parked(consumers[c], WaitWarpFirst, 1, "tile consumer", 1);
    first_wake = wake_log.size();
    start = cycle;

    // Read each tile through its local port in the cycle after its wait completes
    foreach (consumers[c]) begin
      automatic int unsigned sm = consumers[c];
      fork
        begin
          wait_warp_done(sm, WaitWarpFirst, 40000, "tile wait");
          read_range(sm, destination, bytes);
        end
      join_none
    end
    in = bulk_op(producer, mask, destination, source, bytes, 1'b1, barrier);
    timed_copy(producer, in, cycles);
    wait fork;
    expect_status(producer, in, StOk, "counted tile");

    // Find the last wake of the round
    last_wake = 0;
    foreach (consumers[c]) begin
      int unsigned woken = wakes_since(consumers[c], first_wake, masks);
      if (woken != 1 || !masks[0][WaitWarpFirst]) begin
        tb_error($sformatf("SM %0d: %0d wake beats for the tile wait, expected one", consumers[c],
                           woken));
      end
    end
    for (int i = first_wake; i < wake_log.size(); i++) begin
      if (wake_log[i].cycle > last_wake) last_wake = wake_log[i].cycle;
    end
    counted_rate = real'(bytes) / real'(cycles);
    ready_rate = (last_wake > start) ? real'(bytes) / real'(last_wake - start) : 0.0;
    $display("MEASURE copy_tile_txbar %s: %0.2f B/cycle (%0d cycles, phase %0d), %0.1f%% of the uncounted copy (target 90%%)",
             config_name, counted_rate, cycles, phase, 100.0 * counted_rate / plain_rate);
    $display("MEASURE copy_tile_wake %s: last wait completed %0d cycles after the copy was queued (%0.2f B/cycle)",
             config_name, last_wake - start, ready_rate);
    if (counted_rate < 0.9 * plain_rate) begin
      tb_error($sformatf("counted tile at %0.2f B/cycle, below 90%% of the uncounted %0.2f B/cycle",
                         counted_rate, plain_rate));
    end
    foreach (consumers[c]) begin
      expect_barrier(consumers[c], barrier, barrier_value(!phase, 1, 1, 0), "tile barrier");
    end
  end
  check_error_log("after the tile copies");
endtask

// Random traffic

// Compress an instruction of the plain random traffic into the lower half of memory
function automatic void lower_half(ref instr_t in);
  int unsigned bytes = 1 << in.size;
  for (int l = 0; l < Lanes; l++) begin
    int unsigned offset = in.lane_addr[l][OffsetW-1:0];
    if (offset >= MemBytes) continue;
    in.lane_addr[l][OffsetW-1:0] = OffsetW'((((offset / 2) / bytes) * bytes) | (offset % bytes));
  end
endfunction

// Bytes a store leaves in each destination SM, as the barrier counts them
function automatic void store_counts(int unsigned sm, instr_t in, ref int unsigned counts[Sms]);
  bit seen[longint unsigned];
  int unsigned bytes = 1 << in.size;
  for (int l = 0; l < Lanes; l++) begin
    int unsigned phys;
    int unsigned offset;
    if (!in.active[l] || issue_check(sm, in, l) != StOk) continue;
    phys = node[sm].rank_map[in.lane_addr[l][AddrW-1-:RankW]];
    offset = in.lane_addr[l][OffsetW-1:0];
    for (int b = 0; b < int'(bytes); b++) begin
      longint unsigned key = longint'(phys) * MemBytes + offset + b;
      if (!seen.exists(key)) begin
        seen[key] = 1'b1;
        counts[phys]++;
      end
    end
  end
endfunction

// Mixed stores, loads, atomics, barrier operations and copies, with backpressure everywhere
task automatic run_copy_random(int unsigned per_sm, int unsigned error_percent);
  int unsigned half = MemBytes / 2;
  int unsigned slot = ((half / Sms) / 256) * 256;
  int unsigned area = ((slot - 256) / 2 / 32) * 32;
  int unsigned arrivals[Sms][Sms];
  instr_t streams[Sms][$];
  err_serial = 1'b0;

  // Plan each SM's stream; barrier B[r][s] of source s sits at the head of slot s in rank r
  for (int sm = 0; sm < Sms; sm++) begin
    int unsigned counts[Sms];
    int unsigned size = node[sm].size;
    int unsigned barrier = half + sm * slot;
    int unsigned source = barrier + 256;
    int unsigned destination = source + area;
    for (int p = 0; p < Sms; p++) counts[p] = 0;
    for (int i = 0; i < per_sm; i++) begin
      int unsigned pick = $urandom_range(99);
      instr_t in;
      if (pick < 12) begin
        int unsigned lane_half = $urandom_range(1);
        int unsigned bytes = 16 * $urandom_range((area / 2) / 16 < 128 ? (area / 2) / 16 : 128, 1);
        logic [MaxSms-1:0] mask = 0;
        do mask = MaxSms'($urandom) & MaxSms'((1 << size) - 1);
        while (mask == 0 || (!Cfg.mcast && $countones(mask) > 1 && $urandom_range(3) != 0));
        in = bulk_op(sm, mask, destination + lane_half * (area / 2) +
                     16 * $urandom_range((area / 2 - bytes) / 16),
                     source + 16 * $urandom_range((area - bytes) / 16), bytes, 1'b1, barrier);
        in.warp = WarpW'(40 + lane_half);
        if (bulk_check(sm, in) == StOk) begin
          for (int r = 0; r < MaxSms; r++) if (mask[r]) counts[node[sm].rank_map[r]] += bytes;
        end
      end else begin
        in = random_instr(sm, error_percent, 1'b1);
        lower_half(in);
        in.warp = WarpW'(copy_warp[sm]);
        copy_warp[sm] = (copy_warp[sm] + 1) % 40;
        if (in.op == OpStore && $urandom_range(2) == 0) begin
          in.txbar_en = 1'b1;
          in.txbar = OffsetW'(barrier);
          store_counts(sm, in, counts);
        end
      end
      streams[sm].push_back(in);
    end

    // Expects for each destination's total at random places, and a last arrive at the end
    for (int r = 0; r < size; r++) begin
      int unsigned phys = node[sm].rank_map[r];
      int unsigned parts = $urandom_range(3, 1);
      int unsigned left = counts[phys];
      for (int k = 0; k < parts; k++) begin
        int unsigned share = (k == parts - 1) ? left : $urandom_range(left);
        instr_t expect_in = txbar_op(sm, OpTxbarExpect, r, barrier, share);
        expect_in.warp = WarpW'(42);
        left -= share;
        streams[sm].insert($urandom_range(streams[sm].size()), expect_in);
      end
      arrivals[phys][sm] = parts + 1;
      begin
        instr_t arrive = txbar_op(sm, OpTxbarArrive, r, barrier);
        arrive.warp = WarpW'(42);
        streams[sm].push_back(arrive);
      end
    end
  end

  // Initialize the barriers and the copy sources through the local ports
  for (int sm = 0; sm < Sms; sm++) begin
    for (int source = 0; source < Sms; source++) begin
      if (node[source].cluster != node[sm].cluster) continue;
      barrier_init(sm, half + source * slot, arrivals[sm][source]);
    end
    fill_random(sm, half + sm * slot + 256, area);
  end

  // Run with every owner waiting on each of its barriers at the end
  for (int sm = 0; sm < Sms; sm++) begin
    issue_gap_max[sm]      = $urandom_range(4);
    beat_bubble_pct[sm]    = 20;
    wrsp_ready_pct[sm]     = $urandom_range(60, 20);
    lmem_gap_max[sm]       = $urandom_range(6);
    lmem_rsp_ready_pct[sm] = $urandom_range(60, 20);
    foreach (streams[sm][i]) issue_q[sm].push_back(streams[sm][i]);
    for (int source = 0; source < Sms; source++) begin
      if (node[source].cluster == node[sm].cluster)
        issue_q[sm].push_back(wait_op(WaitWarpFirst + source, half + source * slot, 1'b0));
    end
    for (int i = 0; i < per_sm / 2; i++) begin
      lmem_q[sm].push_back(random_local(sm, Sms * RegionBytes / 8, RegionBytes / 8, error_percent));
    end
  end
  l1_delay_max = 20;
  tb_note($sformatf("issued %0d mixed instructions per SM", per_sm));
  wait_idle(200000);
  check_error_log("after mixed traffic");

  // Every barrier flipped once, after all its bytes
  for (int sm = 0; sm < Sms; sm++) begin
    for (int source = 0; source < Sms; source++) begin
      if (node[source].cluster != node[sm].cluster) continue;
      expect_barrier(sm, half + source * slot,
                     barrier_value(1'b1, arrivals[sm][source], arrivals[sm][source], 0),
                     $sformatf("barrier of SM %0d in SM %0d", source, sm));
    end
  end
  check_all_memory();
endtask

task automatic test_copy_random();
  txbar_built = !$test$plusargs("no_txbar");
  bulk_built  = 1'b1;
  launch_all(1'b1);
  run_copy_random(150, 2);
endtask

// A reset in the middle of copies, then a copy presented for the first ready cycle
task automatic test_copy_reset();
  longint unsigned first_issue[Sms];
  bit first_is_copy[Sms];
  int unsigned size;
  int unsigned half = MemBytes / 2;
  int unsigned bytes = (half / 2 < 16384) ? half / 2 : 16384;
  copy_setup();
  size = node[0].size;
  for (int r = 0; r < size; r++) begin
    int unsigned sm = node[0].rank_map[r];
    logic [MaxSms-1:0] mask = Cfg.mcast ? MaxSms'((1 << size) - 1) & ~MaxSms'(1 << r) :
        MaxSms'(1 << ((r + 1) % size));
    issue_q[sm].push_back(bulk_op(sm, mask, half + half / 2, half, bytes));
    for (int i = 0; i < 40; i++) begin
      instr_t in = random_instr(sm, 0, 1'b1);
      lower_half(in);
      in.warp = WarpW'(copy_warp[sm]);
      copy_warp[sm] = (copy_warp[sm] + 1) % WaitWarpFirst;
      issue_q[sm].push_back(in);
    end
  end
  repeat ($urandom_range(400, 100)) @(posedge clk);
  tb_note("reset in the middle of copies");
  reset_dut($urandom_range(5, 1));

  // Launch during the sweep, with a local write and a copy of it held for the first ready cycle
  for (int sm = 0; sm < Sms; sm++) copy_warp[sm] = 0;
  launch_all(1'b0);
  for (int r = 0; r < size; r++) begin
    int unsigned sm = node[0].rank_map[r];
    first_issue[sm] = 0;
    lmem_q[sm].push_back(bank_sweep_local(0, 1'b1));
    issue_q[sm].push_back(bulk_op(sm, 1 << ((r + 1) % size), 'h4000 + 128 * r, 0, 128));
  end
  while (cycle < reset_release_cycle + Rows + SweepSlack) begin
    @(posedge clk);
    for (int sm = 0; sm < Sms; sm++) begin
      if (first_issue[sm] == 0 && issue_valid[sm] && issue_ready[sm]) begin
        first_issue[sm] = cycle;
        first_is_copy[sm] = issue_beat[sm].cmd.op == OpBulk;
      end
    end
  end
  for (int r = 0; r < size; r++) begin
    int unsigned sm = node[0].rank_map[r];
    if (first_issue[sm] == 0 || !first_is_copy[sm])
      tb_error($sformatf("SM %0d: copy not taken within %0d cycles of reset", sm, Rows + SweepSlack));
  end
  wait_sweep();
  wait_idle(20000);
  for (int r = 0; r < size; r++) read_range(node[0].rank_map[(r + 1) % size], 'h4000 + 128 * r, 128);
  check_error_log("after the reset");
  run_copy_random(60, 0);
endtask

// Error log

// Several errors in one cycle on one node and on several nodes, overflow and the interrupt
task automatic test_errlog();
  int unsigned node_sm = Sms - 1;
  int unsigned base = 'h2000;
  launch_all(1'b0);
  clear_error_log();

  if (Cfg.ecc) begin
    // Six faulty words on banks 0 to 5 of one row, read by one local warp
    for (int kind = 0; kind < 2; kind++) begin
      lmem_req_t req = bank_sweep_local(base / 4, 1'b0);
      tb_note($sformatf("six %s errors in one local read", kind ? "correctable" : "uncorrectable"));
      for (int w = 0; w < 6; w++) begin
        lmem_req_t write = bank_sweep_local(base / 4 + w, 1'b1);
        write.active = 1;
        arm_fault(node_sm, kind == 0);
        local_and_wait(node_sm, write);
        wait_fault_taken();
      end
      req.active = 32'h3f;
      local_and_wait(node_sm, req);
      wait_idle(2000, 20);
      check_error_log("six errors in one read");
      if (err_log.count != 5) tb_error($sformatf("model counts %0d, expected 5", err_log.count));

      // Rewrite the words so no fault or pending scrub is left behind
      req.write = 1'b1;
      local_and_wait(node_sm, req);
      clear_error_log();
    end

    // Two faulty words on every SM, read by every local port in the same cycle
    tb_note("uncorrectable errors on every SM in one cycle");
    for (int sm = 0; sm < Sms; sm++) begin
      for (int w = 0; w < 2; w++) begin
        lmem_req_t write = bank_sweep_local(base / 4 + 8 * w, 1'b1);
        write.active = 1;
        arm_fault(sm, 1'b1);
        local_and_wait(sm, write);
        wait_fault_taken();
      end
    end
    begin
      lmem_req_t req = bank_sweep_local(base / 4, 1'b0);
      longint unsigned taken[Sms];
      bit together = 1'b1;
      req.active = 32'h0000_0101;
      for (int sm = 0; sm < Sms; sm++) taken[sm] = 0;
      for (int sm = 0; sm < Sms; sm++) lmem_q[sm].push_back(req);
      for (int polls = 0; polls < 2000; polls++) begin
        bit all_taken = 1'b1;
        @(posedge clk);
        for (int sm = 0; sm < Sms; sm++) begin
          if (taken[sm] == 0 && lmem_req_valid[sm] && lmem_req_ready[sm]) taken[sm] = cycle;
          if (taken[sm] == 0) all_taken = 1'b0;
        end
        if (all_taken) break;
      end
      wait_idle(2000, 20);
      for (int sm = 1; sm < Sms; sm++) if (taken[sm] != taken[0]) together = 1'b0;
      err_serial = together;
      check_error_log("errors on every SM in one cycle");
      if (err_log.count != 2 * Sms - 1)
        tb_error($sformatf("model counts %0d, expected %0d", err_log.count, 2 * Sms - 1));
      req.write = 1'b1;
      for (int sm = 0; sm < Sms; sm++) local_and_wait(sm, req);
      clear_error_log();
    end
  end

  // A local range error and a posted store with a failing lane on every SM in one cycle
  tb_note("range and posted-store errors on every SM at once");
  err_serial = 1'b0;
  if (MemWords < (1 << WordOffsetW)) begin
    for (int sm = 0; sm < Sms; sm++) begin
      lmem_req_t req = bank_sweep_local(base / 4, 1'b1);
      instr_t store = one_lane(sm, OpStore, 2, 0, base + 2, 32'h1);
      req.word[3] = WordOffsetW'(MemWords + 3);
      lmem_q[sm].push_back(req);
      issue_q[sm].push_back(store);
    end
    wait_idle(3000, 20);
    check_error_log("two errors on every SM");
    if (err_log.count != 2 * Sms - 1)
      tb_error($sformatf("model counts %0d, expected %0d", err_log.count, 2 * Sms - 1));
  end else begin
    for (int sm = 0; sm < Sms; sm++) issue_q[sm].push_back(one_lane(sm, OpStore, 2, 0, base + 2, 32'h1));
    wait_idle(3000, 20);
    check_error_log("posted-store errors on every SM");
  end

  // Overflow and the interrupt, raised and cleared
  if (!err_log.overflow) tb_error("model shows no overflow after several errors");
  apb_write(RegIrqEnable, 1);
  irq_enable_shadow = 1'b1;
  repeat (2) @(posedge clk);
  if (irq !== 1'b1) tb_error("irq_o low with a record held and the interrupt enabled");
  check_error_log("with the interrupt enabled");
  clear_error_log();
  repeat (2) @(posedge clk);
  if (irq !== 1'b0) tb_error("irq_o high after the log was cleared");
  check_error_log("after the clear");
  apb_write(RegIrqEnable, 0);
  irq_enable_shadow = 1'b0;
  check_all_memory();
endtask

`IMD_TB_TEST(txbar_early)
`IMD_TB_TEST(txbar_own_expect)
`IMD_TB_TEST(txbar_poison)
`IMD_TB_TEST(txbar_waiters)
`IMD_TB_TEST(txbar_wake_mask)
`IMD_TB_TEST(mcast16k)
`IMD_TB_TEST(mcast_overlap)
`IMD_TB_TEST(copy_eight)
`IMD_TB_TEST(copy_64k)
`IMD_TB_TEST(copy_args)
`IMD_TB_TEST(copy_ack_order)
`IMD_TB_TEST(copy_bandwidth)
`IMD_TB_TEST(copy_tile)
`IMD_TB_TEST(copy_random)
`IMD_TB_TEST(copy_reset)
`IMD_TB_TEST(errlog)
