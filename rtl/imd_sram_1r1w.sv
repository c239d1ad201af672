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

  localparam int unsigned MacroWidth = 64;
  localparam int unsigned Columns = (Width + MacroWidth - 1) / MacroWidth;
  localparam int unsigned NarrowWidth = 46;
  localparam int unsigned NarrowColumns = (Width + NarrowWidth - 1) / NarrowWidth;

`ifdef IMD_ASAP7_MACROS
  localparam bit UseMacro = (Depth <= 128);
`else
  localparam bit UseMacro = 1'b0;
`endif

  if (UseMacro && (Depth <= 32)) begin : g_macro_32
    logic [NarrowColumns*NarrowWidth-1:0] wide_wdata;
    logic [NarrowColumns*NarrowWidth-1:0] wide_rdata;

    assign wide_wdata = (NarrowColumns * NarrowWidth)'(wdata_i);

    for (genvar c = 0; c < NarrowColumns; c++) begin : g_column
      fakeregfile_32x46 u_macro (
        .rclk     (clk),
        .ren_in   (read_i),
        .raddr_in (5'(read_addr_i)),
        .rdata_out(wide_rdata[c*NarrowWidth+:NarrowWidth]),
        .wclk     (clk),
        .wen_in   (write_i),
        .waddr_in (5'(write_addr_i)),
        .wdata_in (wide_wdata[c*NarrowWidth+:NarrowWidth]),
        .wmask_in ('1)
      );
    end

    assign rdata_o = Width'(wide_rdata);
  end else if (UseMacro && (Depth <= 64)) begin : g_macro_64
    logic [Columns*MacroWidth-1:0] wide_wdata;
    logic [Columns*MacroWidth-1:0] wide_rdata;

    assign wide_wdata = (Columns * MacroWidth)'(wdata_i);

    for (genvar c = 0; c < Columns; c++) begin : g_column
      fakeregfile_64x64 u_macro (
        .rclk     (clk),
        .ren_in   (read_i),
        .raddr_in (6'(read_addr_i)),
        .rdata_out(wide_rdata[c*MacroWidth+:MacroWidth]),
        .wclk     (clk),
        .wen_in   (write_i),
        .waddr_in (6'(write_addr_i)),
        .wdata_in (wide_wdata[c*MacroWidth+:MacroWidth]),
        .wmask_in ('1)
      );
    end

    assign rdata_o = Width'(wide_rdata);
  end else if (UseMacro) begin : g_macro_128
    logic [Columns*MacroWidth-1:0] wide_wdata;
    logic [Columns*MacroWidth-1:0] wide_rdata;

    assign wide_wdata = (Columns * MacroWidth)'(wdata_i);

    for (genvar c = 0; c < Columns; c++) begin : g_column
      fakeregfile_128x64 u_macro (
        .rclk     (clk),
        .ren_in   (read_i),
        .raddr_in (7'(read_addr_i)),
        .rdata_out(wide_rdata[c*MacroWidth+:MacroWidth]),
        .wclk     (clk),
        .wen_in   (write_i),
        .waddr_in (7'(write_addr_i)),
        .wdata_in (wide_wdata[c*MacroWidth+:MacroWidth]),
        .wmask_in ('1)
      );
    end

    assign rdata_o = Width'(wide_rdata);
  end else begin : g_model
    logic [Width-1:0] memory[Depth];

    // Model the macro: a read of the word written in the same cycle returns the old data
    always_ff @(posedge clk) begin
      if (write_i) begin
        memory[write_addr_i] <= wdata_i;
      end
      if (read_i) begin
        rdata_o <= memory[read_addr_i];
      end
    end
  end

`ifndef SYNTHESIS
  read_addr_in_range_a :
  assert property (@(posedge clk) read_i |-> int'(read_addr_i) < Depth);
  write_addr_in_range_a :
  assert property (@(posedge clk) write_i |-> int'(write_addr_i) < Depth);
`endif

endmodule
