// Target ingress queues as a synthesis top

module imd_target_ingress_unit
  import imd_pkg::*;
  import imd_target_pkg::*;
#(
    parameter type req_flit_t = imd_pkg::req_flit_t,
    parameter type lmem_req_t = imd_pkg::lmem_req_t,
    parameter type issue_cmd_t = imd_pkg::issue_cmd_t,
    localparam int unsigned PayloadW = ($bits(lmem_req_t) > $bits(req_flit_t)) ?
        $bits(lmem_req_t) : $bits(req_flit_t)
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     init_done_i,
    input  logic                                     init_ending_i,
    input  logic                                     net_valid_i,
    input  logic                                     net_channel_i,
    input  req_flit_t                                net_flit_i,
    output logic       [ReqChannels-1:0]             net_credit_o,
    input  logic                                     own_valid_i,
    output logic                                     own_ready_o,
    input  req_flit_t                                own_flit_i,
    input  logic                                     lmem_req_valid_i,
    output logic                                     lmem_req_ready_o,
    input  lmem_req_t                                lmem_req_i,
    input  logic                                     lmem_req_behind_i,
    input  logic                                     wait_valid_i,
    output logic                                     wait_ready_o,
    input  issue_cmd_t                               wait_i,
    output logic       [ReqChannels-1:0]             channel_valid_o,
    output req_flit_t  [ReqChannels-1:0]             channel_flit_o,
    input  logic       [ReqChannels-1:0]             channel_ready_i,
    output logic                                     local_valid_o,
    output local_kind_e                              local_kind_o,
    output logic       [   PayloadW-1:0]             local_payload_o,
    input  logic                                     local_pop_i,
    output logic                                     empty_o
);

  // Local queue entry, the same struct as in imd_target
  typedef struct packed {
    local_kind_e         kind;
    logic [PayloadW-1:0] payload;
  } local_entry_t;

  local_entry_t local_head;

  assign local_kind_o = local_head.kind;
  assign local_payload_o = local_head.payload;

  // Instantiate the ingress as imd_target does
  imd_target_ingress #(
      .req_flit_t   (req_flit_t),
      .lmem_req_t   (lmem_req_t),
      .issue_cmd_t  (issue_cmd_t),
      .local_entry_t(local_entry_t)
  ) u_ingress (
      .clk              (clk),
      .rst_n            (rst_n),
      .init_done_i      (init_done_i),
      .init_ending_i    (init_ending_i),
      .net_valid_i      (net_valid_i),
      .net_channel_i    (net_channel_i),
      .net_flit_i       (net_flit_i),
      .net_credit_o     (net_credit_o),
      .own_valid_i      (own_valid_i),
      .own_ready_o      (own_ready_o),
      .own_flit_i       (own_flit_i),
      .lmem_req_valid_i (lmem_req_valid_i),
      .lmem_req_ready_o (lmem_req_ready_o),
      .lmem_req_i       (lmem_req_i),
      .lmem_req_behind_i(lmem_req_behind_i),
      .wait_valid_i     (wait_valid_i),
      .wait_ready_o     (wait_ready_o),
      .wait_i           (wait_i),
      .channel_valid_o  (channel_valid_o),
      .channel_flit_o   (channel_flit_o),
      .channel_ready_i  (channel_ready_i),
      .local_valid_o    (local_valid_o),
      .local_head_o     (local_head),
      .local_pop_i      (local_pop_i),
      .empty_o          (empty_o)
  );

endmodule
