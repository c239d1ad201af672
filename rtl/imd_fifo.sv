// Register FIFO

module imd_fifo #(
  parameter type         entry_t = logic,
  parameter int unsigned Depth   = 4,
  localparam int unsigned CountW = $clog2(Depth + 1)
) (
  input  logic              clk,
  input  logic              rst_n,
  input  logic              push_valid_i,
  output logic              push_ready_o,
  input  entry_t            push_data_i,
  output logic              pop_valid_o,
  input  logic              pop_ready_i,
  output entry_t            pop_data_o,
  output logic [CountW-1:0] count_o
);

  localparam int unsigned PtrW = (Depth > 1) ? $clog2(Depth) : 1;

  entry_t              storage[Depth];
  logic   [  PtrW-1:0] read_ptr;
  logic   [  PtrW-1:0] write_ptr;
  logic   [CountW-1:0] count;
  logic                push;
  logic                pop;

  assign push_ready_o = (count != CountW'(Depth));
  assign pop_valid_o = (count != '0);
  assign pop_data_o = storage[read_ptr];
  assign count_o = count;
  assign push = push_valid_i && push_ready_o;
  assign pop = pop_valid_o && pop_ready_i;

  // Advance pointers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_ptr  <= '0;
      write_ptr <= '0;
      count     <= '0;
    end else begin
      if (push) begin
        write_ptr <= (write_ptr == PtrW'(Depth - 1)) ? '0 : write_ptr + 1'b1;
      end
      if (pop) begin
        read_ptr <= (read_ptr == PtrW'(Depth - 1)) ? '0 : read_ptr + 1'b1;
      end
      count <= count + CountW'(push) - CountW'(pop);
    end
  end

  // Store entries; data needs no reset
  always_ff @(posedge clk) begin
    if (push) begin
      storage[write_ptr] <= push_data_i;
    end
  end

`ifndef SYNTHESIS
  count_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n) count <= CountW'(Depth));
  no_overflow_a :
  assert property (@(posedge clk) disable iff (!rst_n) push_valid_i && !push_ready_o |=> count == CountW'(Depth));
  push_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   pop_valid_o && !pop_ready_i |=> pop_valid_o && $stable(pop_data_o));
`endif

endmodule
