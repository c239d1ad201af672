// Target ingress queues

(* keep_hierarchy *)
module imd_target_ingress
  import imd_pkg::*;
  import imd_target_pkg::*;
#(
    parameter type req_flit_t = imd_pkg::req_flit_t,
    parameter type lmem_req_t = imd_pkg::lmem_req_t,
    parameter type issue_cmd_t = imd_pkg::issue_cmd_t,
    parameter type local_entry_t = logic
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           init_done_i,
    // Request network ingress
    input  logic                           net_valid_i,
    input  logic                           net_channel_i,
    input  req_flit_t                      net_flit_i,
    output logic         [ReqChannels-1:0] net_credit_o,
    // Own-rank flits, local port and barrier waits
    input  logic                           own_valid_i,
    output logic                           own_ready_o,
    input  req_flit_t                      own_flit_i,
    input  logic                           lmem_req_valid_i,
    output logic                           lmem_req_ready_o,
    input  lmem_req_t                      lmem_req_i,
    input  logic                           wait_valid_i,
    output logic                           wait_ready_o,
    input  issue_cmd_t                     wait_i,
    // Queue heads
    output logic         [ReqChannels-1:0] channel_valid_o,
    output req_flit_t    [ReqChannels-1:0] channel_flit_o,
    input  logic         [ReqChannels-1:0] channel_pop_i,
    output logic                           local_valid_o,
    output local_entry_t                   local_head_o,
    input  logic                           local_pop_i,
    output logic                           empty_o
);

  localparam int unsigned QueueCountW = $clog2(TargetQueueDepth + 1);
  localparam int unsigned PayloadW = $bits(local_entry_t) - $bits(local_kind_e);

  logic         [         ReqChannels-1:0]                  channel_push;
  logic         [         ReqChannels-1:0]                  channel_ready;
  logic         [         ReqChannels-1:0][QueueCountW-1:0] channel_count;
  logic         [         ReqChannels-1:0][QueueCountW-1:0] credit_outstanding;
  local_entry_t                                             local_push_entry;
  logic                                                     local_push;
  logic                                                     local_push_ready;
  logic         [$clog2(LocalDepth+1)-1:0]                  local_count;

  // Channel queues; the router holds the credits, so a push always has room
  for (genvar channel = 0; channel < ReqChannels; channel++) begin : g_channel
    assign channel_push[channel] = net_valid_i && (int'(net_channel_i) == channel);

    imd_fifo #(
        .entry_t(req_flit_t),
        .Depth  (TargetQueueDepth)
    ) u_queue (
        .clk(clk),
        .rst_n(rst_n),
        .push_valid_i(channel_push[channel]),
        .push_ready_o(channel_ready[channel]),
        .push_data_i(net_flit_i),
        .pop_valid_o(channel_valid_o[channel]),
        .pop_ready_i(channel_pop_i[channel]),
        .pop_data_o(channel_flit_o[channel]),
        .count_o(channel_count[channel])
    );

    // Return a credit for every entry that leaves
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        net_credit_o[channel]       <= 1'b0;
        credit_outstanding[channel] <= '0;
      end else begin
        net_credit_o[channel] <= channel_pop_i[channel];
        credit_outstanding[channel] <= credit_outstanding[channel]
                                       + QueueCountW'(channel_push[channel])
                                       - QueueCountW'(net_credit_o[channel]);
      end
    end
  end

  // Local queue in acceptance order: the local port, then a wait, then an own-rank flit. Own-rank
  // flits older than a wait are already queued, so the one offered with it is younger.
  assign lmem_req_ready_o = init_done_i && local_push_ready;
  assign wait_ready_o = init_done_i && local_push_ready && !lmem_req_valid_i;
  assign own_ready_o = init_done_i && local_push_ready && !lmem_req_valid_i && !wait_valid_i;
  assign local_push = (lmem_req_valid_i && lmem_req_ready_o) || (wait_valid_i && wait_ready_o)
                      || (own_valid_i && own_ready_o);

  always_comb begin
    local_push_entry = '0;
    if (lmem_req_valid_i) begin
      local_push_entry.kind    = LocalWarp;
      local_push_entry.payload = PayloadW'(lmem_req_i);
    end else if (wait_valid_i) begin
      local_push_entry.kind    = LocalWait;
      local_push_entry.payload = PayloadW'(wait_i);
    end else begin
      local_push_entry.kind    = LocalFlit;
      local_push_entry.payload = PayloadW'(own_flit_i);
    end
  end

  imd_fifo #(
      .entry_t(local_entry_t),
      .Depth  (LocalDepth)
  ) u_local_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid_i(local_push),
      .push_ready_o(local_push_ready),
      .push_data_i(local_push_entry),
      .pop_valid_o(local_valid_o),
      .pop_ready_i(local_pop_i),
      .pop_data_o(local_head_o),
      .count_o(local_count)
  );

  assign empty_o = channel_count[ChannelOrdered] == '0 && channel_count[ChannelBulk] == '0
                   && local_count == '0;

`ifndef SYNTHESIS
  ingress_no_overflow_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   net_valid_i |-> channel_ready[net_channel_i]);
  credit_return_bounded_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   credit_outstanding[ChannelOrdered] <= QueueCountW'(TargetQueueDepth)
                   && credit_outstanding[ChannelBulk] <= QueueCountW'(TargetQueueDepth));
  credit_only_for_entry_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (net_credit_o[ChannelOrdered] |-> credit_outstanding[ChannelOrdered] != '0)
                   and (net_credit_o[ChannelBulk] |-> credit_outstanding[ChannelBulk] != '0));
  no_pop_before_sweep_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !init_done_i |-> channel_pop_i == '0 && !local_pop_i);
`endif

endmodule
