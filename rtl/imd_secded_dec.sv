// SECDED decoder

module imd_secded_dec
  import imd_pkg::*;
(
    input  logic [ EccWordW-1:0] code_i,
    output logic [DataWordW-1:0] data_o,
    output logic                 corrected_o,
    output logic                 uncorrectable_o
);

  localparam int unsigned CheckW = EccWordW - DataWordW;

  // Same Hsiao (39,32) check matrix as imd_secded_enc, one mask per check bit
  localparam logic [CheckW-1:0][DataWordW-1:0] RowMask = '{
      32'hED52_2910,
      32'hDAA9_1488,
      32'hB664_B244,
      32'h719C_4E22,
      32'h0F83_C1E1,
      32'h007F_C01F,
      32'h0000_3FFF
  };

  logic [   CheckW-1:0] recheck;
  logic [DataWordW-1:0] unused_data;
  logic [   CheckW-1:0] syndrome;
  logic [DataWordW-1:0] flip;
  logic                 check_error;

  // Recompute check bits
  imd_secded_enc u_encode (
      .data_i(code_i[DataWordW-1:0]),
      .code_o({recheck, unused_data})
  );

  assign syndrome = code_i[EccWordW-1:DataWordW] ^ recheck;

  // Gather the data columns of the check matrix
  function automatic logic [DataWordW-1:0][CheckW-1:0] matrix_columns();
    logic [DataWordW-1:0][CheckW-1:0] columns;
    for (int bit_index = 0; bit_index < DataWordW; bit_index++) begin
      for (int row = 0; row < CheckW; row++) begin
        columns[bit_index][row] = RowMask[row][bit_index];
      end
    end
    return columns;
  endfunction

  localparam logic [DataWordW-1:0][CheckW-1:0] Column = matrix_columns();

  // Match syndrome against each data column
  always_comb begin
    for (int bit_index = 0; bit_index < DataWordW; bit_index++) begin
      flip[bit_index] = (syndrome == Column[bit_index]);
    end
  end

  // Classify the syndrome, one-hot meaning a flipped check bit
  always_comb begin
    check_error = 1'b0;
    for (int row = 0; row < CheckW; row++) begin
      check_error = check_error || (syndrome == (CheckW'(1) << row));
    end
  end

  assign data_o = code_i[DataWordW-1:0] ^ flip;
  assign corrected_o = (|flip) || check_error;
  assign uncorrectable_o = (|syndrome) && !corrected_o;

`ifndef SYNTHESIS
  single_flip_a :
  assert final ($onehot0(flip));
  exclusive_flags_a :
  assert final (!(corrected_o && uncorrectable_o));
  clean_word_a :
  assert final (syndrome != '0 || (data_o == code_i[DataWordW-1:0] && !corrected_o));
`endif

endmodule
