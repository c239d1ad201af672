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

`ifdef IMD_ASAP7_MACROS
  localparam int unsigned MacroDepth = 2048;
  localparam int unsigned MacroWidth = 39;
  localparam int unsigned MacroAddrW = $clog2(MacroDepth);
  localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
  localparam int unsigned Columns = (Width + MacroWidth - 1) / MacroWidth;
  localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;

  logic [MacroAddrW-1:0]                                    macro_addr;
  logic [      RowW-1:0]                                    row;
  logic [      RowW-1:0]                                    read_row_q;
  logic [Columns*MacroWidth-1:0]                            wide_wdata;
  logic [      Rows-1:0][Columns-1:0][MacroWidth-1:0]       macro_rdata;

  // Split the address into macro row and word. A bank shallower than the macro (512 words at
  // 64 KiB) uses its low rows, with the upper macro address bits tied low.
  assign macro_addr = MacroAddrW'(addr_i);
  if (Rows > 1) begin : g_rows
    assign row = RowW'(addr_i >> MacroAddrW);
  end else begin : g_one_row
    assign row = '0;
  end
  assign wide_wdata = (Columns * MacroWidth)'(wdata_i);

  for (genvar r = 0; r < Rows; r++) begin : g_row
    for (genvar c = 0; c < Columns; c++) begin : g_column
      fakeram7_2048x39 u_macro (
        .clk    (clk),
        .ce_in  (req_i && (row == RowW'(r))),
        .we_in  (write_i),
        .addr_in(macro_addr),
        .wd_in  (wide_wdata[c*MacroWidth+:MacroWidth]),
        .rd_out (macro_rdata[r][c])
      );
    end
  end

  // Select the row read last cycle
  always_ff @(posedge clk) begin
    if (req_i && !write_i) begin
      read_row_q <= row;
    end
  end

  assign rdata_o = Width'(macro_rdata[read_row_q]);
`else
  // Model the macro: a read returns the word one cycle later and the output holds otherwise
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
`endif

`ifndef SYNTHESIS
  addr_in_range_a :
  assert property (@(posedge clk) req_i |-> int'(addr_i) < Depth);
`endif

endmodule
