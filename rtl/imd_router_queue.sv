// Router output queue with two write ports

module imd_router_queue #(
    parameter  type         entry_t = logic,
    parameter  int unsigned Depth   = 4,
    localparam int unsigned CountW  = $clog2(Depth + 1)
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic   [       1:0] push_i,
    input  entry_t [       1:0] push_data_i,
    input  logic                pop_i,
    output logic                head_valid_o,
    output entry_t              head_o,
    output logic   [CountW-1:0] count_o
);

  localparam int unsigned PtrW = (Depth > 1) ? $clog2(Depth) : 1;

  entry_t              storage    [Depth];
  logic   [  PtrW-1:0] read_ptr;
  logic   [  PtrW-1:0] write_ptr;
  logic   [  PtrW-1:0] second_ptr;
  logic   [  PtrW-1:0] late_ptr;
  logic   [CountW-1:0] count;
  logic   [       1:0] pushes;

  assign head_valid_o = (count != '0);
  assign head_o = storage[read_ptr];
  assign count_o = count;
  assign pushes = {1'b0, push_i[0]} + {1'b0, push_i[1]};
  assign second_ptr = (write_ptr == PtrW'(Depth - 1)) ? '0 : write_ptr + 1'b1;
  assign late_ptr = push_i[0] ? second_ptr : write_ptr;

  // Advance pointers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_ptr  <= '0;
      write_ptr <= '0;
      count     <= '0;
    end else begin
      if (pushes == 2'd1) begin
        write_ptr <= second_ptr;
      end else if (pushes == 2'd2) begin
        write_ptr <= (second_ptr == PtrW'(Depth - 1)) ? '0 : second_ptr + 1'b1;
      end
      if (pop_i) begin
        read_ptr <= (read_ptr == PtrW'(Depth - 1)) ? '0 : read_ptr + 1'b1;
      end
      count <= count + CountW'(pushes) - CountW'(pop_i);
    end
  end

  // Store entries in port order; data needs no reset
  always_ff @(posedge clk) begin
    if (push_i[0]) begin
      storage[write_ptr] <= push_data_i[0];
    end
    if (push_i[1]) begin
      storage[late_ptr] <= push_data_i[1];
    end
  end

`ifndef SYNTHESIS
  no_overflow_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   int'(count) + int'(pushes) - int'(pop_i) <= int'(Depth));
  no_underflow_a :
  assert property (@(posedge clk) disable iff (!rst_n) pop_i |-> head_valid_o);
`endif

endmodule
