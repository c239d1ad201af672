// Scope unit from X

`timescale 1ns / 1ps

module imd_xstart_scope_tb;

  localparam string Unit = "scope";
  localparam int Warps = 64;
  localparam int StatusW = 3;

  `include "imd_xstart.svh"

  logic               cmd_ready_o;
  logic               done_valid_o;
  logic               epoch_o;
  logic [StatusW-1:0] posted_status_o;
  logic               l1_drain_req_o;
  logic               l1_inv_req_o;
  logic               cbar_arrive_o;
  logic               idle_o;
  logic               fence_busy_o;
  logic               fence_start_o;
  logic [  Warps-1:0] wait_busy_o;
  logic [  Warps-1:0] wait_start_o;

  // Tie every input idle, with the completion port ready. The completion beat (done_o) is data
  // and is not checked.
  imd_scope u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .node_id_i           ('0),
      .node_cfg_i          ('0),
      .cmd_valid_i         (1'b0),
      .cmd_ready_o         (cmd_ready_o),
      .cmd_i               ('0),
      .done_valid_o        (done_valid_o),
      .done_ready_i        (1'b1),
      .done_o              (),
      .epoch_o             (epoch_o),
      .write_sent_i        (1'b0),
      .write_sent_dest_i   ('0),
      .write_sent_epoch_i  (1'b0),
      .write_acked_i       (1'b0),
      .write_acked_source_i('0),
      .write_acked_epoch_i (1'b0),
      .local_write_i       (1'b0),
      .local_write_done_i  (1'b0),
      .bulk_count_i        (1'b0),
      .bulk_count_mask_i   ('0),
      .bulk_acked_i        (1'b0),
      .bulk_acked_source_i ('0),
      .bulk_acked_epoch_i  (1'b0),
      .read_start_i        (1'b0),
      .read_done_i         (1'b0),
      .posted_fail_i       (1'b0),
      .posted_fail_status_i('0),
      .posted_status_o     (posted_status_o),
      .l1_drain_req_o      (l1_drain_req_o),
      .l1_drain_ack_i      (1'b0),
      .l1_inv_req_o        (l1_inv_req_o),
      .l1_inv_ack_i        (1'b0),
      .cbar_arrive_o       (cbar_arrive_o),
      .cbar_release_i      (1'b0),
      .idle_o              (idle_o),
      .fence_busy_o        (fence_busy_o),
      .fence_start_o       (fence_start_o),
      .wait_busy_o         (wait_busy_o),
      .wait_start_o        (wait_start_o)
  );

  task automatic check_outputs();
    check("cmd_ready_o", 1, cmd_ready_o);
    check("done_valid_o", 1, done_valid_o);
    check("epoch_o", 1, epoch_o);
    check("posted_status_o", StatusW, posted_status_o);
    check("l1_drain_req_o", 1, l1_drain_req_o);
    check("l1_inv_req_o", 1, l1_inv_req_o);
    check("cbar_arrive_o", 1, cbar_arrive_o);
    check("idle_o", 1, idle_o);
    check("fence_busy_o", 1, fence_busy_o);
    check("fence_start_o", 1, fence_start_o);
    check("wait_busy_o", Warps, wait_busy_o);
    check("wait_start_o", Warps, wait_start_o);
  endtask

endmodule
