// Target local port responses

(* keep_hierarchy *)
module imd_target_lrsp
  import imd_pkg::*;
  import imd_target_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault,
    parameter type lmem_rsp_t = imd_pkg::lmem_rsp_t,
    parameter type adone_t = imd_target_pkg::adone_t,
    localparam int unsigned Banks = Cfg.banks,
    localparam int unsigned BankW = $clog2(Banks)
) (
    input  logic                             clk,
    input  logic                             rst_n,
    // Allocation when a warp is loaded
    output logic                             ready_o,
    output logic      [SlotW-1:0]            alloc_slot_o,
    input  logic                             alloc_i,
    input  logic                             alloc_write_i,
    input  logic      [Lanes-1:0]            alloc_range_i,
    input  logic      [Lanes-1:0]            alloc_wait_i,
    input  logic      [Lanes-1:0][LaneW-1:0] alloc_leader_i,
    // Head retirement
    input  logic                             retire_i,
    input  logic      [SlotW-1:0]            retire_slot_i,
    // Lanes read this cycle, data one cycle later
    input  logic      [Lanes-1:0]            read_lanes_i,
    input  logic      [Lanes-1:0][BankW-1:0] lane_banks_i,
    input  logic      [SlotW-1:0]            read_slot_i,
    input  logic      [Banks-1:0][     31:0] bank_data_i,
    input  logic      [Banks-1:0]            bank_poison_i,
    // Merge completions
    input  logic                             done_valid_i,
    input  adone_t                           done_i,
    // Response out
    output logic                             rsp_valid_o,
    input  logic                             rsp_ready_i,
    output lmem_rsp_t                        rsp_o,
    // One pulse per write once all its words are written, in order
    output logic                             write_done_o,
    output logic                             empty_o
);

  localparam int unsigned Slots = LocalSlots;

  // Slot state
  logic [Slots-1:0]                       busy;
  logic [Slots-1:0][Lanes-1:0]            waiting;
  logic [Slots-1:0][Lanes-1:0]            clear;
  logic [Slots-1:0]                       write;
  logic [Slots-1:0][Lanes-1:0]            range_err;
  logic [Slots-1:0][Lanes-1:0]            poison;
  logic [Slots-1:0][Lanes-1:0][     31:0] data;
  logic [Slots-1:0][Lanes-1:0][LaneW-1:0] leader;
  logic [SlotW-1:0]                       alloc_ptr;
  logic [SlotW-1:0]                       drain_ptr;
  logic                                   report;
  logic [SlotW-1:0]                       report_slot;
  logic                                   pop;

  // Read return registered for one cycle
  logic                                   capture_valid;
  logic [Lanes-1:0]                       capture_lanes;
  logic [Lanes-1:0][BankW-1:0]            capture_banks;
  logic [SlotW-1:0]                       capture_slot;
  logic                                   done_here;

  assign alloc_slot_o = alloc_ptr;
  assign done_here = done_valid_i && done_i.source == SrcLocal && done_i.kind == AopMerge;
  assign pop = rsp_valid_o && rsp_ready_i;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_valid <= 1'b0;
    end else begin
      capture_valid <= (read_lanes_i != '0);
    end
  end

  always_ff @(posedge clk) begin
    if (read_lanes_i != '0) begin
      capture_lanes <= read_lanes_i;
      capture_banks <= lane_banks_i;
      capture_slot  <= read_slot_i;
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
      .alloc_slot_o(alloc_ptr),
      .alloc_i(alloc_i),
      .alloc_wait_i(alloc_wait_i),
      .retire_i(retire_i),
      .retire_slot_i(retire_slot_i),
      .clear_i(clear),
      .busy_o(busy),
      .waiting_o(waiting),
      .report_o(report),
      .report_slot_o(report_slot),
      .drain_valid_o(rsp_valid_o),
      .drain_slot_o(drain_ptr),
      .pop_i(pop),
      .empty_o(empty_o)
  );

  assign write_done_o = report && write[report_slot];

  // Data and poison need no reset; allocation clears them
  // Each slot decodes its own enables, so that every write has a constant slot index. A write
  // at the capture slot inside the lane loop made a multiplexer over every slot per lane.
  always_ff @(posedge clk) begin
    for (int slot = 0; slot < Slots; slot++) begin
      if (alloc_i && alloc_ptr == SlotW'(slot)) begin
        write[slot]     <= alloc_write_i;
        range_err[slot] <= alloc_range_i;
        poison[slot]    <= '0;
        data[slot]      <= '0;
        leader[slot]    <= alloc_leader_i;
      end
      if (capture_valid && capture_slot == SlotW'(slot)) begin
        for (int lane = 0; lane < Lanes; lane++) begin
          if (capture_lanes[lane]) begin
            data[slot][lane]   <= bank_data_i[capture_banks[lane]];
            poison[slot][lane] <= bank_poison_i[capture_banks[lane]];
          end
        end
      end
      // A merge stands for every lane of its word
      if (done_here && done_i.slot == SlotW'(slot)) begin
        for (int lane = 0; lane < Lanes; lane++) begin
          if (leader[slot][lane] == done_i.lane) begin
            poison[slot][lane] <= done_i.poison;
          end
        end
      end
    end
  end

  // A merge completion carries no data
  logic unused_done_fields;
  assign unused_done_fields = ^{done_i.wide, done_i.words, done_i.old, done_i.pair, done_i.flip,
                                 done_i.warp};

  always_comb begin
    rsp_o           = '0;
    rsp_o.range_err = range_err[drain_ptr];
    rsp_o.poison    = poison[drain_ptr];
    rsp_o.data      = data[drain_ptr];
  end

`ifndef SYNTHESIS
  capture_busy_slot_a :
  assert property (@(posedge clk) disable iff (!rst_n) capture_valid |-> busy[capture_slot]);
  done_busy_slot_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   done_here |-> busy[done_i.slot] && waiting[done_i.slot][done_i.lane]);
  response_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rsp_valid_o && !rsp_ready_i |=> rsp_valid_o && $stable(
      rsp_o
  ));
`endif

endmodule
