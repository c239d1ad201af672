// Unit harness driver

module imd_harness_driver #(
    parameter int unsigned Harnesses  = 1,
    parameter int unsigned CycleLimit = 100000,
    parameter string       Unit       = "unit"
) (
    output logic                 clk,
    input  bit   [Harnesses-1:0] done,
    input  bit   [Harnesses-1:0] failed
);

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // Finish when every harness is done; a hang fails
  initial begin
    int cycles;
    cycles = 0;
    while (done != '1 && cycles < CycleLimit) begin
      @(posedge clk);
      cycles++;
    end
    if (done != '1) begin
      $display("FAIL %s: timeout after %0d cycles, done %b", Unit, cycles, done);
      $fatal(1, "%s testbench timed out", Unit);
    end
    if (failed != '0) begin
      $display("FAIL %s: %0d of %0d builds failed", Unit, $countones(failed), Harnesses);
      $fatal(1, "%s testbench failed", Unit);
    end
    $display("PASS %s: %0d builds in %0d cycles", Unit, Harnesses, cycles);
    $finish;
  end

endmodule
