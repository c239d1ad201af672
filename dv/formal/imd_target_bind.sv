// Target properties in simulation

// Track the next allocation of every slot ring whenever none is tracked
bind imd_slot_ring imd_slot_ring_check #(
    .Slots(Slots),
    .Words(Words)
) u_slot_ring_check (
    .clk          (clk),
    .rst_n        (rst_n),
    .pick_i       (1'b1),
    .ready_o      (ready_o),
    .alloc_slot_o (alloc_slot_o),
    .alloc_i      (alloc_i),
    .alloc_wait_i (alloc_wait_i),
    .retire_i     (retire_i),
    .retire_slot_i(retire_slot_i),
    .clear_i      (clear_i),
    .busy_o       (busy_o),
    .waiting_o    (waiting_o),
    .report_o     (report_o),
    .report_slot_o(report_slot_o),
    .drain_valid_o(drain_valid_o),
    .drain_slot_o (drain_slot_o),
    .pop_i        (pop_i),
    .empty_o      (empty_o)
);

// Expect the barrier unit idle until its first wait or write-back after reset, and one grant per
// offered wait
bind imd_txbar imd_txbar_check u_txbar_check (
    .clk         (clk),
    .rst_n       (rst_n),
    .load_i      (load_i),
    .done_valid_i(done_valid_i),
    .op_valid_o  (op_valid_o),
    .op_grant_i  (op_grant_i),
    .retire_o    (retire_o),
    .idle_o      (idle_o)
);
