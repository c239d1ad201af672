// Target own-rank response slots as a synthesis top

module imd_target_rsp_own
  import imd_pkg::*;
  import imd_target_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault,
    parameter type rsp_flit_t = imd_pkg::rsp_flit_t,
    parameter type adone_t = imd_target_pkg::adone_t,
    localparam int unsigned Banks = Cfg.banks,
    localparam int unsigned BankW = $clog2(Banks),
    localparam int unsigned GroupW = BankW - FlitPosW
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic      [      SmW-1:0]       node_id_i,
    output logic                            ready_o,
    output logic      [    SlotW-1:0]       alloc_slot_o,
    output logic                            free_o,
    input  logic                            alloc_i,
    input  rsp_head_t                       alloc_head_i,
    input  logic                            retire_i,
    input  logic      [    SlotW-1:0]       retire_slot_i,
    input  logic                            read_valid_i,
    input  logic      [FlitWords-1:0]       read_words_i,
    input  logic      [   GroupW-1:0]       read_group_i,
    input  logic      [    SlotW-1:0]       read_slot_i,
    input  logic      [    Banks-1:0][31:0] bank_data_i,
    input  logic      [    Banks-1:0]       bank_poison_i,
    input  logic                            done_valid_i,
    input  adone_t                          done_i,
    output logic                            rsp_valid_o,
    input  logic                            rsp_ready_i,
    output rsp_flit_t                       rsp_flit_o,
    output logic                            empty_o
);

  // Instantiate the own-rank response slots as imd_target does
  imd_target_rsp #(
      .Cfg(Cfg),
      .rsp_flit_t(rsp_flit_t),
      .adone_t(adone_t),
      .Source(SrcOwn)
  ) u_slots (
      .clk(clk),
      .rst_n(rst_n),
      .node_id_i(node_id_i),
      .ready_o(ready_o),
      .alloc_slot_o(alloc_slot_o),
      .free_o(free_o),
      .alloc_i(alloc_i),
      .alloc_head_i(alloc_head_i),
      .retire_i(retire_i),
      .retire_slot_i(retire_slot_i),
      .read_valid_i(read_valid_i),
      .read_words_i(read_words_i),
      .read_group_i(read_group_i),
      .read_slot_i(read_slot_i),
      .bank_data_i(bank_data_i),
      .bank_poison_i(bank_poison_i),
      .done_valid_i(done_valid_i),
      .done_i(done_i),
      .rsp_valid_o(rsp_valid_o),
      .rsp_ready_i(rsp_ready_i),
      .rsp_flit_o(rsp_flit_o),
      .empty_o(empty_o)
  );

endmodule
