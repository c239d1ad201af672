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

  // Target barrier waits, wakes and local write completions
  logic             side_wait;
  logic             wait_valid;
  logic             wait_ready;
  logic             wake_done_valid;
  logic             wake_done_ready;
  wrsp_t            wake_done;
  logic             local_write_done;
  logic [Warps-1:0] wait_busy;
  logic [Warps-1:0] wait_start;
  logic             stand_in_valid;
  logic             stand_in_ready;
  wrsp_t            stand_in_done;
  logic             pick_wake;
  logic             wake_turn;
  logic             done_locked;
  logic             locked_wake;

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
    .lmem_req_valid_i(lmem_req_valid_i && !own_hold),
    .lmem_req_ready_o(target_lmem_ready),
    .lmem_req_i(lmem_req_i),
    .lmem_rsp_valid_o(lmem_rsp_valid_o),
    .lmem_rsp_ready_i(lmem_rsp_ready_i),
    .lmem_rsp_o(lmem_rsp_o),
    .local_write_done_o(local_write_done),
    .wait_valid_i(wait_valid),
    .wait_ready_o(wait_ready),
    .wait_i(side_cmd),
    .done_valid_o(wake_done_valid),
    .done_ready_i(wake_done_ready),
    .done_o(wake_done),
    .wait_busy_o(wait_busy),
    .wait_start_o(wait_start),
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

  // Send barrier waits to the target
  assign side_wait = side_cmd.op == OpTxbarWait;
  assign wait_valid = side_valid && side_wait;
  assign side_ready = side_wait ? wait_ready : stand_in_ready;

  // Answer fences, cluster-barrier and bulk instructions as unsupported until their units are built
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stand_in_valid <= 1'b0;
      stand_in_done  <= '0;
    end else if (side_valid && !side_wait && stand_in_ready) begin
      stand_in_valid             <= 1'b1;
      stand_in_done              <= '0;
      stand_in_done.op           <= side_cmd.op;
      stand_in_done.warp         <= side_cmd.warp;
      stand_in_done.status       <= StUnsupported;
      stand_in_done.lane_status  <= {Lanes{StUnsupported}};
      stand_in_done.last         <= 1'b1;
    end else if (side_done_ready && !pick_wake) begin
      stand_in_valid <= 1'b0;
    end
  end

  assign stand_in_ready = !stand_in_valid || (side_done_ready && !pick_wake);

  // Merge wake beats and stand-in beats in turn, holding the choice while the agent stalls
  assign pick_wake = done_locked ? locked_wake : wake_done_valid && (!stand_in_valid || wake_turn);
  assign side_done_valid = wake_done_valid || stand_in_valid;
  assign side_done = pick_wake ? wake_done : stand_in_done;
  assign wake_done_ready = pick_wake && side_done_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wake_turn   <= 1'b0;
      done_locked <= 1'b0;
      locked_wake <= 1'b0;
    end else begin
      done_locked <= side_done_valid && !side_done_ready;
      locked_wake <= pick_wake;
      if (side_done_valid && side_done_ready) begin
        wake_turn <= !pick_wake;
      end
    end
  end

  // The scope unit and the watchdog take these once they are built
  logic unused_target_outputs;
  assign unused_target_outputs = ^{local_write_done, wait_busy, wait_start};

  // Nothing to drain or invalidate until the scope unit is built
  assign l1_drain_req_o = 1'b0;
  assign l1_inv_req_o = 1'b0;

  // Block exit is not built; the request is never acknowledged
  assign exit_ack_o = 1'b0;
  assign exit_status_o = StOk;

`ifndef SYNTHESIS
  ordered_send_has_credit_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   req_out_valid_o |-> $onehot(req_out_dest_o));
  rsp_dest_in_range_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rsp_out_valid_o |-> int'(target_rsp_flit.dest) < Sms);
`endif

endmodule
