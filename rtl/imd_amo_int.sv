// Integer atomic functions

module imd_amo_int
  import imd_pkg::*;
(
    input  amo_e        amo_i,
    input  logic        wide_i,
    input  logic [63:0] old_i,
    input  logic [63:0] operand_i,
    input  logic [63:0] swap_i,
    output logic [63:0] result_o,
    output logic        write_o
);

  localparam int unsigned WordW = 64;
  localparam int unsigned HalfW = 32;

  logic             signed_compare;
  logic [WordW-1:0] old_value;
  logic [WordW-1:0] operand_value;
  logic [  HalfW:0] old_upper;
  logic [  HalfW:0] operand_upper;
  logic             upper_less;
  logic             upper_equal;
  logic             lower_less;
  logic             old_less;
  logic             equal;
  logic [  HalfW:0] lower_sum;
  logic [HalfW-1:0] upper_sum;
  logic [HalfW-1:0] upper_carried;
  logic             unused_carry_in;
  logic [WordW-1:0] sum;
  logic [WordW-1:0] computed;

  assign signed_compare = (amo_i == AmoMinS) || (amo_i == AmoMaxS);

  // Extend 32-bit operands to 64 bits by sign or zero
  always_comb begin
    old_value = old_i;
    operand_value = operand_i;
    if (!wide_i) begin
      old_value[WordW-1:HalfW] = {HalfW{signed_compare && old_i[HalfW-1]}};
      operand_value[WordW-1:HalfW] = {HalfW{signed_compare && operand_i[HalfW-1]}};
    end
  end

  // Compare halves in parallel, the upper one signed on 33 bits
  assign old_upper = {signed_compare && old_value[WordW-1], old_value[WordW-1:HalfW]};
  assign operand_upper = {signed_compare && operand_value[WordW-1], operand_value[WordW-1:HalfW]};
  assign upper_less = $signed(old_upper) < $signed(operand_upper);
  assign upper_equal = (old_upper == operand_upper);
  assign lower_less = old_value[HalfW-1:0] < operand_value[HalfW-1:0];
  assign old_less = upper_less || (upper_equal && lower_less);
  assign equal = (old_i[HalfW-1:0] == operand_i[HalfW-1:0]) &&
      (!wide_i || old_i[WordW-1:HalfW] == operand_i[WordW-1:HalfW]);

  // Add in halves with a carry-select upper half to keep the carry chain at 32 bits
  assign lower_sum = {1'b0, old_i[HalfW-1:0]} + {1'b0, operand_i[HalfW-1:0]};
  assign upper_sum = old_i[WordW-1:HalfW] + operand_i[WordW-1:HalfW];
  assign {upper_carried, unused_carry_in} = {old_i[WordW-1:HalfW], 1'b1} +
      {operand_i[WordW-1:HalfW], 1'b1};
  assign sum = {lower_sum[HalfW] ? upper_carried : upper_sum, lower_sum[HalfW-1:0]};

  // Select the function
  always_comb begin
    computed = old_i;
    write_o  = 1'b1;
    unique case (amo_i)
      AmoAdd: computed = sum;
      AmoMinS, AmoMinU: computed = old_less ? old_i : operand_i;
      AmoMaxS, AmoMaxU: computed = old_less ? operand_i : old_i;
      AmoAnd: computed = old_i & operand_i;
      AmoOr: computed = old_i | operand_i;
      AmoXor: computed = old_i ^ operand_i;
      AmoExch: computed = operand_i;
      AmoCas: begin
        computed = swap_i;
        write_o  = equal;
      end
      default: write_o = 1'b0;
    endcase
  end

  // Keep the upper word of a 32-bit operation
  assign result_o = wide_i ? computed : {old_i[WordW-1:HalfW], computed[HalfW-1:0]};

`ifndef SYNTHESIS
  fp_no_write_a :
  assert final (!amo_is_fp(amo_i) || (!write_o && result_o == old_i));
  narrow_upper_a :
  assert final (wide_i || result_o[WordW-1:HalfW] == old_i[WordW-1:HalfW]);
  refuse_only_cas_a :
  assert final (write_o || amo_i == AmoCas || amo_i > AmoExch);
`endif

endmodule
