// Local shared-memory bus-functional model

module imd_tb_lmem
  import imd_pkg::*;
  import imd_ref_pkg::*;
  import imd_tb_pkg::*;
#(
    parameter int unsigned Sm = 0
) (
    input  logic      clk,
    input  logic      rst_n,
    output logic      lmem_req_valid_o,
    input  logic      lmem_req_ready_i,
    output lmem_req_t lmem_req_o,
    input  logic      lmem_rsp_valid_i,
    output logic      lmem_rsp_ready_o,
    input  lmem_rsp_t lmem_rsp_i
);

  int unsigned gap;

  // Present requests with random gaps
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lmem_req_valid_o <= 1'b0;
      lmem_req_o       <= '0;
      lmem_busy[Sm] = 1'b0;
      gap = 0;
    end else begin
      automatic bit busy = lmem_req_valid_o;

      // Retire an accepted request
      if (lmem_req_valid_o && lmem_req_ready_i) begin
        lmem_event_t event_entry;
        event_entry.sm  = SmW'(Sm);
        event_entry.req = lmem_req_o;
        lmem_events.push_back(event_entry);
        busy = 1'b0;
        gap  = lmem_gap_min[Sm];
        if (lmem_gap_max[Sm] > lmem_gap_min[Sm]) begin
          gap = $urandom_range(lmem_gap_max[Sm], lmem_gap_min[Sm]);
        end
      end

      // Take the next request
      if (!busy) begin
        if (gap > 0) begin
          gap--;
        end else if (lmem_q[Sm].size() != 0) begin
          lmem_req_o <= lmem_q[Sm].pop_front();
          busy = 1'b1;
        end
      end
      lmem_req_valid_o <= busy;
      lmem_busy[Sm] = busy;
    end
  end

  // Take responses with random backpressure
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lmem_rsp_ready_o <= 1'b0;
    end else begin
      if (lmem_rsp_valid_i && lmem_rsp_ready_o) begin
        lrsp_event_t event_entry;
        event_entry.sm  = SmW'(Sm);
        event_entry.rsp = lmem_rsp_i;
        lrsp_events.push_back(event_entry);
      end
      lmem_rsp_ready_o <= ($urandom_range(99) < lmem_rsp_ready_pct[Sm]);
    end
  end

`ifndef SYNTHESIS
  lmem_rsp_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   lmem_rsp_valid_i && !lmem_rsp_ready_o |=> lmem_rsp_valid_i && $stable(
      lmem_rsp_i
  ))
  else tb_error($sformatf("SM %0d: local response changed before it was taken", Sm));
  reset_quiet_a :
  assert property (@(posedge clk) !rst_n |-> !lmem_req_ready_i && !lmem_rsp_valid_i)
  else tb_error($sformatf("SM %0d: local port active during reset", Sm));
`endif

endmodule
