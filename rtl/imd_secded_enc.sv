// SECDED encoder

module imd_secded_enc
  import imd_pkg::*;
(
    input  logic [DataWordW-1:0] data_i,
    output logic [ EccWordW-1:0] code_o
);

  localparam int unsigned CheckW = EccWordW - DataWordW;

  // Hsiao (39,32) code. Every data column of the check matrix is a distinct
  // weight-3 vector and every check column has weight 1, so any single-bit
  // error gives an odd syndrome and any double-bit error an even, nonzero one.
  // The code is linear, so the zero word encodes to all zeros (39'h0).
  localparam logic [CheckW-1:0][DataWordW-1:0] RowMask = '{
      32'hED52_2910,
      32'hDAA9_1488,
      32'hB664_B244,
      32'h719C_4E22,
      32'h0F83_C1E1,
      32'h007F_C01F,
      32'h0000_3FFF
  };

  logic [CheckW-1:0] check;

  // Compute check bits
  always_comb begin
    for (int row = 0; row < CheckW; row++) begin
      check[row] = ^(data_i & RowMask[row]);
    end
  end

  assign code_o = {check, data_i};

`ifndef SYNTHESIS
  data_through_a :
  assert final (code_o[DataWordW-1:0] == data_i);
  zero_word_a :
  assert final (data_i != '0 || code_o == '0);
`endif

endmodule
