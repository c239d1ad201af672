// Transaction-barrier reset and offer properties

module imd_txbar_check (
    input logic clk,
    input logic rst_n,
    input logic load_i,
    input logic done_valid_i,
    input logic op_valid_o,
    input logic op_grant_i,
    input logic retire_o,
    input logic idle_o
);

  logic worked_q;

  // Note the first wait or write-back after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      worked_q <= 1'b0;
    end else if (load_i || done_valid_i) begin
      worked_q <= 1'b1;
    end
  end

`ifndef FORMAL
  idle_after_reset_a :
  assert property (@(posedge clk) disable iff (!rst_n) !worked_q |-> idle_o);
  retire_after_grant_a :
  assert property (@(posedge clk) disable iff (!rst_n) op_grant_i |=> retire_o && !op_valid_o);
`endif

endmodule
