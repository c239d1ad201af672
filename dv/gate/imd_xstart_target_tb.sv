// Target from X

`timescale 1ns / 1ps

module imd_xstart_target_tb;

  localparam string Unit = "target";
  localparam int ReqChannels = 2;
  localparam int Warps = 64;
  localparam int ErrW = 38;

  `include "imd_xstart.svh"

  logic                   lmem_req_ready_o;
  logic                   lmem_rsp_valid_o;
  logic                   ecc_inject_taken_o;
  logic                   init_done_o;
  logic [       ErrW-1:0] err_o;
  logic                   idle_o;
  logic [ReqChannels-1:0] net_credit_o;
  logic                   own_ready_o;
  logic                   local_write_done_o;
  logic                   wait_ready_o;
  logic                   done_valid_o;
  logic [      Warps-1:0] wait_busy_o;
  logic [      Warps-1:0] wait_start_o;
  logic                   rsp_valid_o;

  // Tie every input idle, with no cluster live, no error injection and every output port ready.
  // The beats that go with a valid (lmem_rsp_o, done_o, rsp_dest_o, rsp_flit_o) are data and are not
  // checked, nor are the fields of the error report behind its valid bit.
  imd_target u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .node_id_i         ('0),
      .node_cfg_i        ('0),
      .remote_share_i    ('0),
      .ecc_inject_i      ('0),
      .ecc_inject_taken_o(ecc_inject_taken_o),
      .init_done_o       (init_done_o),
      .net_valid_i       (1'b0),
      .net_channel_i     (1'b0),
      .net_flit_i        ('0),
      .net_credit_o      (net_credit_o),
      .own_valid_i       (1'b0),
      .own_ready_o       (own_ready_o),
      .own_flit_i        ('0),
      .lmem_req_valid_i  (1'b0),
      .lmem_req_ready_o  (lmem_req_ready_o),
      .lmem_req_i        ('0),
      .lmem_req_behind_i (1'b0),
      .lmem_rsp_valid_o  (lmem_rsp_valid_o),
      .lmem_rsp_ready_i  (1'b1),
      .lmem_rsp_o        (),
      .local_write_done_o(local_write_done_o),
      .wait_valid_i      (1'b0),
      .wait_ready_o      (wait_ready_o),
      .wait_i            ('0),
      .done_valid_o      (done_valid_o),
      .done_ready_i      (1'b1),
      .done_o            (),
      .wait_busy_o       (wait_busy_o),
      .wait_start_o      (wait_start_o),
      .rsp_valid_o       (rsp_valid_o),
      .rsp_dest_o        (),
      .rsp_flit_o        (),
      .rsp_credit_i      (1'b0),
      .idle_o            (idle_o),
      .err_o             (err_o)
  );

  task automatic check_outputs();
    check("lmem_req_ready_o", 1, lmem_req_ready_o);
    check("lmem_rsp_valid_o", 1, lmem_rsp_valid_o);
    check("ecc_inject_taken_o", 1, ecc_inject_taken_o);
    check("init_done_o", 1, init_done_o);
    check("err_o.valid", 1, err_o[ErrW-1]);
    check("idle_o", 1, idle_o);
    check("net_credit_o", ReqChannels, net_credit_o);
    check("own_ready_o", 1, own_ready_o);
    check("local_write_done_o", 1, local_write_done_o);
    check("wait_ready_o", 1, wait_ready_o);
    check("done_valid_o", 1, done_valid_o);
    check("wait_busy_o", Warps, wait_busy_o);
    check("wait_start_o", Warps, wait_start_o);
    check("rsp_valid_o", 1, rsp_valid_o);
  endtask

endmodule
