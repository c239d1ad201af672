// Imst-DSM node

module imd_node
  import imd_pkg::*;
  import imd_req_pkg::*;
#(
  parameter cfg_t Cfg = CfgDefault,
  parameter type issue_beat_t = imd_pkg::issue_beat_t,
  parameter type wrsp_t = imd_pkg::wrsp_t,
  parameter type lmem_req_t = imd_pkg::lmem_req_t,
  parameter type lmem_rsp_t = imd_pkg::lmem_rsp_t,
  parameter type req_flit_t = imd_pkg::req_flit_t,
  parameter type rsp_flit_t = imd_pkg::rsp_flit_t,
  localparam int unsigned Sms = Cfg.cluster_sms
) (
  input  logic                   clk,
  input  logic                   rst_n,
  input  logic [        SmW-1:0] node_id_i,
  // Warp issue and response
  input  logic                   issue_valid_i,
  output logic                   issue_ready_o,
  input  issue_beat_t            issue_beat_i,
  output logic                   wrsp_valid_o,
  input  logic                   wrsp_ready_i,
  output wrsp_t                  wrsp_o,
  // Local memory
  input  logic                   lmem_req_valid_i,
  output logic                   lmem_req_ready_o,
  input  lmem_req_t              lmem_req_i,
  output logic                   lmem_rsp_valid_o,
  input  logic                   lmem_rsp_ready_i,
  output lmem_rsp_t              lmem_rsp_o,
  // L1 handshakes
  output logic                   l1_drain_req_o,
  input  logic                   l1_drain_ack_i,
  output logic                   l1_inv_req_o,
  input  logic                   l1_inv_ack_i,
  // Block exit, cluster barrier and watchdog
  output status_e                exit_status_o,
  input  logic [     MaxSms-1:0] hold_dest_i,
  output logic [     MaxSms-1:0] busy_dest_o,
  output logic                   quiet_o,
  output logic                   target_idle_o,
  output logic                   cbar_arrive_o,
  input  logic                   cbar_release_i,
  output watch_t                 watch_o,
  // Request network, out of this node
  output logic                   req_out_valid_o,
  output logic                   req_out_channel_o,
  output logic [        Sms-1:0] req_out_dest_o,
  output req_flit_t              req_out_flit_o,
  input  logic [ReqChannels-1:0] req_out_credit_i,
  // Request network, into this node
  input  logic                   req_in_valid_i,
  input  logic                   req_in_channel_i,
  input  req_flit_t              req_in_flit_i,
  output logic [ReqChannels-1:0] req_in_credit_o,
  // Response network, out of this node
  output logic                   rsp_out_valid_o,
  output logic [        Sms-1:0] rsp_out_dest_o,
  output rsp_flit_t              rsp_out_flit_o,
  input  logic                   rsp_out_credit_i,
  // Response network, into this node
  input  logic                   rsp_in_valid_i,
  input  rsp_flit_t              rsp_in_flit_i,
  output logic                   rsp_in_credit_o,
  // Control
  input  node_cfg_t              node_cfg_i,
  input  logic [     ShareW-1:0] remote_share_i,
  input  ecc_inject_t            ecc_inject_i,
  output logic                   ecc_inject_taken_o,
  output logic                   init_done_o,
  output err_report_t [     1:0] err_o
);

  // Request agent to the local queue
  logic      own_valid;
  logic      own_ready;
  req_flit_t own_flit;
  logic      own_hold;

  // Instructions for the scope, barrier and bulk units and their completions
  logic       [SideUnits-1:0] side_valid;
  logic       [SideUnits-1:0] side_ready;
  issue_cmd_t                 side_cmd;
  logic       [SideUnits-1:0] side_done_valid;
  logic       [SideUnits-1:0] side_done_ready;
  wrsp_t      [SideUnits-1:0] side_done;

  // Scope accounting
  logic                   write_sent;
  logic [        SmW-1:0] write_sent_dest;
  logic                   write_sent_epoch;
  logic                   write_acked;
  logic [        SmW-1:0] write_acked_source;
  logic                   write_acked_epoch;
  logic                   read_start;
  logic                   read_done;
  logic                   posted_fail;
  status_e                posted_fail_status;
  logic                   epoch;
  logic                   local_write;
  logic                   local_write_done;
  logic                   bulk_count;
  logic [     MaxSms-1:0] bulk_count_mask;
  logic                   bulk_acked;
  logic [        SmW-1:0] bulk_acked_source;
  logic                   bulk_acked_epoch;
  logic                   agent_idle;
  logic                   scope_idle;
  logic                   target_idle;
  logic [     MaxSms-1:0] agent_busy_dest;
  logic [MaxTrackers-1:0] tracker_busy;
  logic [MaxTrackers-1:0] tracker_start;
  logic                   fence_busy;
  logic                   fence_start;
  logic [      Warps-1:0] cbar_wait_busy;
  logic [      Warps-1:0] cbar_wait_start;

  // Target local port
  logic      target_lmem_ready;

  // Bulk engine, request-channel mux and local-port merge
  logic                    bulk_read_valid;
  logic                    bulk_read_ready;
  lmem_read_t              bulk_read;
  logic                    bulk_read_rsp_valid;
  lmem_rsp_t               bulk_read_rsp;
  logic                    bulk_net_valid;
  logic                    bulk_net_ready;
  req_flit_t               bulk_net_flit;
  logic [MaxSms-1:0]       bulk_busy_dest;
  logic                    bulk_idle;
  logic [Copies-1:0]       copy_busy;
  logic [Copies-1:0]       copy_start;
  logic                    target_lmem_valid;
  lmem_req_t               target_lmem_req;
  logic                    target_lmem_behind;
  logic                    target_lmem_rsp_valid;
  logic                    target_lmem_rsp_ready;
  lmem_rsp_t               target_lmem_rsp;
  logic [Warps-1:0]        wait_busy;
  logic [Warps-1:0]        wait_start;

  // Request agent
  imd_req_agent #(
    .Cfg(Cfg),
    .issue_beat_t(issue_beat_t),
    .wrsp_t(wrsp_t),
    .req_flit_t(req_flit_t),
    .rsp_flit_t(rsp_flit_t)
  ) u_req_agent (
    .clk(clk),
    .rst_n(rst_n),
    .node_id_i(node_id_i),
    .node_cfg_i(node_cfg_i),
    .enable_i(init_done_o),
    .issue_valid_i(issue_valid_i),
    .issue_ready_o(issue_ready_o),
    .issue_beat_i(issue_beat_i),
    .wrsp_valid_o(wrsp_valid_o),
    .wrsp_ready_i(wrsp_ready_i),
    .wrsp_o(wrsp_o),
    .bulk_valid_i(bulk_net_valid),
    .bulk_ready_o(bulk_net_ready),
    .bulk_flit_i(bulk_net_flit),
    .link_valid_o(req_out_valid_o),
    .link_channel_o(req_out_channel_o),
    .link_flit_o(req_out_flit_o),
    .link_credit_i(req_out_credit_i),
    .own_valid_o(own_valid),
    .own_ready_i(own_ready),
    .own_flit_o(own_flit),
    .own_hold_o(own_hold),
    .rsp_valid_i(rsp_in_valid_i),
    .rsp_flit_i(rsp_in_flit_i),
    .side_valid_o(side_valid),
    .side_ready_i(side_ready),
    .side_cmd_o(side_cmd),
    .side_done_valid_i(side_done_valid),
    .side_done_ready_o(side_done_ready),
    .side_done_i(side_done),
    .epoch_i(epoch),
    .write_sent_o(write_sent),
    .write_sent_dest_o(write_sent_dest),
    .write_sent_epoch_o(write_sent_epoch),
    .write_acked_o(write_acked),
    .write_acked_source_o(write_acked_source),
    .write_acked_epoch_o(write_acked_epoch),
    .read_start_o(read_start),
    .read_done_o(read_done),
    .posted_fail_o(posted_fail),
    .posted_fail_status_o(posted_fail_status),
    .hold_dest_i(hold_dest_i),
    .busy_dest_o(agent_busy_dest),
    .tracker_busy_o(tracker_busy),
    .tracker_start_o(tracker_start),
    .idle_o(agent_idle),
    .err_o(err_o[1])
  );

  // The request agent sends both channels on the link from its own registers
  assign req_out_dest_o = req_out_flit_o.dest[Sms-1:0];

  // Target agent
  imd_target #(
    .Cfg(Cfg),
    .req_flit_t(req_flit_t),
    .rsp_flit_t(rsp_flit_t),
    .lmem_req_t(lmem_req_t),
    .lmem_rsp_t(lmem_rsp_t),
    .issue_cmd_t(issue_cmd_t),
    .wrsp_t(wrsp_t)
  ) u_target (
    .clk(clk),
    .rst_n(rst_n),
    .node_id_i(node_id_i),
    .node_cfg_i(node_cfg_i),
    .remote_share_i(remote_share_i),
    .ecc_inject_i(ecc_inject_i),
    .ecc_inject_taken_o(ecc_inject_taken_o),
    .init_done_o(init_done_o),
    .net_valid_i(req_in_valid_i),
    .net_channel_i(req_in_channel_i),
    .net_flit_i(req_in_flit_i),
    .net_credit_o(req_in_credit_o),
    .own_valid_i(own_valid),
    .own_ready_o(own_ready),
    .own_flit_i(own_flit),
    .lmem_req_valid_i(target_lmem_valid),
    .lmem_req_ready_o(target_lmem_ready),
    .lmem_req_i(target_lmem_req),
    .lmem_req_behind_i(target_lmem_behind),
    .lmem_rsp_valid_o(target_lmem_rsp_valid),
    .lmem_rsp_ready_i(target_lmem_rsp_ready),
    .lmem_rsp_o(target_lmem_rsp),
    .local_write_done_o(local_write_done),
    .wait_valid_i(side_valid[SideWait]),
    .wait_ready_o(side_ready[SideWait]),
    .wait_i(side_cmd),
    .done_valid_o(side_done_valid[SideWait]),
    .done_ready_i(side_done_ready[SideWait]),
    .done_o(side_done[SideWait]),
    .wait_busy_o(wait_busy),
    .wait_start_o(wait_start),
    .rsp_valid_o(rsp_out_valid_o),
    .rsp_dest_o(rsp_out_dest_o),
    .rsp_flit_o(rsp_out_flit_o),
    .rsp_credit_i(rsp_out_credit_i),
    .idle_o(target_idle),
    .err_o(err_o[0])
  );

  // Merge the SM's local port and the bulk reads; both wait while an own-rank flit is between the ports
  imd_lmem_mux #(
    .lmem_req_t(lmem_req_t),
    .lmem_read_t(lmem_read_t),
    .lmem_rsp_t(lmem_rsp_t),
    .Pending(LocalPending)
  ) u_lmem_mux (
    .clk(clk),
    .rst_n(rst_n),
    .enable_i(init_done_o),
    .hold_i(own_hold),
    .sm_req_valid_i(lmem_req_valid_i),
    .sm_req_ready_o(lmem_req_ready_o),
    .sm_req_i(lmem_req_i),
    .sm_write_o(local_write),
    .sm_rsp_valid_o(lmem_rsp_valid_o),
    .sm_rsp_ready_i(lmem_rsp_ready_i),
    .sm_rsp_o(lmem_rsp_o),
    .bulk_req_valid_i(bulk_read_valid),
    .bulk_req_ready_o(bulk_read_ready),
    .bulk_req_i(bulk_read),
    .bulk_rsp_valid_o(bulk_read_rsp_valid),
    .bulk_rsp_o(bulk_read_rsp),
    .target_req_valid_o(target_lmem_valid),
    .target_req_ready_i(target_lmem_ready),
    .target_req_o(target_lmem_req),
    .target_req_behind_o(target_lmem_behind),
    .target_rsp_valid_i(target_lmem_rsp_valid),
    .target_rsp_ready_o(target_lmem_rsp_ready),
    .target_rsp_i(target_lmem_rsp)
  );

  // Bulk copy engine
  imd_bulk #(
    .Cfg(Cfg),
    .issue_cmd_t(issue_cmd_t),
    .wrsp_t(wrsp_t),
    .req_flit_t(req_flit_t),
    .rsp_flit_t(rsp_flit_t),
    .lmem_read_t(lmem_read_t),
    .lmem_rsp_t(lmem_rsp_t)
  ) u_bulk (
    .clk(clk),
    .rst_n(rst_n),
    .node_id_i(node_id_i),
    .node_cfg_i(node_cfg_i),
    .epoch_i(epoch),
    .cmd_valid_i(side_valid[SideBulk]),
    .cmd_ready_o(side_ready[SideBulk]),
    .cmd_i(side_cmd),
    .done_valid_o(side_done_valid[SideBulk]),
    .done_ready_i(side_done_ready[SideBulk]),
    .done_o(side_done[SideBulk]),
    .read_valid_o(bulk_read_valid),
    .read_ready_i(bulk_read_ready),
    .read_o(bulk_read),
    .read_rsp_valid_i(bulk_read_rsp_valid),
    .read_rsp_i(bulk_read_rsp),
    .net_valid_o(bulk_net_valid),
    .net_ready_i(bulk_net_ready),
    .net_flit_o(bulk_net_flit),
    .rsp_valid_i(rsp_in_valid_i),
    .rsp_flit_i(rsp_in_flit_i),
    .count_valid_o(bulk_count),
    .count_mask_o(bulk_count_mask),
    .acked_valid_o(bulk_acked),
    .acked_source_o(bulk_acked_source),
    .acked_epoch_o(bulk_acked_epoch),
    .hold_dest_i(hold_dest_i),
    .busy_dest_o(bulk_busy_dest),
    .idle_o(bulk_idle),
    .copy_busy_o(copy_busy),
    .copy_start_o(copy_start)
  );

  // Return a response credit per flit, because the request agent sinks every response at once
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_in_credit_o <= 1'b0;
    end else begin
      rsp_in_credit_o <= rsp_in_valid_i;
    end
  end

  // Scope unit
  imd_scope #(
      .Cfg   (Cfg),
      .wrsp_t(wrsp_t)
  ) u_scope (
      .clk                 (clk),
      .rst_n               (rst_n),
      .node_id_i           (node_id_i),
      .node_cfg_i          (node_cfg_i),
      .cmd_valid_i         (side_valid[SideScope]),
      .cmd_ready_o         (side_ready[SideScope]),
      .cmd_i               (side_cmd),
      .done_valid_o        (side_done_valid[SideScope]),
      .done_ready_i        (side_done_ready[SideScope]),
      .done_o              (side_done[SideScope]),
      .epoch_o             (epoch),
      .write_sent_i        (write_sent),
      .write_sent_dest_i   (write_sent_dest),
      .write_sent_epoch_i  (write_sent_epoch),
      .write_acked_i       (write_acked),
      .write_acked_source_i(write_acked_source),
      .write_acked_epoch_i (write_acked_epoch),
      .local_write_i       (local_write),
      .local_write_done_i  (local_write_done),
      .bulk_count_i        (bulk_count),
      .bulk_count_mask_i   (bulk_count_mask),
      .bulk_acked_i        (bulk_acked),
      .bulk_acked_source_i (bulk_acked_source),
      .bulk_acked_epoch_i  (bulk_acked_epoch),
      .read_start_i        (read_start),
      .read_done_i         (read_done),
      .posted_fail_i       (posted_fail),
      .posted_fail_status_i(posted_fail_status),
      .posted_status_o     (exit_status_o),
      .l1_drain_req_o      (l1_drain_req_o),
      .l1_drain_ack_i      (l1_drain_ack_i),
      .l1_inv_req_o        (l1_inv_req_o),
      .l1_inv_ack_i        (l1_inv_ack_i),
      .cbar_arrive_o       (cbar_arrive_o),
      .cbar_release_i      (cbar_release_i),
      .idle_o              (scope_idle),
      .fence_busy_o        (fence_busy),
      .fence_start_o       (fence_start),
      .wait_busy_o         (cbar_wait_busy),
      .wait_start_o        (cbar_wait_start)
  );

  // Exit and watchdog view
  // A copy counts in the scope unit from its issue, but toward an exiting SM it is busy only once
  // it has begun, because a copy held by that exit must not hold the exit back
  assign busy_dest_o = agent_busy_dest | bulk_busy_dest;
  assign quiet_o = agent_idle && scope_idle && bulk_idle;
  assign target_idle_o = target_idle;

  // Register the merged waits, so the watchdog's inputs come from flops
  logic [Warps-1:0] wait_busy_q;
  logic [Warps-1:0] wait_start_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_busy_q  <= '0;
      wait_start_q <= '0;
    end else begin
      wait_busy_q  <= cbar_wait_busy | wait_busy;
      wait_start_q <= cbar_wait_start | wait_start;
    end
  end

  always_comb begin
    watch_o               = '0;
    watch_o.tracker_busy  = tracker_busy;
    watch_o.tracker_start = tracker_start;
    watch_o.copy_busy     = copy_busy;
    watch_o.copy_start    = copy_start;
    watch_o.fence_busy    = fence_busy;
    watch_o.fence_start   = fence_start;
    watch_o.wait_busy     = wait_busy_q;
    watch_o.wait_start    = wait_start_q;
  end


`ifndef SYNTHESIS
  localparam logic [MaxSms-1:0] ClusterMask = MaxSms'((2 ** Sms) - 1);

  logic link_bulk;

  assign link_bulk = (req_out_channel_o == 1'(ChannelBulk));

  ordered_dest_onehot_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   req_out_valid_o && !link_bulk |-> $onehot(req_out_dest_o));
  bulk_dest_in_cluster_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   req_out_valid_o && link_bulk |-> req_out_dest_o != '0 &&
                   (req_out_flit_o.dest & ~ClusterMask) == '0);
  bulk_unicast_without_mcast_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   req_out_valid_o && link_bulk && !Cfg.mcast |-> $onehot(req_out_dest_o));
  rsp_dest_in_range_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rsp_out_valid_o |-> int'(rsp_out_flit_o.dest) < Sms);

  // Own-rank flits and waits enter the local queue behind every request the merge took before
  // them. The merge takes nothing in the cycle before either is offered, and the target takes
  // either only with the merge's last request.
  logic merge_push;
  logic own_offered;
  logic own_entered;

  assign merge_push = (lmem_req_valid_i && lmem_req_ready_o) ||
      (bulk_read_valid && bulk_read_ready);
  assign own_offered = own_valid || side_valid[SideWait];
  assign own_entered = (own_valid && own_ready) || (side_valid[SideWait] && side_ready[SideWait]);

  merge_closed_before_own_a :
  assert property (@(posedge clk) disable iff (!rst_n) own_offered |-> !$past(merge_push));
  own_behind_merge_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   own_entered |-> !target_lmem_behind &&
                   (!target_lmem_valid || target_lmem_ready));

  for (genvar unit = 0; unit < SideUnits; unit++) begin : g_side_a
    side_done_single_beat_a :
    assert property (@(posedge clk) disable iff (!rst_n)
                     side_done_valid[unit] |-> side_done[unit].last);
  end

  // Keep a shadow of the writes in flight, taken from the flits themselves and applied one cycle
  // late to line up with the scope unit's counters, plus the copies counted by the bulk engine
  typedef struct packed {
    logic           write;
    logic [SmW-1:0] dest;
    logic           epoch;
  } shadow_t;

  shadow_t     shadow_tag  [MaxTrackers];
  int unsigned shadow_count[2][MaxSms];
  shadow_t     shadow_sent;
  shadow_t     shadow_acked;
  shadow_t     shadow_new;
  logic        shadow_send;

  // Take each ordered or own-rank flit as it leaves the agent's queue, where the agent counts it
  assign shadow_send = u_req_agent.sent;

  always_comb begin
    shadow_new = '0;
    if (shadow_send) begin
      shadow_new.write = (u_req_agent.sent_flit.op != ReqLoad);
      shadow_new.epoch = u_req_agent.sent_flit.epoch;
      for (int dest = 0; dest < MaxSms; dest++) begin
        if (u_req_agent.sent_flit.dest[dest]) shadow_new.dest = SmW'(dest);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_count <= '{default: 0};
      shadow_sent  <= '0;
      shadow_acked <= '0;
    end else begin
      for (int epoch_index = 0; epoch_index < 2; epoch_index++) begin
        for (int dest = 0; dest < MaxSms; dest++) begin
          shadow_count[epoch_index][dest] <= shadow_count[epoch_index][dest] +
              int'(shadow_sent.write && (shadow_sent.epoch == 1'(epoch_index)) &&
                   (shadow_sent.dest == SmW'(dest))) -
              int'(shadow_acked.write && (shadow_acked.epoch == 1'(epoch_index)) &&
                   (shadow_acked.dest == SmW'(dest))) +
              int'(bulk_count && bulk_count_mask[dest] && (epoch == 1'(epoch_index))) -
              int'(bulk_acked && (bulk_acked_source == SmW'(dest)) &&
                   (bulk_acked_epoch == 1'(epoch_index)));
        end
      end
      if (shadow_send) begin
        shadow_tag[u_req_agent.sent_flit.tag] <= shadow_new;
      end
      shadow_sent  <= shadow_new;
      shadow_acked <= (rsp_in_valid_i && (rsp_in_flit_i.kind != RspBulkAck)) ?
          shadow_tag[rsp_in_flit_i.tag] : '0;
    end
  end

  for (genvar epoch_index = 0; epoch_index < 2; epoch_index++) begin : g_shadow_epoch
    for (genvar dest = 0; dest < Sms; dest++) begin : g_shadow_dest
      counter_matches_flits_a :
      assert property (@(posedge clk) disable iff (!rst_n)
                       int'(u_scope.u_count.count[epoch_index][dest]) -
                       ((node_id_i == SmW'(dest)) ?
                        int'(u_scope.u_count.local_count[epoch_index]) : 0) ==
                       int'(shadow_count[epoch_index][dest]));
    end
  end
`endif

endmodule
