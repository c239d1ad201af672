// Four-phase L1 handshake responder

module imd_tb_l1
  import imd_tb_pkg::*;
(
    input  logic clk,
    input  logic rst_n,
    input  logic req_i,
    output logic ack_o
);

  int unsigned delay;
  int unsigned handshakes;

  // Follow the request after a random delay at each phase
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_o <= 1'b0;
      delay = 0;
      handshakes = 0;
    end else if (req_i != ack_o) begin
      if (delay == 0) begin
        ack_o <= req_i;
        if (req_i) handshakes++;
        delay = (l1_delay_max == 0) ? 0 : $urandom_range(l1_delay_max);
      end else begin
        delay--;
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
