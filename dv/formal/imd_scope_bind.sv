// Scope unit properties in simulation

// Track the next fence of every scope unit whenever none is tracked
bind imd_scope imd_scope_check #(
    .Cfg   (Cfg),
    .wrsp_t(wrsp_t),
    .CountW($clog2(Cfg.trackers + imd_pkg::LocalWrites + imd_pkg::Copies + 1)),
    .LocalW($clog2(imd_pkg::LocalWrites + 1))
) u_scope_check (
    .clk                 (clk),
    .rst_n               (rst_n),
    .pick_i              (1'b1),
    .node_id_i           (node_id_i),
    .cmd_valid_i         (cmd_valid_i && cmd_ready_o),
    .cmd_i               (cmd_i),
    .done_valid_o        (done_valid_o),
    .done_ready_i        (done_ready_i),
    .done_o              (done_o),
    .epoch_o             (epoch_o),
    .write_sent_i        (write_sent_i),
    .write_sent_dest_i   (write_sent_dest_i),
    .write_sent_epoch_i  (write_sent_epoch_i),
    .write_acked_i       (write_acked_i),
    .write_acked_source_i(write_acked_source_i),
    .write_acked_epoch_i (write_acked_epoch_i),
    .local_write_i       (local_write_i),
    .local_write_done_i  (local_write_done_i),
    .bulk_count_i        (bulk_count_i),
    .bulk_count_mask_i   (bulk_count_mask_i),
    .bulk_acked_i        (bulk_acked_i),
    .bulk_acked_source_i (bulk_acked_source_i),
    .bulk_acked_epoch_i  (bulk_acked_epoch_i),
    .read_start_i        (read_start_i),
    .read_done_i         (read_done_i),
    .l1_drain_req_o      (l1_drain_req_o),
    .l1_drain_ack_i      (l1_drain_ack_i),
    .l1_inv_req_o        (l1_inv_req_o),
    .l1_inv_ack_i        (l1_inv_ack_i),
    .idle_o              (idle_o),
    .count_i             (u_count.count),
    .local_count_i       (u_count.local_count),
    .pending_i           (u_count.pending_o)
);
