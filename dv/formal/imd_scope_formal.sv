// Scope unit proof harness

module imd_scope_formal
  import imd_pkg::*;
#(
    parameter  cfg_t        Cfg = '{cluster_sms: 2, smem_kib: 64, banks: 32, trackers: 32,
                                   mcast: 1'b1, fpamo: 1'b1, ecc: 1'b1},
    localparam int unsigned Sms = Cfg.cluster_sms
) (
    input logic                clk,
    input logic                rst_n,
    input logic                pick_i,
    input logic                own_i,
    input logic                cmd_valid_i,
    input op_e                 cmd_op_i,
    input logic [1:0]          cmd_warp_i,
    input scope_e              cmd_scope_i,
    input logic                cmd_phase_i,
    input logic                done_ready_i,
    input logic                write_sent_i,
    input logic                write_sent_dest_i,
    input logic                write_sent_epoch_i,
    input logic                write_acked_i,
    input logic                write_acked_source_i,
    input logic                write_acked_epoch_i,
    input logic                local_write_i,
    input logic                local_write_done_i,
    input logic                bulk_count_i,
    input logic [Sms-1:0]      bulk_count_mask_i,
    input logic                bulk_acked_i,
    input logic                bulk_acked_source_i,
    input logic                bulk_acked_epoch_i,
    input logic                read_start_i,
    input logic                read_done_i,
    input logic                posted_fail_i,
    input status_e             posted_fail_status_i,
    input logic                l1_drain_ack_i,
    input logic                l1_inv_ack_i,
    input logic                cbar_release_i
);

  localparam int unsigned CountW = $clog2(Cfg.trackers + LocalWrites + Copies + 1);
  localparam int unsigned LocalW = $clog2(LocalWrites + 1);

  logic       started = 1'b0;
  logic       own_q;
  logic [SmW-1:0] node_id;
  node_cfg_t  node_cfg;
  issue_cmd_t cmd;
  logic       done_valid;
  wrsp_t      done;
  logic       epoch;
  status_e    posted_status;
  logic       l1_drain_req;
  logic       l1_inv_req;
  logic       cbar_arrive;
  logic       idle;
  logic       fence_busy;
  logic       fence_start;
  logic [Warps-1:0] wait_busy;
  logic [Warps-1:0] wait_start;

  // Start every trace in reset and keep the node's identity
  always_ff @(posedge clk) begin
    started <= 1'b1;
    own_q   <= own_i;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end else begin
      assume (own_i == own_q);
    end
  end

  // Use warps 0 to 3 of a live block of four warps
  always_comb begin
    node_id = SmW'(own_i);
    node_cfg = '0;
    node_cfg.live = 1'b1;
    node_cfg.warps = 7'd4;
    cmd = '0;
    cmd.op = cmd_op_i;
    cmd.warp = WarpW'(cmd_warp_i);
    cmd.scope = cmd_scope_i;
    cmd.phase = cmd_phase_i;
  end

  imd_scope #(
      .Cfg(Cfg)
  ) u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .node_id_i           (node_id),
      .node_cfg_i          (node_cfg),
      .cmd_valid_i         (cmd_valid_i),
      .cmd_ready_o         (),
      .cmd_i               (cmd),
      .done_valid_o        (done_valid),
      .done_ready_i        (done_ready_i),
      .done_o              (done),
      .epoch_o             (epoch),
      .write_sent_i        (write_sent_i),
      .write_sent_dest_i   (SmW'(write_sent_dest_i)),
      .write_sent_epoch_i  (write_sent_epoch_i),
      .write_acked_i       (write_acked_i),
      .write_acked_source_i(SmW'(write_acked_source_i)),
      .write_acked_epoch_i (write_acked_epoch_i),
      .local_write_i       (local_write_i),
      .local_write_done_i  (local_write_done_i),
      .bulk_count_i        (bulk_count_i),
      .bulk_count_mask_i   (MaxSms'(bulk_count_mask_i)),
      .bulk_acked_i        (bulk_acked_i),
      .bulk_acked_source_i (SmW'(bulk_acked_source_i)),
      .bulk_acked_epoch_i  (bulk_acked_epoch_i),
      .read_start_i        (read_start_i),
      .read_done_i         (read_done_i),
      .posted_fail_i       (posted_fail_i),
      .posted_fail_status_i(posted_fail_status_i),
      .posted_status_o     (posted_status),
      .l1_drain_req_o      (l1_drain_req),
      .l1_drain_ack_i      (l1_drain_ack_i),
      .l1_inv_req_o        (l1_inv_req),
      .l1_inv_ack_i        (l1_inv_ack_i),
      .cbar_arrive_o       (cbar_arrive),
      .cbar_release_i      (cbar_release_i),
      .idle_o              (idle),
      .fence_busy_o        (fence_busy),
      .fence_start_o       (fence_start),
      .wait_busy_o         (wait_busy),
      .wait_start_o        (wait_start)
  );

  imd_scope_check #(
      .Cfg   (Cfg),
      .CountW(CountW),
      .LocalW(LocalW)
  ) u_check (
      .clk                 (clk),
      .rst_n               (rst_n),
      .pick_i              (pick_i),
      .node_id_i           (node_id),
      .cmd_valid_i         (cmd_valid_i),
      .cmd_i               (cmd),
      .done_valid_o        (done_valid),
      .done_ready_i        (done_ready_i),
      .done_o              (done),
      .epoch_o             (epoch),
      .write_sent_i        (write_sent_i),
      .write_sent_dest_i   (SmW'(write_sent_dest_i)),
      .write_sent_epoch_i  (write_sent_epoch_i),
      .write_acked_i       (write_acked_i),
      .write_acked_source_i(SmW'(write_acked_source_i)),
      .write_acked_epoch_i (write_acked_epoch_i),
      .local_write_i       (local_write_i),
      .local_write_done_i  (local_write_done_i),
      .bulk_count_i        (bulk_count_i),
      .bulk_count_mask_i   (MaxSms'(bulk_count_mask_i)),
      .bulk_acked_i        (bulk_acked_i),
      .bulk_acked_source_i (SmW'(bulk_acked_source_i)),
      .bulk_acked_epoch_i  (bulk_acked_epoch_i),
      .read_start_i        (read_start_i),
      .read_done_i         (read_done_i),
      .l1_drain_req_o      (l1_drain_req),
      .l1_drain_ack_i      (l1_drain_ack_i),
      .l1_inv_req_o        (l1_inv_req),
      .l1_inv_ack_i        (l1_inv_ack_i),
      .idle_o              (idle),
      .count_i             (u_dut.u_count.count),
      .local_count_i       (u_dut.u_count.local_count),
      .pending_i           (u_dut.u_count.pending_o)
  );

endmodule
