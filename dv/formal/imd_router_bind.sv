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
