// Floating-point add and leading-zero count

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
    localparam int unsigned ShiftW = Upper ? WideShiftW : NarrowShiftW;
    localparam int unsigned SumW = SigW + ExtraW + 1;
    localparam int unsigned CountW = SumW - 1;

    logic                   raw;
    logic                   sign;
    logic                   subtract;
    logic [       ExpW-1:0] exponent;
    logic [       SigW-1:0] larger;
    logic [SigW+ExtraW-1:0] smaller;
    logic [       SumW-1:0] total;
    logic [     CountW-1:0] limit;
    logic [            5:0] zeros;

    if (Upper) begin : g_unpack
      assign raw = stage_i.upper.raw;
      assign sign = stage_i.upper.sign;
      assign subtract = stage_i.upper.subtract;
      assign exponent = stage_i.upper.exponent;
      assign larger = stage_i.upper.larger;
      assign smaller = stage_i.upper.smaller;
    end else begin : g_unpack
      assign raw = stage_i.lower.raw;
      assign sign = stage_i.lower.sign;
      assign subtract = stage_i.lower.subtract;
      assign exponent = stage_i.lower.exponent;
      assign larger = stage_i.lower.larger;
      assign smaller = stage_i.lower.smaller;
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
