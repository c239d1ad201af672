// Target warp bank pick

(* keep_hierarchy *)
module imd_target_warp_bank
  import imd_pkg::*;
  import imd_target_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault,
    localparam int unsigned Banks = Cfg.banks,
    localparam int unsigned BankW = $clog2(Banks),
    localparam int unsigned RowW = WordOffsetW - BankW,
    localparam int unsigned CodeW = bank_word_bits(Cfg)
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic [Lanes-1:0]            eligible_i,
    input  logic [Lanes-1:0][ RowW-1:0] rows_i,
    input  logic [Lanes-1:0][CodeW-1:0] codes_i,
    output logic [Lanes-1:0]            first_o,
    output logic [ RowW-1:0]            row_o,
    output logic [CodeW-1:0]            code_o
);

  // Pick the lowest eligible lane and select its row and encoded data
  always_comb begin
    first_o = lowest_lane(eligible_i);
    row_o   = '0;
    code_o  = '0;
    for (int lane = 0; lane < Lanes; lane++) begin
      row_o  = row_o | (first_o[lane] ? rows_i[lane] : '0);
      code_o = code_o | (first_o[lane] ? codes_i[lane] : '0);
    end
  end

`ifndef SYNTHESIS
  first_lowest_a :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      first_o
  ) && (first_o & ~eligible_i) == '0 && (eligible_i == '0 || first_o != '0));
`endif

endmodule
