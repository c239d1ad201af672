// Control unit from X

`timescale 1ns / 1ps

module imd_xstart_ctrl_tb;

  localparam string Unit = "ctrl";
  localparam int Sms = 4;
  localparam int NodeCfgW = 89;
  localparam int ShareW = 5;
  localparam int EccInjectW = 2;

  `include "imd_xstart.svh"

  logic                      pready_o;
  logic                      pslverr_o;
  logic                      irq_o;
  logic [  Sms*NodeCfgW-1:0] node_cfg_o;
  logic [        ShareW-1:0] remote_share_o;
  logic [Sms*EccInjectW-1:0] ecc_inject_o;

  // Tie every input idle, with the APB bus unselected, no node done with its bank
  // initialization, and no error, exit or barrier activity. The read data (prdata_o) is checked
  // only in an access, so it is left out.
  imd_ctrl u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .psel_i            (1'b0),
      .penable_i         (1'b0),
      .pwrite_i          (1'b0),
      .paddr_i           ('0),
      .pwdata_i          ('0),
      .pstrb_i           ('0),
      .pprot_i           ('0),
      .prdata_o          (),
      .pready_o          (pready_o),
      .pslverr_o         (pslverr_o),
      .irq_o             (irq_o),
      .node_cfg_o        (node_cfg_o),
      .remote_share_o    (remote_share_o),
      .ecc_inject_o      (ecc_inject_o),
      .ecc_inject_taken_i('0),
      .init_done_i       ('0),
      .err_i             ('0),
      .node_exit_i       ('0),
      .exit_busy_i       ('0),
      .exit_start_i      ('0),
      .cbar_phase_i      ('0),
      .cbar_arrived_i    ('0),
      .watch_i           ('0)
  );

  // The cluster maps and the remote share are checked whole, because every node reads them
  task automatic check_outputs();
    check("pready_o", 1, pready_o);
    check("pslverr_o", 1, pslverr_o);
    check("irq_o", 1, irq_o);
    check("node_cfg_o", Sms * NodeCfgW, node_cfg_o);
    check("remote_share_o", ShareW, remote_share_o);
    check("ecc_inject_o", Sms * EccInjectW, ecc_inject_o);
  endtask

endmodule
