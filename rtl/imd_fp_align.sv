// Floating-point unpack and classify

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

    fp_format_e                          lane_format;
    logic                                lane_add;
    logic                                lane_select;
    logic       [Sources-1:0]            sign_in;
    logic       [Sources-1:0][ ExpW-1:0] exp_in;
    logic       [Sources-1:0][FracW-1:0] frac_in;
    logic       [   ExpW-1:0]            exp_max;
    logic       [Sources-1:0]            hidden;
    logic       [Sources-1:0][ ExpW-1:0] effective;
    logic       [Sources-1:0][ SigW-1:0] sig;
    logic       [Sources-1:0]            is_nan;
    logic       [Sources-1:0]            is_inf;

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

    if (Upper) begin : g_pack
      assign stage_o.upper = '{
              add: lane_add,
              select: lane_select,
              minimum: minimum,
              sign: sign_in,
              exponent: exp_in,
              significand: sig,
              is_nan: is_nan,
              is_inf: is_inf,
              effective: effective
          };
    end else begin : g_pack
      assign stage_o.lower = '{
              add: lane_add,
              select: lane_select,
              minimum: minimum,
              sign: sign_in,
              exponent: exp_in,
              significand: sig,
              is_nan: is_nan,
              is_inf: is_inf,
              effective: effective
          };
    end
  end

`ifndef SYNTHESIS
  function_lanes_a :
  assert final (amo_is_fp(
      amo_i
  ) || !(stage_o.upper.add || stage_o.upper.select || stage_o.lower.add || stage_o.lower.select));
`endif

endmodule
