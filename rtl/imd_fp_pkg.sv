// Floating-point atomic package

package imd_fp_pkg;

  // Lane widths
  localparam int unsigned ExpW = 8;
  localparam int unsigned WideSigW = 24;
  localparam int unsigned NarrowSigW = 11;
  localparam int unsigned ExtraW = 3;
  localparam int unsigned WideShiftW = 5;
  localparam int unsigned NarrowShiftW = 4;

  // Operand formats
  typedef enum logic [1:0] {
    FormatFp32 = 2'd0,
    FormatFp16 = 2'd1,
    FormatBf16 = 2'd2
  } fp_format_e;

  // Unpacked operands, index 0 the old value and 1 the operand. The upper
  // lane holds a binary32 word or the upper half of a packed pair and the
  // lower lane the lower half. Significands carry the hidden bit and are left
  // aligned in the lane. The effective exponent of a subnormal is 1.
  typedef struct packed {
    logic                     add;
    logic                     select;
    logic                     minimum;
    logic [1:0]               sign;
    logic [1:0][ExpW-1:0]     exponent;
    logic [1:0][WideSigW-1:0] significand;
    logic [1:0]               is_nan;
    logic [1:0]               is_inf;
    logic [1:0][ExpW-1:0]     effective;
  } fp_align_wide_t;

  typedef struct packed {
    logic                       add;
    logic                       select;
    logic                       minimum;
    logic [1:0]                 sign;
    logic [1:0][ExpW-1:0]       exponent;
    logic [1:0][NarrowSigW-1:0] significand;
    logic [1:0]                 is_nan;
    logic [1:0]                 is_inf;
    logic [1:0][ExpW-1:0]       effective;
  } fp_align_narrow_t;

  typedef struct packed {
    fp_format_e       format;
    fp_align_wide_t   upper;
    fp_align_narrow_t lower;
  } fp_align_t;

  // Unrounded sums with their normalizing shift
  typedef struct packed {
    logic                     raw;
    logic                     sign;
    logic [ExpW-1:0]          exponent;
    logic [WideSigW+ExtraW:0] total;
    logic [WideShiftW-1:0]    shift;
  } fp_sum_wide_t;

  typedef struct packed {
    logic                       raw;
    logic                       sign;
    logic [ExpW-1:0]            exponent;
    logic [NarrowSigW+ExtraW:0] total;
    logic [NarrowShiftW-1:0]    shift;
  } fp_sum_narrow_t;

  typedef struct packed {
    fp_format_e     format;
    fp_sum_wide_t   upper;
    fp_sum_narrow_t lower;
  } fp_sum_t;

  // Count leading zeros with a tree of two-way merges, returning 32 for zero
  function automatic logic [5:0] leading_zeros(logic [31:0] value);
    logic [15:0]      zero2;
    logic [15:0]      count2;
    logic [ 7:0]      zero4;
    logic [ 7:0][1:0] count4;
    logic [ 3:0]      zero8;
    logic [ 3:0][2:0] count8;
    logic [ 1:0]      zero16;
    logic [ 1:0][3:0] count16;
    logic             zero32;
    logic [ 4:0]      count32;

    for (int i = 0; i < 16; i++) begin
      zero2[i]  = !value[2*i+1] && !value[2*i];
      count2[i] = !value[2*i+1];
    end
    for (int i = 0; i < 8; i++) begin
      zero4[i]  = zero2[2*i+1] && zero2[2*i];
      count4[i] = zero2[2*i+1] ? {1'b1, count2[2*i]} : {1'b0, count2[2*i+1]};
    end
    for (int i = 0; i < 4; i++) begin
      zero8[i]  = zero4[2*i+1] && zero4[2*i];
      count8[i] = zero4[2*i+1] ? {1'b1, count4[2*i]} : {1'b0, count4[2*i+1]};
    end
    for (int i = 0; i < 2; i++) begin
      zero16[i]  = zero8[2*i+1] && zero8[2*i];
      count16[i] = zero8[2*i+1] ? {1'b1, count8[2*i]} : {1'b0, count8[2*i+1]};
    end
    zero32  = zero16[1] && zero16[0];
    count32 = zero16[1] ? {1'b1, count16[0]} : {1'b0, count16[1]};
    return zero32 ? 6'd32 : {1'b0, count32};
  endfunction

endpackage
