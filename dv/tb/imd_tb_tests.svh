// Top-level tests, included in imd_tb_top

// Shared setup

int unsigned cluster_members[$];

// Launch every SM in clusters of falling power-of-two sizes, on shuffled SMs
task automatic launch_all(bit shuffle);
  int unsigned order[$];
  int unsigned left = Sms;
  int unsigned cluster = 1;
  for (int sm = 0; sm < Sms; sm++) order.push_back(sm);
  if (shuffle) order.shuffle();
  while (left > 0) begin
    int unsigned size = 1;
    int unsigned members  [$];
    while (size * 2 <= left) size *= 2;
    for (int r = 0; r < size; r++) members.push_back(order[Sms-left+r]);
    tb_note($sformatf("launching cluster %0d of %0d SMs on %p", cluster, size, members));
    launch_cluster(8'(cluster), members);
    left -= size;
    cluster++;
  end
endtask

// Issue random traffic from every SM and check everything it returns and leaves
task automatic run_random(int unsigned per_sm, int unsigned error_percent,
                          int unsigned local_percent, bit atomics, longint unsigned limit);
  int unsigned local_first = Sms * RegionBytes / 4;
  int unsigned local_words = MemWords - local_first;
  err_serial = 1'b0;
  for (int sm = 0; sm < Sms; sm++) begin
    for (int i = 0; i < per_sm; i++) begin
      issue_q[sm].push_back(random_instr(sm, error_percent, atomics));
      if ($urandom_range(99) < local_percent) begin
        lmem_q[sm].push_back(random_local(sm, local_first, local_words, error_percent));
      end
    end
  end
  tb_note($sformatf("issued %0d random instructions per SM", per_sm));
  wait_idle(limit);
  tb_note($sformatf("traffic drained, %0d responses checked", latency_count));
  check_error_log("after random traffic");
  check_all_memory();
endtask

// Tests

// A few loads and stores on the main cluster
task automatic test_smoke();
  launch_all(1'b0);
  for (int sm = 0; sm < Sms; sm++) begin
    for (int i = 0; i < 4; i++) begin
      instr_t in = new_instr(sm, OpStore, 2);
      in.data = random_beats();
      shape_lanes(sm, in, ShapeContiguous, sm);
      issue_q[sm].push_back(in);
      in.op   = OpLoad;
      in.warp = WarpW'(next_warp[sm]++ % Warps);
      issue_q[sm].push_back(in);
    end
  end
  wait_idle(5000);
  check_all_memory();
endtask

// Identity, build parameters and register access rules
task automatic test_regs();
  logic [31:0] data;
  bit error;
  logic [ApbAddrW-1:0] unmapped[$];
  apb_expect(RegId, BlockId, "ID");
  apb_expect(RegVersion, BlockVersion, "VERSION");
  apb_expect(RegFeatures, {29'h0, Cfg.ecc, Cfg.fpamo, Cfg.mcast}, "FEATURES");
  apb_expect(RegParams, {8'h0, 8'(Cfg.trackers), 8'(Cfg.banks), 8'(Cfg.cluster_sms)}, "PARAMS");
  apb_expect(RegSmem, 32'(Cfg.smem_kib), "SMEM");
  apb_expect(RegStatus, {16'((1 << Sms) - 1), 15'h0, 1'b1}, "STATUS");
  apb_expect(RegLaunchStatus, 0, "LAUNCH_STATUS");
  apb_expect(RegIrqEnable, 0, "IRQ_ENABLE");
  check_error_log("after reset");

  // An address whose bits 1:0 are not zero is unmapped
  apb_raw_read(12'h003, data, error);
  if (!error || data != 0) tb_error($sformatf("read at byte 3: pslverr %0d data %h", error, data));
  apb_raw_read(12'h00E, data, error);
  if (!error || data != 0) tb_error($sformatf("read at byte 14: pslverr %0d data %h", error, data));
  apb_raw_write(12'h01A, 32'h0000_0010, 4'hf, error);
  if (!error) tb_error("write at byte 26 gave no pslverr");

  // Remote share: reset 4, byte strobes, five bits read back as written
  apb_expect(RegRemoteShare, 4, "REMOTE_SHARE");
  apb_write(RegRemoteShare, 32'hffff_ff1b, 4'h2);
  apb_expect(RegRemoteShare, 4, "REMOTE_SHARE after a write with byte 0 masked");
  apb_write(RegRemoteShare, 32'hffff_ff1b, 4'h1);
  apb_expect(RegRemoteShare, 32'h1b, "REMOTE_SHARE");
  apb_write(RegRemoteShare, 32'h10, 4'hf);
  apb_expect(RegRemoteShare, 32'h10, "REMOTE_SHARE");
  apb_write(RegRemoteShare, 32'h4, 4'hf);

  // Interrupt enable is one bit
  apb_write(RegIrqEnable, 32'hffff_ffff);
  apb_expect(RegIrqEnable, 1, "IRQ_ENABLE");
  if (irq !== 1'b0) tb_error("irq_o high with an empty log");
  apb_write(RegIrqEnable, 32'h0);

  // ECC injection fields, armed and disarmed without any write in between
  apb_write(RegEccInject, 32'h8000_0100 | 32'(Sms - 1));
  apb_expect(RegEccInject, Cfg.ecc ? (32'h8000_0100 | 32'(Sms - 1)) : 32'h0, "ECC_INJECT");
  apb_write(RegEccInject, 32'h0);
  apb_expect(RegEccInject, 0, "ECC_INJECT after disarm");

  // Read-only, write-only and unmapped addresses
  apb_raw_write(RegId, 32'h1234_5678, 4'hf, error);
  if (!error) tb_error("write to ID gave no pslverr");
  apb_expect(RegId, BlockId, "ID after a write");
  apb_raw_write(RegStatus, 32'h0, 4'hf, error);
  if (!error) tb_error("write to STATUS gave no pslverr");
  apb_raw_write(RegCeCount, 32'h5, 4'hf, error);
  if (!error) tb_error("write to CE_COUNT gave no pslverr");
  apb_raw_write(reg_block_state(0), 32'hffff_ffff, 4'hf, error);
  if (!error) tb_error("write to BLOCK_STATE gave no pslverr");
  apb_raw_read(RegLaunch, data, error);
  if (!error || data != 0) tb_error($sformatf("read of LAUNCH: pslverr %0d data %h", error, data));
  unmapped = '{
      12'h028,
      12'h02C,
      12'h048,
      12'h04C,
      12'h060,
      12'h064,
      12'h0F0,
      12'h0F8,
      12'h0FC,
      12'hFFC
  };
  if (Sms < MaxSms) begin
    unmapped.push_back(reg_block_cfg(Sms));
    unmapped.push_back(reg_rank_map(Sms, 1));
    unmapped.push_back(reg_block_state(MaxSms - 1));
  end
  foreach (unmapped[i]) begin
    apb_raw_read(unmapped[i], data, error);
    if (!error || data != 0) begin
      tb_error($sformatf("read of unmapped %h: pslverr %0d data %h", unmapped[i], error, data));
    end
    apb_raw_write(unmapped[i], 32'hffff_ffff, 4'hf, error);
    if (!error) tb_error($sformatf("write to unmapped %h gave no pslverr", unmapped[i]));
  end
  apb_expect(RegLaunchStatus, 0, "LAUNCH_STATUS after unmapped writes");

  // Launch registers hold what is written, per byte, reserved bits zero
  for (int sm = 0; sm < Sms; sm++) begin
    logic [31:0] value = $urandom & 32'h7fff_ffff;
    logic [ 3:0] strb = 4'($urandom);
    write_block_cfg(sm, value, strb);
    write_rank_map(sm, 0, $urandom, 4'($urandom));
    write_rank_map(sm, 1, $urandom, 4'($urandom));
  end
  for (int sm = 0; sm < Sms; sm++) begin
    apb_expect(reg_block_cfg(sm), block_cfg[sm], $sformatf("BLOCK_CFG(%0d)", sm));
    apb_expect(reg_rank_map(sm, 0), rank_map0[sm], $sformatf("RANK_MAP0(%0d)", sm));
    apb_expect(reg_rank_map(sm, 1), rank_map1[sm], $sformatf("RANK_MAP1(%0d)", sm));
    apb_expect(reg_block_state(sm), 32'h2, $sformatf("BLOCK_STATE(%0d)", sm));
  end

  // Writing zero to the error log changes nothing
  apb_write(RegErrStatus, 32'h0);
  check_error_log("after writing zero to ERR_STATUS");
endtask

// Loads and stores of every size, own rank and remote
task automatic test_sizes();
  launch_all(1'b1);
  for (int round = 0; round < 6; round++) begin
    for (int sm = 0; sm < Sms; sm++) begin
      for (int size = 0; size <= 4; size++) begin
        instr_t in = new_instr(sm, OpStore, size);
        in.data = random_beats();
        shape_lanes(sm, in, (round < 3) ? ShapeContiguous : ShapeRanks, sm);
        if (round == 0) begin
          for (int l = 0; l < Lanes; l++) in.lane_addr[l][AddrW-1-:RankW] = node[sm].rank;
        end
        issue_q[sm].push_back(in);
        in.op = OpLoad;
        in.warp = WarpW'(next_warp[sm]);
        next_warp[sm] = (next_warp[sm] + 1) % Warps;
        issue_q[sm].push_back(in);
      end
    end
  end
  wait_idle(20000);
  tb_note("every size stored and loaded back");
  check_all_memory();
endtask

// Coalescing shapes, with inactive lanes and warps spread over ranks
task automatic test_shapes();
  launch_all(1'b1);
  for (int sm = 0; sm < Sms; sm++) begin
    for (int shape = 0; shape < ShapeCount; shape++) begin
      for (int size = 0; size <= 4; size++) begin
        for (int variant = 0; variant < 3; variant++) begin
          instr_t in = new_instr(sm, (variant == 1) ? OpLoad : OpStore, size);
          in.data = random_beats();
          shape_lanes(sm, in, shape_e'(shape), sm);
          if (variant == 2) in.active = Lanes'($urandom);
          issue_q[sm].push_back(in);
          if (variant != 1) begin
            in.op = OpLoad;
            in.warp = WarpW'(next_warp[sm]);
            next_warp[sm] = (next_warp[sm] + 1) % Warps;
            in.active = random_active();
            issue_q[sm].push_back(in);
          end
        end
      end
    end
  end
  wait_idle(40000);
  check_all_memory();
endtask

// Own-rank DSM accesses and local-port accesses to the same few words
task automatic test_local_order();
  int unsigned hot_bytes = 512;
  launch_all(1'b1);
  for (int sm = 0; sm < Sms; sm++) begin
    lmem_gap_max[sm]  = 3;
    issue_gap_max[sm] = 3;
    for (int i = 0; i < 150; i++) begin
      instr_t in = random_instr(sm, 0);
      lmem_req_t req = random_local(sm, region_base(sm) / 4, hot_bytes / 4, 0);
      int unsigned bytes = 1 << in.size;
      // Keep every lane on the own rank and inside the hot words
      for (int l = 0; l < Lanes; l++) begin
        in.lane_addr[l] = cluster_addr(
            node[sm].rank,
            region_base(
                sm) + (in.lane_addr[l][OffsetW-1:0] % hot_bytes) / bytes * bytes
        );
      end
      issue_q[sm].push_back(in);
      lmem_q[sm].push_back(req);
    end
  end
  wait_idle(60000);
  check_all_memory();
endtask

// Remote traffic and local traffic on the same banks, and on shared words
task automatic test_local_remote();
  int unsigned shared_first = (Sms * RegionBytes) / 4;
  int unsigned shared_words = 64;
  launch_all(1'b0);
  for (int sm = 0; sm < Sms; sm++) begin
    for (int w = 0; w < shared_words; w++) ref_share_word(sm, shared_first + w);
  end
  for (int sm = 0; sm < Sms; sm++) begin
    for (int i = 0; i < 120; i++) begin
      instr_t in = new_instr(sm, ($urandom_range(1)) ? OpLoad : OpStore, $urandom_range(3, 2));
      int unsigned bytes = 1 << in.size;
      in.data = random_beats();
      if (i % 2 == 0) begin
        // Same words as the owner's local traffic, full words only
        int unsigned start = shared_first * 4 + $urandom_range(
            shared_words * 4 / bytes - 1
        ) * bytes;
        int unsigned rank = $urandom_range(node[sm].size - 1);
        for (int l = 0; l < Lanes; l++) begin
          in.lane_addr[l] = cluster_addr(rank, shared_first * 4 + ((start - shared_first * 4 + l *
                                                                    bytes) % (shared_words * 4)));
        end
      end else begin
        shape_lanes(sm, in, ShapeContiguous, sm);
      end
      issue_q[sm].push_back(in);
      begin
        lmem_req_t req = random_local(sm, shared_first, shared_words, 0);
        for (int l = 0; l < Lanes; l++) req.byte_en[l] = 4'hf;
        lmem_q[sm].push_back(req);
        lmem_q[sm].push_back(bank_sweep_local(region_base(sm) / 4 + 32 * $urandom_range(3), 1'b1));
      end
    end
  end
  wait_idle(60000);
  check_all_memory();
endtask

// Arm ECC_INJECT and wait until the armed fault has been taken
task automatic arm_fault(int unsigned sm, bit double_bit);
  apb_write(RegEccInject, 32'h8000_0000 | (32'(double_bit) << 8) | 32'(sm));
  inject_armed  = Cfg.ecc;
  inject_double = double_bit;
  inject_sm     = sm;
  apb_expect(RegEccInject, Cfg.ecc ? (32'h8000_0000 | (32'(double_bit) << 8) | 32'(sm)) : 0,
             "ECC_INJECT armed");
endtask

task automatic wait_fault_taken();
  logic [31:0] data;
  int unsigned polls = 0;
  do begin
    apb_read(RegEccInject, data);
    polls++;
  end while (data[31] && polls < 100);
  if (data[31]) tb_error("ECC_INJECT still armed after the write");
  if (inject_armed) tb_error("model still armed: the test wrote no word");
endtask

// Single-bit and double-bit faults, scrub, the error log and the interrupt
task automatic test_ecc();
  int unsigned owner = Sms - 1;
  int unsigned base = region_base(0);
  instr_t in;
  lmem_req_t req;
  if (Sms < 2) return;
  launch_cluster(8'd3, '{0, owner});

  if (!Cfg.ecc) begin
    // Without ECC the register is inert and nothing is ever poisoned
    arm_fault(owner, 1'b1);
    issue_and_wait(0, one_lane(0, OpStore, 2, 1, base, 32'hdead_beef));
    issue_and_wait(0, one_lane(0, OpLoad, 2, 1, base));
    apb_expect(RegEccInject, 0, "ECC_INJECT without ECC");
    check_error_log("without ECC");
    return;
  end

  // Single-bit fault on a remote store, corrected and logged, then clean
  tb_note("single-bit fault on a remote store");
  arm_fault(owner, 1'b0);
  issue_and_wait(0, one_lane(0, OpStore, 2, 1, base, 32'h1234_5678));
  wait_fault_taken();
  issue_and_wait(0, one_lane(0, OpLoad, 2, 1, base));
  check_error_log("after a corrected load");
  issue_and_wait(0, one_lane(0, OpLoad, 2, 1, base));
  check_error_log("after the second load of a scrubbed word");

  // Scrub against a newer store from the same SM
  tb_note("scrub against a newer store");
  arm_fault(owner, 1'b0);
  issue_and_wait(0, one_lane(0, OpStore, 2, 1, base + 4, 32'h0bad_cafe));
  wait_fault_taken();
  issue_q[0].push_back(one_lane(0, OpLoad, 2, 1, base + 4));
  issue_q[0].push_back(one_lane(0, OpStore, 2, 1, base + 4, 32'h600d_f00d));
  issue_and_wait(0, one_lane(0, OpLoad, 2, 1, base + 4));

  // Scrub against the owner's local write right behind its own-rank load
  arm_fault(owner, 1'b0);
  req = bank_sweep_local(base / 4 + 2, 1'b1);
  req.active = 1;
  local_and_wait(owner, req);
  wait_fault_taken();
  issue_q[owner].push_back(one_lane(owner, OpLoad, 2, node[owner].rank, base + 8));
  while (issue_q[owner].size() != 0 || driver_busy[owner]) @(posedge clk);
  req.data[0] = 32'h7777_1111;
  lmem_q[owner].push_back(req);
  wait_idle(2000, 20);
  req.write = 1'b0;
  local_and_wait(owner, req);
  check_error_log("after scrubs behind newer writes");

  // Double-bit fault: poison on load and local read, the record replaced
  tb_note("double-bit fault");
  arm_fault(owner, 1'b1);
  issue_and_wait(0, one_lane(0, OpStore, 2, 1, base + 12, 32'h5555_aaaa));
  wait_fault_taken();
  issue_and_wait(0, one_lane(0, OpLoad, 2, 1, base + 12));
  check_error_log("after an uncorrectable load");
  req = bank_sweep_local(base / 4 + 3, 1'b0);
  req.active = 1;
  local_and_wait(owner, req);
  req.write = 1'b1;
  req.byte_en[0] = 4'h1;
  local_and_wait(owner, req);
  issue_and_wait(0, one_lane(0, OpAtomic, 2, 1, base + 12, 32'h1));
  issue_and_wait(0, one_lane(0, OpLoad, 2, 1, base + 12));
  check_error_log("after poisoned reads, merge and atomic");

  // A full-word write replaces the poisoned word
  issue_and_wait(0, one_lane(0, OpStore, 2, 1, base + 12, 32'h0123_4567));
  issue_and_wait(0, one_lane(0, OpLoad, 2, 1, base + 12));

  // A poisoned word under a stream of same-word atomics stays poisoned
  arm_fault(owner, 1'b1);
  issue_and_wait(0, one_lane(0, OpStore, 2, 1, base + 16, 32'h10));
  wait_fault_taken();
  in = new_instr(0, OpAtomic, 2);
  in.amo = AmoAdd;
  for (int l = 0; l < Lanes; l++) begin
    in.lane_addr[l] = cluster_addr(1, base + 16);
    in.data[0][l]   = 1;
  end
  issue_and_wait(0, in);
  issue_and_wait(0, one_lane(0, OpLoad, 2, 1, base + 16));
  begin
    logic [31:0] info;
    logic [31:0] count;
    apb_read(RegErrInfo, info);
    apb_read(RegErrCount, count);
    if (info[2:0] != 3'(ErrUncorrected))
      tb_error($sformatf("ERR_INFO %h after poisoned atomics", info));
    if (count < err_log.count - 31) begin
      tb_error(
          $sformatf(
          "ERR_COUNT %0d after poisoned atomics, expected at least %0d", count, err_log.count - 31
          ));
    end
  end

  // Interrupt follows the log and its enable
  tb_note("interrupt and log clear");
  apb_write(RegIrqEnable, 1);
  irq_enable_shadow = 1'b1;
  @(posedge clk);
  if (irq !== 1'b1) tb_error("irq_o low with a record held and the interrupt enabled");
  clear_error_log();
  @(posedge clk);
  if (irq !== 1'b0) tb_error("irq_o high after the log was cleared");
  check_error_log("after clearing");
  apb_write(RegIrqEnable, 0);
  irq_enable_shadow = 1'b0;
  check_all_memory();
endtask

// Issue checks, target errors and the error log, one event at a time
task automatic test_errors();
  int unsigned base = region_base(0);
  int unsigned other = Sms - 1;
  instr_t in;
  lmem_req_t req;

  // Before launch every DSM lane fails the rank check
  tb_note("accesses before launch");
  in = one_lane(0, OpLoad, 2, 0, base);
  in.active = 32'h0000_00f0;
  for (int l = 0; l < Lanes; l++) in.lane_addr[l] = cluster_addr(0, base + 4 * l);
  issue_and_wait(0, in);
  in = one_lane(0, OpStore, 2, 0, base + 64, 32'h1);
  issue_and_wait(0, in);
  wait_idle(1000, 50);
  check_error_log("store before launch");
  clear_error_log();

  // Cluster of one member with rank 1 mapped to an SM that is not live
  tb_note("rank mapped to an SM that is not live");
  write_block_cfg(0, block_cfg_value(1'b1, 64, 2, 0, 8'h21));
  write_rank_map(0, 0, {24'h0, 4'(other), 4'h0});
  write_rank_map(0, 1, 32'h0);
  do_launch(8'h21);
  in = new_instr(0, OpLoad, 2);
  for (int l = 0; l < Lanes; l++) in.lane_addr[l] = cluster_addr(1, base + 4 * l);
  issue_and_wait(0, in);
  check_error_log("load to a rank that is not live");
  clear_error_log();
  in = one_lane(0, OpStore, 3, 1, base + 256, 64'h1111_2222_3333_4444);
  issue_and_wait(0, in);
  wait_idle(1000, 50);
  check_error_log("store to a rank that is not live");
  clear_error_log();

  // The same rank once that SM is live for another cluster
  tb_note("rank mapped into another cluster");
  launch_cluster(8'h22, '{other});
  issue_and_wait(0, one_lane(0, OpAtomic, 2, 1, base + 512, 32'h5));
  check_error_log("atomic into another cluster");
  clear_error_log();
  issue_and_wait(0, one_lane(0, OpStore, 0, 1, base + 513, 32'h5a));
  wait_idle(1000, 50);
  check_error_log("store into another cluster");
  clear_error_log();

  // Lane checks and their order: rank, range, alignment
  tb_note("rank, range and alignment lanes");
  for (int size = 0; size <= 4; size++) begin
    int unsigned bytes = 1 << size;
    for (int op = 0; op < 2; op++) begin
      in = new_instr(0, op ? OpStore : OpLoad, size);
      in.data = random_beats();
      for (int l = 0; l < Lanes; l++) in.lane_addr[l] = cluster_addr(0, base + 1024 + l * bytes);
      in.lane_addr[3] = cluster_addr(2, base + 1024);
      in.lane_addr[5] = cluster_addr(15, MemBytes);
      if (MemBytes < (1 << OffsetW)) begin
        in.lane_addr[7]  = cluster_addr(0, MemBytes);
        in.lane_addr[9]  = cluster_addr(0, MemBytes + 1);
        in.lane_addr[11] = cluster_addr(0, (1 << OffsetW) - bytes);
      end
      if (bytes > 1) begin
        in.lane_addr[13] = cluster_addr(0, base + 1024 + 13 * bytes + 1);
        in.lane_addr[15] = cluster_addr(0, base + 1024 + 15 * bytes + bytes / 2);
      end
      in.active[20] = 1'b0;
      in.lane_addr[20] = cluster_addr(9, MemBytes + 3);
      issue_and_wait(0, in);
      wait_idle(1000, 20);
      check_error_log($sformatf("%s of size %0d with failing lanes", op ? "store" : "load", size));
      clear_error_log();
    end
  end

  // A warp whose first failing lane is out of range reports StRange
  if (MemBytes < (1 << OffsetW)) begin
    in = new_instr(0, OpLoad, 2);
    for (int l = 0; l < Lanes; l++) in.lane_addr[l] = cluster_addr(0, base + 4 * l);
    in.lane_addr[6]  = cluster_addr(0, MemBytes + 64);
    in.lane_addr[10] = cluster_addr(0, base + 2);
    issue_and_wait(0, in);
  end

  // Atomic checks: unsupported functions first, then alignment
  tb_note("atomic checks");
  in = new_instr(0, OpAtomic, 3);
  in.amo = AmoFAdd;
  for (int l = 0; l < Lanes; l++) in.lane_addr[l] = cluster_addr(l % 4, base + 8 * l);
  issue_and_wait(0, in);
  in = new_instr(0, OpAtomic, 2);
  in.amo = AmoFMax;
  for (int l = 0; l < Lanes; l++) in.lane_addr[l] = cluster_addr(0, base + 2048 + 4 * l);
  issue_and_wait(0, in);
  in = new_instr(0, OpAtomic, 3);
  in.amo = AmoAdd;
  for (int l = 0; l < Lanes; l++)
    in.lane_addr[l] = cluster_addr(0, base + 2048 + 8 * l + 4 * (l % 2));
  issue_and_wait(0, in);

  // Local port range errors
  if (MemWords < (1 << WordOffsetW)) begin
    tb_note("local port range errors");
    req = bank_sweep_local(base / 4, 1'b0);
    req.word[4] = WordOffsetW'(MemWords + 4);
    req.word[2] = WordOffsetW'((1 << WordOffsetW) - 1);
    local_and_wait(0, req);
    check_error_log("local read out of range");
    clear_error_log();
    req.write = 1'b1;
    local_and_wait(0, req);
    check_error_log("local write out of range");
    clear_error_log();
  end

  // Stores counted into a transaction barrier and barrier updates
  tb_note("barrier-counted stores and barrier updates");
  in = new_instr(0, OpStore, 2);
  in.data = random_beats();
  for (int l = 0; l < Lanes; l++) in.lane_addr[l] = cluster_addr(0, base + 3072 + 4 * l);
  in.txbar_en = 1'b1;
  in.txbar = OffsetW'(base + 4000);
  issue_and_wait(0, in);
  wait_idle(1000, 50);
  check_error_log("barrier-counted store");
  clear_error_log();
  in.txbar = OffsetW'(base + 4004);
  in.warp  = WarpW'(next_warp[0]++ % Warps);
  issue_and_wait(0, in);
  wait_idle(1000, 50);
  check_error_log("barrier-counted store with a misaligned barrier");
  clear_error_log();
  in = new_instr(0, OpTxbarExpect, 0);
  in.addr = cluster_addr(0, base + 4000);
  in.bytes = 128;
  issue_and_wait(0, in);
  wait_idle(1000, 50);
  check_error_log("txbar.expect");
  clear_error_log();
  in = new_instr(0, OpTxbarArrive, 0);
  in.addr = cluster_addr(0, base + 4001);
  issue_and_wait(0, in);
  wait_idle(1000, 50);
  check_error_log("txbar.arrive on a misaligned barrier");
  clear_error_log();

  // Synchronization instructions, each completing with one beat
  tb_note("synchronization instructions");
  for (int op = OpTxbarWait; op <= OpCbarWait; op++) begin
    // Barrier waits and copies have tests of their own with barriers and data set up for them
    if (op inside {OpTxbarWait, OpBulk}) continue;
    for (int scope = 0; scope < 3; scope++) begin
      in = new_instr(0, op_e'(op), 0);
      in.scope = scope_e'(scope);
      in.addr = cluster_addr(0, base);
      in.rank_mask = 16'h1;
      in.bytes = 256;
      // Wait on a phase that has already passed, so a cluster-barrier wait completes at once
      in.phase = 1'b1;
      issue_and_wait(0, in);
    end
  end
  wait_idle(1000, 50);
  check_error_log("after synchronization instructions");
  check_all_memory();
endtask

// Clusters of several sizes side by side, one member with a map into another cluster
task automatic test_clusters();
  int unsigned order[$];
  int unsigned sizes[$];
  int unsigned next = 0;
  int unsigned pattern[3] = '{4, 2, 1};
  int unsigned rogue;
  for (int sm = 0; sm < Sms; sm++) order.push_back(sm);
  order.shuffle();
  rogue = order[Sms-1];
  while (next < Sms - 1) begin
    int unsigned size = pattern[sizes.size()%3];
    while (size > Sms - 1 - next) size /= 2;
    sizes.push_back(size);
    next += size;
  end
  next = 0;
  foreach (sizes[c]) begin
    int unsigned members[$];
    logic [7:0] id = 8'(16 * c + $urandom_range(15));
    for (int r = 0; r < sizes[c]; r++) members.push_back(order[next+r]);
    next += sizes[c];
    tb_note($sformatf("cluster %0d on %p", id, members));
    launch_cluster(id, members);
  end

  // The last SM believes it has a rank 1, which lives in the first cluster
  tb_note($sformatf(
          "cluster 255 on SM %0d with rank 1 mapped to SM %0d of another cluster", rogue, order[0]
          ));
  write_block_cfg(rogue, block_cfg_value(1'b1, 64, 2, 0, 8'hff));
  write_rank_map(rogue, 0, {24'h0, 4'(order[0]), 4'(rogue)});
  write_rank_map(rogue, 1, 32'h0);
  do_launch(8'hff);
  run_random(120, 0, 30, 1'b1, 60000);
endtask

// Launch refusals and the state they leave
task automatic test_launch();
  int unsigned last = Sms - 1;
  int unsigned second = (Sms > 2) ? 1 : 0;
  instr_t in;

  // Nobody marked
  tb_note("launch with no SM marked");
  do_launch(8'h09);
  check_error_log("launch with nobody marked");
  clear_error_log();

  // A load from an SM that was never launched fails its rank check
  issue_and_wait(last, one_lane(last, OpLoad, 2, 0, 0));

  // First cluster
  if (second != 0) launch_cluster(8'h05, '{0, second});
  else launch_cluster(8'h05, '{0});
  apb_expect(reg_block_state(0), {12'h0, 4'h0, 8'h05, 6'h0, 2'b11}, "BLOCK_STATE(0)");
  apb_expect(reg_block_cfg(0), block_cfg[0], "BLOCK_CFG(0) after launch");

  // A cluster id that is already live
  tb_note("launch of an id that is live");
  write_block_cfg(last, block_cfg_value(1'b1, 4, 1, 0, 8'h05));
  write_rank_map(last, 0, {28'h0, 4'(last)});
  do_launch(8'h05);
  check_error_log("launch of a live id");
  clear_error_log();
  apb_expect(reg_block_state(last), 32'h2, "BLOCK_STATE of the refused SM");
  apb_expect(reg_block_cfg(last), block_cfg[last], "BLOCK_CFG of the refused SM");

  // A marked SM that is live
  tb_note("launch onto a live SM");
  write_block_cfg(second, block_cfg_value(1'b1, 4, 2, 1, 8'h07));
  write_block_cfg(last, block_cfg_value(1'b1, 4, 2, 0, 8'h07));
  write_rank_map(last, 0, {24'h0, 4'(second), 4'(last)});
  do_launch(8'h07);
  check_error_log("launch onto a live SM");
  clear_error_log();
  apb_expect(reg_block_state(second), {12'h0, 4'(node[second].rank), 8'h05, 6'h0, 2'b11},
             "BLOCK_STATE of the live SM");

  // Unmark the live SM and launch the rest
  tb_note("launch after the conflict is removed");
  write_block_cfg(second, block_cfg_value(1'b0, 4, 2, 1, 8'h07));
  write_block_cfg(last, block_cfg_value(1'b1, 4, 1, 0, 8'h07));
  do_launch(8'h07);
  check_error_log("after a good launch");
  for (int sm = 0; sm < Sms; sm++) begin
    apb_expect(reg_block_state(sm), {
               12'h0, 4'(node[sm].rank), 8'(node[sm].cluster), 6'h0, 1'b1, node[sm].live},
               $sformatf("BLOCK_STATE(%0d)", sm));
    apb_expect(reg_block_cfg(sm), block_cfg[sm], $sformatf("BLOCK_CFG(%0d)", sm));
  end

  // Both clusters serve their members
  in = one_lane(0, OpStore, 2, 0, 64, 32'h0505_0505);
  issue_and_wait(0, in);
  in = one_lane(last, OpStore, 2, 0, 128, 32'h0707_0707);
  issue_and_wait(last, in);
  issue_and_wait(0, one_lane(0, OpLoad, 2, 0, 64));
  issue_and_wait(last, one_lane(last, OpLoad, 2, 0, 128));
  if (second != 0) issue_and_wait(second, one_lane(second, OpLoad, 2, 0, 64));
  wait_idle(2000);
  check_error_log("after traffic in both clusters");
  check_all_memory();
endtask

// Random traffic with backpressure on every port
task automatic test_backpressure();
  launch_all(1'b1);
  for (int sm = 0; sm < Sms; sm++) begin
    issue_gap_max[sm]      = $urandom_range(6);
    beat_bubble_pct[sm]    = 30;
    wrsp_ready_pct[sm]     = $urandom_range(40, 10);
    lmem_gap_max[sm]       = $urandom_range(6);
    lmem_rsp_ready_pct[sm] = $urandom_range(40, 10);
  end
  l1_delay_max = 20;
  run_random(100, 2, 60, 1'b1, 100000);
endtask

// Reset in mid-traffic, then requests waiting on the first ready cycle
task automatic test_reset();
  longint unsigned first_issue[Sms];
  longint unsigned first_local[Sms];
  launch_all(1'b1);
  for (int sm = 0; sm < Sms; sm++) begin
    for (int i = 0; i < 200; i++) begin
      issue_q[sm].push_back(random_instr(sm, 2));
      lmem_q[sm].push_back(random_local(sm, Sms * RegionBytes / 4, RegionBytes / 4, 0));
    end
  end
  repeat ($urandom_range(600, 200)) @(posedge clk);
  tb_note("reset in mid-traffic");
  reset_dut($urandom_range(5, 1));

  // Launch during the sweep and hold requests valid for its end
  launch_all(1'b1);
  for (int sm = 0; sm < Sms; sm++) begin
    instr_t in = new_instr(sm, OpLoad, 2);
    first_issue[sm] = 0;
    first_local[sm] = 0;
    for (int l = 0; l < Lanes; l++)
    in.lane_addr[l] = cluster_addr(l % node[sm].size, region_base(sm) + 4 * l);
    issue_q[sm].push_back(in);
    in = new_instr(sm, OpStore, 2);
    in.data = random_beats();
    for (int l = 0; l < Lanes; l++)
    in.lane_addr[l] = cluster_addr(node[sm].rank, region_base(sm) + 4 * l);
    issue_q[sm].push_back(in);
    in.op   = OpLoad;
    in.warp = WarpW'(next_warp[sm]++ % Warps);
    issue_q[sm].push_back(in);
    lmem_q[sm].push_back(bank_sweep_local(0, 1'b0));
  end
  while (cycle < reset_release_cycle + Rows + SweepSlack) begin
    @(posedge clk);
    for (int sm = 0; sm < Sms; sm++) begin
      if (first_issue[sm] == 0 && issue_valid[sm] && issue_ready[sm]) first_issue[sm] = cycle;
      if (first_local[sm] == 0 && lmem_req_valid[sm] && lmem_req_ready[sm]) first_local[sm] = cycle;
    end
  end
  for (int sm = 0; sm < Sms; sm++) begin
    if (first_issue[sm] == 0 || first_local[sm] == 0) begin
      tb_error($sformatf(
               "SM %0d: no request taken within %0d cycles of reset (sweep %0d)",
               sm,
               Rows + SweepSlack,
               Rows
               ));
    end else if (sm == 0) begin
      tb_note($sformatf(
              "first issue beat taken %0d cycles and first local request %0d cycles after reset",
              first_issue[sm] - reset_release_cycle,
              first_local[sm] - reset_release_cycle
              ));
    end
  end
  wait_sweep();
  wait_idle(5000);
  run_random(80, 2, 50, 1'b1, 60000);
endtask

// Random mixed traffic, also run from random initial state
task automatic test_random();
  launch_all(1'b1);
  for (int sm = 0; sm < Sms; sm++) begin
    issue_gap_max[sm]      = $urandom_range(2);
    wrsp_ready_pct[sm]     = $urandom_range(100, 60);
    lmem_gap_max[sm]       = $urandom_range(3);
    lmem_rsp_ready_pct[sm] = $urandom_range(100, 60);
  end
  run_random(200, 2, 50, 1'b1, 100000);
endtask

// Every integer function at both widths, same-word lanes, CAS sectors and floating point
task automatic test_atomics();
  int unsigned base = region_base(0);
  int unsigned ranks[$];
  launch_all(1'b0);
  ranks.push_back(node[0].rank);
  if (node[0].size > 1) ranks.push_back(1 - node[0].rank);

  // Each function on distinct words: set, operate, read back
  tb_note("integer functions on distinct words");
  foreach (ranks[r]) begin
    foreach (IntAmos[f]) begin
      for (int size = 2; size <= 3; size++) begin
        int unsigned bytes = 1 << size;
        int unsigned start = base + (f * 2 + size - 2) * 256;
        instr_t store = new_instr(0, OpStore, size);
        instr_t atomic = new_instr(0, OpAtomic, size);
        instr_t load;
        store.data  = random_beats();
        atomic.data = random_beats();
        atomic.amo  = IntAmos[f];
        for (int l = 0; l < Lanes; l++) begin
          store.lane_addr[l]  = cluster_addr(ranks[r], start + (l % (256 / bytes)) * bytes);
          atomic.lane_addr[l] = store.lane_addr[l];
          if (l % 3 == 0) store.data[0][l] = atomic.data[0][l];
          if (l % 3 == 0 && size == 3) store.data[1][l] = atomic.data[1][l];
        end
        load = store;
        load.op = OpLoad;
        load.warp = WarpW'(next_warp[0]++ % Warps);
        issue_q[0].push_back(store);
        issue_q[0].push_back(atomic);
        issue_q[0].push_back(load);
      end
    end
  end
  wait_idle(20000, 20);

  // Thirty-two lanes on one word return 0 to 31 and leave 32
  tb_note("thirty-two lanes on one word");
  foreach (ranks[r]) begin
    for (int size = 2; size <= 3; size++) begin
      instr_t atomic = new_instr(0, OpAtomic, size);
      atomic.amo = AmoAdd;
      for (int l = 0; l < Lanes; l++) begin
        atomic.lane_addr[l] = cluster_addr(ranks[r], base + 8192 + 64 * size);
        atomic.data[0][l]   = 1;
      end
      issue_and_wait(0, atomic);
      for (int l = 0; l < Lanes; l++) begin
        if (wseen[0][atomic.warp].data[0][l] != l) begin
          tb_error($sformatf(
                   "same-word add lane %0d returned %0d", l, wseen[0][atomic.warp].data[0][l]));
        end
      end
      begin
        instr_t load = one_lane(0, OpLoad, size, ranks[r], base + 8192 + 64 * size);
        issue_and_wait(0, load);
        if (wseen[0][load.warp].data[0][0] != 32 || (size == 3 && wseen[0][load.warp].data[1][0] != 0)) begin
          tb_error("same-word add did not leave 32");
        end
      end
      for (int f = 0; f < 10; f++) begin
        atomic = new_instr(0, OpAtomic, size);
        atomic.data = random_beats();
        atomic.amo = IntAmos[f];
        for (int l = 0; l < Lanes; l++)
        atomic.lane_addr[l] = cluster_addr(ranks[r], base + 8192 + 64 * size);
        issue_q[0].push_back(atomic);
      end
    end
  end
  wait_idle(20000, 20);

  // CAS on every word of a sector, half of the compares matching
  tb_note("CAS across whole sectors");
  foreach (ranks[r]) begin
    for (int size = 2; size <= 3; size++) begin
      int unsigned bytes = 1 << size;
      int unsigned start = base + 9216 + 512 * size;
      instr_t store = new_instr(0, OpStore, size);
      instr_t cas = new_instr(0, OpAtomic, size);
      instr_t load;
      store.data = random_beats();
      cas.data = random_beats();
      cas.amo = AmoCas;
      for (int l = 0; l < Lanes; l++) begin
        store.lane_addr[l] = cluster_addr(ranks[r], start + l * bytes);
        cas.lane_addr[l]   = store.lane_addr[l];
        if (l % 2 == 0) begin
          cas.data[0][l] = store.data[0][l];
          if (size == 3) cas.data[1][l] = store.data[1][l];
        end
      end
      load = store;
      load.op = OpLoad;
      load.warp = WarpW'(next_warp[0]++ % Warps);
      issue_q[0].push_back(store);
      issue_q[0].push_back(cas);
      issue_q[0].push_back(load);
    end
  end
  wait_idle(20000, 20);

  // Floating point on chosen values, then random bit patterns
  tb_note("floating-point functions");
  begin
    logic [31:0] fp_cases[16][2] = '{
        '{32'h3f80_0000, 32'h3380_0000},  // 1 + 2^-24 ties to even
        '{32'h3f80_0000, 32'h3400_0000},
        '{32'h3f80_0001, 32'h3380_0000},
        '{32'h7f7f_ffff, 32'h7f7f_ffff},
        '{32'h0000_0001, 32'h8000_0003},
        '{32'h8000_0000, 32'h8000_0000},
        '{32'h8000_0000, 32'h0000_0000},
        '{32'h3f80_0000, 32'hbf80_0000},
        '{32'h7f80_0000, 32'hff80_0000},
        '{32'h7fa0_0000, 32'h3f80_0000},
        '{32'hff80_0000, 32'h7fc0_0001},
        '{32'h0080_0000, 32'h8000_0001},
        '{32'h3c00_3c00, 32'h0001_8001},
        '{32'h7bff_fbff, 32'h7bff_fbff},
        '{32'h3f80_bf80, 32'h3b80_bb80},
        '{32'h7c00_fc00, 32'hfc00_7c00}
    };
    for (int f = 0; f < 5; f++) begin
      instr_t store = new_instr(0, OpStore, 2);
      instr_t atomic = new_instr(0, OpAtomic, 2);
      instr_t load;
      atomic.amo = FpAmos[f];
      for (int l = 0; l < Lanes; l++) begin
        int unsigned pick = l % 16;
        store.lane_addr[l] = cluster_addr(ranks[l%ranks.size()], base + 12288 + 128 * f + 4 * l);
        atomic.lane_addr[l] = store.lane_addr[l];
        store.data[0][l] = (l < 16) ? fp_cases[pick][0] : $urandom;
        atomic.data[0][l] = (l < 16) ? fp_cases[pick][1] : $urandom;
        if (l >= 24) store.data[0][l] = fp_cases[pick][1];
      end
      load = store;
      load.op = OpLoad;
      load.warp = WarpW'(next_warp[0]++ % Warps);
      issue_q[0].push_back(store);
      issue_q[0].push_back(atomic);
      issue_q[0].push_back(load);
    end
  end
  wait_idle(20000, 20);

  // Directed binary32 sums checked against hand-computed results
  if (Cfg.fpamo) begin
    logic [31:0] sums[3][3] = '{
        '{32'h3f80_0000, 32'h3380_0000, 32'h3f80_0000},
        '{32'h3f80_0000, 32'h3440_0000, 32'h3f80_0002},
        '{32'h8000_0000, 32'h8000_0000, 32'h8000_0000}
    };
    for (int i = 0; i < 3; i++) begin
      issue_and_wait(0, one_lane(0, OpStore, 2, node[0].rank, base + 14336 + 4 * i, 64'(sums[i][0])
                     ));
      begin
        instr_t atomic = one_lane(
            0, OpAtomic, 2, node[0].rank, base + 14336 + 4 * i, 64'(sums[i][1])
        );
        atomic.amo = AmoFAdd;
        issue_and_wait(0, atomic);
      end
      begin
        instr_t load = one_lane(0, OpLoad, 2, node[0].rank, base + 14336 + 4 * i);
        issue_and_wait(0, load);
        if (wseen[0][load.warp].data[0][0] != sums[i][2]) begin
          tb_error($sformatf(
                   "%h + %h gave %h, expected %h",
                   sums[i][0],
                   sums[i][1],
                   wseen[0][load.warp].data[0][0],
                   sums[i][2]
                   ));
        end
      end
    end
  end
  check_all_memory();
endtask

// Requests from different SMs meeting on one word
task automatic test_conflicts();
  int unsigned a;
  int unsigned b;
  int unsigned base;
  int unsigned rank_b;
  if (Sms < 2) return;
  launch_all(1'b0);
  a = node[0].rank_map[1];
  b = node[0].rank_map[0];
  rank_b = 0;
  if (node[0].size < 2) begin
    tb_note("no cluster of two SMs in this build");
    return;
  end
  a = node[0].rank_map[0];
  b = node[0].rank_map[1];
  rank_b = 1;
  base = region_base(a);

  // Remote CAS against a local store, the store presented at staggered cycles
  tb_note($sformatf("remote CAS from SM %0d against local stores on SM %0d", a, b));
  for (int i = 0; i < 32; i++) begin
    int unsigned word = base / 4 + i;
    int delay = i - 16;
    logic [31:0] initial_value = 32'h1000_0000 + i;
    logic [31:0] swap = 32'h2000_0000 + i;
    logic [31:0] local_value = 32'h3000_0000 + i;
    instr_t cas;
    lmem_req_t req;
    logic [31:0] old;
    issue_and_wait(a, one_lane(a, OpStore, 2, rank_b, word * 4, 64'(initial_value)));
    wait_idle(2000, 50);
    ref_share_word(b, word);
    cas = one_lane(a, OpAtomic, 2, rank_b, word * 4, 64'(initial_value));
    cas.amo = AmoCas;
    cas.data[1][0] = swap;
    req = bank_sweep_local(word, 1'b1);
    req.active = 1;
    req.data[0] = local_value;
    if (delay < 0) begin
      lmem_q[b].push_back(req);
      repeat (-delay) @(posedge clk);
      issue_q[a].push_back(cas);
    end else begin
      issue_q[a].push_back(cas);
      repeat (delay) @(posedge clk);
      lmem_q[b].push_back(req);
    end
    wait_idle(2000, 50);
    old = wseen[a][cas.warp].data[0][0];
    lmem_capture = 1'b1;
    req.write = 1'b0;
    local_and_wait(b, req);
    lmem_capture = 1'b0;
    if (old != initial_value && old != local_value) begin
      tb_error($sformatf(
               "CAS at offset %h returned %h, expected %h or %h",
               word * 4,
               old,
               initial_value,
               local_value
               ));
    end
    if (lmem_seen[b].size() == 0 || lmem_seen[b][$].data[0] != local_value) begin
      tb_error($sformatf(
               "CAS and local store at offset %h left %h, expected the local %h",
               word * 4,
               lmem_seen[b].size() ? lmem_seen[b][$].data[0] : 0,
               local_value
               ));
    end
    lmem_seen[b].delete();
    ref_unshare_word(b, word, local_value);
  end

  // Remote 64-bit store against an own-rank 64-bit add
  tb_note($sformatf("64-bit stores from SM %0d against own-rank adds on SM %0d", a, b));
  for (int i = 0; i < 32; i++) begin
    int unsigned offset = base + 256 + 8 * i;
    int delay = i - 16;
    logic [63:0] initial_value = {32'h0fff_ffff, 32'hffff_fff0 + i};
    logic [63:0] stored = {32'h4000_0000 + i, 32'hffff_ffff};
    logic [63:0] addend = 64'h1_0000_0001;
    logic [63:0] old;
    logic [63:0] final_value;
    instr_t add;
    instr_t load;
    issue_and_wait(b, one_lane(b, OpStore, 3, node[b].rank, offset, initial_value));
    wait_idle(2000, 50);
    ref_share_word(b, offset / 4);
    ref_share_word(b, offset / 4 + 1);
    add = one_lane(b, OpAtomic, 3, node[b].rank, offset, addend);
    add.amo = AmoAdd;
    if (delay < 0) begin
      issue_q[a].push_back(one_lane(a, OpStore, 3, rank_b, offset, stored));
      repeat (-delay) @(posedge clk);
      issue_q[b].push_back(add);
    end else begin
      issue_q[b].push_back(add);
      repeat (delay) @(posedge clk);
      issue_q[a].push_back(one_lane(a, OpStore, 3, rank_b, offset, stored));
    end
    wait_idle(2000, 50);
    old  = {wseen[b][add.warp].data[1][0], wseen[b][add.warp].data[0][0]};
    load = one_lane(b, OpLoad, 3, node[b].rank, offset);
    issue_and_wait(b, load);
    final_value = {wseen[b][load.warp].data[1][0], wseen[b][load.warp].data[0][0]};
    if (!((old == initial_value && final_value == stored) ||
          (old == stored && final_value == stored + addend))) begin
      tb_error($sformatf(
               "64-bit store %h and add %h on %h: add returned %h and left %h",
               stored,
               addend,
               initial_value,
               old,
               final_value
               ));
    end
    ref_unshare_word(b, offset / 4, final_value[31:0]);
    ref_unshare_word(b, offset / 4 + 1, final_value[63:32]);
  end

  // One local write with two lanes on one word is one access: a remote load sees the old
  // value or the higher lane's, never the lower lane's
  tb_note($sformatf("remote loads from SM %0d against two-lane local writes on SM %0d", a, b));
  for (int i = 0; i < 16; i++) begin
    int unsigned word = base / 4 + 160 + i;
    logic [31:0] old_value = 32'h5000_0000 + i;
    logic [31:0] lower = 32'h6000_0000 + i;
    logic [31:0] higher = 32'h7000_0000 + i;
    lmem_req_t req = bank_sweep_local(word, 1'b1);
    instr_t loads[4];
    req.active  = 1;
    req.data[0] = old_value;
    local_and_wait(b, req);
    wait_idle(2000, 20);
    req.active  = 32'h0000_0021;
    req.word[5] = WordOffsetW'(word);
    req.data[0] = lower;
    req.data[5] = higher;
    ref_share_word(b, word);
    foreach (loads[k]) begin
      loads[k] = one_lane(a, OpLoad, 2, rank_b, word * 4);
      issue_q[a].push_back(loads[k]);
    end
    repeat (i % 8) @(posedge clk);
    lmem_q[b].push_back(req);
    wait_idle(2000, 20);
    foreach (loads[k]) begin
      logic [31:0] seen = wseen[a][loads[k].warp].data[0][0];
      if (seen != old_value && seen != higher) begin
        tb_error($sformatf(
                 "load of offset %h during a two-lane local write returned %h, expected %h or %h",
                 word * 4,
                 seen,
                 old_value,
                 higher
                 ));
      end
    end
    ref_unshare_word(b, word, higher);
  end

  // Sub-word stores from two SMs to different bytes of one word
  tb_note("sub-word stores from two SMs into one word");
  for (int i = 0; i < 16; i++) begin
    int unsigned word = base / 4 + 128 + i;
    lmem_req_t   req = bank_sweep_local(word, 1'b1);
    req.active = 1;
    req.byte_en[0] = 4'b1100;
    req.data[0] = 32'hbbaa_0000 + i;
    issue_q[a].push_back(one_lane(a, OpStore, 0, rank_b, word * 4, 64'(8'h11 + i)));
    repeat (i % 8) @(posedge clk);
    lmem_q[b].push_back(req);
    wait_idle(2000, 20);
  end
  check_all_memory();
endtask

// Uncontended 128-byte load latency
task automatic test_latency();
  longint unsigned worst = 0;
  int unsigned pairs[$][2];
  launch_all(1'b0);
  pairs.push_back('{node[0].rank_map[0], node[0].rank_map[1]});
  pairs.push_back('{node[0].rank_map[node[0].size-1], node[0].rank_map[0]});
  foreach (pairs[p]) begin
    int unsigned source = pairs[p][0];
    int unsigned target_rank = 0;
    for (int r = 0; r < node[source].size; r++)
    if (node[source].rank_map[r] == pairs[p][1]) target_rank = r;
    for (int i = 0; i < 8; i++) begin
      instr_t in = new_instr(source, OpLoad, 2);
      for (int l = 0; l < Lanes; l++)
      in.lane_addr[l] = cluster_addr(target_rank, region_base(source) + 128 * i + 4 * l);
      tb_clear_stats();
      issue_and_wait(source, in);
      if (latency_max > worst) worst = latency_max;
      repeat (20) @(posedge clk);
    end
  end
  $display(
      "MEASURE latency_ld128 %s: %0d cycles from command beat to last response beat (target 30)",
      config_name, worst);
  if (worst > 30) tb_error($sformatf("128-byte load latency %0d cycles, target 30", worst));
endtask

// Stores of 128 bytes at bank-conflict-free offsets, with local traffic on half the bank cycles
task automatic run_store_throughput(string name, bit permutation, int unsigned target_percent);
  int unsigned destination[Sms];
  int unsigned per_sm = 1800;
  int unsigned window = 6000;
  int unsigned shift = $urandom_range(Sms - 1, 1);
  longint unsigned window_start;
  longint unsigned window_end;
  longint unsigned bytes_start[Sms];
  real worst = 100.0;
  real total = 0.0;
  int unsigned members[$];
  for (int sm = 0; sm < Sms; sm++) members.push_back(sm);
  launch_cluster(8'h40, members);
  for (int sm = 0; sm < Sms; sm++) destination[sm] = (sm + shift) % Sms;
  for (int sm = 0; sm < Sms; sm++) begin
    for (int i = 0; i < per_sm; i++) begin
      instr_t in = new_instr(sm, OpStore, 2);
      int unsigned target = permutation ? destination[sm] : (sm + 1 + $urandom_range(
          Sms - 2
      )) % Sms;
      int unsigned start = region_base(sm) + 128 * $urandom_range(RegionBytes / 128 - 1);
      in.data = random_beats();
      for (int l = 0; l < Lanes; l++) in.lane_addr[l] = cluster_addr(target, start + 4 * l);
      issue_q[sm].push_back(in);
    end
    lmem_gap_min[sm] = 1;
    lmem_gap_max[sm] = 1;
    for (int i = 0; i < per_sm * 3; i++) begin
      lmem_q[sm].push_back(bank_sweep_local(
                           Sms * RegionBytes / 4 + 32 * $urandom_range(RegionBytes / 128 - 1), 1'b1
                           ));
    end
  end
  tb_clear_stats();
  repeat (400) @(posedge clk);
  window_start = cycle;
  for (int sm = 0; sm < Sms; sm++) bytes_start[sm] = store_bytes[sm];
  repeat (window) @(posedge clk);
  window_end = cycle;
  for (int sm = 0; sm < Sms; sm++) begin
    real rate = 100.0 * real'(store_bytes[sm] - bytes_start[sm]) / (32.0 * real'(window_end - window_start));
    if (rate < worst) worst = rate;
    total += rate;
    if (issue_q[sm].size() == 0)
      tb_error($sformatf("SM %0d ran out of stores inside the window", sm));
  end
  $display(
      "MEASURE %s %s: worst SM %0.1f%%, mean %0.1f%% of 32 B/cycle over %0d cycles (target %0d%%)",
      name, config_name, worst, total / Sms, window, target_percent);
  if (worst < real'(target_percent)) begin
    tb_error($sformatf("%s throughput %0.1f%%, target %0d%%", name, worst, target_percent));
  end
  for (int sm = 0; sm < Sms; sm++) lmem_q[sm].delete();
  wait_idle(100000);
  check_all_memory();
endtask

task automatic test_alltoall();
  run_store_throughput("alltoall_store128", 1'b0, 75);
endtask

task automatic test_permutation();
  run_store_throughput("permutation_store128", 1'b1, 90);
endtask

// Remote load words delivered by one SM while its local port saturates every bank
task automatic test_share();
  int unsigned members[$];
  int unsigned shares [2] = '{4, 2};
  for (int sm = 0; sm < Sms; sm++) members.push_back(sm);
  launch_cluster(8'h41, members);
  foreach (shares[s]) begin
    real worst = 1.0e9;
    real total;
    real expected = real'(Cfg.banks) * 1000.0 * real'(shares[s]) / 16.0;
    apb_write(RegRemoteShare, shares[s]);
    // One-flit loads, so delivered words are counted in steps of eight
    for (int sm = 1; sm < Sms; sm++) begin
      for (int i = 0; i < 800; i++) begin
        instr_t in = new_instr(sm, OpLoad, 2);
        int unsigned start = region_base(sm) + 32 * $urandom_range(RegionBytes / 32 - 1);
        in.active = 32'h0000_00ff;
        for (int l = 0; l < Lanes; l++) in.lane_addr[l] = cluster_addr(0, start + 4 * (l % 8));
        issue_q[sm].push_back(in);
      end
    end
    for (int i = 0; i < 6000; i++) begin
      lmem_q[0].push_back(
          bank_sweep_local(
          Sms * RegionBytes / 4 + 32 * $urandom_range(RegionBytes / 128 - 1), $urandom_range(1)));
    end
    tb_clear_stats();
    repeat (500) @(posedge clk);
    total = 0;
    for (int window = 0; window < 3; window++) begin
      longint unsigned words = load_words_from[0];
      longint unsigned local_count = lmem_accepted[0];
      repeat (1000) @(posedge clk);
      words = load_words_from[0] - words;
      if (real'(words) < worst) worst = real'(words);
      total += real'(words);
      tb_note($sformatf(
              "share %0d/16 window %0d: %0d remote words, %0d local warps",
              shares[s],
              window,
              words,
              lmem_accepted[0] - local_count
              ));
    end
    $display(
        "MEASURE remote_share_%0d %s: worst window %0d, mean %0d remote words per 1000 cycles (target %0d)",
        shares[s], config_name, longint'(worst), longint'(total / 3.0), longint'(expected));
    if (worst < expected) begin
      tb_error($sformatf(
               "remote share %0d/16: %0d words per window, target %0d",
               shares[s],
               longint'(worst),
               longint'(expected)
               ));
    end
    for (int sm = 0; sm < Sms; sm++) begin
      issue_q[sm].delete();
      lmem_q[sm].delete();
    end
    wait_idle(100000, 50);
  end
endtask

// One process per test, started once reset and the sweep are done
`define IMD_TB_TEST(name) \
  initial begin \
    wait (test_go); \
    if (test_to_run == `"name`") begin \
      test_found = 1'b1; \
      test_``name(); \
      test_done = 1'b1; \
    end \
  end

`IMD_TB_TEST(smoke)
`IMD_TB_TEST(regs)
`IMD_TB_TEST(sizes)
`IMD_TB_TEST(shapes)
`IMD_TB_TEST(local_order)
`IMD_TB_TEST(local_remote)
`IMD_TB_TEST(ecc)
`IMD_TB_TEST(errors)
`IMD_TB_TEST(clusters)
`IMD_TB_TEST(launch)
`IMD_TB_TEST(backpressure)
`IMD_TB_TEST(reset)
`IMD_TB_TEST(random)
`IMD_TB_TEST(atomics)
`IMD_TB_TEST(conflicts)
`IMD_TB_TEST(latency)
`IMD_TB_TEST(alltoall)
`IMD_TB_TEST(permutation)
`IMD_TB_TEST(share)
