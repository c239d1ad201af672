// Floating-point alignment, add and leading-zero count

module imd_fp_sum
  import imd_fp_pkg::*;
(
    input  logic      check_i,
    input  fp_align_t stage_i,
    output fp_sum_t   stage_o
);

  assign stage_o.format = stage_i.format;

  for (genvar lane = 0; lane < 2; lane++) begin : g_lane
    localparam bit Upper = (lane == 1);
    localparam int unsigned SigW = Upper ? WideSigW : NarrowSigW;
    localparam int unsigned FracW = SigW - 1;
    localparam int unsigned ShiftW = Upper ? WideShiftW : NarrowShiftW;
    localparam int unsigned SumW = SigW + ExtraW + 1;
    localparam int unsigned CountW = SumW - 1;
    localparam int unsigned AlignW = SigW + ExtraW - 1;
    localparam int unsigned Old = 0;
    localparam int unsigned Operand = 1;

    fp_format_e                             lane_format;
    logic                                   lane_add;
    logic                                   lane_select;
    logic                                   minimum;
    logic       [            1:0]           sign_in;
    logic       [            1:0][ExpW-1:0] exp_in;
    logic       [            1:0][SigW-1:0] sig;
    logic       [            1:0]           is_nan;
    logic       [            1:0]           is_inf;
    logic       [         ExpW:0]           difference_old;
    logic       [       ExpW-1:0]           difference_operand;
    logic                                   exp_equal;
    logic       [            1:0][ExpW-1:0] effective;
    logic       [       ExpW-1:0]           exp_max;

    logic                                   old_exp_ge;
    logic       [       ExpW-1:0]           distance;
    logic                                   operand_sig_greater;
    logic                                   operand_bigger;
    logic                                   magnitude_equal;
    logic       [       SigW-1:0]           shift_sig;
    logic                                   out_of_range;
    logic       [     AlignW-1:0]           shift_in;
    logic       [     AlignW-1:0]           shifted;
    logic       [     AlignW-1:0]           lost_mask;
    logic                                   lost;
    logic       [SigW+ExtraW-1:0]           aligned;

    logic                                   nan_result;
    logic                                   inf_result;
    logic                                   old_less;
    logic                                   pick_operand;
    logic                                   raw;
    logic                                   raw_sign;
    logic       [       ExpW-1:0]           raw_exp;
    logic       [      FracW-1:0]           raw_frac;

    logic                                   sign;
    logic                                   subtract;
    logic       [       ExpW-1:0]           exponent;
    logic       [       SigW-1:0]           larger;
    logic       [SigW+ExtraW-1:0]           smaller;
    logic       [       SumW-1:0]           total;
    logic       [     CountW-1:0]           limit;
    logic       [            5:0]           zeros;

    if (Upper) begin : g_unpack
      assign lane_format = stage_i.format;
      assign lane_add = stage_i.upper.add;
      assign lane_select = stage_i.upper.select;
      assign minimum = stage_i.upper.minimum;
      assign sign_in = stage_i.upper.sign;
      assign exp_in = stage_i.upper.exponent;
      assign sig = stage_i.upper.significand;
      assign is_nan = stage_i.upper.is_nan;
      assign is_inf = stage_i.upper.is_inf;
      assign effective = stage_i.upper.effective;
    end else begin : g_unpack
      assign lane_format = (stage_i.format == FormatBf16) ? FormatBf16 : FormatFp16;
      assign lane_add = stage_i.lower.add;
      assign lane_select = stage_i.lower.select;
      assign minimum = stage_i.lower.minimum;
      assign sign_in = stage_i.lower.sign;
      assign exp_in = stage_i.lower.exponent;
      assign sig = stage_i.lower.significand;
      assign is_nan = stage_i.lower.is_nan;
      assign is_inf = stage_i.lower.is_inf;
      assign effective = stage_i.lower.effective;
    end

    assign exp_max = (lane_format == FormatFp16) ? ExpW'(31) : ExpW'(255);

    // Compare magnitudes
    assign difference_old = {1'b0, effective[Old]} - {1'b0, effective[Operand]};
    assign difference_operand = effective[Operand] - effective[Old];
    assign exp_equal = (effective[Old] == effective[Operand]);
    assign old_exp_ge = !difference_old[ExpW];
    assign distance = old_exp_ge ? difference_old[ExpW-1:0] : difference_operand;
    assign operand_sig_greater = (sig[Operand] > sig[Old]);
    assign operand_bigger = !old_exp_ge || (exp_equal && operand_sig_greater);
    assign magnitude_equal = exp_equal && (sig[Old] == sig[Operand]);

    // Align the smaller exponent, folding lost bits into sticky
    assign shift_sig = old_exp_ge ? sig[Operand] : sig[Old];
    assign shift_in = {shift_sig, 2'b00};
    assign out_of_range = |distance[ExpW-1:ShiftW];
    assign shifted = out_of_range ? '0 : (shift_in >> distance[ShiftW-1:0]);
    assign lost_mask = ~({AlignW{1'b1}} << distance[ShiftW-1:0]);
    assign lost = out_of_range ? (|shift_sig) : (|(shift_in & lost_mask));

    // Swap unshifted significands when exponents are equal and the operand is larger
    assign aligned = (exp_equal && operand_sig_greater) ? {sig[Old], 3'b000} : {shifted, lost};

    // Resolve special values and min/max to a final raw value
    assign nan_result = (|is_nan) || (&is_inf && (sign_in[Old] != sign_in[Operand]));
    assign inf_result = |is_inf;
    assign old_less = (sign_in[Old] && !sign_in[Operand]) ||
        (!sign_in[Old] && !sign_in[Operand] && operand_bigger) ||
        (sign_in[Old] && sign_in[Operand] && !operand_bigger && !magnitude_equal);
    assign pick_operand = minimum ? !old_less : old_less;

    always_comb begin
      raw = 1'b1;
      raw_sign = sign_in[Old];
      raw_exp = exp_in[Old];
      raw_frac = sig[Old][FracW-1:0];
      if (lane_add) begin
        raw = nan_result || inf_result;
        raw_sign = is_inf[Old] ? sign_in[Old] : sign_in[Operand];
        raw_exp = exp_max;
        raw_frac = '0;
      end else if (lane_select && !is_nan[Operand] && (is_nan[Old] || pick_operand)) begin
        raw_sign = sign_in[Operand];
        raw_exp  = exp_in[Operand];
        raw_frac = sig[Operand][FracW-1:0];
      end
      if ((lane_add && nan_result) || (lane_select && &is_nan)) begin
        raw_sign = 1'b0;
        raw_exp  = exp_max;
        raw_frac = {1'b1, {(FracW - 1) {1'b0}}};
      end
    end

    // Choose the larger operand as the base of the sum
    always_comb begin
      sign = operand_bigger ? sign_in[Operand] : sign_in[Old];
      subtract = (sign_in[Old] != sign_in[Operand]);
      exponent = old_exp_ge ? effective[Old] : effective[Operand];
      larger = operand_bigger ? sig[Operand] : sig[Old];
      smaller = aligned;
      if (subtract && magnitude_equal) begin
        sign = 1'b0;
      end
      if (raw) begin
        sign = raw_sign;
        subtract = 1'b0;
        exponent = raw_exp;
        larger = {1'b0, raw_frac};
        smaller = '0;
      end
    end

    // Subtract from the larger magnitude so the result never needs negation
    assign total = subtract ? ({1'b0, larger, ExtraW'(0)} - {1'b0, smaller}) :
        ({1'b0, larger, ExtraW'(0)} + {1'b0, smaller});

    // Mark the bit where a left shift would take the exponent below 1
    always_comb begin
      for (int position = 0; position < CountW; position++) begin
        limit[position] = (exponent == ExpW'(CountW - position));
      end
    end

    // Count leading zeros, capped by the exponent limit
    assign zeros = leading_zeros({total[CountW-1:0] | limit, {(32 - CountW) {1'b1}}});

    if (Upper) begin : g_pack
      assign stage_o.upper = '{
              raw: raw,
              sign: sign,
              exponent: exponent,
              total: total,
              shift: zeros[ShiftW-1:0]
          };
    end else begin : g_pack
      assign stage_o.lower = '{
              raw: raw,
              sign: sign,
              exponent: exponent,
              total: total,
              shift: zeros[ShiftW-1:0]
          };
    end
  end

`ifndef SYNTHESIS
  for (genvar lane = 0; lane < 2; lane++) begin : g_check
    localparam int unsigned CountW = ((lane == 1) ? WideSigW : NarrowSigW) + ExtraW;

    aligned_order_a :
    assert final (!check_i || g_lane[lane].raw ||
                  g_lane[lane].smaller[CountW-1:ExtraW] <= g_lane[lane].larger);
    shift_fits_a :
    assert final (!check_i || g_lane[lane].zeros <= 6'(CountW));
    no_carry_on_subtract_a :
    assert final (!check_i || !g_lane[lane].subtract || !g_lane[lane].total[CountW]);
    exponent_floor_a :
    assert final (!check_i || g_lane[lane].raw || g_lane[lane].zeros < 6'(g_lane[lane].exponent) ||
                  g_lane[lane].exponent > ExpW'(CountW));
  end
`endif

endmodule
