// Imst-DSM top-level testbench

`timescale 1ns / 1ps

module imd_tb_top;
  import imd_pkg::*;
  import imd_ref_pkg::*;
  import imd_tb_pkg::*;

  localparam int unsigned RegionBytes = ((MemBytes / (Sms + 1)) / 512) * 512;
  localparam int unsigned SweepSlack = 64;

  // Registers
  localparam logic [ApbAddrW-1:0] RegId = 12'h000;
  localparam logic [ApbAddrW-1:0] RegVersion = 12'h004;
  localparam logic [ApbAddrW-1:0] RegFeatures = 12'h008;
  localparam logic [ApbAddrW-1:0] RegParams = 12'h00C;
  localparam logic [ApbAddrW-1:0] RegSmem = 12'h010;
  localparam logic [ApbAddrW-1:0] RegStatus = 12'h014;
  localparam logic [ApbAddrW-1:0] RegRemoteShare = 12'h018;
  localparam logic [ApbAddrW-1:0] RegEccInject = 12'h01C;
  localparam logic [ApbAddrW-1:0] RegLaunch = 12'h020;
  localparam logic [ApbAddrW-1:0] RegLaunchStatus = 12'h024;
  localparam logic [ApbAddrW-1:0] RegErrStatus = 12'h030;
  localparam logic [ApbAddrW-1:0] RegErrInfo = 12'h034;
  localparam logic [ApbAddrW-1:0] RegErrOffset = 12'h038;
  localparam logic [ApbAddrW-1:0] RegErrCount = 12'h03C;
  localparam logic [ApbAddrW-1:0] RegIrqEnable = 12'h040;
  localparam logic [ApbAddrW-1:0] RegCeCount = 12'h044;

  function automatic logic [ApbAddrW-1:0] reg_block_cfg(int unsigned sm);
    return ApbAddrW'(12'h100 + 16 * sm);
  endfunction

  function automatic logic [ApbAddrW-1:0] reg_rank_map(int unsigned sm, int unsigned index);
    return ApbAddrW'(12'h104 + 16 * sm + 4 * index);
  endfunction

  function automatic logic [ApbAddrW-1:0] reg_block_state(int unsigned sm);
    return ApbAddrW'(12'h10C + 16 * sm);
  endfunction

  // Clock, reset and cycle count
  logic clk;
  logic rst_n;
  longint unsigned reset_release_cycle;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  always @(negedge clk) begin
    order_observe();
    cycle++;
    tb_apply_cycle();
  end

  // Design under test
  logic        [     Sms-1:0] issue_valid;
  logic        [     Sms-1:0] issue_ready;
  issue_beat_t [     Sms-1:0] issue_beat;
  logic        [     Sms-1:0] wrsp_valid;
  logic        [     Sms-1:0] wrsp_ready;
  wrsp_t       [     Sms-1:0] wrsp;
  logic        [     Sms-1:0] lmem_req_valid;
  logic        [     Sms-1:0] lmem_req_ready;
  lmem_req_t   [     Sms-1:0] lmem_req;
  logic        [     Sms-1:0] lmem_rsp_valid;
  logic        [     Sms-1:0] lmem_rsp_ready;
  lmem_rsp_t   [     Sms-1:0] lmem_rsp;
  logic        [     Sms-1:0] l1_drain_req;
  logic        [     Sms-1:0] l1_drain_ack;
  logic        [     Sms-1:0] l1_inv_req;
  logic        [     Sms-1:0] l1_inv_ack;
  logic        [     Sms-1:0] exit_req;
  logic        [     Sms-1:0] exit_ack;
  status_e     [     Sms-1:0] exit_status;
  logic                       psel;
  logic                       penable;
  logic                       pwrite;
  logic        [ApbAddrW-1:0] paddr;
  logic        [        31:0] pwdata;
  logic        [         3:0] pstrb;
  logic        [         2:0] pprot;
  logic        [        31:0] prdata;
  logic                       pready;
  logic                       pslverr;
  logic                       irq;

  logic        [     Sms-1:0] exit_drive;
  assign exit_req = exit_drive;

  imd_top #(
      .Cfg(Cfg)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .issue_valid_i(issue_valid),
      .issue_ready_o(issue_ready),
      .issue_beat_i(issue_beat),
      .wrsp_valid_o(wrsp_valid),
      .wrsp_ready_i(wrsp_ready),
      .wrsp_o(wrsp),
      .lmem_req_valid_i(lmem_req_valid),
      .lmem_req_ready_o(lmem_req_ready),
      .lmem_req_i(lmem_req),
      .lmem_rsp_valid_o(lmem_rsp_valid),
      .lmem_rsp_ready_i(lmem_rsp_ready),
      .lmem_rsp_o(lmem_rsp),
      .l1_drain_req_o(l1_drain_req),
      .l1_drain_ack_i(l1_drain_ack),
      .l1_inv_req_o(l1_inv_req),
      .l1_inv_ack_i(l1_inv_ack),
      .exit_req_i(exit_req),
      .exit_ack_o(exit_ack),
      .exit_status_o(exit_status),
      .psel_i(psel),
      .penable_i(penable),
      .pwrite_i(pwrite),
      .paddr_i(paddr),
      .pwdata_i(pwdata),
      .pstrb_i(pstrb),
      .pprot_i(pprot),
      .prdata_o(prdata),
      .pready_o(pready),
      .pslverr_o(pslverr),
      .irq_o(irq)
  );

  // Bus-functional models per SM
  for (genvar sm = 0; sm < Sms; sm++) begin : g_sm
    imd_tb_issue #(
        .Sm(sm)
    ) u_issue (
        .clk(clk),
        .rst_n(rst_n),
        .issue_valid_o(issue_valid[sm]),
        .issue_ready_i(issue_ready[sm]),
        .issue_beat_o(issue_beat[sm]),
        .wrsp_valid_i(wrsp_valid[sm]),
        .wrsp_ready_o(wrsp_ready[sm]),
        .wrsp_i(wrsp[sm])
    );

    imd_tb_lmem #(
        .Sm(sm)
    ) u_lmem (
        .clk(clk),
        .rst_n(rst_n),
        .lmem_req_valid_o(lmem_req_valid[sm]),
        .lmem_req_ready_i(lmem_req_ready[sm]),
        .lmem_req_o(lmem_req[sm]),
        .lmem_rsp_valid_i(lmem_rsp_valid[sm]),
        .lmem_rsp_ready_o(lmem_rsp_ready[sm]),
        .lmem_rsp_i(lmem_rsp[sm])
    );

    imd_tb_l1 #(
        .Sm(sm),
        .Invalidate(1'b0)
    ) u_l1_drain (
        .clk  (clk),
        .rst_n(rst_n),
        .req_i(l1_drain_req[sm]),
        .ack_o(l1_drain_ack[sm])
    );

    imd_tb_l1 #(
        .Sm(sm),
        .Invalidate(1'b1)
    ) u_l1_inv (
        .clk  (clk),
        .rst_n(rst_n),
        .req_i(l1_inv_req[sm]),
        .ack_o(l1_inv_ack[sm])
    );
  end

  imd_tb_apb u_apb (
      .clk(clk),
      .rst_n(rst_n),
      .psel_o(psel),
      .penable_o(penable),
      .pwrite_o(pwrite),
      .paddr_o(paddr),
      .pwdata_o(pwdata),
      .pstrb_o(pstrb),
      .pprot_o(pprot),
      .prdata_i(prdata),
      .pready_i(pready),
      .pslverr_i(pslverr)
  );

  // Port rules the fabric must keep in every test
  always @(posedge clk) begin
    if (rst_n) begin
      for (int sm = 0; sm < Sms; sm++) begin
        if ((issue_valid[sm] && issue_ready[sm] || lmem_req_valid[sm] && lmem_req_ready[sm]) &&
            cycle < reset_release_cycle + Rows) begin
          tb_error($sformatf(
                   "SM %0d accepted a request %0d cycles after reset, before its sweep",
                   sm,
                   cycle - reset_release_cycle
                   ));
        end
      end
    end
  end

  bit irq_enable_shadow;

  // Watchdog
  longint unsigned watchdog_cycles;
  always @(posedge clk) begin
    if (cycle > watchdog_cycles) begin
      tb_error($sformatf("watchdog: test still running after %0d cycles", watchdog_cycles));
      finish_test();
    end
    if (errors > MaxErrors) finish_test();
  end

  // Final result line
  function automatic void finish_test();
    if (errors == 0) begin
      $display("PASS %s %s", test_name, config_name);
      $finish;
    end else begin
      $display("FAIL %s %s: %s", test_name, config_name, first_error);
      $fatal(1, "%0d errors", errors);
    end
  endfunction

  // APB access: the host model serves one queue, callers wait for their turn
  task automatic apb_access(bit write, logic [ApbAddrW-1:0] addr, logic [31:0] data,
                            logic [3:0] strb, output logic [31:0] rdata, output bit error);
    apb_rsp_t rsp;
    apb_submit(write, addr, data, strb);
    while (apb_done < apb_submitted) @(posedge clk);
    rsp   = apb_rsp_q.pop_back();
    rdata = rsp.data;
    error = rsp.error;
  endtask

  task automatic apb_write(logic [ApbAddrW-1:0] addr, logic [31:0] data, logic [3:0] strb = 4'hf);
    logic [31:0] unused;
    bit error;
    apb_access(1'b1, addr, data, strb, unused, error);
    if (error) tb_error($sformatf("APB write %h = %h: pslverr", addr, data));
  endtask

  task automatic apb_read(logic [ApbAddrW-1:0] addr, output logic [31:0] data);
    bit error;
    apb_access(1'b0, addr, '0, 4'h0, data, error);
    if (error) tb_error($sformatf("APB read %h: pslverr", addr));
  endtask

  task automatic apb_raw_write(logic [ApbAddrW-1:0] addr, logic [31:0] data, logic [3:0] strb,
                               output bit error);
    logic [31:0] unused;
    apb_access(1'b1, addr, data, strb, unused, error);
  endtask

  task automatic apb_raw_read(logic [ApbAddrW-1:0] addr, output logic [31:0] data,
                              output bit error);
    apb_access(1'b0, addr, '0, 4'h0, data, error);
  endtask

  function automatic void compare_reg(logic [ApbAddrW-1:0] addr, logic [31:0] data,
                                      logic [31:0] expected, string name, logic [31:0] mask);
    if ((data & mask) != (expected & mask)) begin
      tb_error($sformatf("%s (%h) reads %h, expected %h", name, addr, data & mask, expected & mask
               ));
    end
  endfunction

  task automatic apb_expect(logic [ApbAddrW-1:0] addr, logic [31:0] expected, string name,
                            logic [31:0] mask = '1);
    logic [31:0] data;
    apb_read(addr, data);
    compare_reg(addr, data, expected, name, mask);
  endtask

  // Compare the error log registers with the model; returns an empty string when they agree
  function automatic string error_log_mismatch(
      logic [31:0] status, logic [31:0] info, logic [31:0] offset, logic [31:0] count,
      logic [31:0] ce_count, err_log_t log, err_rec_t events[$], bit serial, bit irq_seen,
      bit irq_enabled);
    /*verilator no_inline_task*/
    logic [31:0] expected_status;
    bit held = 1'b0;
    expected_status = {29'h0, log.valid && log.rec.kind == ErrUncorrected, log.overflow, log.valid};
    if (count != 32'(log.count) || ce_count != 32'(log.ce_count)) begin
      return $sformatf(
          "ERR_COUNT %0d CE_COUNT %0d, expected %0d and %0d",
          count,
          ce_count,
          log.count,
          log.ce_count
      );
    end
    if (status[1:0] != expected_status[1:0] || status[31:3] != '0) begin
      return $sformatf("ERR_STATUS %h, expected %h", status, expected_status);
    end
    if (irq_seen != (irq_enabled && status[0])) begin
      return $sformatf("irq_o %0d with ERR_STATUS %h", irq_seen, status);
    end
    if (!log.valid) begin
      if (info != 0 || offset != 0)
        return $sformatf("empty log holds ERR_INFO %h ERR_OFFSET %h", info, offset);
      return "";
    end
    if (info[31:16] != 0 || info[7:3] != 0 || offset[31:18] != 0) begin
      return $sformatf("reserved bits set in ERR_INFO %h or ERR_OFFSET %h", info, offset);
    end
    if (status[2] != (info[2:0] == 3'(ErrUncorrected))) begin
      return $sformatf("ERR_STATUS %h disagrees with kind %0d", status, info[2:0]);
    end
    if (serial) begin
      if (info[2:0] != 3'(log.rec.kind) || info[11:8] != log.rec.sm ||
          info[15:12] != log.rec.source || offset[17:0] != log.rec.offset) begin
        return $sformatf(
            "record kind %0d SM %0d source %0d offset %h, expected %0d %0d %0d %h",
            info[2:0],
            info[11:8],
            info[15:12],
            offset[17:0],
            log.rec.kind,
            log.rec.sm,
            log.rec.source,
            log.rec.offset
        );
      end
      return "";
    end
    foreach (events[i]) begin
      if (info[2:0] == 3'(events[i].kind) && info[11:8] == events[i].sm &&
          info[15:12] == events[i].source && offset[17:0] == events[i].offset) begin
        held = 1'b1;
      end
    end
    if (!held) begin
      return $sformatf(
          "record kind %0d SM %0d source %0d offset %h matches no event",
          info[2:0],
          info[11:8],
          info[15:12],
          offset[17:0]
      );
    end
    return "";
  endfunction

  task automatic check_error_log(string where);
    logic [31:0] value[5];
    logic [ApbAddrW-1:0] addr[5] = '{
        RegErrStatus,
        RegErrInfo,
        RegErrOffset,
        RegErrCount,
        RegCeCount
    };
    foreach (addr[i]) apb_submit(1'b0, addr[i], '0, 4'h0);
    while (apb_done < apb_submitted) @(posedge clk);
    foreach (value[i]) value[i] = apb_rsp_q[apb_rsp_q.size()-5+i].data;
    begin
      string mismatch = error_log_mismatch(
          value[0],
          value[1],
          value[2],
          value[3],
          value[4],
          err_log,
          err_events,
          err_serial,
          irq,
          irq_enable_shadow
      );
      if (mismatch != "") tb_error($sformatf("%s: %s", where, mismatch));
    end
  endtask

  task automatic clear_error_log();
    apb_write(RegErrStatus, 32'h1);
    ref_log_clear();
  endtask

  // Reset, asserted between clock edges and released at a falling edge
  task automatic reset_dut(int unsigned hold);
    #0.3;
    rst_n = 1'b0;
    repeat (hold) @(posedge clk);
    tb_flush();
    ref_reset();
    exit_drive = '0;
    irq_enable_shadow = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    reset_release_cycle = cycle;
    repeat (3) @(posedge clk);
  endtask

  task automatic wait_sweep();
    logic [31:0] status;
    int unsigned polls = 0;
    do begin
      apb_read(RegStatus, status);
      polls++;
    end while (!status[0] && polls < Rows);
    if (!status[0])
      tb_error($sformatf("sweep not done after %0d polls (STATUS %h)", polls, status));
  endtask

  // Launch registers, with the model shadows kept alongside
  task automatic write_block_cfg(int unsigned sm, logic [31:0] value, logic [3:0] strb = 4'hf);
    apb_write(reg_block_cfg(sm), value, strb);
    block_cfg[sm] = merge_strb(block_cfg[sm], value, strb) & 32'h80ff_ffff;
  endtask

  task automatic write_rank_map(int unsigned sm, int unsigned index, logic [31:0] value,
                                logic [3:0] strb = 4'hf);
    apb_write(reg_rank_map(sm, index), value, strb);
    if (index == 0) rank_map0[sm] = merge_strb(rank_map0[sm], value, strb);
    else rank_map1[sm] = merge_strb(rank_map1[sm], value, strb);
  endtask

  function automatic logic [31:0] block_cfg_value(bit member, int unsigned warps, int unsigned size,
                                                  int unsigned rank, int unsigned cluster);
    return {member, 7'h0, 7'(warps), 5'(size), 4'(rank), 8'(cluster)};
  endfunction

  task automatic do_launch(logic [7:0] cluster);
    apb_write(RegLaunch, {24'h0, cluster});
    ref_launch(cluster);
    apb_expect(RegLaunchStatus, launch_status, "LAUNCH_STATUS");
  endtask

  // Launch one cluster: rank r runs on members[r]
  task automatic launch_cluster(logic [7:0] cluster, int unsigned members[$],
                                int unsigned warps = 64);
    logic [63:0] map = '0;
    foreach (members[r]) map[4*r+:4] = 4'(members[r]);
    foreach (members[r]) begin
      write_block_cfg(members[r], block_cfg_value(1'b1, warps, members.size(), r, cluster));
      write_rank_map(members[r], 0, map[31:0]);
      write_rank_map(members[r], 1, map[63:32]);
    end
    do_launch(cluster);
    if (launch_status[1:0] != 2'd1) tb_error($sformatf("launch of cluster %0d refused", cluster));
  endtask

  // Wait until nothing is queued or outstanding, then let posted writes land
  task automatic wait_idle(longint unsigned limit, int unsigned settle = 200);
    longint unsigned start = cycle;
    while (!tb_idle()) begin
      @(posedge clk);
      if (cycle - start > limit) begin
        tb_error($sformatf("traffic did not drain within %0d cycles", limit));
        for (int sm = 0; sm < Sms; sm++) begin
          if (!tb_sm_idle(sm)) begin
            tb_note($sformatf(
                    "SM %0d: %0d queued, %0d local queued, %0d local outstanding",
                    sm,
                    issue_q[sm].size(),
                    lmem_q[sm].size(),
                    lexp_q[sm].size()
                    ));
          end
        end
        return;
      end
    end
    repeat (settle) @(posedge clk);
  endtask

  // Read every word of every SM through its local port
  task automatic check_all_memory();
    int unsigned sms_done = 0;
    tb_note("checking every memory image through the local ports");
    final_check = 1'b1;
    for (int sm = 0; sm < Sms; sm++) begin
      for (int base = 0; base < MemWords; base += Lanes) begin
        lmem_req_t req = '0;
        req.active = '1;
        for (int l = 0; l < Lanes; l++) req.word[l] = WordOffsetW'(base + l);
        lmem_q[sm].push_back(req);
      end
    end
    wait_idle(MemWords, 0);
    final_check = 1'b0;
  endtask

  // Address construction
  function automatic logic [AddrW-1:0] cluster_addr(int unsigned rank, int unsigned offset);
    return {RankW'(rank), OffsetW'(offset)};
  endfunction

  int unsigned next_warp[Sms];

  function automatic instr_t new_instr(int unsigned sm, op_e op, int unsigned size);
    instr_t in = '0;
    in.op = op;
    in.size = 3'(size);
    in.warp = WarpW'(next_warp[sm]);
    next_warp[sm] = (next_warp[sm] + 1) % Warps;
    in.active = '1;
    return in;
  endfunction

  function automatic beats_t random_beats();
    /*verilator no_inline_task*/
    beats_t data;
    for (int b = 0; b < MaxBeats; b++) begin
      for (int l = 0; l < Lanes; l++) data[b][l] = $urandom;
    end
    return data;
  endfunction

  function automatic int unsigned region_base(int unsigned source);
    return source * RegionBytes;
  endfunction

  function automatic int unsigned random_aligned(int unsigned base, int unsigned span,
                                                 int unsigned align);
    return base + ($urandom_range(span / align - 1) * align);
  endfunction

  // Coalescing shapes
  typedef enum int {
    ShapeContiguous,
    ShapeStrided,
    ShapeScattered,
    ShapeBroadcast,
    ShapeRanks,
    ShapeCount
  } shape_e;

  // Lane addresses in the source's own region of each rank's memory
  function automatic logic [Lanes-1:0][AddrW-1:0] shape_addresses(
      int unsigned size, int unsigned ranks, shape_e shape, int unsigned region);
    /*verilator no_inline_task*/
    logic [Lanes-1:0][AddrW-1:0] lane_addr;
    int unsigned bytes = 1 << size;
    int unsigned rank = $urandom_range(ranks - 1);
    int unsigned base = region * RegionBytes;
    int unsigned stride = bytes * (1 << $urandom_range(3, 1));
    int unsigned start;
    case (shape)
      ShapeContiguous: begin
        start = base + $urandom_range((RegionBytes - Lanes * bytes) / bytes) * bytes;
        for (int l = 0; l < Lanes; l++) lane_addr[l] = {RankW'(rank), OffsetW'(start + l * bytes)};
      end
      ShapeStrided: begin
        start = base + $urandom_range((RegionBytes - Lanes * stride) / bytes) * bytes;
        for (int l = 0; l < Lanes; l++) lane_addr[l] = {RankW'(rank), OffsetW'(start + l * stride)};
      end
      ShapeScattered: begin
        for (int l = 0; l < Lanes; l++) begin
          lane_addr[l] = {
            RankW'($urandom_range(ranks - 1)),
            OffsetW'(base + $urandom_range(RegionBytes / bytes - 1) * bytes)
          };
        end
      end
      ShapeBroadcast: begin
        start = base + $urandom_range(RegionBytes / bytes - 1) * bytes;
        for (int l = 0; l < Lanes; l++) lane_addr[l] = {RankW'(rank), OffsetW'(start)};
      end
      default: begin
        start = base + $urandom_range((RegionBytes - Lanes * bytes) / bytes) * bytes;
        for (int l = 0; l < Lanes; l++) begin
          lane_addr[l] = {RankW'((rank + l) % ranks), OffsetW'(start + (l / ranks) * bytes)};
        end
      end
    endcase
    return lane_addr;
  endfunction

  function automatic void shape_lanes(input int unsigned sm, ref instr_t in, input shape_e shape,
                                      input int unsigned region);
    in.lane_addr = shape_addresses(in.size, node[sm].size, shape, region);
  endfunction

  // Turn some lanes into rank, range or alignment failures
  function automatic void add_lane_errors(input int unsigned sm, ref instr_t in,
                                          input int unsigned percent);
    int unsigned bytes = 1 << in.size;
    for (int l = 0; l < Lanes; l++) begin
      int unsigned kind;
      if ($urandom_range(99) >= percent) continue;
      kind = $urandom_range(2);
      if (kind == 0 && node[sm].size < 16) begin
        in.lane_addr[l][AddrW-1-:RankW] = RankW'($urandom_range(15, node[sm].size));
      end else if (kind == 1 && MemBytes < (1 << OffsetW)) begin
        in.lane_addr[l][OffsetW-1:0] =
            OffsetW'(random_aligned(MemBytes, (1 << OffsetW) - MemBytes, bytes));
      end else if (bytes > 1) begin
        in.lane_addr[l][OffsetW-1:0] = in.lane_addr[l][OffsetW-1:0] |
            OffsetW'($urandom_range(bytes - 1, 1));
      end
    end
  endfunction

  function automatic logic [Lanes-1:0] random_active();
    case ($urandom_range(
        5
    ))
      0: return Lanes'($urandom);
      1: return Lanes'(1) << $urandom_range(Lanes - 1);
      default: return '1;
    endcase
  endfunction

  localparam amo_e IntAmos[10] = '{
      AmoAdd,
      AmoMinS,
      AmoMaxS,
      AmoMinU,
      AmoMaxU,
      AmoAnd,
      AmoOr,
      AmoXor,
      AmoExch,
      AmoCas
  };
  localparam amo_e FpAmos[5] = '{AmoFAdd, AmoFMin, AmoFMax, AmoHAdd2, AmoBAdd2};

  // One random load, store or atomic from an SM into its own region of each rank
  function automatic instr_t random_instr(int unsigned sm, int unsigned error_percent,
                                          bit atomics = 1'b1, int unsigned region = Sms);
    instr_t in;
    int unsigned pick = $urandom_range(99);
    op_e op = (pick < 45) ? OpLoad : (pick < 85 || !atomics) ? OpStore : OpAtomic;
    int unsigned size = (op == OpAtomic) ? $urandom_range(3, 2) : $urandom_range(4);
    if (region == Sms) region = sm;
    in = new_instr(sm, op, size);
    in.data = random_beats();
    if (op == OpAtomic) begin
      in.amo = IntAmos[$urandom_range(9)];
      if ($urandom_range(3) == 0) in.amo = FpAmos[$urandom_range(4)];
      if (in.amo == AmoCas) begin
        for (int l = 0; l < Lanes; l++) begin
          if ($urandom_range(1)) begin
            in.data[0][l] = '0;
            in.data[1][l] = '0;
          end
        end
      end
    end
    shape_lanes(sm, in, shape_e'($urandom_range(ShapeCount - 1)), region);
    in.active = random_active();
    add_lane_errors(sm, in, error_percent);
    return in;
  endfunction

  // One random local request in a region of the SM's own memory
  function automatic lmem_req_t random_local(int unsigned sm, int unsigned first_word,
                                             int unsigned words, int unsigned range_percent);
    lmem_req_t req = '0;
    req.write  = $urandom_range(1);
    req.active = random_active();
    for (int l = 0; l < Lanes; l++) begin
      req.word[l]    = WordOffsetW'(first_word + $urandom_range(words - 1));
      req.byte_en[l] = ($urandom_range(3) == 0) ? 4'($urandom) : 4'hf;
      req.data[l]    = $urandom;
      if (MemWords < (1 << WordOffsetW) && $urandom_range(99) < range_percent) begin
        req.word[l] = WordOffsetW'($urandom_range((1 << WordOffsetW) - 1, MemWords));
      end
    end
    return req;
  endfunction

  // Local requests that cover whole banks, one warp of consecutive words
  function automatic lmem_req_t bank_sweep_local(int unsigned first_word, bit write);
    lmem_req_t req = '0;
    req.write  = write;
    req.active = '1;
    for (int l = 0; l < Lanes; l++) begin
      req.word[l]    = WordOffsetW'(first_word + l);
      req.byte_en[l] = 4'hf;
      req.data[l]    = $urandom;
    end
    return req;
  endfunction

  // Wait for one warp's response and return what it carried
  task automatic wait_warp(int unsigned sm, int unsigned warp, longint unsigned limit = 2000);
    longint unsigned start = cycle;
    @(posedge clk);
    while (wpending[sm][warp] || issue_q[sm].size() != 0 || driver_busy[sm]) begin
      @(posedge clk);
      if (cycle - start > limit) begin
        tb_error($sformatf("SM %0d warp %0d: no response within %0d cycles", sm, warp, limit));
        return;
      end
    end
    @(negedge clk);
  endtask

  // Issue one instruction and wait until it has completed or, if posted, been accepted
  task automatic issue_and_wait(int unsigned sm, instr_t in, longint unsigned limit = 2000);
    issue_q[sm].push_back(in);
    wait_warp(sm, in.warp, limit);
  endtask

  task automatic local_and_wait(int unsigned sm, lmem_req_t req, longint unsigned limit = 2000);
    longint unsigned start = cycle;
    lmem_q[sm].push_back(req);
    @(posedge clk);
    while (lmem_q[sm].size() != 0 || lmem_busy[sm] || lexp_q[sm].size() != 0) begin
      @(posedge clk);
      if (cycle - start > limit) begin
        tb_error($sformatf("SM %0d: local request not answered within %0d cycles", sm, limit));
        return;
      end
    end
    @(negedge clk);
  endtask

  function automatic instr_t one_lane(int unsigned sm, op_e op, int unsigned size,
                                      int unsigned rank, int unsigned offset,
                                      logic [63:0] value = '0);
    instr_t in = new_instr(sm, op, size);
    in.active = 1;
    in.lane_addr[0] = cluster_addr(rank, offset);
    in.data[0][0] = value[31:0];
    in.data[1][0] = value[63:32];
    return in;
  endfunction

  // Tests, each in its own process
  string test_to_run;
  bit    test_go;
  bit    test_done;
  bit    test_found;

  `include "imd_tb_tests.svh"
  `include "imd_tb_tests_bulk.svh"
  `include "imd_tb_tests_scope.svh"
  `include "imd_tb_tests_copy.svh"
  `include "imd_tb_tests_order.svh"
  `include "imd_tb_tests_cover.svh"
  `include "imd_tb_tests_hold.svh"
  `include "imd_tb_tests_own.svh"

  // Test selection
  // Assertions watch the design only from the first reset on, because before it every register
  // holds its random initial value
  initial $assertoff;

  initial begin
    int unsigned seed = 1;
    rst_n = 1'b0;
    exit_drive = '0;
    test_go = 1'b0;
    test_done = 1'b0;
    test_found = 1'b0;
    reset_release_cycle = 0;
    cycle = 0;
    errors = 0;
    irq_enable_shadow = 1'b0;
    if (!$value$plusargs("test=%s", test_to_run)) test_to_run = "smoke";
    if (!$value$plusargs("label=%s", test_name)) test_name = test_to_run;
    if (!$value$plusargs("config=%s", config_name)) begin
      config_name = $sformatf("%0dsm_%0dk", Sms, Cfg.smem_kib);
    end
    void'($value$plusargs("seed=%d", seed));
    if (!$value$plusargs("timeout=%d", watchdog_cycles)) watchdog_cycles = 200000;
    verbose = $test$plusargs("verbose");
    trace_writes = verbose;
    void'($urandom(seed));
    tb_defaults();
    tb_clear_stats();
    ref_reset();
    tb_flush();
    $display("[0] %s: configuration %s, %0d SMs, %0d KiB, %0d banks, %0d trackers, seed %0d",
             test_name, config_name, Sms, Cfg.smem_kib, Cfg.banks, Cfg.trackers, seed);
    reset_dut(4);
    $asserton;
    wait_sweep();
    test_go = 1'b1;
    #1;
    if (!test_found) tb_error($sformatf("unknown test %s", test_to_run));
    else wait (test_done);
    repeat (10) @(posedge clk);
    finish_test();
  end

endmodule
