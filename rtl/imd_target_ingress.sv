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
    input  logic                           init_ending_i,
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
    input  logic                           lmem_req_behind_i,
    input  logic                           wait_valid_i,
    output logic                           wait_ready_o,
    input  issue_cmd_t                     wait_i,
    // Queue heads; a channel entry leaves when valid and ready are both high
    output logic         [ReqChannels-1:0] channel_valid_o,
    output req_flit_t    [ReqChannels-1:0] channel_flit_o,
    input  logic         [ReqChannels-1:0] channel_ready_i,
    output logic                           local_valid_o,
    output local_entry_t                   local_head_o,
    input  logic                           local_pop_i,
    output logic                           empty_o
);

  localparam int unsigned QueueCountW = $clog2(TargetQueueDepth + 1);
  localparam int unsigned FifoDepth = TargetQueueDepth - 1;
  localparam int unsigned FifoCountW = $clog2(FifoDepth + 1);
  localparam int unsigned FifoPtrW = $clog2(FifoDepth);
  localparam int unsigned PayloadW = $bits(local_entry_t) - $bits(local_kind_e);
  localparam int unsigned LocalPorts = 3;
  localparam int unsigned LocalBehind = LocalPorts;
  localparam int unsigned LocalCountW = $clog2(LocalBehind + 2);

  // Channel queues
  logic         [ReqChannels-1:0]                  channel_push;
  logic         [ReqChannels-1:0]                  channel_pop;
  logic         [ReqChannels-1:0]                  head_free;
  logic         [ReqChannels-1:0]                  fifo_push;
  logic         [ReqChannels-1:0]                  fifo_valid;
  logic         [ReqChannels-1:0]                  fifo_pop;
  req_flit_t    [ReqChannels-1:0]                  fifo_flit;
  logic         [ReqChannels-1:0][ FifoCountW-1:0] fifo_count;
  logic         [ReqChannels-1:0]                  channel_valid_next;
  logic         [ReqChannels-1:0][ FifoCountW-1:0] fifo_count_next;
  logic         [ReqChannels-1:0][QueueCountW-1:0] credit_outstanding;

  // Local queue: the head register and up to three entries behind it
  logic                                            local_accept;
  logic                                            own_accept;
  logic                                            local_room;
  logic         [ LocalPorts-1:0]                  port_valid;
  logic         [ LocalPorts-1:0]                  local_push;
  logic                                            local_empty;
  local_entry_t [ LocalPorts-1:0]                  port_entry;
  local_entry_t [ LocalPorts-1:0]                  incoming;
  logic         [ LocalPorts-1:0]                  incoming_valid;
  logic                                            local_free;
  logic         [LocalBehind-1:0]                  behind_valid;
  local_entry_t [LocalBehind-1:0]                  behind;
  logic                                            local_valid_next;
  logic         [LocalBehind-1:0]                  behind_valid_next;
  local_entry_t                                    local_head_next;
  local_entry_t [LocalBehind-1:0]                  behind_next;
  logic         [LocalCountW-1:0]                  local_count_next;
  logic                                            empty;

  // Keep the head of each channel queue in a register in front of its FIFO, so the flit leaves
  // from flops. A flit that finds the FIFO empty and the head free goes straight to the head.
  for (genvar channel = 0; channel < ReqChannels; channel++) begin : g_channel
    assign channel_push[channel] = net_valid_i && (int'(net_channel_i) == channel);
    assign channel_pop[channel] = channel_valid_o[channel] && channel_ready_i[channel];
    assign head_free[channel] = !channel_valid_o[channel] || channel_ready_i[channel];
    assign fifo_pop[channel] = head_free[channel] && fifo_valid[channel];
    assign fifo_push[channel] = channel_push[channel] && !(head_free[channel] && !fifo_valid[channel]);
    assign channel_valid_next[channel] = !head_free[channel] || fifo_valid[channel]
                                         || channel_push[channel];
    assign fifo_count_next[channel] = fifo_count[channel] + FifoCountW'(fifo_push[channel])
                                      - FifoCountW'(fifo_pop[channel]);

    // FIFO behind the head register
    req_flit_t [FifoDepth-1:0] storage;
    logic      [ FifoPtrW-1:0] read_ptr;
    logic      [ FifoPtrW-1:0] write_ptr;

    assign fifo_valid[channel] = fifo_count[channel] != '0;
    assign fifo_flit[channel]  = storage[read_ptr];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_ptr            <= '0;
        write_ptr           <= '0;
        fifo_count[channel] <= '0;
      end else begin
        if (fifo_push[channel]) begin
          write_ptr <= (write_ptr == FifoPtrW'(FifoDepth - 1)) ? '0 : write_ptr + 1'b1;
        end
        if (fifo_pop[channel]) begin
          read_ptr <= (read_ptr == FifoPtrW'(FifoDepth - 1)) ? '0 : read_ptr + 1'b1;
        end
        fifo_count[channel] <= fifo_count_next[channel];
      end
    end

    always_ff @(posedge clk) begin
      if (fifo_push[channel]) begin
        storage[write_ptr] <= net_flit_i;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        channel_valid_o[channel] <= 1'b0;
      end else begin
        channel_valid_o[channel] <= channel_valid_next[channel];
      end
    end

    always_ff @(posedge clk) begin
      if (head_free[channel]) begin
        channel_flit_o[channel] <= fifo_valid[channel] ? fifo_flit[channel] : net_flit_i;
      end
    end

    // Return a credit for every entry that leaves
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        net_credit_o[channel]       <= 1'b0;
        credit_outstanding[channel] <= '0;
      end else begin
        net_credit_o[channel] <= channel_pop[channel];
        credit_outstanding[channel] <= credit_outstanding[channel]
                                       + QueueCountW'(channel_push[channel])
                                       - QueueCountW'(net_credit_o[channel]);
      end
    end
  end

  // The three local ports are ready from registers while the queue holds at most one entry.
  // Requests accepted in one cycle are queued in the order local port, wait, own-rank flit. The
  // request agent queues every own-rank flit older than a wait before it offers the wait, so an
  // own-rank flit accepted with a wait is younger. Every request in the local port merge is older
  // than an offered wait or own-rank flit, because the agent closes the merge for a cycle before
  // it offers either, so those two ports wait until at most one request is left in the merge.
  assign lmem_req_ready_o = local_accept;
  assign wait_ready_o = own_accept;
  assign own_ready_o = own_accept;
  assign port_valid = {own_valid_i && own_accept, wait_valid_i && own_accept, lmem_req_valid_i};
  assign local_push = port_valid & {LocalPorts{local_accept}};

  always_comb begin
    port_entry            = '0;
    port_entry[0].kind    = LocalWarp;
    port_entry[0].payload = PayloadW'(lmem_req_i);
    port_entry[1].kind    = LocalWait;
    port_entry[1].payload = PayloadW'(wait_i);
    port_entry[2].kind    = LocalFlit;
    port_entry[2].payload = PayloadW'(own_flit_i);
  end

  // Pack the offered requests in order. The accept flag gates only the valid flags, so that it
  // does not fan out to the entries' data.
  always_comb begin
    int unsigned position;
    incoming       = '0;
    incoming_valid = '0;
    position       = 0;
    for (int port = 0; port < LocalPorts; port++) begin
      if (port_valid[port]) begin
        incoming[position]       = port_entry[port];
        incoming_valid[position] = local_accept;
        position                 = position + 1;
      end
    end
  end

  // Refill the head from the entries behind it, which only exist while nothing is accepted, or
  // from this cycle's requests. The head's own empty flag, the inverse of its valid, selects the
  // data, so that the valid output drives little else.
  assign local_free = local_empty || local_pop_i;

  always_comb begin
    local_valid_next  = local_valid_o;
    local_head_next   = local_head_o;
    behind_valid_next = behind_valid;
    behind_next       = behind;
    if (behind_valid[0]) begin
      if (local_free) begin
        local_valid_next  = 1'b1;
        local_head_next   = behind[0];
        behind_valid_next = {1'b0, behind_valid[LocalBehind-1:1]};
        behind_next       = {local_entry_t'('0), behind[LocalBehind-1:1]};
      end
    end else if (local_free) begin
      local_valid_next  = incoming_valid[0];
      local_head_next   = incoming[0];
      behind_valid_next = {1'b0, incoming_valid[LocalPorts-1:1]};
      behind_next       = {local_entry_t'('0), incoming[LocalPorts-1:1]};
    end else begin
      behind_valid_next = incoming_valid;
      behind_next       = incoming;
    end
  end

  assign local_count_next = LocalCountW'(local_valid_next) + LocalCountW'($countones(
      behind_valid_next
  ));
  assign local_room = (init_done_i || init_ending_i) && local_count_next <= LocalCountW'(1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      local_valid_o <= 1'b0;
      local_empty   <= 1'b1;
      behind_valid  <= '0;
      local_accept  <= 1'b0;
      own_accept    <= 1'b0;
    end else begin
      local_valid_o <= local_valid_next;
      local_empty   <= !local_valid_next;
      behind_valid  <= behind_valid_next;
      local_accept  <= local_room;
      own_accept    <= local_room && (!lmem_req_behind_i || local_accept);
    end
  end

  // Entries need no reset; the valid flags cover them
  always_ff @(posedge clk) begin
    local_head_o <= local_head_next;
    behind       <= behind_next;
  end

  // Register the empty flag from the next state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      empty <= 1'b1;
    end else begin
      empty <= channel_valid_next == '0 && fifo_count_next[ChannelOrdered] == '0
               && fifo_count_next[ChannelBulk] == '0 && local_count_next == '0;
    end
  end

  assign empty_o = empty;

`ifndef SYNTHESIS
  own_accept_within_local_a :
  assert property (@(posedge clk) disable iff (!rst_n) own_accept |-> local_accept);
  own_after_older_local_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (own_valid_i && own_ready_o) || (wait_valid_i && wait_ready_o) |->
                   !lmem_req_behind_i);
  ingress_no_overflow_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !(fifo_push[ChannelOrdered] && int'(fifo_count[ChannelOrdered]) == FifoDepth
                        && !fifo_pop[ChannelOrdered])
                   && !(fifo_push[ChannelBulk] && int'(fifo_count[ChannelBulk]) == FifoDepth
                        && !fifo_pop[ChannelBulk]));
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
                   !init_done_i |-> channel_pop == '0 && !local_pop_i && local_push == '0);
  empty_flag_inverse_a :
  assert property (@(posedge clk) disable iff (!rst_n) local_empty == !local_valid_o);
  local_pop_valid_a :
  assert property (@(posedge clk) disable iff (!rst_n) local_pop_i |-> local_valid_o);
  behind_only_with_head_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   behind_valid != '0 |-> local_valid_o && !local_accept);
  behind_packed_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (behind_valid & (behind_valid + 1'b1)) == '0);
  channel_head_before_fifo_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !(fifo_valid[ChannelOrdered] && !channel_valid_o[ChannelOrdered])
                   && !(fifo_valid[ChannelBulk] && !channel_valid_o[ChannelBulk]));
  empty_matches_state_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   empty_o == (channel_valid_o == '0 && fifo_count[ChannelOrdered] == '0
                               && fifo_count[ChannelBulk] == '0 && !local_valid_o
                               && behind_valid == '0));
`endif

endmodule
