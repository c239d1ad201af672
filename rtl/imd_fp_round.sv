// Floating-point round and pack

module imd_fp_round
  import imd_fp_pkg::*;
(
    input  logic           check_i,
    input  fp_sum_t        stage_i,
    output logic    [31:0] result_o
);

  logic [ 1:0][15:0] half_result;
  logic [31:0]       word_result;

  for (genvar lane = 0; lane < 2; lane++) begin : g_lane
    localparam bit Upper = (lane == 1);
    localparam int unsigned SigW = Upper ? WideSigW : NarrowSigW;
    localparam int unsigned FracW = SigW - 1;
    localparam int unsigned ShiftW = Upper ? WideShiftW : NarrowShiftW;
    localparam int unsigned SumW = SigW + ExtraW + 1;
    localparam int unsigned CountW = SumW - 1;
    localparam int unsigned RoundW = SigW + 2;
    localparam int unsigned Fp16Lsb = Upper ? 13 : 0;
    localparam int unsigned Bf16Lsb = Upper ? 16 : 3;

    fp_format_e              lane_format;
    logic                    raw;
    logic                    sign;
    logic       [  ExpW-1:0] exponent;
    logic       [  SumW-1:0] total;
    logic       [ShiftW-1:0] shift;

    logic                    carry;
    logic                    far;
    logic       [  SigW-1:0] unrounded;
    logic       [       1:0] beyond;
    logic       [    ExpW:0] far_exp;
    logic       [  SigW-1:0] ulp;
    logic       [RoundW-1:0] extended;
    logic                    lsb;
    logic                    guard;
    logic                    sticky;
    logic                    round_up;
    logic       [  SigW-1:0] truncated;
    logic       [    SigW:0] incremented;
    logic       [    SigW:0] rounded;
    logic       [  SigW-1:0] far_sig;
    logic       [    ExpW:0] far_final_exp;
    logic       [CountW-1:0] near_shifted;
    logic       [  SigW-1:0] near_sig;
    logic       [    ExpW:0] near_exp;
    logic       [  SigW-1:0] final_sig;
    logic       [    ExpW:0] final_exp;
    logic       [    ExpW:0] exp_max;
    logic                    overflow;
    logic       [  ExpW-1:0] exp_field;
    logic       [ FracW-1:0] frac_field;
    logic       [      15:0] half;

    if (Upper) begin : g_unpack
      assign lane_format = stage_i.format;
      assign raw = stage_i.upper.raw;
      assign sign = stage_i.upper.sign;
      assign exponent = stage_i.upper.exponent;
      assign total = stage_i.upper.total;
      assign shift = stage_i.upper.shift;
    end else begin : g_unpack
      assign lane_format = (stage_i.format == FormatBf16) ? FormatBf16 : FormatFp16;
      assign raw = stage_i.lower.raw;
      assign sign = stage_i.lower.sign;
      assign exponent = stage_i.lower.exponent;
      assign total = stage_i.lower.total;
      assign shift = stage_i.lower.shift;
    end

    // Take the far path on a carry or a left shift of at most one bit
    assign carry = total[SumW-1];
    assign far   = carry || (shift < ShiftW'(2));

    always_comb begin
      if (carry) begin
        unrounded = total[SumW-1:ExtraW+1];
        beyond = {total[ExtraW], |total[ExtraW-1:0]};
        far_exp = {1'b0, exponent} + 1'b1;
      end else if (shift == '0) begin
        unrounded = total[SumW-2:ExtraW];
        beyond = {total[ExtraW-1], |total[ExtraW-2:0]};
        far_exp = {1'b0, exponent};
      end else begin
        unrounded = total[SumW-3:ExtraW-1];
        beyond = total[ExtraW-2:0];
        far_exp = {1'b0, exponent} - 1'b1;
      end
    end

    // Round to nearest even at the format's last fraction bit
    always_comb begin
      unique case (lane_format)
        FormatFp16: ulp = SigW'(1) << Fp16Lsb;
        FormatBf16: ulp = SigW'(1) << Bf16Lsb;
        default:    ulp = SigW'(1);
      endcase
    end

    assign extended = {unrounded, beyond};
    assign lsb = |(unrounded & ulp);
    assign guard = |(extended &{1'b0, ulp, 1'b0});
    assign sticky = |(extended & ({1'b0, ulp, 1'b0} - 1'b1));
    assign round_up = guard && (sticky || lsb);

    // Increment alongside the rounding decision and pick afterwards
    assign truncated = unrounded & ~(ulp - 1'b1);
    assign incremented = {1'b0, truncated} + {1'b0, ulp};
    assign rounded = round_up ? incremented : {1'b0, truncated};

    always_comb begin
      if (rounded[SigW]) begin
        far_sig = rounded[SigW:1];
        far_final_exp = far_exp + 1'b1;
      end else begin
        far_sig = rounded[SigW-1:0];
        far_final_exp = far_exp;
      end
    end

    // Normalize the near path, exact since it needs exponents within one
    assign near_shifted = total[CountW-1:0] << shift;
    assign near_sig = near_shifted[CountW-1:ExtraW];
    assign near_exp = {1'b0, exponent} - (ExpW + 1)'(shift);

    // Pack, overflowing to infinity and giving subnormals exponent field 0
    assign final_sig = far ? far_sig : near_sig;
    assign final_exp = far ? far_final_exp : near_exp;
    assign exp_max = (lane_format == FormatFp16) ? (ExpW + 1)'(31) : (ExpW + 1)'(255);
    assign overflow = final_sig[SigW-1] && (final_exp >= exp_max);

    always_comb begin
      if (raw) begin
        exp_field  = exponent;
        frac_field = total[SigW+ExtraW-2:ExtraW];
      end else if (overflow) begin
        exp_field  = exp_max[ExpW-1:0];
        frac_field = '0;
      end else begin
        exp_field  = final_sig[SigW-1] ? final_exp[ExpW-1:0] : '0;
        frac_field = final_sig[FracW-1:0];
      end
    end

    assign half = (lane_format == FormatBf16) ? {sign, exp_field, frac_field[FracW-1-:7]} :
        {sign, exp_field[4:0], frac_field[FracW-1-:10]};
    assign half_result[lane] = half;

    if (Upper) begin : g_word
      assign word_result = {sign, exp_field, frac_field};
    end
  end

  assign result_o = (stage_i.format == FormatFp32) ? word_result : {half_result[1], half_result[0]};

`ifndef SYNTHESIS
  upper_near_exact_a :
  assert final (!check_i || g_lane[1].raw || g_lane[1].far || (g_lane[1].near_shifted[ExtraW-1:0] == '0 &&
                (g_lane[1].near_sig & (g_lane[1].ulp - 1'b1)) == '0));
  lower_near_exact_a :
  assert final (!check_i || g_lane[0].raw || g_lane[0].far || (g_lane[0].near_shifted[ExtraW-1:0] == '0 &&
                (g_lane[0].near_sig & (g_lane[0].ulp - 1'b1)) == '0));
`endif

endmodule
