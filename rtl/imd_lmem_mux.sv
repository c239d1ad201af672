// Local port merge

module imd_lmem_mux #(
  parameter type         lmem_req_t  = imd_pkg::lmem_req_t,
  parameter type         lmem_read_t = imd_pkg::lmem_read_t,
  parameter type         lmem_rsp_t = imd_pkg::lmem_rsp_t,
  parameter int unsigned Pending    = 8
) (
  input  logic      clk,
  input  logic      rst_n,
  // Take SM requests once the target has finished its sweep, in the cycle its own ready rises
  input  logic      enable_i,
  // Hold both requesters while an own-rank flit is between the ports
  input  logic      hold_i,
  // SM local port
  input  logic      sm_req_valid_i,
  output logic      sm_req_ready_o,
  input  lmem_req_t sm_req_i,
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
  input  logic      target_rsp_valid_i,
  output logic      target_rsp_ready_o,
  input  lmem_rsp_t target_rsp_i
);

  localparam int unsigned CountW = $clog2(Pending + 1);
  localparam int unsigned Lanes = $bits(sm_req_i.active);
  localparam int unsigned WordW = $bits(bulk_req_i.start);
  localparam int unsigned LanesPerChunk = Lanes / $bits(bulk_req_i.chunks);

  logic [1:0]        grant;
  logic              take_bulk;
  logic              open;
  logic              accept;
  logic              out_ready;
  logic              sm_valid;
  lmem_req_t         bulk_req;
  lmem_req_t         merged;
  logic              owner_ready;
  logic              owner_valid;
  logic              owner_bulk;
  logic [CountW-1:0] owner_count;
  logic              rsp_pop;
  logic [1:0]        out_count;

  // Pick a requester, rotating when both wait
  imd_rr_arb #(
      .Requesters(2)
  ) u_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .request_i({bulk_req_valid_i, sm_valid}),
      .advance_i(accept && sm_valid && bulk_req_valid_i),
      .grant_o  (grant)
  );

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

  assign open = !hold_i && owner_ready && out_ready;
  assign take_bulk = grant[1];
  assign merged = take_bulk ? bulk_req : sm_req_i;
  assign sm_valid = enable_i && sm_req_valid_i;
  assign accept = open && (sm_valid || bulk_req_valid_i);
  assign sm_req_ready_o = enable_i && open && !take_bulk;
  assign bulk_req_ready_o = open && take_bulk;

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

  // The SM side is ready whenever the bulk side is not taken, so its own grant goes unread
  logic unused_sm_grant;
  assign unused_sm_grant = ^{grant[0], out_count};

  // Remember the owner of every accepted request
  imd_fifo #(
    .entry_t(logic),
    .Depth(Pending)
  ) u_owner (
    .clk(clk),
    .rst_n(rst_n),
    .push_valid_i(accept),
    .push_ready_o(owner_ready),
    .push_data_i(take_bulk),
    .pop_valid_o(owner_valid),
    .pop_ready_i(rsp_pop),
    .pop_data_o(owner_bulk),
    .count_o(owner_count)
  );

  // Steer responses in acceptance order
  assign sm_rsp_valid_o = target_rsp_valid_i && !owner_bulk;
  assign sm_rsp_o = target_rsp_i;
  assign bulk_rsp_valid_o = target_rsp_valid_i && owner_bulk;
  assign bulk_rsp_o = target_rsp_i;
  assign target_rsp_ready_o = owner_bulk || sm_rsp_ready_i;
  assign rsp_pop = target_rsp_valid_i && target_rsp_ready_o;

`ifndef SYNTHESIS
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
`endif

endmodule
