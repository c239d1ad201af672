// Integer atomic function test

module tb_amo_int;
  import imd_pkg::*;

  localparam int unsigned RandomOps = 400000;
  localparam int unsigned EdgeCount = 14;

  amo_e amo;
  logic wide;
  logic [63:0] old_value;
  logic [63:0] operand;
  logic [63:0] swap;
  logic [63:0] result;
  logic write;

  int unsigned checks;
  int unsigned errors;
  int unsigned per_function[16];

  logic [63:0] edges[EdgeCount] = '{
      64'h0000_0000_0000_0000,
      64'h0000_0000_0000_0001,
      64'hFFFF_FFFF_FFFF_FFFF,
      64'h0000_0000_7FFF_FFFF,
      64'h0000_0000_8000_0000,
      64'h0000_0000_FFFF_FFFF,
      64'h0000_0001_0000_0000,
      64'h7FFF_FFFF_FFFF_FFFF,
      64'h8000_0000_0000_0000,
      64'h8000_0000_0000_0001,
      64'hFFFF_FFFF_0000_0000,
      64'hFFFF_FFFF_8000_0000,
      64'h1234_5678_9ABC_DEF0,
      64'hFEDC_BA98_7654_3210
  };

  imd_amo_int u_dut (
      .amo_i(amo),
      .wide_i(wide),
      .old_i(old_value),
      .operand_i(operand),
      .swap_i(swap),
      .result_o(result),
      .write_o(write)
  );

  // Compute the expected value with plain arithmetic at the operation width
  task automatic reference(output logic [63:0] want_result, output logic want_write);
    longint signed a64s, b64s;
    longint unsigned a64u, b64u, r64;
    int signed a32s, b32s;
    int unsigned a32u, b32u, r32;
    a64s = old_value;
    b64s = operand;
    a64u = old_value;
    b64u = operand;
    a32s = old_value[31:0];
    b32s = operand[31:0];
    a32u = old_value[31:0];
    b32u = operand[31:0];
    want_write = 1'b1;
    r64 = a64u;
    r32 = a32u;
    case (amo)
      AmoAdd: begin
        r64 = a64u + b64u;
        r32 = a32u + b32u;
      end
      AmoMinS: begin
        r64 = (a64s < b64s) ? a64u : b64u;
        r32 = (a32s < b32s) ? a32u : b32u;
      end
      AmoMaxS: begin
        r64 = (a64s > b64s) ? a64u : b64u;
        r32 = (a32s > b32s) ? a32u : b32u;
      end
      AmoMinU: begin
        r64 = (a64u < b64u) ? a64u : b64u;
        r32 = (a32u < b32u) ? a32u : b32u;
      end
      AmoMaxU: begin
        r64 = (a64u > b64u) ? a64u : b64u;
        r32 = (a32u > b32u) ? a32u : b32u;
      end
      AmoAnd: begin
        r64 = a64u & b64u;
        r32 = a32u & b32u;
      end
      AmoOr: begin
        r64 = a64u | b64u;
        r32 = a32u | b32u;
      end
      AmoXor: begin
        r64 = a64u ^ b64u;
        r32 = a32u ^ b32u;
      end
      AmoExch: begin
        r64 = b64u;
        r32 = b32u;
      end
      AmoCas: begin
        r64 = swap;
        r32 = swap[31:0];
        want_write = wide ? (a64u == b64u) : (a32u == b32u);
      end
      default: want_write = 1'b0;
    endcase
    want_result = wide ? r64 : {old_value[63:32], r32};
  endtask

  // Apply one operation and compare
  task automatic check_one();
    logic [63:0] want_result;
    logic        want_write;
    #1;
    reference(want_result, want_write);
    checks++;
    per_function[amo]++;
    if (result !== want_result || write !== want_write) begin
      errors++;
      if (errors <= 10) begin
        $display("MISMATCH %s wide %b old %h operand %h swap %h: got %h/%b want %h/%b", amo.name(),
                 wide, old_value, operand, swap, result, write, want_result, want_write);
      end
    end
  endtask

  initial begin
    int unsigned seed;
    checks = 0;
    errors = 0;
    foreach (per_function[i]) per_function[i] = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_amo_int: seed %0d", seed);

    // Directed edges, every function and width
    for (int function_code = 0; function_code < 16; function_code++) begin
      amo = amo_e'(function_code);
      for (int width = 0; width < 2; width++) begin
        wide = width[0];
        foreach (edges[i]) begin
          foreach (edges[j]) begin
            old_value = edges[i];
            operand = edges[j];
            swap = ~edges[j] ^ 64'h0F0F_0000_F0F0_0000;
            check_one();
          end
        end
      end
    end
    $display("tb_amo_int: %0d directed edge checks done", checks);

    // CAS with equal and unequal compares, including equal low words only
    amo = AmoCas;
    for (int trial = 0; trial < 20000; trial++) begin
      wide = 1'($urandom_range(1));
      old_value = {$urandom(), $urandom()};
      swap = {$urandom(), $urandom()};
      case ($urandom_range(
          3
      ))
        0: operand = old_value;
        1: operand = {~old_value[63:32], old_value[31:0]};
        2: operand = old_value ^ (64'h1 << $urandom_range(63));
        default: operand = {$urandom(), $urandom()};
      endcase
      check_one();
    end
    $display("tb_amo_int: CAS compares done, %0d checks", checks);

    // Random operations
    for (int trial = 0; trial < RandomOps; trial++) begin
      amo = amo_e'($urandom_range(15));
      wide = 1'($urandom_range(1));
      old_value = {$urandom(), $urandom()};
      operand = {$urandom(), $urandom()};
      swap = {$urandom(), $urandom()};
      case ($urandom_range(
          7
      ))
        0: operand = old_value;
        1: operand[63:32] = old_value[63:32];
        2: operand = old_value + 64'($urandom_range(3)) - 64'd1;
        3: old_value = edges[$urandom_range(EdgeCount-1)];
        4: operand = edges[$urandom_range(EdgeCount-1)];
        default: ;
      endcase
      check_one();
    end
    $display("tb_amo_int: %0d random operations done", RandomOps);

    for (int function_code = 0; function_code < 16; function_code++) begin
      $display("tb_amo_int: function %2d checked %0d times", function_code,
               per_function[function_code]);
    end
    $display("tb_amo_int: %0d checks, %0d mismatches", checks, errors);
    if (errors != 0) begin
      $display("FAIL tb_amo_int");
      $fatal(1, "tb_amo_int: %0d mismatches", errors);
    end
    $display("PASS tb_amo_int");
    $finish;
  end

endmodule
