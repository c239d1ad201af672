// Link credit counter

module imd_credit #(
  parameter int unsigned Credits = 8,
  localparam int unsigned CountW = $clog2(Credits + 1)
) (
  input  logic clk,
  input  logic rst_n,
  input  logic take_i,
  input  logic return_i,
  output logic available_o
);

  logic [CountW-1:0] count;

  assign available_o = (count != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count <= CountW'(Credits);
    end else if (take_i != return_i) begin
      count <= take_i ? count - 1'b1 : count + 1'b1;
    end
  end

`ifndef SYNTHESIS
  no_underflow_a :
  assert property (@(posedge clk) disable iff (!rst_n) take_i |-> available_o);
  no_overflow_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   return_i && !take_i |-> count < CountW'(Credits));
`endif

endmodule
