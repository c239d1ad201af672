// Target local warp head

(* keep_hierarchy *)
module imd_target_warp
  import imd_pkg::*;
  import imd_target_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault,
    parameter type lmem_req_t = imd_pkg::lmem_req_t,
    parameter type aop_t = imd_target_pkg::aop_t,
    localparam int unsigned Banks = Cfg.banks,
    localparam int unsigned BankW = $clog2(Banks),
    localparam int unsigned RowW = WordOffsetW - BankW,
    localparam int unsigned CodeW = bank_word_bits(Cfg),
    localparam int unsigned OpSources = 5,
    localparam int unsigned Holders = OpSources + 4
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic       [  SmW-1:0]            node_id_i,
    // Load from the local queue
    input  logic                              load_i,
    input  lmem_req_t                         req_i,
    input  logic       [SlotW-1:0]            slot_index_i,
    output logic       [Lanes-1:0]            load_range_o,
    output logic       [Lanes-1:0]            load_wait_o,
    output logic       [Lanes-1:0][LaneW-1:0] load_leader_o,
    // Plain bank access
    output logic       [Banks-1:0]            plain_banks_o,
    output logic       [Banks-1:0][ RowW-1:0] rows_o,
    output logic                              plain_write_o,
    output logic       [Banks-1:0][CodeW-1:0] write_code_o,
    input  logic       [Banks-1:0]            plain_grant_i,
    // Atomic-pipeline merge of a partial word
    output logic                              op_valid_o,
    output aop_t                              op_o,
    input  logic                              op_grant_i,
    // Words of every operation source's offer, and words the atomic pipeline reads now or has
    // read and not yet written
    input  astage_t    [OpSources-1:0]        op_hold_i,
    input  astage_t                           enter_stage_i,
    input  astage_t                           correct_stage_i,
    input  astage_t                           execute_stage_i,
    input  astage_t                           round_stage_i,
    // Reads in the cycle the banks are read, and retirement
    output logic       [Lanes-1:0]            read_lanes_o,
    output logic       [Lanes-1:0][BankW-1:0] lane_banks_o,
    output logic       [SlotW-1:0]            read_slot_o,
    output logic                              retire_o,
    output logic                              written_o,
    output logic       [SlotW-1:0]            written_slot_o,
    output err_event_t                        reject_o,
    output logic                              busy_o
);

  typedef logic [Lanes-1:0] lanes_t;

  // Head register
  logic                                          head_valid;
  logic                                          head_write;
  lanes_t                                        head_active;
  lanes_t                                        pending;
  lanes_t                                        partial;
  logic       [      Lanes-1:0][WordOffsetW-1:0] head_word;
  logic       [      Lanes-1:0][            3:0] head_byte_en;
  logic       [      Lanes-1:0][           31:0] head_data;
  logic       [      Lanes-1:0][      CodeW-1:0] head_code;
  logic       [      Lanes-1:0][      LaneW-1:0] leader_lane;
  logic       [      SlotW-1:0]                  head_slot;
  err_event_t                                    range_event;

  // Offer registers: one lane per bank and one merge
  logic       [      Banks-1:0]                  offer_valid;
  logic       [      Banks-1:0][      Lanes-1:0] offer_lane;
  logic       [      Banks-1:0][       RowW-1:0] offer_row;
  logic       [      Banks-1:0][      CodeW-1:0] offer_code;
  lanes_t                                        merge_lane;

  // Load decode
  lanes_t                                        usable;
  logic       [      Lanes-1:0][      LaneW-1:0] load_leader;
  lanes_t                                        load_partial;
  lanes_t                                        load_pending;
  logic       [      Lanes-1:0][            3:0] merged_byte_en;
  logic       [      Lanes-1:0][           31:0] merged_data;
  logic       [      Lanes-1:0][      CodeW-1:0] merged_code;
  logic       [WordOffsetW-1:0]                  range_word;

  // Per-cycle wave
  astage_t    [    Holders-1:0]                  holders;
  lanes_t                                        held;
  lanes_t                                        op_held;
  lanes_t                                        load_held;
  lanes_t                                        load_op_held;
  lanes_t                                        pick_plain;
  lanes_t                                        pick_merge;
  logic       [      Lanes-1:0][WordOffsetW-1:0] pick_word;
  logic       [      Lanes-1:0][      CodeW-1:0] pick_code;
  logic       [      Lanes-1:0][            3:0] pick_byte_en;
  logic       [      Lanes-1:0][           31:0] pick_data;
  logic       [      Lanes-1:0][       RowW-1:0] pick_row;
  logic       [      SlotW-1:0]                  pick_slot;
  logic       [      Banks-1:0][      Lanes-1:0] pick_offered;
  lanes_t                                        plain_eligible;
  lanes_t                                        merge_eligible;
  logic       [      Banks-1:0][      Lanes-1:0] on_bank;
  logic       [      Banks-1:0][      Lanes-1:0] next_on_bank;
  logic       [      Banks-1:0][       RowW-1:0] next_row;
  logic       [      Banks-1:0][      CodeW-1:0] next_code;
  logic       [      Banks-1:0]                  bank_switch;
  lanes_t                                        merge_next;
  logic                                          merge_switch;
  lanes_t                                        granted;
  lanes_t                                        pending_next;
  aop_t                                          merge_op;

  imd_target_warp_load #(
      .Cfg(Cfg),
      .lmem_req_t(lmem_req_t)
  ) u_load (
      .clk(clk),
      .rst_n(rst_n),
      .req_i(req_i),
      .usable_o(usable),
      .range_o(load_range_o),
      .range_word_o(range_word),
      .pending_o(load_pending),
      .leader_o(load_leader),
      .partial_o(load_partial),
      .byte_en_o(merged_byte_en),
      .data_o(merged_data)
  );

  // Lanes on one word share one access, the lowest lane leading
  assign load_wait_o   = req_i.write ? load_pending & load_partial : usable;
  assign load_leader_o = load_leader;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid  <= 1'b0;
      pending     <= '0;
      range_event <= '0;
    end else begin
      range_event.valid <= 1'b0;
      if (load_i) begin
        head_valid <= 1'b1;
        pending    <= load_pending;
        if (load_range_o != '0) begin
          range_event.valid  <= 1'b1;
          range_event.kind   <= ErrRange;
          range_event.source <= node_id_i;
          range_event.offset <= OffsetW'({range_word, 2'b00});
        end
      end else begin
        head_valid <= head_valid && !retire_o;
        pending    <= pending_next;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load_i) begin
      head_write   <= req_i.write;
      head_active  <= usable;
      partial      <= load_partial;
      head_word    <= req_i.word;
      head_byte_en <= merged_byte_en;
      head_data    <= merged_data;
      head_code    <= merged_code;
      leader_lane  <= load_leader;
      head_slot    <= slot_index_i;
    end
  end

  // Encode the merged words as the warp is loaded
  for (genvar lane = 0; lane < Lanes; lane++) begin : g_encode
    if (Cfg.ecc) begin : g_ecc
      logic [EccWordW-1:0] code;
      imd_secded_enc u_encode (
          .data_i(merged_data[lane]),
          .code_o(code)
      );
      assign merged_code[lane] = CodeW'(code);
    end else begin : g_plain
      assign merged_code[lane] = CodeW'(merged_data[lane]);
    end
  end

  assign reject_o = range_event;

  // The hold does not depend on the kind of operation
  assign holders = {round_stage_i, execute_stage_i, correct_stage_i, enter_stage_i,
                    op_hold_i};

  logic unused_stage_fp;
  always_comb begin
    unused_stage_fp = 1'b0;
    for (int index = 0; index < Holders; index++) begin
      unused_stage_fp = unused_stage_fp ^ holders[index].fp ^ holders[index].write;
    end
  end

  // Hold plain lanes whose word an operation offered or in the pipeline will write, from
  // registers only, for the head and for a warp moving up. Merges are operations themselves and
  // wait only for the pipeline.
  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      logic [PairW-1:0] pair;
      logic [PairW-1:0] load_pair;
      logic             half;
      logic             load_half;
      pair = PairW'(head_word[lane] >> 1);
      half = head_word[lane][0];
      load_pair = PairW'(req_i.word[lane] >> 1);
      load_half = req_i.word[lane][0];
      held[lane] = 1'b0;
      op_held[lane] = 1'b0;
      load_held[lane] = 1'b0;
      load_op_held[lane] = 1'b0;
      for (int index = 0; index < Holders; index++) begin
        if (holders[index].valid && holders[index].words[half] && holders[index].pair == pair) begin
          held[lane] = 1'b1;
          if (index >= OpSources) begin
            op_held[lane] = 1'b1;
          end
        end
        if (holders[index].valid && holders[index].words[load_half]
            && holders[index].pair == load_pair) begin
          load_held[lane] = 1'b1;
          if (index >= OpSources) begin
            load_op_held[lane] = 1'b1;
          end
        end
      end
    end
  end

  // A partial-word leader goes to the atomic pipeline as a merge
  assign plain_eligible = pending & ~held & ~(head_write ? partial : '0);
  assign merge_eligible = pending & ~op_held & (head_write ? partial : '0);

  // A warp moving up is picked from its decode, so it is offered in the next cycle
  always_comb begin
    if (load_i) begin
      pick_plain   = load_pending & ~load_held & ~(req_i.write ? load_partial : '0);
      pick_merge   = load_pending & ~load_op_held & (req_i.write ? load_partial : '0);
      pick_word    = req_i.word;
      pick_code    = merged_code;
      pick_byte_en = merged_byte_en;
      pick_data    = merged_data;
      pick_slot    = slot_index_i;
      pick_offered = '0;
    end else begin
      pick_plain   = plain_eligible;
      pick_merge   = merge_eligible & ~merge_lane;
      pick_word    = head_word;
      pick_code    = head_code;
      pick_byte_en = head_byte_en;
      pick_data    = head_data;
      pick_slot    = head_slot;
      pick_offered = offer_lane;
    end
  end

  // Pick each bank's next lane beside the one it offers now
  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      pick_row[lane] = RowW'(pick_word[lane] >> BankW);
    end
    for (int bank = 0; bank < Banks; bank++) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        on_bank[bank][lane] = pick_plain[lane] && int'(pick_word[lane][BankW-1:0]) == bank
                              && !pick_offered[bank][lane];
      end
    end
  end

  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
    imd_target_warp_bank #(
        .Cfg(Cfg)
    ) u_pick (
        .clk(clk),
        .rst_n(rst_n),
        .eligible_i(on_bank[bank]),
        .rows_i(pick_row),
        .codes_i(pick_code),
        .first_o(next_on_bank[bank]),
        .row_o(next_row[bank]),
        .code_o(next_code[bank])
    );

    // Move on once the lane is granted, or when the offered lane is held or there is none
    assign bank_switch[bank] = load_i || plain_grant_i[bank] || !offer_valid[bank]
                               || (offer_lane[bank] & held) != '0;
  end

  // Pick the next merge the same way
  assign merge_next = lowest_lane(pick_merge);
  assign merge_switch = load_i || op_grant_i || !op_valid_o || (merge_lane & op_held) != '0;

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
      data    = data | (merge_next[lane] ? pick_data[lane] : '0);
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

  // Clear granted lanes; displaced lanes stay pending for the next wave
  always_comb begin
    granted = op_grant_i ? merge_lane : '0;
    for (int bank = 0; bank < Banks; bank++) begin
      if (plain_grant_i[bank]) begin
        granted = granted | offer_lane[bank];
      end
    end
  end

  assign pending_next = pending & ~granted;
  assign retire_o = head_valid && pending_next == '0;

  // Offer a warp moving up in the next cycle, and nothing once the head is empty
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_valid <= '0;
      offer_lane  <= '0;
      op_valid_o  <= 1'b0;
      merge_lane  <= '0;
    end else if (!load_i && (!head_valid || retire_o)) begin
      offer_valid <= '0;
      offer_lane  <= '0;
      op_valid_o  <= 1'b0;
      merge_lane  <= '0;
    end else begin
      for (int bank = 0; bank < Banks; bank++) begin
        if (bank_switch[bank]) begin
          offer_valid[bank] <= next_on_bank[bank] != '0;
          offer_lane[bank]  <= next_on_bank[bank];
        end
      end
      if (merge_switch) begin
        op_valid_o <= merge_next != '0;
        merge_lane <= merge_next;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int bank = 0; bank < Banks; bank++) begin
      if (bank_switch[bank]) begin
        offer_row[bank]  <= next_row[bank];
        offer_code[bank] <= next_code[bank];
      end
    end
    if (merge_switch) begin
      op_o <= merge_op;
    end
  end

  assign plain_banks_o = offer_valid;
  assign rows_o = offer_row;
  assign write_code_o = offer_code;
  assign plain_write_o = head_write;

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
      written_o <= retire_o;
    end
  end

  always_ff @(posedge clk) begin
    written_slot_o <= head_slot;
  end

  assign busy_o = head_valid;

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
  grant_only_offered_a :
  assert property (@(posedge clk) disable iff (!rst_n) (plain_grant_i & ~plain_banks_o) == '0);
  op_grant_only_offered_a :
  assert property (@(posedge clk) disable iff (!rst_n) op_grant_i |-> op_valid_o);
  pending_only_when_valid_a :
  assert property (@(posedge clk) disable iff (!rst_n) !head_valid |-> pending == '0);
  offers_pending_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ((granted & ~pending) == '0) && ((merge_lane & ~pending) == '0));
  for (genvar bank = 0; bank < Banks; bank++) begin : g_checks
    offer_on_bank_a :
    assert property (@(posedge clk) disable iff (!rst_n)
                     offer_valid[bank] |-> $onehot(offer_lane[bank])
                                           && (offer_lane[bank] & partial & {Lanes{head_write}}) == '0);
  end
`endif

endmodule
