// SECDED encoder and decoder test

module tb_secded;
  import imd_pkg::*;

  localparam int unsigned CleanWords = 4000;
  localparam int unsigned SingleWords = 400;
  localparam int unsigned DoubleWords = 60;

  logic        [DataWordW-1:0] data;
  logic        [ EccWordW-1:0] code;
  logic        [ EccWordW-1:0] error_mask;
  logic        [DataWordW-1:0] decoded;
  logic                        corrected;
  logic                        uncorrectable;
  logic        [DataWordW-1:0] second_data;
  logic        [ EccWordW-1:0] second_code;
  logic        [ EccWordW-1:0] sum_code;

  int unsigned                 checks;
  int unsigned                 errors;

  imd_secded_enc u_encode (
      .data_i(data),
      .code_o(code)
  );

  imd_secded_dec u_decode (
      .code_i(code ^ error_mask),
      .data_o(decoded),
      .corrected_o(corrected),
      .uncorrectable_o(uncorrectable)
  );

  imd_secded_enc u_encode_second (
      .data_i(second_data),
      .code_o(second_code)
  );

  imd_secded_enc u_encode_sum (
      .data_i(data ^ second_data),
      .code_o(sum_code)
  );

  // Compare one decode against the expected outcome
  task automatic expect_decode(input string what, input logic [DataWordW-1:0] want_data,
                               input logic want_corrected, input logic want_uncorrectable,
                               input logic check_data);
    checks++;
    if ((check_data && decoded !== want_data) || corrected !== want_corrected ||
        uncorrectable !== want_uncorrectable) begin
      errors++;
      if (errors <= 10) begin
        $display("MISMATCH %s: data %h mask %h -> data %h corrected %b uncorrectable %b", what,
                 data, error_mask, decoded, corrected, uncorrectable);
      end
    end
  endtask

  initial begin
    int unsigned seed;
    checks = 0;
    errors = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_secded: seed %0d", seed);

    // Zero word
    data = '0;
    error_mask = '0;
    second_data = '0;
    #1;
    checks++;
    if (code !== '0) begin
      errors++;
      $display("MISMATCH zero word encodes to %h", code);
    end
    expect_decode("zero", '0, 1'b0, 1'b0, 1'b1);
    $display("tb_secded: zero word done");

    // Clean words and linearity
    for (int word = 0; word < CleanWords; word++) begin
      data = $urandom();
      second_data = $urandom();
      error_mask = '0;
      #1;
      expect_decode("clean", data, 1'b0, 1'b0, 1'b1);
      checks++;
      if ((code ^ second_code) !== sum_code) begin
        errors++;
        if (errors <= 10) $display("MISMATCH linearity %h %h", data, second_data);
      end
    end
    $display("tb_secded: %0d clean words done", CleanWords);

    // Every single-bit error
    for (int word = 0; word < SingleWords; word++) begin
      data = (word == 0) ? '0 : (word == 1) ? '1 : $urandom();
      for (int position = 0; position < EccWordW; position++) begin
        error_mask = EccWordW'(1) << position;
        #1;
        expect_decode("single", data, 1'b1, 1'b0, 1'b1);
      end
    end
    $display("tb_secded: %0d words x %0d single-bit errors done", SingleWords, EccWordW);

    // Every double-bit error
    for (int word = 0; word < DoubleWords; word++) begin
      data = (word == 0) ? '0 : (word == 1) ? '1 : $urandom();
      for (int first = 0; first < EccWordW; first++) begin
        for (int second = first + 1; second < EccWordW; second++) begin
          error_mask = (EccWordW'(1) << first) | (EccWordW'(1) << second);
          #1;
          expect_decode("double", data, 1'b0, 1'b1, 1'b0);
        end
      end
    end
    $display("tb_secded: %0d words x %0d double-bit errors done", DoubleWords,
             EccWordW * (EccWordW - 1) / 2);

    $display("tb_secded: %0d checks, %0d mismatches", checks, errors);
    if (errors != 0) begin
      $display("FAIL tb_secded");
      $fatal(1, "tb_secded: %0d mismatches", errors);
    end
    $display("PASS tb_secded");
    $finish;
  end

endmodule
