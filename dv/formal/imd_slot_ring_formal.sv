// Slot ring proof harness

module imd_slot_ring_formal #(
    parameter  int unsigned Words  = 2,
    localparam int unsigned IndexW = 2
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic [1:0]                        pick_i,
    input logic [1:0]                        alloc_i,
    input logic [1:0][ Words-1:0]            alloc_wait_i,
    input logic [1:0]                        retire_i,
    input logic [1:0][IndexW-1:0]            retire_slot_i,
    input logic [1:0][       3:0][Words-1:0] clear_i,
    input logic [1:0]                        pop_i
);

  logic started = 1'b0;

  // Start every trace in reset
  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // Prove a power-of-two ring and one whose pointers wrap early
  for (genvar index = 0; index < 2; index++) begin : g_ring
    localparam int unsigned Slots = 3 + index;

    logic                         ready;
    logic [IndexW-1:0]            alloc_slot;
    logic [ Slots-1:0]            alloc_at;
    logic [ Slots-1:0]            busy;
    logic [ Slots-1:0][Words-1:0] waiting;
    logic                         report;
    logic [IndexW-1:0]            report_slot;
    logic [IndexW-1:0]            report_next;
    logic                         drain_valid;
    logic [IndexW-1:0]            drain_slot;
    logic [IndexW-1:0]            drain_next;
    logic                         empty;

    imd_slot_ring #(
        .Slots(Slots),
        .Words(Words)
    ) u_dut (
        .clk          (clk),
        .rst_n        (rst_n),
        .ready_o      (ready),
        .alloc_slot_o (alloc_slot),
        .alloc_at_o   (alloc_at),
        .alloc_i      (alloc_i[index]),
        .alloc_wait_i (alloc_wait_i[index]),
        .retire_i     (retire_i[index]),
        .retire_slot_i(retire_slot_i[index]),
        .clear_i      (clear_i[index][Slots-1:0]),
        .busy_o       (busy),
        .waiting_o    (waiting),
        .report_o     (report),
        .report_slot_o(report_slot),
        .report_next_o(report_next),
        .drain_valid_o(drain_valid),
        .drain_slot_o (drain_slot),
        .drain_next_o (drain_next),
        .pop_i        (pop_i[index]),
        .empty_o      (empty)
    );

    imd_slot_ring_check #(
        .Slots(Slots),
        .Words(Words)
    ) u_check (
        .clk          (clk),
        .rst_n        (rst_n),
        .pick_i       (pick_i[index]),
        .ready_o      (ready),
        .alloc_slot_o (alloc_slot),
        .alloc_i      (alloc_i[index]),
        .alloc_wait_i (alloc_wait_i[index]),
        .retire_i     (retire_i[index]),
        .retire_slot_i(retire_slot_i[index]),
        .clear_i      (clear_i[index][Slots-1:0]),
        .busy_o       (busy),
        .waiting_o    (waiting),
        .report_o     (report),
        .report_slot_o(report_slot),
        .drain_valid_o(drain_valid),
        .drain_slot_o (drain_slot),
        .pop_i        (pop_i[index]),
        .empty_o      (empty)
    );
  end

endmodule
