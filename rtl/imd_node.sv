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

  assign agent_net_ready = ordered_credit_available;
  assign req_out_valid_o = agent_net_valid && agent_net_ready;
  assign req_out_channel_o = 1'(ChannelOrdered);
  assign req_out_dest_o = agent_net_flit.dest[Sms-1:0];
  assign req_out_flit_o = agent_net_flit;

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
    .lmem_req_valid_i(lmem_req_valid_i && !own_hold),
    .lmem_req_ready_o(target_lmem_ready),
    .lmem_req_i(lmem_req_i),
    .lmem_rsp_valid_o(lmem_rsp_valid_o),
    .lmem_rsp_ready_i(lmem_rsp_ready_i),
    .lmem_rsp_o(lmem_rsp_o),
    .rsp_valid_o(target_rsp_valid),
    .rsp_ready_i(target_rsp_ready),
    .rsp_flit_o(target_rsp_flit),
    .idle_o(target_idle),
    .err_o(err_o[0])
  );

  // Hold the local port while an own-rank flit is between the ports
  assign lmem_req_ready_o = target_lmem_ready && !own_hold;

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

  // Answer fences, cluster-barrier, barrier-wait and bulk instructions as unsupported
  // until the scope, barrier and bulk units are built
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      side_done_valid <= 1'b0;
      side_done       <= '0;
    end else if (side_valid && side_ready) begin
      side_done_valid       <= 1'b1;
      side_done             <= '0;
      side_done.op          <= side_cmd.op;
      side_done.warp        <= side_cmd.warp;
      side_done.status      <= StUnsupported;
      side_done.lane_status <= {Lanes{StUnsupported}};
      side_done.last        <= 1'b1;
    end else if (side_done_ready) begin
      side_done_valid <= 1'b0;
    end
  end

  assign side_ready = !side_done_valid || side_done_ready;

  // Nothing to drain or invalidate until the scope unit is built
  assign l1_drain_req_o = 1'b0;
  assign l1_inv_req_o = 1'b0;

  // Stand-ins for exit, barrier and watchdog until the scope and bulk units are built. The
  // request agent alone decides quiet, and while it has anything in flight it counts as busy
  // toward every SM, so an exit never needs the hold. No arrival is sent and nothing is watched.
  assign exit_status_o = StOk;
  assign quiet_o = agent_idle;
  assign busy_dest_o = {MaxSms{!agent_idle}};
  assign target_idle_o = target_idle;
  assign cbar_arrive_o = 1'b0;
  assign watch_o = '0;

`ifndef SYNTHESIS
  ordered_send_has_credit_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   req_out_valid_o |-> $onehot(req_out_dest_o));
  rsp_dest_in_range_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rsp_out_valid_o |-> int'(target_rsp_flit.dest) < Sms);
`endif

endmodule
