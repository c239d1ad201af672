// Target response slots for one flit queue

(* keep_hierarchy *)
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
    // Allocation one cycle after a flit is loaded, and a pulse for every slot released
    output logic                            ready_o,
    output logic      [    SlotW-1:0]       alloc_slot_o,
    output logic                            free_o,
    input  logic                            alloc_i,
    input  rsp_head_t                       alloc_head_i,
    // Head retirement
    input  logic                            retire_i,
    input  logic      [    SlotW-1:0]       retire_slot_i,
    // Plain reads issued this cycle, decoded data two cycles later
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
    input  logic                            rsp_ready_i,
    output rsp_flit_t                       rsp_flit_o,
    output logic                            empty_o
);

  localparam int unsigned Slots = RspSlots;
  localparam int unsigned Hold = FlitWords;

  // Slot state; the word above the flit's words holds the response for its barrier update
  logic      [    Slots-1:0]                      busy;
  logic      [    Slots-1:0][  FlitWords:0]       waiting;
  logic      [    Slots-1:0][  FlitWords:0]       clear;
  rsp_head_t [    Slots-1:0]                      head;
  logic      [    Slots-1:0][FlitWords-1:0][31:0] data;
  logic      [    Slots-1:0][FlitWords-1:0]       poison;
  rsp_head_t [    Slots-1:0]                      head_next;
  logic      [    Slots-1:0][FlitWords-1:0][31:0] data_next;
  logic      [    Slots-1:0][FlitWords-1:0]       poison_next;
  logic      [    Slots-1:0]                      alloc_at;
  logic      [    SlotW-1:0]                      drain_ptr;
  logic      [    SlotW-1:0]                      drain_next;
  logic                                           report;
  logic      [    SlotW-1:0]                      report_slot;
  logic      [    SlotW-1:0]                      report_next;
  logic                                           pop;

  // Reads in the cycle of the macro, then in the cycle of the decoded data
  logic                                           issue_valid;
  logic      [FlitWords-1:0]                      issue_words;
  logic      [   GroupW-1:0]                      issue_group;
  logic      [    SlotW-1:0]                      issue_slot;
  logic                                           capture_valid;
  logic      [FlitWords-1:0]                      capture_words;
  logic      [   GroupW-1:0]                      capture_group;
  logic      [    SlotW-1:0]                      capture_slot;
  logic                                           done_here;
  logic                                           barrier_here;

  assign done_here = done_valid_i && done_i.source == Source
                     && done_i.kind inside {AopAmo, AopMerge};
  assign barrier_here = done_valid_i && done_i.source == Source && done_i.kind == AopTxbar;
  assign pop = rsp_valid_o && rsp_ready_i;

  // Return the slot to the flit head's count one cycle after it drains
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_o <= 1'b0;
    end else begin
      free_o <= pop;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_valid   <= 1'b0;
      capture_valid <= 1'b0;
    end else begin
      issue_valid   <= read_valid_i;
      capture_valid <= issue_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid_i) begin
      issue_words <= read_words_i;
      issue_group <= read_group_i;
      issue_slot  <= read_slot_i;
    end
    if (issue_valid) begin
      capture_words <= issue_words;
      capture_group <= issue_group;
      capture_slot  <= issue_slot;
    end
  end

  // Clear returned words, and release every held slot up to the one whose update completed
  always_comb begin
    clear = '0;
    for (int slot = 0; slot < Slots; slot++) begin
      if (capture_valid && capture_slot == SlotW'(slot)) begin
        clear[slot][FlitWords-1:0] = capture_words;
      end
      if (done_here && done_i.slot == SlotW'(slot)) begin
        clear[slot][{1'b0, done_i.lane[FlitPosW-1:0]}] = 1'b1;
      end
      if (barrier_here && SlotW'(SlotW'(slot) - drain_ptr) <= SlotW'(done_i.slot - drain_ptr)) begin
        clear[slot][Hold] = waiting[slot][Hold];
      end
    end
  end

  imd_slot_ring #(
      .Slots(Slots),
      .Words(FlitWords + 1)
  ) u_ring (
      .clk(clk),
      .rst_n(rst_n),
      .ready_o(ready_o),
      .alloc_slot_o(alloc_slot_o),
      .alloc_at_o(alloc_at),
      .alloc_i(alloc_i),
      .alloc_wait_i({alloc_head_i.hold, alloc_head_i.wait_words}),
      .retire_i(retire_i),
      .retire_slot_i(retire_slot_i),
      .clear_i(clear),
      .busy_o(busy),
      .waiting_o(waiting),
      .report_o(report),
      .report_slot_o(report_slot),
      .report_next_o(report_next),
      .drain_valid_o(rsp_valid_o),
      .drain_slot_o(drain_ptr),
      .drain_next_o(drain_next),
      .pop_i(pop),
      .empty_o(empty_o)
  );

  // Flit responses need no completion report
  logic unused_report;
  assign unused_report = report ^ ^report_slot ^ ^report_next;

  // Clear a slot at allocation, then fill in returned words and atomic results
  always_comb begin
    logic [   BankW-1:0] bank;
    logic [        31:0] mask;
    logic [FlitPosW-1:0] position;
    bank        = '0;
    mask        = '0;
    position    = done_i.lane[FlitPosW-1:0];
    head_next   = head;
    data_next   = data;
    poison_next = poison;
    for (int slot = 0; slot < Slots; slot++) begin
      if (alloc_at[slot]) begin
        head_next[slot]   = alloc_head_i;
        data_next[slot]   = '0;
        poison_next[slot] = '0;
      end
    end
    if (capture_valid) begin
      for (int word = 0; word < FlitWords; word++) begin
        if (capture_words[word]) begin
          bank = {capture_group, FlitPosW'(word)};
          for (int byte_index = 0; byte_index < 4; byte_index++) begin
            mask[8*byte_index+:8] = {8{head[capture_slot].byte_en[4*word+byte_index]}};
          end
          data_next[capture_slot][word]   = bank_data_i[bank] & mask;
          poison_next[capture_slot][word] = bank_poison_i[bank];
        end
      end
    end
    // A barrier update only adds its poison to the words of the flit that carried it
    if (done_here || (barrier_here && done_i.poison)) begin
      if (done_i.kind == AopAmo) begin
        data_next[done_i.slot][position] = done_i.old[31:0];
        if (done_i.wide) begin
          data_next[done_i.slot][position+1] = done_i.old[63:32];
        end
      end
      poison_next[done_i.slot][position] = done_i.poison;
      if (done_i.wide) begin
        poison_next[done_i.slot][position+1] = done_i.poison;
      end
    end
  end

  logic unused_done_words;
  assign unused_done_words = ^{done_i.words, done_i.pair, done_i.flip, done_i.warp};

  // Slots need no reset; allocation clears them. The output register holds the flit of the next
  // drain slot, so the response leaves from flops.
  always_ff @(posedge clk) begin
    head              <= head_next;
    data              <= data_next;
    poison            <= poison_next;
    rsp_flit_o        <= '0;
    rsp_flit_o.dest   <= head_next[drain_next].dest;
    rsp_flit_o.source <= node_id_i;
    rsp_flit_o.kind   <= head_next[drain_next].kind;
    rsp_flit_o.status <= head_next[drain_next].status;
    rsp_flit_o.poison <= poison_next[drain_next];
    rsp_flit_o.tag    <= head_next[drain_next].tag;
    rsp_flit_o.epoch  <= head_next[drain_next].epoch;
    rsp_flit_o.copy   <= head_next[drain_next].copy;
    rsp_flit_o.data   <= data_next[drain_next];
  end

`ifndef SYNTHESIS
  capture_busy_slot_a :
  assert property (@(posedge clk) disable iff (!rst_n) capture_valid |-> busy[capture_slot]);
  done_busy_slot_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   done_here |-> busy[done_i.slot]
                               && waiting[done_i.slot][{1'b0, done_i.lane[FlitPosW-1:0]}]);
  barrier_holds_slot_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   barrier_here |-> busy[done_i.slot] && waiting[done_i.slot][Hold]);
  response_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rsp_valid_o && !rsp_ready_i |=> rsp_valid_o && $stable(
      rsp_flit_o
  ));
  output_is_drain_slot_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rsp_valid_o |-> rsp_flit_o.data == data[drain_ptr]
                                   && rsp_flit_o.poison == poison[drain_ptr]
                                   && rsp_flit_o.tag == head[drain_ptr].tag);
`endif

endmodule
