// FIFO proof harness

module imd_fifo_formal (
    input logic       clk,
    input logic       rst_n,
    input logic [1:0] pick_i,
    input logic [1:0] push_valid_i,
    input logic [1:0] pop_ready_i,
    input logic [3:0] push_data_i
);

  typedef logic [3:0] entry_t;

  logic started = 1'b0;

  // Start every trace in reset
  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // Prove a power-of-two depth and one whose pointers wrap early
  for (genvar index = 0; index < 2; index++) begin : g_fifo
    localparam int unsigned Depth = 3 + index;
    localparam int unsigned CountW = $clog2(Depth + 1);

    logic                push_ready;
    logic                pop_valid;
    entry_t              pop_data;
    logic   [CountW-1:0] count;

    imd_fifo #(
        .entry_t(entry_t),
        .Depth  (Depth)
    ) u_dut (
        .clk         (clk),
        .rst_n       (rst_n),
        .push_valid_i(push_valid_i[index]),
        .push_ready_o(push_ready),
        .push_data_i (push_data_i),
        .pop_valid_o (pop_valid),
        .pop_ready_i (pop_ready_i[index]),
        .pop_data_o  (pop_data),
        .count_o     (count)
    );

    imd_fifo_check #(
        .entry_t(entry_t),
        .Depth  (Depth)
    ) u_check (
        .clk         (clk),
        .rst_n       (rst_n),
        .pick_i      (pick_i[index]),
        .push_valid_i(push_valid_i[index]),
        .push_ready_o(push_ready),
        .push_data_i (push_data_i),
        .pop_valid_o (pop_valid),
        .pop_ready_i (pop_ready_i[index]),
        .pop_data_o  (pop_data),
        .count_o     (count)
    );
  end

endmodule
