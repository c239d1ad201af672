// Target response merge

(* keep_hierarchy *)
module imd_target_merge #(
    parameter type         rsp_flit_t = imd_pkg::rsp_flit_t,
    parameter int unsigned Sources    = 3
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic      [Sources-1:0] source_valid_i,
    output logic      [Sources-1:0] source_pop_o,
    input  rsp_flit_t [Sources-1:0] source_flit_i,
    output logic                    rsp_valid_o,
    input  logic                    rsp_ready_i,
    output rsp_flit_t               rsp_flit_o
);

  logic [Sources-1:0] pick;
  logic [Sources-1:0] held;
  logic               stalled;

  // Offer only the held source while the response router refuses, so the offered flit holds still
  imd_rr_arb #(
      .Requesters(Sources)
  ) u_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .request_i(stalled ? held : source_valid_i),
      .advance_i(rsp_valid_o && rsp_ready_i),
      .grant_o  (pick)
  );

  always_comb begin
    rsp_flit_o = '0;
    for (int source = 0; source < Sources; source++) begin
      if (pick[source]) begin
        rsp_flit_o = source_flit_i[source];
      end
    end
  end

  assign rsp_valid_o  = source_valid_i != '0;
  assign source_pop_o = rsp_ready_i ? pick : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stalled <= 1'b0;
      held    <= '0;
    end else begin
      stalled <= rsp_valid_o && !rsp_ready_i;
      held    <= pick;
    end
  end

`ifndef SYNTHESIS
  rsp_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rsp_valid_o && !rsp_ready_i |=> rsp_valid_o && $stable(
      rsp_flit_o
  ));
  held_still_valid_a :
  assert property (@(posedge clk) disable iff (!rst_n) stalled |-> (held & ~source_valid_i) == '0);
  pop_offered_a :
  assert property (@(posedge clk) disable iff (!rst_n) (source_pop_o & ~source_valid_i) == '0);
`endif

endmodule
