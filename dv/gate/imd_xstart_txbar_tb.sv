// Transaction barriers from X

`timescale 1ns / 1ps

module imd_xstart_txbar_tb;

  localparam string Unit = "txbar";
  localparam int Warps = 64;

  `include "imd_xstart.svh"

  logic             busy_o;
  logic             retire_o;
  logic             op_valid_o;
  logic             done_valid_o;
  logic [Warps-1:0] wait_busy_o;
  logic [Warps-1:0] wait_start_o;
  logic             idle_o;

  // Tie every input idle, with the completion port ready. The barrier read (op_o) and the
  // completion beat (done_o) are data and are not checked.
  imd_txbar u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .node_id_i   ('0),
      .load_i      (1'b0),
      .cmd_i       ('0),
      .busy_o      (busy_o),
      .retire_o    (retire_o),
      .op_valid_o  (op_valid_o),
      .op_o        (),
      .op_grant_i  (1'b0),
      .done_valid_i(1'b0),
      .done_i      ('0),
      .done_valid_o(done_valid_o),
      .done_ready_i(1'b1),
      .done_o      (),
      .wait_busy_o (wait_busy_o),
      .wait_start_o(wait_start_o),
      .idle_o      (idle_o)
  );

  task automatic check_outputs();
    check("busy_o", 1, busy_o);
    check("retire_o", 1, retire_o);
    check("op_valid_o", 1, op_valid_o);
    check("done_valid_o", 1, done_valid_o);
    check("wait_busy_o", Warps, wait_busy_o);
    check("wait_start_o", Warps, wait_start_o);
    check("idle_o", 1, idle_o);
  endtask

endmodule
