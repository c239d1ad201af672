// Two-grant age arbiter

module imd_age_arb #(
    parameter int unsigned Requesters = 4,
    localparam int unsigned IndexW = (Requesters > 1) ? $clog2(Requesters) : 1
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic [Requesters-1:0]                 request_i,
    // Row x marks the requesters older than x, and those of the same age
    input  logic [Requesters-1:0][Requesters-1:0] older_i,
    input  logic [Requesters-1:0][Requesters-1:0] same_age_i,
    output logic [Requesters-1:0]                 first_o,
    output logic [Requesters-1:0]                 second_o
);

  logic [    IndexW-1:0]                 pointer_q;
  logic [Requesters-1:0]                 upper;
  logic [Requesters-1:0]                 below;
  logic [Requesters-1:0][Requesters-1:0] ahead;
  logic [Requesters-1:0][Requesters-1:0] beaten_by;
  logic [Requesters-1:0]                 beaten_twice;
  logic [    IndexW-1:0]                 first_index;

  // Split requesters at the rotating pointer
  always_comb begin
    for (int unsigned index = 0; index < Requesters; index++) begin
      upper[index] = (index >= int'(pointer_q));
    end
  end

  // Order the offers by age, then by rotated index
  always_comb begin
    for (int unsigned loser = 0; loser < Requesters; loser++) begin
      below = (Requesters'(1) << loser) - 1'b1;
      ahead[loser] = upper[loser] ? (upper & below) : (upper | below);
      beaten_by[loser] = request_i & (older_i[loser] | (same_age_i[loser] & ahead[loser]));
    end
  end

  // Grant the oldest offer and the one beaten only by it
  // Age and rotated index order the offers totally, so the second grant is the offer exactly one
  // other offer beats. Testing that directly keeps the first grant off the second's path.
  always_comb begin
    for (int unsigned loser = 0; loser < Requesters; loser++) begin
      beaten_twice[loser] = '0;
      for (int unsigned winner = 1; winner < Requesters; winner++) begin
        beaten_twice[loser] |= beaten_by[loser][winner] &&
            ((beaten_by[loser] & ((Requesters'(1) << winner) - 1'b1)) != '0);
      end
      first_o[loser]  = request_i[loser] && (beaten_by[loser] == '0);
      second_o[loser] = request_i[loser] && (beaten_by[loser] != '0) && !beaten_twice[loser];
    end
  end

  // Move the pointer past the first winner
  always_comb begin
    first_index = '0;
    for (int unsigned index = 0; index < Requesters; index++) begin
      first_index |= IndexW'(index) & {IndexW{first_o[index]}};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pointer_q <= '0;
    end else if (|first_o) begin
      pointer_q <= (first_index == IndexW'(Requesters - 1)) ? '0 : first_index + 1'b1;
    end
  end

`ifndef SYNTHESIS
  first_onehot_a :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(first_o));
  second_onehot_a :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(second_o));
  grants_disjoint_a :
  assert property (@(posedge clk) disable iff (!rst_n) (first_o & second_o) == '0);
  grant_requested_a :
  assert property (@(posedge clk) disable iff (!rst_n) ((first_o | second_o) & ~request_i) == '0);
  first_when_requested_a :
  assert property (@(posedge clk) disable iff (!rst_n) |request_i |-> |first_o);
  second_when_two_a :
  assert property (@(posedge clk) disable iff (!rst_n) !$onehot0(request_i) |-> |second_o);
  pointer_range_a :
  assert property (@(posedge clk) disable iff (!rst_n) int'(pointer_q) < Requesters);
`endif

endmodule
