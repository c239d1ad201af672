// Target local port responses

module imd_target_lrsp
  import imd_pkg::*;
  import imd_target_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault,
    parameter type lmem_rsp_t = imd_pkg::lmem_rsp_t,
    parameter type adone_t = imd_target_pkg::adone_t,
    localparam int unsigned Banks = Cfg.banks,
    localparam int unsigned BankW = $clog2(Banks)
) (
    input  logic                             clk,
    input  logic                             rst_n,
    // Allocation when a warp is loaded
    output logic                             ready_o,
    output logic      [SlotW-1:0]            alloc_slot_o,
    input  logic                             alloc_i,
    input  logic      [Lanes-1:0]            alloc_range_i,
    input  logic      [Lanes-1:0]            alloc_wait_i,
    input  logic      [Lanes-1:0][LaneW-1:0] alloc_leader_i,
    // Head retirement
    input  logic                             retire_i,
    input  logic      [SlotW-1:0]            retire_slot_i,
    // Lanes read this cycle, data one cycle later
    input  logic      [Lanes-1:0]            read_lanes_i,
    input  logic      [Lanes-1:0][BankW-1:0] lane_banks_i,
    input  logic      [SlotW-1:0]            read_slot_i,
    input  logic      [Banks-1:0][     31:0] bank_data_i,
    input  logic      [Banks-1:0]            bank_poison_i,
    // Merge completions
    input  logic                             done_valid_i,
    input  adone_t                           done_i,
    // Response out
    output logic                             rsp_valid_o,
    input  logic                             rsp_ready_i,
    output lmem_rsp_t                        rsp_o,
    output logic                             empty_o
);

  localparam int unsigned Slots = LocalSlots;
  localparam int unsigned CountW = $clog2(Slots + 1);

  // Slot state
  logic [ Slots-1:0]                       busy;
  logic [ Slots-1:0]                       retired;
  logic [ Slots-1:0][Lanes-1:0]            waiting;
  logic [ Slots-1:0][Lanes-1:0]            range_err;
  logic [ Slots-1:0][Lanes-1:0]            poison;
  logic [ Slots-1:0][Lanes-1:0][     31:0] data;
  logic [ Slots-1:0][Lanes-1:0][LaneW-1:0] leader;
  logic [ SlotW-1:0]                       alloc_ptr;
  logic [ SlotW-1:0]                       drain_ptr;
  logic [CountW-1:0]                       count;
  logic                                    pop;

  // Read return registered for one cycle
  logic                                    capture_valid;
  logic [ Lanes-1:0]                       capture_lanes;
  logic [ Lanes-1:0][BankW-1:0]            capture_banks;
  logic [ SlotW-1:0]                       capture_slot;
  logic                                    done_here;

  // A slot drained this cycle can be allocated again at once
  assign ready_o = (count != CountW'(Slots)) || pop;
  assign alloc_slot_o = alloc_ptr;
  assign empty_o = (count == '0);
  assign done_here = done_valid_i && done_i.source == SrcLocal;
  assign pop = rsp_valid_o && rsp_ready_i;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_valid <= 1'b0;
    end else begin
      capture_valid <= (read_lanes_i != '0);
    end
  end

  always_ff @(posedge clk) begin
    if (read_lanes_i != '0) begin
      capture_lanes <= read_lanes_i;
      capture_banks <= lane_banks_i;
      capture_slot  <= read_slot_i;
    end
  end

  // Allocate, fill and drain in order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy      <= '0;
      retired   <= '0;
      waiting   <= '0;
      alloc_ptr <= '0;
      drain_ptr <= '0;
      count     <= '0;
    end else begin
      if (pop) begin
        busy[drain_ptr] <= 1'b0;
        drain_ptr       <= (drain_ptr == SlotW'(Slots - 1)) ? '0 : drain_ptr + 1'b1;
      end
      if (alloc_i) begin
        busy[alloc_ptr]    <= 1'b1;
        retired[alloc_ptr] <= 1'b0;
        waiting[alloc_ptr] <= alloc_wait_i;
        alloc_ptr          <= (alloc_ptr == SlotW'(Slots - 1)) ? '0 : alloc_ptr + 1'b1;
      end
      if (retire_i) begin
        retired[retire_slot_i] <= 1'b1;
      end
      if (capture_valid) begin
        waiting[capture_slot] <= waiting[capture_slot] & ~capture_lanes;
      end
      if (done_here) begin
        waiting[done_i.slot][done_i.lane] <= 1'b0;
      end
      count <= count + CountW'(alloc_i) - CountW'(pop);
    end
  end

  // Data and poison need no reset; allocation clears them
  always_ff @(posedge clk) begin
    if (alloc_i) begin
      range_err[alloc_ptr] <= alloc_range_i;
      poison[alloc_ptr]    <= '0;
      data[alloc_ptr]      <= '0;
      leader[alloc_ptr]    <= alloc_leader_i;
    end
    if (capture_valid) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        if (capture_lanes[lane]) begin
          data[capture_slot][lane]   <= bank_data_i[capture_banks[lane]];
          poison[capture_slot][lane] <= bank_poison_i[capture_banks[lane]];
        end
      end
    end
    // A merge stands for every lane of its word
    if (done_here) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        if (leader[done_i.slot][lane] == done_i.lane) begin
          poison[done_i.slot][lane] <= done_i.poison;
        end
      end
    end
  end

  // A merge completion carries no data
  logic unused_done_fields;
  assign unused_done_fields = ^{done_i.kind, done_i.wide, done_i.words, done_i.old};

  // Answer in order once complete
  assign rsp_valid_o = busy[drain_ptr] && retired[drain_ptr] && waiting[drain_ptr] == '0;

  always_comb begin
    rsp_o           = '0;
    rsp_o.range_err = range_err[drain_ptr];
    rsp_o.poison    = poison[drain_ptr];
    rsp_o.data      = data[drain_ptr];
  end

`ifndef SYNTHESIS
  no_alloc_when_full_a :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_i |-> ready_o);
  retire_busy_slot_a :
  assert property (@(posedge clk) disable iff (!rst_n) retire_i |-> busy[retire_slot_i]);
  capture_busy_slot_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   capture_valid |-> busy[capture_slot]
                                     && (waiting[capture_slot] & capture_lanes) == capture_lanes);
  done_busy_slot_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   done_here |-> busy[done_i.slot] && waiting[done_i.slot][done_i.lane]);
  response_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rsp_valid_o && !rsp_ready_i |=> rsp_valid_o && $stable(
      rsp_o
  ));
`endif

endmodule
