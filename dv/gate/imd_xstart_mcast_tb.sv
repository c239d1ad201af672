// Multicast stage from X

`timescale 1ns / 1ps

module imd_xstart_mcast_tb;

  localparam string Unit = "mcast";
  localparam int Ports = 4;
  localparam int AgeW = 6;

  `include "imd_xstart.svh"

  logic [      Ports-1:0] stage_valid_o;
  logic [      Ports-1:0] stage_allowed_o;
  logic [ Ports*AgeW-1:0] stage_age_o;
  logic [      Ports-1:0] reserved_o;
  logic [Ports*Ports-1:0] holder_o;

  // Tie every input idle. The stage masks (stage_mask_o) and flits (stage_flit_o) are data and
  // are not checked. The ages are, because the allocator compares them.
  imd_mcast_unit u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .head_valid_i   ('0),
      .head_multi_i   ('0),
      .head_dest_i    ('0),
      .head_flit_i    ('0),
      .load_i         ('0),
      .fork_i         ('0),
      .won_i          ('0),
      .stage_valid_o  (stage_valid_o),
      .stage_mask_o   (),
      .stage_allowed_o(stage_allowed_o),
      .stage_age_o    (stage_age_o),
      .stage_flit_o   (),
      .reserved_o     (reserved_o),
      .holder_o       (holder_o)
  );

  task automatic check_outputs();
    check("stage_valid_o", Ports, stage_valid_o);
    check("stage_allowed_o", Ports, stage_allowed_o);
    check("stage_age_o", Ports * AgeW, stage_age_o);
    check("reserved_o", Ports, reserved_o);
    check("holder_o", Ports * Ports, holder_o);
  endtask

endmodule
