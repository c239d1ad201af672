// Side completion merge

(* keep_hierarchy *)
module imd_req_done
  import imd_pkg::*;
  import imd_req_pkg::*;
#(
    parameter type wrsp_t = imd_pkg::wrsp_t
) (
    input  logic                  clk,
    input  logic                  rst_n,
    // Completions of the scope, barrier and bulk units
    input  logic  [SideUnits-1:0] done_valid_i,
    output logic  [SideUnits-1:0] done_ready_o,
    input  wrsp_t [SideUnits-1:0] done_i,
    // Merged completions toward the response port
    output logic                  merged_valid_o,
    input  logic                  merged_ready_i,
    output wrsp_t                 merged_o,
    output logic                  idle_o
);

  // A completion is one beat without data, and every lane takes its status, so only these
  // fields are kept
  typedef struct packed {
    op_e              op;
    logic [WarpW-1:0] warp;
    logic [Warps-1:0] warp_mask;
    status_e          status;
  } done_t;

  logic  [SideUnits-1:0]      pending;
  logic  [SideUnits-1:0]      grant;
  logic  [SideUnits-1:0]      pop;
  logic  [SideUnits-1:0]      room;
  logic  [SideUnits-1:0]      push;
  logic  [SideUnits-1:0]      taken;
  logic  [SideUnits-1:0]      arrive;
  logic  [SideUnits-1:0]      offer;
  done_t [SideUnits-1:0]      entry;
  done_t [SideUnits-1:0]      head;
  done_t                      picked;
  logic  [SideUnits-1:0][1:0] count;

  // Queue each unit's completions behind a registered ready. A completion that finds its queue
  // empty is offered at once and queued only if it is not taken, so the merge adds no cycle.
  for (genvar unit = 0; unit < SideUnits; unit++) begin : g_unit
    assign entry[unit] = '{
            op: done_i[unit].op,
            warp: done_i[unit].warp,
            warp_mask: done_i[unit].warp_mask,
            status: done_i[unit].status
        };
    assign arrive[unit] = done_valid_i[unit] && done_ready_o[unit];
    assign offer[unit] = pending[unit] || arrive[unit];
    assign taken[unit] = grant[unit] && merged_ready_i;
    assign pop[unit] = taken[unit] && pending[unit];
    assign push[unit] = arrive[unit] && !(taken[unit] && !pending[unit]);

    // Register the ready from the count the queue will hold
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        done_ready_o[unit] <= 1'b1;
      end else begin
        done_ready_o[unit] <= (count[unit] + 2'(push[unit]) - 2'(pop[unit])) != 2'd2;
      end
    end

    imd_fifo #(
        .entry_t(done_t),
        .Depth  (2)
    ) u_queue (
        .clk         (clk),
        .rst_n       (rst_n),
        .push_valid_i(push[unit]),
        .push_ready_o(room[unit]),
        .push_data_i (entry[unit]),
        .pop_valid_o (pending[unit]),
        .pop_ready_i (pop[unit]),
        .pop_data_o  (head[unit]),
        .count_o     (count[unit])
    );
  end

  // Merge round-robin
  imd_rr_arb #(
      .Requesters(SideUnits)
  ) u_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .request_i(offer),
      .advance_i(merged_valid_o && merged_ready_i),
      .grant_o  (grant)
  );

  always_comb begin
    picked = '0;
    for (int unit = 0; unit < SideUnits; unit++) begin
      if (grant[unit]) begin
        picked = pending[unit] ? head[unit] : entry[unit];
      end
    end
    merged_o             = '0;
    merged_o.op          = picked.op;
    merged_o.warp        = picked.warp;
    merged_o.warp_mask   = picked.warp_mask;
    merged_o.status      = picked.status;
    merged_o.lane_status = {Lanes{picked.status}};
    merged_o.last        = 1'b1;
  end

  assign merged_valid_o = (offer != '0);
  // Register idle for the agent's idle flag
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_o <= 1'b0;
    end else begin
      idle_o <= (count == '0);
    end
  end

`ifndef SYNTHESIS
  for (genvar unit = 0; unit < SideUnits; unit++) begin : g_unit_a
    done_shape_a :
    assert property (@(posedge clk) disable iff (!rst_n)
                     done_valid_i[unit] |-> done_i[unit].last && (done_i[unit].beat == '0) &&
                     (done_i[unit].data == '0));
    done_stable_a :
    assert property (@(posedge clk) disable iff (!rst_n)
                     done_valid_i[unit] && !done_ready_o[unit] |=> done_valid_i[unit]);
  end
  ready_is_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) done_ready_o == room);
  merged_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   merged_valid_o && !merged_ready_i |=> merged_valid_o);
`endif

endmodule
