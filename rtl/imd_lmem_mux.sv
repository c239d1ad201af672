// Local port merge

module imd_lmem_mux #(
  parameter type         lmem_req_t  = imd_pkg::lmem_req_t,
  parameter type         lmem_read_t = imd_pkg::lmem_read_t,
  parameter type         lmem_rsp_t = imd_pkg::lmem_rsp_t,
  parameter int unsigned Pending     = imd_pkg::LocalPending
) (
  input  logic      clk,
  input  logic      rst_n,
  // Take SM requests from the cycle after the target has finished its sweep
  input  logic      enable_i,
  // Hold both requesters while an own-rank flit is between the ports
  input  logic      hold_i,
  // SM local port
  input  logic      sm_req_valid_i,
  output logic      sm_req_ready_o,
  input  lmem_req_t sm_req_i,
  output logic      sm_write_o,
  output logic      sm_rsp_valid_o,
  input  logic      sm_rsp_ready_i,
  output lmem_rsp_t sm_rsp_o,
  // Bulk engine packet reads; the engine reserves space, so it takes every response at once
  input  logic      bulk_req_valid_i,
  output logic      bulk_req_ready_o,
  input  lmem_read_t bulk_req_i,
  output logic      bulk_rsp_valid_o,
  output lmem_rsp_t bulk_rsp_o,
  // Target local port
  output logic      target_req_valid_o,
  input  logic      target_req_ready_i,
  output lmem_req_t target_req_o,
  output logic      target_req_behind_o,
  input  logic      target_rsp_valid_i,
  output logic      target_rsp_ready_o,
  input  lmem_rsp_t target_rsp_i
);

  localparam int unsigned CountW = $clog2(Pending + 1);
  localparam int unsigned Lanes = $bits(sm_req_i.active);
  localparam int unsigned WordW = $bits(bulk_req_i.start);
  localparam int unsigned LanesPerChunk = Lanes / $bits(bulk_req_i.chunks);

  typedef struct packed {
    logic      bulk;
    lmem_rsp_t rsp;
  } owned_rsp_t;

  logic              enable_q;
  logic              bulk_turn_q;
  logic              sm_valid;
  logic              sm_take;
  logic              bulk_take;
  logic              accept;
  logic              open;
  logic              out_ready;
  lmem_req_t         bulk_req;
  lmem_req_t         merged;
  logic              owner_ready;
  logic              owner_valid;
  logic              owner_bulk;
  logic [CountW-1:0] owner_count;
  logic              target_take;
  logic              rsp_valid;
  logic              rsp_ready;
  owned_rsp_t        rsp_entry;
  logic [1:0]        out_count;
  logic [1:0]        rsp_count;

  // Expand a packet read into a warp request of consecutive words
  always_comb begin
    bulk_req = '0;
    bulk_req.write = 1'b0;
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      bulk_req.active[lane]  = bulk_req_i.chunks[lane/LanesPerChunk];
      bulk_req.word[lane]    = bulk_req_i.start + WordW'(lane);
      bulk_req.byte_en[lane] = 4'hf;
    end
  end

  // Offer the port to one requester per cycle, chosen by a register, so neither ready depends
  // on the other requester's valid. The own-rank hold stays a gate in the same cycle, because a
  // local request taken under it could pass an own-rank flit on its way to the local queue.
  assign open = !hold_i && owner_ready && out_ready;
  assign sm_req_ready_o = enable_q && open && !bulk_turn_q;
  assign bulk_req_ready_o = open && bulk_turn_q;
  assign sm_valid = enable_q && sm_req_valid_i;
  assign sm_take = sm_valid && sm_req_ready_o;
  assign bulk_take = bulk_req_valid_i && bulk_req_ready_o;
  assign accept = sm_take || bulk_take;
  assign merged = bulk_turn_q ? bulk_req : sm_req_i;

  // Pass the turn to a waiting requester once the holder has been served or asks for nothing,
  // and give it back to the SM when the bulk engine stops asking
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q    <= 1'b0;
      bulk_turn_q <= 1'b0;
    end else begin
      enable_q <= enable_i;
      if (bulk_turn_q) begin
        bulk_turn_q <= bulk_req_valid_i && !(bulk_take && sm_valid);
      end else begin
        bulk_turn_q <= bulk_req_valid_i && (sm_take || !sm_valid);
      end
    end
  end

  // Register the request toward the target, with a second entry so the ready is registered too
  imd_fifo #(
    .entry_t(lmem_req_t),
    .Depth(2)
  ) u_out (
    .clk(clk),
    .rst_n(rst_n),
    .push_valid_i(accept),
    .push_ready_o(out_ready),
    .push_data_i(merged),
    .pop_valid_o(target_req_valid_o),
    .pop_ready_i(target_req_ready_i),
    .pop_data_o(target_req_o),
    .count_o(out_count)
  );

  // Report each local write to the scope unit one cycle after it is taken. The target performs
  // it several cycles later, and a fence issued behind it takes longer to reach the scope unit.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sm_write_o <= 1'b0;
    end else begin
      sm_write_o <= sm_take && sm_req_i.write;
    end
  end

  // Remember the owner of every accepted request
  imd_fifo #(
    .entry_t(logic),
    .Depth(Pending)
  ) u_owner (
    .clk(clk),
    .rst_n(rst_n),
    .push_valid_i(accept),
    .push_ready_o(owner_ready),
    .push_data_i(bulk_turn_q),
    .pop_valid_o(owner_valid),
    .pop_ready_i(target_take),
    .pop_data_o(owner_bulk),
    .count_o(owner_count)
  );

  // Register each response with its owner, in acceptance order, so that both response valids
  // and the target's ready leave flops
  assign target_take = target_rsp_valid_i && target_rsp_ready_o;

  imd_fifo #(
    .entry_t(owned_rsp_t),
    .Depth(2)
  ) u_rsp (
    .clk(clk),
    .rst_n(rst_n),
    .push_valid_i(target_take),
    .push_ready_o(target_rsp_ready_o),
    .push_data_i({owner_bulk, target_rsp_i}),
    .pop_valid_o(rsp_valid),
    .pop_ready_i(rsp_ready),
    .pop_data_o(rsp_entry),
    .count_o(rsp_count)
  );

  // Tell the target that a second request waits behind the one offered. The target takes an
  // own-rank flit or a wait only while none does, so the flit follows every request queued here.
  assign target_req_behind_o = (out_count > 2'd1);

  // Steer the responses; the bulk engine takes every response at once
  assign sm_rsp_valid_o = rsp_valid && !rsp_entry.bulk;
  assign sm_rsp_o = rsp_entry.rsp;
  assign bulk_rsp_valid_o = rsp_valid && rsp_entry.bulk;
  assign bulk_rsp_o = rsp_entry.rsp;
  assign rsp_ready = rsp_entry.bulk || sm_rsp_ready_i;

  logic unused_rsp_count;
  assign unused_rsp_count = ^rsp_count;

`ifndef SYNTHESIS
  behind_only_with_request_a :
  assert property (@(posedge clk) disable iff (!rst_n) target_req_behind_o |-> target_req_valid_o);
  owner_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) target_rsp_valid_i |-> owner_valid);
  no_grant_while_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   hold_i |-> !sm_req_ready_o && !bulk_req_ready_o);
  one_grant_a :
  assert property (@(posedge clk) disable iff (!rst_n) !(sm_req_ready_o && bulk_req_ready_o));
  bulk_held_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   bulk_req_valid_i && !bulk_req_ready_o |=> bulk_req_valid_i);
  owner_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n) int'(owner_count) <= int'(Pending));
  no_sm_before_enable_a :
  assert property (@(posedge clk) disable iff (!rst_n) sm_req_ready_o |-> enable_i);
  sm_rsp_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   sm_rsp_valid_o && !sm_rsp_ready_i |=> sm_rsp_valid_o && $stable(sm_rsp_o));
  turn_to_waiting_sm_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   bulk_turn_q && sm_valid && (bulk_take || !bulk_req_valid_i) |=> !bulk_turn_q);
  turn_back_to_sm_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   bulk_turn_q && !bulk_req_valid_i |=> !bulk_turn_q);
  turn_to_waiting_bulk_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !bulk_turn_q && bulk_req_valid_i && (sm_take || !sm_valid) |=> bulk_turn_q);
`endif

endmodule
