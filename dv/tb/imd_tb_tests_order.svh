// Ordering, fence, cluster-barrier and exit tests, included in imd_tb_top

import imd_order_pkg::*;

// Issue records kept while an ordering test runs
typedef struct {
  instr_t              in;
  longint              accept;
  longint              complete;
  bit                  claimed;
  bit                  answered;
  status_e             status;
  status_e [Lanes-1:0] lane_status;
  logic [Warps-1:0]    warp_mask;
  beats_t              data;
  status_e             expect_status;
  bit                  expect_either;
  int unsigned         generation;
  bit                  parked;
} order_rec_t;

typedef struct {
  lmem_req_t req;
  longint    accept;
  longint    complete;
  lmem_rsp_t rsp;
} order_lrec_t;

order_rec_t order_rec[Sms][$];
order_lrec_t order_lrec[Sms][$];
int unsigned order_pushed[Sms];
int unsigned order_lpushed[Sms];
int unsigned order_lanswered[Sms];
bit order_claims[Sms][int unsigned];
int order_pending[Sms][Warps];

// First posted failure not yet reported, per SM; either also allows StUnsupported
status_e order_posted[Sms];
bit order_posted_either[Sms];

// Cluster barrier as the specification defines it
bit cbar_phase[256];
int unsigned cbar_generation[256];
int unsigned cbar_nodes[256];
longint cbar_flip_cycle[256][int unsigned];
int unsigned cbar_count[Sms];

// Block exit
logic [Sms-1:0] exit_ack_seen;
longint exit_raise_cycle[Sms];
longint exit_ack_cycle[Sms];
status_e exit_status_seen[Sms];
status_e exit_expect[Sms];

function automatic order_rec_t order_blank_rec();
  order_rec_t rec;
  rec.in = '0;
  rec.accept = -1;
  rec.complete = -1;
  rec.claimed = 1'b0;
  rec.answered = 1'b0;
  rec.status = StOk;
  rec.lane_status = '0;
  rec.warp_mask = '0;
  rec.data = '0;
  rec.expect_status = StOk;
  rec.expect_either = 1'b0;
  rec.generation = 0;
  rec.parked = 1'b0;
  return rec;
endfunction

// Start recording; every issue and local request of the test then goes through order_push
function automatic void order_start();
  order_active = 1'b1;
  for (int sm = 0; sm < Sms; sm++) begin
    order_rec[sm].delete();
    order_lrec[sm].delete();
    order_claims[sm].delete();
    order_pushed[sm] = 0;
    order_lpushed[sm] = 0;
    order_lanswered[sm] = 0;
    order_posted[sm] = StOk;
    order_posted_either[sm] = 1'b0;
    cbar_count[sm] = 0;
    exit_expect[sm] = StOk;
    device_releases[sm] = 0;
    device_acquires[sm] = 0;
    l1_drains[sm].delete();
    l1_invalidates[sm].delete();
    for (int w = 0; w < Warps; w++) order_pending[sm][w] = -1;
    if (issue_q[sm].size() != 0 || lmem_q[sm].size() != 0)
      tb_error("ordering records started with requests queued");
  end
  for (int c = 0; c < 256; c++) begin
    cbar_phase[c] = 1'b0;
    cbar_generation[c] = 0;
    cbar_nodes[c] = 0;
    cbar_flip_cycle[c].delete();
  end
endfunction

// Forget requests that a reset dropped before they were accepted
function automatic void order_after_reset();
  for (int sm = 0; sm < Sms; sm++) begin
    order_pushed[sm] = order_rec[sm].size();
    order_lpushed[sm] = order_lrec[sm].size();
    order_lanswered[sm] = order_lrec[sm].size();
    order_claims[sm].delete();
    order_posted[sm] = StOk;
    order_posted_either[sm] = 1'b0;
    cbar_count[sm] = 0;
    exit_expect[sm] = StOk;
    device_releases[sm] = 0;
    device_acquires[sm] = 0;
    for (int w = 0; w < Warps; w++) order_pending[sm][w] = -1;
  end
  for (int c = 0; c < 256; c++) begin
    cbar_phase[c] = 1'b0;
    cbar_nodes[c] = 0;
  end
endfunction

// Align the push counts after requests queued outside order_push
function automatic void order_sync();
  for (int sm = 0; sm < Sms; sm++) begin
    order_pushed[sm] = order_rec[sm].size() + issue_q[sm].size() +
        (driver_busy[sm] && !command_taken[sm]);
    order_lpushed[sm] = order_lrec[sm].size() + lmem_q[sm].size() + lmem_busy[sm];
  end
endfunction

function automatic int order_push(int unsigned sm, instr_t in, bit claim = 1'b0);
  int index = order_pushed[sm]++;
  if (claim) order_claims[sm][index] = 1'b1;
  issue_q[sm].push_back(in);
  return index;
endfunction

function automatic int order_lpush(int unsigned sm, lmem_req_t req);
  int index = order_lpushed[sm]++;
  lmem_q[sm].push_back(req);
  return index;
endfunction

// Posted failure of a store or barrier update, as the release will report it
function automatic status_e order_posted_status(int unsigned sm, instr_t in, output bit either);
  either = 1'b0;
  if (in.op == OpStore) begin
    bit exited = 1'b0;
    for (int l = 0; l < Lanes; l++) begin
      status_e status;
      if (!in.active[l]) continue;
      status = issue_check(sm, in, l);
      if (status != StOk) return status;
    end
    for (int l = 0; l < Lanes; l++) begin
      if (in.active[l] &&
          !target_serves(sm, node[sm].rank_map[in.lane_addr[l][AddrW-1-:RankW]]))
        exited = 1'b1;
    end
    if (exited) return StExited;
    either = in.txbar_en;
    return StOk;
  end
  begin
    status_e status = address_check(sm, in.addr, 8);
    if (status != StOk) return status;
    if (!target_serves(sm, node[sm].rank_map[in.addr[AddrW-1-:RankW]])) return StExited;
    either = 1'b1;
    return StOk;
  end
endfunction

function automatic void note_posted(int unsigned sm, instr_t in);
  bit either;
  status_e status = order_posted_status(sm, in, either);
  if (order_posted[sm] != StOk) return;
  if (status != StOk) order_posted[sm] = status;
  else if (either) order_posted_either[sm] = 1'b1;
endfunction

function automatic int unsigned cluster_of(int unsigned sm);
  return node[sm].cluster;
endfunction

// Count an arrival; the last one of the cluster flips its phase
function automatic void cbar_arrive(int unsigned sm, longint accept);
  int unsigned cluster = cluster_of(sm);
  cbar_count[sm]++;
  if (cbar_count[sm] > node[sm].warps) begin
    tb_error($sformatf("test error: SM %0d arrived %0d times in one phase", sm, cbar_count[sm]));
  end
  if (cbar_count[sm] != node[sm].warps) return;
  cbar_nodes[cluster]++;
  if (cbar_nodes[cluster] != node[sm].size) return;
  cbar_nodes[cluster] = 0;
  cbar_phase[cluster] ^= 1'b1;
  cbar_generation[cluster]++;
  cbar_flip_cycle[cluster][cbar_generation[cluster]] = accept;
  for (int member = 0; member < Sms; member++) begin
    if (!node[member].live || node[member].cluster != cluster) continue;
    cbar_count[member] = 0;
    for (int w = 0; w < Warps; w++) begin
      int index = order_pending[member][w];
      if (index < 0) continue;
      if (order_rec[member][index].in.op == OpCbarWait &&
          order_rec[member][index].generation == cbar_generation[cluster] &&
          order_rec[member][index].accept < accept) begin
        order_rec[member][index].parked = 1'b1;
      end
    end
  end
endfunction

// Bookkeeping for an accepted instruction that the model does not see
function automatic void order_accept(int unsigned sm, ref order_rec_t rec);
  case (rec.in.op)
    OpStore, OpTxbarExpect, OpTxbarArrive: note_posted(sm, rec.in);
    OpFenceRel, OpCbarArrive: begin
      rec.expect_status = order_posted[sm];
      rec.expect_either = order_posted_either[sm];
      order_posted[sm] = StOk;
      order_posted_either[sm] = 1'b0;
      if (rec.in.op == OpFenceRel && rec.in.scope == ScopeDevice) device_releases[sm]++;
      if (rec.in.op == OpCbarArrive) cbar_arrive(sm, rec.accept);
    end
    OpFenceAcq: if (rec.in.scope == ScopeDevice) device_acquires[sm]++;
    OpCbarWait: begin
      int unsigned cluster = cluster_of(sm);
      rec.generation = cbar_generation[cluster] + (cbar_phase[cluster] == rec.in.phase);
    end
    default: ;
  endcase
endfunction

function automatic bit l1_served(l1_handshake_t done[$], longint accept);
  foreach (done[i]) if (done[i].acked > accept) return 1'b1;
  return 1'b0;
endfunction

// Check a completion that the model does not expect, and close it
function automatic void order_complete(int unsigned sm, int index, wrsp_t rsp);
  order_rec_t rec = order_rec[sm][index];
  string name = $sformatf("SM %0d warp %0d %s", sm, rec.in.warp, rec.in.op.name());
  if (rsp.op != rec.in.op) tb_error($sformatf("%s: response op %s", name, rsp.op.name()));
  if (rec.in.op inside {OpFenceRel, OpFenceAcq, OpCbarArrive, OpCbarWait}) begin
    status_e expected = (rec.in.op inside {OpFenceRel, OpCbarArrive}) ? rec.expect_status : StOk;
    if (rsp.beat != 0 || !rsp.last || rsp.data != '0) begin
      tb_error($sformatf("%s: beat %0d last %0d with data, expected one empty beat", name,
                         rsp.beat, rsp.last));
    end
    if (rsp.status != expected && !(rec.expect_either && rsp.status == StUnsupported)) begin
      tb_error($sformatf("%s: status %s, expected %s", name, rsp.status.name(), expected.name()));
    end
    for (int l = 0; l < Lanes; l++) begin
      if (rsp.lane_status[l] != rsp.status) begin
        tb_error($sformatf("%s: lane %0d status %s differs from the beat status %s", name, l,
                           rsp.lane_status[l].name(), rsp.status.name()));
        break;
      end
    end
    if (rec.in.op != OpCbarWait && rsp.warp_mask != '0)
      tb_error($sformatf("%s: warp_mask %h on a fence completion", name, rsp.warp_mask));
  end

  // Device scope needs a handshake that ended after the fence was taken
  if (rec.in.op == OpFenceRel && rec.in.scope == ScopeDevice) begin
    if (device_releases[sm] > 0) device_releases[sm]--;
    if (rsp.status == StOk && !l1_served(l1_drains[sm], rec.accept))
      tb_error($sformatf("%s: device release completed without an L1 drain", name));
  end
  if (rec.in.op == OpFenceAcq && rec.in.scope == ScopeDevice) begin
    if (device_acquires[sm] > 0) device_acquires[sm]--;
    if (rsp.status == StOk && !l1_served(l1_invalidates[sm], rec.accept))
      tb_error($sformatf("%s: device acquire completed without an L1 invalidate", name));
  end

  // A cluster-barrier wait ends only after its phase flipped
  if (rec.in.op == OpCbarWait && rsp.status == StOk) begin
    int unsigned cluster = cluster_of(sm);
    if (cbar_generation[cluster] < rec.generation) begin
      tb_error($sformatf("%s: released before every member of cluster %0d arrived", name,
                         cluster));
    end
  end
  wpending[sm][rec.in.warp] = 1'b0;
endfunction

// Record a response beat; returns 1 when the model must not see it
function automatic bit order_response(int unsigned sm, wrsp_t rsp);
  int index;
  bit mine;

  // One release beat for several parked waits
  if (rsp.op == OpCbarWait && rsp.warp_mask != '0) begin
    int unsigned lowest = Warps;
    bit generations[int unsigned];
    for (int w = Warps - 1; w >= 0; w--) if (rsp.warp_mask[w]) lowest = w;
    if (rsp.warp != WarpW'(lowest)) begin
      tb_error($sformatf("SM %0d: release beat names warp %0d, lowest in mask %h is %0d", sm,
                         rsp.warp, rsp.warp_mask, lowest));
    end
    for (int w = 0; w < Warps; w++) begin
      if (!rsp.warp_mask[w]) continue;
      index = order_pending[sm][w];
      if (index < 0 || order_rec[sm][index].in.op != OpCbarWait) begin
        tb_error($sformatf("SM %0d: release beat names warp %0d, which waits for nothing", sm, w));
        continue;
      end
      generations[order_rec[sm][index].generation] = 1'b1;
      order_rec[sm][index].complete = cycle;
      order_rec[sm][index].answered = 1'b1;
      order_rec[sm][index].status = rsp.status;
      order_rec[sm][index].warp_mask = rsp.warp_mask;
      order_pending[sm][w] = -1;
      order_complete(sm, index, rsp);
    end
    for (int w = 0; w < Warps; w++) begin
      index = order_pending[sm][w];
      if (index < 0 || order_rec[sm][index].in.op != OpCbarWait) continue;
      if (order_rec[sm][index].parked && generations.exists(order_rec[sm][index].generation)) begin
        tb_error($sformatf("SM %0d: warp %0d parked on the same flip but left out of beat %h", sm,
                           w, rsp.warp_mask));
      end
    end
    return 1'b1;
  end

  index = order_pending[sm][rsp.warp];
  if (index < 0) return 1'b0;
  mine = order_rec[sm][index].claimed ||
      order_rec[sm][index].in.op inside {OpFenceRel, OpFenceAcq, OpCbarArrive, OpCbarWait};
  order_rec[sm][index].data[rsp.beat] = rsp.data;
  order_rec[sm][index].status = rsp.status;
  order_rec[sm][index].lane_status = rsp.lane_status;
  order_rec[sm][index].warp_mask = rsp.warp_mask;
  if (rsp.last) begin
    order_rec[sm][index].complete = cycle;
    order_rec[sm][index].answered = 1'b1;
    order_pending[sm][rsp.warp] = -1;
  end
  if (!mine) return 1'b0;
  if (rsp.last) order_complete(sm, index, rsp);
  return 1'b1;
endfunction

// Watch the exit handshake; the model leaves the live state with the acknowledge
function automatic void order_exit_watch();
  for (int sm = 0; sm < Sms; sm++) begin
    if (exit_ack[sm] && !exit_ack_seen[sm]) begin
      exit_ack_cycle[sm] = cycle;
      exit_status_seen[sm] = exit_status[sm];
      node[sm].live = 1'b0;
      if (!exit_drive[sm]) tb_error($sformatf("SM %0d: exit_ack_o rose with no request", sm));
    end
    exit_ack_seen[sm] = exit_ack[sm];
  end
endfunction

// Runs before the model applies the cycle: records everything, takes out claimed requests and
// the completions the model does not expect
function automatic void order_observe();
  issue_event_t keep[$];
  wrsp_event_t keep_rsp[$];
  order_exit_watch();
  if (!order_active) return;
  foreach (lmem_events[i]) begin
    order_lrec_t rec;
    rec.req = lmem_events[i].req;
    rec.accept = cycle;
    rec.complete = -1;
    rec.rsp = '0;
    order_lrec[lmem_events[i].sm].push_back(rec);
  end
  foreach (lrsp_events[i]) begin
    int unsigned sm = lrsp_events[i].sm;
    int unsigned index = order_lanswered[sm]++;
    if (index < order_lrec[sm].size()) begin
      order_lrec[sm][index].complete = cycle;
      order_lrec[sm][index].rsp = lrsp_events[i].rsp;
    end
  end
  for (int sm = 0; sm < Sms; sm++) begin
    foreach (issue_events[i]) begin
      order_rec_t rec;
      int index;
      if (issue_events[i].sm != sm) continue;
      index = order_rec[sm].size();
      rec = order_blank_rec();
      rec.in = issue_events[i].in;
      rec.accept = issue_events[i].command_cycle;
      rec.claimed = order_claims[sm].exists(index);
      if (!rec.claimed) order_accept(sm, rec);
      if (response_beats(rec.in.op, rec.in.size) != 0) order_pending[sm][rec.in.warp] = index;
      order_rec[sm].push_back(rec);
      if (!rec.claimed) keep.push_back(issue_events[i]);
    end
  end
  issue_events = keep;
  foreach (wrsp_events[i]) begin
    if (!order_response(wrsp_events[i].sm, wrsp_events[i].rsp)) keep_rsp.push_back(wrsp_events[i]);
  end
  wrsp_events = keep_rsp;
endfunction

// Wait for records to be taken and, where they answer, answered
task automatic order_wait(int unsigned sm, int index, longint limit, string what);
  longint start = cycle;
  forever begin
    if (order_done(sm, index)) break;
    if (cycle - start > limit) begin
      tb_error($sformatf("SM %0d: %s not done within %0d cycles", sm, what, limit));
      return;
    end
    @(posedge clk);
  end
endtask

task automatic order_lwait(int unsigned sm, int index, longint limit, string what);
  longint start = cycle;
  while (index >= order_lrec[sm].size() || order_lrec[sm][index].complete < 0) begin
    if (cycle - start > limit) begin
      tb_error($sformatf("SM %0d: %s not answered within %0d cycles", sm, what, limit));
      return;
    end
    @(posedge clk);
  end
endtask

// Barrier wakes are retired by the issue model itself, so a wait is also done once its warp is
// no longer pending
function automatic bit order_done(int unsigned sm, int index);
  int unsigned warp;
  if (index >= order_rec[sm].size()) return 1'b0;
  warp = order_rec[sm][index].in.warp;
  return order_rec[sm][index].answered ||
      response_beats(order_rec[sm][index].in.op, order_rec[sm][index].in.size) == 0 ||
      (order_pending[sm][warp] == index && !wpending[sm][warp]);
endfunction

// Instruction builders with a chosen warp
function automatic instr_t word_access(op_e op, int unsigned warp, int unsigned rank,
                                       int unsigned offset, logic [31:0] value = '0);
  instr_t in = '0;
  in.op = op;
  in.size = 3'd2;
  in.warp = WarpW'(warp);
  in.active = 1;
  in.lane_addr[0] = cluster_addr(rank, offset);
  in.data[0][0] = value;
  return in;
endfunction

function automatic instr_t fence_instr(op_e op, int unsigned warp, scope_e scope = ScopeCluster,
                                       bit phase = 1'b0);
  instr_t in = '0;
  in.op = op;
  in.warp = WarpW'(warp);
  in.scope = scope;
  in.phase = phase;
  return in;
endfunction

function automatic longint rec_accept(int unsigned sm, int index);
  return (index < order_rec[sm].size()) ? order_rec[sm][index].accept : Never;
endfunction

function automatic longint rec_complete(int unsigned sm, int index);
  if (index >= order_rec[sm].size() || !order_rec[sm][index].answered) return Never;
  return order_rec[sm][index].complete;
endfunction

function automatic logic [31:0] rec_value(int unsigned sm, int index);
  return order_rec[sm][index].data[0][0];
endfunction

// Launch clusters of one size on shuffled SMs, as many as fit
int unsigned litmus_clusters[$][$];

task automatic launch_groups(int unsigned size, int unsigned warps, int unsigned first_id = 16);
  int unsigned order[$];
  litmus_clusters.delete();
  for (int sm = 0; sm < Sms; sm++) order.push_back(sm);
  order.shuffle();
  for (int c = 0; c + size <= Sms; c += size) begin
    int unsigned members[$];
    for (int r = 0; r < size; r++) members.push_back(order[c+r]);
    launch_cluster(8'(first_id + c / size), members, warps);
    litmus_clusters.push_back(members);
  end
  tb_note($sformatf("launched %0d clusters of %0d SMs, %0d warps per block: %p",
                    litmus_clusters.size(), size, warps, litmus_clusters));
endtask

// Launch one cluster on SMs that are not live
task automatic launch_one(int unsigned size, int unsigned warps, logic [7:0] id);
  int unsigned free[$];
  int unsigned members[$];
  for (int sm = 0; sm < Sms; sm++) if (!node[sm].live) free.push_back(sm);
  free.shuffle();
  if (free.size() < size) begin
    tb_error($sformatf("test error: %0d free SMs for a cluster of %0d", free.size(), size));
    return;
  end
  for (int r = 0; r < int'(size); r++) members.push_back(free[r]);
  launch_cluster(id, members, warps);
  litmus_clusters.delete();
  litmus_clusters.push_back(members);
  tb_note($sformatf("launched cluster %0d on %p, %0d warps per block", id, members, warps));
endtask

function automatic int unsigned largest_cluster();
  int unsigned size = 1;
  while (size * 2 <= Sms) size *= 2;
  return size;
endfunction

function automatic int unsigned litmus_size();
  return (Sms >= 4) ? 4 : Sms;
endfunction

// Words of the litmus area, in their own sectors; the area wraps, and a reused word starts from
// the value it holds
int unsigned litmus_slot;

function automatic int unsigned litmus_offset();
  int unsigned slots = (Sms * RegionBytes) / 32;
  int unsigned offset = 32 * (litmus_slot % slots) + 4 * $urandom_range(7);
  litmus_slot++;
  return offset;
endfunction

// Port knobs of the litmus runs: issue delays, local traffic and response backpressure
function automatic void litmus_knobs();
  for (int sm = 0; sm < Sms; sm++) begin
    issue_gap_max[sm] = $urandom_range(3);
    wrsp_ready_pct[sm] = $urandom_range(100, 30);
    lmem_gap_max[sm] = $urandom_range(4);
    lmem_rsp_ready_pct[sm] = $urandom_range(100, 30);
  end
endfunction

function automatic void litmus_noise(int unsigned sm);
  int unsigned first = Sms * RegionBytes / 4;
  int unsigned count = $urandom_range(3);
  for (int i = 0; i < count; i++) void'(order_lpush(sm, random_local(sm, first, 64, 0)));
endfunction

// Histogram of the outcomes of one shape
int unsigned litmus_hist[string];
string litmus_forbidden[$];

task automatic litmus_report(string shape, int unsigned runs, bit needs_variety);
  int unsigned allowed_seen = 0;
  tb_note($sformatf("%s: %0d runs, outcomes:", shape, runs));
  foreach (litmus_hist[outcome]) begin
    bit forbidden = 1'b0;
    foreach (litmus_forbidden[i]) if (litmus_forbidden[i] == outcome) forbidden = 1'b1;
    if (!forbidden) allowed_seen++;
    $display("    %-28s %6d%s", outcome, litmus_hist[outcome], forbidden ? "  forbidden" : "");
  end
  if (needs_variety && allowed_seen < 2) begin
    tb_error($sformatf("%s: only %0d allowed outcome seen in %0d runs", shape, allowed_seen, runs));
  end
endtask

// Run the checker on one execution and count its outcome
function automatic void litmus_judge(imd_order_check check, string outcome, bit expect_forbidden,
                                     string shape, int unsigned run);
  bit allowed = check.allowed();
  if (!litmus_hist.exists(outcome)) litmus_hist[outcome] = 0;
  litmus_hist[outcome]++;
  if (!allowed) begin
    tb_error($sformatf("%s run %0d: outcome %s forbidden: %s%s", shape, run, outcome, check.reason,
                       check.listing()));
  end else if (expect_forbidden) begin
    tb_error($sformatf("%s run %0d: checker accepted the forbidden outcome %s%s", shape, run,
                       outcome, check.listing()));
  end
endfunction

function automatic string bit_outcome(string names[$], bit seen[$]);
  string text = "";
  foreach (names[i]) text = {text, (i == 0) ? "" : " ", $sformatf("%s=%0d", names[i], seen[i])};
  return text;
endfunction

// Litmus programs: steps of threads, each thread on one SM, started after its own delay
typedef struct {
  int unsigned thread;
  op_e         op;
  bit          local_port;
  bit          claim;
  int unsigned warp;
  int unsigned rank;
  int unsigned offset;
  logic [31:0] value;
  scope_e      scope;
  bit          phase;
  bit          txbar_en;
  int unsigned txbar;
  string       name;
  int          index;
} litmus_step_t;

function automatic litmus_step_t step(int unsigned thread, op_e op, int unsigned warp,
                                      string name = "", int unsigned rank = 0,
                                      int unsigned offset = 0, logic [31:0] value = '0);
  litmus_step_t entry;
  entry.thread = thread;
  entry.op = op;
  entry.local_port = 1'b0;
  entry.claim = 1'b0;
  entry.warp = warp;
  entry.rank = rank;
  entry.offset = offset;
  entry.value = value;
  entry.scope = ScopeCluster;
  entry.phase = 1'b0;
  entry.txbar_en = 1'b0;
  entry.txbar = 0;
  entry.name = name;
  entry.index = -1;
  return entry;
endfunction

function automatic instr_t step_instr(litmus_step_t entry);
  instr_t in;
  case (entry.op)
    OpLoad, OpStore: begin
      in = word_access(entry.op, entry.warp, entry.rank, entry.offset, entry.value);
      in.txbar_en = entry.txbar_en;
      in.txbar = OffsetW'(entry.txbar);
    end
    OpTxbarExpect: begin
      in = fence_instr(entry.op, entry.warp);
      in.addr = cluster_addr(entry.rank, entry.offset);
      in.bytes = entry.value;
    end
    OpTxbarWait: begin
      in = fence_instr(entry.op, entry.warp, ScopeCluster, entry.phase);
      in.addr = AddrW'(entry.offset);
    end
    default: in = fence_instr(entry.op, entry.warp, entry.scope, entry.phase);
  endcase
  return in;
endfunction

// Push every thread at its start cycle, then wait until every step is done
task automatic litmus_execute(ref litmus_step_t steps[$], input int unsigned sms[$],
                              input int unsigned delays[$], input longint limit);
  int resume[$];
  int gate[$];
  foreach (sms[t]) begin
    resume.push_back(-1);
    gate.push_back(-1);
  end
  for (int c = 0; ; c++) begin
    bit pending = 1'b0;
    foreach (sms[t]) begin
      if (delays[t] == c) begin
        litmus_noise(sms[t]);
        resume[t] = 0;
      end
      if (resume[t] < 0) begin
        pending = 1'b1;
        continue;
      end

      // Present a step behind a local write only once the local port has taken the write,
      // because the SM keeps program order across its two ports
      if (gate[t] >= 0) begin
        if (steps[gate[t]].index >= int'(order_lrec[sms[t]].size())) begin
          pending = 1'b1;
          continue;
        end
        gate[t] = -1;
      end
      for (int s = resume[t]; s < int'(steps.size()); s++) begin
        resume[t] = s + 1;
        if (steps[s].thread != t) continue;
        if (steps[s].local_port) begin
          lmem_req_t req = '0;
          req.write = 1'b1;
          req.active = 1;
          req.word[0] = WordOffsetW'(steps[s].offset / 4);
          req.byte_en[0] = 4'hf;
          req.data[0] = steps[s].value;
          steps[s].index = order_lpush(sms[t], req);
          gate[t] = s;
          break;
        end
        steps[s].index = order_push(sms[t], step_instr(steps[s]), steps[s].claim);
      end
      if (gate[t] >= 0 || resume[t] < int'(steps.size())) pending = 1'b1;
    end
    if (!pending) break;
    if (c > limit) begin
      tb_error($sformatf("litmus steps not presented within %0d cycles", limit));
      break;
    end
    @(posedge clk);
  end
  foreach (steps[s]) begin
    int unsigned sm = sms[steps[s].thread];
    if (steps[s].local_port) order_lwait(sm, steps[s].index, limit, steps[s].name);
    else order_wait(sm, steps[s].index, limit, $sformatf("%s (%s)", steps[s].name,
                                                          steps[s].op.name()));
  end
endtask

// Turn the recorded steps into checker events; loads name the outcome
function automatic string litmus_events(imd_order_check check, int unsigned members[$],
                                        litmus_step_t steps[$], int unsigned sms[$]);
  string outcome = "";
  int flip = -1;
  longint earliest = 0;
  foreach (steps[s]) begin
    int unsigned sm = sms[steps[s].thread];
    if (steps[s].op inside {OpCbarArrive, OpTxbarExpect} && !steps[s].local_port) begin
      if (rec_accept(sm, steps[s].index) > earliest) earliest = rec_accept(sm, steps[s].index);
    end
    if (steps[s].op == OpStore && steps[s].txbar_en) begin
      if (rec_accept(sm, steps[s].index) > earliest) earliest = rec_accept(sm, steps[s].index);
    end
  end
  foreach (steps[s]) begin
    if (steps[s].op inside {OpCbarArrive, OpTxbarWait} || steps[s].txbar_en) begin
      flip = check.flip("barrier phase flip", earliest);
      break;
    end
  end
  foreach (steps[s]) begin
    int unsigned sm = sms[steps[s].thread];
    int unsigned phys = members[steps[s].rank];
    int unsigned word = steps[s].offset / 4;
    int index = steps[s].index;
    string name = steps[s].name;
    if (steps[s].local_port) begin
      void'(check.write(name, sm, sm, word, steps[s].value, order_lrec[sm][index].accept, 1'b1));
      continue;
    end
    case (steps[s].op)
      OpStore: begin
        void'(check.write(name, sm, phys, word, steps[s].value, rec_accept(sm, index), 1'b0,
                          steps[s].txbar_en ? flip : -1));
      end
      OpLoad: begin
        logic [31:0] value = rec_value(sm, index);
        void'(check.read(name, sm, phys, word, value, rec_accept(sm, index),
                         rec_complete(sm, index)));
        if (name != "") begin
          string seen = "?";
          foreach (steps[w]) begin
            if (steps[w].op == OpStore && steps[w].rank == steps[s].rank &&
                steps[w].offset == steps[s].offset)
              seen = (value == steps[w].value) ? "1" : seen;
          end
          if (seen == "?" && check.initial_value.exists(check.key(phys, word)) &&
              value == check.initial_value[check.key(phys, word)])
            seen = "0";
          outcome = {outcome, (outcome == "") ? "" : " ", name, "=", seen};
        end
      end
      OpFenceRel: begin
        void'(check.fence(name, sm, 1'b1, 1'b0, steps[s].scope, rec_accept(sm, index),
                          rec_complete(sm, index)));
      end
      OpFenceAcq: begin
        void'(check.fence(name, sm, 1'b0, 1'b1, steps[s].scope, rec_accept(sm, index),
                          rec_complete(sm, index)));
      end
      OpCbarArrive: begin
        void'(check.fence(name, sm, 1'b1, 1'b0, ScopeCluster, rec_accept(sm, index),
                          rec_complete(sm, index), flip, -1));
      end
      OpCbarWait: begin
        void'(check.fence(name, sm, 1'b0, 1'b1, ScopeCluster, rec_accept(sm, index),
                          rec_complete(sm, index), -1, flip));
      end
      OpTxbarWait: begin
        longint complete = rec_complete(sm, index);

        // Without the wake beat, the warp's next instruction bounds the completion
        for (int n = s + 1; n < steps.size() && complete == Never; n++) begin
          if (steps[n].thread == steps[s].thread && steps[n].warp == steps[s].warp)
            complete = rec_accept(sm, steps[n].index) - 1;
        end
        void'(check.fence(name, sm, 1'b0, 1'b0, ScopeCluster, rec_accept(sm, index), complete,
                          -1, flip));
      end
      default: ;
    endcase
  end
  return outcome;
endfunction

// Start every word from the model's image and let the scoreboard accept any written value
function automatic void litmus_words(imd_order_check check, int unsigned members[$],
                                     litmus_step_t steps[$], bit share = 1'b1);
  foreach (steps[s]) begin
    int unsigned phys = members[steps[s].rank];
    int unsigned word = steps[s].offset / 4;
    if (!(steps[s].op inside {OpLoad, OpStore}) && !steps[s].local_port) continue;
    check.set_initial(phys, word, mem[phys][word]);
    if (share) ref_share_word(phys, word);
  end
endfunction

// Held runs: the data write waits at its home behind other traffic while the flag or the
// barrier takes a free path, so a release or barrier that does not wait for it is seen
localparam int unsigned HoldAtomics = 8;
localparam int unsigned HoldConflictWarps = 8;

// Last 512 bytes of the local area, one 128-byte block for each member that congests a home
function automatic int unsigned hold_block_word(int unsigned block);
  return (Sms + 1) * RegionBytes / 4 - 128 + 32 * block;
endfunction

// Fill each home's ordered queue from the members that run no thread of the shape. Every
// instruction is an add on 32 words, which takes 32 cycles of the home's atomic unit, so a store
// queued behind them waits several hundred cycles while the home's own loads go past it.
task automatic hold_start(input int unsigned members[$], input int unsigned homes[$],
                          input int unsigned busy[$], ref int unsigned hold_sm[$],
                          ref int hold_index[$]);
  int unsigned block = 0;
  hold_sm.delete();
  hold_index.delete();
  foreach (members[m]) begin
    bit skip = 1'b0;
    foreach (busy[b]) if (busy[b] == members[m]) skip = 1'b1;
    if (skip) continue;
    for (int i = 0; i < int'(HoldAtomics); i++) begin
      foreach (homes[h]) begin
        instr_t in = '0;
        in.op = OpAtomic;
        in.amo = AmoAdd;
        in.size = 3'd2;
        in.warp = WarpW'(16 + i * homes.size() + h);
        in.active = '1;
        for (int l = 0; l < Lanes; l++) begin
          in.lane_addr[l] = cluster_addr(order_rank_of(homes[h]), 4 * (hold_block_word(block) + l));
          in.data[0][l] = 32'(l + 1);
        end
        hold_sm.push_back(members[m]);
        hold_index.push_back(order_push(members[m], in));
      end
    end
    block++;
  end
  repeat (40) @(posedge clk);
endtask

task automatic hold_end(int unsigned hold_sm[$], int hold_index[$]);
  foreach (hold_index[i]) order_wait(hold_sm[i], hold_index[i], 5000, "congesting atomic");
endtask

// Queue local warps that each take 32 cycles on one bank other than the data word's, so a local
// write queued behind them waits while its own bank stays free for remote loads
function automatic void hold_conflicts(int unsigned sm, int unsigned word);
  int unsigned bank = (word + 1 + $urandom_range(Cfg.banks - 2)) % Cfg.banks;
  for (int i = 0; i < int'(HoldConflictWarps); i++) begin
    lmem_req_t req = bank_sweep_local(0, $urandom_range(1));
    for (int l = 0; l < Lanes; l++) begin
      req.word[l] = WordOffsetW'(Sms * RegionBytes / 4 + bank + Cfg.banks * (i + l));
    end
    void'(order_lpush(sm, req));
  end
endfunction

typedef enum int {
  ShapeMp,
  ShapeSb,
  ShapeIriw,
  ShapeCbarData,
  ShapeTxbarData
} litmus_shape_e;

// Build one run of a shape on one cluster; threads map onto members, two to an SM if needed
task automatic litmus_run(litmus_shape_e shape, int unsigned members[$], int unsigned run,
                          bit hold = 1'b0);
  imd_order_check check = new();
  litmus_step_t steps[$];
  int unsigned sms[$];
  int unsigned delays[$];
  int unsigned size = members.size();
  int unsigned ranks[$];
  int unsigned x_rank = $urandom_range(size - 1);
  int unsigned y_rank = $urandom_range(size - 1);
  int unsigned x = litmus_offset();
  int unsigned y = litmus_offset();
  logic [31:0] stamp = 32'(run + 1) << 8;
  int unsigned threads;
  int unsigned spread = $urandom_range(3) == 0 ? 0 : 40;
  bit split = $urandom_range(1);
  string shape_name;
  string outcome;
  int unsigned homes[$];
  int unsigned hold_sm[$];
  int hold_index[$];

  // Threads on distinct members where the cluster allows
  for (int r = 0; r < size; r++) ranks.push_back(r);
  ranks.shuffle();
  threads = (shape == ShapeIriw) ? 4 : (shape == ShapeCbarData) ? size : 2;
  for (int t = 0; t < threads; t++) begin
    sms.push_back(members[ranks[t%size]]);
    delays.push_back($urandom_range(spread));
  end

  case (shape)
    ShapeMp: begin
      shape_name = "message passing";

      // Hold x at the reader's own memory, which it loads past the held store
      if (hold) begin
        x_rank = order_rank_of(sms[1]);
        y_rank = (x_rank + 1 + $urandom_range(size - 2)) % size;
        homes.push_back(sms[1]);
        delays[0] = $urandom_range(10);
        delays[1] = delays[0] + $urandom_range(160, 30);
      end
      steps.push_back(step(0, OpStore, 1, "", x_rank, x, stamp | 1));
      steps.push_back(step(0, OpFenceRel, 1, "rel"));
      steps.push_back(step(0, OpStore, 1, "", y_rank, y, stamp | 2));
      steps.push_back(step(1, OpLoad, split ? 3 : 2, "y", y_rank, y));
      steps.push_back(step(1, OpFenceAcq, 2, "acq"));
      steps.push_back(step(1, OpLoad, 2, "x", x_rank, x));
    end
    ShapeSb: begin
      shape_name = "store buffering";

      // Hold each store at the other thread's memory, which that thread then loads
      if (hold) begin
        x_rank = order_rank_of(sms[1]);
        y_rank = order_rank_of(sms[0]);
        homes.push_back(sms[1]);
        homes.push_back(sms[0]);
        delays[0] = $urandom_range(20);
        delays[1] = $urandom_range(20);
      end
      steps.push_back(step(0, OpStore, 1, "", x_rank, x, stamp | 1));
      steps.push_back(step(0, OpFenceRel, 1, "rel"));
      steps.push_back(step(0, OpLoad, 1, "A.y", y_rank, y));
      steps.push_back(step(1, OpStore, 2, "", y_rank, y, stamp | 2));
      steps.push_back(step(1, OpFenceRel, 2, "rel"));
      steps.push_back(step(1, OpLoad, 2, "B.x", x_rank, x));
    end
    ShapeIriw: begin
      shape_name = "IRIW";
      steps.push_back(step(0, OpStore, 1, "", x_rank, x, stamp | 1));
      steps.push_back(step(1, OpStore, 2, "", y_rank, y, stamp | 2));
      steps.push_back(step(2, OpLoad, split ? 7 : 3, "C.x", x_rank, x));
      steps.push_back(step(2, OpFenceAcq, 3, "acq"));
      steps.push_back(step(2, OpLoad, 3, "C.y", y_rank, y));
      steps.push_back(step(3, OpLoad, split ? 8 : 4, "D.y", y_rank, y));
      steps.push_back(step(3, OpFenceAcq, 4, "acq"));
      steps.push_back(step(3, OpLoad, 4, "D.x", x_rank, x));
    end
    ShapeCbarData: begin
      int unsigned cluster = cluster_of(members[0]);
      bit phase = cbar_phase[cluster];
      bit local_data = $urandom_range(1);
      shape_name = "data through cbar";
      if (local_data) x_rank = node[sms[0]].rank;

      // Hold a local write behind bank conflicts, or a remote one at the reader's memory
      if (hold) begin
        if (local_data) begin
          hold_conflicts(sms[0], x / 4);
        end else begin
          x_rank = order_rank_of(sms[1]);
          homes.push_back(sms[1]);
        end
        foreach (delays[t]) delays[t] = $urandom_range(20);
      end
      steps.push_back(step(0, OpStore, 1, "", x_rank, x, stamp | 1));
      steps[$].local_port = local_data;
      for (int t = 0; t < int'(threads); t++) begin
        steps.push_back(step(t, OpCbarArrive, 1, "arrive"));
        steps.push_back(step(t, OpCbarWait, 1, "wait"));
        steps[$].phase = phase;
      end
      steps.push_back(step(1, OpLoad, 1, "x", x_rank, x));
    end
    default: begin
      int unsigned bar = litmus_offset() & ~32'h7;
      int unsigned c_rank = node[sms[1]].rank;
      shape_name = "data through txbar";
      x_rank = c_rank;
      // Initialize the barrier: phase 0, arrival count 1, one arrival pending, no bytes
      begin
        lmem_req_t init = '0;
        int index;
        init.write = 1'b1;
        init.active = 32'h3;
        init.word[0] = WordOffsetW'(bar / 4);
        init.word[1] = WordOffsetW'(bar / 4 + 1);
        init.byte_en[0] = 4'hf;
        init.byte_en[1] = 4'hf;
        init.data[0] = 32'h0;
        init.data[1] = 32'h0001_0001;
        index = order_lpush(sms[1], init);
        order_lwait(sms[1], index, 2000, "barrier initialization");
      end

      // Hold the counted store at the waiter's memory
      if (hold) begin
        homes.push_back(sms[1]);
        hold_start(members, homes, sms[0:1], hold_sm, hold_index);
        delays[0] = $urandom_range(10);
        delays[1] = $urandom_range(40);
      end
      steps.push_back(step(0, OpStore, 1, "", x_rank, x, stamp | 1));
      steps[$].txbar_en = 1'b1;
      steps[$].txbar = bar;
      steps.push_back(step(1, OpTxbarExpect, 2, "expect", c_rank, bar, 4));
      steps.push_back(step(1, OpTxbarWait, 2, "wait", c_rank, bar));
      steps.push_back(step(1, OpLoad, 2, "x", x_rank, x));
      litmus_words(check, members, steps);
      litmus_execute(steps, sms, delays, 3000);
      hold_end(hold_sm, hold_index);
      outcome = litmus_events(check, members, steps, sms);
      litmus_judge(check, outcome, 1'b0, shape_name, run);
      foreach (steps[s]) begin
        int unsigned sm = sms[steps[s].thread];
        if (!(steps[s].op inside {OpLoad, OpTxbarWait})) continue;
        if (order_rec[sm][steps[s].index].answered &&
            order_rec[sm][steps[s].index].status != StOk) begin
          tb_error($sformatf("%s run %0d: %s status %s", shape_name, run, steps[s].name,
                             order_rec[sm][steps[s].index].status.name()));
        end
      end
      return;
    end
  endcase
  if (homes.size() != 0) hold_start(members, homes, sms[0:1], hold_sm, hold_index);
  litmus_words(check, members, steps);
  litmus_execute(steps, sms, delays, 3000);
  hold_end(hold_sm, hold_index);
  outcome = litmus_events(check, members, steps, sms);
  litmus_judge(check, outcome, 1'b0, shape_name, run);
endtask

// Run a shape on every cluster at once, a few hundred times in all
task automatic run_litmus(litmus_shape_e shape, string shape_name, string forbidden[$],
                          bit needs_variety, bit holds = 1'b1);
  int unsigned runs = 300;
  int unsigned done = 0;
  int unsigned batches = 0;
  int unsigned held = 0;
  int unsigned size = litmus_size();
  void'($value$plusargs("runs=%d", runs));
  launch_groups(size, 1);
  litmus_knobs();
  litmus_hist.delete();
  litmus_forbidden = forbidden;
  litmus_slot = 0;
  order_start();
  while (done < runs) begin
    int unsigned batch = litmus_clusters.size();
    bit hold = holds && (batches % 3 == 2);

    // Hold the data write in every third batch
    for (int c = 0; c < int'(batch); c++) begin
      automatic int unsigned members[$] = litmus_clusters[c];
      automatic int unsigned run = done + c;
      fork
        litmus_run(shape, members, run, hold);
      join_none
    end
    wait fork;
    if (hold) held += batch;
    batches++;
    done += batch;
    if (done % 50 < batch) tb_note($sformatf("%s: %0d runs done", shape_name, done));
    if (errors > MaxErrors) break;
  end
  if (holds) tb_note($sformatf("%s: %0d of %0d runs held the data write", shape_name, held, done));
  litmus_report(shape_name, done, needs_variety);
  wait_idle(20000);
  order_active = 1'b0;
  check_all_memory();
endtask

task automatic test_order_mp();
  run_litmus(ShapeMp, "message passing", '{"y=1 x=0"}, 1'b1);
endtask

task automatic test_order_sb();
  run_litmus(ShapeSb, "store buffering", '{"A.y=0 B.x=0"}, 1'b1);
endtask

task automatic test_order_iriw();
  run_litmus(ShapeIriw, "IRIW", '{"C.x=1 C.y=0 D.y=1 D.x=0"}, 1'b1, 1'b0);
endtask

task automatic test_order_cbar();
  run_litmus(ShapeCbarData, "data through cbar", '{"x=0"}, 1'b0);
endtask

task automatic test_order_txbar();
  run_litmus(ShapeTxbarData, "data through txbar", '{"x=0"}, 1'b0);
endtask

// Checker self-test: hand-built executions of every shape, allowed and forbidden
task automatic test_order_checker();
  for (int k = 0; k < 10; k++) begin
    imd_order_check check = new();
    string name;
    bit expect_allowed;
    int flip;
    case (k)
      0: begin
        name = "MP y=1 x=0 with fences";
        expect_allowed = 1'b0;
        void'(check.write("st x", 0, 2, 0, 1, 10));
        void'(check.fence("rel", 0, 1, 0, ScopeCluster, 11, 30));
        void'(check.write("st y", 0, 3, 0, 1, 32));
        void'(check.read("ld y", 1, 3, 0, 1, 20, 50));
        void'(check.fence("acq", 1, 0, 1, ScopeCluster, 21, 52));
        void'(check.read("ld x", 1, 2, 0, 0, 54, 70));
      end
      1: begin
        name = "MP y=1 x=0 with a block-scope release";
        expect_allowed = 1'b1;
        void'(check.write("st x", 0, 2, 0, 1, 10));
        void'(check.fence("rel", 0, 1, 0, ScopeBlock, 11, 12));
        void'(check.write("st y", 0, 3, 0, 1, 14));
        void'(check.read("ld y", 1, 3, 0, 1, 20, 30));
        void'(check.fence("acq", 1, 0, 1, ScopeCluster, 21, 32));
        void'(check.read("ld x", 1, 2, 0, 0, 34, 50));
      end
      2: begin
        name = "MP y=0 x=1";
        expect_allowed = 1'b1;
        void'(check.write("st x", 0, 2, 0, 1, 10));
        void'(check.fence("rel", 0, 1, 0, ScopeCluster, 11, 30));
        void'(check.write("st y", 0, 3, 0, 1, 32));
        void'(check.read("ld y", 1, 3, 0, 0, 20, 31));
        void'(check.fence("acq", 1, 0, 1, ScopeCluster, 21, 33));
        void'(check.read("ld x", 1, 2, 0, 1, 35, 50));
      end
      3: begin
        name = "SB both 0";
        expect_allowed = 1'b0;
        void'(check.write("st x", 0, 2, 0, 1, 10));
        void'(check.fence("rel", 0, 1, 0, ScopeCluster, 11, 30));
        void'(check.read("ld y", 0, 3, 0, 0, 32, 50));
        void'(check.write("st y", 1, 3, 0, 1, 10));
        void'(check.fence("rel", 1, 1, 0, ScopeCluster, 11, 30));
        void'(check.read("ld x", 1, 2, 0, 0, 32, 50));
      end
      4: begin
        name = "SB both 0 without fences";
        expect_allowed = 1'b1;
        void'(check.write("st x", 0, 2, 0, 1, 10));
        void'(check.read("ld y", 0, 3, 0, 0, 12, 50));
        void'(check.write("st y", 1, 3, 0, 1, 10));
        void'(check.read("ld x", 1, 2, 0, 0, 12, 50));
      end
      5: begin
        name = "IRIW disagreeing readers";
        expect_allowed = 1'b0;
        void'(check.write("st x", 0, 2, 0, 1, 10));
        void'(check.write("st y", 1, 3, 0, 1, 10));
        void'(check.read("C ld x", 2, 2, 0, 1, 12, 20));
        void'(check.fence("acq", 2, 0, 1, ScopeCluster, 13, 21));
        void'(check.read("C ld y", 2, 3, 0, 0, 23, 40));
        void'(check.read("D ld y", 3, 3, 0, 1, 12, 20));
        void'(check.fence("acq", 3, 0, 1, ScopeCluster, 13, 21));
        void'(check.read("D ld x", 3, 2, 0, 0, 23, 40));
      end
      6: begin
        name = "IRIW readers agree";
        expect_allowed = 1'b1;
        void'(check.write("st x", 0, 2, 0, 1, 10));
        void'(check.write("st y", 1, 3, 0, 1, 10));
        void'(check.read("C ld x", 2, 2, 0, 1, 12, 20));
        void'(check.fence("acq", 2, 0, 1, ScopeCluster, 13, 21));
        void'(check.read("C ld y", 2, 3, 0, 0, 23, 40));
        void'(check.read("D ld y", 3, 3, 0, 0, 12, 20));
        void'(check.fence("acq", 3, 0, 1, ScopeCluster, 13, 21));
        void'(check.read("D ld x", 3, 2, 0, 1, 23, 40));
      end
      7: begin
        name = "cbar stale data";
        expect_allowed = 1'b0;
        flip = check.flip("flip", 15);
        void'(check.write("st x", 0, 2, 0, 1, 10, 1'b1));
        void'(check.fence("arrive", 0, 1, 0, ScopeCluster, 11, 60, flip, -1));
        void'(check.fence("arrive", 1, 1, 0, ScopeCluster, 15, 20, flip, -1));
        void'(check.fence("wait", 1, 0, 1, ScopeCluster, 22, 30, -1, flip));
        void'(check.read("ld x", 1, 2, 0, 0, 32, 40));
      end
      8: begin
        name = "txbar stale data";
        expect_allowed = 1'b0;
        flip = check.flip("flip", 15);
        void'(check.write("st x", 0, 2, 0, 1, 10, 1'b0, flip));
        void'(check.fence("wait", 1, 0, 0, ScopeCluster, 16, 30, -1, flip));
        void'(check.read("ld x", 1, 2, 0, 0, 32, 40));
      end
      default: begin
        name = "same-SM load then store reads the stored value";
        expect_allowed = 1'b0;
        void'(check.read("ld x", 0, 2, 0, 1, 10, 40));
        void'(check.write("st x", 0, 2, 0, 1, 11));
      end
    endcase
    if (check.allowed() != expect_allowed) begin
      tb_error($sformatf("checker: %s %s, expected %s%s", name,
                         expect_allowed ? "flagged" : "accepted",
                         expect_allowed ? "allowed" : "forbidden", check.listing()));
    end else begin
      tb_note($sformatf("checker: %s %s%s", name, expect_allowed ? "allowed" : "flagged:",
                        expect_allowed ? "" : {" ", check.reason}));
    end
  end
endtask

// Directed fence tests

// Keep a target's banks busy with its own local writes; at a remote share of 0 the remote
// requests then wait until the flood stops
int unsigned flood_first;

task automatic flood_start(int unsigned sm, int unsigned count);
  lmem_gap_min[sm] = 0;
  lmem_gap_max[sm] = 0;
  lmem_rsp_ready_pct[sm] = 100;
  for (int i = 0; i < int'(count); i++) begin
    void'(order_lpush(sm, bank_sweep_local(Sms * RegionBytes / 4 + 32 * $urandom_range(
                      RegionBytes / 128 - 1), 1'b1)));
  end
endtask

// Drop the flood requests not yet taken
function automatic void flood_stop(int unsigned sm);
  order_lpushed[sm] -= lmem_q[sm].size();
  lmem_q[sm].delete();
endfunction

function automatic lmem_req_t local_word(int unsigned word, bit write, logic [31:0] value = '0);
  lmem_req_t req = '0;
  req.write = write;
  req.active = 1;
  req.word[0] = WordOffsetW'(word);
  req.byte_en[0] = 4'hf;
  req.data[0] = value;
  return req;
endfunction

// Three distinct members of the first cluster where it has them
function automatic int unsigned pick_member(int unsigned members[$], int unsigned index);
  return members[index%members.size()];
endfunction

function automatic int unsigned order_rank_of(int unsigned sm);
  return node[sm].rank;
endfunction

// Delayed store, block release, cluster release, flag
task automatic test_fence_epoch();
  int unsigned members[$];
  int unsigned rounds = 16;
  launch_one(largest_cluster(), 1, 8'h20);
  members = litmus_clusters[0];
  order_start();
  for (int round = 0; round < int'(rounds); round++) begin
    imd_order_check check = new();
    int unsigned writer = pick_member(members, round);
    int unsigned target = pick_member(members, round + 1);
    int unsigned flag_sm = pick_member(members, round + 2);
    int unsigned x = litmus_offset();
    int unsigned flag = litmus_offset();
    logic [31:0] value = 32'h5a00_0000 | (round << 8);
    int store_index, block_index, cluster_index, flag_index, read_index;
    apb_write(RegRemoteShare, 0);
    check.set_initial(target, x / 4, mem[target][x/4]);
    check.set_initial(flag_sm, flag / 4, mem[flag_sm][flag/4]);
    ref_share_word(target, x / 4);
    flood_start(target, 400);
    repeat (30) @(posedge clk);
    store_index = order_push(writer, word_access(OpStore, 1, order_rank_of(target), x, value));
    block_index = order_push(writer, fence_instr(OpFenceRel, 1, ScopeBlock));
    cluster_index = order_push(writer, fence_instr(OpFenceRel, 1, ScopeCluster));
    flag_index = order_push(writer, word_access(OpStore, 1, order_rank_of(flag_sm), flag, value | 1));
    order_wait(writer, cluster_index, 5000, "cluster release");

    // Read the data at its home as soon as the release is seen, while the flood still runs
    flood_stop(target);
    read_index = order_lpush(target, local_word(x / 4, 1'b0));
    order_lwait(target, read_index, 5000, "local read of the data");
    order_wait(writer, flag_index, 2000, "flag store");
    void'(check.write("st x", writer, target, x / 4, value, rec_accept(writer, store_index)));
    void'(check.fence("fence.rel.block", writer, 1, 0, ScopeBlock, rec_accept(writer, block_index),
                      rec_complete(writer, block_index)));
    void'(check.fence("fence.rel.cluster", writer, 1, 0, ScopeCluster,
                      rec_accept(writer, cluster_index), rec_complete(writer, cluster_index)));
    void'(check.write("st flag", writer, flag_sm, flag / 4, value | 1,
                      rec_accept(writer, flag_index)));
    void'(check.read("local ld x", target, target, x / 4, order_lrec[target][read_index].rsp.data[0],
                     order_lrec[target][read_index].accept,
                     order_lrec[target][read_index].complete, 1'b1));
    if (!check.allowed()) begin
      tb_error($sformatf("round %0d: %s%s", round, check.reason, check.listing()));
    end
    apb_write(RegRemoteShare, 4);
    wait_idle(5000, 20);
    order_sync();
  end
  tb_note($sformatf("%0d rounds of delayed store, block release, cluster release, flag", rounds));
  order_active = 1'b0;
  check_all_memory();
endtask

// Data written on the local port under bank conflicts, cbar.arrive.release, peer load
task automatic test_fence_local_cbar();
  int unsigned members[$];
  launch_groups(litmus_size(), 1);
  members = litmus_clusters[0];
  order_start();
  for (int round = 0; round < 16; round++) begin
    imd_order_check check = new();
    int unsigned writer = members[round%members.size()];
    int unsigned reader = members[(round+1)%members.size()];
    int unsigned cluster = cluster_of(writer);
    bit phase = cbar_phase[cluster];
    int unsigned x = litmus_offset();
    logic [31:0] value = 32'h6b00_0000 | (round << 8);
    int data_index;
    int arrive_index[Sms];
    int wait_index[Sms];
    int load_index;
    int flip;
    longint earliest = 0;
    check.set_initial(writer, x / 4, mem[writer][x/4]);
    ref_share_word(writer, x / 4);

    // Conflicting local warps: 32 rows of one bank each, then the data word
    for (int i = 0; i < 6; i++) begin
      lmem_req_t req = bank_sweep_local(0, 1'b1);
      int unsigned bank_word = Sms * RegionBytes / 4 + $urandom_range(Cfg.banks - 1);
      for (int l = 0; l < Lanes; l++) req.word[l] = WordOffsetW'(bank_word + Cfg.banks * l);
      req.write = $urandom_range(1);
      void'(order_lpush(writer, req));
    end
    data_index = order_lpush(writer, local_word(x / 4, 1'b1, value));
    while (data_index >= order_lrec[writer].size()) @(posedge clk);

    // Every member arrives; the reader loads after its wait
    foreach (members[m]) begin
      arrive_index[members[m]] = order_push(members[m], fence_instr(OpCbarArrive, 1));
      wait_index[members[m]] = order_push(members[m], fence_instr(OpCbarWait, 1, ScopeCluster,
                                                                  phase));
    end
    load_index = order_push(reader, word_access(OpLoad, 1, order_rank_of(writer), x));
    foreach (members[m]) order_wait(members[m], wait_index[members[m]], 5000, "cbar.wait");
    order_wait(reader, load_index, 5000, "peer load");
    foreach (members[m]) begin
      if (rec_accept(members[m], arrive_index[members[m]]) > earliest)
        earliest = rec_accept(members[m], arrive_index[members[m]]);
    end
    flip = check.flip("cbar flip", earliest);
    void'(check.write("local st x", writer, writer, x / 4, value,
                      order_lrec[writer][data_index].accept, 1'b1));
    foreach (members[m]) begin
      int unsigned sm = members[m];
      void'(check.fence("cbar.arrive.release", sm, 1, 0, ScopeCluster,
                        rec_accept(sm, arrive_index[sm]), rec_complete(sm, arrive_index[sm]), flip));
      void'(check.fence("cbar.wait.acquire", sm, 0, 1, ScopeCluster, rec_accept(sm, wait_index[sm]),
                        rec_complete(sm, wait_index[sm]), -1, flip));
    end
    void'(check.read("peer ld x", reader, writer, x / 4, rec_value(reader, load_index),
                     rec_accept(reader, load_index), rec_complete(reader, load_index)));
    if (!check.allowed()) tb_error($sformatf("round %0d: %s%s", round, check.reason,
                                             check.listing()));
    wait_idle(5000, 10);
    order_sync();
  end
  order_active = 1'b0;
  check_all_memory();
endtask

// Bulk copy, release, flag, acquire, load
task automatic test_fence_bulk();
  int unsigned members[$];
  launch_one(largest_cluster(), 1, 8'h20);
  members = litmus_clusters[0];
  order_start();
  for (int round = 0; round < 8; round++) begin
    imd_order_check check = new();
    int unsigned source_sm = pick_member(members, round);
    int unsigned target = pick_member(members, round + 1);
    int unsigned observer = pick_member(members, round + 2);
    int unsigned source = Sms * RegionBytes + 128 * (round % 8);
    int unsigned destination = 128 * (litmus_slot / 4 + 1);
    int unsigned flag = litmus_offset();
    logic [31:0] values[32];
    lmem_req_t fill = bank_sweep_local(source / 4, 1'b1);
    instr_t copy = fence_instr(OpBulk, 1);
    int copy_index, release_index, flag_index, read_index, poll_index, acquire_index, load_index;
    litmus_slot += 8;
    destination = litmus_offset() & ~32'h7f;
    litmus_slot += 4;
    foreach (values[i]) begin
      values[i] = 32'h7c00_0000 | (round << 8) | i;
      fill.data[i] = values[i];
    end
    void'(order_lpush(source_sm, fill));
    copy.addr = AddrW'(destination);
    copy.rank_mask = MaxSms'(1) << order_rank_of(target);
    copy.source_offset = OffsetW'(source);
    copy.bytes = 128;
    check.set_initial(observer, flag / 4, mem[observer][flag/4]);
    for (int i = 0; i < 32; i++) check.set_initial(target, destination / 4 + i,
                                                   mem[target][destination/4+i]);
    ref_share_word(observer, flag / 4);
    apb_write(RegRemoteShare, 0);
    flood_start(target, 400);
    repeat (30) @(posedge clk);
    copy_index = order_push(source_sm, copy, 1'b1);
    release_index = order_push(source_sm, fence_instr(OpFenceRel, 2, ScopeCluster));
    flag_index = order_push(source_sm, word_access(OpStore, 2, order_rank_of(observer), flag, 1));
    order_wait(source_sm, release_index, 5000, "release after the copy");

    // The copy is complete at its destination once the release is seen
    flood_stop(target);
    for (int i = 0; i < 32; i++) mem[target][destination/4+i] = values[i];
    read_index = order_lpush(target, bank_sweep_local(destination / 4, 1'b0));
    order_lwait(target, read_index, 5000, "local read of the copy");
    apb_write(RegRemoteShare, 4);
    order_wait(source_sm, copy_index, 5000, "bulk copy");
    if (order_rec[source_sm][copy_index].status != StOk) begin
      tb_error($sformatf("round %0d: bulk copy status %s", round,
                         order_rec[source_sm][copy_index].status.name()));
    end

    // The flag holder acquires and loads the copy
    poll_index = order_push(observer, word_access(OpLoad, 3, order_rank_of(observer), flag));
    acquire_index = order_push(observer, fence_instr(OpFenceAcq, 3, ScopeCluster));
    load_index = order_push(observer, word_access(OpLoad, 3, order_rank_of(target), destination));
    order_wait(observer, load_index, 5000, "load of the copy");
    for (int i = 0; i < 32; i++) begin
      void'(check.bulk_write($sformatf("copy word %0d", i), source_sm, target, destination / 4 + i,
                             values[i], rec_accept(source_sm, copy_index),
                             rec_complete(source_sm, copy_index)));
      void'(check.read($sformatf("local ld copy word %0d", i), target, target,
                       destination / 4 + i, order_lrec[target][read_index].rsp.data[i],
                       order_lrec[target][read_index].accept,
                       order_lrec[target][read_index].complete, 1'b1));
    end
    void'(check.fence("fence.rel.cluster", source_sm, 1, 0, ScopeCluster,
                      rec_accept(source_sm, release_index), rec_complete(source_sm, release_index)));
    void'(check.write("st flag", source_sm, observer, flag / 4, 1, rec_accept(source_sm,
                                                                              flag_index)));
    void'(check.read("ld flag", observer, observer, flag / 4, rec_value(observer, poll_index),
                     rec_accept(observer, poll_index), rec_complete(observer, poll_index)));
    void'(check.fence("fence.acq.cluster", observer, 0, 1, ScopeCluster,
                      rec_accept(observer, acquire_index), rec_complete(observer, acquire_index)));
    void'(check.read("ld copy word 0", observer, target, destination / 4,
                     rec_value(observer, load_index), rec_accept(observer, load_index),
                     rec_complete(observer, load_index)));
    if (!check.allowed()) tb_error($sformatf("round %0d: %s%s", round, check.reason,
                                             check.listing()));
    wait_idle(5000, 20);
    order_sync();
  end
  order_active = 1'b0;
  check_all_memory();
endtask

// Stores from one SM, a release, then another SM loads every word; returns the release's record
task automatic release_round(int unsigned members[$], int unsigned writer, int unsigned observer,
                             scope_e scope, int unsigned stores, string where);
  imd_order_check check = new();
  int store_index[$];
  int unsigned store_rank[$];
  int unsigned store_offset[$];
  int load_index[$];
  int release_index;
  int unsigned warp = 1 + $urandom_range(3);
  for (int i = 0; i < int'(stores); i++) begin
    int unsigned rank = $urandom_range(members.size() - 1);
    int unsigned offset = litmus_offset();
    int unsigned phys = members[rank];
    check.set_initial(phys, offset / 4, mem[phys][offset/4]);
    ref_share_word(phys, offset / 4);
    store_rank.push_back(rank);
    store_offset.push_back(offset);
    store_index.push_back(order_push(writer, word_access(OpStore, warp + 4 * $urandom_range(1), rank,
                                                         offset, 32'h3100_0000 + offset)));
  end
  release_index = order_push(writer, fence_instr(OpFenceRel, warp, scope));
  order_wait(writer, release_index, 10000, $sformatf("%s release", where));
  foreach (store_rank[i]) begin
    load_index.push_back(order_push(observer, word_access(OpLoad, 5 + i % 8, store_rank[i],
                                                          store_offset[i])));
  end
  foreach (load_index[i]) order_wait(observer, load_index[i], 10000, "observer load");
  foreach (store_rank[i]) begin
    int unsigned phys = members[store_rank[i]];
    void'(check.write("st", writer, phys, store_offset[i] / 4, 32'h3100_0000 + store_offset[i],
                      rec_accept(writer, store_index[i])));
    void'(check.read("observer ld", observer, phys, store_offset[i] / 4,
                     rec_value(observer, load_index[i]), rec_accept(observer, load_index[i]),
                     rec_complete(observer, load_index[i])));
  end
  void'(check.fence($sformatf("fence.rel %s", scope.name()), writer, 1, 0, scope,
                    rec_accept(writer, release_index), rec_complete(writer, release_index)));
  if (!check.allowed()) tb_error($sformatf("%s: %s%s", where, check.reason, check.listing()));
endtask

// Device scope with the L1 model, and block and cluster scope that never touch it
task automatic test_fence_device();
  int unsigned members[$];
  int unsigned drains = 0;
  int unsigned invalidates = 0;
  launch_one(largest_cluster(), 1, 8'h20);
  members = litmus_clusters[0];
  order_start();
  for (int round = 0; round < 40; round++) begin
    int unsigned writer = members[$urandom_range(members.size() - 1)];
    int unsigned observer = members[$urandom_range(members.size() - 1)];
    scope_e scope = scope_e'($urandom_range(2));
    l1_delay_max = $urandom_range(30);
    release_round(members, writer, observer, scope, $urandom_range(6), $sformatf("round %0d", round));
    begin
      int index = order_push(observer, fence_instr(OpFenceAcq, 20, scope_e'($urandom_range(2))));
      order_wait(observer, index, 10000, "acquire");
    end

    // Fences pending together, some sharing one handshake
    if (round % 5 == 4) begin
      int index[$];
      for (int w = 0; w < 4; w++) begin
        index.push_back(order_push(writer, fence_instr($urandom_range(1) ? OpFenceRel : OpFenceAcq,
                                                       24 + w, ScopeDevice)));
      end
      foreach (index[i]) order_wait(writer, index[i], 10000, "device fence");
    end
    wait_idle(5000, 5);
    order_sync();
  end
  foreach (members[m]) begin
    drains += l1_drains[members[m]].size();
    invalidates += l1_invalidates[members[m]].size();
  end
  tb_note($sformatf("%0d drain and %0d invalidate handshakes", drains, invalidates));
  if (drains == 0 || invalidates == 0) tb_error("no L1 handshake seen for the device-scope fences");
  order_active = 1'b0;
  check_all_memory();
endtask

// Fences under response backpressure
task automatic test_fence_backpressure();
  int unsigned members[$];
  launch_one(largest_cluster(), 1, 8'h20);
  members = litmus_clusters[0];
  for (int sm = 0; sm < Sms; sm++) begin
    wrsp_ready_pct[sm] = $urandom_range(30, 10);
    lmem_rsp_ready_pct[sm] = $urandom_range(30, 10);
    issue_gap_max[sm] = $urandom_range(3);
  end
  order_start();
  for (int round = 0; round < 40; round++) begin
    int unsigned writer = members[$urandom_range(members.size() - 1)];
    int unsigned observer = members[$urandom_range(members.size() - 1)];
    litmus_noise(writer);
    release_round(members, writer, observer, scope_e'($urandom_range(2)), $urandom_range(8, 1),
                  $sformatf("round %0d", round));
  end
  wait_idle(20000);
  order_active = 1'b0;
  check_all_memory();
endtask

// A failed posted store is reported by the next release, and only by it
task automatic test_fence_posted_error();
  int unsigned members[$];
  int unsigned writer;
  int unsigned absent;
  instr_t store;
  int index;
  launch_one(2, 1, 8'h21);
  members = litmus_clusters[0];
  writer = members[0];
  order_start();

  // Issue check: a lane past the cluster size, then a second failure that is not the first
  store = word_access(OpStore, 1, members.size(), litmus_offset(), 1);
  if (members.size() < 16) void'(order_push(writer, store));
  store = word_access(OpStore, 1, 0, MemBytes + 64, 2);
  if (MemBytes < (1 << OffsetW)) void'(order_push(writer, store));
  index = order_push(writer, fence_instr(OpFenceRel, 1, ScopeCluster));
  order_wait(writer, index, 5000, "release after failed stores");
  index = order_push(writer, fence_instr(OpFenceRel, 1, ScopeBlock));
  order_wait(writer, index, 5000, "second release");

  // Target refusal: a rank mapped to an SM that is not live
  absent = Sms;
  for (int sm = 0; sm < Sms; sm++) if (!node[sm].live && absent == Sms) absent = sm;
  if (absent == Sms) begin
    tb_note("no free SM for the target refusal in this build");
  end else begin
    int unsigned alone = members[members.size() - 1];
    tb_note($sformatf("SM %0d in a cluster whose rank 1 maps to SM %0d of another cluster",
                      absent, alone));
    write_block_cfg(absent, block_cfg_value(1'b1, 1, 2, 0, 8'h70));
    write_rank_map(absent, 0, {24'h0, 4'(alone), 4'(absent)});
    write_rank_map(absent, 1, 0);
    do_launch(8'h70);
    void'(order_push(absent, word_access(OpStore, 1, 1, litmus_offset(), 3)));
    index = order_push(absent, fence_instr(OpFenceRel, 1, ScopeCluster));
    order_wait(absent, index, 5000, "release after a refused store");
    void'(order_push(absent, word_access(OpStore, 1, 0, litmus_offset(), 4)));
    index = order_push(absent, fence_instr(OpFenceRel, 1, ScopeDevice));
    order_wait(absent, index, 5000, "release after a good store");
  end
  wait_idle(5000);
  check_error_log("after failed posted stores");
  order_active = 1'b0;
endtask

// Fences with nothing outstanding complete on their own
task automatic test_fence_idle();
  int unsigned members[$];
  launch_one(largest_cluster(), 1, 8'h20);
  members = litmus_clusters[0];
  order_start();
  foreach (members[m]) begin
    for (int k = 0; k < 6; k++) begin
      int index = order_push(members[m], fence_instr(k < 3 ? OpFenceRel : OpFenceAcq, k,
                                                     scope_e'(k % 3)));
      order_wait(members[m], index, 200, $sformatf("idle %s", k < 3 ? "release" : "acquire"));
    end
  end
  order_active = 1'b0;
endtask

// Reset while a release waits, then a fence in the first cycle the port takes one
task automatic test_fence_reset();
  int unsigned members[$];
  int unsigned writer;
  int unsigned target;
  int index[$];
  longint first_accept;
  launch_one(largest_cluster(), 1, 8'h20);
  members = litmus_clusters[0];
  writer = members[0];
  target = members[members.size()-1];
  order_start();
  apb_write(RegRemoteShare, 0);
  flood_start(target, 300);
  repeat (20) @(posedge clk);
  for (int i = 0; i < 4; i++) begin
    void'(order_push(writer, word_access(OpStore, 1, order_rank_of(target), litmus_offset(), i)));
  end
  void'(order_push(writer, fence_instr(OpFenceRel, 1, ScopeCluster)));
  repeat ($urandom_range(60, 20)) @(posedge clk);
  tb_note("reset while the release waits");
  reset_dut($urandom_range(4, 1));
  order_after_reset();

  // Launch during the sweep and hold a fence valid for the first ready cycle
  launch_one(largest_cluster(), 1, 8'h20);
  members = litmus_clusters[0];
  index.push_back(order_push(members[0], fence_instr(OpFenceRel, 2, ScopeCluster)));
  index.push_back(order_push(members[0], fence_instr(OpFenceAcq, 3, ScopeCluster)));
  first_accept = 0;
  while (cycle < reset_release_cycle + Rows + SweepSlack && first_accept == 0) begin
    @(posedge clk);
    if (issue_valid[members[0]] && issue_ready[members[0]]) first_accept = cycle;
  end
  if (first_accept == 0) tb_error("fence not taken within the sweep after reset");
  else tb_note($sformatf("fence taken %0d cycles after reset", first_accept - reset_release_cycle));
  foreach (index[i]) order_wait(members[0], index[i], 2000, "fence after reset");
  wait_sweep();
  release_round(members, members[0], members[members.size()-1], ScopeCluster, 4, "after reset");
  wait_idle(5000);
  order_active = 1'b0;
  check_all_memory();
endtask

// Cluster barrier tests

// Launch one cluster of the given size on shuffled SMs, after a reset when a block is live
task automatic fresh_cluster(int unsigned size, int unsigned warps, logic [7:0] id);
  for (int sm = 0; sm < Sms; sm++) begin
    if (node[sm].live) begin
      reset_dut(2);
      order_after_reset();
      wait_sweep();
      break;
    end
  end
  launch_one(size, warps, id);
endtask

// Arrive with every warp of every member; the last arrivals are presented in one cycle
task automatic cbar_phase_run(int unsigned members[$], int unsigned warps, bit measure,
                              output longint latency);
  int unsigned cluster = cluster_of(members[0]);
  bit phase = cbar_phase[cluster];
  int wait_index[Sms][$];
  int last_arrive[Sms];
  longint last_accept = 0;
  longint first_accept = Never;
  longint released_at = 0;
  latency = 0;

  // Every warp but warp 0 arrives and parks
  foreach (members[m]) begin
    for (int w = 1; w < int'(warps); w++) begin
      int arrive = order_push(members[m], fence_instr(OpCbarArrive, w));
      wait_index[members[m]].push_back(order_push(members[m], fence_instr(OpCbarWait, w,
                                                                          ScopeCluster, phase)));
    end
  end
  foreach (members[m]) begin
    foreach (wait_index[members[m]][i]) begin
      int index = wait_index[members[m]][i];
      while (index >= order_rec[members[m]].size()) @(posedge clk);
    end
  end
  repeat (10) @(posedge clk);

  // Warp 0 of every member in the same cycle
  @(negedge clk);
  foreach (members[m]) begin
    last_arrive[members[m]] = order_push(members[m], fence_instr(OpCbarArrive, 0));
    wait_index[members[m]].push_back(order_push(members[m], fence_instr(OpCbarWait, 0,
                                                                        ScopeCluster, phase)));
  end
  foreach (members[m]) begin
    foreach (wait_index[members[m]][i]) begin
      order_wait(members[m], wait_index[members[m]][i], 5000, "cbar.wait");
    end
  end
  foreach (members[m]) begin
    int unsigned sm = members[m];
    longint accept = rec_accept(sm, last_arrive[sm]);
    longint done = 0;
    if (accept > last_accept) last_accept = accept;
    if (accept < first_accept) first_accept = accept;
    foreach (wait_index[sm][i]) begin
      if (warps == 1 || i + 1 < wait_index[sm].size()) begin
        if (rec_complete(sm, wait_index[sm][i]) > done) done = rec_complete(sm, wait_index[sm][i]);
      end
    end
    if (done > released_at) released_at = done;
  end
  if (measure && first_accept != last_accept) begin
    tb_note($sformatf("last arrivals taken over cycles %0d to %0d", first_accept, last_accept));
  end
  latency = released_at - last_accept;
endtask

// Arrive-to-release latency at every cluster size, with one and sixteen warps per block
task automatic test_cbar_latency();
  int unsigned sizes[$];
  int unsigned warp_counts[2] = '{1, 16};
  for (int size = 2; size <= int'(Sms); size *= 2) sizes.push_back(size);
  for (int sm = 0; sm < Sms; sm++) begin
    issue_gap_max[sm] = 0;
    wrsp_ready_pct[sm] = 100;
  end
  order_start();
  foreach (sizes[i]) begin
    foreach (warp_counts[k]) begin
      longint latency;
      longint worst = 0;
      fresh_cluster(sizes[i], warp_counts[k], 8'(32 + 2 * i + k));
      for (int phase = 0; phase < 4; phase++) begin
        cbar_phase_run(litmus_clusters[0], warp_counts[k], 1'b1, latency);
        if (latency > worst) worst = latency;
        wait_idle(2000, 10);
        order_sync();
      end
      $display("MEASURE cbar_release_%0dsm_%0dw %s: %0d cycles from the last arrive to the release beat (target 20 at 16 SMs)",
               sizes[i], warp_counts[k], config_name, worst);
      if (sizes[i] == 16 && worst > 20) begin
        tb_error($sformatf("cbar release after %0d cycles with %0d warps per block, target 20",
                           worst, warp_counts[k]));
      end
    end
  end
  order_active = 1'b0;
endtask

// One phase of a whole cluster, every warp at its own time
task automatic cbar_random_phase(int unsigned members[$], int unsigned warps, int unsigned spread);
  int unsigned cluster = cluster_of(members[0]);
  bit phase = cbar_phase[cluster];
  int last[Sms][$];
  int unsigned order[$];
  for (int t = 0; t < int'(members.size() * warps); t++) order.push_back(t);
  order.shuffle();
  foreach (order[i]) begin
    int unsigned sm = members[order[i] / warps];
    int unsigned warp = order[i] % warps;
    if ($urandom_range(3) == 0) repeat ($urandom_range(spread)) @(posedge clk);
    void'(order_push(sm, fence_instr(OpCbarArrive, warp)));
    last[sm].push_back(order_push(sm, fence_instr(OpCbarWait, warp, ScopeCluster, phase)));
  end
  foreach (members[m]) begin
    foreach (last[members[m]][i]) order_wait(members[m], last[members[m]][i], 8000, "cbar.wait");
  end
endtask

// Clusters of different sizes using the barrier at once
task automatic test_cbar_clusters();
  int unsigned order[$];
  int unsigned left = Sms;
  int unsigned first = 0;
  int unsigned clusters[$][$];
  int unsigned warps[$];
  for (int sm = 0; sm < Sms; sm++) order.push_back(sm);
  order.shuffle();
  while (left > 0) begin
    int unsigned size = 1;
    int unsigned members[$];
    while (size * 2 <= left / 2) size *= 2;
    for (int r = 0; r < int'(size); r++) members.push_back(order[first+r]);
    warps.push_back($urandom_range(4, 1));
    launch_cluster(8'(48 + clusters.size()), members, warps[$]);
    clusters.push_back(members);
    first += size;
    left -= size;
  end
  foreach (clusters[c]) tb_note($sformatf("cluster %0d: %p, %0d warps", 48 + c, clusters[c],
                                          warps[c]));
  for (int sm = 0; sm < Sms; sm++) wrsp_ready_pct[sm] = $urandom_range(100, 40);
  order_start();
  for (int round = 0; round < 6; round++) begin
    foreach (clusters[c]) begin
      automatic int unsigned members[$] = clusters[c];
      automatic int unsigned count = warps[c];
      fork
        cbar_random_phase(members, count, 30);
      join_none
    end
    wait fork;
    tb_note($sformatf("round %0d: every cluster passed its barrier", round));
  end
  order_active = 1'b0;
endtask

// An arrive whose block has remote writes still waiting at a busy target
task automatic test_cbar_pending();
  int unsigned members[$];
  launch_groups(litmus_size(), 1);
  members = litmus_clusters[0];
  order_start();
  for (int round = 0; round < 8; round++) begin
    imd_order_check check = new();
    int unsigned writer = members[round%members.size()];
    int unsigned target = members[(round+1)%members.size()];
    int unsigned cluster = cluster_of(writer);
    bit phase = cbar_phase[cluster];
    int unsigned x[4];
    int store_index[4];
    int arrive_index[Sms];
    int wait_index[Sms];
    int read_index;
    int flip;
    longint earliest = 0;
    longint released = Never;
    apb_write(RegRemoteShare, 0);
    flood_start(target, 400);
    repeat (30) @(posedge clk);
    foreach (x[i]) begin
      x[i] = litmus_offset();
      check.set_initial(target, x[i] / 4, mem[target][x[i]/4]);
      ref_share_word(target, x[i] / 4);
      store_index[i] = order_push(writer, word_access(OpStore, 1, order_rank_of(target), x[i],
                                                      32'h4400_0000 | (round << 8) | i));
    end
    foreach (members[m]) begin
      arrive_index[members[m]] = order_push(members[m], fence_instr(OpCbarArrive, 1));
      wait_index[members[m]] = order_push(members[m], fence_instr(OpCbarWait, 1, ScopeCluster,
                                                                  phase));
    end

    // Read the data at its home as soon as any member is released
    while (released == Never) begin
      @(posedge clk);
      foreach (members[m]) begin
        if (rec_complete(members[m], wait_index[members[m]]) != Never) released = cycle;
      end
      if (cycle > watchdog_cycles) break;
    end
    flood_stop(target);
    read_index = order_lpush(target, local_word(x[0] / 4, 1'b0));
    order_lwait(target, read_index, 5000, "local read after the barrier");
    foreach (members[m]) order_wait(members[m], wait_index[members[m]], 5000, "cbar.wait");
    foreach (members[m]) begin
      if (rec_accept(members[m], arrive_index[members[m]]) > earliest)
        earliest = rec_accept(members[m], arrive_index[members[m]]);
    end
    flip = check.flip("cbar flip", earliest);
    foreach (x[i]) begin
      void'(check.write($sformatf("st x%0d", i), writer, target, x[i] / 4,
                        32'h4400_0000 | (round << 8) | i, rec_accept(writer, store_index[i])));
    end
    foreach (members[m]) begin
      int unsigned sm = members[m];
      void'(check.fence("cbar.arrive.release", sm, 1, 0, ScopeCluster,
                        rec_accept(sm, arrive_index[sm]), rec_complete(sm, arrive_index[sm]), flip));
      void'(check.fence("cbar.wait.acquire", sm, 0, 1, ScopeCluster, rec_accept(sm, wait_index[sm]),
                        rec_complete(sm, wait_index[sm]), -1, flip));
    end
    void'(check.read("local ld x0", target, target, x[0] / 4,
                     order_lrec[target][read_index].rsp.data[0],
                     order_lrec[target][read_index].accept,
                     order_lrec[target][read_index].complete, 1'b1));
    if (!check.allowed()) tb_error($sformatf("round %0d: %s%s", round, check.reason,
                                             check.listing()));
    apb_write(RegRemoteShare, 4);
    wait_idle(5000, 10);
    order_sync();
  end
  order_active = 1'b0;
  check_all_memory();
endtask

// Phases back to back, with waits on a phase that has already passed
task automatic test_cbar_phases();
  int unsigned members[$];
  int unsigned warps = 3;
  launch_groups(litmus_size(), warps);
  members = litmus_clusters[0];
  for (int sm = 0; sm < Sms; sm++) wrsp_ready_pct[sm] = $urandom_range(100, 50);
  order_start();
  for (int round = 0; round < 12; round++) begin
    int unsigned cluster = cluster_of(members[0]);
    bit passed = cbar_phase[cluster];
    cbar_random_phase(members, warps, round < 6 ? 0 : 20);

    // A wait on the phase just passed returns at once
    foreach (members[m]) begin
      int index = order_push(members[m], fence_instr(OpCbarWait, 0, ScopeCluster, passed));
      order_wait(members[m], index, 200, "wait on a passed phase");
    end
  end
  tb_note("12 phases passed");
  order_active = 1'b0;
endtask

// Every warp parked on one flip is released by one beat with its mask
task automatic test_cbar_mask();
  int unsigned members[$];
  int unsigned warps = 64;
  launch_groups(litmus_size(), warps);
  members = litmus_clusters[0];
  for (int sm = 0; sm < Sms; sm++) wrsp_ready_pct[sm] = $urandom_range(100, 30);
  order_start();
  for (int round = 0; round < 4; round++) begin
    int unsigned cluster = cluster_of(members[0]);
    bit phase = cbar_phase[cluster];
    int wait_index[Sms][$];
    int beats;
    foreach (members[m]) begin
      int unsigned sm = members[m];
      int unsigned order[$];
      for (int w = 0; w < int'(warps); w++) order.push_back(w);
      order.shuffle();
      foreach (order[i]) begin
        void'(order_push(sm, fence_instr(OpCbarArrive, order[i])));
        if (i + 1 < order.size())
          wait_index[sm].push_back(order_push(sm, fence_instr(OpCbarWait, order[i], ScopeCluster,
                                                              phase)));
      end
    end
    foreach (members[m]) begin
      int unsigned sm = members[m];
      logic [Warps-1:0] masks[$];
      foreach (wait_index[sm][i]) order_wait(sm, wait_index[sm][i], 8000, "cbar.wait");
      foreach (wait_index[sm][i]) begin
        logic [Warps-1:0] mask = order_rec[sm][wait_index[sm][i]].warp_mask;
        bit known = 1'b0;
        foreach (masks[j]) if (masks[j] == mask) known = 1'b1;
        if (!known) masks.push_back(mask);
      end
      if (masks.size() != 1) begin
        tb_error($sformatf("SM %0d round %0d: %0d parked warps released by %0d beats (%p)", sm,
                           round, wait_index[sm].size(), masks.size(), masks));
      end
    end
    wait_idle(5000, 10);
    order_sync();
  end
  order_active = 1'b0;
endtask

// Block exit tests

// Four-phase exit of one block; the model leaves the live state with the acknowledge
task automatic exit_block(int unsigned sm, longint limit, output bit acked);
  longint start;
  @(negedge clk);
  exit_expect[sm] = order_posted[sm];
  exit_drive[sm] = 1'b1;
  exit_raise_cycle[sm] = cycle;
  start = cycle;
  acked = 1'b0;
  while (!exit_ack_seen[sm]) begin
    @(negedge clk);
    if (cycle - start > limit) begin
      tb_error($sformatf("SM %0d: no exit_ack_o within %0d cycles", sm, limit));
      return;
    end
  end
  acked = 1'b1;
  if (exit_status_seen[sm] != exit_expect[sm] &&
      !(order_posted_either[sm] && exit_status_seen[sm] == StUnsupported)) begin
    tb_error($sformatf("SM %0d: exit status %s, expected %s", sm, exit_status_seen[sm].name(),
                       exit_expect[sm].name()));
  end
  exit_drive[sm] = 1'b0;
  start = cycle;
  while (exit_ack_seen[sm]) begin
    @(negedge clk);
    if (cycle - start > 200) begin
      tb_error($sformatf("SM %0d: exit_ack_o still high 200 cycles after the request fell", sm));
      return;
    end
  end
endtask

// Live bit, cluster id and rank as BLOCK_STATE shows them after an exit
task automatic check_exited_state(int unsigned sm, logic [7:0] cluster, int unsigned rank);
  apb_expect(reg_block_state(sm), {12'h0, 4'(rank), cluster, 6'h0, 1'b1, 1'b0},
             $sformatf("BLOCK_STATE(%0d) after exit", sm), 32'h000f_ff03);
endtask

// A peer's CAS in flight while its target exits: done before, or StExited after
task automatic test_exit_cas();
  int unsigned outcomes[string];
  err_serial = 1'b0;
  for (int round = 0; round < 16; round++) begin
    int unsigned members[$];
    int unsigned peer;
    int unsigned target;
    int unsigned offset = 64 * round + 4 * $urandom_range(7);
    logic [31:0] start_value = 32'h1100_0000 | round;
    logic [31:0] swap = 32'h2200_0000 | round;
    instr_t cas;
    int cas_index;
    int read_index;
    int delay = int'($urandom_range(40)) - 15;
    bit acked;
    status_e status;
    logic [31:0] old;
    order_start();
    launch_one(2, 1, 8'(80 + round));
    members = litmus_clusters[0];
    peer = members[0];
    target = members[1];
    cas_index = order_push(peer, word_access(OpStore, 1, 1, offset, start_value));
    wait_idle(2000, 20);
    order_sync();
    cas = word_access(OpAtomic, 2, 1, offset, start_value);
    cas.amo = AmoCas;
    cas.data[1][0] = swap;
    if (delay < 0) begin
      cas_index = order_push(peer, cas, 1'b1);
      repeat (-delay) @(posedge clk);
      exit_block(target, 3000, acked);
    end else begin
      fork
        exit_block(target, 3000, acked);
        begin
          repeat (delay) @(posedge clk);
          cas_index = order_push(peer, cas, 1'b1);
        end
      join
    end
    order_wait(peer, cas_index, 3000, "CAS to the exiting block");
    status = order_rec[peer][cas_index].status;
    old = rec_value(peer, cas_index);
    if (status == StOk && old == start_value) begin
      mem[target][offset/4] = swap;
      outcomes["done before the exit"]++;
    end else if (status == StExited && old == 0) begin
      ref_log(ErrExited, target, peer, (offset / 32) * 32);
      outcomes["StExited after the exit"]++;
    end else begin
      tb_error($sformatf("round %0d: CAS returned %s with %h", round, status.name(), old));
    end

    // The target's memory matches the outcome
    read_index = order_lpush(target, local_word(offset / 4, 1'b0));
    order_lwait(target, read_index, 2000, "local read after exit");
    if (acked) check_exited_state(target, 8'(80 + round), 1);
    if (!exit_ack_seen[peer]) exit_block(peer, 3000, acked);
    order_active = 1'b0;
  end
  foreach (outcomes[name]) tb_note($sformatf("%-26s %0d", name, outcomes[name]));
  check_error_log("after the CAS races");
endtask

// A multicast copy reaches the exiting block whole or fails there whole, with one completion
task automatic test_exit_mcast();
  int unsigned outcomes[string];
  err_serial = 1'b0;
  for (int round = 0; round < 10; round++) begin
    int unsigned members[$];
    int unsigned source_sm;
    int unsigned leaver;
    int unsigned other;
    int unsigned bytes = 1024;
    int unsigned source = Sms * RegionBytes;
    int unsigned destination = 2048;
    instr_t copy = fence_instr(OpBulk, 1);
    lmem_req_t fill;
    logic [31:0] values[256];
    int copy_index;
    int delay = int'($urandom_range(60)) - 20;
    bit acked;
    status_e status;
    int unsigned size = litmus_size();
    order_start();
    launch_one(size, 1, 8'(96 + round));
    members = litmus_clusters[0];
    source_sm = members[0];
    leaver = members[1];
    other = members[size-1];
    for (int p = 0; p < int'(bytes / 128); p++) begin
      fill = bank_sweep_local(source / 4 + 32 * p, 1'b1);
      for (int l = 0; l < Lanes; l++) begin
        values[32*p+l] = 32'h3300_0000 | (round << 12) | (32 * p + l);
        fill.data[l] = values[32*p+l];
      end
      void'(order_lpush(source_sm, fill));
    end
    wait_idle(2000, 10);
    order_sync();
    copy.addr = AddrW'(destination);
    copy.rank_mask = (MaxSms'(1) << 1) | (Cfg.mcast ? (MaxSms'(1) << order_rank_of(other)) : '0);
    copy.source_offset = OffsetW'(source);
    copy.bytes = bytes;
    if (delay < 0) begin
      copy_index = order_push(source_sm, copy, 1'b1);
      repeat (-delay) @(posedge clk);
      exit_block(leaver, 5000, acked);
    end else begin
      fork
        exit_block(leaver, 5000, acked);
        begin
          repeat (delay) @(posedge clk);
          copy_index = order_push(source_sm, copy, 1'b1);
        end
      join
    end
    order_wait(source_sm, copy_index, 5000, "multicast copy");
    status = order_rec[source_sm][copy_index].status;
    if (!(status inside {StOk, StExited})) begin
      tb_error($sformatf("round %0d: copy status %s", round, status.name()));
    end
    outcomes[status == StOk ? "whole copy landed" : "StExited, nothing landed"]++;

    // Every destination that took the copy holds all of it; the exited one holds all or none
    for (int i = 0; i < int'(bytes / 4); i++) begin
      if (other != leaver && copy.rank_mask[order_rank_of(other)]) mem[other][destination/4+i] = values[i];
      if (status == StOk) mem[leaver][destination/4+i] = values[i];
    end
    for (int p = 0; p < int'(bytes / 128); p++) begin
      void'(order_lpush(leaver, bank_sweep_local(destination / 4 + 32 * p, 1'b0)));
      void'(order_lpush(other, bank_sweep_local(destination / 4 + 32 * p, 1'b0)));
    end
    wait_idle(5000, 10);
    order_sync();
    foreach (members[m]) if (node[members[m]].live) exit_block(members[m], 3000, acked);
    order_active = 1'b0;
  end
  foreach (outcomes[name]) tb_note($sformatf("%-26s %0d", name, outcomes[name]));
endtask

// Exit with the block's own writes unacknowledged, and the exit status of a posted error
task automatic test_exit_writes();
  for (int round = 0; round < 8; round++) begin
    imd_order_check check = new();
    int unsigned members[$];
    int unsigned leaver;
    int unsigned target;
    int unsigned x[4];
    int store_index[4];
    int read_index;
    bit acked;
    int unsigned size = litmus_size();
    order_start();
    launch_one(size, 1, 8'(112 + round));
    members = litmus_clusters[0];
    leaver = members[0];
    target = members[size-1];
    apb_write(RegRemoteShare, 0);
    flood_start(target, 400);
    repeat (30) @(posedge clk);
    foreach (x[i]) begin
      x[i] = 256 * round + 32 * i;
      check.set_initial(target, x[i] / 4, mem[target][x[i]/4]);
      store_index[i] = order_push(leaver, word_access(OpStore, 1, order_rank_of(target), x[i],
                                                      32'h5500_0000 | (round << 8) | i));
    end

    // Odd rounds leave a failed store for the exit status, every fourth round reports it first
    if (round % 2 == 1 && size < 16) begin
      void'(order_push(leaver, word_access(OpStore, 2, size, 0, 1)));
      if (round % 4 == 3) begin
        int index = order_push(leaver, fence_instr(OpFenceRel, 3, ScopeBlock));
        order_wait(leaver, index, 2000, "release before the exit");
      end
    end
    while (order_rec[leaver].size() < order_pushed[leaver]) @(posedge clk);
    exit_block(leaver, 5000, acked);
    flood_stop(target);
    read_index = order_lpush(target, local_word(x[3] / 4, 1'b0));
    order_lwait(target, read_index, 3000, "local read after the exit");
    foreach (x[i]) begin
      void'(check.write($sformatf("st x%0d", i), leaver, target, x[i] / 4,
                        32'h5500_0000 | (round << 8) | i, rec_accept(leaver, store_index[i])));
    end
    void'(check.fence("exit", leaver, 1, 0, ScopeCluster, exit_raise_cycle[leaver],
                      acked ? exit_ack_cycle[leaver] : Never));
    void'(check.read("local ld x3", target, target, x[3] / 4,
                     order_lrec[target][read_index].rsp.data[0],
                     order_lrec[target][read_index].accept,
                     order_lrec[target][read_index].complete, 1'b1));
    if (!check.allowed()) tb_error($sformatf("round %0d: %s%s", round, check.reason,
                                             check.listing()));
    apb_write(RegRemoteShare, 4);
    wait_idle(5000, 10);
    foreach (members[m]) if (node[members[m]].live) exit_block(members[m], 3000, acked);
    order_active = 1'b0;
  end
  check_all_memory();
endtask

// Every operation type aimed at an exited rank gets StExited
task automatic test_exit_access();
  int unsigned members[$];
  int unsigned peer;
  int unsigned leaver;
  int unsigned leaver_rank = 1;
  int index;
  bit acked;
  instr_t in;
  launch_groups(litmus_size(), 4, 8'h90);
  members = litmus_clusters[0];
  peer = members[0];
  leaver = members[1];
  order_start();
  exit_block(leaver, 3000, acked);
  check_exited_state(leaver, 8'h90, leaver_rank);

  // Loads and atomics answer per lane
  in = word_access(OpLoad, 1, leaver_rank, 256);
  index = order_push(peer, in);
  in = word_access(OpAtomic, 1, leaver_rank, 260, 5);
  in.amo = AmoAdd;
  index = order_push(peer, in);
  in = word_access(OpAtomic, 1, leaver_rank, 264, 5);
  in.amo = AmoCas;
  index = order_push(peer, in);
  in = word_access(OpLoad, 1, leaver_rank, 0);
  in.active = '1;
  for (int l = 0; l < Lanes; l++) in.lane_addr[l] = cluster_addr(leaver_rank, 512 + 4 * l);
  index = order_push(peer, in);
  order_wait(peer, index, 3000, "load of an exited rank");

  // Posted operations are reported by the next release
  void'(order_push(peer, word_access(OpStore, 1, leaver_rank, 268, 7)));
  index = order_push(peer, fence_instr(OpFenceRel, 1, ScopeCluster));
  order_wait(peer, index, 3000, "release after a store to an exited rank");
  in = fence_instr(OpTxbarExpect, 1);
  in.addr = cluster_addr(leaver_rank, 1024);
  in.bytes = 32;
  void'(order_push(peer, in));
  index = order_push(peer, fence_instr(OpFenceRel, 1, ScopeCluster));
  order_wait(peer, index, 3000, "release after an expect to an exited rank");
  in = fence_instr(OpTxbarArrive, 1);
  in.addr = cluster_addr(leaver_rank, 1024);
  void'(order_push(peer, in));
  index = order_push(peer, fence_instr(OpFenceRel, 1, ScopeCluster));
  order_wait(peer, index, 3000, "release after an arrive to an exited rank");
  in = word_access(OpStore, 1, leaver_rank, 272, 9);
  in.txbar_en = 1'b1;
  in.txbar = 1024;
  void'(order_push(peer, in));
  index = order_push(peer, fence_instr(OpFenceRel, 1, ScopeCluster));
  order_wait(peer, index, 3000, "release after a counted store to an exited rank");
  wait_idle(3000, 20);
  order_sync();
  check_error_log("after accesses to an exited rank");

  // Copies: unicast, and a multicast that also reaches a live rank
  for (int k = 0; k < (Cfg.mcast ? 2 : 1); k++) begin
    in = fence_instr(OpBulk, 2);
    in.addr = AddrW'(4096);
    in.source_offset = OffsetW'(Sms * RegionBytes);
    in.bytes = 256;
    in.rank_mask = MaxSms'(1) << leaver_rank;
    if (k == 1) in.rank_mask |= MaxSms'(1) << order_rank_of(peer);
    index = order_push(peer, in, 1'b1);
    order_wait(peer, index, 3000, "copy to an exited rank");
    if (order_rec[peer][index].status != StExited) begin
      tb_error($sformatf("%s copy to an exited rank: status %s, expected StExited",
                         k ? "multicast" : "unicast", order_rec[peer][index].status.name()));
    end
    if (k == 1) begin
      for (int i = 0; i < 64; i++) mem[peer][1024+i] = mem[peer][Sms*RegionBytes/4+i];
    end
  end
  wait_idle(3000, 20);
  order_active = 1'b0;
  check_all_memory();
endtask

// An exited SM is launched again and serves its new cluster
task automatic test_exit_relaunch();
  int unsigned members[$];
  int unsigned leaver;
  int unsigned peer;
  bit acked;
  logic [31:0] state;
  launch_one(litmus_size(), 2, 8'hA0);
  members = litmus_clusters[0];
  peer = members[0];
  leaver = members[1];
  order_start();
  exit_block(leaver, 3000, acked);
  check_exited_state(leaver, 8'hA0, 1);

  // Relaunch alone, with a new id, then as a member again once its old cluster has gone
  launch_cluster(8'hA1, '{leaver}, 1);
  apb_expect(reg_block_state(leaver), {12'h0, 4'h0, 8'hA1, 6'h0, 1'b1, 1'b1},
             "BLOCK_STATE after relaunch", 32'h000f_ff03);
  for (int i = 0; i < 8; i++) begin
    instr_t in = word_access(OpStore, 1, 0, 4 * i, 32'h6600_0000 | i);
    void'(order_push(leaver, in));
    in.op = OpLoad;
    void'(order_push(leaver, in));
  end
  wait_idle(3000, 20);
  exit_block(leaver, 3000, acked);
  foreach (members[m]) if (node[members[m]].live) exit_block(members[m], 3000, acked);
  launch_cluster(8'hA0, members, 2);
  order_sync();
  for (int sm = 0; sm < Sms; sm++) begin
    if (!node[sm].live) continue;
    for (int i = 0; i < 20; i++) void'(order_push(sm, random_instr(sm, 0)));
  end
  wait_idle(20000);
  order_active = 1'b0;
  check_all_memory();
endtask

// Reset while a block exits, then a request in the first cycle the port takes one
task automatic test_exit_reset();
  int unsigned members[$];
  int unsigned leaver;
  int unsigned target;
  longint first_accept = 0;
  bit acked;
  launch_groups(litmus_size(), 1, 8'hB0);
  members = litmus_clusters[0];
  leaver = members[0];
  target = members[members.size()-1];
  order_start();
  apb_write(RegRemoteShare, 0);
  flood_start(target, 300);
  repeat (20) @(posedge clk);
  for (int i = 0; i < 4; i++) begin
    void'(order_push(leaver, word_access(OpStore, 1, order_rank_of(target), 32 * i, i)));
  end
  while (order_rec[leaver].size() < order_pushed[leaver]) @(posedge clk);
  @(negedge clk);
  exit_drive[leaver] = 1'b1;
  repeat ($urandom_range(40, 5)) @(posedge clk);
  tb_note($sformatf("reset while SM %0d exits (acknowledge %0d)", leaver, exit_ack[leaver]));
  reset_dut($urandom_range(4, 1));
  order_after_reset();
  if (exit_ack != '0) tb_error($sformatf("exit_ack_o %h after reset", exit_ack));

  // Launch during the sweep and hold a load valid for the first ready cycle
  launch_groups(litmus_size(), 1, 8'hB1);
  members = litmus_clusters[0];
  void'(order_push(members[0], word_access(OpLoad, 1, 1 % members.size(), 0)));
  while (cycle < reset_release_cycle + Rows + SweepSlack && first_accept == 0) begin
    @(posedge clk);
    if (issue_valid[members[0]] && issue_ready[members[0]]) first_accept = cycle;
  end
  if (first_accept == 0) tb_error("load not taken within the sweep after reset");
  wait_sweep();
  wait_idle(3000, 20);
  exit_block(members[1], 3000, acked);
  order_active = 1'b0;
  check_all_memory();
endtask

`IMD_TB_TEST(order_checker)
`IMD_TB_TEST(order_mp)
`IMD_TB_TEST(order_sb)
`IMD_TB_TEST(order_iriw)
`IMD_TB_TEST(order_cbar)
`IMD_TB_TEST(order_txbar)
`IMD_TB_TEST(fence_epoch)
`IMD_TB_TEST(fence_local_cbar)
`IMD_TB_TEST(fence_bulk)
`IMD_TB_TEST(fence_device)
`IMD_TB_TEST(fence_backpressure)
`IMD_TB_TEST(fence_posted_error)
`IMD_TB_TEST(fence_idle)
`IMD_TB_TEST(fence_reset)
`IMD_TB_TEST(cbar_latency)
`IMD_TB_TEST(cbar_clusters)
`IMD_TB_TEST(cbar_pending)
`IMD_TB_TEST(cbar_phases)
`IMD_TB_TEST(cbar_mask)
`IMD_TB_TEST(exit_cas)
`IMD_TB_TEST(exit_mcast)
`IMD_TB_TEST(exit_writes)
`IMD_TB_TEST(exit_access)
`IMD_TB_TEST(exit_relaunch)
`IMD_TB_TEST(exit_reset)
