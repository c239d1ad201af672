// Floating-point exponent compare and alignment

module imd_fp_align
  import imd_pkg::*;
  import imd_fp_pkg::*;
(
    input  amo_e             amo_i,
    input  logic      [31:0] old_i,
    input  logic      [31:0] operand_i,
    output fp_align_t        stage_o
);

  localparam int unsigned Sources = 2;
  localparam int unsigned Old = 0;
  localparam int unsigned Operand = 1;

  fp_format_e format;
  logic       packed_add;
  logic       word_add;
  logic       minimum;
  logic       maximum;

  // Decode the function
  assign packed_add = (amo_i == AmoHAdd2) || (amo_i == AmoBAdd2);
  assign word_add = (amo_i == AmoFAdd);
  assign minimum = (amo_i == AmoFMin);
  assign maximum = (amo_i == AmoFMax);

  always_comb begin
    unique case (amo_i)
      AmoHAdd2: format = FormatFp16;
      AmoBAdd2: format = FormatBf16;
      default:  format = FormatFp32;
    endcase
  end

  assign stage_o.format = format;

  for (genvar lane = 0; lane < 2; lane++) begin : g_lane
    localparam bit Upper = (lane == 1);
    localparam int unsigned SigW = Upper ? WideSigW : NarrowSigW;
    localparam int unsigned FracW = SigW - 1;
    localparam int unsigned ShiftW = Upper ? WideShiftW : NarrowShiftW;
    localparam int unsigned AlignW = SigW + ExtraW - 1;

    fp_format_e                              lane_format;
    logic                                    lane_add;
    logic                                    lane_select;
    logic       [    Sources-1:0]            sign_in;
    logic       [    Sources-1:0][ ExpW-1:0] exp_in;
    logic       [    Sources-1:0][FracW-1:0] frac_in;
    logic       [       ExpW-1:0]            exp_max;
    logic       [    Sources-1:0]            hidden;
    logic       [    Sources-1:0][ ExpW-1:0] effective;
    logic       [    Sources-1:0][ SigW-1:0] sig;
    logic       [    Sources-1:0]            is_nan;
    logic       [    Sources-1:0]            is_inf;

    logic       [         ExpW:0]            difference_old;
    logic       [       ExpW-1:0]            difference_operand;
    logic                                    old_exp_ge;
    logic       [       ExpW-1:0]            distance;
    logic                                    exp_equal;
    logic                                    operand_sig_greater;
    logic                                    operand_bigger;
    logic                                    magnitude_equal;

    logic       [       SigW-1:0]            shift_sig;
    logic       [     AlignW-1:0]            shift_in;
    logic       [     AlignW-1:0]            shifted;
    logic       [     AlignW-1:0]            lost_mask;
    logic                                    out_of_range;
    logic                                    sticky;
    logic       [SigW+ExtraW-1:0]            aligned;

    logic                                    nan_result;
    logic                                    inf_result;
    logic                                    old_less;
    logic                                    pick_operand;
    logic                                    raw;
    logic                                    raw_sign;
    logic       [       ExpW-1:0]            raw_exp;
    logic       [      FracW-1:0]            raw_frac;

    logic                                    out_sign;
    logic                                    out_subtract;
    logic       [       ExpW-1:0]            out_exp;
    logic       [       SigW-1:0]            out_larger;
    logic       [SigW+ExtraW-1:0]            out_smaller;

    // Unpack both sources
    if (Upper) begin : g_unpack
      assign lane_format = format;
      assign lane_add = word_add || packed_add;
      assign lane_select = minimum || maximum;

      always_comb begin
        for (int source = 0; source < Sources; source++) begin
          logic [31:0] value;
          value = (source == Operand) ? operand_i : old_i;
          sign_in[source] = value[31];
          unique case (format)
            FormatFp16: begin
              exp_in[source]  = {3'b000, value[30:26]};
              frac_in[source] = {value[25:16], 13'd0};
            end
            FormatBf16: begin
              exp_in[source]  = value[30:23];
              frac_in[source] = {value[22:16], 16'd0};
            end
            default: begin
              exp_in[source]  = value[30:23];
              frac_in[source] = value[22:0];
            end
          endcase
        end
      end
    end else begin : g_unpack
      assign lane_format = (format == FormatBf16) ? FormatBf16 : FormatFp16;
      assign lane_add = packed_add;
      assign lane_select = 1'b0;

      always_comb begin
        for (int source = 0; source < Sources; source++) begin
          logic [15:0] value;
          value = (source == Operand) ? operand_i[15:0] : old_i[15:0];
          sign_in[source] = value[15];
          if (lane_format == FormatBf16) begin
            exp_in[source]  = value[14:7];
            frac_in[source] = {value[6:0], 3'd0};
          end else begin
            exp_in[source]  = {3'b000, value[14:10]};
            frac_in[source] = value[9:0];
          end
        end
      end
    end

    // Classify, giving a subnormal exponent 1 and no hidden bit
    assign exp_max = (lane_format == FormatFp16) ? ExpW'(31) : ExpW'(255);

    always_comb begin
      for (int source = 0; source < Sources; source++) begin
        hidden[source] = |exp_in[source];
        effective[source] = {exp_in[source][ExpW-1:1], exp_in[source][0] || !hidden[source]};
        sig[source] = {hidden[source], frac_in[source]};
        is_nan[source] = (exp_in[source] == exp_max) && (|frac_in[source]);
        is_inf[source] = (exp_in[source] == exp_max) && !(|frac_in[source]);
      end
    end

    // Compare magnitudes
    assign difference_old = {1'b0, effective[Old]} - {1'b0, effective[Operand]};
    assign difference_operand = effective[Operand] - effective[Old];
    assign old_exp_ge = !difference_old[ExpW];
    assign distance = old_exp_ge ? difference_old[ExpW-1:0] : difference_operand;
    assign exp_equal = (effective[Old] == effective[Operand]);
    assign operand_sig_greater = (sig[Operand] > sig[Old]);
    assign operand_bigger = !old_exp_ge || (exp_equal && operand_sig_greater);
    assign magnitude_equal = exp_equal && (sig[Old] == sig[Operand]);

    // Align the smaller exponent, folding lost bits into sticky
    assign shift_sig = old_exp_ge ? sig[Operand] : sig[Old];
    assign shift_in = {shift_sig, 2'b00};
    assign out_of_range = |distance[ExpW-1:ShiftW];
    assign shifted = out_of_range ? '0 : (shift_in >> distance[ShiftW-1:0]);
    assign lost_mask = ~({AlignW{1'b1}} << distance[ShiftW-1:0]);
    assign sticky = out_of_range ? (|shift_sig) : (|(shift_in & lost_mask));

    // Swap unshifted significands when exponents are equal and the operand is larger
    assign aligned = (exp_equal && operand_sig_greater) ? {sig[Old], 3'b000} : {shifted, sticky};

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
      raw_frac = frac_in[Old];
      if (lane_add) begin
        raw = nan_result || inf_result;
        raw_sign = is_inf[Old] ? sign_in[Old] : sign_in[Operand];
        raw_exp = exp_max;
        raw_frac = '0;
      end else if (lane_select && !is_nan[Operand] && (is_nan[Old] || pick_operand)) begin
        raw_sign = sign_in[Operand];
        raw_exp  = exp_in[Operand];
        raw_frac = frac_in[Operand];
      end
      if ((lane_add && nan_result) || (lane_select && &is_nan)) begin
        raw_sign = 1'b0;
        raw_exp  = exp_max;
        raw_frac = {1'b1, {(FracW - 1) {1'b0}}};
      end
    end

    // Choose the larger operand as the base of the sum
    always_comb begin
      out_sign = operand_bigger ? sign_in[Operand] : sign_in[Old];
      out_subtract = (sign_in[Old] != sign_in[Operand]);
      out_exp = old_exp_ge ? effective[Old] : effective[Operand];
      out_larger = operand_bigger ? sig[Operand] : sig[Old];
      out_smaller = aligned;
      if (out_subtract && magnitude_equal) begin
        out_sign = 1'b0;
      end
      if (raw) begin
        out_sign = raw_sign;
        out_subtract = 1'b0;
        out_exp = raw_exp;
        out_larger = {1'b0, raw_frac};
        out_smaller = '0;
      end
    end

    if (Upper) begin : g_pack
      assign stage_o.upper = '{
              raw: raw,
              sign: out_sign,
              subtract: out_subtract,
              exponent: out_exp,
              larger: out_larger,
              smaller: out_smaller
          };
    end else begin : g_pack
      assign stage_o.lower = '{
              raw: raw,
              sign: out_sign,
              subtract: out_subtract,
              exponent: out_exp,
              larger: out_larger,
              smaller: out_smaller
          };
    end
  end

`ifndef SYNTHESIS
  upper_raw_a :
  assert final (amo_is_fp(amo_i) || stage_o.upper.raw);
  upper_order_a :
  assert final (stage_o.upper.raw ||
                stage_o.upper.smaller[WideSigW+ExtraW-1:ExtraW] <= stage_o.upper.larger);
  lower_order_a :
  assert final (!packed_add || stage_o.lower.raw ||
                stage_o.lower.smaller[NarrowSigW+ExtraW-1:ExtraW] <= stage_o.lower.larger);
`endif

endmodule
