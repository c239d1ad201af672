// ASAP7 RAM macro models

// Models of the platform macros behind imd_sram_1rw and imd_sram_1r1w. The contents start
// unknown, a read returns its word one cycle later and the output holds until the next read,
// as in the wrappers' own models. The platform's Verilog of the macros is not used, because
// its regfile models have other pin names than the LEFs.

module fakeram7_2048x39 (
  input  wire        clk,
  input  wire        ce_in,
  input  wire        we_in,
  input  wire [10:0] addr_in,
  input  wire [38:0] wd_in,
  output reg  [38:0] rd_out
);
  reg [38:0] memory[0:2047];

  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        memory[addr_in] <= wd_in;
      end else begin
        rd_out <= memory[addr_in];
      end
    end
  end
endmodule

module imd_macro_regfile #(
  parameter Depth = 64,
  parameter Width = 64,
  parameter AddrW = 6
) (
  input  wire             rclk,
  input  wire             ren_in,
  input  wire [AddrW-1:0] raddr_in,
  output reg  [Width-1:0] rdata_out,
  input  wire             wclk,
  input  wire             wen_in,
  input  wire [AddrW-1:0] waddr_in,
  input  wire [Width-1:0] wdata_in,
  input  wire [Width-1:0] wmask_in
);
  reg [Width-1:0] memory[0:Depth-1];

  // Write the masked bits
  always @(posedge wclk) begin
    if (wen_in) begin
      memory[waddr_in] <= (memory[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // Read the old word on a same-address write
  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= memory[raddr_in];
    end
  end
endmodule

module fakeregfile_32x46 (
  input  wire        rclk,
  input  wire        ren_in,
  input  wire [ 4:0] raddr_in,
  output wire [45:0] rdata_out,
  input  wire        wclk,
  input  wire        wen_in,
  input  wire [ 4:0] waddr_in,
  input  wire [45:0] wdata_in,
  input  wire [45:0] wmask_in
);
  imd_macro_regfile #(
    .Depth(32),
    .Width(46),
    .AddrW(5)
  ) u_regfile (
    .rclk     (rclk),
    .ren_in   (ren_in),
    .raddr_in (raddr_in),
    .rdata_out(rdata_out),
    .wclk     (wclk),
    .wen_in   (wen_in),
    .waddr_in (waddr_in),
    .wdata_in (wdata_in),
    .wmask_in (wmask_in)
  );
endmodule

module fakeregfile_64x64 (
  input  wire        rclk,
  input  wire        ren_in,
  input  wire [ 5:0] raddr_in,
  output wire [63:0] rdata_out,
  input  wire        wclk,
  input  wire        wen_in,
  input  wire [ 5:0] waddr_in,
  input  wire [63:0] wdata_in,
  input  wire [63:0] wmask_in
);
  imd_macro_regfile #(
    .Depth(64),
    .Width(64),
    .AddrW(6)
  ) u_regfile (
    .rclk     (rclk),
    .ren_in   (ren_in),
    .raddr_in (raddr_in),
    .rdata_out(rdata_out),
    .wclk     (wclk),
    .wen_in   (wen_in),
    .waddr_in (waddr_in),
    .wdata_in (wdata_in),
    .wmask_in (wmask_in)
  );
endmodule

module fakeregfile_128x64 (
  input  wire        rclk,
  input  wire        ren_in,
  input  wire [ 6:0] raddr_in,
  output wire [63:0] rdata_out,
  input  wire        wclk,
  input  wire        wen_in,
  input  wire [ 6:0] waddr_in,
  input  wire [63:0] wdata_in,
  input  wire [63:0] wmask_in
);
  imd_macro_regfile #(
    .Depth(128),
    .Width(64),
    .AddrW(7)
  ) u_regfile (
    .rclk     (rclk),
    .ren_in   (ren_in),
    .raddr_in (raddr_in),
    .rdata_out(rdata_out),
    .wclk     (wclk),
    .wen_in   (wen_in),
    .waddr_in (waddr_in),
    .wdata_in (wdata_in),
    .wmask_in (wmask_in)
  );
endmodule
