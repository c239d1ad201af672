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
    localparam int unsigned CodeW = bank_word_bits(Cfg)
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
    // Words the atomic pipeline has read and not yet written
    input  astage_t                           correct_stage_i,
    input  astage_t                           execute_stage_i,
    input  astage_t                           round_stage_i,
    // Read return and retirement
    output logic       [Lanes-1:0]            read_lanes_o,
    output logic       [Lanes-1:0][BankW-1:0] lane_banks_o,
    output logic       [SlotW-1:0]            slot_o,
    output logic                              retire_o,
    output err_event_t                        reject_o,
    output logic                              busy_o
);

  typedef logic [Lanes-1:0] lanes_t;

  // Head register
  logic                                          head_valid;
  logic                                          head_write;
  lanes_t                                        head_active;
  lanes_t                                        pending;
  lanes_t                                        held;
  lanes_t                                        eligible;
  lanes_t                                        partial;
  logic       [      Lanes-1:0][WordOffsetW-1:0] head_word;
  logic       [      Lanes-1:0][            3:0] head_byte_en;
  logic       [      Lanes-1:0][           31:0] head_data;
  logic       [      Lanes-1:0][      LaneW-1:0] leader_lane;
  logic       [      SlotW-1:0]                  head_slot;
  err_event_t                                    range_event;

  // Load decode
  lanes_t                                        usable;
  logic       [      Lanes-1:0][      LaneW-1:0] load_leader;
  lanes_t                                        load_partial;
  lanes_t                                        load_pending;
  logic       [      Lanes-1:0][            3:0] merged_byte_en;
  logic       [      Lanes-1:0][           31:0] merged_data;
  logic       [WordOffsetW-1:0]                  range_word;

  // Per-cycle wave
  logic       [      Banks-1:0][      Lanes-1:0] on_bank;
  logic       [      Banks-1:0][      Lanes-1:0] first_on_bank;
  lanes_t                                        leaders;
  lanes_t                                        plain_lanes;
  lanes_t                                        merge_leaders;
  lanes_t                                        merge_onehot;
  logic       [WordOffsetW-1:0]                  merge_word;
  logic       [            3:0]                  merge_byte_en;
  logic       [           31:0]                  merge_data;
  lanes_t                                        granted;
  lanes_t                                        pending_next;
  logic       [      Lanes-1:0][       RowW-1:0] head_row;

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
      leader_lane  <= load_leader;
      head_slot    <= slot_index_i;
    end
  end

  assign reject_o = range_event;

  // The hold does not depend on the kind of operation
  logic unused_stage_fp;
  assign unused_stage_fp = ^{correct_stage_i.fp, correct_stage_i.write, execute_stage_i.fp,
                             execute_stage_i.write, round_stage_i.fp, round_stage_i.write};

  // Hold lanes whose word an operation ahead has read and not yet written
  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      logic [PairW-1:0] pair;
      logic             half;
      pair = PairW'(head_word[lane] >> 1);
      half = head_word[lane][0];
      held[lane] = (correct_stage_i.valid && correct_stage_i.pair == pair
                    && correct_stage_i.words[half])
                   || (execute_stage_i.valid && execute_stage_i.pair == pair
                       && execute_stage_i.words[half])
                   || (round_stage_i.valid && round_stage_i.pair == pair
                       && round_stage_i.words[half]);
    end
  end

  assign eligible = pending & ~held;

  // A partial-word leader goes to the atomic pipeline and leaves its bank idle here
  assign plain_lanes = head_write ? ~partial : '1;

  // Pick the lowest eligible lane on every bank
  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      head_row[lane] = RowW'(head_word[lane] >> BankW);
      for (int bank = 0; bank < Banks; bank++) begin
        on_bank[bank][lane] = eligible[lane] && int'(head_word[lane][BankW-1:0]) == bank;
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
        .plain_lanes_i(plain_lanes),
        .rows_i(head_row),
        .data_i(head_data),
        .first_o(first_on_bank[bank]),
        .plain_o(plain_banks_o[bank]),
        .row_o(rows_o[bank]),
        .code_o(write_code_o[bank])
    );
  end

  always_comb begin
    leaders = '0;
    for (int bank = 0; bank < Banks; bank++) begin
      leaders = leaders | first_on_bank[bank];
    end
  end

  assign merge_leaders = leaders & partial & {Lanes{head_write}};

  assign plain_write_o = head_write;

  // Offer the lowest partial leader as a merge
  always_comb begin
    merge_onehot  = lowest_lane(merge_leaders);
    merge_word    = '0;
    merge_byte_en = '0;
    merge_data    = '0;
    for (int lane = 0; lane < Lanes; lane++) begin
      merge_word    = merge_word | (merge_onehot[lane] ? head_word[lane] : '0);
      merge_byte_en = merge_byte_en | (merge_onehot[lane] ? head_byte_en[lane] : '0);
      merge_data    = merge_data | (merge_onehot[lane] ? head_data[lane] : '0);
    end
  end

  always_comb begin
    op_o         = '0;
    op_o.kind    = AopMerge;
    op_o.amo     = AmoAdd;
    op_o.pair    = PairW'(merge_word >> 1);
    op_o.words   = merge_word[0] ? 2'b10 : 2'b01;
    op_o.operand = {32'h0, merge_data};
    op_o.byte_en = merge_byte_en;
    op_o.source  = SrcLocal;
    op_o.sm      = node_id_i;
    op_o.slot    = head_slot;
    op_o.lane    = lane_index(merge_onehot);
  end

  assign op_valid_o = head_valid && (merge_leaders != '0);

  // Clear granted lanes; displaced lanes stay pending for the next wave
  always_comb begin
    granted = op_grant_i ? merge_onehot : '0;
    for (int bank = 0; bank < Banks; bank++) begin
      if (plain_grant_i[bank]) begin
        granted = granted | (first_on_bank[bank] & plain_lanes);
      end
    end
  end

  assign pending_next = pending & ~granted;
  assign retire_o = head_valid && pending_next == '0;

  // Every lane that shares a granted leader's word takes its data
  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      read_lanes_o[lane] = !head_write && head_active[lane] && granted[leader_lane[lane]];
      lane_banks_o[lane] = head_word[lane][BankW-1:0];
    end
  end

  assign slot_o = head_slot;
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
  one_leader_per_bank_a :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      leaders
  ) == $countones(
      plain_banks_o
  ) + $countones(
      merge_leaders
  ));
`endif

endmodule
