// Request agent from X

`timescale 1ns / 1ps

module imd_xstart_req_agent_tb;

  localparam string Unit = "req_agent";
  localparam int MaxSms = 16;
  localparam int MaxTrackers = 128;
  localparam int ErrW = 38;

  `include "imd_xstart.svh"

  logic                   issue_ready_o;
  logic                   wrsp_valid_o;
  logic [     MaxSms-1:0] busy_dest_o;
  logic [       ErrW-1:0] err_o;
  logic                   bulk_ready_o;
  logic                   link_valid_o;
  logic                   link_channel_o;
  logic                   own_valid_o;
  logic                   own_hold_o;
  logic [            2:0] side_valid_o;
  logic [            2:0] side_done_ready_o;
  logic                   write_sent_o;
  logic                   write_acked_o;
  logic                   read_start_o;
  logic                   read_done_o;
  logic                   posted_fail_o;
  logic [MaxTrackers-1:0] tracker_busy_o;
  logic [MaxTrackers-1:0] tracker_start_o;
  logic                   idle_o;

  // Tie every input idle, enabled as after the bank initialization, with no cluster live, every
  // output port ready and no response. The flits, beats and commands that go with a valid, the
  // tags that go with a strobe and the fields of the error report are data and are not checked.
  imd_req_agent u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .node_id_i           ('0),
      .node_cfg_i          ('0),
      .enable_i            (1'b1),
      .issue_valid_i       (1'b0),
      .issue_ready_o       (issue_ready_o),
      .issue_beat_i        ('0),
      .wrsp_valid_o        (wrsp_valid_o),
      .wrsp_ready_i        (1'b1),
      .wrsp_o              (),
      .bulk_valid_i        (1'b0),
      .bulk_ready_o        (bulk_ready_o),
      .bulk_flit_i         ('0),
      .link_valid_o        (link_valid_o),
      .link_channel_o      (link_channel_o),
      .link_flit_o         (),
      .link_credit_i       ('0),
      .own_valid_o         (own_valid_o),
      .own_ready_i         (1'b1),
      .own_flit_o          (),
      .own_hold_o          (own_hold_o),
      .rsp_valid_i         (1'b0),
      .rsp_flit_i          ('0),
      .side_valid_o        (side_valid_o),
      .side_ready_i        ('1),
      .side_cmd_o          (),
      .side_done_valid_i   ('0),
      .side_done_ready_o   (side_done_ready_o),
      .side_done_i         ('0),
      .epoch_i             (1'b0),
      .write_sent_o        (write_sent_o),
      .write_sent_dest_o   (),
      .write_sent_epoch_o  (),
      .write_acked_o       (write_acked_o),
      .write_acked_source_o(),
      .write_acked_epoch_o (),
      .read_start_o        (read_start_o),
      .read_done_o         (read_done_o),
      .posted_fail_o       (posted_fail_o),
      .posted_fail_status_o(),
      .hold_dest_i         ('0),
      .busy_dest_o         (busy_dest_o),
      .tracker_busy_o      (tracker_busy_o),
      .tracker_start_o     (tracker_start_o),
      .idle_o              (idle_o),
      .err_o               (err_o)
  );

  task automatic check_outputs();
    check("issue_ready_o", 1, issue_ready_o);
    check("wrsp_valid_o", 1, wrsp_valid_o);
    check("bulk_ready_o", 1, bulk_ready_o);
    check("link_valid_o", 1, link_valid_o);
    check("link_channel_o", 1, link_channel_o);
    check("own_valid_o", 1, own_valid_o);
    check("own_hold_o", 1, own_hold_o);
    check("side_valid_o", 3, side_valid_o);
    check("side_done_ready_o", 3, side_done_ready_o);
    check("write_sent_o", 1, write_sent_o);
    check("write_acked_o", 1, write_acked_o);
    check("read_start_o", 1, read_start_o);
    check("read_done_o", 1, read_done_o);
    check("posted_fail_o", 1, posted_fail_o);
    check("busy_dest_o", MaxSms, busy_dest_o);
    check("tracker_busy_o", MaxTrackers, tracker_busy_o);
    check("tracker_start_o", MaxTrackers, tracker_start_o);
    check("idle_o", 1, idle_o);
    check("err_o.valid", 1, err_o[ErrW-1]);
  endtask

endmodule
