// Control unit testbench

module imd_ctrl_tb;
  import imd_pkg::*;

  localparam int unsigned Harnesses = 5;
  localparam int unsigned CycleLimit = 400000;

  // Small and odd builds beside the one selected by the build defines
  localparam cfg_t CfgSmall = '{
      cluster_sms: 2,
      smem_kib: 64,
      banks: 16,
      trackers: 128,
      mcast: 1'b0,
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

  logic                 clk;
  bit   [Harnesses-1:0] done;
  bit   [Harnesses-1:0] failed;

  imd_harness_driver #(
      .Harnesses (Harnesses),
      .CycleLimit(CycleLimit),
      .Unit      ("ctrl")
  ) u_driver (
      .clk   (clk),
      .done  (done),
      .failed(failed)
  );

  imd_ctrl_harness #(
      .Cfg (CfgDefault),
      .Seed(32'h1234_5678),
      .Name("build")
  ) u_build (
      .clk   (clk),
      .done  (done[0]),
      .failed(failed[0])
  );

  imd_ctrl_harness #(
      .Cfg (CfgSmall),
      .Seed(32'h0bad_cafe),
      .Name("2sm")
  ) u_small (
      .clk   (clk),
      .done  (done[1]),
      .failed(failed[1])
  );

  imd_ctrl_harness #(
      .Cfg (CfgOdd),
      .Seed(32'h7777_0007),
      .Name("7sm_noecc")
  ) u_odd (
      .clk   (clk),
      .done  (done[2]),
      .failed(failed[2])
  );

  imd_exit_harness #(
      .Cfg (CfgDefault),
      .Seed(32'h0e1e_0e1e),
      .Name("exit_build")
  ) u_exit_build (
      .clk   (clk),
      .done  (done[3]),
      .failed(failed[3])
  );

  imd_exit_harness #(
      .Cfg (CfgOdd),
      .Seed(32'h0e1e_0007),
      .Name("exit_7sm")
  ) u_exit_odd (
      .clk   (clk),
      .done  (done[4]),
      .failed(failed[4])
  );

endmodule
