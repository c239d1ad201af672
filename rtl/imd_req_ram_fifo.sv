// RAM-backed FIFO with a two-entry head

module imd_req_ram_fifo #(
    parameter  type         entry_t = logic,
    parameter  int unsigned Depth   = 64,
    localparam int unsigned Width   = $bits(entry_t),
    localparam int unsigned PtrW    = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int unsigned CountW  = $clog2(Depth + 1)
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic         push_valid_i,
    output logic         push_ready_o,
    input  entry_t       push_data_i,
    output logic         pop_valid_o,
    input  logic         pop_ready_i,
    output entry_t       pop_data_o,
    output logic   [1:0] room_o,
    output logic         empty_o
);

  logic   [  PtrW-1:0] write_ptr;
  logic   [  PtrW-1:0] read_ptr;
  logic   [CountW-1:0] stored;
  logic                push;
  logic                pop;
  logic                read;
  logic                read_pending;
  logic   [ Width-1:0] read_data;
  entry_t [       1:0] head;
  logic   [       1:0] head_count;
  logic   [       1:0] kept;

  assign push = push_valid_i && push_ready_o;
  assign pop = pop_valid_o && pop_ready_i;
  assign push_ready_o = (stored != CountW'(Depth));
  assign pop_valid_o = (head_count != '0);
  assign pop_data_o = head[0];
  assign empty_o = (stored == '0) && (head_count == '0) && !read_pending;

  // Count free words up to two, from the registers alone
  assign room_o = (stored == CountW'(Depth)) ? 2'd0 : (stored == CountW'(Depth - 1)) ? 2'd1 : 2'd2;

  // Read ahead while the head has room for the word in flight
  assign kept = head_count - 2'(pop);
  assign read = (stored != '0) && ((kept + 2'(read_pending)) < 2'd2);

  imd_sram_1r1w #(
      .Depth(Depth),
      .Width(Width)
  ) u_storage (
      .clk(clk),
      .read_i(read),
      .read_addr_i(read_ptr),
      .rdata_o(read_data),
      .write_i(push),
      .write_addr_i(write_ptr),
      .wdata_i(push_data_i)
  );

  // Advance pointers and counts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr    <= '0;
      read_ptr     <= '0;
      stored       <= '0;
      read_pending <= 1'b0;
      head_count   <= '0;
    end else begin
      if (push) begin
        write_ptr <= (write_ptr == PtrW'(Depth - 1)) ? '0 : write_ptr + 1'b1;
      end
      if (read) begin
        read_ptr <= (read_ptr == PtrW'(Depth - 1)) ? '0 : read_ptr + 1'b1;
      end
      stored       <= stored + CountW'(push) - CountW'(read);
      read_pending <= read;
      head_count   <= kept + 2'(read_pending);
    end
  end

  // Shift the head and land the word read last cycle
  always_ff @(posedge clk) begin
    if (pop) begin
      head[0] <= head[1];
    end
    if (read_pending) begin
      head[kept[0]] <= entry_t'(read_data);
    end
  end

`ifndef SYNTHESIS
  head_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n) head_count <= 2'd2);
  stored_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n) stored <= CountW'(Depth));
  pop_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   pop_valid_o && !pop_ready_i |=> pop_valid_o && $stable(
      pop_data_o
  ));
`endif

endmodule
