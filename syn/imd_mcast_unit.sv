// Multicast stage as a synthesis top

module imd_mcast_unit
  import imd_pkg::*;
#(
    parameter  cfg_t        Cfg   = CfgDefault,
    localparam int unsigned Ports = Cfg.cluster_sms,
    localparam int unsigned AgeW  = 6,
    // The request router keeps one spare buffer row per multicast input channel
    localparam int unsigned RowW  = $clog2(RouterInDepth + 1)
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic [Ports-1:0]                head_valid_i,
    input  logic [Ports-1:0]                head_multi_i,
    input  logic [Ports-1:0][    Ports-1:0] head_dest_i,
    input  logic [Ports-1:0][     RowW-1:0] head_flit_i,
    input  logic [Ports-1:0]                load_i,
    input  logic [Ports-1:0]                fork_i,
    input  logic [Ports-1:0][    Ports-1:0] won_i,
    output logic [Ports-1:0]                stage_valid_o,
    output logic [Ports-1:0][    Ports-1:0] stage_mask_o,
    output logic [Ports-1:0]                stage_allowed_o,
    output logic [Ports-1:0][     AgeW-1:0] stage_age_o,
    output logic [Ports-1:0][     RowW-1:0] stage_flit_o,
    output logic [Ports-1:0]                reserved_o,
    output logic [Ports-1:0][    Ports-1:0] holder_o
);

  typedef logic [RowW-1:0] row_t;

  // Instantiate the stage as the request router does, with a buffer row as its flit
  imd_mcast #(
      .Ports (Ports),
      .AgeW  (AgeW),
      .flit_t(row_t)
  ) u_mcast (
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
      .stage_age_o    (stage_age_o),
      .stage_flit_o   (stage_flit_o),
      .reserved_o     (reserved_o),
      .holder_o       (holder_o)
  );

endmodule
