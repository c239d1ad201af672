// In-order response slot ring

module imd_slot_ring #(
    parameter int unsigned Slots = 4,
    parameter int unsigned Words = 8,
    localparam int unsigned IndexW = $clog2(Slots)
) (
    input  logic                         clk,
    input  logic                         rst_n,
    // Allocation in order
    output logic                         ready_o,
    output logic [IndexW-1:0]            alloc_slot_o,
    input  logic                         alloc_i,
    input  logic [ Words-1:0]            alloc_wait_i,
    // Retirement of the slot's request
    input  logic                         retire_i,
    input  logic [IndexW-1:0]            retire_slot_i,
    // Words that completed this cycle
    input  logic [ Slots-1:0][Words-1:0] clear_i,
    output logic [ Slots-1:0]            busy_o,
    output logic [ Slots-1:0][Words-1:0] waiting_o,
    // Completion of every slot once, in allocation order
    output logic                         report_o,
    output logic [IndexW-1:0]            report_slot_o,
    // Drain in order
    output logic                         drain_valid_o,
    output logic [IndexW-1:0]            drain_slot_o,
    input  logic                         pop_i,
    output logic                         empty_o
);

  localparam int unsigned CountW = $clog2(Slots + 1);

  logic [ Slots-1:0]            busy;
  logic [ Slots-1:0]            retired;
  logic [ Slots-1:0]            reported;
  logic [ Slots-1:0][Words-1:0] waiting;
  logic [IndexW-1:0]            alloc_ptr;
  logic [IndexW-1:0]            drain_ptr;
  logic [IndexW-1:0]            report_ptr;
  logic [CountW-1:0]            count;

  function automatic logic [IndexW-1:0] advance(logic [IndexW-1:0] pointer);
    return (pointer == IndexW'(Slots - 1)) ? '0 : pointer + 1'b1;
  endfunction

  // A slot drained this cycle can be allocated again at once
  assign ready_o = (count != CountW'(Slots)) || pop_i;
  assign alloc_slot_o = alloc_ptr;
  assign empty_o = (count == '0);
  assign busy_o = busy;
  assign waiting_o = waiting;

  // Report the oldest unreported slot as soon as it is complete
  assign report_o = busy[report_ptr] && !reported[report_ptr] && retired[report_ptr]
                    && waiting[report_ptr] == '0;
  assign report_slot_o = report_ptr;

  assign drain_valid_o = busy[drain_ptr] && retired[drain_ptr] && waiting[drain_ptr] == '0;
  assign drain_slot_o = drain_ptr;

  // Allocate, fill and drain in order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy       <= '0;
      retired    <= '0;
      reported   <= '0;
      waiting    <= '0;
      alloc_ptr  <= '0;
      drain_ptr  <= '0;
      report_ptr <= '0;
      count      <= '0;
    end else begin
      for (int slot = 0; slot < Slots; slot++) begin
        waiting[slot] <= waiting[slot] & ~clear_i[slot];
      end
      if (pop_i) begin
        busy[drain_ptr] <= 1'b0;
        drain_ptr       <= advance(drain_ptr);
      end
      if (report_o) begin
        reported[report_ptr] <= 1'b1;
        report_ptr           <= advance(report_ptr);
      end
      if (alloc_i) begin
        busy[alloc_ptr]     <= 1'b1;
        retired[alloc_ptr]  <= 1'b0;
        reported[alloc_ptr] <= 1'b0;
        waiting[alloc_ptr]  <= alloc_wait_i;
        alloc_ptr           <= advance(alloc_ptr);
      end
      if (retire_i) begin
        retired[retire_slot_i] <= 1'b1;
      end
      count <= count + CountW'(alloc_i) - CountW'(pop_i);
    end
  end

`ifndef SYNTHESIS
  // Every cleared word must be pending in a busy slot
  function automatic bit clears_pending(logic [Slots-1:0][Words-1:0] clear);
    for (int slot = 0; slot < Slots; slot++) begin
      if (clear[slot] != '0 && (!busy[slot] || (waiting[slot] & clear[slot]) != clear[slot])) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  no_alloc_when_full_a :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_i |-> ready_o);
  alloc_free_slot_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   alloc_i |-> !busy[alloc_ptr] || (pop_i && drain_ptr == alloc_ptr));
  pop_only_complete_a :
  assert property (@(posedge clk) disable iff (!rst_n) pop_i |-> drain_valid_o);
  drain_after_report_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   pop_i |-> reported[drain_ptr] || (report_o && report_ptr == drain_ptr));
  retire_busy_slot_a :
  assert property (@(posedge clk) disable iff (!rst_n) retire_i |-> busy[retire_slot_i]);
  clear_pending_a :
  assert property (@(posedge clk) disable iff (!rst_n) clears_pending(clear_i));
`endif

endmodule
