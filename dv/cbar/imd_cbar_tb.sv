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

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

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

  // Finish when every harness is done; a hang fails
  initial begin
    int cycles;
    cycles = 0;
    while (done != '1 && cycles < CycleLimit) begin
      @(posedge clk);
      cycles++;
    end
    if (done != '1) begin
      $display("FAIL cbar: timeout after %0d cycles, done %b", cycles, done);
      $fatal(1, "cbar testbench timed out");
    end
    if (failed != '0) begin
      $display("FAIL cbar: %0d of %0d builds failed", $countones(failed), Harnesses);
      $fatal(1, "cbar testbench failed");
    end
    $display("PASS cbar: %0d builds in %0d cycles", Harnesses, cycles);
    $finish;
  end

endmodule
