// Multicast stage from X

`timescale 1ns / 1ps

module imd_xstart_mcast_tb;

  localparam string Unit = "mcast";
  localparam int Ports = 4;
  localparam int AgeW = 6;

  `include "imd_xstart.svh"

  logic [      Ports-1:0] stage_valid_o;
  logic [Ports*Ports-1:0] stage_request_o;
  logic [ Ports*AgeW-1:0] stage_age_o;
  logic [      Ports-1:0] load_o;
  logic [      Ports-1:0] fork_o;
  logic [      Ports-1:0] reserved_o;
  logic [Ports*Ports-1:0] holder_o;

  // Tie every input idle, with bulk room at every output. The stage flits (stage_flit_o) are
  // data and are not checked. The ages are, because the allocator compares them.
  imd_mcast u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .head_valid_i   ('0),
      .head_multi_i   ('0),
      .head_dest_i    ('0),
      .head_flit_i    ('0),
      .room_i         ('1),
      .stage_offered_i('0),
      .first_i        ('0),
      .second_i       ('0),
      .stage_valid_o  (stage_valid_o),
      .stage_request_o(stage_request_o),
      .stage_age_o    (stage_age_o),
      .stage_flit_o   (),
      .load_o         (load_o),
      .fork_o         (fork_o),
      .reserved_o     (reserved_o),
      .holder_o       (holder_o)
  );

  task automatic check_outputs();
    check("stage_valid_o", Ports, stage_valid_o);
    check("stage_request_o", Ports * Ports, stage_request_o);
    check("stage_age_o", Ports * AgeW, stage_age_o);
    check("load_o", Ports, load_o);
    check("fork_o", Ports, fork_o);
    check("reserved_o", Ports, reserved_o);
    check("holder_o", Ports * Ports, holder_o);
  endtask

endmodule
