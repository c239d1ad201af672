// Round-robin arbiter

module imd_rr_arb #(
    parameter int unsigned Requesters = 2
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic [Requesters-1:0] request_i,
    // Move the priority past the current grant
    input  logic                  advance_i,
    output logic [Requesters-1:0] grant_o
);

  logic [Requesters-1:0] last_q;
  logic [Requesters-1:0] after_last;
  logic [Requesters-1:0] upper;

  // Search upward from the requester after the last one granted, then wrap
  assign after_last = ~(last_q | (last_q - 1'b1));
  assign upper = request_i & after_last;
  assign grant_o = (upper != '0) ? (upper & (~upper + 1'b1)) : (request_i & (~request_i + 1'b1));

  // Start with requester 0 first after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_q <= Requesters'(1) << (Requesters - 1);
    end else if (advance_i) begin
      last_q <= grant_o;
    end
  end

`ifndef SYNTHESIS
  last_onehot_a :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot(last_q));
  grant_onehot_a :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant_o));
  grant_requested_a :
  assert property (@(posedge clk) disable iff (!rst_n) (grant_o & ~request_i) == '0);
  grant_when_requested_a :
  assert property (@(posedge clk) disable iff (!rst_n) (request_i != '0) |-> (grant_o != '0));
  advance_on_grant_a :
  assert property (@(posedge clk) disable iff (!rst_n) advance_i |-> (grant_o != '0));
`endif

endmodule
