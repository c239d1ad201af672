// Target local response data of one lane group

(* keep_hierarchy *)
module imd_target_lrsp_lanes
  import imd_pkg::*;
  import imd_target_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault,
    parameter int unsigned Slots = LocalSlots,
    parameter int unsigned GroupLanes = 8,
    localparam int unsigned Banks = Cfg.banks,
    localparam int unsigned BankW = $clog2(Banks)
) (
    input  logic                             clk,
    input  logic                             rst_n,
    // Allocation, in the order of the slot ring
    input  logic                             alloc_i,
    // Lanes read this cycle, registered read data two cycles later
    input  logic [GroupLanes-1:0]            read_lanes_i,
    input  logic [GroupLanes-1:0][BankW-1:0] lane_banks_i,
    input  logic [     SlotW-1:0]            read_slot_i,
    input  logic [     Banks-1:0][     31:0] read_data_i,
    // Response handshake, which moves this group's own drain pointer
    input  logic                             rsp_valid_i,
    input  logic                             rsp_ready_i,
    output logic [GroupLanes-1:0][     31:0] data_o
);

  logic [     Slots-1:0][GroupLanes-1:0][31:0] data;
  logic [     Slots-1:0][GroupLanes-1:0][31:0] data_next;
  logic [     SlotW-1:0]                       alloc_slot;
  logic [     SlotW-1:0]                       drain_slot;
  logic [     SlotW-1:0]                       drain_next;

  // Read lanes in the cycle of the bank read, then in the cycle of the decoded data
  logic                                        issue_valid;
  logic [GroupLanes-1:0]                       issue_lanes;
  logic [GroupLanes-1:0][     BankW-1:0]       issue_banks;
  logic [     SlotW-1:0]                       issue_slot;
  logic                                        capture_valid;
  logic [GroupLanes-1:0]                       capture_lanes;
  logic [GroupLanes-1:0][     BankW-1:0]       capture_banks;
  logic [     SlotW-1:0]                       capture_slot;

  // Delay the lane selects by two cycles, so the crossbar starts from local flops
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

  // Follow the slot ring's allocation and drain pointers
  function automatic logic [SlotW-1:0] advance(logic [SlotW-1:0] pointer);
    return (pointer == SlotW'(Slots - 1)) ? '0 : pointer + 1'b1;
  endfunction

  assign drain_next = (rsp_valid_i && rsp_ready_i) ? advance(drain_slot) : drain_slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_slot <= '0;
      drain_slot <= '0;
    end else begin
      if (alloc_i) begin
        alloc_slot <= advance(alloc_slot);
      end
      drain_slot <= drain_next;
    end
  end

  // Clear a slot at allocation and write the crossbar's words into it. Each slot decodes its own
  // enables, so that every write has a constant slot index and the crossbar is shared by all
  // slots.
  always_comb begin
    data_next = data;
    for (int slot = 0; slot < Slots; slot++) begin
      if (alloc_i && alloc_slot == SlotW'(slot)) begin
        data_next[slot] = '0;
      end
      if (capture_valid && capture_slot == SlotW'(slot)) begin
        for (int lane = 0; lane < GroupLanes; lane++) begin
          if (capture_lanes[lane]) begin
            data_next[slot][lane] = read_data_i[capture_banks[lane]];
          end
        end
      end
    end
  end

  // Data needs no reset; allocation clears it. The output register holds the next drain slot's
  // words, so the response leaves from a flop in the cycle its slot completes.
  always_ff @(posedge clk) begin
    data   <= data_next;
    data_o <= data_next[drain_next];
  end

`ifndef SYNTHESIS
  output_is_drain_slot_a :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid_i |-> data_o == data[drain_slot]);
  capture_not_allocated_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   capture_valid && alloc_i |-> capture_slot != alloc_slot);
`endif

endmodule
