// Imst-DSM top level

module imd_top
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
  input  logic                     clk,
  input  logic                     rst_n,
  // Warp issue
  input  logic        [   Sms-1:0] issue_valid_i,
  output logic        [   Sms-1:0] issue_ready_o,
  input  issue_beat_t [   Sms-1:0] issue_beat_i,
  // Warp response
  output logic        [   Sms-1:0] wrsp_valid_o,
  input  logic        [   Sms-1:0] wrsp_ready_i,
  output wrsp_t       [   Sms-1:0] wrsp_o,
  // Local memory
  input  logic        [   Sms-1:0] lmem_req_valid_i,
  output logic        [   Sms-1:0] lmem_req_ready_o,
  input  lmem_req_t   [   Sms-1:0] lmem_req_i,
  output logic        [   Sms-1:0] lmem_rsp_valid_o,
  input  logic        [   Sms-1:0] lmem_rsp_ready_i,
  output lmem_rsp_t   [   Sms-1:0] lmem_rsp_o,
  // L1 drain and invalidate, four-phase
  output logic        [   Sms-1:0] l1_drain_req_o,
  input  logic        [   Sms-1:0] l1_drain_ack_i,
  output logic        [   Sms-1:0] l1_inv_req_o,
  input  logic        [   Sms-1:0] l1_inv_ack_i,
  // Block exit, four-phase
  input  logic        [   Sms-1:0] exit_req_i,
  output logic        [   Sms-1:0] exit_ack_o,
  output status_e     [   Sms-1:0] exit_status_o,
  // APB4 host
  input  logic                     psel_i,
  input  logic                     penable_i,
  input  logic                     pwrite_i,
  input  logic        [ApbAddrW-1:0] paddr_i,
  input  logic        [      31:0] pwdata_i,
  input  logic        [       3:0] pstrb_i,
  input  logic        [       2:0] pprot_i,
  output logic        [      31:0] prdata_o,
  output logic                     pready_o,
  output logic                     pslverr_o,
  // Error interrupt
  output logic                     irq_o
);

  logic rst_n_sync;

  // Request network links
  logic      [Sms-1:0]                   req_in_valid;
  logic      [Sms-1:0]                   req_in_channel;
  logic      [Sms-1:0][        Sms-1:0] req_in_dest;
  req_flit_t [Sms-1:0]                   req_in_flit;
  logic      [Sms-1:0][ReqChannels-1:0] req_in_credit;
  logic      [Sms-1:0]                   req_out_valid;
  logic      [Sms-1:0]                   req_out_channel;
  req_flit_t [Sms-1:0]                   req_out_flit;
  logic      [Sms-1:0][ReqChannels-1:0] req_out_credit;

  // Response network links
  logic      [Sms-1:0]          rsp_in_valid;
  logic      [Sms-1:0][Sms-1:0] rsp_in_dest;
  rsp_flit_t [Sms-1:0]          rsp_in_flit;
  logic      [Sms-1:0]          rsp_in_credit;
  logic      [Sms-1:0]          rsp_out_valid;
  rsp_flit_t [Sms-1:0]          rsp_out_flit;
  logic      [Sms-1:0]          rsp_out_credit;

  // Control distribution
  node_cfg_t   [Sms-1:0]       node_cfg;
  logic        [ShareW-1:0]    remote_share;
  ecc_inject_t [Sms-1:0]       ecc_inject;
  logic        [Sms-1:0]       ecc_inject_taken;
  logic        [Sms-1:0]       init_done;
  err_report_t [Sms-1:0][1:0]  err;

  // Exit, cluster barrier and watchdog
  logic        [MaxSms-1:0]            hold_dest;
  logic        [   Sms-1:0][MaxSms-1:0] busy_dest;
  logic        [   Sms-1:0]            quiet;
  logic        [   Sms-1:0]            target_idle;
  logic        [   Sms-1:0]            node_live;
  logic        [   Sms-1:0]            node_exit;
  logic        [   Sms-1:0]            exit_busy;
  logic        [   Sms-1:0]            exit_start;
  logic        [   Sms-1:0]            cbar_arrive;
  logic        [   Sms-1:0]            cbar_release;
  logic        [   Sms-1:0]            cbar_phase;
  logic        [   Sms-1:0]            cbar_arrived;
  watch_t      [   Sms-1:0]            watch;

  // Release reset synchronously
  imd_reset_sync u_reset_sync (
    .clk(clk),
    .rst_n(rst_n),
    .rst_n_o(rst_n_sync)
  );

  // Nodes
  for (genvar sm = 0; sm < Sms; sm++) begin : g_node
    imd_node #(
      .Cfg(Cfg),
      .issue_beat_t(issue_beat_t),
      .wrsp_t(wrsp_t),
      .lmem_req_t(lmem_req_t),
      .lmem_rsp_t(lmem_rsp_t),
      .req_flit_t(req_flit_t),
      .rsp_flit_t(rsp_flit_t)
    ) u_node (
      .clk(clk),
      .rst_n(rst_n_sync),
      .node_id_i(SmW'(sm)),
      .issue_valid_i(issue_valid_i[sm]),
      .issue_ready_o(issue_ready_o[sm]),
      .issue_beat_i(issue_beat_i[sm]),
      .wrsp_valid_o(wrsp_valid_o[sm]),
      .wrsp_ready_i(wrsp_ready_i[sm]),
      .wrsp_o(wrsp_o[sm]),
      .lmem_req_valid_i(lmem_req_valid_i[sm]),
      .lmem_req_ready_o(lmem_req_ready_o[sm]),
      .lmem_req_i(lmem_req_i[sm]),
      .lmem_rsp_valid_o(lmem_rsp_valid_o[sm]),
      .lmem_rsp_ready_i(lmem_rsp_ready_i[sm]),
      .lmem_rsp_o(lmem_rsp_o[sm]),
      .l1_drain_req_o(l1_drain_req_o[sm]),
      .l1_drain_ack_i(l1_drain_ack_i[sm]),
      .l1_inv_req_o(l1_inv_req_o[sm]),
      .l1_inv_ack_i(l1_inv_ack_i[sm]),
      .exit_status_o(exit_status_o[sm]),
      .hold_dest_i(hold_dest),
      .busy_dest_o(busy_dest[sm]),
      .quiet_o(quiet[sm]),
      .target_idle_o(target_idle[sm]),
      .cbar_arrive_o(cbar_arrive[sm]),
      .cbar_release_i(cbar_release[sm]),
      .watch_o(watch[sm]),
      .req_out_valid_o(req_in_valid[sm]),
      .req_out_channel_o(req_in_channel[sm]),
      .req_out_dest_o(req_in_dest[sm]),
      .req_out_flit_o(req_in_flit[sm]),
      .req_out_credit_i(req_in_credit[sm]),
      .req_in_valid_i(req_out_valid[sm]),
      .req_in_channel_i(req_out_channel[sm]),
      .req_in_flit_i(req_out_flit[sm]),
      .req_in_credit_o(req_out_credit[sm]),
      .rsp_out_valid_o(rsp_in_valid[sm]),
      .rsp_out_dest_o(rsp_in_dest[sm]),
      .rsp_out_flit_o(rsp_in_flit[sm]),
      .rsp_out_credit_i(rsp_in_credit[sm]),
      .rsp_in_valid_i(rsp_out_valid[sm]),
      .rsp_in_flit_i(rsp_out_flit[sm]),
      .rsp_in_credit_o(rsp_out_credit[sm]),
      .node_cfg_i(node_cfg[sm]),
      .remote_share_i(remote_share),
      .ecc_inject_i(ecc_inject[sm]),
      .ecc_inject_taken_o(ecc_inject_taken[sm]),
      .init_done_o(init_done[sm]),
      .err_o(err[sm])
    );
  end

  // Request network, ordered and bulk channels
  imd_router #(
    .Ports(Sms),
    .Channels(ReqChannels),
    .InDepth(RouterInDepth),
    .OutCredits(TargetQueueDepth),
    .Multicast(Cfg.mcast),
    .flit_t(req_flit_t)
  ) u_req_router (
    .clk(clk),
    .rst_n(rst_n_sync),
    .in_valid_i(req_in_valid),
    .in_channel_i(req_in_channel),
    .in_dest_i(req_in_dest),
    .in_flit_i(req_in_flit),
    .in_credit_o(req_in_credit),
    .out_valid_o(req_out_valid),
    .out_channel_o(req_out_channel),
    .out_flit_o(req_out_flit),
    .out_credit_i(req_out_credit)
  );

  // Response network
  imd_router #(
    .Ports(Sms),
    .Channels(RspChannels),
    .InDepth(RouterInDepth),
    .OutCredits(ResponseQueueDepth),
    .flit_t(rsp_flit_t)
  ) u_rsp_router (
    .clk(clk),
    .rst_n(rst_n_sync),
    .in_valid_i(rsp_in_valid),
    .in_channel_i('0),
    .in_dest_i(rsp_in_dest),
    .in_flit_i(rsp_in_flit),
    .in_credit_o(rsp_in_credit),
    .out_valid_o(rsp_out_valid),
    .out_channel_o(),
    .out_flit_o(rsp_out_flit),
    .out_credit_i(rsp_out_credit)
  );

  // Registers, launch and error log
  imd_ctrl #(
    .Cfg(Cfg)
  ) u_ctrl (
    .clk(clk),
    .rst_n(rst_n_sync),
    .psel_i(psel_i),
    .penable_i(penable_i),
    .pwrite_i(pwrite_i),
    .paddr_i(paddr_i),
    .pwdata_i(pwdata_i),
    .pstrb_i(pstrb_i),
    .pprot_i(pprot_i),
    .prdata_o(prdata_o),
    .pready_o(pready_o),
    .pslverr_o(pslverr_o),
    .irq_o(irq_o),
    .node_cfg_o(node_cfg),
    .remote_share_o(remote_share),
    .ecc_inject_o(ecc_inject),
    .ecc_inject_taken_i(ecc_inject_taken),
    .init_done_i(init_done),
    .err_i(err),
    .node_exit_i(node_exit),
    .exit_busy_i(exit_busy),
    .exit_start_i(exit_start),
    .cbar_phase_i(cbar_phase),
    .cbar_arrived_i(cbar_arrived),
    .watch_i(watch)
  );

  for (genvar sm = 0; sm < Sms; sm++) begin : g_live
    assign node_live[sm] = node_cfg[sm].live;
  end

  // Block exit and teardown
  imd_exit #(
    .Cfg(Cfg)
  ) u_exit (
    .clk(clk),
    .rst_n(rst_n_sync),
    .exit_req_i(exit_req_i),
    .exit_ack_o(exit_ack_o),
    .live_i(node_live),
    .quiet_i(quiet),
    .target_idle_i(target_idle),
    .busy_dest_i(busy_dest),
    .hold_dest_o(hold_dest),
    .node_exit_o(node_exit),
    .busy_o(exit_busy),
    .start_o(exit_start)
  );

  // Cluster barrier
  imd_cbar #(
    .Cfg(Cfg)
  ) u_cbar (
    .clk(clk),
    .rst_n(rst_n_sync),
    .node_cfg_i(node_cfg),
    .arrive_i(cbar_arrive),
    .release_o(cbar_release),
    .phase_o(cbar_phase),
    .arrived_o(cbar_arrived)
  );

endmodule
