// Start-from-X harness

// Included in each unit's testbench, which names its unit in Unit, ties its inputs to their idle
// values and lists its control outputs in check_outputs. The netlist starts with every flop
// unknown, so nothing here may set the design's state.

localparam int ResetCycles = 5;
localparam int IdleCycles = 64;
localparam int MaxPortW = 4096;

logic clk = 1'b0;
logic rst_n = 1'b0;
int   cycle = -1;
int   checked = 0;
int   checked_bits = 0;
int   failed = 0;

always #5 clk = ~clk;

// Report an output with an unknown or floating bit
task automatic check(input string name, input int width, input logic [MaxPortW-1:0] value);
  int unknown = 0;
  int high_z = 0;
  int first = -1;
  int last = -1;
  if (width > MaxPortW) begin
    $display("FAIL xstart-%s: %s has %0d bits, more than the harness checks", Unit, name, width);
    failed++;
  end
  for (int i = 0; i < width && i < MaxPortW; i++) begin
    if (value[i] === 1'bx || value[i] === 1'bz) begin
      unknown++;
      high_z += (value[i] === 1'bz);
      if (first < 0) first = i;
      last = i;
    end
  end
  checked++;
  checked_bits += width;
  if (unknown != 0) begin
    $display("FAIL xstart-%s: %s is %s at cycle %0d (%0d of %0d bits, bits %0d to %0d)", Unit,
             name, (high_z == unknown) ? "Z" : "X", cycle, unknown, width, first, last);
    failed++;
  end
endtask

// Hold reset with idle inputs, release it and watch the idle outputs
initial begin
  $display("xstart-%s: reset held for %0d cycles from X", Unit, ResetCycles);
  repeat (ResetCycles) @(posedge clk);

  // Release between clock edges, then check each cycle until the first failure
  @(negedge clk);
  rst_n = 1'b1;
  for (cycle = 0; cycle <= IdleCycles && failed == 0; cycle++) begin
    if (cycle > 0) @(posedge clk);
    #1;
    check_outputs();
    if (cycle == 0 && failed == 0) begin
      $display("xstart-%s: %0d control outputs (%0d bits) known in the first cycle after reset",
               Unit, checked, checked_bits);
    end else if (cycle % 16 == 0 && failed == 0) begin
      $display("xstart-%s: %0d idle cycles checked", Unit, cycle);
    end
  end

  if (failed == 0) begin
    $display("PASS xstart-%s", Unit);
  end
  $finish;
end
