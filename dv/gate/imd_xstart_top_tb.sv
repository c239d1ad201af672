// Whole 4-SM block from X

`timescale 1ns / 1ps

module imd_xstart_top_tb;

  localparam string Unit = "top";
  localparam int Sms = 4;
  localparam int StatusW = 3;
  localparam int ReqChannels = 2;
  localparam int NodeCfgW = 89;
  localparam int ShareW = 5;
  localparam int EccInjectW = 2;

  `include "imd_xstart.svh"

  logic [        Sms-1:0] issue_ready_o;
  logic [        Sms-1:0] wrsp_valid_o;
  logic [        Sms-1:0] lmem_req_ready_o;
  logic [        Sms-1:0] lmem_rsp_valid_o;
  logic [        Sms-1:0] l1_drain_req_o;
  logic [        Sms-1:0] l1_inv_req_o;
  logic [        Sms-1:0] exit_ack_o;
  logic [Sms*StatusW-1:0] exit_status_o;
  logic                   pready_o;
  logic                   pslverr_o;
  logic                   irq_o;

  // Tie every input idle, with the response and local-memory ports ready, no L1 handshake, no
  // exit request and the APB bus unselected. The beats that go with a valid (wrsp_o, lmem_rsp_o)
  // and the APB read data are left out.
  imd_top u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .issue_valid_i   ('0),
      .issue_ready_o   (issue_ready_o),
      .issue_beat_i    ('0),
      .wrsp_valid_o    (wrsp_valid_o),
      .wrsp_ready_i    ('1),
      .wrsp_o          (),
      .lmem_req_valid_i('0),
      .lmem_req_ready_o(lmem_req_ready_o),
      .lmem_req_i      ('0),
      .lmem_rsp_valid_o(lmem_rsp_valid_o),
      .lmem_rsp_ready_i('1),
      .lmem_rsp_o      (),
      .l1_drain_req_o  (l1_drain_req_o),
      .l1_drain_ack_i  ('0),
      .l1_inv_req_o    (l1_inv_req_o),
      .l1_inv_ack_i    ('0),
      .exit_req_i      ('0),
      .exit_ack_o      (exit_ack_o),
      .exit_status_o   (exit_status_o),
      .psel_i          (1'b0),
      .penable_i       (1'b0),
      .pwrite_i        (1'b0),
      .paddr_i         ('0),
      .pwdata_i        ('0),
      .pstrb_i         ('0),
      .pprot_i         ('0),
      .prdata_o        (),
      .pready_o        (pready_o),
      .pslverr_o       (pslverr_o),
      .irq_o           (irq_o)
  );

  // Check the block's outputs, then the valids and credits of the links between the nodes and
  // the routers and what the control unit and cluster barrier send every node. The internal
  // signals are read at the unit instances, whose port names the stitched netlist keeps.
  task automatic check_outputs();
    check("issue_ready_o", Sms, issue_ready_o);
    check("wrsp_valid_o", Sms, wrsp_valid_o);
    check("lmem_req_ready_o", Sms, lmem_req_ready_o);
    check("lmem_rsp_valid_o", Sms, lmem_rsp_valid_o);
    check("l1_drain_req_o", Sms, l1_drain_req_o);
    check("l1_inv_req_o", Sms, l1_inv_req_o);
    check("exit_ack_o", Sms, exit_ack_o);
    check("exit_status_o", Sms * StatusW, exit_status_o);
    check("pready_o", 1, pready_o);
    check("pslverr_o", 1, pslverr_o);
    check("irq_o", 1, irq_o);

    check("u_req_router.in_valid_i", Sms, u_dut.u_req_router.in_valid_i);
    check("u_req_router.in_credit_o", Sms * ReqChannels, u_dut.u_req_router.in_credit_o);
    check("u_req_router.out_valid_o", Sms, u_dut.u_req_router.out_valid_o);
    check("u_req_router.out_credit_i", Sms * ReqChannels, u_dut.u_req_router.out_credit_i);
    check("u_rsp_router.in_valid_i", Sms, u_dut.u_rsp_router.in_valid_i);
    check("u_rsp_router.in_credit_o", Sms, u_dut.u_rsp_router.in_credit_o);
    check("u_rsp_router.out_valid_o", Sms, u_dut.u_rsp_router.out_valid_o);
    check("u_rsp_router.out_credit_i", Sms, u_dut.u_rsp_router.out_credit_i);
    check("u_ctrl.node_cfg_o", Sms * NodeCfgW, u_dut.u_ctrl.node_cfg_o);
    check("u_ctrl.remote_share_o", ShareW, u_dut.u_ctrl.remote_share_o);
    check("u_ctrl.ecc_inject_o", Sms * EccInjectW, u_dut.u_ctrl.ecc_inject_o);
    check("u_cbar.arrive_i", Sms, u_dut.u_cbar.arrive_i);
    check("u_cbar.release_o", Sms, u_dut.u_cbar.release_o);
  endtask

endmodule
