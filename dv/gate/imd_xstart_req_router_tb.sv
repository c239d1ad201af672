// Request router from X

`timescale 1ns / 1ps

module imd_xstart_req_router_tb;

  localparam string Unit = "req_router";
  localparam int Ports = 4;
  localparam int Channels = 2;

  `include "imd_xstart.svh"

  logic [Ports*Channels-1:0] in_credit_o;
  logic [         Ports-1:0] out_valid_o;

  // Tie every input idle, with no flit offered and no credit returned. The flits and channels
  // that go with a valid are data and are not checked.
  imd_router u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid_i   ('0),
      .in_channel_i ('0),
      .in_dest_i    ('0),
      .in_flit_i    ('0),
      .in_credit_o  (in_credit_o),
      .out_valid_o  (out_valid_o),
      .out_channel_o(),
      .out_flit_o   (),
      .out_credit_i ('0)
  );

  task automatic check_outputs();
    check("in_credit_o", Ports * Channels, in_credit_o);
    check("out_valid_o", Ports, out_valid_o);
  endtask

endmodule
