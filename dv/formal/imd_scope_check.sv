// Scope unit properties

module imd_scope_check
  import imd_pkg::*;
#(
    parameter  cfg_t        Cfg    = CfgDefault,
    parameter  type         wrsp_t = imd_pkg::wrsp_t,
    parameter  int unsigned CountW = 7,
    parameter  int unsigned LocalW = 4,
    localparam int unsigned Sms    = Cfg.cluster_sms
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 pick_i,
    input logic       [   SmW-1:0]              node_id_i,
    input logic                                 cmd_valid_i,
    input issue_cmd_t                           cmd_i,
    input logic                                 done_valid_o,
    input logic                                 done_ready_i,
    input wrsp_t                                done_o,
    input logic                                 epoch_o,
    input logic                                 write_sent_i,
    input logic       [   SmW-1:0]              write_sent_dest_i,
    input logic                                 write_sent_epoch_i,
    input logic                                 write_acked_i,
    input logic       [   SmW-1:0]              write_acked_source_i,
    input logic                                 write_acked_epoch_i,
    input logic                                 local_write_i,
    input logic                                 local_write_done_i,
    input logic                                 bulk_count_i,
    input logic       [MaxSms-1:0]              bulk_count_mask_i,
    input logic                                 bulk_acked_i,
    input logic       [   SmW-1:0]              bulk_acked_source_i,
    input logic                                 bulk_acked_epoch_i,
    input logic                                 read_start_i,
    input logic                                 read_done_i,
    input logic                                 l1_drain_req_o,
    input logic                                 l1_drain_ack_i,
    input logic                                 l1_inv_req_o,
    input logic                                 l1_inv_ack_i,
    input logic                                 idle_o,
    input logic       [       1:0][Sms-1:0][CountW-1:0] count_i,
    input logic       [       1:0][LocalW-1:0]          local_count_i,
    input logic       [       1:0][MaxSms-1:0]          pending_i
);

  // A tracker, a local write or a copy each hold one count
  localparam int unsigned CountMax = Cfg.trackers + LocalWrites + Copies;
  localparam int unsigned ReadsMax = Cfg.trackers + 1;
  localparam int unsigned ShadowW = $clog2(CountMax + 4);
  localparam int unsigned ReadsW = $clog2(ReadsMax + 2);
  localparam int unsigned RingW = $clog2(LocalWrites);
  localparam int unsigned Ring = 1 << RingW;

  typedef logic [ShadowW-1:0] shadow_t;

  // Writes in flight, and those among them sent before the tracked fence
  shadow_t [1:0][Sms-1:0] flight_q;
  shadow_t [1:0][Sms-1:0] before_q;
  shadow_t [1:0][Sms-1:0] flight_d;
  shadow_t [1:0][Sms-1:0] before_d;
  shadow_t [1:0][Sms-1:0] raise;
  shadow_t [1:0][Sms-1:0] acked;
  logic    [Ring-1:0]     local_epoch_q;
  logic    [RingW-1:0]    local_head_q;
  logic    [LocalW-1:0]   local_flight_q;
  logic    [1:0][LocalW-1:0] local_epoch_count_q;
  logic    [LocalW-1:0]   local_before_q;
  logic    [ReadsW-1:0]   reads_flight_q;
  logic    [ReadsW-1:0]   reads_before_q;
  logic                   drain_ack_q;
  logic                   inv_ack_q;
  logic                   drain_req_q;
  logic                   inv_req_q;
  logic                   local_head_epoch;
  logic                   local_done_before;

  // The tracked fence and the warps with a fence outstanding
  logic                   tracked_q;
  logic                   tracked_release_q;
  scope_e                 tracked_scope_q;
  logic    [ WarpW-1:0]   tracked_warp_q;
  logic    [ Warps-1:0]   outstanding_q;
  logic    [       1:0]   drain_phase_q;
  logic    [       1:0]   inv_phase_q;
  logic    [ Warps-1:0]   completed;
  logic                   is_fence;
  logic                   is_release;
  logic                   track;
  logic                   tracked_done;
  logic                   tracked_clear;

  assign is_fence = cmd_i.op inside {OpFenceRel, OpFenceAcq, OpCbarArrive};
  assign is_release = cmd_i.op inside {OpFenceRel, OpCbarArrive};
  assign track = cmd_valid_i && is_fence && pick_i && !tracked_q;

  // Name the warps each completion beat completes
  always_comb begin
    completed = '0;
    if (done_valid_o && done_ready_i) begin
      completed = (done_o.op == OpCbarWait) ? done_o.warp_mask : (Warps'(1) << done_o.warp);
    end
  end

  assign tracked_done = tracked_q && done_valid_o && (done_o.warp == tracked_warp_q) &&
      (done_o.op != OpCbarWait);
  assign tracked_clear = tracked_done && done_ready_i;

  // Local writes are performed in acceptance order, so the oldest leaves first
  assign local_head_epoch = local_epoch_q[local_head_q];
  assign local_done_before = local_write_done_i && (local_before_q != '0);

  // Count writes and copies per epoch and destination
  always_comb begin
    for (int epoch = 0; epoch < 2; epoch++) begin
      for (int dest = 0; dest < Sms; dest++) begin
        raise[epoch][dest] =
            shadow_t'(write_sent_i && write_sent_dest_i == SmW'(dest) &&
                      write_sent_epoch_i == 1'(epoch)) +
            shadow_t'(bulk_count_i && bulk_count_mask_i[dest] && epoch_o == 1'(epoch));
        acked[epoch][dest] =
            shadow_t'(write_acked_i && write_acked_source_i == SmW'(dest) &&
                      write_acked_epoch_i == 1'(epoch)) +
            shadow_t'(bulk_acked_i && bulk_acked_source_i == SmW'(dest) &&
                      bulk_acked_epoch_i == 1'(epoch));
      end
    end
  end

  // Charge acknowledgments to writes sent after the fence first. They carry no identity, and
  // this choice leaves the most earlier writes in flight, so it covers every other charging.
  always_comb begin
    for (int epoch = 0; epoch < 2; epoch++) begin
      for (int dest = 0; dest < Sms; dest++) begin
        shadow_t after;
        after = flight_q[epoch][dest] - before_q[epoch][dest];
        flight_d[epoch][dest] = flight_q[epoch][dest] + raise[epoch][dest] - acked[epoch][dest];
        before_d[epoch][dest] = before_q[epoch][dest] -
            ((acked[epoch][dest] > after) ? acked[epoch][dest] - after : '0);
        if (track) begin
          before_d[epoch][dest] = flight_d[epoch][dest];
        end
      end
    end
  end

  // Step through the four phases of one handshake: raised while the acknowledge was low,
  // acknowledged, then the acknowledge lowered
  function automatic logic [1:0] next_phase(logic [1:0] phase, logic req, logic req_q,
                                            logic ack_q, logic ack);
    unique case (phase)
      2'd0: return (req && !req_q && !ack_q) ? (ack ? 2'd2 : 2'd1) : 2'd0;
      2'd1: return ack ? 2'd2 : 2'd1;
      2'd2: return ack ? 2'd2 : 2'd3;
      default: return 2'd3;
    endcase
  endfunction

  // Follow the L1 acknowledges through a reset of the block, because the L1 is not reset with it
  // and may still hold the acknowledge of an earlier handshake
  always_ff @(posedge clk) begin
    drain_ack_q <= l1_drain_ack_i;
    inv_ack_q   <= l1_inv_ack_i;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_q            <= '0;
      before_q            <= '0;
      local_epoch_q       <= '0;
      drain_req_q         <= 1'b0;
      inv_req_q           <= 1'b0;
      drain_phase_q       <= '0;
      inv_phase_q         <= '0;
      local_head_q        <= '0;
      local_flight_q      <= '0;
      local_epoch_count_q <= '0;
      local_before_q      <= '0;
      reads_flight_q      <= '0;
      reads_before_q      <= '0;
      tracked_q           <= 1'b0;
      tracked_release_q   <= 1'b0;
      tracked_scope_q     <= ScopeBlock;
      tracked_warp_q      <= '0;
      outstanding_q       <= '0;
    end else begin
      flight_q <= flight_d;
      before_q <= before_d;

      // Queue the epochs of local writes
      if (local_write_i) begin
        local_epoch_q[RingW'(local_head_q + RingW'(local_flight_q))] <= epoch_o;
      end
      local_head_q <= local_head_q + RingW'(local_write_done_i);
      local_flight_q <= local_flight_q + LocalW'(local_write_i) - LocalW'(local_write_done_i);
      for (int epoch = 0; epoch < 2; epoch++) begin
        local_epoch_count_q[epoch] <= local_epoch_count_q[epoch] +
            LocalW'(local_write_i && epoch_o == 1'(epoch)) -
            LocalW'(local_write_done_i && local_head_epoch == 1'(epoch));
      end
      local_before_q <= track ? local_flight_q + LocalW'(local_write_i) -
          LocalW'(local_write_done_i) : local_before_q - LocalW'(local_done_before);

      // Count loads and atomics
      reads_flight_q <= reads_flight_q + ReadsW'(read_start_i) - ReadsW'(read_done_i);
      reads_before_q <= track ? reads_flight_q + ReadsW'(read_start_i) - ReadsW'(read_done_i) :
          reads_before_q - ReadsW'(read_done_i && reads_before_q != '0);

      // Follow the handshakes and the fences
      drain_req_q <= l1_drain_req_o;
      inv_req_q <= l1_inv_req_o;
      drain_phase_q <= track ? '0 : next_phase(
          drain_phase_q, l1_drain_req_o, drain_req_q, drain_ack_q, l1_drain_ack_i
      );
      inv_phase_q <= track ? '0 : next_phase(
          inv_phase_q, l1_inv_req_o, inv_req_q, inv_ack_q, l1_inv_ack_i
      );
      outstanding_q <= (outstanding_q & ~completed) |
          (cmd_valid_i ? (Warps'(1) << cmd_i.warp) : '0);
      if (track) begin
        tracked_q         <= 1'b1;
        tracked_release_q <= is_release;
        tracked_scope_q   <= (cmd_i.op == OpCbarArrive) ? ScopeCluster : cmd_i.scope;
        tracked_warp_q    <= cmd_i.warp;
      end else if (tracked_clear) begin
        tracked_q <= 1'b0;
      end
    end
  end

  // Device scope needs a whole L1 handshake begun after the tracked fence, and a request rises
  // only while its acknowledge is low
  logic handshake_done;
  logic requests_wait;

  assign handshake_done = (tracked_scope_q != ScopeDevice) ||
      ((tracked_release_q ? drain_phase_q : inv_phase_q) == 2'd3);
  assign requests_wait = !(l1_drain_req_o && !drain_req_q && drain_ack_q) &&
      !(l1_inv_req_o && !inv_req_q && inv_ack_q);

  // Writes of the tracked release still in flight in its scope, local ones always included
  logic writes_left;
  logic counts_match;

  always_comb begin
    writes_left = (local_before_q != '0);
    for (int epoch = 0; epoch < 2; epoch++) begin
      for (int dest = 0; dest < Sms; dest++) begin
        if ((tracked_scope_q != ScopeBlock || node_id_i == SmW'(dest)) &&
            before_q[epoch][dest] != '0) begin
          writes_left = 1'b1;
        end
      end
    end
  end

  // Compare every counter with the writes in flight
  always_comb begin
    counts_match = 1'b1;
    for (int epoch = 0; epoch < 2; epoch++) begin
      if (local_count_i[epoch] != local_epoch_count_q[epoch]) begin
        counts_match = 1'b0;
      end
      for (int dest = 0; dest < Sms; dest++) begin
        if (shadow_t'(count_i[epoch][dest]) != flight_q[epoch][dest] +
            ((node_id_i == SmW'(dest)) ? shadow_t'(local_epoch_count_q[epoch]) : '0)) begin
          counts_match = 1'b0;
        end
      end
    end
  end

  // Expect the unit idle once nothing has been outstanding for two cycles
  logic quiet;
  logic quiet_q;
  logic idle_agrees;

  always_comb begin
    quiet = outstanding_q == '0 && !cmd_valid_i && !done_valid_o && local_flight_q == '0 &&
        !l1_drain_req_o && !l1_drain_ack_i && !l1_inv_req_o && !l1_inv_ack_i;
    for (int epoch = 0; epoch < 2; epoch++) begin
      for (int dest = 0; dest < Sms; dest++) begin
        if (flight_q[epoch][dest] != '0) begin
          quiet = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiet_q <= 1'b0;
    end else begin
      quiet_q <= quiet;
    end
  end

  assign idle_agrees = !(quiet && quiet_q) || idle_o;

  // Expect the pending view to show exactly the counters that are not zero
  logic pending_agrees;

  always_comb begin
    pending_agrees = 1'b1;
    for (int epoch = 0; epoch < 2; epoch++) begin
      for (int dest = 0; dest < Sms; dest++) begin
        if (pending_i[epoch][dest] != (count_i[epoch][dest] != '0)) begin
          pending_agrees = 1'b0;
        end
      end
      if ((pending_i[epoch] >> Sms) != '0) begin
        pending_agrees = 1'b0;
      end
    end
  end

  // Rules of the request agent, the node and the L1 that the unit relies on
  logic [Warps-1:0] warp_bit;
  logic             acks_legal;
  logic             within_capacity;
  logic             handshakes_legal;
  logic             command_legal;

  assign warp_bit = Warps'(1) << cmd_i.warp;

  always_comb begin
    acks_legal = (!local_write_done_i || local_flight_q != '0) &&
        (!read_done_i || reads_flight_q != '0) &&
        (!write_acked_i || int'(write_acked_source_i) < Sms) &&
        (!bulk_acked_i || int'(bulk_acked_source_i) < Sms) &&
        (!write_sent_i || int'(write_sent_dest_i) < Sms) &&
        (!bulk_count_i || (bulk_count_mask_i >> Sms) == '0);
    for (int epoch = 0; epoch < 2; epoch++) begin
      for (int dest = 0; dest < Sms; dest++) begin
        if (acked[epoch][dest] > flight_q[epoch][dest]) begin
          acks_legal = 1'b0;
        end
      end
    end
    within_capacity = (local_flight_q + LocalW'(local_write_i) <= LocalW'(LocalWrites)) &&
        (reads_flight_q + ReadsW'(read_start_i) <= ReadsW'(ReadsMax));
    for (int epoch = 0; epoch < 2; epoch++) begin
      for (int dest = 0; dest < Sms; dest++) begin
        if (flight_q[epoch][dest] + raise[epoch][dest] + shadow_t'(LocalWrites) >
            shadow_t'(CountMax)) begin
          within_capacity = 1'b0;
        end
      end
    end
    handshakes_legal = (l1_drain_ack_i == drain_ack_q || l1_drain_req_o != drain_ack_q) &&
        (l1_inv_ack_i == inv_ack_q || l1_inv_req_o != inv_ack_q);
    command_legal = !cmd_valid_i || ((outstanding_q & warp_bit) == '0 &&
        (cmd_i.op inside {OpFenceRel, OpFenceAcq, OpCbarArrive, OpCbarWait}) &&
        (cmd_i.scope inside {ScopeBlock, ScopeCluster, ScopeDevice}));
  end

`ifdef FORMAL
  always_comb begin
    if (rst_n) begin
      assume (acks_legal);
      assume (within_capacity);
      assume (handshakes_legal);
      assume (command_legal);
    end
  end

  release_after_writes_f :
  assert property (@(posedge clk) !rst_n || !(tracked_done && tracked_release_q) || !writes_left);
  acquire_after_reads_f :
  assert property (@(posedge clk) !rst_n || !(tracked_done && !tracked_release_q) ||
                   reads_before_q == '0);
  counters_match_f :
  assert property (@(posedge clk) !rst_n || counts_match);
  idle_agrees_f :
  assert property (@(posedge clk) !rst_n || idle_agrees);
  pending_agrees_f :
  assert property (@(posedge clk) !rst_n || pending_agrees);
  requests_wait_f :
  assert property (@(posedge clk) !rst_n || requests_wait);
  device_fence_handshake_f :
  assert property (@(posedge clk) !rst_n || !tracked_done || handshake_done);
`else
  acks_legal_m :
  assert property (@(posedge clk) disable iff (!rst_n) acks_legal);
  within_capacity_m :
  assert property (@(posedge clk) disable iff (!rst_n) within_capacity);
  handshakes_legal_m :
  assert property (@(posedge clk) disable iff (!rst_n) handshakes_legal);
  command_legal_m :
  assert property (@(posedge clk) disable iff (!rst_n) command_legal);

  release_after_writes_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   tracked_done && tracked_release_q |-> !writes_left);
  acquire_after_reads_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   tracked_done && !tracked_release_q |-> reads_before_q == '0);
  counters_match_a :
  assert property (@(posedge clk) disable iff (!rst_n) counts_match);
  idle_agrees_a :
  assert property (@(posedge clk) disable iff (!rst_n) quiet && quiet_q |-> idle_o);
  pending_agrees_a :
  assert property (@(posedge clk) disable iff (!rst_n) pending_agrees);
  requests_wait_a :
  assert property (@(posedge clk) disable iff (!rst_n) requests_wait);
  device_fence_handshake_a :
  assert property (@(posedge clk) disable iff (!rst_n) tracked_done |-> handshake_done);
`endif

endmodule
