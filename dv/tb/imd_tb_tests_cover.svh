// Top-level tests for logic the other tests leave unreached

// Remote share written above 16, then random traffic with busy local ports
task automatic test_share_over();
  launch_all(1'b1);
  tb_note("REMOTE_SHARE written as 31, which the targets use as 16");
  apb_write(RegRemoteShare, 32'd31);
  apb_expect(RegRemoteShare, 32'd31, "REMOTE_SHARE above 16");
  run_random(120, 0, 100, 1'b1, 60000);

  tb_note("REMOTE_SHARE back to 4");
  apb_write(RegRemoteShare, 32'd4);
  apb_expect(RegRemoteShare, 32'd4, "REMOTE_SHARE restored");
endtask

// Single-bit fault read by an atomic, corrected and logged
task automatic test_ecc_atomic();
  int unsigned owner = Sms - 1;
  int unsigned base = region_base(0);
  instr_t in;
  if (Sms < 2) return;
  launch_cluster(8'd3, '{0, owner});
  if (!Cfg.ecc) begin
    tb_note("no ECC in this build, so only the atomic is checked");
  end

  // Write the word with a fault armed, then add to it
  tb_note("single-bit fault under a remote atomic add");
  arm_fault(owner, 1'b0);
  issue_and_wait(0, one_lane(0, OpStore, 2, 1, base, 32'h0000_1000));
  if (Cfg.ecc) wait_fault_taken();
  in = one_lane(0, OpAtomic, 2, 1, base, 64'd5);
  in.amo = AmoAdd;
  issue_and_wait(0, in);
  check_error_log("after a corrected atomic");

  // Read the word back clean
  issue_and_wait(0, one_lane(0, OpLoad, 2, 1, base));
  check_error_log("after a load of the corrected word");
  check_all_memory();
endtask

// Releases of every scope from several warps of one SM in flight together
task automatic test_scope_mixed();
  scope_e order[3] = '{ScopeBlock, ScopeCluster, ScopeDevice};
  scope_launch();
  for (int round = 0; round < 12; round++) begin
    int unsigned writer = round % Sms;
    int unsigned target = (writer + 1) % Sms;
    int unsigned helper = (writer + 2) % Sms;
    int unsigned offset = region_base(writer) + 2048 + 128 * (round % 8);
    instr_t store;
    tb_note($sformatf("round %0d: SM %0d stores to SM %0d and releases at three scopes", round,
                      writer, target));

    // Keep the store waiting behind other traffic at its target
    if (helper != target && helper != writer) scope_congest(target, helper, 6);
    store = new_instr(writer, OpStore, 2);
    store.data = random_beats();
    for (int l = 0; l < Lanes; l++) store.lane_addr[l] = cluster_addr(target, offset + 4 * l);
    issue_q[writer].push_back(store);

    // Queue the releases narrow to wide or wide to narrow, each from its own warp
    for (int i = 0; i < 3; i++) begin
      int unsigned pick = (round % 2 == 0) ? i : 2 - i;
      issue_q[writer].push_back(scope_fence(writer, OpFenceRel, order[pick]));
    end
    issue_q[writer].push_back(scope_fence(writer, OpFenceAcq, ScopeCluster));
    wait_idle(20000, 20);
  end
  check_error_log("after mixed releases");
  check_all_memory();
endtask

`IMD_TB_TEST(share_over)
`IMD_TB_TEST(ecc_atomic)
`IMD_TB_TEST(scope_mixed)
