// Two-port SRAM wrapper, one read and one write port

module imd_sram_1r1w #(
  parameter int unsigned Depth = 64,
  parameter int unsigned Width = 256,
  localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
  input  logic             clk,
  input  logic             read_i,
  input  logic [AddrW-1:0] read_addr_i,
  output logic [Width-1:0] rdata_o,
  input  logic             write_i,
  input  logic [AddrW-1:0] write_addr_i,
  input  logic [Width-1:0] wdata_i
);

  // Behavioural model; a read of the word written in the same cycle returns the old data
  logic [Width-1:0] memory[Depth];

  always_ff @(posedge clk) begin
    if (write_i) begin
      memory[write_addr_i] <= wdata_i;
    end
    if (read_i) begin
      rdata_o <= memory[read_addr_i];
    end
  end

`ifndef SYNTHESIS
  read_addr_in_range_a :
  assert property (@(posedge clk) read_i |-> int'(read_addr_i) < Depth);
  write_addr_in_range_a :
  assert property (@(posedge clk) write_i |-> int'(write_addr_i) < Depth);
`endif

endmodule
