// Target local response slots

(* keep_hierarchy *)
module imd_target_lrsp_slots
  import imd_pkg::*;
  import imd_target_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault,
    parameter type adone_t = imd_target_pkg::adone_t,
    parameter int unsigned Slots = LocalSlots,
    localparam int unsigned Banks = Cfg.banks,
    localparam int unsigned BankW = $clog2(Banks)
) (
    input  logic                          clk,
    input  logic                          rst_n,
    // Allocation when a warp is loaded
    output logic                          ready_o,
    output logic   [SlotW-1:0]            alloc_slot_o,
    input  logic                          alloc_i,
    input  logic                          alloc_write_i,
    input  logic   [Lanes-1:0]            alloc_range_i,
    input  logic   [Lanes-1:0]            alloc_wait_i,
    input  logic   [Lanes-1:0][LaneW-1:0] alloc_leader_i,
    // Head retirement
    input  logic                          retire_i,
    input  logic   [SlotW-1:0]            retire_slot_i,
    // Lanes read this cycle, decoded poison two cycles later
    input  logic   [Lanes-1:0]            read_lanes_i,
    input  logic   [Lanes-1:0][BankW-1:0] lane_banks_i,
    input  logic   [SlotW-1:0]            read_slot_i,
    input  logic   [Banks-1:0]            bank_poison_i,
    // Merge completions
    input  logic                          done_valid_i,
    input  adone_t                        done_i,
    // Response status out; the lane groups hold the data
    output logic                          rsp_valid_o,
    input  logic                          rsp_ready_i,
    output logic   [Lanes-1:0]            range_err_o,
    output logic   [Lanes-1:0]            poison_o,
    // One pulse per write once all its words are written, in order
    output logic                          write_done_o,
    output logic                          empty_o
);

  // Slot state
  logic [Slots-1:0]                       busy;
  logic [Slots-1:0][Lanes-1:0]            waiting;
  logic [Slots-1:0][Lanes-1:0]            clear;
  logic [Slots-1:0]                       write;
  logic [Slots-1:0][Lanes-1:0]            range_err;
  logic [Slots-1:0][Lanes-1:0]            poison;
  logic [Slots-1:0][Lanes-1:0][LaneW-1:0] leader;
  logic [Slots-1:0][Lanes-1:0]            range_next;
  logic [Slots-1:0][Lanes-1:0]            poison_next;
  logic [Slots-1:0]                       alloc_at;
  logic [SlotW-1:0]                       drain_ptr;
  logic [SlotW-1:0]                       drain_next;
  logic                                   report;
  logic [SlotW-1:0]                       report_slot;
  logic [SlotW-1:0]                       report_next;
  logic [Slots-1:0]                       write_next;
  logic                                   report_write;
  logic                                   pop;

  // Read lanes in the cycle of the bank read, then in the cycle of the decoded data
  logic                                   issue_valid;
  logic [Lanes-1:0]                       issue_lanes;
  logic [Lanes-1:0][BankW-1:0]            issue_banks;
  logic [SlotW-1:0]                       issue_slot;
  logic                                   capture_valid;
  logic [Lanes-1:0]                       capture_lanes;
  logic [Lanes-1:0][BankW-1:0]            capture_banks;
  logic [SlotW-1:0]                       capture_slot;
  logic                                   done_here;

  assign done_here = done_valid_i && done_i.source == SrcLocal && done_i.kind == AopMerge;
  assign pop = rsp_valid_o && rsp_ready_i;

  // Delay the lanes by two cycles, to the cycle of the decoded data
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_valid   <= 1'b0;
      capture_valid <= 1'b0;
    end else begin
      issue_valid   <= (read_lanes_i != '0);
      capture_valid <= issue_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (read_lanes_i != '0) begin
      issue_lanes <= read_lanes_i;
      issue_banks <= lane_banks_i;
      issue_slot  <= read_slot_i;
    end
    if (issue_valid) begin
      capture_lanes <= issue_lanes;
      capture_banks <= issue_banks;
      capture_slot  <= issue_slot;
    end
  end

  // Clear returned lanes and completed merges
  always_comb begin
    clear = '0;
    for (int slot = 0; slot < Slots; slot++) begin
      if (capture_valid && capture_slot == SlotW'(slot)) begin
        clear[slot] = capture_lanes;
      end
      if (done_here && done_i.slot == SlotW'(slot)) begin
        clear[slot][done_i.lane] = 1'b1;
      end
    end
  end

  imd_slot_ring #(
      .Slots(Slots),
      .Words(Lanes)
  ) u_ring (
      .clk(clk),
      .rst_n(rst_n),
      .ready_o(ready_o),
      .alloc_slot_o(alloc_slot_o),
      .alloc_at_o(alloc_at),
      .alloc_i(alloc_i),
      .alloc_wait_i(alloc_wait_i),
      .retire_i(retire_i),
      .retire_slot_i(retire_slot_i),
      .clear_i(clear),
      .busy_o(busy),
      .waiting_o(waiting),
      .report_o(report),
      .report_slot_o(report_slot),
      .report_next_o(report_next),
      .drain_valid_o(rsp_valid_o),
      .drain_slot_o(drain_ptr),
      .drain_next_o(drain_next),
      .pop_i(pop),
      .empty_o(empty_o)
  );

  assign write_done_o = report && report_write;

  // Set the lane status at allocation, then the poison of returned lanes and merges
  always_comb begin
    write_next  = write;
    range_next  = range_err;
    poison_next = poison;
    for (int slot = 0; slot < Slots; slot++) begin
      if (alloc_at[slot]) begin
        write_next[slot]  = alloc_write_i;
        range_next[slot]  = alloc_range_i;
        poison_next[slot] = '0;
      end
      if (capture_valid && capture_slot == SlotW'(slot)) begin
        for (int lane = 0; lane < Lanes; lane++) begin
          if (capture_lanes[lane]) begin
            poison_next[slot][lane] = bank_poison_i[capture_banks[lane]];
          end
        end
      end
      // A merge stands for every lane of its word
      if (done_here && done_i.slot == SlotW'(slot)) begin
        for (int lane = 0; lane < Lanes; lane++) begin
          if (leader[slot][lane] == done_i.lane) begin
            poison_next[slot][lane] = done_i.poison;
          end
        end
      end
    end
  end

  // Status needs no reset; allocation sets it. The output registers hold the status of the next
  // drain slot and the write flag of the next reported slot, so every output leaves from flops.
  always_ff @(posedge clk) begin
    for (int slot = 0; slot < Slots; slot++) begin
      if (alloc_at[slot]) begin
        leader[slot] <= alloc_leader_i;
      end
    end
    write        <= write_next;
    report_write <= write_next[report_next];
    range_err    <= range_next;
    poison       <= poison_next;
    range_err_o  <= range_next[drain_next];
    poison_o     <= poison_next[drain_next];
  end

  // A merge completion carries no data
  logic unused_done_fields;
  assign unused_done_fields = ^{done_i.wide, done_i.words, done_i.old, done_i.pair, done_i.flip,
                                 done_i.warp};


`ifndef SYNTHESIS
  report_write_matches_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   report |-> report_write == write[report_slot]);
  output_is_drain_slot_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rsp_valid_o |-> range_err_o == range_err[drain_ptr]
                                   && poison_o == poison[drain_ptr]);
  issue_busy_slot_a :
  assert property (@(posedge clk) disable iff (!rst_n) issue_valid |-> busy[issue_slot]);
  capture_busy_slot_a :
  assert property (@(posedge clk) disable iff (!rst_n) capture_valid |-> busy[capture_slot]);
  done_busy_slot_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   done_here |-> busy[done_i.slot] && waiting[done_i.slot][done_i.lane]);
  read_lanes_pending_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   read_lanes_i != '0 |-> busy[read_slot_i]
                                          && (read_lanes_i & ~waiting[read_slot_i]) == '0);
`endif

endmodule
