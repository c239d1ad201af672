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
    output logic [ Slots-1:0]            alloc_at_o,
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
    output logic [IndexW-1:0]            report_next_o,
    // Drain in order
    output logic                         drain_valid_o,
    output logic [IndexW-1:0]            drain_slot_o,
    output logic [IndexW-1:0]            drain_next_o,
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
  logic                         room;
  logic                         report;
  logic                         drain_valid;

  // Decode slot writes from a one-hot copy of the allocation pointer, so the binary pointer
  // drives little more than its port
  logic [ Slots-1:0]            alloc_onehot;
  logic [ Slots-1:0]            alloc_at;

  // Next state
  logic [ Slots-1:0]            busy_next;
  logic [ Slots-1:0]            retired_next;
  logic [ Slots-1:0]            reported_next;
  logic [ Slots-1:0][Words-1:0] waiting_next;
  logic [IndexW-1:0]            alloc_next;
  logic [IndexW-1:0]            drain_next;
  logic [IndexW-1:0]            report_next;
  logic [CountW-1:0]            count_next;

  function automatic logic [IndexW-1:0] advance(logic [IndexW-1:0] pointer);
    return (pointer == IndexW'(Slots - 1)) ? '0 : pointer + 1'b1;
  endfunction

  assign ready_o = room;
  assign alloc_slot_o = alloc_ptr;
  assign alloc_at_o = alloc_at;
  assign empty_o = (count == '0);
  assign busy_o = busy;
  assign waiting_o = waiting;
  assign report_o = report;
  assign report_slot_o = report_ptr;
  assign report_next_o = report_next;
  assign drain_valid_o = drain_valid;
  assign drain_slot_o = drain_ptr;
  assign drain_next_o = drain_next;

  // Allocate, fill and drain in order
  always_comb begin
    for (int slot = 0; slot < Slots; slot++) begin
      alloc_at[slot] = alloc_i && alloc_onehot[slot];
    end
  end

  always_comb begin
    busy_next     = busy;
    retired_next  = retired;
    reported_next = reported;
    alloc_next    = alloc_ptr;
    drain_next    = drain_ptr;
    report_next   = report_ptr;
    for (int slot = 0; slot < Slots; slot++) begin
      waiting_next[slot] = waiting[slot] & ~clear_i[slot];
    end
    if (pop_i) begin
      busy_next[drain_ptr] = 1'b0;
      drain_next           = advance(drain_ptr);
    end
    if (report) begin
      reported_next[report_ptr] = 1'b1;
      report_next               = advance(report_ptr);
    end
    for (int slot = 0; slot < Slots; slot++) begin
      if (alloc_at[slot]) begin
        busy_next[slot]     = 1'b1;
        retired_next[slot]  = 1'b0;
        reported_next[slot] = 1'b0;
        waiting_next[slot]  = alloc_wait_i;
      end
    end
    if (alloc_i) begin
      alloc_next = advance(alloc_ptr);
    end
    if (retire_i) begin
      retired_next[retire_slot_i] = 1'b1;
    end
    count_next = count + CountW'(alloc_i) - CountW'(pop_i);
  end

  // Register the room, the report of the oldest unreported slot once it is complete, and the
  // drain of the oldest slot, so every output comes from a flop. An allocation never waits on
  // this cycle's drain.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy         <= '0;
      retired      <= '0;
      reported     <= '0;
      waiting      <= '0;
      alloc_ptr    <= '0;
      alloc_onehot <= Slots'(1);
      drain_ptr    <= '0;
      report_ptr   <= '0;
      count        <= '0;
      room         <= 1'b1;
      report       <= 1'b0;
      drain_valid  <= 1'b0;
    end else begin
      busy         <= busy_next;
      retired      <= retired_next;
      reported     <= reported_next;
      waiting      <= waiting_next;
      alloc_ptr    <= alloc_next;
      if (alloc_i) begin
        alloc_onehot <= {alloc_onehot[Slots-2:0], alloc_onehot[Slots-1]};
      end
      drain_ptr    <= drain_next;
      report_ptr   <= report_next;
      count        <= count_next;
      room         <= (count_next != CountW'(Slots));
      report       <= busy_next[report_next] && !reported_next[report_next]
                      && retired_next[report_next] && waiting_next[report_next] == '0;
      drain_valid  <= busy_next[drain_next] && retired_next[drain_next]
                      && waiting_next[drain_next] == '0;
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
  assert property (@(posedge clk) disable iff (!rst_n) alloc_i |-> !busy[alloc_ptr]);
  onehot_matches_pointer_a :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_onehot == Slots'(1) << alloc_ptr);
  room_matches_count_a :
  assert property (@(posedge clk) disable iff (!rst_n) room == (count != CountW'(Slots)));
  report_matches_state_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   report == (busy[report_ptr] && !reported[report_ptr] && retired[report_ptr]
                              && waiting[report_ptr] == '0));
  drain_matches_state_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   drain_valid == (busy[drain_ptr] && retired[drain_ptr]
                                   && waiting[drain_ptr] == '0));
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
