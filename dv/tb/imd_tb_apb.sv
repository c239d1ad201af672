// APB4 host bus-functional model

module imd_tb_apb
  import imd_pkg::*;
  import imd_tb_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
    output logic                psel_o,
    output logic                penable_o,
    output logic                pwrite_o,
    output logic [ApbAddrW-1:0] paddr_o,
    output logic [        31:0] pwdata_o,
    output logic [         3:0] pstrb_o,
    output logic [         2:0] pprot_o,
    input  logic [        31:0] prdata_i,
    input  logic                pready_i,
    input  logic                pslverr_i
);

  typedef enum int {
    Idle,
    Setup,
    Access
  } phase_e;

  phase_e      phase;
  apb_req_t    current;
  int unsigned waits;

  // Serve queued transfers: setup phase, then access phases until ready
  always @(posedge clk) begin
    case (phase)
      Setup: begin
        penable_o <= 1'b1;
        phase = Access;
      end
      Access: begin
        if (pready_i) begin
          apb_rsp_t rsp;
          rsp.data  = prdata_i;
          rsp.error = pslverr_i;
          apb_rsp_q.push_back(rsp);
          if (verbose) begin
            $display("[%0d] APB %s %h %h%s", cycle, current.write ? "write" : "read", current.addr,
                     current.write ? current.data : prdata_i, pslverr_i ? " pslverr" : "");
          end
          apb_done++;
          psel_o    <= 1'b0;
          penable_o <= 1'b0;
          phase = Idle;
        end else begin
          waits++;
          if (waits == 16) tb_error($sformatf("APB access to %h never ready", current.addr));
        end
      end
      default: ;
    endcase
    if (phase == Idle && apb_req_q.size() != 0 && rst_n) begin
      current = apb_req_q.pop_front();
      psel_o    <= 1'b1;
      penable_o <= 1'b0;
      pwrite_o  <= current.write;
      paddr_o   <= current.addr;
      pwdata_o  <= current.write ? current.data : 32'($urandom);
      pstrb_o   <= current.write ? current.strb : 4'h0;
      pprot_o   <= 3'($urandom);
      waits = 0;
      phase = Setup;
    end
  end

  initial begin
    phase     = Idle;
    psel_o    = 1'b0;
    penable_o = 1'b0;
    pwrite_o  = 1'b0;
    paddr_o   = '0;
    pwdata_o  = '0;
    pstrb_o   = '0;
    pprot_o   = '0;
  end

endmodule
