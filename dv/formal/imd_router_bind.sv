// Router properties in simulation

// Track the first flit after each reset and the next of its stream, and take every flit of the
// testbench as distinct
bind imd_router imd_router_check #(
    .Ports     (Ports),
    .Channels  (Channels),
    .InDepth   (InDepth),
    .OutCredits(OutCredits),
    .flit_t    (flit_t),
    .Multicast (Multicast)
) u_router_check (
    .clk          (clk),
    .rst_n        (rst_n),
    .pick_i       (1'b1),
    .eager_i      (1'b0),
    .in_valid_i   (in_valid_i),
    .in_channel_i (in_channel_i),
    .in_dest_i    (in_dest_i),
    .in_flit_i    (in_flit_i),
    .in_credit_o  (in_credit_o),
    .out_valid_o  (out_valid_o),
    .out_channel_o(out_channel_o),
    .out_flit_o   (out_flit_o),
    .out_credit_i (out_credit_i)
);

// Track the next entry of every router FIFO whenever none is tracked
bind imd_fifo imd_fifo_check #(
    .entry_t(entry_t),
    .Depth  (Depth)
) u_fifo_check (
    .clk         (clk),
    .rst_n       (rst_n),
    .pick_i      (1'b1),
    .push_valid_i(push_valid_i),
    .push_ready_o(push_ready_o),
    .push_data_i (push_data_i),
    .pop_valid_o (pop_valid_o),
    .pop_ready_i (pop_ready_i),
    .pop_data_o  (pop_data_o),
    .count_o     (count_o)
);

bind imd_mcast imd_mcast_check #(
    .Ports (Ports),
    .flit_t(flit_t)
) u_mcast_check (
    .clk            (clk),
    .rst_n          (rst_n),
    .head_valid_i   (head_valid_i),
    .head_multi_i   (head_multi_i),
    .head_dest_i    (head_dest_i),
    .head_flit_i    (head_flit_i),
    .load_i         (load_i),
    .fork_i         (fork_i),
    .won_i          (won_i),
    .stage_valid_o  (stage_valid_o),
    .stage_mask_o   (stage_mask_o),
    .stage_allowed_o(stage_allowed_o),
    .stage_flit_o   (stage_flit_o),
    .reserved_o     (reserved_o),
    .holder_o       (holder_o)
);
