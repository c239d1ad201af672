// Cluster barrier testbench

module imd_cbar_tb;
  import imd_pkg::*;

  localparam int unsigned Harnesses = 3;
  localparam int unsigned CycleLimit = 200000;

  localparam cfg_t CfgFull = '{
      cluster_sms: 16,
      smem_kib: 256,
      banks: 32,
      trackers: 64,
      mcast: 1'b1,
      fpamo: 1'b1,
      ecc: 1'b1
  };
  localparam cfg_t CfgOdd = '{
      cluster_sms: 7,
      smem_kib: 96,
      banks: 16,
      trackers: 32,
      mcast: 1'b1,
      fpamo: 1'b0,
      ecc: 1'b0
  };
  localparam cfg_t CfgPair = '{
      cluster_sms: 2,
      smem_kib: 128,
      banks: 32,
      trackers: 128,
      mcast: 1'b1,
      fpamo: 1'b1,
      ecc: 1'b1
  };

  logic                 clk;
  bit   [Harnesses-1:0] done;
  bit   [Harnesses-1:0] failed;

  imd_harness_driver #(
      .Harnesses (Harnesses),
      .CycleLimit(CycleLimit),
      .Unit      ("cbar")
  ) u_driver (
      .clk   (clk),
      .done  (done),
      .failed(failed)
  );

  imd_cbar_harness #(
      .Cfg (CfgFull),
      .Seed(32'h0c0b_a516),
      .Name("16sm")
  ) u_full (
      .clk   (clk),
      .done  (done[0]),
      .failed(failed[0])
  );

  imd_cbar_harness #(
      .Cfg (CfgOdd),
      .Seed(32'h7070_0007),
      .Name("7sm")
  ) u_odd (
      .clk   (clk),
      .done  (done[1]),
      .failed(failed[1])
  );

  imd_cbar_harness #(
      .Cfg (CfgPair),
      .Seed(32'h0000_2222),
      .Name("2sm")
  ) u_pair (
      .clk   (clk),
      .done  (done[2]),
      .failed(failed[2])
  );

endmodule
