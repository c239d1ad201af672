// Watchdog, poisoned copies, releases behind releases and barrier wake timing

localparam logic [ApbAddrW-1:0] RegWdogLimit = 12'h050;
localparam logic [ApbAddrW-1:0] RegWdogWaitLimit = 12'h054;
localparam logic [ApbAddrW-1:0] RegWdogExpired = 12'h058;
localparam logic [ApbAddrW-1:0] RegWdogWaitExpired = 12'h05C;

// An item starts a few cycles after its command is taken: a store once coalesced, a wait once it
// has read its barrier. The upper bound of the log window allows for that and for the polling.
localparam int unsigned WatchSlack = 32;

// L1 drain handshakes per SM: request raised, acknowledge low again
longint drain_raised[Sms][$];
longint drain_done[Sms][$];
logic [Sms-1:0] drain_req_seen;
logic [Sms-1:0] drain_ack_seen;

always @(posedge clk) begin
  for (int sm = 0; sm < Sms; sm++) begin
    if (rst_n && l1_drain_req[sm] && !drain_req_seen[sm]) drain_raised[sm].push_back(cycle);
    if (rst_n && !l1_drain_ack[sm] && drain_ack_seen[sm]) drain_done[sm].push_back(cycle);
  end
  drain_req_seen <= rst_n ? l1_drain_req : '0;
  drain_ack_seen <= rst_n ? l1_drain_ack : '0;
end

// Watchdog

typedef struct {
  string           name;
  watch_class_e    item;
  int              index;
  int unsigned     free_below;
  longint unsigned start;
  bit              started;
  bit              logged;
} watch_item_t;

// Start one item: push its instruction and note the cycle, which is no later than its start
task automatic watch_start(int unsigned sm, ref watch_item_t items[$], input int index,
                           input instr_t in);
  items[index].start = cycle;
  items[index].started = 1'b1;
  issue_q[sm].push_back(in);
  wait_accepted(sm, 200);
  tb_note($sformatf("%s started in cycle %0d", items[index].name, items[index].start));
endtask

// Read a held watchdog record, check it against the item it names and clear the log
task automatic watch_take(int unsigned sm, ref watch_item_t items[$], input int unsigned limit);
  logic [31:0] info;
  logic [31:0] offset;
  logic [31:0] expired;
  int found = -1;
  int unsigned index;
  longint unsigned first;
  longint unsigned last;
  longint unsigned seen = cycle;
  apb_read(RegErrInfo, info);
  apb_read(RegErrOffset, offset);
  if (info[2:0] != 3'(ErrWatchdog)) begin
    tb_error($sformatf("log holds kind %0d (ERR_INFO %h), expected a watchdog record", info[2:0],
                       info));
    clear_error_log();
    return;
  end
  foreach (items[i]) if (items[i].started && int'(items[i].item) == int'(offset[10:8])) found = i;
  if (found < 0) begin
    tb_error($sformatf("watchdog record for class %0d index %0d names no held item", offset[10:8],
                       offset[6:0]));
    clear_error_log();
    return;
  end
  if (items[found].logged) begin
    tb_error($sformatf("%s logged a second time in cycle %0d", items[found].name, seen));
  end
  items[found].logged = 1'b1;

  // A wait is named by its warp and the fence, one item per SM, by 0; the specification leaves
  // the tracker and copy indices to the design
  index = offset[6:0];
  if (items[found].index >= 0 && index != items[found].index) begin
    tb_error($sformatf("%s logged with index %0d, expected %0d", items[found].name, index,
                       items[found].index));
  end else if (items[found].index < 0 && index >= items[found].free_below) begin
    tb_error($sformatf("%s logged with index %0d, past %0d", items[found].name, index,
                       items[found].free_below));
  end
  watchdog_window(items[found].start, limit, first, last);
  if (seen < first) begin
    tb_error($sformatf("%s logged by cycle %0d, %0d cycles after its start, limit %0d cycles",
                       items[found].name, seen, seen - items[found].start, first -
                       items[found].start));
  end else if (seen > last + WatchSlack) begin
    tb_error($sformatf("%s logged only by cycle %0d, %0d cycles after its start, bound %0d",
                       items[found].name, seen, seen - items[found].start, last -
                       items[found].start));
  end
  tb_note($sformatf("%s logged %0d cycles after its start (window %0d to %0d)",
                    items[found].name, seen - items[found].start, first - items[found].start,
                    last - items[found].start));

  // Compare the whole log with the model's record, then clear it
  ref_log_watchdog(sm, items[found].item, index);
  check_error_log(items[found].name);
  apb_read((items[found].item == WatchWait) ? RegWdogWaitExpired : RegWdogExpired, expired);
  if (expired != (32'h1 << sm)) begin
    tb_error($sformatf("%s: %s reads %h with the item outstanding", items[found].name,
                       (items[found].item == WatchWait) ? "WDOG_WAIT_EXPIRED" : "WDOG_EXPIRED",
                       expired));
  end
  clear_error_log();
endtask

// Poll the log up to a cycle and take each record; with no items held any record is an error
task automatic watch_poll(int unsigned sm, ref watch_item_t items[$], input longint unsigned stop_cycle,
                          input int unsigned limit);
  logic [31:0] status;
  while (cycle < stop_cycle) begin
    apb_read(RegErrStatus, status);
    if (status[0]) watch_take(sm, items, limit);
  end
endtask

// A tracker, a copy, a fence and a parked wait held past their limits, then items under them
task automatic test_watchdog_limits();
  int unsigned owner;
  int unsigned peer;
  int unsigned peer_rank;
  int unsigned limit = 1;
  int unsigned barrier = BarrierBase;
  int unsigned source = 'h1000;
  int unsigned destination = 'h1800;
  int unsigned spacing = 600;
  longint unsigned first;
  longint unsigned last;
  longint unsigned begin_cycle;
  watch_item_t items[$];
  watch_item_t no_items[$];
  instr_t in[4];
  copy_setup();
  owner = node[0].rank_map[0];
  peer_rank = 1 % node[0].size;
  peer = node[0].rank_map[peer_rank];
  clear_error_log();

  // Program both limits
  apb_expect(RegWdogLimit, 32'd64, "WDOG_LIMIT after reset");
  apb_expect(RegWdogWaitLimit, 32'd0, "WDOG_WAIT_LIMIT after reset");
  apb_write(RegWdogLimit, limit);
  apb_write(RegWdogWaitLimit, limit);
  apb_expect(RegWdogLimit, limit, "WDOG_LIMIT");
  apb_expect(RegWdogWaitLimit, limit, "WDOG_WAIT_LIMIT");
  apb_expect(RegWdogExpired, 32'd0, "WDOG_EXPIRED with nothing held");
  apb_expect(RegWdogWaitExpired, 32'd0, "WDOG_WAIT_EXPIRED with nothing held");
  barrier_init(owner, barrier, 1);
  fill_random(owner, source, 128);

  // Items count from 512 cycles per limit unit after the write
  repeat (WatchPeriod * limit + 8) @(posedge clk);

  // Build the four items; the store's one lane takes exactly one tracker
  in[0] = copy_instr(owner, OpStore, 2);
  in[0].active = 1;
  in[0].lane_addr[0] = cluster_addr(peer_rank, region_base(owner) + 'h40);
  in[0].data[0][0] = 32'h5eed_0001;
  in[1] = bulk_op(owner, 1 << peer_rank, destination, source, 128);
  in[2] = copy_instr(owner, OpFenceRel);
  in[2].scope = ScopeCluster;
  in[3] = wait_op(WaitWarpFirst, barrier, 1'b0);
  items.push_back('{"tracker", WatchTracker, -1, Cfg.trackers, 0, 0, 0});
  items.push_back('{"copy", WatchCopy, -1, Copies, 0, 0, 0});
  items.push_back('{"fence", WatchFence, 0, 0, 0, 0, 0});
  items.push_back('{"parked wait", WatchWait, int'(in[3].warp), 0, 0, 0, 0});

  // Hold the peer's banks so the store, the copy and the fence wait there
  tb_note($sformatf("SM %0d holds a store, a copy and a fence toward SM %0d, and a parked wait",
                    owner, peer));
  apb_write(RegRemoteShare, 0);
  flood_start(peer, 4600);
  repeat (30) @(posedge clk);

  // Start the items 600 cycles apart, so each is logged in its own period
  begin_cycle = cycle;
  foreach (items[i]) begin
    watch_poll(owner, items, begin_cycle + i * spacing, limit);
    watch_start(owner, items, i, in[i]);
  end
  watchdog_window(items[3].start, limit, first, last);
  watch_poll(owner, items, last + WatchSlack + 400, limit);
  foreach (items[i]) if (!items[i].logged) tb_error($sformatf("%s never logged", items[i].name));

  // Nothing was aborted: everything is still outstanding
  apb_expect(RegWdogExpired, 32'h1 << owner, "WDOG_EXPIRED with three items held");
  apb_expect(RegWdogWaitExpired, 32'h1 << owner, "WDOG_WAIT_EXPIRED with the wait parked");
  foreach (in[i]) begin
    if (i > 0 && !wpending[owner][in[i].warp]) begin
      tb_error($sformatf("%s completed while held", items[i].name));
    end
  end

  // Release the hold and complete the barrier; each item completes normally
  tb_note("releasing the held items");
  flood_stop(peer);
  local_wait_idle(peer);
  apb_write(RegRemoteShare, 4);
  issue_q[owner].push_back(txbar_op(owner, OpTxbarArrive, node[owner].rank, barrier));
  for (int i = 1; i < 4; i++) wait_warp_done(owner, in[i].warp, 5000, items[i].name);
  wait_idle(5000, 20);
  apb_expect(RegWdogExpired, 32'd0, "WDOG_EXPIRED after the items completed");
  apb_expect(RegWdogWaitExpired, 32'd0, "WDOG_WAIT_EXPIRED after the wait was woken");
  check_error_log("after the held items completed");

  // Items held for less than the limit are never logged
  tb_note("a store, a fence and a wait held for 700 cycles, under the limit");
  apb_write(RegRemoteShare, 0);
  flood_start(peer, 900);
  repeat (30) @(posedge clk);
  begin_cycle = cycle;
  in[0].data[0][0] = 32'h5eed_0002;
  in[2] = copy_instr(owner, OpFenceRel);
  in[2].scope = ScopeCluster;
  in[3] = wait_op(WaitWarpFirst + 1, barrier, 1'b1);
  issue_q[owner].push_back(in[0]);
  issue_q[owner].push_back(in[2]);
  issue_q[owner].push_back(in[3]);
  watch_poll(owner, no_items, begin_cycle + 700, limit);
  if (!wpending[owner][in[2].warp]) tb_error("fence completed while the store was held");
  flood_stop(peer);
  local_wait_idle(peer);
  apb_write(RegRemoteShare, 4);
  issue_q[owner].push_back(txbar_op(owner, OpTxbarArrive, node[owner].rank, barrier));
  wait_warp_done(owner, in[2].warp, 5000, "short fence");
  wait_warp_done(owner, in[3].warp, 5000, "short wait");
  watchdog_window(begin_cycle, limit, first, last);
  watch_poll(owner, no_items, last + WatchSlack + 200, limit);
  apb_expect(RegWdogExpired, 32'd0, "WDOG_EXPIRED after items under the limit");
  apb_expect(RegWdogWaitExpired, 32'd0, "WDOG_WAIT_EXPIRED after a wait under the limit");
  check_error_log("after items under the limit");
  check_all_memory();
endtask

// Poisoned copy source

// Copies of a source with one uncorrectable word: the copy completes with StPoison, the word
// arrives as the read returned it (zero) with good check bits, and the rest arrives intact
task automatic test_copy_poison();
  int unsigned producer;
  int unsigned consumer;
  int unsigned consumer_rank;
  int unsigned size;
  int unsigned source = 'h2000;
  int unsigned bytes = 512;
  int unsigned bad = 37;
  status_e poisoned;
  instr_t in;
  lmem_req_t req;
  copy_setup();
  size = node[0].size;
  producer = node[0].rank_map[0];
  consumer_rank = 1 % size;
  consumer = node[0].rank_map[consumer_rank];
  fill_random(producer, source, bytes);
  clear_error_log();

  // Rewrite one source word with its own value while a double-bit fault is armed
  if (Cfg.ecc) begin
    tb_note($sformatf("double-bit fault on SM %0d word at %h", producer, source + 4 * bad));
    arm_fault(producer, 1'b1);
    req = bank_sweep_local(source / 4 + bad, 1'b1);
    req.active = 1;
    req.data[0] = mem[producer][source/4+bad];
    local_and_wait(producer, req);
    wait_fault_taken();
  end else begin
    tb_note("no ECC in this build: the poison part is skipped and the copies run clean");
  end
  poisoned = Cfg.ecc ? StPoison : StOk;

  // Unicast, aligned
  tb_note("unicast copy of the poisoned source");
  in = bulk_op(producer, 1 << consumer_rank, 'h3000, source, bytes);
  issue_and_wait(producer, in, 5000);
  expect_status(producer, in, poisoned, "aligned copy of a poisoned word");
  read_range(consumer, 'h3000, bytes);
  issue_and_wait(producer, load128(producer, consumer_rank, 'h3000 + 128));
  check_error_log("after the aligned copy");

  // Unicast, realigned by 16 bytes
  tb_note("copy of the poisoned source to an offset 16 bytes off the packet grid");
  in = bulk_op(producer, 1 << consumer_rank, 'h3410, source, bytes);
  issue_and_wait(producer, in, 5000);
  expect_status(producer, in, poisoned, "realigned copy of a poisoned word");
  read_range(consumer, 'h3400, bytes + 128);
  check_error_log("after the realigned copy");

  // Multicast to two ranks
  if (Cfg.mcast && size >= 3) begin
    tb_note("multicast of the poisoned source to ranks 1 and 2");
    in = bulk_op(producer, 16'h6, 'h3800, source, bytes);
    issue_and_wait(producer, in, 5000);
    expect_status(producer, in, poisoned, "multicast of a poisoned word");
    for (int r = 1; r <= 2; r++) read_range(node[0].rank_map[r], 'h3800, bytes);
    check_error_log("after the multicast");
  end else begin
    tb_note("multicast skipped: needs MCAST and three SMs in the cluster");
  end

  // A full-word write repairs the source, and the next copy is clean
  tb_note("source repaired by a full-word write, copied again");
  req = bank_sweep_local(source / 4 + bad, 1'b1);
  req.active = 1;
  local_and_wait(producer, req);
  in = bulk_op(producer, 1 << consumer_rank, 'h3c00, source, bytes);
  issue_and_wait(producer, in, 5000);
  expect_status(producer, in, StOk, "copy of the repaired source");
  read_range(consumer, 'h3c00, bytes);
  check_error_log("after the copy of the repaired source");
  check_all_memory();
endtask

// Releases behind releases

// Scopes of the three releases of each round; the first store of the round targets a peer whose
// banks are held, the second the writer's own rank
typedef scope_e release_scopes_t[3];

localparam release_scopes_t ReleaseRounds[4] = '{
    '{ScopeCluster, ScopeBlock, ScopeDevice},
    '{ScopeBlock, ScopeCluster, ScopeBlock},
    '{ScopeBlock, ScopeDevice, ScopeBlock},
    '{ScopeBlock, ScopeBlock, ScopeDevice}
};

// Queue local writes that hold a target's banks, with a read every 12th request of the 32 words
// around one word. The read spans every bank like the writes, so it opens no bank to remote.
function automatic lmem_req_t probe_read(int unsigned word);
  return bank_sweep_local(word & ~(Lanes - 1), 1'b0);
endfunction

function automatic void probe_flood(int unsigned sm, int unsigned word, int unsigned count,
                                   ref int probes[$]);
  lmem_gap_min[sm] = 0;
  lmem_gap_max[sm] = 0;
  lmem_rsp_ready_pct[sm] = 100;
  probes.delete();
  for (int i = 0; i < int'(count); i++) begin
    if (i % 12 == 11) begin
      probes.push_back(order_lpush(sm, probe_read(word)));
    end else begin
      void'(order_lpush(sm, bank_sweep_local(Sms * RegionBytes / 4 + 32 * $urandom_range(
                        RegionBytes / 128 - 1), 1'b1)));
    end
  end
endfunction

// First L1 drain raised at or after a cycle
function automatic int drain_after(int unsigned sm, longint after);
  foreach (drain_raised[sm][i]) if (drain_raised[sm][i] >= after) return i;
  return -1;
endfunction

task automatic test_release_mixed_wait();
  int unsigned members[$];
  launch_one(largest_cluster(), 8, 8'h30);
  members = litmus_clusters[0];
  order_start();
  l1_delay_max = 40;
  for (int sm = 0; sm < Sms; sm++) begin
    drain_raised[sm].delete();
    drain_done[sm].delete();
  end

  // Keep the remote share at 0 throughout, so that no round depends on credit from another
  apb_write(RegRemoteShare, 0);
  for (int round = 0; round < 8; round++) begin
    imd_order_check check = new();
    release_scopes_t scopes = ReleaseRounds[round%4];
    int unsigned writer = members[round%members.size()];
    int unsigned peer = members[(round+1)%members.size()];
    int unsigned x = litmus_offset();
    int unsigned y = litmus_offset();
    logic [31:0] value = 32'h7e00_0000 | (round << 8);
    int probes[$];
    int first_store;
    int second_store;
    int fence_index[3];
    longint last_old = -1;
    longint first_new = Never;
    longint stopped;
    longint unsigned flood_taken;
    longint unsigned flood_cycle;
    bit batch_known;
    tb_note($sformatf("round %0d: SM %0d stores to held SM %0d, then releases %s, %s, %s", round,
                      writer, peer, scopes[0].name(), scopes[1].name(), scopes[2].name()));
    check.set_initial(peer, x / 4, mem[peer][x/4]);
    check.set_initial(writer, y / 4, mem[writer][y/4]);
    ref_share_word(peer, x / 4);
    ref_share_word(writer, y / 4);

    // Hold the peer's banks, with probes of the data word among the writes
    probe_flood(peer, x / 4, 480, probes);
    flood_taken = lmem_accepted[peer];
    flood_cycle = cycle;
    repeat (30) @(posedge clk);
    first_store = order_push(writer, word_access(OpStore, 1, order_rank_of(peer), x, value));
    fence_index[0] = order_push(writer, fence_instr(OpFenceRel, 2, scopes[0]));

    // A block release leaves the held store behind and completes at once; otherwise give the
    // first release time to change the epoch
    if (scopes[0] == ScopeBlock) order_wait(writer, fence_index[0], 300, "block release");
    else repeat (40) @(posedge clk);
    second_store = order_push(writer, word_access(OpStore, 1, order_rank_of(writer), y, value | 1));
    fence_index[1] = order_push(writer, fence_instr(OpFenceRel, 3, scopes[1]));
    fence_index[2] = order_push(writer, fence_instr(OpFenceRel, 4, scopes[2]));
    while (rec_accept(writer, fence_index[2]) == Never) @(posedge clk);
    repeat (150) @(posedge clk);

    // Let the store go and wait for every release
    tb_note($sformatf("round %0d: SM %0d's local port took %0d requests in %0d cycles of hold",
                      round, peer, lmem_accepted[peer] - flood_taken, cycle - flood_cycle));
    stopped = cycle;
    flood_stop(peer);
    foreach (fence_index[i]) order_wait(writer, fence_index[i], 3000, $sformatf("release %0d", i));
    wait_idle(5000, 20);

    // The probes bound the cycle in which the held store was performed
    foreach (probes[i]) begin
      order_lrec_t rec;
      logic [31:0] seen;
      if (probes[i] >= order_lrec[peer].size()) continue;
      rec = order_lrec[peer][probes[i]];
      seen = rec.rsp.data[(x/4)%Lanes];
      if (verbose) tb_note($sformatf("probe taken in cycle %0d reads %h", rec.accept, seen));
      if (seen == value) begin
        if (rec.accept < first_new) first_new = rec.accept;
      end else if (rec.accept > last_old) begin
        last_old = rec.accept;
      end
      void'(check.read("probe x", peer, peer, x / 4, seen, rec.accept, rec.complete, 1'b1));
    end
    if (last_old < rec_accept(writer, fence_index[2])) begin
      tb_error($sformatf("round %0d: the held store was seen at its target by cycle %0d, before the last release was taken in cycle %0d",
                         round, first_new, rec_accept(writer, fence_index[2])));
    end

    // Every release waits for every write that it or an earlier release covers
    void'(check.write("st x", writer, peer, x / 4, value, rec_accept(writer, first_store)));
    void'(check.write("st y", writer, writer, y / 4, value | 1, rec_accept(writer, second_store)));
    foreach (fence_index[i]) begin
      void'(check.fence($sformatf("fence.rel.%s", scopes[i].name()), writer, 1, 0, scopes[i],
                        rec_accept(writer, fence_index[i]), rec_complete(writer, fence_index[i])));
    end
    if (!check.allowed()) tb_error($sformatf("round %0d: %s%s", round, check.reason,
                                             check.listing()));

    // Once the hold ends, nothing keeps a release beyond the store's way back and the drain
    foreach (fence_index[i]) begin
      if (rec_complete(writer, fence_index[i]) > stopped + 400) begin
        tb_error($sformatf("round %0d: %s release completed in cycle %0d, over 400 cycles after the hold ended in cycle %0d",
                           round, scopes[i].name(), rec_complete(writer, fence_index[i]), stopped));
      end
    end

    // A block release ahead of the store completes while the store is held
    if (scopes[0] == ScopeBlock && rec_complete(writer, fence_index[0]) >= last_old) begin
      tb_error($sformatf("round %0d: block release completed in cycle %0d, not before the held store to another rank was performed (still unperformed in cycle %0d)",
                         round, rec_complete(writer, fence_index[0]), last_old));
    end

    // Releases taken after an epoch change and before the next one form one batch: one beat
    // per cycle, lowest warp first, no_items before the batch's widest scope is done
    batch_known = scopes[0] == ScopeBlock &&
        rec_complete(writer, fence_index[0]) < rec_accept(writer, fence_index[1]) &&
        rec_accept(writer, fence_index[2]) < last_old;
    if (batch_known) begin
      scope_e widest = (scopes[1] > scopes[2]) ? scopes[1] : scopes[2];
      if (rec_complete(writer, fence_index[2]) != rec_complete(writer, fence_index[1]) + 1) begin
        tb_error($sformatf("round %0d: batch beats in cycles %0d and %0d, expected consecutive with warp 3 first",
                           round, rec_complete(writer, fence_index[1]),
                           rec_complete(writer, fence_index[2])));
      end
      if (widest != ScopeBlock && rec_complete(writer, fence_index[1]) <= last_old) begin
        tb_error($sformatf("round %0d: %s release in a %s batch completed in cycle %0d, store unperformed in cycle %0d",
                           round, scopes[1].name(), widest.name(),
                           rec_complete(writer, fence_index[1]), last_old));
      end
    end

    // A device batch raises its drain only once its counts are zero, and completes after it
    foreach (fence_index[i]) begin
      int drain;
      if (scopes[i] != ScopeDevice) continue;
      drain = drain_after(writer, rec_accept(writer, fence_index[i]));
      if (drain < 0 || drain >= drain_done[writer].size()) begin
        tb_error($sformatf("round %0d: no complete L1 drain after the device release", round));
        continue;
      end
      if (drain_raised[writer][drain] <= last_old) begin
        tb_error($sformatf("round %0d: L1 drain raised in cycle %0d with the store unperformed in cycle %0d",
                           round, drain_raised[writer][drain], last_old));
      end
      for (int j = 0; j < 3; j++) begin
        bit same_batch = (j == i) || (batch_known && j > 0 && i > 0);
        if (same_batch && rec_complete(writer, fence_index[j]) < drain_done[writer][drain]) begin
          tb_error($sformatf("round %0d: %s release completed in cycle %0d, before the L1 drain ended in cycle %0d",
                             round, scopes[j].name(), rec_complete(writer, fence_index[j]),
                             drain_done[writer][drain]));
        end
      end
    end
    tb_note($sformatf("round %0d: store unperformed in cycle %0d, hold ended in cycle %0d, releases done in %0d, %0d, %0d",
                      round, last_old, stopped, rec_complete(writer, fence_index[0]),
                      rec_complete(writer, fence_index[1]), rec_complete(writer, fence_index[2])));
    order_sync();
  end
  apb_write(RegRemoteShare, 4);
  order_active = 1'b0;
  check_all_memory();
endtask

// Barrier wake timing

// Reads of one packet through the owner's local port, every third cycle
function automatic void probe_packets(int unsigned sm, int unsigned words[$], int unsigned count,
                                      ref int probes[$]);
  lmem_gap_min[sm] = 2;
  lmem_gap_max[sm] = 2;
  lmem_rsp_ready_pct[sm] = 100;
  probes.delete();
  for (int i = 0; i < int'(count); i++) begin
    probes.push_back(order_lpush(sm, bank_sweep_local(words[i%words.size()], 1'b0)));
  end
endfunction

function automatic void probe_stop(int unsigned sm);
  order_lpushed[sm] -= lmem_q[sm].size();
  lmem_q[sm].delete();
  lmem_gap_min[sm] = 0;
  lmem_gap_max[sm] = 0;
endfunction

// Cycle of the wake beat that completed a warp
function automatic longint wake_cycle(int unsigned sm, int unsigned warp, int unsigned first);
  for (int i = first; i < wake_log.size(); i++) begin
    if (wake_log[i].sm == sm && wake_log[i].mask[warp]) return wake_log[i].cycle;
  end
  return Never;
endfunction

// A probe read after the wake must find the whole last packet of the copy
function automatic void probe_judge(int unsigned sm, int probes[$], int unsigned word,
                                    longint woken, string what);
  int unsigned late = 0;
  foreach (probes[i]) begin
    order_lrec_t rec;
    if (probes[i] >= order_lrec[sm].size()) continue;
    rec = order_lrec[sm][probes[i]];
    if (rec.req.word[0] != WordOffsetW'(word) || rec.accept <= woken) continue;
    late++;
    for (int l = 0; l < Lanes; l++) begin
      if (rec.rsp.data[l] != mem[sm][word+l]) begin
        tb_error($sformatf("%s: local read taken in cycle %0d, after the wake in cycle %0d, found %h at word %0d, copy wrote %h",
                           what, rec.accept, woken, rec.rsp.data[l], word + l,
                           mem[sm][word+l]));
        return;
      end
    end
  end
  if (late == 0) tb_error($sformatf("%s: no probe read after the wake", what));
endfunction

// A short copy's wait wakes while a long copy from another source still lands on the same banks
task automatic test_txbar_copy_wake();
  int unsigned size;
  int unsigned owner;
  int unsigned owner_rank;
  int unsigned short_source;
  int unsigned long_source;
  int unsigned short_bytes = 1024;
  int unsigned long_bytes = 8192;
  int unsigned short_from = 'h0000;
  int unsigned long_from = 'h2000;
  int unsigned short_to = 'h6000;
  int unsigned long_to = 'h8000;
  int unsigned short_barrier = 'hC000;
  int unsigned long_barrier = 'hC008;
  copy_setup();
  size = node[0].size;
  owner_rank = size - 1;
  owner = node[0].rank_map[owner_rank];
  short_source = node[0].rank_map[0];
  long_source = (size >= 3) ? node[0].rank_map[1] : owner;
  order_start();
  for (int round = 0; round < 3; round++) begin
    int probes[$];
    int unsigned words[$];
    int unsigned first_wake;
    int unsigned lead = 30 + 50 * round;
    int unsigned short_last = (short_to + short_bytes - 128) / 4;
    int unsigned long_last = (long_to + long_bytes - 128) / 4;
    longint short_woken;
    longint long_woken;
    instr_t short_copy;
    instr_t long_copy;
    tb_note($sformatf("round %0d: %0d B from SM %0d, then after %0d cycles %0d B from SM %0d, both into SM %0d",
                      round, long_bytes, long_source, lead, short_bytes, short_source, owner));
    fill_random(short_source, short_from, short_bytes);
    fill_random(long_source, long_from, long_bytes);
    barrier_init(owner, short_barrier, 1);
    barrier_init(owner, long_barrier, 1);
    issue_q[owner].push_back(txbar_op(owner, OpTxbarExpect, owner_rank, short_barrier, short_bytes));
    issue_q[owner].push_back(txbar_op(owner, OpTxbarExpect, owner_rank, long_barrier, long_bytes));
    issue_q[owner].push_back(wait_op(WaitWarpFirst, short_barrier, 1'b0));
    issue_q[owner].push_back(wait_op(WaitWarpFirst + 1, long_barrier, 1'b0));
    expect_parked(owner, WaitWarpFirst, 2, "waits before the copies", 40);
    local_wait_idle(owner);
    order_sync();

    // The model lands each copy at once, so the scoreboard takes old or new data stop_cycle they end
    for (int w = short_to / 4; w < (short_to + short_bytes) / 4; w++) ref_share_word(owner, w);
    for (int w = long_to / 4; w < (long_to + long_bytes) / 4; w++) ref_share_word(owner, w);

    // Probe the last packet of each copy while both copies run
    words = '{short_last, long_last};
    probe_packets(owner, words, 1200, probes);
    first_wake = wake_log.size();
    long_copy = bulk_op(long_source, 1 << owner_rank, long_to, long_from, long_bytes, 1'b1,
                        long_barrier);
    issue_q[long_source].push_back(long_copy);
    repeat (lead) @(posedge clk);
    short_copy = bulk_op(short_source, 1 << owner_rank, short_to, short_from, short_bytes, 1'b1,
                         short_barrier);
    issue_q[short_source].push_back(short_copy);
    wait_warp_done(owner, WaitWarpFirst, 10000, "wait on the short copy");
    wait_warp_done(owner, WaitWarpFirst + 1, 10000, "wait on the long copy");
    repeat (40) @(posedge clk);
    probe_stop(owner);
    wait_idle(10000, 20);
    order_sync();

    // The short copy's wake comes first, each wake after its own copy has landed
    short_woken = wake_cycle(owner, WaitWarpFirst, first_wake);
    long_woken = wake_cycle(owner, WaitWarpFirst + 1, first_wake);
    tb_note($sformatf("round %0d: short copy woken in cycle %0d, long copy in cycle %0d", round,
                      short_woken, long_woken));
    if (short_woken >= long_woken) begin
      tb_error($sformatf("round %0d: the short copy's wait woke in cycle %0d, not before the long copy's in cycle %0d",
                         round, short_woken, long_woken));
    end
    probe_judge(owner, probes, short_last, short_woken, "short copy");
    probe_judge(owner, probes, long_last, long_woken, "long copy");
    expect_barrier(owner, short_barrier, barrier_value(1'b1, 1, 1, 0), "short copy's barrier");
    expect_barrier(owner, long_barrier, barrier_value(1'b1, 1, 1, 0), "long copy's barrier");

    // Both copies are exact once they are done
    for (int w = short_to / 4; w < (short_to + short_bytes) / 4; w++)
      ref_unshare_word(owner, w, mem[owner][w]);
    for (int w = long_to / 4; w < (long_to + long_bytes) / 4; w++)
      ref_unshare_word(owner, w, mem[owner][w]);
    read_range(owner, short_to, short_bytes);
    read_range(owner, long_to, long_bytes);
    order_sync();
  end
  order_active = 1'b0;
  check_error_log("after the copies");
  check_all_memory();
endtask

// A wait for the next phase parked right after a flip, with nothing else in the atomic pipeline
task automatic test_txbar_flip_park();
  int unsigned owner;
  int unsigned peer;
  int unsigned barrier = BarrierBase;
  bit phase = 1'b0;
  bit acked;
  copy_setup();
  owner = node[0].rank_map[node[0].size-1];
  peer = node[0].rank_map[0];
  barrier_init(owner, barrier, 1);
  issue_q[owner].push_back(wait_op(WaitWarpFirst, barrier, phase));
  expect_parked(owner, WaitWarpFirst, 1, "first wait", 50);
  for (int round = 0; round < 12; round++) begin
    int unsigned parked = WaitWarpFirst + round % 2;
    int unsigned next = WaitWarpFirst + (round + 1) % 2;
    int unsigned hold = 60 + 10 * round;
    bit own = round % 2 == 0;
    string arrive_kind = "remote";
    if (own) arrive_kind = "own-rank";
    tb_note($sformatf("round %0d: %s arrive flips phase %0d, wait for phase %0d parks behind it",
                      round, arrive_kind, phase, !phase));

    // An own-rank arrive and the wait go back to back in program order; behind a remote arrive
    // the wait follows the wake, because the two SMs are not ordered
    if (own) begin
      issue_q[owner].push_back(txbar_op(owner, OpTxbarArrive, node[owner].rank, barrier));
      issue_q[owner].push_back(wait_op(next, barrier, !phase));
      wait_warp_done(owner, parked, 3000, "wait woken by an own-rank arrive");
    end else begin
      issue_q[peer].push_back(txbar_op(peer, OpTxbarArrive, rank_of(peer, owner), barrier));
      wait_warp_done(owner, parked, 3000, "wait woken by a remote arrive");
      issue_q[owner].push_back(wait_op(next, barrier, !phase));
    end
    phase = !phase;

    // Nothing else touches the pipeline while the new wait sits parked
    expect_parked(owner, next, 1, $sformatf("wait for phase %0d after the flip", phase), hold);
    expect_barrier(owner, barrier, barrier_value(phase, 1, 1, 0), "barrier after the flip");
    if (!wpending[owner][next]) tb_error($sformatf("round %0d: the wait woke while the barrier's phase %0d was open",
                                                   round, phase));
  end

  // The last phase completes and wakes the last wait
  issue_q[peer].push_back(txbar_op(peer, OpTxbarArrive, rank_of(peer, owner), barrier));
  wait_warp_done(owner, WaitWarpFirst + 12 % 2, 3000, "last wait");
  wait_idle(3000, 20);
  expect_barrier(owner, barrier, barrier_value(!phase, 1, 1, 0), "barrier after the last flip");
  check_error_log("after the flips");

  // Exit the block that holds the barrier. The last flip stays on the atomic pipeline's
  // completion port, and the target must still report idle, or the exit never drains.
  order_posted[owner] = StOk;
  order_posted_either[owner] = 1'b0;
  exit_block(owner, 500, acked);
endtask

// Remote share lowered to 0 under a flood

// Remote stores that had waited on the flooded banks at share 4 leave the arbiter with credit.
// Once the share is 0, a new store to those banks must wait until the flood ends.
localparam int unsigned ShareDropHold = 300;

task automatic test_share_drop();
  int unsigned members[$];
  launch_one(largest_cluster(), 8, 8'h31);
  members = litmus_clusters[0];
  order_start();
  for (int round = 0; round < 6; round++) begin
    int unsigned writer = members[round%members.size()];
    int unsigned target = members[(round+1)%members.size()];
    int unsigned rank = order_rank_of(target);
    int unsigned x = litmus_offset();
    int unsigned stores = 4 + 3 * round;
    logic [31:0] value = 32'h3c00_0000 | (round << 8);
    int probes[$];
    int demand_release;
    int store_index;
    int release_index;
    int read_index;
    int late_probes = 0;
    longint first_new = Never;
    longint stopped;
    logic [31:0] seen;
    tb_note($sformatf("round %0d: %0d stores from SM %0d wait on flooded SM %0d at share 4",
                      round, stores, writer, target));
    ref_share_word(target, x / 4);

    // Make remote stores wait on the flooded banks at share 4
    apb_write(RegRemoteShare, 4);
    flood_start(target, 3000);
    repeat (30) @(posedge clk);
    for (int i = 0; i < int'(stores); i++) begin
      instr_t in = word_access(OpStore, 0, rank, 0);
      in.active = '1;
      for (int l = 0; l < Lanes; l++) begin
        in.lane_addr[l] = cluster_addr(rank, region_base(writer) + 2048 + 128 * (i % 8) + 4 * l);
        in.data[0][l] = $urandom;
      end
      void'(order_push(writer, in));
    end
    demand_release = order_push(writer, fence_instr(OpFenceRel, 1, ScopeCluster));
    order_wait(writer, demand_release, 5000, "release of the stores at share 4");

    // Lower the share to 0 under a fresh flood that probes x, then store to x
    flood_stop(target);
    probe_flood(target, x / 4, 1200, probes);
    apb_write(RegRemoteShare, 0);
    repeat (10) @(posedge clk);
    store_index = order_push(writer, word_access(OpStore, 1, rank, x, value));
    release_index = order_push(writer, fence_instr(OpFenceRel, 2, ScopeCluster));
    while (rec_accept(writer, store_index) == Never) @(posedge clk);
    repeat (ShareDropHold) @(posedge clk);
    if (lmem_q[target].size() == 0) begin
      tb_error($sformatf("round %0d: the flood of SM %0d ended before the hold did", round, target));
    end
    stopped = cycle;
    if (rec_complete(writer, release_index) != Never) begin
      tb_error($sformatf("round %0d: cluster release of the store completed in cycle %0d, %0d cycles after the store was taken, while every bank of SM %0d was flooded at share 0",
                         round, rec_complete(writer, release_index),
                         rec_complete(writer, release_index) - rec_accept(writer, store_index),
                         target));
    end

    // End the flood and let the store through
    flood_stop(target);
    order_wait(writer, release_index, 2000, "release after the flood");
    wait_idle(5000, 20);

    // Every probe of x ran inside the flood and must read the old value
    foreach (probes[i]) begin
      order_lrec_t rec;
      if (probes[i] >= order_lrec[target].size()) continue;
      rec = order_lrec[target][probes[i]];
      if (rec.accept > rec_accept(writer, store_index) + 50) late_probes++;
      if (rec.rsp.data[(x/4)%Lanes] == value && first_new == Never) first_new = rec.accept;
    end
    if (first_new != Never) begin
      tb_error($sformatf("round %0d: probe taken in cycle %0d reads the remote store taken in cycle %0d, while every bank of SM %0d was flooded at share 0",
                         round, first_new, rec_accept(writer, store_index), target));
    end
    if (late_probes < 10) begin
      tb_error($sformatf("round %0d: only %0d probes ran after the store had time to arrive",
                         round, late_probes));
    end

    // Read x once the flood has ended
    read_index = order_lpush(target, local_word(x / 4, 1'b0));
    order_lwait(target, read_index, 2000, "local read of x");
    seen = order_lrec[target][read_index].rsp.data[0];
    if (seen != value) begin
      tb_error($sformatf("round %0d: x reads %h after the flood, expected %h", round, seen, value));
    end
    ref_unshare_word(target, x / 4, value);
    tb_note($sformatf("round %0d: store taken in cycle %0d, held until the flood ended in cycle %0d, released in cycle %0d",
                      round, rec_accept(writer, store_index), stopped,
                      rec_complete(writer, release_index)));
    order_sync();
  end
  apb_write(RegRemoteShare, 4);
  order_active = 1'b0;
  check_all_memory();
endtask

`IMD_TB_TEST(watchdog_limits)
`IMD_TB_TEST(copy_poison)
`IMD_TB_TEST(release_mixed_wait)
`IMD_TB_TEST(txbar_copy_wake)
`IMD_TB_TEST(txbar_flip_park)
`IMD_TB_TEST(share_drop)
