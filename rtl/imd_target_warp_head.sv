// Target warp head register

(* keep_hierarchy *)
module imd_target_warp_head
  import imd_pkg::*;
  import imd_target_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault,
    parameter type aop_t = imd_target_pkg::aop_t,
    parameter int unsigned Entries = 2,
    localparam int unsigned EntryW = (Entries > 1) ? $clog2(Entries) : 1,
    localparam int unsigned Banks = Cfg.banks,
    localparam int unsigned BankW = $clog2(Banks),
    localparam int unsigned CodeW = bank_word_bits(Cfg),
    localparam int unsigned Stages = 4
) (
    input  logic                                                    clk,
    input  logic                                                    rst_n,
    input  logic    [    SmW-1:0]                                   node_id_i,
    // Local queue
    output logic                                                    ready_o,
    input  logic                                                    push_i,
    output logic                                                    busy_o,
    // Local responses that free a slot
    input  logic                                                    rsp_valid_i,
    input  logic                                                    rsp_ready_i,
    output logic    [  SlotW-1:0]                                   alloc_slot_o,
    // Decode register
    input  logic    [Entries-1:0]                                   entry_write_i,
    input  logic    [Entries-1:0][      Lanes-1:0]                  entry_active_i,
    input  logic    [Entries-1:0][      Lanes-1:0]                  entry_pending_i,
    input  logic    [Entries-1:0][      Lanes-1:0]                  entry_partial_i,
    input  logic    [Entries-1:0][      Lanes-1:0][WordOffsetW-1:0] entry_word_i,
    input  logic    [Entries-1:0][      Lanes-1:0][            3:0] entry_byte_en_i,
    input  logic    [Entries-1:0][      Lanes-1:0][      CodeW-1:0] entry_code_i,
    input  logic    [Entries-1:0][      Lanes-1:0][      LaneW-1:0] entry_leader_i,
    // Head state for the bank picks
    output logic                                                    head_valid_o,
    output logic                                                    head_write_o,
    output logic    [  Lanes-1:0]                                   pending_o,
    output logic    [  Lanes-1:0]                                   partial_o,
    output logic    [  Lanes-1:0][WordOffsetW-1:0]                  head_word_o,
    output logic    [  Lanes-1:0][      CodeW-1:0]                  head_code_o,
    output logic    [  Lanes-1:0]                                   merge_lane_o,
    // Plain lanes offered by the bank picks, and their grants
    input  logic    [  Banks-1:0][      Lanes-1:0]                  offer_lane_i,
    input  logic    [  Banks-1:0]                                   plain_grant_i,
    // Atomic-pipeline merge of a partial word
    output logic                                                    op_valid_o,
    output aop_t                                                    op_o,
    input  logic                                                    op_grant_i,
    input  astage_t [ Stages-1:0]                                   stage_i,
    // Reads in the cycle the banks are read, and retirement
    output logic    [  Lanes-1:0]                                   read_lanes_o,
    output logic    [  Lanes-1:0][      BankW-1:0]                  lane_banks_o,
    output logic    [  SlotW-1:0]                                   read_slot_o,
    output logic                                                    written_o,
    output logic    [  SlotW-1:0]                                   written_slot_o
);

  localparam int unsigned CountW = $clog2(Entries + 1);
  localparam int unsigned CreditW = $clog2(LocalSlots + 1);

  typedef logic [Lanes-1:0] lanes_t;

  // Queue of decoded warps and local response credits
  logic   [ CountW-1:0]                  count;
  logic   [ CountW-1:0]                  count_next;
  logic   [ EntryW-1:0]                  read_ptr;
  logic   [ EntryW-1:0]                  read_ptr_next;
  logic   [CreditW-1:0]                  credits;
  logic   [CreditW-1:0]                  credits_next;
  logic   [ EntryW-1:0]                  write_ptr;
  logic   [  SlotW-1:0]                  slot_ptr;
  logic   [Entries-1:0][      SlotW-1:0] entry_slot;
  logic                                  next_valid;
  logic                                  release_slot;

  // Head register
  logic                                  head_valid;
  logic                                  head_write;
  lanes_t                                head_active;
  lanes_t                                pending;
  lanes_t                                partial;
  logic   [  Lanes-1:0][WordOffsetW-1:0] head_word;
  logic   [  Lanes-1:0][            3:0] head_byte_en;
  logic   [  Lanes-1:0][      CodeW-1:0] head_code;
  logic   [  Lanes-1:0][      LaneW-1:0] leader_lane;
  logic   [  SlotW-1:0]                  head_slot;
  lanes_t                                merge_lane;

  // Next warp in the decode register
  logic                                  next_write;
  lanes_t                                next_pending;
  lanes_t                                next_partial;
  logic   [  Lanes-1:0][WordOffsetW-1:0] next_word;
  logic   [  Lanes-1:0][            3:0] next_byte_en;
  logic   [  Lanes-1:0][      CodeW-1:0] next_code;
  logic   [  SlotW-1:0]                  next_slot;

  // Per-cycle wave
  lanes_t                                offered;
  lanes_t                                left;
  logic                                  from_head;
  lanes_t                                op_held;
  lanes_t                                next_op_held;
  lanes_t                                pick_merge;
  logic   [  Lanes-1:0][WordOffsetW-1:0] pick_word;
  logic   [  Lanes-1:0][            3:0] pick_byte_en;
  logic   [  Lanes-1:0][      CodeW-1:0] pick_code;
  logic   [  SlotW-1:0]                  pick_slot;
  lanes_t                                merge_next;
  logic                                  merge_switch;
  aop_t                                  merge_op;
  lanes_t                                granted;
  lanes_t                                pending_next;
  logic                                  retire;
  logic                                  take;

  // Select the oldest decoded warp
  assign next_write   = entry_write_i[read_ptr];
  assign next_pending = entry_pending_i[read_ptr];
  assign next_partial = entry_partial_i[read_ptr];
  assign next_word    = entry_word_i[read_ptr];
  assign next_byte_en = entry_byte_en_i[read_ptr];
  assign next_code    = entry_code_i[read_ptr];
  assign next_slot    = entry_slot[read_ptr];

  // Clear granted lanes; displaced lanes stay pending for the next wave
  always_comb begin
    granted = op_grant_i ? merge_lane : '0;
    for (int bank = 0; bank < Banks; bank++) begin
      if (plain_grant_i[bank]) begin
        granted = granted | offer_lane_i[bank];
      end
    end
  end

  assign pending_next = pending & ~granted;
  assign retire = head_valid && pending_next == '0;
  assign take = next_valid && (!head_valid || retire);

  // Count the decoded warps and the free local response slots
  assign release_slot = rsp_valid_i && rsp_ready_i;
  assign count_next = count + CountW'(push_i) - CountW'(take);
  always_comb begin
    read_ptr_next = read_ptr;
    if (take) begin
      read_ptr_next = (read_ptr == EntryW'(Entries - 1)) ? '0 : read_ptr + 1'b1;
    end
  end
  assign credits_next = credits - CreditW'(push_i) + CreditW'(release_slot);

  // Count warps and slot credits, and register the ready for one more warp and one more slot
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count      <= '0;
      read_ptr   <= '0;
      write_ptr  <= '0;
      next_valid <= 1'b0;
      credits    <= CreditW'(LocalSlots);
      slot_ptr   <= '0;
      ready_o    <= 1'b0;
      busy_o     <= 1'b0;
    end else begin
      count      <= count_next;
      read_ptr   <= read_ptr_next;
      next_valid <= count_next != '0;
      credits    <= credits_next;
      ready_o    <= count_next < CountW'(Entries) && credits_next != '0;
      busy_o     <= count_next != '0 || take || (head_valid && !retire);
      if (push_i) begin
        write_ptr <= (write_ptr == EntryW'(Entries - 1)) ? '0 : write_ptr + 1'b1;
        slot_ptr  <= (slot_ptr == SlotW'(LocalSlots - 1)) ? '0 : slot_ptr + 1'b1;
      end
    end
  end

  // Slots are taken in order, so the slot of a warp is known when it is pushed
  always_ff @(posedge clk) begin
    for (int entry = 0; entry < Entries; entry++) begin
      if (push_i && write_ptr == EntryW'(entry)) begin
        entry_slot[entry] <= slot_ptr;
      end
    end
    if (push_i) begin
      alloc_slot_o <= slot_ptr;
    end
  end

  // Load the next warp as the head retires
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid <= 1'b0;
      pending    <= '0;
    end else if (take) begin
      head_valid <= 1'b1;
      pending    <= next_pending;
    end else begin
      head_valid <= head_valid && !retire;
      pending    <= pending_next;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      head_write   <= next_write;
      head_active  <= entry_active_i[read_ptr];
      partial      <= next_partial;
      head_word    <= next_word;
      head_byte_en <= next_byte_en;
      head_code    <= next_code;
      leader_lane  <= entry_leader_i[read_ptr];
      head_slot    <= next_slot;
    end
  end

  // Merges wait only for the pipeline stages, because they are operations themselves
  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      logic [PairW-1:0] pair;
      logic [PairW-1:0] next_pair;
      pair = PairW'(head_word[lane] >> 1);
      next_pair = PairW'(next_word[lane] >> 1);
      op_held[lane] = 1'b0;
      next_op_held[lane] = 1'b0;
      for (int index = 0; index < Stages; index++) begin
        if (stage_i[index].valid && stage_i[index].words[head_word[lane][0]]
            && stage_i[index].pair == pair) begin
          op_held[lane] = 1'b1;
        end
        if (stage_i[index].valid && stage_i[index].words[next_word[lane][0]]
            && stage_i[index].pair == next_pair) begin
          next_op_held[lane] = 1'b1;
        end
      end
    end
  end

  // Pick from the head while it has lanes not on offer, else from the next warp, which can only
  // be loaded when every lane of the head is on offer. The choice then comes from registers.
  always_comb begin
    offered = merge_lane;
    for (int bank = 0; bank < Banks; bank++) begin
      offered = offered | offer_lane_i[bank];
    end
  end

  assign left = pending & ~offered;
  assign from_head = left != '0;

  always_comb begin
    if (from_head) begin
      pick_merge   = pending & ~op_held & (head_write ? partial : '0) & ~merge_lane;
      pick_word    = head_word;
      pick_byte_en = head_byte_en;
      pick_code    = head_code;
      pick_slot    = head_slot;
    end else begin
      pick_merge   = next_pending & ~next_op_held & (next_write ? next_partial : '0);
      pick_word    = next_word;
      pick_byte_en = next_byte_en;
      pick_code    = next_code;
      pick_slot    = next_slot;
    end
  end

  assign merge_next   = lowest_lane(pick_merge);
  assign merge_switch = op_grant_i || !op_valid_o || (merge_lane & op_held) != '0;

  always_comb begin
    logic [WordOffsetW-1:0] word;
    logic [            3:0] byte_en;
    logic [           31:0] data;
    word    = '0;
    byte_en = '0;
    data    = '0;
    for (int lane = 0; lane < Lanes; lane++) begin
      word    = word | (merge_next[lane] ? pick_word[lane] : '0);
      byte_en = byte_en | (merge_next[lane] ? pick_byte_en[lane] : '0);
      data    = data | (merge_next[lane] ? pick_code[lane][31:0] : '0);
    end
    merge_op         = '0;
    merge_op.kind    = AopMerge;
    merge_op.amo     = AmoAdd;
    merge_op.pair    = PairW'(word >> 1);
    merge_op.words   = word[0] ? 2'b10 : 2'b01;
    merge_op.operand = {32'h0, data};
    merge_op.byte_en = byte_en;
    merge_op.source  = SrcLocal;
    merge_op.sm      = node_id_i;
    merge_op.slot    = pick_slot;
    merge_op.lane    = lane_index(merge_next);
  end

  // Offer the next warp's first merge as it is loaded, and nothing once the head is empty
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_valid_o <= 1'b0;
      merge_lane <= '0;
    end else if (take || (merge_switch && head_valid && !retire)) begin
      op_valid_o <= (take || from_head) && merge_next != '0;
      merge_lane <= (take || from_head) ? merge_next : '0;
    end else if (!head_valid || retire) begin
      op_valid_o <= 1'b0;
      merge_lane <= '0;
    end
  end

  always_ff @(posedge clk) begin
    if (take || merge_switch) begin
      op_o <= merge_op;
    end
  end

  // Every lane that shares a granted leader's word takes its data, presented with the bank ports
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_lanes_o <= '0;
    end else begin
      for (int lane = 0; lane < Lanes; lane++) begin
        read_lanes_o[lane] <= !head_write && head_active[lane] && granted[leader_lane[lane]];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < Lanes; lane++) begin
      lane_banks_o[lane] <= head_word[lane][BankW-1:0];
    end
    read_slot_o <= head_slot;
  end

  // Report the retirement once the last words are in the banks
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_o <= 1'b0;
    end else begin
      written_o <= retire;
    end
  end

  always_ff @(posedge clk) begin
    written_slot_o <= head_slot;
  end

  assign head_valid_o = head_valid;
  assign head_write_o = head_write;
  assign pending_o    = pending;
  assign partial_o    = partial;
  assign head_word_o  = head_word;
  assign head_code_o  = head_code;
  assign merge_lane_o = merge_lane;

`ifndef SYNTHESIS
  logic pending_word_shared;
  always_comb begin
    pending_word_shared = 1'b0;
    for (int lane = 0; lane < Lanes; lane++) begin
      for (int other = lane + 1; other < Lanes; other++) begin
        if (pending[lane] && pending[other] && head_word[lane] == head_word[other]) begin
          pending_word_shared = 1'b1;
        end
      end
    end
  end

  one_access_per_word_a :
  assert property (@(posedge clk) disable iff (!rst_n) !pending_word_shared);
  op_grant_only_offered_a :
  assert property (@(posedge clk) disable iff (!rst_n) op_grant_i |-> op_valid_o);
  pending_only_when_valid_a :
  assert property (@(posedge clk) disable iff (!rst_n) !head_valid |-> pending == '0);
  offers_pending_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ((granted & ~pending) == '0) && ((merge_lane & ~pending) == '0));
  push_only_when_ready_a :
  assert property (@(posedge clk) disable iff (!rst_n) push_i |-> ready_o);
  count_in_range_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   count <= CountW'(Entries) && credits <= CreditW'(LocalSlots)
                   && next_valid == (count != '0));
  load_only_fully_offered_a :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> !from_head);
  busy_covers_warps_a :
  assert property (@(posedge clk) disable iff (!rst_n) (head_valid || next_valid) |-> busy_o);
`endif

endmodule
