// Request send stage

(* keep_hierarchy *)
module imd_req_send
  import imd_pkg::*;
#(
    parameter type req_flit_t = imd_pkg::req_flit_t,
    parameter type rsp_flit_t = imd_pkg::rsp_flit_t,
    parameter int unsigned Depth = 4,
    localparam int unsigned CountW = $clog2(Depth + 1),
    localparam int unsigned OwnW = $clog2(Depth + 2)
) (
    input  logic                        clk,
    input  logic                        rst_n,
    // Coalesced flits in program order
    input  logic                        push_valid_i,
    input  logic                        push_own_i,
    input  logic                        push_write_i,
    input  logic      [        SmW-1:0] push_dest_i,
    input  req_flit_t                   push_flit_i,
    output logic                        room_o,
    output logic                        drained_o,
    output logic                        idle_o,
    output logic                        own_inside_o,
    // Exit hold
    input  logic      [     MaxSms-1:0] hold_dest_i,
    // Bulk channel from the bulk engine
    input  logic                        bulk_valid_i,
    output logic                        bulk_ready_o,
    input  req_flit_t                   bulk_flit_i,
    // Request link into the router
    output logic                        link_valid_o,
    output logic                        link_channel_o,
    output req_flit_t                   link_flit_o,
    input  logic      [ReqChannels-1:0] link_credit_i,
    // Own-rank flits into the local queue
    output logic                        own_valid_o,
    input  logic                        own_ready_i,
    output req_flit_t                   own_flit_o,
    // Responses, for the count of requests in flight
    input  logic                        rsp_valid_i,
    input  rsp_flit_t                   rsp_flit_i,
    // Writes sent and destinations with requests in flight
    output logic                        write_sent_o,
    output logic      [        SmW-1:0] write_sent_dest_o,
    output logic                        write_sent_epoch_o,
    output logic      [     MaxSms-1:0] busy_dest_o
);

  localparam int unsigned CreditW = $clog2(RouterInDepth + 1);
  localparam int unsigned FlightW = $clog2(MaxTrackers + 1);

  typedef struct packed {
    logic           own;
    logic           write;
    logic [SmW-1:0] dest;
    req_flit_t      flit;
  } entry_t;

  entry_t                  push_entry;
  entry_t                  queue_head;
  entry_t                  head;
  logic                    queue_valid;
  logic                    queue_push;
  logic                    queue_push_ready;
  logic                    queue_pop;
  logic      [ CountW-1:0] queue_count;
  logic                    head_valid;
  logic                    head_held;

  logic      [CreditW-1:0] ordered_credits;
  logic      [CreditW-1:0] bulk_credits;
  logic      [CreditW-1:0] bulk_credits_next;
  logic                    ordered_open;
  logic                    send_ordered;
  logic                    send_bulk;
  logic                    send_own;
  logic                    ordered_blocked;
  logic                    own_free;
  logic                    take;
  logic                    bulk_turn_q;

  logic                    own_valid_q;
  req_flit_t               own_flit_q;
  logic      [   OwnW-1:0] own_count_q;

  // Queue behind the send registers
  assign push_entry = '{
          own: push_own_i,
          write: push_write_i,
          dest: push_dest_i,
          flit: push_flit_i
      };

  imd_fifo #(
      .entry_t(entry_t),
      .Depth  (Depth)
  ) u_queue (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_valid_i(queue_push),
      .push_ready_o(queue_push_ready),
      .push_data_i (push_entry),
      .pop_valid_o (queue_valid),
      .pop_ready_i (queue_pop),
      .pop_data_o  (queue_head),
      .count_o     (queue_count)
  );

  // Take the oldest flit, passing an empty queue
  assign head_valid = queue_valid || push_valid_i;
  assign head = queue_valid ? queue_head : push_entry;
  assign head_held = hold_dest_i[head.dest];

  // Pick the link user. The bulk engine sees its turn as a register, so its ready never waits on
  // this cycle's flits, and the ordered channel takes the link whenever bulk leaves it unused.
  assign ordered_open = (ordered_credits != '0);
  assign send_bulk = bulk_valid_i && bulk_turn_q;
  assign send_ordered = head_valid && !head.own && !head_held && ordered_open && !send_bulk;
  assign ordered_blocked = head_valid && !head.own && !head_held && ordered_open && send_bulk;
  assign own_free = !own_valid_q || own_ready_i;
  assign send_own = head_valid && head.own && !head_held && own_free;
  assign take = send_ordered || send_own;

  assign queue_pop = queue_valid && take;
  assign queue_push = push_valid_i && (queue_valid || !take);

  // Count link credits per channel
  assign bulk_credits_next = bulk_credits - CreditW'(send_bulk) +
      CreditW'(link_credit_i[ChannelBulk]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ordered_credits <= CreditW'(RouterInDepth);
      bulk_credits    <= CreditW'(RouterInDepth);
      bulk_turn_q     <= 1'b0;
    end else begin
      ordered_credits <= ordered_credits - CreditW'(send_ordered) +
          CreditW'(link_credit_i[ChannelOrdered]);
      bulk_credits <= bulk_credits_next;
      bulk_turn_q <= (bulk_credits_next != '0) && !ordered_blocked;
    end
  end

  assign bulk_ready_o = bulk_turn_q;

  // Register the link
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_valid_o   <= 1'b0;
      link_channel_o <= 1'(ChannelOrdered);
      link_flit_o    <= '0;
    end else begin
      link_valid_o <= send_ordered || send_bulk;
      if (send_bulk) begin
        link_channel_o <= 1'(ChannelBulk);
        link_flit_o    <= bulk_flit_i;
      end else if (send_ordered) begin
        link_channel_o <= 1'(ChannelOrdered);
        link_flit_o    <= head.flit;
      end
    end
  end

  // Register own-rank flits toward the local queue
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own_valid_q <= 1'b0;
      own_flit_q  <= '0;
    end else if (own_free) begin
      own_valid_q <= send_own;
      if (send_own) begin
        own_flit_q <= head.flit;
      end
    end
  end

  assign own_valid_o = own_valid_q;
  assign own_flit_o  = own_flit_q;

  // Count own-rank flits from the push to the local queue
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own_count_q <= '0;
    end else begin
      own_count_q <= own_count_q + OwnW'(push_valid_i && push_own_i) -
          OwnW'(own_valid_q && own_ready_i);
    end
  end

  assign own_inside_o = (own_count_q != '0);
  assign drained_o = (queue_count == '0) && !own_valid_q;

  // Register idle for the agent's idle flag
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_o <= 1'b0;
    end else begin
      idle_o <= drained_o;
    end
  end

  // Register the coalescer's room from the next count. It leaves room for the flit in the
  // gather register and one more.
  logic [CountW-1:0] queue_count_next;

  assign queue_count_next = queue_count + CountW'(queue_push) - CountW'(queue_pop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      room_o <= 1'b1;
    end else begin
      room_o <= (queue_count_next <= CountW'(Depth - 2));
    end
  end

  // Report injected writes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_sent_o       <= 1'b0;
      write_sent_dest_o  <= '0;
      write_sent_epoch_o <= 1'b0;
    end else begin
      write_sent_o       <= take && head.write;
      write_sent_dest_o  <= head.dest;
      write_sent_epoch_o <= head.flit.epoch;
    end
  end

  // Count requests in flight per destination, from sending to response
  logic [MaxSms-1:0][FlightW-1:0] in_flight;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight   <= '0;
      busy_dest_o <= '0;
    end else begin
      for (int dest = 0; dest < MaxSms; dest++) begin
        logic going;
        logic answered;
        going = take && (head.dest == SmW'(dest));
        answered = rsp_valid_i && (rsp_flit_i.kind != RspBulkAck) &&
            (rsp_flit_i.source == SmW'(dest));
        in_flight[dest] <= in_flight[dest] + FlightW'(going) - FlightW'(answered);
        busy_dest_o[dest] <= (in_flight[dest] != '0) || going ||
            (head_valid && head.own && (head.dest == SmW'(dest)));
      end
    end
  end

  // Leave the response fields that name no destination
  logic unused_rsp;
  assign unused_rsp = ^{rsp_flit_i.dest, rsp_flit_i.tag, rsp_flit_i.status, rsp_flit_i.poison,
                        rsp_flit_i.epoch, rsp_flit_i.copy, rsp_flit_i.data};

`ifndef SYNTHESIS
  push_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) queue_push |-> queue_push_ready);
  one_link_user_a :
  assert property (@(posedge clk) disable iff (!rst_n) !(send_ordered && send_bulk));
  bulk_credit_held_a :
  assert property (@(posedge clk) disable iff (!rst_n) send_bulk |-> bulk_credits != '0);
  ordered_credit_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n) ordered_credits <= CreditW'(RouterInDepth));
  bulk_credit_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n) bulk_credits <= CreditW'(RouterInDepth));
  own_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   own_valid_o && !own_ready_i |=> own_valid_o && $stable(
      own_flit_o
  ));
  own_count_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n) own_count_q <= OwnW'(Depth + 1));
  held_not_sent_a :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> !hold_dest_i[head.dest]);
  room_matches_count_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   room_o == (queue_count <= CountW'(Depth - 2)));
  in_flight_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rsp_valid_i && (rsp_flit_i.kind != RspBulkAck) |->
                   in_flight[rsp_flit_i.source] != '0);
`endif

endmodule
