// Cluster barrier from X

`timescale 1ns / 1ps

module imd_xstart_cbar_tb;

  localparam string Unit = "cbar";
  localparam int Sms = 4;

  `include "imd_xstart.svh"

  logic [Sms-1:0] release_o;
  logic [Sms-1:0] phase_o;
  logic [Sms-1:0] arrived_o;

  // Tie every input idle, with no cluster live
  imd_cbar u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .node_cfg_i('0),
      .arrive_i  ('0),
      .release_o (release_o),
      .phase_o   (phase_o),
      .arrived_o (arrived_o)
  );

  task automatic check_outputs();
    check("release_o", Sms, release_o);
    check("phase_o", Sms, phase_o);
    check("arrived_o", Sms, arrived_o);
  endtask

endmodule
