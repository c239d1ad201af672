// Bulk copy tests, included in imd_tb_top

// Expected status of a copy, checked in the specification's order
function automatic status_e bulk_expect(int unsigned sm, instr_t in);
  int unsigned target = in.addr[OffsetW-1:0];
  if (!Cfg.mcast && $countones(in.rank_mask) > 1) return StUnsupported;
  if (in.rank_mask == '0 || in.bytes == 0 || in.bytes > 65536 || in.source_offset % 16 != 0 ||
      target % 16 != 0 || in.bytes % 16 != 0 || (in.txbar_en && in.txbar % 8 != 0)) begin
    return StBulkArgs;
  end
  for (int r = 0; r < MaxSms; r++) if (in.rank_mask[r] && r >= node[sm].size) return StRank;
  if (in.source_offset + in.bytes > MemBytes || target + in.bytes > MemBytes ||
      (in.txbar_en && in.txbar + 8 > MemBytes)) begin
    return StRange;
  end
  return StOk;
endfunction

// Apply a completed copy to the memory images, reading the whole source first
function automatic void ref_bulk_copy(int unsigned sm, instr_t in);
  logic [31:0] words[$];
  int unsigned target = in.addr[OffsetW-1:0] / 4;
  for (int w = 0; w < in.bytes / 4; w++) words.push_back(mem[sm][in.source_offset/4+w]);
  for (int r = 0; r < MaxSms; r++) begin
    if (in.rank_mask[r]) begin
      foreach (words[w]) bank_write(node[sm].rank_map[r], target + w, words[w]);
    end
  end
endfunction

function automatic instr_t bulk_instr(int unsigned sm, logic [MaxSms-1:0] mask, int unsigned source,
                                      int unsigned target, int unsigned bytes);
  instr_t in = new_instr(sm, OpBulk, 0);
  in.active        = '0;
  in.rank_mask     = mask;
  in.addr          = cluster_addr(0, target);
  in.source_offset = OffsetW'(source);
  in.bytes         = bytes;
  return in;
endfunction

// Issue copies one by one, each time replacing the model's answer with the copy's expected status
task automatic bulk_issue(int unsigned sm, instr_t copies[$]);
  foreach (copies[i]) begin
    status_e expected = bulk_expect(sm, copies[i]);
    issue_q[sm].push_back(copies[i]);
    while (issue_q[sm].size() != 0 || driver_busy[sm]) @(posedge clk);
    @(posedge clk);
    if (wexp[sm][copies[i].warp].op != OpBulk) begin
      tb_error($sformatf("SM %0d warp %0d: copy not recorded at issue", sm, copies[i].warp));
    end
    wexp[sm][copies[i].warp].active = '1;
    wexp[sm][copies[i].warp].status = expected;
    for (int l = 0; l < Lanes; l++) wexp[sm][copies[i].warp].lane_status[l] = expected;
  end
endtask

task automatic bulk_wait(int unsigned sm, instr_t copies[$], longint unsigned limit);
  longint unsigned start = cycle;
  foreach (copies[i]) begin
    while (wpending[sm][copies[i].warp]) begin
      @(posedge clk);
      if (cycle - start > limit) begin
        tb_error($sformatf("SM %0d warp %0d: copy not completed within %0d cycles", sm,
                           copies[i].warp, limit));
        return;
      end
    end
  end
  @(negedge clk);
  foreach (copies[i]) if (bulk_expect(sm, copies[i]) == StOk) ref_bulk_copy(sm, copies[i]);
endtask

// Fill a range of an SM's memory with random words through its local port
task automatic bulk_fill(int unsigned sm, int unsigned first_word, int unsigned words);
  for (int base = 0; base < words; base += Lanes) begin
    lmem_req_t req = '0;
    req.write = 1'b1;
    for (int l = 0; l < Lanes; l++) begin
      req.active[l]  = (base + l < words);
      req.word[l]    = WordOffsetW'(first_word + base + l);
      req.byte_en[l] = 4'hf;
      req.data[l]    = $urandom;
    end
    lmem_q[sm].push_back(req);
  end
  wait_idle(20000, 0);
endtask

function automatic logic [MaxSms-1:0] rank_bit(int unsigned rank);
  return MaxSms'(1) << rank;
endfunction

// Copies of every alignment and size, failing arguments, own rank, a ninth waiting, multicast
task automatic test_bulk();
  int unsigned size = 0;
  int unsigned sm = 0;
  int unsigned half = MemBytes / 2;
  instr_t batch[$];
  launch_all(1'b1);
  for (int s = 0; s < Sms; s++) begin
    if (node[s].size > size) begin
      size = node[s].size;
      sm   = s;
    end
  end
  tb_note($sformatf("copies from SM %0d in a cluster of %0d", sm, size));
  bulk_fill(sm, 0, half / 4);

  // Single copies over offsets and sizes
  for (int i = 0; i < 24; i++) begin
    int unsigned bytes  = 16 * $urandom_range(1, (i < 12) ? 24 : 300);
    int unsigned source = 16 * $urandom_range(0, (half - bytes) / 16);
    int unsigned target = half + 16 * $urandom_range(0, (half - bytes) / 16);
    instr_t one[$];
    one.push_back(bulk_instr(sm, rank_bit($urandom_range(size - 1)), source, target, bytes));
    bulk_issue(sm, one);
    bulk_wait(sm, one, 20000);
  end
  tb_note("single copies done");

  // Failing arguments complete at once and write nothing
  begin
    instr_t bad[$];
    bad.push_back(bulk_instr(sm, '0, 0, half, 64));
    bad.push_back(bulk_instr(sm, rank_bit(0), 0, half, 0));
    bad.push_back(bulk_instr(sm, rank_bit(0), 0, half, 24));
    bad.push_back(bulk_instr(sm, rank_bit(0), 8, half, 64));
    bad.push_back(bulk_instr(sm, rank_bit(0), 0, half + 4, 64));
    bad.push_back(bulk_instr(sm, rank_bit(0), 0, half, 65536 + 16));
    bad.push_back(bulk_instr(sm, rank_bit(size), 0, half, 64));
    bad.push_back(bulk_instr(sm, rank_bit(0), half, MemBytes - 32, 64));
    bad.push_back(bulk_instr(sm, rank_bit(0), MemBytes - 32, half, 64));
    bad.push_back(bulk_instr(sm, rank_bit(0), 0, half, 64));
    bad[$].txbar_en = 1'b1;
    bad[$].txbar    = OffsetW'(half + 4);
    // A barrier past the end can be named only where the offset field reaches past the memory
    if (MemBytes < (1 << OffsetW)) begin
      bad.push_back(bulk_instr(sm, rank_bit(0), 0, half, 64));
      bad[$].txbar_en = 1'b1;
      bad[$].txbar    = OffsetW'(MemBytes);
    end
    if (size > 1) bad.push_back(bulk_instr(sm, rank_bit(0) | rank_bit(size), 0, half, 64));
    foreach (bad[i]) begin
      instr_t one[$];
      one.push_back(bad[i]);
      if (bulk_expect(sm, bad[i]) == StOk) tb_error($sformatf("failing copy %0d expected to pass", i));
      bulk_issue(sm, one);
      bulk_wait(sm, one, 200);
    end
  end
  tb_note("failing copies done");

  // Twelve copies at once into disjoint ranges, so the ninth and later wait for a free copy
  for (int i = 0; i < 12; i++) begin
    int unsigned span = half / 12 / 16 * 16;
    int unsigned bytes = 16 * $urandom_range(1, span / 16 < 64 ? span / 16 : 64);
    batch.push_back(bulk_instr(sm, rank_bit($urandom_range(size - 1)),
                               16 * $urandom_range(0, (half - bytes) / 16), half + i * span, bytes));
  end
  bulk_issue(sm, batch);
  bulk_wait(sm, batch, 50000);
  batch.delete();
  tb_note("concurrent copies done");

  // Multicast to every rank of the cluster, with the own rank included
  if (size > 1) begin
    logic [MaxSms-1:0] all = (MaxSms'(1) << size) - 1'b1;
    for (int i = 0; i < 4; i++) begin
      int unsigned bytes  = 16 * $urandom_range(1, 200);
      int unsigned source = 16 * $urandom_range(0, (half - bytes) / 16);
      int unsigned target = half + 16 * $urandom_range(0, (half - bytes) / 16);
      instr_t one[$];
      one.push_back(bulk_instr(sm, (i == 0) ? all : (all & MaxSms'($urandom)) | rank_bit(1),
                               source, target, bytes));
      bulk_issue(sm, one);
      bulk_wait(sm, one, 20000);
    end
    tb_note("multicast copies done");
  end

  wait_idle(20000);
  check_error_log("after bulk copies");
  check_all_memory();
endtask

// Copy rate of a 16 KiB unicast to an idle SM and of a multicast to every other SM
task automatic measure_copy(string name, int unsigned sm, logic [MaxSms-1:0] mask);
  instr_t one[$];
  longint unsigned cycles;
  real rate;
  one.push_back(bulk_instr(sm, mask, 0, MemBytes / 2, 16384));
  bulk_issue(sm, one);
  bulk_wait(sm, one, 20000);
  cycles = cycle - wissue_cycle[sm][one[0].warp];
  rate = 16384.0 / real'(cycles);
  $display("MEASURE %s %s: 16384 bytes in %0d cycles, %0.1f B/cycle (target 28.8)", name,
           config_name, cycles, rate);
  if (rate < 28.8) tb_error($sformatf("%s below 0.9 flit per cycle", name));
endtask

task automatic test_bulk_rate();
  int unsigned others = 0;
  launch_all(1'b0);
  bulk_fill(0, 0, 16384 / 4);
  for (int r = 1; r < node[0].size; r++) others |= 1 << r;
  if (node[0].size > 1) measure_copy("bulk_unicast_16k", 0, rank_bit(1));
  if (Cfg.mcast && node[0].size > 2) measure_copy("bulk_multicast_16k", 0, MaxSms'(others));
  wait_idle(20000);
  check_error_log("after bulk measurements");
  check_all_memory();
endtask

`IMD_TB_TEST(bulk)
`IMD_TB_TEST(bulk_rate)
