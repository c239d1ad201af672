// Cluster barrier proof harness

module imd_cbar_formal
  import imd_pkg::*;
#(
    parameter  cfg_t        Cfg = '{cluster_sms: 4, smem_kib: 64, banks: 32, trackers: 32,
                                   mcast: 1'b1, fpamo: 1'b1, ecc: 1'b1},
    localparam int unsigned Sms = Cfg.cluster_sms
) (
    input logic                clk,
    input logic                rst_n,
    input node_cfg_t [Sms-1:0] node_cfg_i,
    input logic      [Sms-1:0] arrive_i
);

  logic started = 1'b0;
  logic [Sms-1:0] release_pulse;
  logic [Sms-1:0] phase;
  logic [Sms-1:0] arrived;

  // Start every trace in reset
  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // Use no more cluster ids than SMs. The barrier only compares ids, so every partition of the
  // SMs into clusters is still reached.
  for (genvar sm = 0; sm < Sms; sm++) begin : g_id
    always_comb assume (node_cfg_i[sm].cluster < ClusterIdW'(Sms));
  end

  imd_cbar #(
      .Cfg(Cfg)
  ) u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .node_cfg_i(node_cfg_i),
      .arrive_i  (arrive_i),
      .release_o (release_pulse),
      .phase_o   (phase),
      .arrived_o (arrived)
  );

endmodule
