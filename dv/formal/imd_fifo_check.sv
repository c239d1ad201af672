// FIFO properties

module imd_fifo_check #(
    parameter  type         entry_t = logic,
    parameter  int unsigned Depth   = 4,
    localparam int unsigned CountW  = $clog2(Depth + 1)
) (
    input logic                clk,
    input logic                rst_n,
    input logic                pick_i,
    input logic                push_valid_i,
    input logic                push_ready_o,
    input entry_t              push_data_i,
    input logic                pop_valid_o,
    input logic                pop_ready_i,
    input entry_t              pop_data_o,
    input logic   [CountW-1:0] count_o
);

  logic                push;
  logic                pop;
  logic   [CountW-1:0] stored_q;
  logic                tracking_q;
  logic   [CountW-1:0] ahead_q;
  entry_t              tracked_q;
  logic                take;
  logic                leaves;

  assign push = push_valid_i && push_ready_o;
  assign pop = pop_valid_o && pop_ready_i;

  // Mark one pushed entry and count the entries in front of it
  assign take = pick_i && push && !tracking_q;
  assign leaves = tracking_q && pop && ahead_q == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stored_q   <= '0;
      tracking_q <= 1'b0;
      ahead_q    <= '0;
    end else begin
      stored_q <= stored_q + CountW'(push) - CountW'(pop);
      if (take) begin
        tracking_q <= 1'b1;
        ahead_q    <= stored_q - CountW'(pop);
      end else if (leaves) begin
        tracking_q <= 1'b0;
      end else if (tracking_q && pop) begin
        ahead_q <= ahead_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      tracked_q <= push_data_i;
    end
  end

  // Check the results at the ports
  logic flags_match;
  logic tracked_inside;
  logic tracked_order;

  assign flags_match = count_o == stored_q && pop_valid_o == (stored_q != '0) &&
      push_ready_o == (stored_q != CountW'(Depth));
  assign tracked_inside = !tracking_q || ahead_q < stored_q;
  assign tracked_order = !leaves || pop_data_o == tracked_q;

`ifdef FORMAL
  fifo_flags_f :
  assert property (@(posedge clk) !rst_n || flags_match);
  fifo_inside_f :
  assert property (@(posedge clk) !rst_n || tracked_inside);
  fifo_order_f :
  assert property (@(posedge clk) !rst_n || tracked_order);
`else
  fifo_flags_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   count_o == stored_q && pop_valid_o == (stored_q != '0));
  fifo_full_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   push_valid_i && stored_q == CountW'(Depth) |-> !push_ready_o);
  fifo_inside_a :
  assert property (@(posedge clk) disable iff (!rst_n) tracking_q |-> ahead_q < stored_q);
  fifo_order_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   tracking_q && pop && ahead_q == '0 |-> pop_data_o == tracked_q);
`endif

endmodule
