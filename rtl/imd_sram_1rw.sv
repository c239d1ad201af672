// Single-port SRAM wrapper

module imd_sram_1rw #(
  parameter int unsigned Depth = 2048,
  parameter int unsigned Width = 39,
  localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
  input  logic             clk,
  input  logic             req_i,
  input  logic             write_i,
  input  logic [AddrW-1:0] addr_i,
  input  logic [Width-1:0] wdata_i,
  output logic [Width-1:0] rdata_o
);

  // Behavioural model; synthesis maps this wrapper onto the platform macro
  logic [Width-1:0] memory[Depth];

  always_ff @(posedge clk) begin
    if (req_i) begin
      if (write_i) begin
        memory[addr_i] <= wdata_i;
      end else begin
        rdata_o <= memory[addr_i];
      end
    end
  end

`ifndef SYNTHESIS
  addr_in_range_a :
  assert property (@(posedge clk) req_i |-> int'(addr_i) < Depth);
`endif

endmodule
