// Target response slots for one flit queue

module imd_target_rsp
  import imd_pkg::*;
  import imd_target_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault,
    parameter type rsp_flit_t = imd_pkg::rsp_flit_t,
    parameter type adone_t = imd_target_pkg::adone_t,
    parameter src_e Source = SrcOrdered,
    localparam int unsigned Banks = Cfg.banks,
    localparam int unsigned BankW = $clog2(Banks),
    localparam int unsigned GroupW = BankW - FlitPosW
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic      [      SmW-1:0]       node_id_i,
    // Allocation when a flit is loaded
    output logic                            ready_o,
    output logic      [    SlotW-1:0]       alloc_slot_o,
    input  logic                            alloc_i,
    input  rsp_head_t                       alloc_head_i,
    // Head retirement
    input  logic                            retire_i,
    input  logic      [    SlotW-1:0]       retire_slot_i,
    // Plain reads issued this cycle, data one cycle later
    input  logic                            read_valid_i,
    input  logic      [FlitWords-1:0]       read_words_i,
    input  logic      [   GroupW-1:0]       read_group_i,
    input  logic      [    SlotW-1:0]       read_slot_i,
    input  logic      [    Banks-1:0][31:0] bank_data_i,
    input  logic      [    Banks-1:0]       bank_poison_i,
    // Atomic-pipeline completions
    input  logic                            done_valid_i,
    input  adone_t                          done_i,
    // Response out
    output logic                            rsp_valid_o,
    input  logic                            rsp_pop_i,
    output rsp_flit_t                       rsp_flit_o,
    output logic                            empty_o
);

  localparam int unsigned Slots = RspSlots;
  localparam int unsigned CountW = $clog2(Slots + 1);

  // Slot state
  logic      [    Slots-1:0]                      busy;
  logic      [    Slots-1:0]                      retired;
  logic      [    Slots-1:0][FlitWords-1:0]       waiting;
  rsp_head_t [    Slots-1:0]                      head;
  logic      [    Slots-1:0][FlitWords-1:0][31:0] data;
  logic      [    Slots-1:0][FlitWords-1:0]       poison;
  logic      [    SlotW-1:0]                      alloc_ptr;
  logic      [    SlotW-1:0]                      drain_ptr;
  logic      [   CountW-1:0]                      count;

  // Read return registered for one cycle
  logic                                           capture_valid;
  logic      [FlitWords-1:0]                      capture_words;
  logic      [   GroupW-1:0]                      capture_group;
  logic      [    SlotW-1:0]                      capture_slot;
  logic                                           done_here;

  // A slot drained this cycle can be allocated again at once
  assign ready_o = (count != CountW'(Slots)) || rsp_pop_i;
  assign alloc_slot_o = alloc_ptr;
  assign empty_o = (count == '0);
  assign done_here = done_valid_i && done_i.source == Source;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_valid <= 1'b0;
    end else begin
      capture_valid <= read_valid_i;
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid_i) begin
      capture_words <= read_words_i;
      capture_group <= read_group_i;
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
      if (rsp_pop_i) begin
        busy[drain_ptr] <= 1'b0;
        drain_ptr       <= (drain_ptr == SlotW'(Slots - 1)) ? '0 : drain_ptr + 1'b1;
      end
      if (alloc_i) begin
        busy[alloc_ptr]    <= 1'b1;
        retired[alloc_ptr] <= 1'b0;
        waiting[alloc_ptr] <= alloc_head_i.wait_words;
        alloc_ptr          <= (alloc_ptr == SlotW'(Slots - 1)) ? '0 : alloc_ptr + 1'b1;
      end
      if (retire_i) begin
        retired[retire_slot_i] <= 1'b1;
      end
      if (capture_valid) begin
        waiting[capture_slot] <= waiting[capture_slot] & ~capture_words;
      end
      if (done_here) begin
        waiting[done_i.slot][done_i.lane[FlitPosW-1:0]] <= 1'b0;
      end
      count <= count + CountW'(alloc_i) - CountW'(rsp_pop_i);
    end
  end

  // Data and poison need no reset; allocation clears them
  always_ff @(posedge clk) begin
    if (alloc_i) begin
      head[alloc_ptr]   <= alloc_head_i;
      data[alloc_ptr]   <= '0;
      poison[alloc_ptr] <= '0;
    end
    if (capture_valid) begin
      for (int word = 0; word < FlitWords; word++) begin
        if (capture_words[word]) begin
          logic [BankW-1:0] bank;
          logic [     31:0] mask;
          bank = {capture_group, FlitPosW'(word)};
          for (int byte_index = 0; byte_index < 4; byte_index++) begin
            mask[8*byte_index+:8] = {8{head[capture_slot].byte_en[4*word+byte_index]}};
          end
          data[capture_slot][word]   <= bank_data_i[bank] & mask;
          poison[capture_slot][word] <= bank_poison_i[bank];
        end
      end
    end
    if (done_here) begin
      logic [FlitPosW-1:0] position;
      position = done_i.lane[FlitPosW-1:0];
      if (done_i.kind == AopAmo) begin
        data[done_i.slot][position] <= done_i.old[31:0];
        if (done_i.wide) begin
          data[done_i.slot][position+1] <= done_i.old[63:32];
        end
      end
      poison[done_i.slot][position] <= done_i.poison;
      if (done_i.wide) begin
        poison[done_i.slot][position+1] <= done_i.poison;
      end
    end
  end

  logic unused_done_words;
  assign unused_done_words = ^done_i.words;

  // Present the oldest slot once it is complete
  assign rsp_valid_o = busy[drain_ptr] && retired[drain_ptr] && waiting[drain_ptr] == '0;

  always_comb begin
    rsp_flit_o        = '0;
    rsp_flit_o.dest   = head[drain_ptr].dest;
    rsp_flit_o.source = node_id_i;
    rsp_flit_o.kind   = head[drain_ptr].kind;
    rsp_flit_o.status = head[drain_ptr].status;
    rsp_flit_o.poison = poison[drain_ptr];
    rsp_flit_o.tag    = head[drain_ptr].tag;
    rsp_flit_o.epoch  = head[drain_ptr].epoch;
    rsp_flit_o.copy   = head[drain_ptr].copy;
    rsp_flit_o.data   = data[drain_ptr];
  end

`ifndef SYNTHESIS
  no_alloc_when_full_a :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_i |-> ready_o);
  alloc_free_slot_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   alloc_i |-> !busy[alloc_ptr] || (rsp_pop_i && drain_ptr == alloc_ptr));
  pop_only_valid_a :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_pop_i |-> rsp_valid_o);
  retire_busy_slot_a :
  assert property (@(posedge clk) disable iff (!rst_n) retire_i |-> busy[retire_slot_i]);
  capture_busy_slot_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   capture_valid |-> busy[capture_slot]
                                     && (waiting[capture_slot] & capture_words) == capture_words);
  done_busy_slot_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   done_here |-> busy[done_i.slot] && waiting[done_i.slot][done_i.lane[FlitPosW-1:0]]);
`endif

endmodule
