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
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic [Lanes-1:0]           eligible_i,
    input  logic [Lanes-1:0]           plain_lanes_i,
    input  logic [Lanes-1:0][RowW-1:0] rows_i,
    input  logic [Lanes-1:0][    31:0] data_i,
    output logic [Lanes-1:0]           first_o,
    output logic                       plain_o,
    output logic [ RowW-1:0]           row_o,
    output logic [CodeW-1:0]           code_o
);

  logic [31:0] data;

  // Pick the lowest eligible lane and select its row and data
  always_comb begin
    first_o = lowest_lane(eligible_i);
    row_o   = '0;
    data    = '0;
    for (int lane = 0; lane < Lanes; lane++) begin
      row_o = row_o | (first_o[lane] ? rows_i[lane] : '0);
      data  = data | (first_o[lane] ? data_i[lane] : '0);
    end
  end

  assign plain_o = |(first_o & plain_lanes_i);

  if (Cfg.ecc) begin : g_ecc
    logic [EccWordW-1:0] code;
    imd_secded_enc u_encode (
        .data_i(data),
        .code_o(code)
    );
    assign code_o = CodeW'(code);
  end else begin : g_plain
    assign code_o = CodeW'(data);
  end

`ifndef SYNTHESIS
  first_lowest_a :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      first_o
  ) && (first_o & ~eligible_i) == '0 && (eligible_i == '0 || first_o != '0));
`endif

endmodule
