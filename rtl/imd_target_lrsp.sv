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
    // Lanes read this cycle, decoded data two cycles later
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
  localparam int unsigned GroupLanes = 8;
  localparam int unsigned Groups = Lanes / GroupLanes;

  logic [Lanes-1:0]       range_err;
  logic [Lanes-1:0]       poison;
  logic [Lanes-1:0][31:0] data;

  // Slot ring and lane status
  imd_target_lrsp_slots #(
      .Cfg(Cfg),
      .adone_t(adone_t),
      .Slots(Slots)
  ) u_slots (
      .clk(clk),
      .rst_n(rst_n),
      .ready_o(ready_o),
      .alloc_slot_o(alloc_slot_o),
      .alloc_i(alloc_i),
      .alloc_write_i(alloc_write_i),
      .alloc_range_i(alloc_range_i),
      .alloc_wait_i(alloc_wait_i),
      .alloc_leader_i(alloc_leader_i),
      .retire_i(retire_i),
      .retire_slot_i(retire_slot_i),
      .read_lanes_i(read_lanes_i),
      .lane_banks_i(lane_banks_i),
      .read_slot_i(read_slot_i),
      .bank_poison_i(bank_poison_i),
      .done_valid_i(done_valid_i),
      .done_i(done_i),
      .rsp_valid_o(rsp_valid_o),
      .rsp_ready_i(rsp_ready_i),
      .range_err_o(range_err),
      .poison_o(poison),
      .write_done_o(write_done_o),
      .empty_o(empty_o)
  );

  // Crossbar from every bank to the lanes, one group of lanes at a time
  for (genvar group = 0; group < Groups; group++) begin : g_group
    imd_target_lrsp_lanes #(
        .Cfg(Cfg),
        .Slots(Slots),
        .GroupLanes(GroupLanes)
    ) u_lanes (
        .clk(clk),
        .rst_n(rst_n),
        .alloc_i(alloc_i),
        .read_lanes_i(read_lanes_i[group*GroupLanes+:GroupLanes]),
        .lane_banks_i(lane_banks_i[group*GroupLanes+:GroupLanes]),
        .read_slot_i(read_slot_i),
        .read_data_i(bank_data_i),
        .rsp_valid_i(rsp_valid_o),
        .rsp_ready_i(rsp_ready_i),
        .data_o(data[group*GroupLanes+:GroupLanes])
    );
  end

  always_comb begin
    rsp_o           = '0;
    rsp_o.range_err = range_err;
    rsp_o.poison    = poison;
    rsp_o.data      = data;
  end

`ifndef SYNTHESIS
  for (genvar group = 0; group < Groups; group++) begin : g_group_checks
    pointers_in_step_a :
    assert property (@(posedge clk) disable iff (!rst_n)
                     g_group[group].u_lanes.drain_slot == u_slots.drain_ptr
                     && g_group[group].u_lanes.alloc_slot == alloc_slot_o);
  end
  response_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rsp_valid_o && !rsp_ready_i |=> rsp_valid_o && $stable(
      rsp_o
  ));
`endif

endmodule
