// Top-level cover points

`timescale 1ns / 1ps

module imd_tb_cover
  import imd_pkg::*;
  import imd_ref_pkg::*;
(
  input logic                       clk,
  input logic                       rst_n,
  input logic        [   Sms-1:0] issue_valid,
  input logic        [   Sms-1:0] issue_ready,
  input issue_beat_t [   Sms-1:0] issue_beat,
  input logic        [   Sms-1:0] wrsp_valid,
  input logic        [   Sms-1:0] wrsp_ready,
  input wrsp_t       [   Sms-1:0] wrsp,
  input logic        [   Sms-1:0] lmem_req_valid,
  input logic        [   Sms-1:0] lmem_req_ready,
  input lmem_req_t   [   Sms-1:0] lmem_req,
  input logic        [   Sms-1:0] lmem_rsp_valid,
  input logic        [   Sms-1:0] lmem_rsp_ready,
  input lmem_rsp_t   [   Sms-1:0] lmem_rsp,
  input logic        [   Sms-1:0] l1_drain_req,
  input logic        [   Sms-1:0] l1_inv_req,
  input logic        [   Sms-1:0] exit_req,
  input logic        [   Sms-1:0] exit_ack,
  input logic                     psel,
  input logic                     penable,
  input logic                     pwrite,
  input logic        [ApbAddrW-1:0] paddr,
  input logic        [      31:0] pwdata,
  input logic        [       3:0] pstrb,
  input logic        [      31:0] prdata,
  input logic                     pready,
  input logic                     pslverr,
  input logic                     irq
);

  typedef enum logic [2:0] {
    ShapeSingle,
    ShapeContiguous,
    ShapeStrided,
    ShapeScattered,
    ShapeBroadcast
  } shape_e;

  localparam logic [ApbAddrW-1:0] RegErrStatus = 12'h030;
  localparam logic [ApbAddrW-1:0] RegLaunchStatus = 12'h024;
  localparam logic [ApbAddrW-1:0] RegErrInfo = 12'h034;

  // Design taps
  node_cfg_t   [Sms-1:0]      node_cfg;
  err_report_t [Sms-1:0][1:0] err;
  logic        [Sms-1:0]      inbound_valid;
  req_flit_t   [Sms-1:0]      inbound_flit;
  logic        [Sms-1:0]      cbar_arrive;
  logic        [Sms-1:0]      cbar_release;
  logic        [Sms-1:0]      quiet;

  assign node_cfg      = imd_tb_top.u_dut.node_cfg;
  assign err           = imd_tb_top.u_dut.err;
  assign inbound_valid = imd_tb_top.u_dut.req_out_valid;
  assign inbound_flit  = imd_tb_top.u_dut.req_out_flit;
  assign cbar_arrive   = imd_tb_top.u_dut.cbar_arrive;
  assign cbar_release  = imd_tb_top.u_dut.cbar_release;
  assign quiet         = imd_tb_top.u_dut.quiet;

  function automatic logic [RankW-1:0] lane_rank(issue_beat_t beat, int unsigned lane);
    return beat.data[32*lane+OffsetW+:RankW];
  endfunction

  function automatic logic [OffsetW-1:0] lane_offset(issue_beat_t beat, int unsigned lane);
    return beat.data[32*lane+:OffsetW];
  endfunction

  // Classify the lane addresses of one command beat
  function automatic shape_e lane_shape(issue_beat_t beat);
    int first = -1;
    longint base = 0;
    longint stride = 0;
    bit have_stride = 1'b0;
    bit linear = 1'b1;
    bit same = 1'b1;
    for (int lane = 0; lane < Lanes; lane++) begin
      longint address;
      if (!beat.cmd.active[lane]) continue;
      address = longint'(beat.data[32*lane+:AddrW]);
      if (first < 0) begin
        first = lane;
        base  = address;
        continue;
      end
      if (address != base) same = 1'b0;
      if (!have_stride) begin
        stride = (address - base) / (lane - first);
        have_stride = 1'b1;
      end
      if (address != base + stride * (lane - first)) linear = 1'b0;
    end
    if (!have_stride) return ShapeSingle;
    if (same) return ShapeBroadcast;
    if (linear && stride == (longint'(1) << beat.cmd.size)) return ShapeContiguous;
    if (linear) return ShapeStrided;
    return ShapeScattered;
  endfunction

  function automatic int unsigned ones(logic [Warps-1:0] mask);
    return $countones(mask);
  endfunction

  // Command beats
  logic        [Sms-1:0]           command_next;
  logic        [Sms-1:0]           command;
  logic        [Sms-1:0]           first_command;
  logic        [Sms-1:0]           no_transfer_yet;
  logic        [Sms-1:0]           was_waiting;
  logic                            busy_before;
  logic        [Sms-1:0]           has_own;
  logic        [Sms-1:0]           has_remote;
  logic        [Sms-1:0]           multi_rank;
  shape_e      [Sms-1:0]           shape;
  logic        [Sms-1:0][2:0]      warp_size [Warps];
  logic        [Sms-1:0][31:0]     fence_open;
  logic        [Sms-1:0][31:0]     bulk_open;
  logic        [Sms-1:0][31:0]     wait_open;
  logic        [Sms-1:0][MaxSms-1:0] bulk_mask;
  logic        [Sms-1:0]           exited;
  logic        [Sms-1:0][7:0]      release_gap;
  logic                            corrected_held;
  logic                            random_initial_state;

  initial random_initial_state = $test$plusargs("verilator+rand+reset+2");

  always_comb begin
    for (int sm = 0; sm < Sms; sm++) begin
      command[sm] = issue_valid[sm] && issue_ready[sm] && command_next[sm];
      has_own[sm] = 1'b0;
      has_remote[sm] = 1'b0;
      multi_rank[sm] = 1'b0;
      for (int lane = 0; lane < Lanes; lane++) begin
        if (issue_beat[sm].cmd.active[lane]) begin
          if (lane_rank(issue_beat[sm], lane) == node_cfg[sm].rank) has_own[sm] = 1'b1;
          else has_remote[sm] = 1'b1;
        end
      end
      multi_rank[sm] = has_own[sm] && has_remote[sm];
      for (int lane = 1; lane < Lanes; lane++) begin
        if (issue_beat[sm].cmd.active[lane] && issue_beat[sm].cmd.active[0] &&
            lane_rank(issue_beat[sm], lane) != lane_rank(issue_beat[sm], 0)) begin
          multi_rank[sm] = 1'b1;
        end
      end
      shape[sm] = lane_shape(issue_beat[sm]);
    end
  end

  // Outstanding instructions per SM
  always @(posedge clk) begin
    if (!rst_n) begin
      command_next    <= '1;
      first_command   <= '1;
      no_transfer_yet <= '1;
      fence_open      <= '0;
      bulk_open       <= '0;
      wait_open       <= '0;
      bulk_mask       <= '0;
      exited          <= '0;
      corrected_held  <= 1'b0;
      for (int sm = 0; sm < Sms; sm++) release_gap[sm] <= 8'hFF;
    end else begin
      for (int sm = 0; sm < Sms; sm++) begin
        int unsigned fences;
        int unsigned copies;
        int unsigned waits;
        fences = fence_open[sm];
        copies = bulk_open[sm];
        waits  = wait_open[sm];

        // Count commands and completions
        if (issue_valid[sm] && issue_ready[sm]) command_next[sm] <= issue_beat[sm].last;
        if (issue_valid[sm] && issue_ready[sm]) no_transfer_yet[sm] <= 1'b0;
        if (command[sm]) begin
          first_command[sm] <= 1'b0;
          warp_size[issue_beat[sm].cmd.warp][sm] <= issue_beat[sm].cmd.size;
          case (issue_beat[sm].cmd.op)
            OpFenceRel, OpFenceAcq: fences++;
            OpTxbarWait: waits++;
            OpBulk: begin
              copies++;
              bulk_mask[sm] <= bulk_mask[sm] | issue_beat[sm].cmd.rank_mask;
            end
            default: ;
          endcase
        end
        if (wrsp_valid[sm] && wrsp_ready[sm] && wrsp[sm].last) begin
          case (wrsp[sm].op)
            OpFenceRel, OpFenceAcq: fences--;
            OpTxbarWait: waits -= ones(wrsp[sm].warp_mask);
            OpBulk: copies--;
            default: ;
          endcase
        end
        if (copies == 0) bulk_mask[sm] <= '0;
        fence_open[sm] <= fences;
        bulk_open[sm]  <= copies;
        wait_open[sm]  <= waits;

        // Track exits and barrier releases
        if (exit_ack[sm]) exited[sm] <= 1'b1;
        if (cbar_release[sm]) release_gap[sm] <= '0;
        else if (release_gap[sm] != 8'hFF) release_gap[sm] <= release_gap[sm] + 8'd1;
        if (err[sm][0].valid && err[sm][0].kind == ErrCorrected) corrected_held <= 1'b1;
      end
      if (psel && penable && pready && pwrite && paddr == RegErrStatus && pwdata[0]) begin
        corrected_held <= 1'b0;
      end
    end
  end

  // Note traffic and held requests of the previous cycle, across resets
  always @(posedge clk) begin
    busy_before <= issue_valid != '0 || lmem_req_valid != '0 || wrsp_valid != '0 || !(&quiet);
    was_waiting <= issue_valid & ~issue_ready;
  end

  // Loads and stores
  op_e    access_op;
  logic [2:0] access_size;
  logic   access_remote;
  shape_e access_shape;

  covergroup cg_access;
    cp_op: coverpoint access_op {bins load = {OpLoad}; bins store = {OpStore};}
    cp_size: coverpoint access_size {bins size[] = {[0 : 4]};}
    cp_target: coverpoint access_remote {bins own = {1'b0}; bins remote = {1'b1};}
    x_op_size_target: cross cp_op, cp_size, cp_target;
  endgroup

  covergroup cg_shape;
    cp_shape: coverpoint access_shape {
      bins contiguous = {ShapeContiguous};
      bins strided = {ShapeStrided};
      bins scattered = {ShapeScattered};
      bins broadcast = {ShapeBroadcast};
    }
    cp_size: coverpoint access_size {bins size[] = {[0 : 4]};}
    x_shape_size: cross cp_shape, cp_size;
  endgroup

  // Atomics
  amo_e amo_function;
  logic amo_wide;

  covergroup cg_atomic;
    cp_integer: coverpoint amo_function {
      bins add = {AmoAdd};
      bins min_signed = {AmoMinS};
      bins max_signed = {AmoMaxS};
      bins min_unsigned = {AmoMinU};
      bins max_unsigned = {AmoMaxU};
      bins and_bits = {AmoAnd};
      bins or_bits = {AmoOr};
      bins xor_bits = {AmoXor};
      bins exchange = {AmoExch};
      bins cas = {AmoCas};
    }
    cp_float: coverpoint amo_function {
      bins fadd = {AmoFAdd};
      bins fmin = {AmoFMin};
      bins fmax = {AmoFMax};
      bins half_add = {AmoHAdd2};
      bins bfloat_add = {AmoBAdd2};
    }
    cp_width: coverpoint amo_wide {bins bits32 = {1'b0}; bins bits64 = {1'b1};}
    cp_target: coverpoint access_remote {bins own = {1'b0}; bins remote = {1'b1};}
    x_integer_width_target: cross cp_integer, cp_width, cp_target;
    x_float_target: cross cp_float, cp_target;
  endgroup

  // Fences
  op_e    fence_op;
  scope_e fence_scope;

  covergroup cg_fence;
    cp_kind: coverpoint fence_op {bins releases = {OpFenceRel}; bins acquires = {OpFenceAcq};}
    cp_scope: coverpoint fence_scope {
      bins block = {ScopeBlock};
      bins cluster = {ScopeCluster};
      bins device = {ScopeDevice};
    }
    x_kind_scope: cross cp_kind, cp_scope;
  endgroup

  // Responses
  op_e     response_op;
  status_e response_status;
  logic [2:0] response_size;

  covergroup cg_load_response;
    cp_status: coverpoint response_status {
      bins ok = {StOk};
      bins rank = {StRank};
      bins range = {StRange};
      bins align = {StAlign};
      bins exited = {StExited};
      bins poison = {StPoison};
    }
    cp_rank_range: coverpoint response_status {bins rank = {StRank}; bins range = {StRange};}
    cp_align: coverpoint response_status {bins align = {StAlign};}
    cp_size: coverpoint response_size {bins size[] = {[0 : 4]};}
    cp_wide_size: coverpoint response_size {bins size[] = {[1 : 4]};}
    x_rank_range_size: cross cp_rank_range, cp_size;
    x_align_size: cross cp_align, cp_wide_size;
  endgroup

  covergroup cg_atomic_response;
    cp_status: coverpoint response_status {
      bins ok = {StOk};
      bins exited = {StExited};
      bins poison = {StPoison};
      bins unsupported = {StUnsupported};
    }
  endgroup

  covergroup cg_completion;
    cp_op: coverpoint response_op {
      bins txbar_wait = {OpTxbarWait};
      bins bulk = {OpBulk};
      bins fence_release = {OpFenceRel};
      bins fence_acquire = {OpFenceAcq};
      bins cbar_arrive = {OpCbarArrive};
      bins cbar_wait = {OpCbarWait};
    }
  endgroup

  // Error log
  err_kind_e error_kind;

  covergroup cg_error;
    cp_kind: coverpoint error_kind {
      bins corrected = {ErrCorrected};
      bins uncorrected = {ErrUncorrected};
      bins exited = {ErrExited};
      bins range = {ErrRange};
      bins posted = {ErrPosted};
    }
  endgroup

  // Registers
  logic [ApbAddrW-1:0] register_address;

  covergroup cg_register;
    cp_read: coverpoint register_address {
      bins id = {12'h000};
      bins version = {12'h004};
      bins features = {12'h008};
      bins params = {12'h00C};
      bins smem = {12'h010};
      bins status = {12'h014};
      bins remote_share = {12'h018};
      bins ecc_inject = {12'h01C};
      bins launch_status = {12'h024};
      bins err_status = {12'h030};
      bins err_info = {12'h034};
      bins err_offset = {12'h038};
      bins err_count = {12'h03C};
      bins irq_enable = {12'h040};
      bins ce_count = {12'h044};
      bins block_cfg = {12'h100};
      bins rank_map = {12'h104};
      bins block_state = {12'h10C};
    }
  endgroup

  cg_access          cg_access_i = new;
  cg_shape           cg_shape_i = new;
  cg_atomic          cg_atomic_i = new;
  cg_fence           cg_fence_i = new;
  cg_load_response   cg_load_response_i = new;
  cg_atomic_response cg_atomic_response_i = new;
  cg_completion      cg_completion_i = new;
  cg_error           cg_error_i = new;
  cg_register        cg_register_i = new;

  // Sample the covergroups
  always @(posedge clk) begin
    if (rst_n) begin
      for (int sm = 0; sm < Sms; sm++) begin
        if (command[sm]) begin
          access_op    = issue_beat[sm].cmd.op;
          access_size  = issue_beat[sm].cmd.size;
          access_shape = shape[sm];
          amo_function = issue_beat[sm].cmd.amo;
          amo_wide     = issue_beat[sm].cmd.size == 3'd3;
          fence_op     = issue_beat[sm].cmd.op;
          fence_scope  = issue_beat[sm].cmd.scope;
          if (access_op inside {OpLoad, OpStore}) begin
            cg_shape_i.sample();
            for (int remote = 0; remote < 2; remote++) begin
              access_remote = remote[0];
              if (remote ? has_remote[sm] : has_own[sm]) cg_access_i.sample();
            end
          end
          if (access_op == OpAtomic) begin
            for (int remote = 0; remote < 2; remote++) begin
              access_remote = remote[0];
              if (remote ? has_remote[sm] : has_own[sm]) cg_atomic_i.sample();
            end
          end
          if (access_op inside {OpFenceRel, OpFenceAcq}) cg_fence_i.sample();
        end

        if (wrsp_valid[sm] && wrsp_ready[sm] && wrsp[sm].last) begin
          response_op     = wrsp[sm].op;
          response_status = wrsp[sm].status;
          response_size   = warp_size[wrsp[sm].warp][sm];
          case (response_op)
            OpLoad: cg_load_response_i.sample();
            OpAtomic: cg_atomic_response_i.sample();
            default: cg_completion_i.sample();
          endcase
        end

        for (int port = 0; port < 2; port++) begin
          if (err[sm][port].valid) begin
            error_kind = err[sm][port].kind;
            cg_error_i.sample();
          end
        end
      end

      if (psel && penable && pready && !pwrite && !pslverr) begin
        register_address = paddr;
        cg_register_i.sample();
      end
    end
  end

  // Scenario flags per cycle
  logic own_meets_local;
  logic remote_meets_local_write;
  logic remote_meets_local_read;
  logic cas_meets_local_store;
  logic mixed_lane_errors;
  logic access_before_launch;
  logic all_lanes_one_word;
  logic fp64_atomic;
  logic partial_warp;
  logic several_ranks;
  logic cbar_back_to_back;
  logic poison_local_read;
  logic fence_failed;
  logic fence_response_stall;
  logic fence_after_reset;
  logic txbar_wake_several;
  logic txbar_wait_poison;
  logic txbar_waits_full;
  logic store_counted;
  logic bulk_counted;
  logic own_expect;
  logic cbar_wake_several;
  logic cbar_all_arrive;
  logic cbar_two_clusters;
  logic copy_multicast_all;
  logic copy_64k;
  logic copy_bad_args;
  logic copies_full;
  logic copy_ninth;
  logic multicast_overlap;
  logic exit_cas_inbound;
  logic exit_bulk_inbound;
  logic exit_atomic_refused;
  logic relaunch;
  logic clusters_side_by_side;
  logic rank_into_other_cluster;
  logic errors_one_node;
  logic errors_every_node;
  logic record_replaced;
  logic fence_open_any;
  logic bulk_open_any;
  logic exit_open_any;
  logic issue_gap;

  always_comb begin
    own_meets_local = 1'b0;
    remote_meets_local_write = 1'b0;
    remote_meets_local_read = 1'b0;
    cas_meets_local_store = 1'b0;
    mixed_lane_errors = 1'b0;
    access_before_launch = 1'b0;
    all_lanes_one_word = 1'b0;
    fp64_atomic = 1'b0;
    partial_warp = 1'b0;
    several_ranks = 1'b0;
    cbar_back_to_back = 1'b0;
    poison_local_read = 1'b0;
    fence_failed = 1'b0;
    fence_response_stall = 1'b0;
    fence_after_reset = 1'b0;
    txbar_wake_several = 1'b0;
    txbar_wait_poison = 1'b0;
    txbar_waits_full = 1'b0;
    store_counted = 1'b0;
    bulk_counted = 1'b0;
    own_expect = 1'b0;
    cbar_wake_several = 1'b0;
    cbar_two_clusters = 1'b0;
    copy_multicast_all = 1'b0;
    copy_64k = 1'b0;
    copy_bad_args = 1'b0;
    copies_full = 1'b0;
    copy_ninth = 1'b0;
    multicast_overlap = 1'b0;
    exit_cas_inbound = 1'b0;
    exit_bulk_inbound = 1'b0;
    exit_atomic_refused = 1'b0;
    relaunch = 1'b0;
    clusters_side_by_side = 1'b0;
    rank_into_other_cluster = 1'b0;
    errors_one_node = 1'b0;
    errors_every_node = 1'b1;
    fence_open_any = 1'b0;
    bulk_open_any = 1'b0;
    exit_open_any = |(exit_req & ~exit_ack);
    issue_gap = |(~issue_valid & ~command_next);
    cbar_all_arrive = &cbar_arrive;
    record_replaced = 1'b0;

    for (int sm = 0; sm < Sms; sm++) begin
      issue_cmd_t cmd;
      logic lmem_accept;
      cmd = issue_beat[sm].cmd;
      lmem_accept = lmem_req_valid[sm] && lmem_req_ready[sm];

      // Ports of one SM in one cycle
      if (command[sm] && has_own[sm] && cmd.op inside {OpLoad, OpStore, OpAtomic} && lmem_accept) begin
        own_meets_local = 1'b1;
      end
      if (inbound_valid[sm] && lmem_accept && lmem_req[sm].write) remote_meets_local_write = 1'b1;
      if (inbound_valid[sm] && lmem_accept && !lmem_req[sm].write) remote_meets_local_read = 1'b1;
      if (inbound_valid[sm] && inbound_flit[sm].op == ReqAtomic && inbound_flit[sm].amo == AmoCas &&
          lmem_accept && lmem_req[sm].write) begin
        for (int lane = 0; lane < Lanes; lane++) begin
          if (lmem_req[sm].active[lane] &&
              lmem_req[sm].word[lane][WordOffsetW-1:3] == inbound_flit[sm].sector) begin
            cas_meets_local_store = 1'b1;
          end
        end
      end

      // Commands
      if (command[sm]) begin
        if (cmd.op inside {OpLoad, OpStore} && cmd.active != '0 && !(&cmd.active)) partial_warp = 1'b1;
        if (cmd.op inside {OpLoad, OpStore} && multi_rank[sm]) several_ranks = 1'b1;
        if (cmd.op inside {OpLoad, OpStore, OpAtomic} && !node_cfg[sm].live) begin
          access_before_launch = 1'b1;
        end
        if (cmd.op == OpAtomic && &cmd.active && shape[sm] == ShapeBroadcast) begin
          all_lanes_one_word = 1'b1;
        end
        if (cmd.op == OpAtomic && cmd.amo inside {AmoFAdd, AmoFMin, AmoFMax} && cmd.size == 3'd3) begin
          fp64_atomic = 1'b1;
        end
        if (cmd.op inside {OpFenceRel, OpFenceAcq} && first_command[sm]) fence_after_reset = 1'b1;
        if (cmd.op == OpStore && cmd.txbar_en) store_counted = 1'b1;
        if (cmd.op == OpBulk && cmd.txbar_en) bulk_counted = 1'b1;
        if (cmd.op == OpTxbarExpect && cmd.addr[OffsetW+:RankW] == node_cfg[sm].rank) begin
          own_expect = 1'b1;
        end
        if (cmd.op == OpBulk && node_cfg[sm].size > 1 &&
            $countones(cmd.rank_mask) == int'(node_cfg[sm].size)) begin
          copy_multicast_all = 1'b1;
        end
        if (cmd.op == OpBulk && cmd.bytes == 32'd65536) copy_64k = 1'b1;
        if (cmd.op == OpBulk && bulk_open[sm] >= Copies) copy_ninth = 1'b1;
      end

      // Responses
      if (wrsp_valid[sm] && wrsp_ready[sm] && wrsp[sm].last) begin
        logic [7:0] seen;
        seen = '0;
        for (int lane = 0; lane < Lanes; lane++) seen[wrsp[sm].lane_status[lane]] = 1'b1;
        if (wrsp[sm].op == OpLoad && $countones(seen[7:1]) > 1) mixed_lane_errors = 1'b1;
        if (wrsp[sm].op == OpFenceRel && wrsp[sm].status != StOk) fence_failed = 1'b1;
        if (wrsp[sm].op == OpTxbarWait && ones(wrsp[sm].warp_mask) > 1) txbar_wake_several = 1'b1;
        if (wrsp[sm].op == OpTxbarWait && wrsp[sm].status == StPoison) txbar_wait_poison = 1'b1;
        if (wrsp[sm].op == OpCbarWait && ones(wrsp[sm].warp_mask) > 1) cbar_wake_several = 1'b1;
        if (wrsp[sm].op == OpBulk && wrsp[sm].status == StBulkArgs) copy_bad_args = 1'b1;
        if (wrsp[sm].op == OpAtomic && wrsp[sm].status == StExited) exit_atomic_refused = 1'b1;
      end
      if (wrsp_valid[sm] && !wrsp_ready[sm] && wrsp[sm].op inside {OpFenceRel, OpFenceAcq}) begin
        fence_response_stall = 1'b1;
      end
      if (lmem_rsp_valid[sm] && lmem_rsp_ready[sm] && |lmem_rsp[sm].poison) poison_local_read = 1'b1;

      // Outstanding work
      if (wait_open[sm] >= Warps) txbar_waits_full = 1'b1;
      if (bulk_open[sm] >= Copies) copies_full = 1'b1;
      if (fence_open[sm] != 0) fence_open_any = 1'b1;
      if (bulk_open[sm] != 0) bulk_open_any = 1'b1;
      for (int other = 0; other < Sms; other++) begin
        if (other != sm && $countones(bulk_mask[sm]) > 1 && $countones(bulk_mask[other]) > 1 &&
            |(bulk_mask[sm] & bulk_mask[other])) begin
          multicast_overlap = 1'b1;
        end
      end

      // Exit
      if (exit_req[sm] && !exit_ack[sm] && inbound_valid[sm]) begin
        if (inbound_flit[sm].op == ReqAtomic && inbound_flit[sm].amo == AmoCas) exit_cas_inbound = 1'b1;
        if (inbound_flit[sm].op == ReqBulk) exit_bulk_inbound = 1'b1;
      end
      if (exited[sm] && node_cfg[sm].live) relaunch = 1'b1;
      if (cbar_release[sm] && release_gap[sm] < 8'd40) cbar_back_to_back = 1'b1;

      // Clusters
      for (int other = 0; other < Sms; other++) begin
        if (node_cfg[sm].live && node_cfg[other].live &&
            node_cfg[sm].cluster != node_cfg[other].cluster) begin
          clusters_side_by_side = 1'b1;
          if (cbar_release[sm]) cbar_two_clusters = 1'b1;
        end
      end
      if (node_cfg[sm].live) begin
        for (int rank = 0; rank < Sms; rank++) begin
          int unsigned peer;
          peer = int'(node_cfg[sm].rank_map[rank]);
          if (rank < int'(node_cfg[sm].size) && peer < Sms &&
              (!node_cfg[peer].live || node_cfg[peer].cluster != node_cfg[sm].cluster)) begin
            rank_into_other_cluster = 1'b1;
          end
        end
      end

      // Error reports
      if (err[sm][0].valid && (err[sm][1].valid || err[sm][0].extra != 0)) errors_one_node = 1'b1;
      if (!err[sm][0].valid) errors_every_node = 1'b0;
      if (err[sm][0].valid && err[sm][0].kind == ErrUncorrected && corrected_held) begin
        record_replaced = 1'b1;
      end
    end
  end

  // Loads, stores and coalescing
  c_partial_warp: cover property (@(posedge clk) disable iff (!rst_n) partial_warp);
  c_several_ranks: cover property (@(posedge clk) disable iff (!rst_n) several_ranks);

  // Ports meeting in one SM
  c_own_meets_local: cover property (@(posedge clk) disable iff (!rst_n) own_meets_local);
  c_remote_meets_local_write: cover property (@(posedge clk) disable iff (!rst_n) remote_meets_local_write);
  c_remote_meets_local_read: cover property (@(posedge clk) disable iff (!rst_n) remote_meets_local_read);
  c_cas_meets_local_store: cover property (@(posedge clk) disable iff (!rst_n) cas_meets_local_store);

  // ECC and errors
  c_poison_local_read: cover property (@(posedge clk) disable iff (!rst_n) poison_local_read);
  c_all_lanes_one_word: cover property (@(posedge clk) disable iff (!rst_n) all_lanes_one_word);
  c_record_replaced: cover property (@(posedge clk) disable iff (!rst_n) record_replaced);
  c_irq_raised: cover property (@(posedge clk) disable iff (!rst_n) $rose(irq));
  c_irq_cleared: cover property (@(posedge clk) disable iff (!rst_n) $fell(irq));
  c_log_cleared: cover property (@(posedge clk) disable iff (!rst_n)
    psel && penable && pready && pwrite && paddr == RegErrStatus && pwdata[0]);
  c_log_overflow: cover property (@(posedge clk) disable iff (!rst_n)
    psel && penable && pready && !pwrite && paddr == RegErrStatus && prdata[1]);
  c_errors_one_node: cover property (@(posedge clk) disable iff (!rst_n) errors_one_node);
  c_errors_every_node: cover property (@(posedge clk) disable iff (!rst_n) errors_every_node);
  c_mixed_lane_errors: cover property (@(posedge clk) disable iff (!rst_n) mixed_lane_errors);
  c_access_before_launch: cover property (@(posedge clk) disable iff (!rst_n) access_before_launch);
  c_fp64_atomic: cover property (@(posedge clk) disable iff (!rst_n) fp64_atomic);

  // Clusters and launch
  c_clusters_side_by_side: cover property (@(posedge clk) disable iff (!rst_n) clusters_side_by_side);
  c_rank_into_other_cluster: cover property (@(posedge clk) disable iff (!rst_n) rank_into_other_cluster);
  c_launch_done: cover property (@(posedge clk) disable iff (!rst_n)
    psel && penable && pready && !pwrite && paddr == RegLaunchStatus && prdata[1:0] == 2'd1);
  c_launch_logged: cover property (@(posedge clk) disable iff (!rst_n)
    psel && penable && pready && !pwrite && paddr == RegErrInfo && prdata[2:0] == 3'(ErrLaunch));
  c_launch_refused: cover property (@(posedge clk) disable iff (!rst_n)
    psel && penable && pready && !pwrite && paddr == RegLaunchStatus && prdata[1:0] == 2'd2);

  // Registers
  c_register_error: cover property (@(posedge clk) disable iff (!rst_n) psel && penable && pready && pslverr);
  c_register_strobes: cover property (@(posedge clk) disable iff (!rst_n)
    psel && penable && pready && pwrite && pstrb != 4'hF && !pslverr);
  c_register_low_bits: cover property (@(posedge clk) disable iff (!rst_n) psel && penable && paddr[1:0] != 0);

  // Backpressure and reset
  c_response_stall: cover property (@(posedge clk) disable iff (!rst_n) |(wrsp_valid & ~wrsp_ready));
  c_local_response_stall: cover property (@(posedge clk) disable iff (!rst_n) |(lmem_rsp_valid & ~lmem_rsp_ready));
  c_issue_beat_gap: cover property (@(posedge clk) disable iff (!rst_n) issue_gap);
  c_reset_in_traffic: cover property (@(posedge clk) $fell(rst_n) && busy_before);
  c_held_until_ready: cover property (@(posedge clk) disable iff (!rst_n)
    |(no_transfer_yet & was_waiting & issue_valid & issue_ready));
  c_random_initial_state: cover property (@(posedge clk) disable iff (!rst_n) random_initial_state && |command);

  // Fences
  c_l1_drain: cover property (@(posedge clk) disable iff (!rst_n) $rose(|l1_drain_req));
  c_l1_invalidate: cover property (@(posedge clk) disable iff (!rst_n) $rose(|l1_inv_req));
  c_fence_response_stall: cover property (@(posedge clk) disable iff (!rst_n) fence_response_stall);
  c_fence_failed: cover property (@(posedge clk) disable iff (!rst_n) fence_failed);
  c_reset_in_fence: cover property (@(posedge clk) $fell(rst_n) && fence_open_any);
  c_fence_after_reset: cover property (@(posedge clk) disable iff (!rst_n) fence_after_reset);

  // Cluster barrier
  c_cbar_all_arrive: cover property (@(posedge clk) disable iff (!rst_n) cbar_all_arrive);
  c_cbar_two_clusters: cover property (@(posedge clk) disable iff (!rst_n) cbar_two_clusters);
  c_cbar_wake_several: cover property (@(posedge clk) disable iff (!rst_n) cbar_wake_several);
  c_cbar_back_to_back: cover property (@(posedge clk) disable iff (!rst_n) cbar_back_to_back);

  // Transaction barriers
  c_store_counted: cover property (@(posedge clk) disable iff (!rst_n) store_counted);
  c_own_expect: cover property (@(posedge clk) disable iff (!rst_n) own_expect);
  c_txbar_wake_several: cover property (@(posedge clk) disable iff (!rst_n) txbar_wake_several);
  c_txbar_wait_poison: cover property (@(posedge clk) disable iff (!rst_n) txbar_wait_poison);
  c_txbar_waits_full: cover property (@(posedge clk) disable iff (!rst_n) txbar_waits_full);

  // Bulk copies and multicast
  c_bulk_counted: cover property (@(posedge clk) disable iff (!rst_n) bulk_counted);
  c_copy_multicast_all: cover property (@(posedge clk) disable iff (!rst_n) copy_multicast_all);
  c_copy_64k: cover property (@(posedge clk) disable iff (!rst_n) copy_64k);
  c_copy_bad_args: cover property (@(posedge clk) disable iff (!rst_n) copy_bad_args);
  c_copies_full: cover property (@(posedge clk) disable iff (!rst_n) copies_full);
  c_copy_ninth: cover property (@(posedge clk) disable iff (!rst_n) copy_ninth);
  c_multicast_overlap: cover property (@(posedge clk) disable iff (!rst_n) multicast_overlap);
  c_reset_in_copy: cover property (@(posedge clk) $fell(rst_n) && bulk_open_any);

  // Exit
  c_exit_cas_inbound: cover property (@(posedge clk) disable iff (!rst_n) exit_cas_inbound);
  c_exit_bulk_inbound: cover property (@(posedge clk) disable iff (!rst_n) exit_bulk_inbound);
  c_exit_atomic_refused: cover property (@(posedge clk) disable iff (!rst_n) exit_atomic_refused);
  c_relaunch: cover property (@(posedge clk) disable iff (!rst_n) relaunch);
  c_reset_in_exit: cover property (@(posedge clk) $fell(rst_n) && exit_open_any);

  // Watchdog, poisoned copies, releases behind releases and wakes near flips and copies
  localparam logic [ApbAddrW-1:0] RegWdogLimit = 12'h050;
  localparam logic [ApbAddrW-1:0] RegWdogWaitLimit = 12'h054;
  localparam logic [ApbAddrW-1:0] RegWdogWaitExpired = 12'h05C;

  logic [Sms-1:0][Warps-1:0] release_open;
  scope_e [Sms-1:0][Warps-1:0] release_scope;
  logic [Sms-1:0][4:0] since_wake;
  logic release_behind_release;
  logic wait_after_wake;
  logic wake_during_copy;
  logic copy_poisoned;

  // Track open releases and recent wakes per SM
  always @(posedge clk) begin
    if (!rst_n) begin
      release_open <= '0;
      for (int sm = 0; sm < Sms; sm++) since_wake[sm] <= '1;
    end else begin
      for (int sm = 0; sm < Sms; sm++) begin
        if (command[sm] && issue_beat[sm].cmd.op == OpFenceRel) begin
          release_open[sm][issue_beat[sm].cmd.warp] <= 1'b1;
          release_scope[sm][issue_beat[sm].cmd.warp] <= issue_beat[sm].cmd.scope;
        end
        if (wrsp_valid[sm] && wrsp_ready[sm] && wrsp[sm].op == OpFenceRel) begin
          release_open[sm][wrsp[sm].warp] <= 1'b0;
        end
        if (wrsp_valid[sm] && wrsp_ready[sm] && wrsp[sm].op == OpTxbarWait) since_wake[sm] <= '0;
        else if (since_wake[sm] != '1) since_wake[sm] <= since_wake[sm] + 5'd1;
      end
    end
  end

  always_comb begin
    release_behind_release = 1'b0;
    wait_after_wake = 1'b0;
    wake_during_copy = 1'b0;
    copy_poisoned = 1'b0;
    for (int sm = 0; sm < Sms; sm++) begin
      if (command[sm] && issue_beat[sm].cmd.op == OpFenceRel) begin
        for (int warp = 0; warp < Warps; warp++) begin
          if (release_open[sm][warp] && release_scope[sm][warp] != issue_beat[sm].cmd.scope) begin
            release_behind_release = 1'b1;
          end
        end
      end
      if (command[sm] && issue_beat[sm].cmd.op == OpTxbarWait && since_wake[sm] < 5'd16) begin
        wait_after_wake = 1'b1;
      end
      if (wrsp_valid[sm] && wrsp_ready[sm] && wrsp[sm].op == OpTxbarWait) begin
        for (int other = 0; other < Sms; other++) begin
          if (other != sm && bulk_open[other] != 0) wake_during_copy = 1'b1;
        end
      end
      if (wrsp_valid[sm] && wrsp_ready[sm] && wrsp[sm].op == OpBulk && wrsp[sm].status == StPoison)
      begin
        copy_poisoned = 1'b1;
      end
    end
  end

  c_watchdog_limit_set: cover property (@(posedge clk) disable iff (!rst_n)
      psel && penable && pready && pwrite && paddr == RegWdogLimit && pwdata[15:0] != 16'd64);
  c_watchdog_wait_limit_set: cover property (@(posedge clk) disable iff (!rst_n)
      psel && penable && pready && pwrite && paddr == RegWdogWaitLimit && pwdata[15:0] != 16'd0);
  c_watchdog_logged: cover property (@(posedge clk) disable iff (!rst_n)
      psel && penable && pready && !pwrite && paddr == RegErrInfo && prdata[2:0] == 3'(ErrWatchdog));
  c_watchdog_wait_logged: cover property (@(posedge clk) disable iff (!rst_n)
      psel && penable && pready && !pwrite && paddr == RegWdogWaitExpired && prdata != '0);
  c_copy_poisoned: cover property (@(posedge clk) disable iff (!rst_n) copy_poisoned);
  c_release_behind_release: cover property (@(posedge clk) disable iff (!rst_n) release_behind_release);
  c_wait_after_wake: cover property (@(posedge clk) disable iff (!rst_n) wait_after_wake);
  c_wake_during_copy: cover property (@(posedge clk) disable iff (!rst_n) wake_during_copy);

endmodule

bind imd_tb_top imd_tb_cover u_cover (.*);
