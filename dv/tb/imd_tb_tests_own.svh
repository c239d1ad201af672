// Own-rank order with the local port, L1 handshakes through a reset, local writes after a release

// Own-rank order monitor

// A local request counts against a command beat that waited behind a busy agent when it is
// accepted within this many cycles after it
localparam int unsigned OwnWindow = 32;

int unsigned own_sm;
bit own_watch;
bit own_command_next;
int unsigned own_beats_left;
int unsigned own_flits;
longint own_agent_free;
longint own_taken;
longint own_answered;
longint own_busy_cycle;
bit own_busy_words[int unsigned];
bit own_command_words[int unsigned];
bit own_local_words[int unsigned];
longint own_same_cycle;
bit own_same_word;

// Situations seen at the ports
int unsigned own_busy;
int unsigned own_busy_local;
int unsigned own_same;
int unsigned own_same_held;
int unsigned own_same_held_word;

function automatic void own_clear_counts();
  own_busy = 0;
  own_busy_local = 0;
  own_same = 0;
  own_same_held = 0;
  own_same_held_word = 0;
endfunction

// Flits of a command beat, one per rank and 32-byte sector, and the words its own-rank lanes touch
function automatic int unsigned own_beat_flits(issue_beat_t beat, int unsigned rank,
                                               ref bit words[int unsigned]);
  bit sectors[int unsigned];
  int unsigned bytes = 1 << beat.cmd.size;
  words.delete();
  if (!(beat.cmd.op inside {OpLoad, OpStore, OpAtomic})) return 1;
  for (int l = 0; l < Lanes; l++) begin
    logic [AddrW-1:0] addr = beat.data[32*l+:AddrW];
    int unsigned lane_rank = addr[AddrW-1-:RankW];
    int unsigned offset = addr[OffsetW-1:0];
    if (!beat.cmd.active[l]) continue;
    sectors[(lane_rank << OffsetW) | (offset / 32)] = 1'b1;
    if (lane_rank != rank) continue;
    for (int unsigned w = offset / 4; w <= (offset + bytes - 1) / 4; w++) words[w] = 1'b1;
  end
  return sectors.size();
endfunction

always @(posedge clk) begin
  if (!rst_n || !own_watch) begin
    own_command_next = 1'b1;
    own_beats_left = 0;
    own_agent_free = 0;
    own_taken = 0;
    own_answered = 0;
    own_busy_cycle = -1000;
    own_same_cycle = -1000;
  end else begin
    automatic int unsigned sm = own_sm;
    automatic bit local_take = lmem_req_valid[sm] && lmem_req_ready[sm];
    automatic bit local_waiting = own_taken > own_answered;

    // Words of the local request taken in this cycle
    own_local_words.delete();
    if (local_take) begin
      for (int l = 0; l < Lanes; l++) begin
        if (lmem_req[sm].active[l]) own_local_words[lmem_req[sm].word[l]] = 1'b1;
      end
    end

    // Check whether the local port holds its next request after a same-cycle acceptance
    if (own_same_cycle == longint'(cycle) - 1 && lmem_req_valid[sm] && !lmem_req_ready[sm]) begin
      own_same_held++;
      if (own_same_word) own_same_held_word++;
    end

    // Count a local request on the words of a command beat that waited behind a busy agent
    if (local_take && longint'(cycle) - own_busy_cycle <= OwnWindow) begin
      foreach (own_local_words[w]) begin
        if (own_busy_words.exists(w)) begin
          own_busy_local++;
          break;
        end
      end
    end

    // Trace the watched ports
    if (verbose && local_take) begin
      tb_note($sformatf("local %s of %0d lanes, lane 0 word %h, %0d waiting", lmem_req[sm].write ?
                        "write" : "read", $countones(lmem_req[sm].active), lmem_req[sm].word[0],
                        own_taken - own_answered));
    end
    if (verbose && lmem_req_valid[sm] && !lmem_req_ready[sm]) tb_note("local request held");

    // Classify each command beat
    if (issue_valid[sm] && issue_ready[sm]) begin
      if (own_command_next) begin
        own_flits = own_beat_flits(issue_beat[sm], node[sm].rank, own_command_words);
        if (verbose) begin
          tb_note($sformatf("command %s warp %0d, %0d flits, %0d own words, agent busy for %0d cycles",
                            issue_beat[sm].cmd.op.name(), issue_beat[sm].cmd.warp, own_flits,
                            own_command_words.size(), own_agent_free - longint'(cycle)));
        end
        own_beats_left = data_beats(issue_beat[sm].cmd.op, issue_beat[sm].cmd.amo,
                                    issue_beat[sm].cmd.size);
        if (own_command_words.size() != 0) begin
          if (longint'(cycle) < own_agent_free) begin
            own_busy++;
            own_busy_cycle = cycle;
            own_busy_words = own_command_words;
          end
          if (local_take && local_waiting) begin
            own_same++;
            own_same_cycle = cycle;
            own_same_word = 1'b0;
            foreach (own_local_words[w]) if (own_command_words.exists(w)) own_same_word = 1'b1;
          end
        end
      end else begin
        own_beats_left--;
      end
      // The agent splits one flit per cycle once an instruction's last beat is in
      own_command_next = own_beats_left == 0;
      if (own_command_next) begin
        own_agent_free = (own_agent_free > longint'(cycle)) ? own_agent_free : longint'(cycle);
        own_agent_free += own_flits;
      end
    end
    if (lmem_rsp_valid[sm] && lmem_rsp_ready[sm]) own_answered++;
    if (local_take) own_taken++;
  end
end

function automatic void own_report(string where);
  tb_note($sformatf(
          "%s: %0d own-rank command beats behind a busy agent, %0d local requests on their words; %0d local requests with an own-rank command beat in one cycle and an earlier one waiting, %0d with the port held next, %0d of them on a common word",
          where,
          own_busy,
          own_busy_local,
          own_same,
          own_same_held,
          own_same_held_word
          ));
endfunction

// Own-rank instruction builders

// Word of row k of the bank of word base, on the SM's own memory
function automatic int unsigned own_row_word(int unsigned base, int unsigned row);
  return base + Cfg.banks * row;
endfunction

// Load or store of one lane per sector, on the own rank or a peer's
function automatic instr_t own_wide(int unsigned sm, op_e op, int unsigned rank,
                                    int unsigned first_word, int unsigned lanes);
  instr_t in = new_instr(sm, op, 2);
  in.data = random_beats();
  in.active = '0;
  for (int l = 0; l < int'(lanes); l++) begin
    in.active[l] = 1'b1;
    in.lane_addr[l] = cluster_addr(rank, 4 * (first_word + 8 * l));
  end
  return in;
endfunction

// Loads, stores and atomics of a few lanes on the hot words, pairs aligned to 8 bytes
function automatic instr_t own_short(int unsigned sm, int unsigned hot[$], int unsigned rank);
  int unsigned pick = $urandom_range(99);
  op_e op = (pick < 40) ? OpLoad : (pick < 75) ? OpStore : OpAtomic;
  int unsigned size = (op == OpAtomic) ? $urandom_range(3, 2) : $urandom_range(3);
  int unsigned bytes = 1 << size;
  int unsigned lanes = $urandom_range(4, 1);
  instr_t in = new_instr(sm, op, size);
  in.data = random_beats();
  in.active = '0;
  if (op == OpAtomic) in.amo = IntAmos[$urandom_range(9)];
  for (int i = 0; i < int'(lanes); i++) begin
    int unsigned lane = $urandom_range(Lanes - 1);
    int unsigned pair = hot[$urandom_range(hot.size() - 1)] & ~1;
    in.active[lane] = 1'b1;
    in.lane_addr[lane] = cluster_addr(rank, 4 * pair + bytes * $urandom_range(8 / bytes - 1));
  end
  return in;
endfunction

// Local warp of 1 to 32 lanes on the hot words and on other rows of their banks
function automatic lmem_req_t own_local(int unsigned hot[$], int unsigned base, int unsigned rows,
                                        int unsigned lanes);
  lmem_req_t req = '0;
  req.write = $urandom_range(1);
  for (int l = 0; l < int'(lanes); l++) begin
    int unsigned lane = (lanes == Lanes) ? l : $urandom_range(Lanes - 1);
    req.active[lane] = 1'b1;
    if ($urandom_range(1)) req.word[lane] = WordOffsetW'(hot[$urandom_range(hot.size() - 1)]);
    else req.word[lane] = WordOffsetW'(own_row_word(base + $urandom_range(1), $urandom_range(rows - 1)));
    req.byte_en[lane] = ($urandom_range(2) == 0) ? 4'($urandom_range(15, 1)) : 4'hf;
    req.data[lane] = $urandom;
  end
  return req;
endfunction

function automatic int unsigned own_lanes();
  case ($urandom_range(2))
    0: return $urandom_range(4, 1);
    1: return $urandom_range(16, 5);
    default: return $urandom_range(32, 17);
  endcase
endfunction

function automatic int unsigned own_peer(int unsigned sm);
  return (node[sm].size > 1) ? (node[sm].rank + 1) % node[sm].size : node[sm].rank;
endfunction

// A load taken into the issue skid behind a busy agent, then local writes of its word
task automatic own_skid_case(int unsigned sm);
  int unsigned rank = node[sm].rank;
  int unsigned word = 'h160C;
  lmem_req_t start_value = '0;
  start_value.write = 1'b1;
  start_value.active = 1;
  start_value.word[0] = WordOffsetW'(word);
  start_value.byte_en[0] = 4'h1;
  start_value.data[0] = 32'he5;
  local_and_wait(sm, start_value);
  tb_note($sformatf("SM %0d: load of rank %0d offset 5830 behind a busy agent, local writes of word 160C after it",
                    sm, rank));
  for (int variant = 0; variant < 4; variant++) begin
    for (int delay = 0; delay < 32; delay++) begin
      instr_t first = own_wide(sm, OpLoad, own_peer(sm), 'h3000, 32);
      instr_t second;
      instr_t load;
      lmem_req_t other = '0;
      lmem_req_t hit = '0;
      longint start = cycle;

      // Two instructions ahead of the load keep the agent busy: the first is split while the
      // second waits to be split
      case (variant)
        0: second = own_wide(sm, OpLoad, own_peer(sm), 'h3400, 32);
        1: begin
          first = own_wide(sm, OpStore, own_peer(sm), 'h3000, 32);
          second = own_wide(sm, OpStore, own_peer(sm), 'h3400, 16);
        end
        2: second = own_wide(sm, OpLoad, own_peer(sm), 'h3400, 1);
        default: begin
          second = own_wide(sm, OpLoad, rank, 'h3800, 16 + delay % 17);
        end
      endcase
      load = new_instr(sm, OpLoad, 2);
      load.active = 32'h1 << 5;
      load.lane_addr[5] = cluster_addr(rank, 'h5830);
      other.write = 1'b1;
      other.active = 32'h7;
      for (int l = 0; l < 3; l++) begin
        other.word[l] = WordOffsetW'(own_row_word(word + 1 + l, 1));
        other.byte_en[l] = 4'hf;
        other.data[l] = $urandom;
      end
      hit.write = 1'b1;
      hit.active = 1;
      hit.word[0] = WordOffsetW'(word);
      hit.byte_en[0] = 4'h1;
      hit.data[0] = 32'(8'ha0 + delay);
      issue_q[sm].push_back(first);
      issue_q[sm].push_back(second);
      issue_q[sm].push_back(load);

      // Count from the edge that takes the load: a push before it presents the local request in
      // the next cycle. Odd delays write the word alone, even ones after another write.
      do @(negedge clk);
      while (!(issue_valid[sm] && issue_ready[sm] && own_command_next &&
               issue_beat[sm].cmd.warp == load.warp) && cycle - start < 5000);
      repeat (delay / 2) @(negedge clk);
      if (delay % 2 == 0) begin
        lmem_q[sm].push_back(other);
        repeat (2) @(negedge clk);
      end
      lmem_q[sm].push_back(hit);
      wait_idle(5000, 4);
    end
  end
endtask

// A wide own-rank store taken in one cycle with a local write, while an earlier read waits
task automatic own_merge_case(int unsigned sm);
  int unsigned rank = node[sm].rank;
  int unsigned word = 'h944;
  int unsigned hot[$];
  int unsigned trial = 0;
  for (int k = 0; k < 16; k++) hot.push_back(own_row_word(word, k));
  tb_note($sformatf("SM %0d: local read, then a local write and an own-rank store of word 944 in one cycle",
                    sm));
  for (int fills = 2; fills <= 7; fills++) begin
    for (int waves = 4; waves <= 16; waves *= 2) begin
      for (int pause = 0; pause <= 6; pause += 3) begin
        lmem_req_t read = '0;
        lmem_req_t write = '0;
        lmem_req_t after = '0;
        instr_t store = new_instr(sm, OpStore, 2);
        longint start;

        // Fill the target's local queue with warps whose lanes sit on rows of one bank
        for (int i = 0; i < fills; i++) begin
          lmem_req_t fill = '0;
          fill.write = $urandom_range(1);
          for (int l = 0; l < waves; l++) begin
            fill.active[l] = 1'b1;
            fill.word[l] = WordOffsetW'(hot[(l + i) % 16]);
            fill.byte_en[l] = 4'hf;
            fill.data[l] = $urandom;
          end
          lmem_q[sm].push_back(fill);
        end
        while (lmem_q[sm].size() != 0 || lmem_busy[sm]) @(negedge clk);
        repeat (pause) @(negedge clk);

        // Read, then the write of word 944 and a read of it
        read.active = 32'h7;
        write.write = 1'b1;
        write.active = 32'h7;
        for (int l = 0; l < 3; l++) begin
          read.word[l] = WordOffsetW'(hot[1+l]);
          read.data[l] = $urandom;
          write.word[l] = WordOffsetW'(hot[l+$urandom_range(1)*4]);
          write.byte_en[l] = 4'hf;
          write.data[l] = $urandom;
        end
        write.word[1] = WordOffsetW'(word);
        write.byte_en[1] = 4'h1;
        write.data[1] = 32'hde;
        after.active = 32'h2;
        after.word[1] = WordOffsetW'(word);
        lmem_q[sm].push_back(read);
        lmem_q[sm].push_back(write);
        lmem_q[sm].push_back(after);

        // Thirty-two lanes of 128 contiguous bytes, lane 4 on word 944
        store.data = random_beats();
        for (int l = 0; l < Lanes; l++) store.lane_addr[l] = cluster_addr(rank, 4 * (word - 4 + l));
        store.data[0][4] = {24'($urandom), 8'h6f};

        // Present the store's command beat with the write, right after the read is taken
        start = cycle;
        do @(negedge clk);
        while (!(lmem_req_valid[sm] && lmem_req_ready[sm] && lmem_req[sm] == read) &&
               cycle - start < 5000);
        if (trial % 5 == 4) @(negedge clk);
        issue_q[sm].push_back(store);
        wait_idle(5000, 4);
        trial++;
      end
    end
  end
endtask

// Both ports saturated: wide and short instructions back to back, local warps of several waves
task automatic own_stream(int unsigned sm, int unsigned count);
  int unsigned base = 'h944;
  int unsigned hot[$];
  for (int k = 0; k < 4; k++) begin
    hot.push_back(own_row_word(base, k));
    hot.push_back(own_row_word(base, k) + 1);
  end
  tb_note($sformatf("SM %0d: %0d instructions and local warps on 8 hot words", sm, count));
  for (int i = 0; i < int'(count); i++) begin
    // A wide instruction, one to a peer, then own-rank ones that queue behind them
    case (i % 4)
      0: begin
        instr_t in = own_wide(sm, $urandom_range(1) ? OpLoad : OpStore,
                              $urandom_range(1) ? node[sm].rank : own_peer(sm),
                              'h3000 + 256 * $urandom_range(3), $urandom_range(32, 8));
        if (in.lane_addr[0][AddrW-1-:RankW] == node[sm].rank) begin
          int unsigned lane = $urandom_range(Lanes - 1);
          in.active[lane] = 1'b1;
          in.lane_addr[lane] = cluster_addr(node[sm].rank, 4 * hot[$urandom_range(7)]);
        end
        issue_q[sm].push_back(in);
      end
      1: begin
        if ($urandom_range(1)) begin
          issue_q[sm].push_back(own_wide(sm, $urandom_range(1) ? OpLoad : OpStore, own_peer(sm),
                                         'h3400 + 256 * $urandom_range(3), $urandom_range(32, 1)));
        end else begin
          issue_q[sm].push_back(own_short(sm, hot, own_peer(sm)));
        end
      end
      default: issue_q[sm].push_back(own_short(sm, hot, node[sm].rank));
    endcase
    lmem_q[sm].push_back(own_local(hot, base, 12, own_lanes()));
    if (i % 3 == 0) lmem_q[sm].push_back(own_local(hot, base, 12, own_lanes()));
  end
  wait_idle(40 * count + 5000, 4);
endtask

// Own-rank loads, stores and atomics against local-port traffic on the same words
task automatic test_own_order();
  int unsigned skid_sm = 5 % Sms;
  int unsigned merge_sm = 3 % Sms;
  launch_all(1'b0);
  own_clear_counts();
  for (int sm = 0; sm < Sms; sm++) begin
    issue_gap_max[sm] = 0;
    lmem_gap_max[sm]  = 0;
  end

  own_sm = skid_sm;
  own_watch = 1'b1;
  own_skid_case(skid_sm);
  own_report("skid case");
  own_stream(skid_sm, 400);
  own_watch = 1'b0;
  @(posedge clk);

  own_sm = merge_sm;
  own_watch = 1'b1;
  own_merge_case(merge_sm);
  own_report("merge case");
  lmem_rsp_ready_pct[merge_sm] = 70;
  own_stream(merge_sm, 400);
  own_watch = 1'b0;
  own_report("all");
  if (own_busy == 0 || own_busy_local == 0) begin
    tb_error("no own-rank command beat was taken behind a busy agent with a local request after it");
  end
  if (own_same_held == 0 || own_same_held_word == 0) begin
    tb_error("no local request was taken with an own-rank command beat on its word while an earlier one waited");
  end
  check_all_memory();
endtask

// L1 handshakes through a reset of the block

// A device fence must end after a clean handshake that began after it and after the old
// acknowledge fell
function automatic void l1_check_own(string what, l1_handshake_t done[$], longint accept,
                                     longint complete, longint old_low);
  bit found = 1'b0;
  foreach (done[i]) begin
    if (done[i].clean && done[i].raised > accept && done[i].raised > old_low &&
        done[i].lowered < complete)
      found = 1'b1;
  end
  if (complete == Never) return;
  if (!found) begin
    tb_error($sformatf(
             "%s accepted at %0d completed at %0d without a whole handshake of its own after the old acknowledge fell at %0d",
             what,
             accept,
             complete,
             old_low
             ));
  end
endfunction

task automatic test_l1_reset();
  int unsigned sm = 0;
  int index[$];
  int old_drain;
  int old_inv;
  longint start;
  launch_all(1'b0);
  order_start();
  l1_delay_max = 3;
  l1_keep_state = 1'b1;
  l1_ack_hold[sm] = Rows + 400;

  // Device fences whose acknowledges stay high long after the requests fall
  void'(order_push(sm, fence_instr(OpFenceRel, 1, ScopeDevice)));
  void'(order_push(sm, fence_instr(OpFenceAcq, 2, ScopeDevice)));
  start = cycle;
  do @(negedge clk);
  while (!(l1_drain_ack[sm] && l1_inv_ack[sm] && !l1_drain_req[sm] && !l1_inv_req[sm]) &&
         cycle - start < 2000);
  if (!(l1_drain_ack[sm] && l1_inv_ack[sm])) begin
    tb_error("test error: the device fences raised no L1 handshake");
    return;
  end
  old_drain = l1_drains[sm].size() - 1;
  old_inv = l1_invalidates[sm].size() - 1;
  l1_ack_hold[sm] = 0;
  tb_note($sformatf("SM %0d: reset for 3 cycles with both L1 acknowledges high", sm));
  reset_dut(3);
  order_after_reset();
  launch_all(1'b0);
  wait_sweep();

  // The same fences after the relaunch
  if (!(l1_drain_ack[sm] && l1_inv_ack[sm])) begin
    tb_error("test error: the old acknowledges fell before the relaunch");
  end
  index.push_back(order_push(sm, fence_instr(OpFenceRel, 3, ScopeDevice)));
  index.push_back(order_push(sm, fence_instr(OpFenceAcq, 4, ScopeDevice)));
  foreach (index[i]) order_wait(sm, index[i], Rows + 4000, "device fence after the reset");
  l1_check_own("fence.rel.device", l1_drains[sm], rec_accept(sm, index[0]),
               rec_complete(sm, index[0]), l1_drains[sm][old_drain].lowered);
  l1_check_own("fence.acq.device", l1_invalidates[sm], rec_accept(sm, index[1]),
               rec_complete(sm, index[1]), l1_invalidates[sm][old_inv].lowered);
  tb_note($sformatf("old acknowledges fell at %0d and %0d, fences completed at %0d and %0d",
                    l1_drains[sm][old_drain].lowered, l1_invalidates[sm][old_inv].lowered,
                    rec_complete(sm, index[0]), rec_complete(sm, index[1])));

  // Fences of every scope once the handshakes are clean again
  for (int k = 0; k < 6; k++) begin
    int fence = order_push(sm, fence_instr(k % 2 ? OpFenceAcq : OpFenceRel, 5 + k,
                                           scope_e'(k / 2)));
    order_wait(sm, fence, 4000, "fence");
  end
  wait_idle(5000);
  order_active = 1'b0;
  l1_keep_state = 1'b0;
endtask

// Local writes right after a block release

task automatic test_local_release();
  int unsigned first = 'h800;
  launch_all(1'b0);
  for (int trial = 0; trial < 30; trial++) begin
    int unsigned owner = (trial % 2) ? Sms - 1 : 0;
    int unsigned mode = trial % 3;
    int unsigned writes = $urandom_range(24, 10);
    instr_t fence = new_instr(owner, OpFenceRel, 0);
    fence.scope = ScopeBlock;
    lmem_gap_max[owner] = 0;
    lmem_rsp_ready_pct[owner] = (mode == 0) ? 100 : (mode == 1) ? 0 : 30;
    if (trial < 3 || verbose) begin
      tb_note($sformatf("trial %0d: SM %0d block release, %0d local writes, response ready %0d%%",
                        trial, owner, writes, lmem_rsp_ready_pct[owner]));
    end
    issue_q[owner].push_back(fence);
    for (int i = 0; i < int'(writes); i++) begin
      lmem_req_t req = '0;
      int unsigned lanes = $urandom_range(32, 1);
      int unsigned bank = $urandom_range(Cfg.banks - 1);
      int unsigned banks = $urandom_range(1) ? Cfg.banks : $urandom_range(4, 1);
      req.write = 1'b1;
      for (int l = 0; l < int'(lanes); l++) begin
        req.active[l] = 1'b1;
        req.word[l] = WordOffsetW'(first + (bank + l % banks) % Cfg.banks + Cfg.banks * (l / banks));
        req.byte_en[l] = ($urandom_range(3) == 0) ? 4'($urandom_range(15, 1)) : 4'hf;
        req.data[l] = $urandom;
      end
      lmem_q[owner].push_back(req);
    end
    if (mode == 1) begin
      repeat ($urandom_range(120, 40)) @(posedge clk);
      lmem_rsp_ready_pct[owner] = 100;
    end
    wait_idle(20000, 2);

    // Later fences and a read back
    lmem_rsp_ready_pct[owner] = 100;
    issue_and_wait(owner, scope_fence(owner, OpFenceRel, ScopeBlock));
    issue_and_wait(owner, scope_fence(owner, OpFenceRel, scope_e'(trial % 3)));
    issue_and_wait(owner, scope_fence(owner, OpFenceAcq, scope_e'(trial % 3)));
    lmem_q[owner].push_back(bank_sweep_local(first + 32 * $urandom_range(3), 1'b0));
    wait_idle(5000, 2);
  end
  check_error_log("after local writes behind releases");
  check_all_memory();
endtask

`IMD_TB_TEST(own_order)
`IMD_TB_TEST(l1_reset)
`IMD_TB_TEST(local_release)
