// Four-phase L1 handshake responder

module imd_tb_l1
  import imd_order_pkg::*;
  import imd_tb_pkg::*;
#(
    parameter int unsigned Sm = 0,
    parameter bit Invalidate = 1'b0
) (
    input  logic clk,
    input  logic rst_n,
    input  logic req_i,
    output logic ack_o
);

  int unsigned delay;
  int unsigned handshakes;
  longint raised;
  logic req_seen;
  bit clean;

  function automatic string kind();
    return Invalidate ? "invalidate" : "drain";
  endfunction

  // Follow the request after a random delay at each phase. An L1 that keeps its state ignores
  // the block's reset and finishes the handshake it was in.
  always @(posedge clk) begin
    if (!rst_n && !l1_keep_state) begin
      ack_o <= 1'b0;
      delay = 0;
      handshakes = 0;
      req_seen = 1'b0;
    end else begin
      if (req_i && !req_seen) begin
        raised = cycle;
        clean  = !ack_o;
        if (ack_o) begin
          tb_error($sformatf("SM %0d: L1 %s request rose while its acknowledge was still high",
                             Sm, kind()));
        end
        if (order_active && (Invalidate ? device_acquires[Sm] : device_releases[Sm]) == 0) begin
          tb_error($sformatf("SM %0d: L1 %s request raised with no device-scope %s outstanding",
                             Sm, kind(), Invalidate ? "acquire" : "release"));
        end
      end
      req_seen = req_i;
      if (req_i != ack_o) begin
        if (delay == 0) begin
          ack_o <= req_i;
          if (req_i) begin
            l1_handshake_t done;
            handshakes++;
            done.raised  = raised;
            done.acked   = cycle;
            done.lowered = Never;
            done.clean   = clean;
            if (Invalidate) l1_invalidates[Sm].push_back(done);
            else l1_drains[Sm].push_back(done);
          end else if (Invalidate && l1_invalidates[Sm].size() != 0) begin
            l1_invalidates[Sm][$].lowered = cycle;
          end else if (!Invalidate && l1_drains[Sm].size() != 0) begin
            l1_drains[Sm][$].lowered = cycle;
          end
          delay = (l1_delay_max == 0) ? 0 : $urandom_range(l1_delay_max);
          if (req_i && l1_ack_hold[Sm] != 0) delay = l1_ack_hold[Sm];
        end else begin
          delay--;
        end
      end
    end
  end

`ifndef SYNTHESIS
  request_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n) req_i && !ack_o |=> req_i)
  else tb_error("L1 request fell before its acknowledge");
  request_wait_a :
  assert property (@(posedge clk) disable iff (!rst_n) !req_i && ack_o |=> !req_i)
  else tb_error("L1 request rose before the acknowledge fell");
`endif

endmodule
