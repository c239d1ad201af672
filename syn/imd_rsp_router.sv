// Response router as a synthesis top

module imd_rsp_router
  import imd_pkg::*;
#(
    parameter  cfg_t        Cfg   = CfgDefault,
    localparam int unsigned Ports = Cfg.cluster_sms
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic      [Ports-1:0]          in_valid_i,
    input  logic      [Ports-1:0][Ports-1:0] in_dest_i,
    input  rsp_flit_t [Ports-1:0]          in_flit_i,
    output logic      [Ports-1:0]          in_credit_o,
    output logic      [Ports-1:0]          out_valid_o,
    output rsp_flit_t [Ports-1:0]          out_flit_o,
    input  logic      [Ports-1:0]          out_credit_i
);

  // Instantiate the router as the top level does
  imd_router #(
      .Ports     (Ports),
      .Channels  (RspChannels),
      .InDepth   (RouterInDepth),
      .OutCredits(ResponseQueueDepth),
      .flit_t    (rsp_flit_t)
  ) u_router (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid_i   (in_valid_i),
      .in_channel_i ('0),
      .in_dest_i    (in_dest_i),
      .in_flit_i    (in_flit_i),
      .in_credit_o  (in_credit_o),
      .out_valid_o  (out_valid_o),
      .out_channel_o(),
      .out_flit_o   (out_flit_o),
      .out_credit_i (out_credit_i)
  );

endmodule
