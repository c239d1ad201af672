// Router proof harness

module imd_router_formal #(
    parameter  int unsigned Ports    = 2,
    parameter  int unsigned Channels = 1,
    parameter  int unsigned Bound    = 8,
    localparam int unsigned ChannelW = (Channels > 1) ? $clog2(Channels) : 1
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 pick_i,
    input logic                                 eager_i,
    input logic       [Ports-1:0]               in_valid_i,
    input logic       [Ports-1:0][ChannelW-1:0] in_channel_i,
    input logic       [Ports-1:0][   Ports-1:0] in_dest_i,
    input logic       [Ports-1:0][         1:0] in_flit_i,
    input logic       [Ports-1:0][Channels-1:0] out_credit_i
);

  // Two credits per link keep the buffers small; a two-bit flit tells the tracked flits apart
  localparam int unsigned InDepth = 2;
  localparam int unsigned OutCredits = 2;

  typedef logic [1:0] flit_t;

  logic started = 1'b0;
  logic [Ports-1:0][Channels-1:0] in_credit;
  logic [Ports-1:0]               out_valid;
  logic [Ports-1:0][ChannelW-1:0] out_channel;
  flit_t [Ports-1:0]              out_flit;

  // Start every trace in reset
  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // Reserve flit value 1 for the first tracked flit and 2 for the second, so that no other flit,
  // even one sent before tracking starts, can be mistaken for them
  for (genvar port = 0; port < Ports; port++) begin : g_reserve
    always_comb begin
      if (rst_n && in_valid_i[port]) begin
        assume ((in_flit_i[port] == 2'd1) ==
                (u_check.take_first && int'(u_check.pick_source) == port));
        assume ((in_flit_i[port] == 2'd2) ==
                (u_check.take_second && int'(u_check.first_q.source) == port));
      end
    end
  end

  imd_router #(
      .Ports     (Ports),
      .Channels  (Channels),
      .InDepth   (InDepth),
      .OutCredits(OutCredits),
      .flit_t    (flit_t)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid_i   (in_valid_i),
      .in_channel_i (in_channel_i),
      .in_dest_i    (in_dest_i),
      .in_flit_i    (in_flit_i),
      .in_credit_o  (in_credit),
      .out_valid_o  (out_valid),
      .out_channel_o(out_channel),
      .out_flit_o   (out_flit),
      .out_credit_i (out_credit_i)
  );

  imd_router_check #(
      .Ports     (Ports),
      .Channels  (Channels),
      .InDepth   (InDepth),
      .OutCredits(OutCredits),
      .flit_t    (flit_t),
      .Bound     (Bound)
  ) u_check (
      .clk          (clk),
      .rst_n        (rst_n),
      .pick_i       (pick_i),
      .eager_i      (eager_i),
      .in_valid_i   (in_valid_i),
      .in_channel_i (in_channel_i),
      .in_dest_i    (in_dest_i),
      .in_flit_i    (in_flit_i),
      .in_credit_o  (in_credit),
      .out_valid_o  (out_valid),
      .out_channel_o(out_channel),
      .out_flit_o   (out_flit),
      .out_credit_i (out_credit_i)
  );

endmodule
