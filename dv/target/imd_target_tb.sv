// Target agent testbench

`timescale 1ns / 1ps

module imd_target_tb;

  import imd_pkg::*;
  import imd_target_ref_pkg::*;

  localparam cfg_t Cfg = CfgDefault;
  localparam int Banks = Cfg.banks;
  localparam int Words = Cfg.smem_kib * 256;
  localparam int Sectors = Words / FlitWords;
  localparam int Rows = Words / Banks;
  localparam int Groups = Banks / FlitWords;
  localparam int NodeId = 3;
  localparam int Sms = Cfg.cluster_sms;
  localparam logic [ClusterIdW-1:0] ClusterId = 8'h21;
  localparam int Tags = 1 << TagW;

  // Streams into the target
  typedef enum int {
    StreamOrdered,
    StreamBulk,
    StreamOwn
  } stream_e;

  // One entry of the local queue stream, in program order
  typedef struct {
    bit         own;
    bit         barrier_wait;
    req_flit_t  flit;
    lmem_req_t  req;
    issue_cmd_t cmd;
  } local_item_t;

  // Expected response of one tag
  typedef struct {
    bit        valid;
    bit        capture;
    rsp_flit_t flit;
  } expect_t;

  // Expected local response
  typedef struct {
    bit        capture;
    lmem_rsp_t rsp;
  } local_expect_t;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // Ports
  node_cfg_t                           node_cfg;
  logic        [     ShareW-1:0]       remote_share;
  ecc_inject_t                         ecc_inject;
  logic                                ecc_inject_taken;
  logic                                init_done;
  logic                                net_valid;
  logic                                net_channel;
  req_flit_t                           net_flit;
  logic        [ReqChannels-1:0]       net_credit;
  logic                                own_valid;
  logic                                own_ready;
  req_flit_t                           own_flit;
  logic                                lmem_req_valid;
  logic                                lmem_req_ready;
  lmem_req_t                           lmem_req;
  logic                                lmem_rsp_valid;
  logic                                lmem_rsp_ready;
  lmem_rsp_t                           lmem_rsp;
  logic                                rsp_valid;
  logic        [        Sms-1:0]       rsp_dest;
  rsp_flit_t                           rsp_flit;
  logic                                rsp_credit;
  logic                                idle;
  err_report_t                         err;
  logic                                local_write_done;
  logic                                wait_valid;
  logic                                wait_ready;
  issue_cmd_t                          wait_cmd;
  logic                                done_valid;
  logic                                done_ready;
  wrsp_t                               done_beat;
  logic        [      Warps-1:0]       wait_busy;
  logic        [      Warps-1:0]       wait_start;

  // Bank contents seen through the SRAM models, data bits only
  int                                  peek_row;
  logic        [      Banks-1:0][31:0] peek_data;

  imd_target #(
      .Cfg(Cfg)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .node_id_i(SmW'(NodeId)),
      .node_cfg_i(node_cfg),
      .remote_share_i(remote_share),
      .ecc_inject_i(ecc_inject),
      .ecc_inject_taken_o(ecc_inject_taken),
      .init_done_o(init_done),
      .net_valid_i(net_valid),
      .net_channel_i(net_channel),
      .net_flit_i(net_flit),
      .net_credit_o(net_credit),
      .own_valid_i(own_valid),
      .own_ready_o(own_ready),
      .own_flit_i(own_flit),
      .lmem_req_valid_i(lmem_req_valid),
      .lmem_req_ready_o(lmem_req_ready),
      .lmem_req_i(lmem_req),
      .lmem_req_behind_i(1'b0),
      .lmem_rsp_valid_o(lmem_rsp_valid),
      .lmem_rsp_ready_i(lmem_rsp_ready),
      .lmem_rsp_o(lmem_rsp),
      .local_write_done_o(local_write_done),
      .wait_valid_i(wait_valid),
      .wait_ready_o(wait_ready),
      .wait_i(wait_cmd),
      .done_valid_o(done_valid),
      .done_ready_i(done_ready),
      .done_o(done_beat),
      .wait_busy_o(wait_busy),
      .wait_start_o(wait_start),
      .rsp_valid_o(rsp_valid),
      .rsp_dest_o(rsp_dest),
      .rsp_flit_o(rsp_flit),
      .rsp_credit_i(rsp_credit),
      .idle_o(idle),
      .err_o(err)
  );

  for (genvar bank = 0; bank < Banks; bank++) begin : g_peek
    assign peek_data[bank] = dut.u_banks.g_bank[bank].u_sram.memory[peek_row][31:0];
  end

  // Test bookkeeping
  string         config_name;
  string         test_name;
  int            test_errors;
  int            tests_passed;
  int            tests_failed;
  int            cycle;
  int            test_start_cycle;

  // Stimulus queues and driver state
  req_flit_t     ordered_q          [          $];
  req_flit_t     bulk_q             [          $];
  local_item_t   local_q            [          $];
  int            credits            [ReqChannels];
  int            net_gap_percent;
  int            local_gap_percent;
  int            rsp_ready_percent;
  int            lmem_ready_percent;
  bit            drivers_enabled;
  bit            prefer_bulk;
  local_item_t   local_item;
  bit            local_busy;
  bit            local_accepted;

  // Expectations and captures
  expect_t       expect_tag         [       Tags];
  rsp_flit_t     captured           [       Tags];
  int            next_tag;
  int            outstanding;
  local_expect_t local_expect       [          $];
  lmem_rsp_t     local_captured     [          $];
  status_e       ack_expect         [int];
  bit            ack_epoch          [int];
  int            acks_received      [int];
  err_report_t   err_log            [          $];
  int            flits_credited     [ReqChannels];
  int            local_responses;
  int            rsp_credits_held;
  int            peek_words         [          $];
  int            peek_checks;
  int            wake_peek_words    [          $];
  int            wake_peek_checks;
  status_e       wake_expect        [int];
  bit [Warps-1:0] wake_groups       [          $];
  int            wake_beats;
  int            done_ready_percent;
  int            local_writes_issued;
  int            local_write_pulses;
  int            local_writes_answered;

  // ---------------------------------------------------------------------------------------------
  // Reporting

  function automatic void fail(string message);
    $display("  ERROR %s @%0d: %s", test_name, cycle, message);
    test_errors++;
  endfunction

  task automatic begin_test(string name);
    test_name   = name;
    test_errors = 0;
    test_start_cycle = cycle;
    local_captured.delete();
    acks_received.delete();
    $display("[%0d] %s: start", cycle, name);
  endtask

  task automatic end_test();
    if (test_errors == 0) begin
      $display("PASS target_%s %s", test_name, config_name);
      tests_passed++;
    end else begin
      $display("FAIL target_%s %s: %0d errors", test_name, config_name, test_errors);
      tests_failed++;
      // Stop at once where only the first failure matters, as in a mutant run
      if ($test$plusargs("stop_on_fail")) begin
        $fatal(1, "target testbench stopped at its first failing test");
      end
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Drivers and monitors, all driven on the falling edge and sampled just after it

  always @(posedge clk) cycle <= cycle + 1;

  // Network link: one flit per cycle against the channel credits
  initial begin
    net_valid = 1'b0;
    net_channel = 1'b0;
    net_flit = '0;
    forever begin
      @(negedge clk);
      net_valid = 1'b0;
      if (drivers_enabled && rst_n && $urandom_range(99) >= net_gap_percent) begin
        bit ordered_ok;
        bit bulk_ok;
        ordered_ok = ordered_q.size() > 0 && credits[ChannelOrdered] > 0;
        bulk_ok = bulk_q.size() > 0 && credits[ChannelBulk] > 0;
        if (bulk_ok && (!ordered_ok || prefer_bulk)) begin
          net_valid = 1'b1;
          net_channel = 1'b1;
          net_flit = bulk_q.pop_front();
          credits[ChannelBulk]--;
        end else if (ordered_ok) begin
          net_valid = 1'b1;
          net_channel = 1'b0;
          net_flit = ordered_q.pop_front();
          credits[ChannelOrdered]--;
        end
        prefer_bulk = !prefer_bulk;
      end
    end
  end

  // Credits come back one per freed ingress entry
  initial begin
    forever begin
      @(negedge clk);
      #0.1;
      for (int channel = 0; channel < ReqChannels; channel++) begin
        if (net_credit[channel]) begin
          credits[channel]++;
          flits_credited[channel]++;
          if (credits[channel] > TargetQueueDepth) begin
            fail($sformatf("channel %0d returned more credits than entries", channel));
          end
        end
      end
    end
  end

  // Local queue stream: local-port warps and own-rank flits, one at a time in order
  initial begin
    own_valid = 1'b0;
    own_flit = '0;
    lmem_req_valid = 1'b0;
    lmem_req = '0;
    wait_valid = 1'b0;
    wait_cmd = '0;
    local_busy = 1'b0;
    local_accepted = 1'b0;
    forever begin
      @(negedge clk);
      if (local_busy && local_accepted) begin
        local_busy = 1'b0;
        own_valid = 1'b0;
        lmem_req_valid = 1'b0;
        wait_valid = 1'b0;
      end
      if (!rst_n) begin
        local_busy = 1'b0;
        own_valid = 1'b0;
        lmem_req_valid = 1'b0;
        wait_valid = 1'b0;
      end
      if (!local_busy && drivers_enabled && rst_n && local_q.size() > 0 && $urandom_range(
              99
          ) >= local_gap_percent) begin
        local_item = local_q.pop_front();
        local_busy = 1'b1;
        if (local_item.barrier_wait) begin
          wait_valid = 1'b1;
          wait_cmd   = local_item.cmd;
        end else if (local_item.own) begin
          own_valid = 1'b1;
          own_flit  = local_item.flit;
        end else begin
          lmem_req_valid = 1'b1;
          lmem_req = local_item.req;
        end
      end
      #0.1;
      local_accepted = local_busy && (local_item.barrier_wait ? wait_ready
                                      : local_item.own ? own_ready : lmem_req_ready);
      if (local_busy && !local_item.barrier_wait && !local_item.own && lmem_req_ready
          && lmem_req.write) begin
        local_writes_issued++;
      end
      if ((own_ready || lmem_req_ready || wait_ready) && !init_done) begin
        fail("a local port is ready before the sweep ends");
      end
    end
  end

  // Response network: take every flit and return its credit later, at a random rate
  initial begin
    rsp_credit = 1'b0;
    rsp_credits_held = 0;
    forever begin
      @(negedge clk);
      #0.1;
      if (!rst_n) begin
        rsp_credit = 1'b0;
        rsp_credits_held = 0;
        continue;
      end
      rsp_credit = (rsp_credits_held != 0) && ($urandom_range(99) < rsp_ready_percent);
      rsp_credits_held += int'(rsp_valid) - int'(rsp_credit);
      if (rsp_credits_held > RouterInDepth) begin
        fail("response flit sent without a credit");
      end
      if (rsp_valid && rsp_dest != Sms'(1) << rsp_flit.dest) begin
        fail($sformatf("response destination 0x%0h for SM %0d", rsp_dest, rsp_flit.dest));
      end
      if (rsp_valid) begin
        check_response(rsp_flit);
        if (rsp_flit.kind == RspBulkAck && peek_words.size() != 0) begin
          check_banks_now();
        end
      end
    end
  end

  // Local port responses with random backpressure
  initial begin
    lmem_rsp_ready = 1'b0;
    forever begin
      @(negedge clk);
      lmem_rsp_ready = $urandom_range(99) < lmem_ready_percent;
      #0.1;
      if (lmem_rsp_valid && lmem_rsp_ready) begin
        check_local_response(lmem_rsp);
      end
    end
  end

  // Barrier completions with random backpressure
  initial begin
    done_ready = 1'b0;
    forever begin
      @(negedge clk);
      done_ready = $urandom_range(99) < done_ready_percent;
      #0.1;
      if (done_valid && done_ready && rst_n) begin
        check_wake(done_beat);
        if (wake_peek_words.size() != 0) begin
          check_words_now(wake_peek_words, "the wake leaves");
          wake_peek_checks++;
        end
      end
      if (local_write_done && rst_n) begin
        local_write_pulses++;
        if (local_write_pulses > local_writes_issued) begin
          fail("local write completion without an accepted write");
        end
      end
    end
  end

  // Error reports and injection pulses
  initial begin
    forever begin
      @(negedge clk);
      #0.1;
      if (err.valid) begin
        err_log.push_back(err);
      end
      if (ecc_inject_taken) begin
        ecc_inject.armed = 1'b0;
      end
    end
  end

  // Port probes: the cycle in which a request was first presented at its port
  int net_present_cycle[Tags];
  int lmem_present_cycle;
  bit lmem_waiting;

  always @(posedge clk) begin
    if (net_valid && net_channel == 1'(ChannelOrdered)) begin
      net_present_cycle[net_flit.tag] <= cycle;
    end
    if (lmem_req_valid && !lmem_waiting) begin
      lmem_present_cycle <= cycle;
    end
    lmem_waiting <= lmem_req_valid && !lmem_req_ready;
  end

  // ---------------------------------------------------------------------------------------------
  // Pipeline probes: they record when things happened, never what a result must be

  // One operation entering the atomic pipeline
  typedef struct {
    int       cycle;
    int       pair;
    bit [1:0] words;
    int       kind;
    int       source;
  } entry_t;

  entry_t entries              [$];
  int     fp_hold_cycles;
  int     plain_hold_cycles;
  int     pair_withheld_cycles;
  int     bulk_partial_cycles;
  int     lane0_grant_cycle;
  int     warp_retires;
  int     warp_retire_first;
  int     warp_retire_last;
  int     watch_word;
  int     watch_writes;

  // Log entries and count the cycles in which each named hazard was in force
  always @(posedge clk) begin
    if (rst_n && init_done) begin
      if (dut.op_enter) begin
        entries.push_back('{cycle, int'(dut.op_entering.pair), dut.op_entering.words,
                          int'(dut.op_entering.kind), int'(dut.op_entering.source)});
      end
      if ((dut.u_arb.op_valid_i & ~dut.u_arb.eligible) != '0) begin
        fp_hold_cycles++;
      end
      if ((dut.u_warp.g_part[0].u_picks.held & dut.u_warp.u_head.pending) != '0
          || (dut.g_flit[0].u_head.held_words & dut.g_flit[0].u_head.head_plain) != '0
          || (dut.g_flit[2].u_head.held_words & dut.g_flit[2].u_head.head_plain) != '0) begin
        plain_hold_cycles++;
      end
      for (int bank = 0; bank < Banks; bank += 2) begin
        logic [1:0] want;
        logic [1:0] pair;
        logic [1:0] other;
        want  = {dut.u_arb.plain_banks_i[0][bank+1], dut.u_arb.plain_banks_i[0][bank]};
        pair  = {dut.u_arb.pair_banks_i[0][bank+1], dut.u_arb.pair_banks_i[0][bank]};
        other = '0;
        for (int half = 0; half < 2; half++) begin
          other[half] = dut.bank_req[bank+half] && !dut.u_arb.plain_grant_o[0][bank+half];
        end
        // Both words wanted, one bank lost to another requester and the free one held back
        if (want == 2'b11 && pair == 2'b11 && other != '0 && other != 2'b11
            && {dut.u_arb.plain_grant_o[0][bank+1], dut.u_arb.plain_grant_o[0][bank]} == '0) begin
          pair_withheld_cycles++;
        end
      end
      if (dut.g_flit[1].u_head.granted_words != '0 && dut.g_flit[1].u_head.plain_next != '0) begin
        bulk_partial_cycles++;
      end
      if (dut.u_warp.u_head.head_valid && dut.u_warp.u_head.granted[0]) begin
        lane0_grant_cycle = cycle;
      end
      if (dut.warp_written) begin
        if (warp_retires == 0) begin
          warp_retire_first = cycle;
        end
        warp_retire_last = cycle;
        warp_retires++;
      end
      if (watch_word >= 0 && dut.bank_req[watch_word%Banks] && dut.bank_write[watch_word%Banks]
          && int'(dut.bank_row[watch_word%Banks]) == watch_word / Banks) begin
        watch_writes++;
      end
    end
  end

  function automatic void clear_probes();
    entries.delete();
    fp_hold_cycles = 0;
    plain_hold_cycles = 0;
    pair_withheld_cycles = 0;
    bulk_partial_cycles = 0;
    lane0_grant_cycle = -1;
    warp_retires = 0;
    warp_retire_first = -1;
    warp_retire_last = -1;
    watch_word = -1;
    watch_writes = 0;
  endfunction

  // Entry cycle of the n-th operation on a word, or -1
  function automatic int entry_cycle(int word, int nth = 0, int kind = -1);
    int found;
    found = 0;
    foreach (entries[index]) begin
      if (entries[index].pair == word / 2 && entries[index].words[word%2]
          && (kind < 0 || entries[index].kind == kind)) begin
        if (found == nth) begin
          return entries[index].cycle;
        end
        found++;
      end
    end
    return -1;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Response checks

  function automatic int ack_key(int source, int copy);
    return source * Copies + copy;
  endfunction

  function automatic void check_response(rsp_flit_t flit);
    if (flit.kind == RspBulkAck) begin
      int key;
      key = ack_key(flit.dest, flit.copy);
      if (!ack_expect.exists(key)) begin
        fail($sformatf("unexpected bulk acknowledgment to SM %0d copy %0d", flit.dest, flit.copy));
      end else begin
        if (ack_epoch.exists(key) && flit.epoch != ack_epoch[key]) begin
          fail($sformatf("bulk acknowledgment epoch %0d, expected the copy's %0d", flit.epoch,
                         ack_epoch[key]));
        end
        if (flit.status != ack_expect[key]) begin
          fail($sformatf(
               "bulk acknowledgment status %s, expected %s",
               flit.status.name(),
               ack_expect[key].name()
               ));
        end
        ack_expect.delete(key);
        ack_epoch.delete(key);
        acks_received[key] = acks_received.exists(key) ? acks_received[key] + 1 : 1;
      end
      if (int'(flit.source) != NodeId) begin
        fail("bulk acknowledgment source is not the target");
      end
      return;
    end
    if (!expect_tag[flit.tag].valid) begin
      fail($sformatf("response with unexpected tag %0d", flit.tag));
      return;
    end
    begin
      rsp_flit_t want;
      want = expect_tag[flit.tag].flit;
      if (flit.dest != want.dest || flit.source != want.source || flit.kind != want.kind
          || flit.status != want.status || flit.epoch != want.epoch) begin
        fail($sformatf(
             "tag %0d header: got dest %0d source %0d kind %s status %s, expected %0d %0d %s %s",
             flit.tag,
             flit.dest,
             flit.source,
             flit.kind.name(),
             flit.status.name(),
             want.dest,
             want.source,
             want.kind.name(),
             want.status.name()
             ));
      end
      if (!expect_tag[flit.tag].capture) begin
        if (flit.poison != want.poison) begin
          fail($sformatf("tag %0d poison %b, expected %b", flit.tag, flit.poison, want.poison));
        end
        if (flit.data != want.data) begin
          fail($sformatf("tag %0d data %h, expected %h", flit.tag, flit.data, want.data));
        end
      end
    end
    captured[flit.tag] = flit;
    expect_tag[flit.tag].valid = 1'b0;
    outstanding--;
  endfunction

  // Each woken warp once, with its status, and every warp of one release in the same beat
  function automatic void check_wake(wrsp_t beat);
    wake_beats++;
    if (beat.op != OpTxbarWait || !beat.last || beat.data != '0 || beat.warp_mask == '0) begin
      fail($sformatf("malformed wake beat: op %s last %b mask %h", beat.op.name(), beat.last,
                     beat.warp_mask));
      return;
    end
    if (beat.warp_mask & ((Warps'(1) << beat.warp) - 1)) begin
      fail($sformatf("wake beat names warp %0d, not the lowest of %h", beat.warp, beat.warp_mask));
    end
    if (!beat.warp_mask[beat.warp]) begin
      fail($sformatf("wake beat names warp %0d outside its mask %h", beat.warp, beat.warp_mask));
    end
    for (int lane = 0; lane < Lanes; lane++) begin
      if (beat.lane_status[lane] != beat.status) begin
        fail("wake beat lane status differs from its status");
        break;
      end
    end
    for (int warp = 0; warp < Warps; warp++) begin
      if (beat.warp_mask[warp]) begin
        if (!wake_expect.exists(warp)) begin
          fail($sformatf("warp %0d completed, no completion expected", warp));
        end else begin
          if (wake_expect[warp] != beat.status) begin
            fail($sformatf("warp %0d completed with %s, expected %s", warp, beat.status.name(),
                           wake_expect[warp].name()));
          end
          wake_expect.delete(warp);
        end
      end
    end
    for (int index = wake_groups.size() - 1; index >= 0; index--) begin
      if ((wake_groups[index] & beat.warp_mask) != '0) begin
        if ((wake_groups[index] & ~beat.warp_mask) != '0) begin
          fail($sformatf("warps %h of one release split over beats (beat %h)", wake_groups[index],
                         beat.warp_mask));
        end
        wake_groups.delete(index);
      end
    end
  endfunction

  function automatic void check_local_response(lmem_rsp_t rsp);
    local_expect_t want;
    local_responses++;
    if (local_expect.size() == 0) begin
      fail("unexpected local response");
      return;
    end
    want = local_expect.pop_front();
    local_captured.push_back(rsp);
    if (want.capture) begin
      return;
    end
    if (rsp != want.rsp) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        if (rsp.data[lane] != want.rsp.data[lane] || rsp.poison[lane] != want.rsp.poison[lane]
            || rsp.range_err[lane] != want.rsp.range_err[lane]) begin
          fail($sformatf(
               "local lane %0d: data %h poison %b range %b, expected %h %b %b",
               lane,
               rsp.data[lane],
               rsp.poison[lane],
               rsp.range_err[lane],
               want.rsp.data[lane],
               want.rsp.poison[lane],
               want.rsp.range_err[lane]
               ));
          break;
        end
      end
    end
  endfunction

  // Every word of a finished copy must already be in its bank when the acknowledgment leaves
  task automatic check_banks_now();
    check_words_now(peek_words, "the acknowledgment leaves");
    peek_checks++;
  endtask

  task automatic check_words_now(int words[$], string when);
    foreach (words[index]) begin
      int word;
      word = words[index];
      peek_row = word / Banks;
      #0.01;
      if (peek_data[word%Banks] != memory[word]) begin
        fail($sformatf("word %0d holds %h when %s, expected %h", word, peek_data[word%Banks], when,
                       memory[word]));
      end
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Request builders with expected results from the reference model

  task automatic take_tag(output int tag);
    while (expect_tag[next_tag].valid) begin
      @(negedge clk);
    end
    tag = next_tag;
    next_tag = (next_tag + 1) % Tags;
  endtask

  function automatic req_flit_t new_flit(req_op_e op, int source, int sector, int tag);
    /*verilator no_inline_task*/
    req_flit_t flit;
    flit = '0;
    flit.dest = MaxSms'(1) << NodeId;
    flit.source = SmW'(source);
    flit.cluster = ClusterId;
    flit.op = op;
    flit.sector = SectorW'(sector);
    flit.tag = TagW'(tag);
    flit.epoch = 1'($urandom_range(1));
    return flit;
  endfunction

  function automatic status_e flit_status(req_flit_t flit);
    if (!node_cfg.live || flit.cluster != node_cfg.cluster) begin
      return StExited;
    end
    if (int'(flit.sector) >= Sectors) begin
      return StRange;
    end
    if (flit.txbar_en && int'(flit.txbar) >= Words / 2) begin
      return StRange;
    end
    if (flit.op == ReqTxbarWait) begin
      return StUnsupported;
    end
    if (flit.op == ReqAtomic && amo_is_fp(flit.amo) && (!Cfg.fpamo || flit.wide)) begin
      return StUnsupported;
    end
    return StOk;
  endfunction

  function automatic rsp_flit_t expected_header(req_flit_t flit, status_e status);
    /*verilator no_inline_task*/
    rsp_flit_t want;
    want = '0;
    want.dest = flit.source;
    want.source = SmW'(NodeId);
    want.kind = (flit.op inside {ReqLoad, ReqAtomic, ReqTxbarWait}) ? RspData : RspAck;
    want.status = status;
    want.tag = flit.tag;
    want.epoch = flit.epoch;
    want.copy = flit.copy;
    return want;
  endfunction

  task automatic post(stream_e stream, req_flit_t flit, rsp_flit_t want, bit capture);
    expect_tag[flit.tag].valid = 1'b1;
    expect_tag[flit.tag].capture = capture;
    expect_tag[flit.tag].flit = want;
    outstanding++;
    if (stream == StreamOrdered) begin
      ordered_q.push_back(flit);
    end else begin
      local_item_t item;
      item.own  = 1'b1;
      item.flit = flit;
      item.req  = '0;
      local_q.push_back(item);
    end
  endtask

  // Apply a flit to the model and return its expected response
  function automatic rsp_flit_t model_flit(req_flit_t flit);
    rsp_flit_t want;
    status_e   status;
    status = flit_status(flit);
    want   = expected_header(flit, status);
    if (status != StOk) begin
      return want;
    end
    case (flit.op)
      ReqLoad: begin
        for (int word = 0; word < FlitWords; word++) begin
          bit [3:0] byte_en;
          byte_en = flit.byte_en[4*word+:4];
          if (byte_en != '0) begin
            bit [31:0] data;
            bit        poison;
            read_word(int'(flit.sector) * FlitWords + word, data, poison);
            for (int index = 0; index < 4; index++) begin
              want.data[32*word+8*index+:8] = byte_en[index] ? data[8*index+:8] : 8'h0;
            end
            want.poison[word] = poison;
          end
        end
      end
      ReqStore, ReqBulk: begin
        for (int word = 0; word < FlitWords; word++) begin
          bit poison;
          write_word(int'(flit.sector) * FlitWords + word, flit.byte_en[4*word+:4],
                     flit.data[32*word+:32], poison);
          want.poison[word] = poison;
        end
        if (flit.txbar_en) begin
          model_barrier(flit, -$countones(flit.byte_en), 0, want);
        end
      end
      ReqTxbarExpect: begin
        model_barrier(flit, int'(flit.data[64*flit.txbar[1:0]+:32]), 1, want);
      end
      ReqTxbarArrive: begin
        model_barrier(flit, 0, 1, want);
      end
      ReqAtomic: begin
        bit half;
        half = |flit.byte_en[31:16];
        for (int word = 0; word < FlitWords; word += (flit.wide ? 2 : 1)) begin
          bit        used;
          bit [63:0] operand;
          bit [63:0] swap;
          bit [63:0] old;
          bit        poison;
          used = flit.wide ? |flit.byte_en[4*word+:8] : |flit.byte_en[4*word+:4];
          if (flit.amo == AmoCas && (word / 4) != int'(half)) begin
            used = 1'b0;
          end
          if (used) begin
            if (flit.amo == AmoCas) begin
              operand = flit.data[32*(word%4)+:64];
              swap = flit.data[128+32*(word%4)+:64];
            end else begin
              operand = flit.data[32*word+:64];
              swap = '0;
            end
            if (!flit.wide) begin
              operand[63:32] = '0;
              swap[63:32] = '0;
            end
            atomic_lane(int'(flit.sector) * FlitWords + word, flit.amo, flit.wide, operand, swap,
                        old, poison);
            want.data[32*word+:32] = old[31:0];
            want.poison[word] = poison;
            if (flit.wide) begin
              want.data[32*word+32+:32] = old[63:32];
              want.poison[word+1] = poison;
            end
          end
        end
      end
      default: begin
      end
    endcase
    return want;
  endfunction

  // Count a flit into its barrier and expect the warps it releases
  function automatic void model_barrier(req_flit_t flit, int bytes, int arrivals,
                                        inout rsp_flit_t want);
    bit             poison;
    bit [Warps-1:0] woken;
    barrier_update(int'(flit.txbar) * 2, bytes, arrivals, poison, woken);
    if (poison) begin
      want.poison[2*flit.txbar[1:0]+:2] = 2'b11;
    end
    expect_wakes(woken, poison ? StPoison : StOk);
  endfunction

  function automatic void expect_wakes(bit [Warps-1:0] woken, status_e status);
    if (woken == '0) begin
      return;
    end
    for (int warp = 0; warp < Warps; warp++) begin
      if (woken[warp]) begin
        wake_expect[warp] = status;
      end
    end
    wake_groups.push_back(woken);
  endfunction

  // A barrier wait in local-queue order
  task automatic barrier_wait_cmd(int offset, bit phase, int warp);
    local_item_t    item;
    bit             done;
    status_e        status;
    bit [Warps-1:0] woken;
    item = '{default: '0};
    item.barrier_wait = 1'b1;
    item.cmd.op = OpTxbarWait;
    item.cmd.warp = WarpW'(warp);
    item.cmd.phase = phase;
    item.cmd.addr = AddrW'(offset);
    barrier_wait(offset, phase, warp, done, status, woken);
    expect_wakes(woken, StPoison);
    if (done) begin
      expect_wakes(Warps'(1) << warp, status);
    end
    local_q.push_back(item);
  endtask

  task automatic send_flit(stream_e stream, req_flit_t flit, bit capture = 1'b0);
    post(stream, flit, model_flit(flit), capture);
  endtask

  task automatic load(stream_e stream, int source, int sector, bit [31:0] byte_en,
                      bit capture = 1'b0);
    req_flit_t flit;
    int        tag;
    take_tag(tag);
    flit = new_flit(ReqLoad, source, sector, tag);
    flit.byte_en = byte_en;
    send_flit(stream, flit, capture);
  endtask

  task automatic store(stream_e stream, int source, int sector, bit [31:0] byte_en,
                       bit [FlitBits-1:0] data);
    req_flit_t flit;
    int        tag;
    take_tag(tag);
    flit = new_flit(ReqStore, source, sector, tag);
    flit.byte_en = byte_en;
    flit.data = data;
    send_flit(stream, flit);
  endtask

  // Atomic lanes on the words of word_mask (even words only when wide)
  task automatic atomic(stream_e stream, int source, int sector, amo_e amo, bit wide,
                        bit [7:0] word_mask, bit [FlitBits-1:0] data, bit capture = 1'b0,
                        output int tag);
    req_flit_t flit;
    take_tag(tag);
    flit = new_flit(ReqAtomic, source, sector, tag);
    flit.amo = amo;
    flit.wide = wide;
    flit.data = data;
    for (int word = 0; word < FlitWords; word++) begin
      if (word_mask[word]) begin
        flit.byte_en[4*word+:4] = 4'hf;
        if (wide) begin
          flit.byte_en[4*word+4+:4] = 4'hf;
        end
      end
    end
    send_flit(stream, flit, capture);
  endtask

  task automatic bulk(int source, int copy, int sector, bit [31:0] byte_en, bit [FlitBits-1:0] data,
                      bit last, bit foreign = 1'b0);
    req_flit_t flit;
    rsp_flit_t want;
    int        key;
    flit = new_flit(ReqBulk, source, sector, 0);
    flit.cluster = ClusterId + ClusterIdW'(foreign);
    flit.copy = CopyW'(copy);
    flit.copy_last = last;
    flit.byte_en = byte_en;
    flit.data = data;
    want = model_flit(flit);
    key = ack_key(source, copy);
    if (want.status != StOk && !ack_expect.exists(key)) begin
      ack_expect[key] = want.status;
    end
    if (last && !ack_expect.exists(key)) begin
      ack_expect[key] = StOk;
    end
    if (last) begin
      ack_epoch[key] = flit.epoch;
    end
    bulk_q.push_back(flit);
  endtask

  // A copy id of the source with no acknowledgment outstanding
  task automatic free_copy(int source, output int copy);
    copy = $urandom_range(Copies - 1);
    while (ack_expect.exists(
        ack_key(source, copy)
    )) begin
      copy = (copy + 1) % Copies;
      @(negedge clk);
    end
  endtask

  // Local warp with expected data from the model. The lanes of a write that meet on one word are
  // merged first, the higher lane taking each byte, and the word is written once.
  task automatic local_warp(bit write, bit [Lanes-1:0] active,
                            bit [Lanes-1:0][WordOffsetW-1:0] words, bit [Lanes-1:0][3:0] byte_en,
                            bit [Lanes-1:0][31:0] data, bit capture = 1'b0);
    local_item_t          item;
    local_expect_t        want;
    bit            [31:0] merged_data  [int];
    bit            [ 3:0] merged_en    [int];
    bit                   merged_poison[int];
    item.own = 1'b0;
    item.flit = '0;
    item.req = '0;
    item.req.write = write;
    item.req.active = active;
    item.req.word = words;
    item.req.byte_en = byte_en;
    item.req.data = data;
    want.capture = capture;
    want.rsp = '0;
    for (int lane = 0; lane < Lanes; lane++) begin
      if (active[lane]) begin
        if (int'(words[lane]) >= Words) begin
          want.rsp.range_err[lane] = 1'b1;
        end else if (write) begin
          int word;
          word = int'(words[lane]);
          if (!merged_en.exists(word)) begin
            merged_data[word] = '0;
            merged_en[word]   = '0;
          end
          for (int index = 0; index < 4; index++) begin
            if (byte_en[lane][index]) begin
              merged_data[word][8*index+:8] = data[lane][8*index+:8];
            end
          end
          merged_en[word] = merged_en[word] | byte_en[lane];
        end else begin
          bit [31:0] value;
          bit        poison;
          read_word(int'(words[lane]), value, poison);
          want.rsp.data[lane]   = value;
          want.rsp.poison[lane] = poison;
        end
      end
    end
    // Write each word once and give its poison to every lane that enabled a byte of it
    foreach (merged_en[word]) begin
      bit poison;
      write_word(word, merged_en[word], merged_data[word], poison);
      merged_poison[word] = poison;
    end
    for (int lane = 0; lane < Lanes; lane++) begin
      if (write && active[lane] && int'(words[lane]) < Words && byte_en[lane] != '0) begin
        want.rsp.poison[lane] = merged_poison[int'(words[lane])];
      end
    end
    local_expect.push_back(want);
    local_q.push_back(item);
  endtask

  // Read back words through the local port and compare with the model
  task automatic local_check_words(int first_word, int count);
    for (int base = 0; base < count; base += Lanes) begin
      bit [Lanes-1:0][WordOffsetW-1:0] words;
      bit [Lanes-1:0]                  active;
      active = '0;
      words  = '0;
      for (int lane = 0; lane < Lanes && base + lane < count; lane++) begin
        active[lane] = 1'b1;
        words[lane]  = WordOffsetW'(first_word + base + lane);
      end
      local_warp(1'b0, active, words, '0, '0);
    end
  endtask

  // Wait until every expectation is met
  task automatic drain(int limit = 20000);
    int waited;
    waited = 0;
    while ((outstanding != 0 || local_expect.size() != 0 || ack_expect.size() != 0
            || wake_expect.size() != 0
            || ordered_q.size() != 0 || bulk_q.size() != 0 || local_q.size() != 0 || local_busy
            || !idle) && waited < limit) begin
      @(negedge clk);
      waited++;
    end
    if (waited >= limit) begin
      fail($sformatf(
           "drain timed out: %0d flits, %0d local, %0d acks outstanding, idle %b",
           outstanding,
           local_expect.size(),
           ack_expect.size(),
           idle
           ));
      clear_expectations();
    end
    repeat (2) @(negedge clk);
  endtask

  task automatic clear_expectations();
    for (int tag = 0; tag < Tags; tag++) begin
      expect_tag[tag].valid = 1'b0;
    end
    outstanding = 0;
    local_expect.delete();
    ack_expect.delete();
    ack_epoch.delete();
    wake_expect.delete();
    wake_groups.delete();
    ordered_q.delete();
    bulk_q.delete();
    local_q.delete();
  endtask

  // Find one reported error; remove every report that matches
  function automatic int count_errors(err_kind_e kind, int offset = -1);
    int found;
    found = 0;
    foreach (err_log[index]) begin
      if (err_log[index].kind == kind && (offset < 0 || int'(err_log[index].offset) == offset)) begin
        found++;
      end
    end
    return found;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Reset and sweep

  task automatic reset_target(int cycles_low = 5);
    rst_n = 1'b0;
    drivers_enabled = 1'b0;
    repeat (cycles_low) @(negedge clk);
    clear_expectations();
    credits[ChannelOrdered] = TargetQueueDepth;
    credits[ChannelBulk] = TargetQueueDepth;
    ecc_inject = '0;
    imd_target_ref_pkg::clear(Words);
    clear_waiters();
    local_writes_issued = 0;
    local_write_pulses = 0;
    err_log.delete();
    rst_n = 1'b1;
  endtask

  task automatic wait_sweep();
    int waited;
    waited = 0;
    while (!init_done && waited < Rows + 10) begin
      @(negedge clk);
      waited++;
    end
    if (!init_done) begin
      fail("sweep did not finish");
    end
  endtask

  // Random stimulus
  function automatic bit [FlitBits-1:0] random_data();
    /*verilator no_inline_task*/
    bit [FlitBits-1:0] data;
    for (int word = 0; word < FlitWords; word++) begin
      data[32*word+:32] = $urandom();
    end
    return data;
  endfunction

  function automatic bit [3:0] random_byte_en(int full_percent);
    /*verilator no_inline_task*/
    int pick;
    if ($urandom_range(99) < full_percent) begin
      return 4'hf;
    end
    pick = $urandom_range(5);
    case (pick)
      0: return 4'b0001;
      1: return 4'b0010;
      2: return 4'b0100;
      3: return 4'b1000;
      4: return 4'b0011;
      default: return 4'b1100;
    endcase
  endfunction

  function automatic int remote_source();
    int source;
    do begin
      source = $urandom_range(MaxSms - 1);
    end while (source == int'(NodeId));
    return source;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Tests

  // Test sequencing: +test=<task name> runs one test alone
  int    test_turn = -1;
  string test_only = "";
  bit    test_found = 1'b0;

  `include "imd_target_tests.svh"
  `include "imd_target_tests_model.svh"

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    // The floating-point stage checks assume inputs produced by the stage before, which holds
    // only once the pipeline registers have been loaded twice after time zero
    $assertoff;
    repeat (4) @(negedge clk);
    $asserton;
    config_name = $sformatf("banks%0d_kib%0d", Banks, Cfg.smem_kib);
    if (!Cfg.ecc) begin
      config_name = {config_name, "_noecc"};
    end
    if (!Cfg.fpamo) begin
      config_name = {config_name, "_nofp"};
    end
    $display("target testbench: %s, seed %0d", config_name, seed);
    cycle = 0;
    tests_passed = 0;
    tests_failed = 0;
    node_cfg = '0;
    node_cfg.live = 1'b1;
    node_cfg.cluster = ClusterId;
    node_cfg.size = 5'd4;
    remote_share = 5'd4;
    ecc_inject = '0;
    net_gap_percent = 0;
    local_gap_percent = 0;
    rsp_ready_percent = 100;
    lmem_ready_percent = 100;
    done_ready_percent = 100;
    next_tag = 0;
    clear_probes();
    void'($value$plusargs("test=%s", test_only));
    test_turn = 0;
    wait (test_turn == TargetTests + ModelTests);
    if (!test_found) begin
      $fatal(1, "no test named %s", test_only);
    end
    $display("target testbench: %0d passed, %0d failed", tests_passed, tests_failed);
    if (tests_failed != 0) begin
      $fatal(1, "target testbench failed");
    end
    $finish;
  end

  // Stop a hung test
  // The limit counts from the start of each test, so that a hang ends the run early wherever it is.
  initial begin
    int limit;
    if (!$value$plusargs("cycle_limit=%d", limit)) begin
      limit = 200_000;
    end
    wait (cycle - test_start_cycle >= limit);
    $display("FAIL target %s: cycle limit reached in %s", config_name, test_name);
    $fatal(1, "cycle limit");
  end

endmodule
