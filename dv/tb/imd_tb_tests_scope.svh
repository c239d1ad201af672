// Scope-unit tests: releases, acquires, posted-error status and the cluster barrier

// Launch every SM into one cluster, rank r on SM r
task automatic scope_launch(int unsigned warps = 64);
  int unsigned members[$];
  for (int sm = 0; sm < Sms; sm++) members.push_back(sm);
  launch_cluster(8'h31, members, warps);
endtask

function automatic instr_t scope_fence(int unsigned sm, op_e op, scope_e scope);
  instr_t in = new_instr(sm, op, 0);
  in.scope = scope;
  return in;
endfunction

// Count the L1 handshakes each SM starts
int unsigned scope_drain_count[Sms];
int unsigned scope_inv_count[Sms];
logic [Sms-1:0] scope_drain_seen;
logic [Sms-1:0] scope_inv_seen;

always @(posedge clk) begin
  if (!rst_n) begin
    scope_drain_seen <= '0;
    scope_inv_seen   <= '0;
  end else begin
    for (int sm = 0; sm < Sms; sm++) begin
      if (l1_drain_req[sm] && !scope_drain_seen[sm]) scope_drain_count[sm]++;
      if (l1_inv_req[sm] && !scope_inv_seen[sm]) scope_inv_count[sm]++;
    end
    scope_drain_seen <= l1_drain_req;
    scope_inv_seen   <= l1_inv_req;
  end
end

function automatic int unsigned drains(int unsigned sm);
  return scope_drain_count[sm];
endfunction

function automatic int unsigned invalidates(int unsigned sm);
  return scope_inv_count[sm];
endfunction

// Keep a target busy with stores from one SM and local writes, so later stores to it queue
task automatic scope_congest(int unsigned target, int unsigned from, int unsigned count);
  for (int i = 0; i < int'(count); i++) begin
    instr_t in = new_instr(from, OpStore, 4);
    in.data = random_beats();
    for (int l = 0; l < Lanes; l++) begin
      in.lane_addr[l] = cluster_addr(target, region_base(from) + 512 * (i % 4) + 16 * l);
    end
    issue_q[from].push_back(in);
    lmem_q[target].push_back(bank_sweep_local(Sms * RegionBytes / 4 + 32 * (i % 8), 1'b1));
  end
endtask

// A store to a busy target, releases of each scope, then a load of the data from a third SM
task automatic test_scope_release();
  int unsigned rounds = 24;
  scope_launch();
  for (int round = 0; round < int'(rounds); round++) begin
    int unsigned writer = $urandom_range(Sms - 1);
    int unsigned target = (writer + $urandom_range(Sms - 1, 1)) % Sms;
    int unsigned reader = (target + 1 + $urandom_range(Sms - 2)) % Sms;
    int unsigned helper = (target + 1) % Sms;
    int unsigned kind = round % 4;
    int unsigned offset = region_base(writer) + 2048 + 128 * (round % 8);
    int unsigned drains_before = drains(writer);
    int unsigned inv_before = invalidates(writer);
    instr_t store;
    instr_t load;
    if (helper == writer) helper = (helper + 1) % Sms;
    tb_note($sformatf("round %0d: SM %0d stores to SM %0d, kind %0d, SM %0d reads", round, writer,
                      target, kind, reader));

    // Queue the store behind other traffic at its target
    if (helper != target) scope_congest(target, helper, 6);
    store = new_instr(writer, OpStore, 2);
    store.data = random_beats();
    for (int l = 0; l < Lanes; l++) store.lane_addr[l] = cluster_addr(target, offset + 4 * l);
    issue_q[writer].push_back(store);

    // Release: cluster; block then cluster; device; or cluster with later stores flowing
    case (kind)
      0: issue_and_wait(writer, scope_fence(writer, OpFenceRel, ScopeCluster));
      1: begin
        issue_and_wait(writer, scope_fence(writer, OpFenceRel, ScopeBlock));
        issue_and_wait(writer, scope_fence(writer, OpFenceRel, ScopeCluster));
      end
      2: issue_and_wait(writer, scope_fence(writer, OpFenceRel, ScopeDevice));
      default: begin
        instr_t fence = scope_fence(writer, OpFenceRel, ScopeCluster);
        issue_q[writer].push_back(fence);
        for (int i = 0; i < 6; i++) begin
          instr_t later = new_instr(writer, OpStore, 4);
          later.data = random_beats();
          for (int l = 0; l < Lanes; l++) begin
            later.lane_addr[l] = cluster_addr(target, region_base(writer) + 1024 + 16 * l);
          end
          issue_q[writer].push_back(later);
        end
        wait_warp(writer, fence.warp);
      end
    endcase

    // The data must be visible to every SM once the release has completed
    load = new_instr(reader, OpLoad, 2);
    for (int l = 0; l < Lanes; l++) load.lane_addr[l] = cluster_addr(target, offset + 4 * l);
    issue_and_wait(reader, load);

    if (kind == 2 && drains(writer) == drains_before) begin
      tb_error($sformatf("SM %0d: device release completed without an L1 drain", writer));
    end
    if (kind != 2 && drains(writer) != drains_before) begin
      tb_error($sformatf("SM %0d: drain handshake on a release of block or cluster scope", writer));
    end
    if (invalidates(writer) != inv_before) begin
      tb_error($sformatf("SM %0d: invalidate handshake on a release", writer));
    end
    wait_idle(20000, 20);
  end

  // A local-port write is covered by a block release of its own SM
  tb_note("local write, block release, remote load");
  for (int round = 0; round < 8; round++) begin
    int unsigned owner = $urandom_range(Sms - 1);
    int unsigned reader = (owner + $urandom_range(Sms - 1, 1)) % Sms;
    int unsigned word = Sms * RegionBytes / 4 + 256 + 32 * round;
    instr_t load;
    for (int i = 0; i < 4; i++) lmem_q[owner].push_back(bank_sweep_local(word - 64 + 32 * i, 1'b1));
    lmem_q[owner].push_back(bank_sweep_local(word, 1'b1));
    while (lmem_q[owner].size() != 0 || lmem_busy[owner]) @(posedge clk);
    issue_and_wait(owner, scope_fence(owner, OpFenceRel, ScopeBlock));
    load = new_instr(reader, OpLoad, 2);
    for (int l = 0; l < Lanes; l++) load.lane_addr[l] = cluster_addr(owner, 4 * (word + l));
    issue_and_wait(reader, load);
    wait_idle(5000, 20);
  end
  check_error_log("after releases");
  check_all_memory();
endtask

// Loads ahead of an acquire return first; loads behind it do not hold it
task automatic test_scope_acquire();
  scope_launch();
  for (int round = 0; round < 12; round++) begin
    int unsigned sm = $urandom_range(Sms - 1);
    int unsigned target = (sm + $urandom_range(Sms - 1, 1)) % Sms;
    scope_e scope = scope_e'(round % 3);
    int unsigned inv_before = invalidates(sm);
    int unsigned drains_before = drains(sm);
    int unsigned earlier[$];
    int unsigned later[$];
    int unsigned still_pending = 0;
    instr_t fence;
    tb_note($sformatf("round %0d: SM %0d acquires with scope %s", round, sm, scope.name()));

    // Loads ahead of the acquire, to a target kept busy
    scope_congest(target, (target + 1) % Sms, 4);
    for (int i = 0; i < 8; i++) begin
      instr_t in = new_instr(sm, OpLoad, 4);
      for (int l = 0; l < Lanes; l++) begin
        in.lane_addr[l] = cluster_addr(target, region_base(sm) + 512 * (i % 4) + 16 * l);
      end
      earlier.push_back(in.warp);
      issue_q[sm].push_back(in);
    end
    fence = scope_fence(sm, OpFenceAcq, scope);
    issue_q[sm].push_back(fence);

    // A stream of later loads from other warps
    for (int i = 0; i < 40; i++) begin
      instr_t in = new_instr(sm, OpLoad, 4);
      for (int l = 0; l < Lanes; l++) begin
        in.lane_addr[l] = cluster_addr(target, region_base(sm) + 512 * (i % 4) + 16 * l);
      end
      later.push_back(in.warp);
      issue_q[sm].push_back(in);
    end

    // Every earlier load has returned when the acquire completes
    wait_warp(sm, fence.warp, 5000);
    foreach (earlier[i]) begin
      if (wpending[sm][earlier[i]]) begin
        tb_error($sformatf("SM %0d: acquire completed before the load of warp %0d", sm, earlier[i]
                 ));
      end
    end
    foreach (later[i]) if (wpending[sm][later[i]]) still_pending++;
    tb_note($sformatf("acquire done with %0d of %0d later loads outstanding", still_pending,
                      later.size()));
    if (still_pending == 0) begin
      tb_error($sformatf("SM %0d: acquire waited for every later load", sm));
    end

    // Only device scope invalidates the L1, and no acquire drains it
    if (scope == ScopeDevice && invalidates(sm) == inv_before) begin
      tb_error($sformatf("SM %0d: device acquire completed without an L1 invalidate", sm));
    end
    if (scope != ScopeDevice && invalidates(sm) != inv_before) begin
      tb_error($sformatf("SM %0d: invalidate handshake on a %s acquire", sm, scope.name()));
    end
    if (drains(sm) != drains_before) begin
      tb_error($sformatf("SM %0d: drain handshake on an acquire", sm));
    end
    wait_idle(20000, 20);
  end
  check_error_log("after acquires");
endtask

// Posted errors show in exit_status_o and in the status of the next release
task automatic test_scope_posted();
  int unsigned base = region_base(0);
  instr_t in;
  scope_launch();

  tb_note("store with a lane past the cluster size");
  in = new_instr(0, OpStore, 2);
  in.data = random_beats();
  for (int l = 0; l < Lanes; l++) in.lane_addr[l] = cluster_addr(1, base + 4 * l);
  if (Sms < 16) in.lane_addr[7] = cluster_addr(Sms, base + 28);
  else in.lane_addr[7] = cluster_addr(1, base + 30);
  issue_and_wait(0, in);
  wait_idle(2000, 20);
  scope_check_exit_status(0);
  issue_and_wait(0, scope_fence(0, OpFenceRel, ScopeCluster));
  scope_check_exit_status(0);

  tb_note("two failing stores, the first one reported");
  in = new_instr(0, OpStore, 2);
  in.data = random_beats();
  for (int l = 0; l < Lanes; l++) in.lane_addr[l] = cluster_addr(1, base + 256 + 4 * l);
  in.lane_addr[3] = cluster_addr(1, base + 256 + 13);
  issue_and_wait(0, in);
  in = new_instr(0, OpStore, 2);
  in.data = random_beats();
  for (int l = 0; l < Lanes; l++) in.lane_addr[l] = cluster_addr(1, base + 512 + 4 * l);
  in.txbar_en = 1'b1;
  in.txbar = OffsetW'(base + 1024);
  issue_and_wait(0, in);
  wait_idle(2000, 20);
  scope_check_exit_status(0);
  issue_and_wait(0, scope_fence(0, OpFenceRel, ScopeBlock));
  scope_check_exit_status(0);
  issue_and_wait(0, scope_fence(0, OpFenceRel, ScopeCluster));
  scope_check_exit_status(0);

  tb_note("error acknowledged by the target, reported by a cluster release");
  in = new_instr(1, OpStore, 2);
  in.data = random_beats();
  for (int l = 0; l < Lanes; l++) in.lane_addr[l] = cluster_addr(0, base + 1536 + 4 * l);
  in.txbar_en = 1'b1;
  in.txbar = OffsetW'(base + 2048);
  issue_q[1].push_back(in);
  issue_and_wait(1, scope_fence(1, OpFenceRel, ScopeCluster));
  scope_check_exit_status(1);
  issue_and_wait(1, scope_fence(1, OpFenceRel, ScopeDevice));
  scope_check_exit_status(1);
  wait_idle(2000, 20);
  check_error_log("after posted errors");
endtask

task automatic scope_check_exit_status(int unsigned sm);
  repeat (4) @(posedge clk);
  if (exit_status[sm] != posted_status[sm]) begin
    tb_error($sformatf("SM %0d: exit_status_o %s, expected %s", sm, exit_status[sm].name(),
                       posted_status[sm].name()));
  end
endtask

// Arrivals, parked waits released by one beat each, and data written before the barrier
task automatic test_scope_cbar();
  int unsigned warps_per_block = 2;
  int unsigned waits[Sms][$];
  int unsigned arrives[Sms][$];
  int unsigned beats_before[Sms];
  int unsigned word = Sms * RegionBytes / 4 + 512;
  scope_launch(warps_per_block);
  for (int phase = 0; phase < 4; phase++) begin
    tb_note($sformatf("barrier phase %0d", phase));
    for (int sm = 0; sm < Sms; sm++) begin
      waits[sm].delete();
      arrives[sm].delete();
      beats_before[sm] = release_beats[sm];
      released_waits[sm].delete();

      // Park waits on the current phase
      for (int i = 0; i < 3 + sm % 3; i++) begin
        instr_t in = new_instr(sm, OpCbarWait, 0);
        in.phase = 1'(phase);
        waits[sm].push_back(in.warp);
        issue_q[sm].push_back(in);
      end

      // Write a block through the local port behind bank conflicts
      for (int i = 0; i < 3; i++) begin
        lmem_q[sm].push_back(bank_sweep_local(word + 32 * phase - 16 + 16 * i, 1'b1));
      end
    end
    for (int sm = 0; sm < Sms; sm++) begin
      while (lmem_q[sm].size() != 0 || lmem_busy[sm] || issue_q[sm].size() != 0 ||
             driver_busy[sm]) begin
        @(posedge clk);
      end
    end
    repeat (20) @(posedge clk);
    for (int sm = 0; sm < Sms; sm++) begin
      if (release_beats[sm] != beats_before[sm]) begin
        tb_error($sformatf("SM %0d: waits released before any arrival", sm));
      end
    end

    // Every warp of every block arrives
    for (int sm = 0; sm < Sms; sm++) begin
      for (int i = 0; i < int'(warps_per_block); i++) begin
        instr_t in = scope_fence(sm, OpCbarArrive, ScopeCluster);
        arrives[sm].push_back(in.warp);
        issue_q[sm].push_back(in);
      end
    end
    for (int sm = 0; sm < Sms; sm++) begin
      foreach (arrives[sm][i]) wait_warp(sm, arrives[sm][i]);
      foreach (waits[sm][i]) wait_warp(sm, waits[sm][i]);
    end

    // One release beat per SM names every parked warp
    for (int sm = 0; sm < Sms; sm++) begin
      if (release_beats[sm] != beats_before[sm] + 1) begin
        tb_error($sformatf("SM %0d: %0d release beats for one phase", sm,
                           release_beats[sm] - beats_before[sm]));
      end
      if (released_waits[sm].size() != waits[sm].size()) begin
        tb_error($sformatf("SM %0d: %0d warps released, %0d parked", sm,
                           released_waits[sm].size(), waits[sm].size()));
      end
    end

    // The blocks written before the barrier are visible after it
    for (int sm = 0; sm < Sms; sm++) begin
      int unsigned peer = (sm + 1) % Sms;
      instr_t in = new_instr(sm, OpLoad, 2);
      for (int l = 0; l < Lanes; l++) in.lane_addr[l] = cluster_addr(peer, 4 * (word + 32 * phase + l));
      issue_q[sm].push_back(in);
    end
    wait_idle(20000, 20);

    // A wait on a phase that has passed completes at once, alone
    for (int sm = 0; sm < Sms; sm++) begin
      instr_t in = new_instr(sm, OpCbarWait, 0);
      in.phase = 1'(phase);
      beats_before[sm] = release_beats[sm];
      issue_and_wait(sm, in, 200);
      if (release_beats[sm] != beats_before[sm] + 1) begin
        tb_error($sformatf("SM %0d: a passed wait did not complete with its own beat", sm));
      end
    end
  end
  check_error_log("after the cluster barrier");
  check_all_memory();
endtask

`IMD_TB_TEST(scope_cbar)
`IMD_TB_TEST(scope_release)
`IMD_TB_TEST(scope_acquire)
`IMD_TB_TEST(scope_posted)
