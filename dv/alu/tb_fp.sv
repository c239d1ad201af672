// Floating-point atomic function test

module tb_fp;
  import imd_pkg::*;
  import imd_fp_pkg::*;

  import "DPI-C" function int fp_reference_selftest();
  import "DPI-C" function int unsigned fp_reference_add32(
    input int unsigned old_bits,
    input int unsigned operand_bits
  );
  import "DPI-C" function int unsigned fp_reference_minmax32(
    input int unsigned old_bits,
    input int unsigned operand_bits,
    input int maximum
  );
  import "DPI-C" function int unsigned fp_reference_add16x2(
    input int unsigned old_bits,
    input int unsigned operand_bits,
    input int bfloat
  );

  localparam int unsigned Add32Random = 3000000;
  localparam int unsigned MinMaxRandom = 400000;
  localparam int unsigned Add16Random = 1000000;
  localparam int unsigned OtherRandom = 20000;
  localparam int unsigned SliceValues = 48;

  amo_e               amo;
  logic        [31:0] old_value;
  logic        [31:0] operand;
  fp_align_t          aligned;
  fp_sum_t            summed;
  logic        [31:0] result;

  int unsigned        checks;
  int unsigned        errors;
  int unsigned        per_function[         16];
  logic        [15:0] slice_values[SliceValues];

  imd_fp_align u_align (
      .amo_i(amo),
      .old_i(old_value),
      .operand_i(operand),
      .stage_o(aligned)
  );

  imd_fp_sum u_sum (
      .check_i(1'b1),
      .stage_i(aligned),
      .stage_o(summed)
  );

  imd_fp_round u_round (
      .check_i (1'b1),
      .stage_i (summed),
      .result_o(result)
  );

  // Hand-worked results that check the C reference as well as the design
  typedef struct {
    amo_e        function_code;
    logic [31:0] old_bits;
    logic [31:0] operand_bits;
    logic [31:0] want;
  } known_answer_t;

  localparam int unsigned KnownAnswers = 22;
  known_answer_t known_answers[KnownAnswers] = '{
      '{AmoFAdd, 32'h3F80_0000, 32'h3F80_0000, 32'h4000_0000},
      '{AmoFAdd, 32'h3F80_0000, 32'h3380_0000, 32'h3F80_0000},
      '{AmoFAdd, 32'h3F80_0001, 32'h3380_0000, 32'h3F80_0002},
      '{AmoFAdd, 32'h0000_0001, 32'h8000_0001, 32'h0000_0000},
      '{AmoFAdd, 32'h8000_0000, 32'h8000_0000, 32'h8000_0000},
      '{AmoFAdd, 32'h007F_FFFF, 32'h0000_0001, 32'h0080_0000},
      '{AmoFAdd, 32'h7F7F_FFFF, 32'h7F7F_FFFF, 32'h7F80_0000},
      '{AmoFAdd, 32'h7F80_0000, 32'hFF80_0000, 32'h7FC0_0000},
      '{AmoFAdd, 32'hFFC1_2345, 32'h3F80_0000, 32'h7FC0_0000},
      '{AmoFMin, 32'h0000_0000, 32'h8000_0000, 32'h8000_0000},
      '{AmoFMax, 32'h8000_0000, 32'h0000_0000, 32'h0000_0000},
      '{AmoFMin, 32'h7FC0_0001, 32'hBF80_0000, 32'hBF80_0000},
      '{AmoFMax, 32'h7F80_0001, 32'h7FC0_0000, 32'h7FC0_0000},
      '{AmoHAdd2, 32'h3C00_3C00, 32'h1000_3C00, 32'h3C00_4000},
      '{AmoHAdd2, 32'h3C01_0001, 32'h1000_0001, 32'h3C02_0002},
      '{AmoHAdd2, 32'h7BFF_03FF, 32'h7BFF_0001, 32'h7C00_0400},
      '{AmoHAdd2, 32'h7C00_8000, 32'hFC00_8000, 32'h7E00_8000},
      '{AmoHAdd2, 32'h3C00_8000, 32'hBC00_0000, 32'h0000_0000},
      '{AmoBAdd2, 32'h3F80_3F80, 32'h3B80_3F80, 32'h3F80_4000},
      '{AmoBAdd2, 32'h3F81_0001, 32'h3B80_0001, 32'h3F82_0002},
      '{AmoBAdd2, 32'h7F7F_7F00, 32'h7F7F_0001, 32'h7F80_7F00},
      '{AmoBAdd2, 32'h7F80_0080, 32'hFF80_807F, 32'h7FC0_0001}
  };

  // Expected result from the C reference
  function automatic logic [31:0] reference();
    unique case (amo)
      AmoFAdd:  return fp_reference_add32(old_value, operand);
      AmoFMin:  return fp_reference_minmax32(old_value, operand, 0);
      AmoFMax:  return fp_reference_minmax32(old_value, operand, 1);
      AmoHAdd2: return fp_reference_add16x2(old_value, operand, 0);
      AmoBAdd2: return fp_reference_add16x2(old_value, operand, 1);
      default:  return old_value;
    endcase
  endfunction

  // Apply one operation and compare
  task automatic check_one();
    logic [31:0] want;
    #1;
    want = reference();
    checks++;
    per_function[amo]++;
    if (result !== want) begin
      errors++;
      if (errors <= 20) begin
        $display("MISMATCH %s old %h operand %h: got %h want %h", amo.name(), old_value, operand,
                 result, want);
      end
    end
  endtask

  // Build a value of a format from its fields
  function automatic logic [31:0] make_value(fp_format_e format, logic sign, int unsigned exp_field,
                                             int unsigned frac);
    unique case (format)
      FormatFp16: return {16'd0, sign, 5'(exp_field), 10'(frac)};
      FormatBf16: return {16'd0, sign, 8'(exp_field), 7'(frac)};
      default: return {sign, 8'(exp_field), 23'(frac)};
    endcase
  endfunction

  // Draw an operand pair biased toward hard cases
  task automatic draw_pair(input fp_format_e format, output logic [31:0] a, output logic [31:0] b);
    int unsigned exp_max;
    int unsigned frac_w;
    int unsigned frac_mask;
    int          exp_a;
    int          exp_b;
    int unsigned frac_a;
    int unsigned frac_b;
    logic sign_a, sign_b;
    exp_max = (format == FormatFp16) ? 31 : 255;
    frac_w = (format == FormatFp32) ? 23 : (format == FormatFp16) ? 10 : 7;
    frac_mask = (1 << frac_w) - 1;
    exp_a = $urandom_range(exp_max);
    frac_a = $urandom() & frac_mask;
    sign_a = 1'($urandom());
    sign_b = 1'($urandom());
    frac_b = $urandom() & frac_mask;
    exp_b = $urandom_range(exp_max);
    case ($urandom_range(
        9
    ))
      // Nearby exponents
      0, 1: exp_b = exp_a + $urandom_range(2 * frac_w + 6) - (frac_w + 3);
      // Cancellation
      2: begin
        sign_b = !sign_a;
        exp_b  = exp_a + $urandom_range(2) - 1;
        frac_b = (exp_b == exp_a) ? frac_a + $urandom_range(6) - 3 : frac_b;
      end
      // Subnormal and smallest normal range
      3: begin
        exp_a = $urandom_range(2);
        exp_b = $urandom_range(2);
      end
      // Near overflow
      4: begin
        exp_a  = exp_max - 1 - $urandom_range(2);
        exp_b  = exp_max - 1 - $urandom_range(3);
        sign_b = sign_a;
      end
      // Halfway cases: a sparse operand just below the last place
      5: begin
        exp_b  = exp_a - frac_w - $urandom_range(3);
        frac_b = 1'($urandom_range(1)) ? 0 : (1 << $urandom_range(frac_w - 1));
      end
      // Sparse fractions
      6: begin
        frac_a = 1'($urandom_range(1)) ? (frac_mask ^ (1 << $urandom_range(frac_w - 1))) : 0;
        frac_b = 1'($urandom_range(1)) ? frac_mask : (1 << $urandom_range(frac_w - 1));
        exp_b  = exp_a + $urandom_range(4) - 2;
      end
      // Infinities and NaNs
      7: begin
        if (1'($urandom_range(1))) exp_a = exp_max;
        else exp_b = exp_max;
        if (1'($urandom_range(1))) frac_a = 0;
        if (1'($urandom_range(1))) frac_b = 0;
      end
      default: ;
    endcase
    if (exp_b < 0) exp_b = 0;
    if (exp_b > int'(exp_max)) exp_b = exp_max;
    a = make_value(format, sign_a, exp_a, frac_a & frac_mask);
    b = make_value(format, sign_b, exp_b, frac_b & frac_mask);
    if (1'($urandom_range(1))) begin
      logic [31:0] swap;
      swap = a;
      a = b;
      b = swap;
    end
  endtask

  // Pair two independent 16-bit draws
  task automatic draw_packed(input fp_format_e format);
    logic [31:0] lower_a, lower_b, upper_a, upper_b;
    draw_pair(format, lower_a, lower_b);
    draw_pair(format, upper_a, upper_b);
    old_value = {upper_a[15:0], lower_a[15:0]};
    operand   = {upper_b[15:0], lower_b[15:0]};
  endtask

  // Fill the fixed operand set for the exhaustive slice
  task automatic fill_slice(input fp_format_e format);
    int unsigned exp_max;
    int unsigned frac_w;
    int          count;
    exp_max = (format == FormatFp16) ? 31 : 255;
    frac_w  = (format == FormatFp16) ? 10 : 7;
    count   = 0;
    for (int sign = 0; sign < 2; sign++) begin
      slice_values[count++] = 16'(make_value(format, 1'(sign), 0, 0));
      slice_values[count++] = 16'(make_value(format, 1'(sign), 0, 1));
      slice_values[count++] = 16'(make_value(format, 1'(sign), 0, (1 << frac_w) - 1));
      slice_values[count++] = 16'(make_value(format, 1'(sign), 1, 0));
      slice_values[count++] = 16'(make_value(format, 1'(sign), 1, 1));
      slice_values[count++] = 16'(make_value(format, 1'(sign), exp_max / 2, 0));
      slice_values[count++] = 16'(make_value(format, 1'(sign), exp_max / 2, 1));
      slice_values[count++] = 16'(make_value(format, 1'(sign), exp_max / 2 - 1, (1 << frac_w) - 1));
      slice_values[count++] = 16'(make_value(format, 1'(sign), exp_max - 1, (1 << frac_w) - 1));
      slice_values[count++] = 16'(make_value(format, 1'(sign), exp_max - 1, 0));
      slice_values[count++] = 16'(make_value(format, 1'(sign), exp_max, 0));
      slice_values[count++] = 16'(make_value(format, 1'(sign), exp_max, 1));
      slice_values[count++] = 16'(make_value(format, 1'(sign), exp_max, 1 << (frac_w - 1)));
      slice_values[count++] = 16'(make_value(format, 1'(sign), frac_w + 1, 1 << (frac_w - 1)));
    end
    while (count < SliceValues) slice_values[count++] = 16'($urandom());
  endtask

  // Every 16-bit pattern against each value of the fixed set, in both lanes and orders
  task automatic run_slice(input amo_e function_code, input fp_format_e format);
    amo = function_code;
    fill_slice(format);
    for (int index = 0; index < SliceValues; index++) begin
      for (int pattern = 0; pattern < 65536; pattern++) begin
        old_value = {slice_values[index], 16'(pattern)};
        operand   = {16'(pattern), slice_values[(index+1)%SliceValues]};
        check_one();
      end
    end
  endtask

  initial begin
    int unsigned seed;
    int          status;
    checks = 0;
    errors = 0;
    foreach (per_function[i]) per_function[i] = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_fp: seed %0d", seed);

    status = fp_reference_selftest();
    if (status != 0) begin
      $display("FAIL tb_fp");
      $fatal(1, "tb_fp: host float reference failed its self-test (%0d)", status);
    end

    // Known answers, for the reference and the design
    foreach (known_answers[i]) begin
      logic [31:0] want;
      amo = known_answers[i].function_code;
      old_value = known_answers[i].old_bits;
      operand = known_answers[i].operand_bits;
      want = reference();
      checks++;
      if (want !== known_answers[i].want) begin
        errors++;
        $display("MISMATCH reference %s old %h operand %h: gives %h, known %h", amo.name(),
                 old_value, operand, want, known_answers[i].want);
      end
      check_one();
    end
    $display("tb_fp: %0d known answers done", KnownAnswers);

    // Directed binary32 edges
    begin
      static
      logic [31:0]
      edges[] = '{
          32'h0000_0000,
          32'h8000_0000,
          32'h0000_0001,
          32'h8000_0001,
          32'h007F_FFFF,
          32'h807F_FFFF,
          32'h0080_0000,
          32'h8080_0000,
          32'h0080_0001,
          32'h3F80_0000,
          32'hBF80_0000,
          32'h3F80_0001,
          32'h3F7F_FFFF,
          32'h3380_0000,
          32'h3380_0001,
          32'hB380_0000,
          32'h3300_0000,
          32'h4B80_0000,
          32'h4B7F_FFFF,
          32'h7F7F_FFFF,
          32'hFF7F_FFFF,
          32'h7F7F_FFFE,
          32'h7F00_0000,
          32'h7F80_0000,
          32'hFF80_0000,
          32'h7FC0_0000,
          32'hFFC0_0000,
          32'h7F80_0001,
          32'h7FBF_FFFF,
          32'h7FFF_FFFF
      };
      for (int function_code = 0; function_code < 16; function_code++) begin
        amo = amo_e'(function_code);
        foreach (edges[i]) begin
          foreach (edges[j]) begin
            old_value = edges[i];
            operand   = edges[j];
            check_one();
          end
        end
      end
      $display("tb_fp: %0d directed binary32 checks done", checks);
    end

    // Random binary32 add
    amo = AmoFAdd;
    for (int trial = 0; trial < Add32Random; trial++) begin
      if (trial % 8 == 7) begin
        old_value = $urandom();
        operand   = $urandom();
      end else begin
        draw_pair(FormatFp32, old_value, operand);
      end
      check_one();
    end
    $display("tb_fp: %0d random FADD checks done", Add32Random);

    // Random binary32 min and max
    for (int trial = 0; trial < MinMaxRandom; trial++) begin
      amo = (trial % 2 == 0) ? AmoFMin : AmoFMax;
      draw_pair(FormatFp32, old_value, operand);
      if (trial % 16 == 1) operand = old_value ^ 32'h8000_0000;
      check_one();
    end
    $display("tb_fp: %0d random FMIN/FMAX checks done", MinMaxRandom);

    // Packed binary16 and bfloat16 adds
    run_slice(AmoHAdd2, FormatFp16);
    $display("tb_fp: HADD2 exhaustive slice done (%0d x 65536 in each lane)", SliceValues);
    run_slice(AmoBAdd2, FormatBf16);
    $display("tb_fp: BADD2 exhaustive slice done (%0d x 65536 in each lane)", SliceValues);
    for (int trial = 0; trial < Add16Random; trial++) begin
      amo = (trial % 2 == 0) ? AmoHAdd2 : AmoBAdd2;
      if (trial % 8 == 7) begin
        old_value = $urandom();
        operand   = $urandom();
      end else begin
        draw_packed((amo == AmoHAdd2) ? FormatFp16 : FormatBf16);
      end
      check_one();
    end
    $display("tb_fp: %0d random HADD2/BADD2 checks done", Add16Random);

    // Other functions return the old value
    for (int trial = 0; trial < OtherRandom; trial++) begin
      amo = amo_e'($urandom_range(15));
      if (amo_is_fp(amo)) amo = AmoExch;
      draw_pair(FormatFp32, old_value, operand);
      check_one();
    end
    $display("tb_fp: %0d non-FP pass-through checks done", OtherRandom);

    for (int function_code = 10; function_code < 15; function_code++) begin
      amo = amo_e'(function_code);
      $display("tb_fp: function %s checked %0d times", amo.name(), per_function[function_code]);
    end
    $display("tb_fp: %0d checks, %0d mismatches", checks, errors);
    if (errors != 0) begin
      $display("FAIL tb_fp");
      $fatal(1, "tb_fp: %0d mismatches", errors);
    end
    $display("PASS tb_fp");
    $finish;
  end

endmodule
