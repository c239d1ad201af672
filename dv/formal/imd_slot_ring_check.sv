// Slot ring properties

module imd_slot_ring_check #(
    parameter  int unsigned Slots  = 4,
    parameter  int unsigned Words  = 8,
    localparam int unsigned IndexW = $clog2(Slots)
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         pick_i,
    input logic                         ready_o,
    input logic [IndexW-1:0]            alloc_slot_o,
    input logic                         alloc_i,
    input logic [ Words-1:0]            alloc_wait_i,
    input logic                         retire_i,
    input logic [IndexW-1:0]            retire_slot_i,
    input logic [ Slots-1:0][Words-1:0] clear_i,
    input logic [ Slots-1:0]            busy_o,
    input logic [ Slots-1:0][Words-1:0] waiting_o,
    input logic                         report_o,
    input logic [IndexW-1:0]            report_slot_o,
    input logic                         drain_valid_o,
    input logic [IndexW-1:0]            drain_slot_o,
    input logic                         pop_i,
    input logic                         empty_o
);

  localparam int unsigned CountW = $clog2(Slots + 1);

  // Count slots held and slots not yet reported
  logic [CountW-1:0] stored_q;
  logic [CountW-1:0] unreported_q;

  // Follow one allocation to its drain
  logic              tracking_q;
  logic              retired_q;
  logic              reported_q;
  logic [IndexW-1:0] slot_q;
  logic [ Words-1:0] waiting_q;
  logic [CountW-1:0] report_ahead_q;
  logic [CountW-1:0] drain_ahead_q;

  logic              take;
  logic              complete;
  logic              tracked_report;
  logic              tracked_pop;

  assign take = pick_i && alloc_i && !tracking_q;
  assign complete = tracking_q && retired_q && waiting_q == '0;
  assign tracked_report = tracking_q && !reported_q && report_o && report_ahead_q == '0;
  assign tracked_pop = tracking_q && pop_i && drain_ahead_q == '0;

  // Count slots in the ring
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stored_q     <= '0;
      unreported_q <= '0;
    end else begin
      stored_q     <= stored_q + CountW'(alloc_i) - CountW'(pop_i);
      unreported_q <= unreported_q + CountW'(alloc_i) - CountW'(report_o);
    end
  end

  // Follow the tracked slot
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracking_q     <= 1'b0;
      retired_q      <= 1'b0;
      reported_q     <= 1'b0;
      slot_q         <= '0;
      waiting_q      <= '0;
      report_ahead_q <= '0;
      drain_ahead_q  <= '0;
    end else if (take) begin
      tracking_q     <= 1'b1;
      retired_q      <= 1'b0;
      reported_q     <= 1'b0;
      slot_q         <= alloc_slot_o;
      waiting_q      <= alloc_wait_i;
      report_ahead_q <= unreported_q - CountW'(report_o);
      drain_ahead_q  <= stored_q - CountW'(pop_i);
    end else if (tracking_q) begin
      if (tracked_pop) begin
        tracking_q <= 1'b0;
      end
      if (retire_i && retire_slot_i == slot_q) begin
        retired_q <= 1'b1;
      end
      if (tracked_report) begin
        reported_q <= 1'b1;
      end
      waiting_q <= waiting_q & ~clear_i[slot_q];
      if (report_o && report_ahead_q != '0) begin
        report_ahead_q <= report_ahead_q - 1'b1;
      end
      if (pop_i && drain_ahead_q != '0) begin
        drain_ahead_q <= drain_ahead_q - 1'b1;
      end
    end
  end

  // Allocate with room, retire a busy slot once, clear only pending words and drain only a
  // complete slot
  logic [Slots-1:0] retired_user_q;
  logic             user_legal;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retired_user_q <= '0;
    end else begin
      if (retire_i) begin
        retired_user_q[retire_slot_i] <= 1'b1;
      end
      if (alloc_i) begin
        retired_user_q[alloc_slot_o] <= 1'b0;
      end
    end
  end

  always_comb begin
    user_legal = !(alloc_i && !ready_o) && !(pop_i && !drain_valid_o) &&
        !(retire_i && (!busy_o[retire_slot_i] || retired_user_q[retire_slot_i]));
    for (int slot = 0; slot < Slots; slot++) begin
      if ((clear_i[slot] & ~(waiting_o[slot] &{Words{busy_o[slot]}})) != '0) begin
        user_legal = 1'b0;
      end
    end
  end

  // Check the results at the ports
  logic ring_flags;
  logic ring_free;
  logic ring_state;
  logic ring_report_order;
  logic ring_report_once;
  logic ring_report_due;
  logic ring_drain_order;
  logic ring_drain_due;

  assign ring_flags = ready_o == (stored_q != CountW'(Slots)) && empty_o == (stored_q == '0);
  assign ring_free = !alloc_i || !busy_o[alloc_slot_o];
  assign ring_state = !tracking_q || (busy_o[slot_q] && waiting_o[slot_q] == waiting_q);
  assign ring_report_order = !tracked_report || (report_slot_o == slot_q && complete);
  assign ring_report_once = !(tracking_q && reported_q && report_o && report_slot_o == slot_q);
  assign ring_report_due = !(tracking_q && !reported_q && report_ahead_q == '0 && complete) ||
      tracked_report;
  assign ring_drain_order = !tracked_pop || (drain_slot_o == slot_q && (reported_q || tracked_report));
  assign ring_drain_due = !(tracking_q && drain_ahead_q == '0 && complete) ||
      (drain_valid_o && drain_slot_o == slot_q);

`ifdef FORMAL
  always_comb begin
    if (rst_n) begin
      assume (user_legal);
    end
  end

  ring_flags_f :
  assert property (@(posedge clk) !rst_n || ring_flags);
  ring_free_f :
  assert property (@(posedge clk) !rst_n || ring_free);
  ring_state_f :
  assert property (@(posedge clk) !rst_n || ring_state);
  ring_report_order_f :
  assert property (@(posedge clk) !rst_n || ring_report_order);
  ring_report_once_f :
  assert property (@(posedge clk) !rst_n || ring_report_once);
  ring_report_due_f :
  assert property (@(posedge clk) !rst_n || ring_report_due);
  ring_drain_order_f :
  assert property (@(posedge clk) !rst_n || ring_drain_order);
  ring_drain_due_f :
  assert property (@(posedge clk) !rst_n || ring_drain_due);
`else
  user_legal_m :
  assert property (@(posedge clk) disable iff (!rst_n) user_legal);

  ring_empty_a :
  assert property (@(posedge clk) disable iff (!rst_n) empty_o == (stored_q == '0));
  ring_ready_a :
  assert property (@(posedge clk) disable iff (!rst_n) ready_o == (stored_q != CountW'(Slots)));
  ring_free_a :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_i |-> !busy_o[alloc_slot_o]);
  ring_state_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   tracking_q |-> busy_o[slot_q] && waiting_o[slot_q] == waiting_q);
  ring_report_order_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   tracked_report |-> report_slot_o == slot_q && complete);
  ring_report_once_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   tracking_q && reported_q && report_o |-> report_slot_o != slot_q);
  ring_report_due_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   tracking_q && !reported_q && report_ahead_q == '0 && complete |-> report_o);
  ring_drain_order_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   tracked_pop |-> drain_slot_o == slot_q && (reported_q || tracked_report));
  ring_drain_due_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   tracking_q && drain_ahead_q == '0 && complete |->
                   drain_valid_o && drain_slot_o == slot_q);
`endif

endmodule
