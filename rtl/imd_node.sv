// Imst-DSM node

module imd_node
  import imd_pkg::*;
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
  // Block exit
  input  logic                   exit_req_i,
  output logic                   exit_ack_o,
  output status_e                exit_status_o,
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

  // Request agent to network and local queue
  logic      agent_net_valid;
  logic      agent_net_ready;
  req_flit_t agent_net_flit;
  logic      own_valid;
  logic      own_ready;
  req_flit_t own_flit;
  logic      own_hold;

  // Instructions for the scope, barrier and bulk units
  logic       side_valid;
  logic       side_ready;
  issue_cmd_t side_cmd;
  logic       side_done_valid;
  logic       side_done_ready;
  wrsp_t      side_done;

  // Scope accounting, unused until the scope unit is built
  logic           write_sent;
  logic [SmW-1:0] write_sent_dest;
  logic           write_sent_epoch;
  logic           write_acked;
  logic [SmW-1:0] write_acked_source;
  logic           write_acked_epoch;
  logic           agent_idle;
  logic           target_idle;

  // Target response and local port
  logic      target_rsp_valid;
  logic      target_rsp_ready;
  rsp_flit_t target_rsp_flit;
  logic      target_lmem_ready;

  logic ordered_credit_available;
  logic rsp_credit_available;

  // Bulk engine, request-channel mux and local-port merge
  logic                    bulk_cmd_valid;
  logic                    bulk_cmd_ready;
  logic                    bulk_done_valid;
  logic                    bulk_done_ready;
  wrsp_t                   bulk_done;
  logic                    stand_in_valid;
  logic                    stand_in_ready;
  wrsp_t                   stand_in_done;
  logic                    side_is_bulk;
  logic                    done_prefer_bulk_q;
  logic                    done_take_bulk;
  logic                    bulk_read_valid;
  logic                    bulk_read_ready;
  lmem_req_t               bulk_read;
  logic                    bulk_read_rsp_valid;
  lmem_rsp_t               bulk_read_rsp;
  logic                    bulk_net_valid;
  logic                    bulk_net_ready;
  req_flit_t               bulk_net_flit;
  logic                    bulk_ack_valid;
  logic                    bulk_credit_available;
  logic                    ordered_can_send;
  logic                    bulk_can_send;
  logic                    send_prefer_bulk_q;
  logic                    send_bulk;
  logic                    target_lmem_valid;
  lmem_req_t               target_lmem_req;
  logic                    target_lmem_rsp_valid;
  logic                    target_lmem_rsp_ready;
  lmem_rsp_t               target_lmem_rsp;
  logic                    unused_bulk_count_valid;
  logic [MaxSms-1:0]       unused_bulk_count_mask;
  logic                    unused_bulk_acked_valid;
  logic [SmW-1:0]          unused_bulk_acked_source;
  logic                    unused_bulk_acked_epoch;
  logic [MaxSms-1:0]       unused_bulk_busy_dest;
  logic                    unused_bulk_idle;
  logic [Copies-1:0]       unused_copy_busy;
  logic [Copies-1:0]       unused_copy_start;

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
    .net_valid_o(agent_net_valid),
    .net_ready_i(agent_net_ready),
    .net_flit_o(agent_net_flit),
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
    .epoch_i(1'b0),
    .write_sent_o(write_sent),
    .write_sent_dest_o(write_sent_dest),
    .write_sent_epoch_o(write_sent_epoch),
    .write_acked_o(write_acked),
    .write_acked_source_o(write_acked_source),
    .write_acked_epoch_o(write_acked_epoch),
    .idle_o(agent_idle),
    .err_o(err_o[1])
  );

  // Ordered channel credit toward the request router
  imd_credit #(
    .Credits(RouterInDepth)
  ) u_ordered_credit (
    .clk(clk),
    .rst_n(rst_n),
    .take_i(agent_net_valid && agent_net_ready),
    .return_i(req_out_credit_i[ChannelOrdered]),
    .available_o(ordered_credit_available)
  );

  // Bulk channel credit toward the request router
  imd_credit #(
    .Credits(RouterInDepth)
  ) u_bulk_credit (
    .clk(clk),
    .rst_n(rst_n),
    .take_i(bulk_net_valid && bulk_net_ready),
    .return_i(req_out_credit_i[ChannelBulk]),
    .available_o(bulk_credit_available)
  );

  // Share the request link between the channels, rotating when both can send
  assign ordered_can_send = agent_net_valid && ordered_credit_available;
  assign bulk_can_send = bulk_net_valid && bulk_credit_available;
  assign send_bulk = bulk_can_send && (!ordered_can_send || send_prefer_bulk_q);
  assign agent_net_ready = ordered_credit_available && !send_bulk;
  assign bulk_net_ready = bulk_credit_available && send_bulk;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      send_prefer_bulk_q <= 1'b0;
    end else if (ordered_can_send && bulk_can_send) begin
      send_prefer_bulk_q <= !send_bulk;
    end
  end

  assign req_out_valid_o = ordered_can_send || bulk_can_send;
  assign req_out_channel_o = send_bulk ? 1'(ChannelBulk) : 1'(ChannelOrdered);
  assign req_out_flit_o = send_bulk ? bulk_net_flit : agent_net_flit;
  assign req_out_dest_o = req_out_flit_o.dest[Sms-1:0];

  // Target agent
  imd_target #(
    .Cfg(Cfg),
    .req_flit_t(req_flit_t),
    .rsp_flit_t(rsp_flit_t),
    .lmem_req_t(lmem_req_t),
    .lmem_rsp_t(lmem_rsp_t)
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
    .lmem_rsp_valid_o(target_lmem_rsp_valid),
    .lmem_rsp_ready_i(target_lmem_rsp_ready),
    .lmem_rsp_o(target_lmem_rsp),
    .rsp_valid_o(target_rsp_valid),
    .rsp_ready_i(target_rsp_ready),
    .rsp_flit_o(target_rsp_flit),
    .idle_o(target_idle),
    .err_o(err_o[0])
  );

  // Merge the SM's local port and the bulk reads; both wait while an own-rank flit is between the ports
  imd_lmem_mux #(
    .lmem_req_t(lmem_req_t),
    .lmem_rsp_t(lmem_rsp_t)
  ) u_lmem_mux (
    .clk(clk),
    .rst_n(rst_n),
    .hold_i(own_hold),
    .sm_req_valid_i(lmem_req_valid_i),
    .sm_req_ready_o(lmem_req_ready_o),
    .sm_req_i(lmem_req_i),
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
    .target_rsp_valid_i(target_lmem_rsp_valid),
    .target_rsp_ready_o(target_lmem_rsp_ready),
    .target_rsp_i(target_lmem_rsp)
  );

  // Bulk copy engine; scope counting, epoch and exit holds are tied off until those units land
  assign bulk_ack_valid = rsp_in_valid_i && (rsp_in_flit_i.kind == RspBulkAck);

  imd_bulk #(
    .Cfg(Cfg),
    .issue_cmd_t(issue_cmd_t),
    .wrsp_t(wrsp_t),
    .req_flit_t(req_flit_t),
    .rsp_flit_t(rsp_flit_t),
    .lmem_req_t(lmem_req_t),
    .lmem_rsp_t(lmem_rsp_t)
  ) u_bulk (
    .clk(clk),
    .rst_n(rst_n),
    .node_id_i(node_id_i),
    .node_cfg_i(node_cfg_i),
    .epoch_i(1'b0),
    .cmd_valid_i(bulk_cmd_valid),
    .cmd_ready_o(bulk_cmd_ready),
    .cmd_i(side_cmd),
    .done_valid_o(bulk_done_valid),
    .done_ready_i(bulk_done_ready),
    .done_o(bulk_done),
    .read_valid_o(bulk_read_valid),
    .read_ready_i(bulk_read_ready),
    .read_o(bulk_read),
    .read_rsp_valid_i(bulk_read_rsp_valid),
    .read_rsp_i(bulk_read_rsp),
    .net_valid_o(bulk_net_valid),
    .net_ready_i(bulk_net_ready),
    .net_flit_o(bulk_net_flit),
    .ack_valid_i(bulk_ack_valid),
    .ack_flit_i(rsp_in_flit_i),
    .count_valid_o(unused_bulk_count_valid),
    .count_mask_o(unused_bulk_count_mask),
    .acked_valid_o(unused_bulk_acked_valid),
    .acked_source_o(unused_bulk_acked_source),
    .acked_epoch_o(unused_bulk_acked_epoch),
    .hold_dest_i('0),
    .busy_dest_o(unused_bulk_busy_dest),
    .idle_o(unused_bulk_idle),
    .copy_busy_o(unused_copy_busy),
    .copy_start_o(unused_copy_start)
  );

  // Response credit toward the response router
  imd_credit #(
    .Credits(RouterInDepth)
  ) u_rsp_credit (
    .clk(clk),
    .rst_n(rst_n),
    .take_i(target_rsp_valid && target_rsp_ready),
    .return_i(rsp_out_credit_i),
    .available_o(rsp_credit_available)
  );

  assign target_rsp_ready = rsp_credit_available;
  assign rsp_out_valid_o = target_rsp_valid && target_rsp_ready;
  assign rsp_out_dest_o = Sms'(1) << target_rsp_flit.dest;
  assign rsp_out_flit_o = target_rsp_flit;

  // Return a response credit per flit, because the request agent sinks every response at once
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_in_credit_o <= 1'b0;
    end else begin
      rsp_in_credit_o <= rsp_in_valid_i;
    end
  end

  // Route bulk instructions to the bulk engine
  assign side_is_bulk = (side_cmd.op == OpBulk);
  assign bulk_cmd_valid = side_valid && side_is_bulk;
  assign side_ready = side_is_bulk ? bulk_cmd_ready : stand_in_ready;

  // Answer fences, cluster-barrier and barrier-wait instructions as unsupported
  // until the scope and barrier units are built
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stand_in_valid <= 1'b0;
      stand_in_done  <= '0;
    end else if (side_valid && !side_is_bulk && stand_in_ready) begin
      stand_in_valid            <= 1'b1;
      stand_in_done             <= '0;
      stand_in_done.op          <= side_cmd.op;
      stand_in_done.warp        <= side_cmd.warp;
      stand_in_done.status      <= StUnsupported;
      stand_in_done.lane_status <= {Lanes{StUnsupported}};
      stand_in_done.last        <= 1'b1;
    end else if (side_done_ready && !done_take_bulk) begin
      stand_in_valid <= 1'b0;
    end
  end

  assign stand_in_ready = !stand_in_valid || (side_done_ready && !done_take_bulk);

  // Merge completions, rotating when both wait
  assign done_take_bulk = bulk_done_valid && (!stand_in_valid || done_prefer_bulk_q);
  assign side_done_valid = bulk_done_valid || stand_in_valid;
  assign side_done = done_take_bulk ? bulk_done : stand_in_done;
  assign bulk_done_ready = side_done_ready && done_take_bulk;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_prefer_bulk_q <= 1'b0;
    end else if (side_done_ready && bulk_done_valid && stand_in_valid) begin
      done_prefer_bulk_q <= !done_take_bulk;
    end
  end

  // Nothing to drain or invalidate until the scope unit is built
  assign l1_drain_req_o = 1'b0;
  assign l1_inv_req_o = 1'b0;

  // Block exit is not built; the request is never acknowledged
  assign exit_ack_o = 1'b0;
  assign exit_status_o = StOk;

`ifndef SYNTHESIS
  localparam logic [MaxSms-1:0] ClusterMask = MaxSms'((2 ** Sms) - 1);

  ordered_dest_onehot_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   req_out_valid_o && !send_bulk |-> $onehot(req_out_dest_o));
  bulk_dest_in_cluster_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   req_out_valid_o && send_bulk |-> req_out_dest_o != '0 &&
                   (req_out_flit_o.dest & ~ClusterMask) == '0);
  bulk_unicast_without_mcast_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   req_out_valid_o && send_bulk && !Cfg.mcast |-> $onehot(req_out_dest_o));
  one_channel_sent_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !(agent_net_valid && agent_net_ready && bulk_net_valid && bulk_net_ready));
  rsp_dest_in_range_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rsp_out_valid_o |-> int'(target_rsp_flit.dest) < Sms);
`endif

endmodule
