// Target local warp head

(* keep_hierarchy *)
module imd_target_warp
  import imd_pkg::*;
  import imd_target_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault,
    parameter type lmem_req_t = imd_pkg::lmem_req_t,
    parameter type aop_t = imd_target_pkg::aop_t,
    localparam int unsigned Banks = Cfg.banks,
    localparam int unsigned BankW = $clog2(Banks),
    localparam int unsigned RowW = WordOffsetW - BankW,
    localparam int unsigned CodeW = bank_word_bits(Cfg),
    localparam int unsigned OpSources = 5,
    localparam int unsigned Holders = OpSources + 4,
    localparam int unsigned Entries = 2,
    localparam int unsigned OfferParts = 4,
    localparam int unsigned PartBanks = Banks / OfferParts
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic       [      SmW-1:0]            node_id_i,
    // Warps from the local queue
    output logic                                  ready_o,
    input  logic                                  push_i,
    input  lmem_req_t                             req_i,
    // Local response slot of each warp, and the responses that free one
    output logic                                  alloc_o,
    output logic       [    SlotW-1:0]            alloc_slot_o,
    output logic                                  alloc_write_o,
    output logic       [    Lanes-1:0]            alloc_range_o,
    output logic       [    Lanes-1:0]            alloc_wait_o,
    output logic       [    Lanes-1:0][LaneW-1:0] alloc_leader_o,
    input  logic                                  rsp_valid_i,
    input  logic                                  rsp_ready_i,
    // Plain bank access
    output logic       [    Banks-1:0]            plain_banks_o,
    output logic       [    Banks-1:0][ RowW-1:0] rows_o,
    output logic                                  plain_write_o,
    output logic       [    Banks-1:0][CodeW-1:0] write_code_o,
    input  logic       [    Banks-1:0]            plain_grant_i,
    // Atomic-pipeline merge of a partial word
    output logic                                  op_valid_o,
    output aop_t                                  op_o,
    input  logic                                  op_grant_i,
    // Words of every operation source's offer, and words the atomic pipeline reads now or has
    // read and not yet written
    input  astage_t    [OpSources-1:0]            op_hold_i,
    input  astage_t                               enter_stage_i,
    input  astage_t                               correct_stage_i,
    input  astage_t                               execute_stage_i,
    input  astage_t                               round_stage_i,
    // Reads in the cycle the banks are read, and retirement
    output logic       [    Lanes-1:0]            read_lanes_o,
    output logic       [    Lanes-1:0][BankW-1:0] lane_banks_o,
    output logic       [    SlotW-1:0]            read_slot_o,
    output logic                                  written_o,
    output logic       [    SlotW-1:0]            written_slot_o,
    output err_event_t                            reject_o,
    output logic                                  busy_o
);

  // Decode register
  logic    [Entries-1:0]                                   entry_write;
  logic    [Entries-1:0][      Lanes-1:0]                  entry_active;
  logic    [Entries-1:0][      Lanes-1:0]                  entry_pending;
  logic    [Entries-1:0][      Lanes-1:0]                  entry_partial;
  logic    [Entries-1:0][      Lanes-1:0][WordOffsetW-1:0] entry_word;
  logic    [Entries-1:0][      Lanes-1:0][            3:0] entry_byte_en;
  logic    [Entries-1:0][      Lanes-1:0][      CodeW-1:0] entry_code;
  logic    [Entries-1:0][      Lanes-1:0][      LaneW-1:0] entry_leader;

  // Head register
  logic                                                    head_valid;
  logic                                                    head_write;
  logic    [  Lanes-1:0]                                   pending;
  logic    [  Lanes-1:0]                                   partial;
  logic    [  Lanes-1:0][WordOffsetW-1:0]                  head_word;
  logic    [  Lanes-1:0][      CodeW-1:0]                  head_code;
  logic    [  Lanes-1:0]                                   merge_lane;

  // Offer registers of every bank
  logic    [  Banks-1:0]                                   offer_valid;
  logic    [  Banks-1:0][      Lanes-1:0]                  offer_lane;
  logic    [  Banks-1:0][       RowW-1:0]                  offer_row;
  logic    [  Banks-1:0][      CodeW-1:0]                  offer_code;
  astage_t [Holders-1:0]                                   holders;

  imd_target_warp_load #(
      .Cfg(Cfg),
      .lmem_req_t(lmem_req_t),
      .Entries(Entries)
  ) u_load (
      .clk(clk),
      .rst_n(rst_n),
      .node_id_i(node_id_i),
      .push_i(push_i),
      .req_i(req_i),
      .entry_write_o(entry_write),
      .entry_active_o(entry_active),
      .entry_pending_o(entry_pending),
      .entry_partial_o(entry_partial),
      .entry_word_o(entry_word),
      .entry_byte_en_o(entry_byte_en),
      .entry_code_o(entry_code),
      .entry_leader_o(entry_leader),
      .alloc_o(alloc_o),
      .alloc_write_o(alloc_write_o),
      .alloc_range_o(alloc_range_o),
      .alloc_wait_o(alloc_wait_o),
      .alloc_leader_o(alloc_leader_o),
      .reject_o(reject_o)
  );

  imd_target_warp_head #(
      .Cfg(Cfg),
      .aop_t(aop_t),
      .Entries(Entries)
  ) u_head (
      .clk(clk),
      .rst_n(rst_n),
      .node_id_i(node_id_i),
      .ready_o(ready_o),
      .push_i(push_i),
      .busy_o(busy_o),
      .rsp_valid_i(rsp_valid_i),
      .rsp_ready_i(rsp_ready_i),
      .alloc_slot_o(alloc_slot_o),
      .entry_write_i(entry_write),
      .entry_active_i(entry_active),
      .entry_pending_i(entry_pending),
      .entry_partial_i(entry_partial),
      .entry_word_i(entry_word),
      .entry_byte_en_i(entry_byte_en),
      .entry_code_i(entry_code),
      .entry_leader_i(entry_leader),
      .head_valid_o(head_valid),
      .head_write_o(head_write),
      .pending_o(pending),
      .partial_o(partial),
      .head_word_o(head_word),
      .head_code_o(head_code),
      .merge_lane_o(merge_lane),
      .offer_lane_i(offer_lane),
      .plain_grant_i(plain_grant_i),
      .op_valid_o(op_valid_o),
      .op_o(op_o),
      .op_grant_i(op_grant_i),
      .stage_i({round_stage_i, execute_stage_i, correct_stage_i, enter_stage_i}),
      .read_lanes_o(read_lanes_o),
      .lane_banks_o(lane_banks_o),
      .read_slot_o(read_slot_o),
      .written_o(written_o),
      .written_slot_o(written_slot_o)
  );

  // The hold does not depend on the kind of operation
  assign holders = {round_stage_i, execute_stage_i, correct_stage_i, enter_stage_i, op_hold_i};

  logic unused_stage_fp;
  always_comb begin
    unused_stage_fp = 1'b0;
    for (int index = 0; index < Holders; index++) begin
      unused_stage_fp = unused_stage_fp ^ holders[index].fp ^ holders[index].write;
    end
  end

  // Bank offers, a quarter of the banks in each part
  for (genvar part = 0; part < OfferParts; part++) begin : g_part
    imd_target_warp_picks #(
        .Cfg(Cfg),
        .Entries(Entries),
        .FirstBank(part * PartBanks),
        .PickBanks(PartBanks)
    ) u_picks (
        .clk(clk),
        .rst_n(rst_n),
        .head_valid_i(head_valid),
        .head_write_i(head_write),
        .pending_i(pending),
        .partial_i(partial),
        .head_word_i(head_word),
        .head_code_i(head_code),
        .push_i(push_i),
        .entry_write_i(entry_write),
        .entry_pending_i(entry_pending),
        .entry_partial_i(entry_partial),
        .entry_word_i(entry_word),
        .entry_code_i(entry_code),
        .offer_lane_i(offer_lane),
        .plain_grant_i(plain_grant_i),
        .merge_lane_i(merge_lane),
        .op_grant_i(op_grant_i),
        .holders_i(holders),
        .offer_valid_o(offer_valid[part*PartBanks+:PartBanks]),
        .offer_lane_o(offer_lane[part*PartBanks+:PartBanks]),
        .offer_row_o(offer_row[part*PartBanks+:PartBanks]),
        .offer_code_o(offer_code[part*PartBanks+:PartBanks])
    );
  end

  assign plain_banks_o = offer_valid;
  assign rows_o = offer_row;
  assign write_code_o = offer_code;
  assign plain_write_o = head_write;

`ifndef SYNTHESIS
  logic [Lanes-1:0] offered_twice;
  always_comb begin
    logic [Lanes-1:0] offered;
    offered = '0;
    offered_twice = '0;
    for (int bank = 0; bank < Banks; bank++) begin
      offered_twice = offered_twice | (offered & offer_lane[bank]);
      offered = offered | offer_lane[bank];
    end
    offered_twice = offered_twice | (offered & merge_lane);
  end

  lane_offered_once_a :
  assert property (@(posedge clk) disable iff (!rst_n) offered_twice == '0);
  alloc_follows_push_a :
  assert property (@(posedge clk) disable iff (!rst_n) push_i |=> alloc_o);
  for (genvar part = 0; part < OfferParts; part++) begin : g_order_checks
    same_decode_order_a :
    assert property (@(posedge clk) disable iff (!rst_n)
                     g_part[part].u_picks.read_ptr == u_head.read_ptr
                     && g_part[part].u_picks.next_valid == u_head.next_valid);
  end
`endif

endmodule
