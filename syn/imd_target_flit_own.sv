// Target own-rank head as a synthesis top

module imd_target_flit_own
  import imd_pkg::*;
  import imd_target_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault,
    parameter type req_flit_t = imd_pkg::req_flit_t,
    parameter type aop_t = imd_target_pkg::aop_t,
    localparam int unsigned Banks = Cfg.banks,
    localparam int unsigned BankW = $clog2(Banks),
    localparam int unsigned GroupW = BankW - FlitPosW,
    localparam int unsigned RowW = WordOffsetW - BankW,
    localparam int unsigned CodeW = bank_word_bits(Cfg),
    localparam int unsigned OpSources = 5
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic                                      live_i,
    input  logic         [ ClusterIdW-1:0]            cluster_i,
    input  logic                                      queue_valid_i,
    input  req_flit_t                                 queue_flit_i,
    output logic                                      queue_ready_o,
    input  logic                                      slot_free_i,
    output logic                                      slot_alloc_o,
    output rsp_head_t                                 slot_head_o,
    output logic         [      Banks-1:0]            plain_banks_o,
    output logic         [      Banks-1:0]            pair_banks_o,
    output logic                                      plain_write_o,
    output logic         [       RowW-1:0]            row_o,
    output logic         [  FlitWords-1:0][CodeW-1:0] write_code_o,
    input  logic         [      Banks-1:0]            plain_grant_i,
    output logic                                      op_valid_o,
    output aop_t                                      op_o,
    input  logic                                      op_grant_i,
    input  logic                                      op_done_i,
    output logic         [PendingOpsW-1:0]            pending_ops_o,
    input  astage_t      [  OpSources-1:0]            op_hold_i,
    input  astage_t                                   enter_stage_i,
    input  astage_t                                   correct_stage_i,
    input  astage_t                                   execute_stage_i,
    input  astage_t                                   round_stage_i,
    output logic                                      read_valid_o,
    output logic         [  FlitWords-1:0]            read_words_o,
    output logic         [     GroupW-1:0]            group_o,
    output logic         [      SlotW-1:0]            read_slot_o,
    output logic         [        SmW-1:0]            source_o,
    output logic                                      written_o,
    output logic         [      SlotW-1:0]            written_slot_o,
    output bulk_retire_t                              bulk_o,
    output err_event_t                                reject_o,
    output logic                                      busy_o,
    output logic                                      demand_o
);

  // Instantiate the own-rank head as imd_target does
  (* keep_hierarchy *)
  imd_target_flit #(
      .Cfg(Cfg),
      .req_flit_t(req_flit_t),
      .aop_t(aop_t),
      .Source(SrcOwn)
  ) u_head (
      .clk(clk),
      .rst_n(rst_n),
      .live_i(live_i),
      .cluster_i(cluster_i),
      .queue_valid_i(queue_valid_i),
      .queue_flit_i(queue_flit_i),
      .queue_ready_o(queue_ready_o),
      .slot_free_i(slot_free_i),
      .slot_alloc_o(slot_alloc_o),
      .slot_head_o(slot_head_o),
      .plain_banks_o(plain_banks_o),
      .pair_banks_o(pair_banks_o),
      .plain_write_o(plain_write_o),
      .row_o(row_o),
      .write_code_o(write_code_o),
      .plain_grant_i(plain_grant_i),
      .op_valid_o(op_valid_o),
      .op_o(op_o),
      .op_grant_i(op_grant_i),
      .op_done_i(op_done_i),
      .pending_ops_o(pending_ops_o),
      .op_hold_i(op_hold_i),
      .enter_stage_i(enter_stage_i),
      .correct_stage_i(correct_stage_i),
      .execute_stage_i(execute_stage_i),
      .round_stage_i(round_stage_i),
      .read_valid_o(read_valid_o),
      .read_words_o(read_words_o),
      .group_o(group_o),
      .read_slot_o(read_slot_o),
      .source_o(source_o),
      .written_o(written_o),
      .written_slot_o(written_slot_o),
      .bulk_o(bulk_o),
      .reject_o(reject_o),
      .busy_o(busy_o),
      .demand_o(demand_o)
  );

endmodule
