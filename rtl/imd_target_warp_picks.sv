// Target warp bank offers

(* keep_hierarchy *)
module imd_target_warp_picks
  import imd_pkg::*;
  import imd_target_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault,
    parameter int unsigned Entries = 2,
    parameter int unsigned FirstBank = 0,
    parameter int unsigned PickBanks = Cfg.banks / 4,
    localparam int unsigned EntryW = (Entries > 1) ? $clog2(Entries) : 1,
    localparam int unsigned Banks = Cfg.banks,
    localparam int unsigned BankW = $clog2(Banks),
    localparam int unsigned RowW = WordOffsetW - BankW,
    localparam int unsigned CodeW = bank_word_bits(Cfg),
    localparam int unsigned OpSources = 5,
    localparam int unsigned Holders = OpSources + 4
) (
    input  logic                                                      clk,
    input  logic                                                      rst_n,
    // Head and decode register
    input  logic                                                      head_valid_i,
    input  logic                                                      head_write_i,
    input  logic    [    Lanes-1:0]                                   pending_i,
    input  logic    [    Lanes-1:0]                                   partial_i,
    input  logic    [    Lanes-1:0][WordOffsetW-1:0]                  head_word_i,
    input  logic    [    Lanes-1:0][      CodeW-1:0]                  head_code_i,
    // Warp entering the decode register
    input  logic                                                      push_i,
    input  logic    [  Entries-1:0]                                   entry_write_i,
    input  logic    [  Entries-1:0][      Lanes-1:0]                  entry_pending_i,
    input  logic    [  Entries-1:0][      Lanes-1:0]                  entry_partial_i,
    input  logic    [  Entries-1:0][      Lanes-1:0][WordOffsetW-1:0] entry_word_i,
    input  logic    [  Entries-1:0][      Lanes-1:0][      CodeW-1:0] entry_code_i,
    // Every bank's offered lane and grant, and the merge on offer
    input  logic    [    Banks-1:0][      Lanes-1:0]                  offer_lane_i,
    input  logic    [    Banks-1:0]                                   plain_grant_i,
    input  logic    [    Lanes-1:0]                                   merge_lane_i,
    input  logic                                                      op_grant_i,
    // Words of every operation source's offer and of the atomic pipeline
    input  astage_t [  Holders-1:0]                                   holders_i,
    // Offer registers of this part's banks
    output logic    [PickBanks-1:0]                                   offer_valid_o,
    output logic    [PickBanks-1:0][      Lanes-1:0]                  offer_lane_o,
    output logic    [PickBanks-1:0][       RowW-1:0]                  offer_row_o,
    output logic    [PickBanks-1:0][      CodeW-1:0]                  offer_code_o
);

  localparam int unsigned CountW = $clog2(Entries + 1);

  typedef logic [Lanes-1:0] lanes_t;

  // Own copy of the decode register order, which the head module keeps as well
  logic   [   CountW-1:0]                  count;
  logic   [   CountW-1:0]                  count_next;
  logic   [   EntryW-1:0]                  read_ptr;
  logic                                    next_valid;

  // Next warp in the decode register
  logic                                    next_write;
  lanes_t                                  next_pending;
  lanes_t                                  next_partial;
  logic   [    Lanes-1:0][WordOffsetW-1:0] next_word;
  logic   [    Lanes-1:0][      CodeW-1:0] next_code;

  // Per-cycle wave
  logic   [    Banks-1:0][      Lanes-1:0] lanes;
  lanes_t                                  held;
  lanes_t                                  next_held;
  lanes_t                                  offered;
  logic                                    from_head;
  lanes_t                                  pick_plain;
  logic   [    Lanes-1:0][WordOffsetW-1:0] pick_word;
  logic   [    Lanes-1:0][      CodeW-1:0] pick_code;
  logic   [    Lanes-1:0][       RowW-1:0] pick_row;
  logic   [PickBanks-1:0][      Lanes-1:0] on_bank;
  logic   [PickBanks-1:0][      Lanes-1:0] next_on_bank;
  logic   [PickBanks-1:0][       RowW-1:0] next_row;
  logic   [PickBanks-1:0][      CodeW-1:0] next_code_bank;
  logic   [PickBanks-1:0]                  bank_switch;
  lanes_t                                  granted;
  logic                                    retire;
  logic                                    take;

  // Take this part's offers from its own registers
  always_comb begin
    lanes = offer_lane_i;
    for (int bank = 0; bank < PickBanks; bank++) begin
      lanes[FirstBank+bank] = offer_lane_o[bank];
    end
  end

  logic unused_own_lanes;
  assign unused_own_lanes = ^offer_lane_i[FirstBank+:PickBanks];

  // Select the oldest decoded warp
  assign next_write   = entry_write_i[read_ptr];
  assign next_pending = entry_pending_i[read_ptr];
  assign next_partial = entry_partial_i[read_ptr];
  assign next_word    = entry_word_i[read_ptr];
  assign next_code    = entry_code_i[read_ptr];

  // Retire the head as the head module does
  always_comb begin
    granted = op_grant_i ? merge_lane_i : '0;
    for (int bank = 0; bank < Banks; bank++) begin
      if (plain_grant_i[bank]) begin
        granted = granted | lanes[bank];
      end
    end
  end

  assign retire = head_valid_i && (pending_i & ~granted) == '0;
  assign take = next_valid && (!head_valid_i || retire);

  // Follow the decode register from the pushes and loads, so its order comes from registers here
  assign count_next = count + CountW'(push_i) - CountW'(take);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count      <= '0;
      read_ptr   <= '0;
      next_valid <= 1'b0;
    end else begin
      count      <= count_next;
      next_valid <= count_next != '0;
      if (take) begin
        read_ptr <= (read_ptr == EntryW'(Entries - 1)) ? '0 : read_ptr + 1'b1;
      end
    end
  end

  // Hold plain lanes whose word an operation offered or in the pipeline will write, from
  // registers only, for the head and for the next warp
  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      logic [PairW-1:0] pair;
      logic [PairW-1:0] next_pair;
      pair = PairW'(head_word_i[lane] >> 1);
      next_pair = PairW'(next_word[lane] >> 1);
      held[lane] = 1'b0;
      next_held[lane] = 1'b0;
      for (int index = 0; index < Holders; index++) begin
        if (holders_i[index].valid && holders_i[index].words[head_word_i[lane][0]]
            && holders_i[index].pair == pair) begin
          held[lane] = 1'b1;
        end
        if (holders_i[index].valid && holders_i[index].words[next_word[lane][0]]
            && holders_i[index].pair == next_pair) begin
          next_held[lane] = 1'b1;
        end
      end
    end
  end

  // Pick from the head while it has lanes not on offer, else from the next warp
  always_comb begin
    offered = merge_lane_i;
    for (int bank = 0; bank < Banks; bank++) begin
      offered = offered | lanes[bank];
    end
  end

  assign from_head = (pending_i & ~offered) != '0;

  always_comb begin
    if (from_head) begin
      pick_plain = pending_i & ~held & ~(head_write_i ? partial_i : '0);
      pick_word  = head_word_i;
      pick_code  = head_code_i;
    end else begin
      pick_plain = next_pending & ~next_held & ~(next_write ? next_partial : '0);
      pick_word  = next_word;
      pick_code  = next_code;
    end
  end

  // Pick each bank's next lane beside the one it offers now
  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      pick_row[lane] = RowW'(pick_word[lane] >> BankW);
    end
    for (int bank = 0; bank < PickBanks; bank++) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        on_bank[bank][lane] = pick_plain[lane] && int'(pick_word[lane][BankW-1:0]) == FirstBank + bank
                              && !(from_head && offer_lane_o[bank][lane]);
      end
    end
  end

  for (genvar bank = 0; bank < PickBanks; bank++) begin : g_bank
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
        .code_o(next_code_bank[bank])
    );

    // Move on once the lane is granted, or when the offered lane is held or there is none
    assign bank_switch[bank] = plain_grant_i[FirstBank+bank] || !offer_valid_o[bank]
                               || (offer_lane_o[bank] & held) != '0;
  end

  // Offer the next warp as it is loaded, and nothing once the head is empty
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_valid_o <= '0;
      offer_lane_o  <= '0;
    end else begin
      for (int bank = 0; bank < PickBanks; bank++) begin
        if (take || (bank_switch[bank] && head_valid_i && !retire)) begin
          offer_valid_o[bank] <= (take || from_head) && next_on_bank[bank] != '0;
          offer_lane_o[bank]  <= (take || from_head) ? next_on_bank[bank] : '0;
        end else if (!head_valid_i || retire) begin
          offer_valid_o[bank] <= 1'b0;
          offer_lane_o[bank]  <= '0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int bank = 0; bank < PickBanks; bank++) begin
      if (take || bank_switch[bank]) begin
        offer_row_o[bank]  <= next_row[bank];
        offer_code_o[bank] <= next_code_bank[bank];
      end
    end
  end

`ifndef SYNTHESIS
  grant_only_offered_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (plain_grant_i[FirstBank+:PickBanks] & ~offer_valid_o) == '0);
  for (genvar bank = 0; bank < PickBanks; bank++) begin : g_checks
    offer_on_bank_a :
    assert property (@(posedge clk) disable iff (!rst_n) offer_valid_o[bank] |-> $onehot(
        offer_lane_o[bank]
    ) && (offer_lane_o[bank] & partial_i & {Lanes{head_write_i}}) == '0 &&
        (offer_lane_o[bank] & ~pending_i) == '0);
    offer_lane_only_valid_a :
    assert property (@(posedge clk) disable iff (!rst_n)
                     !offer_valid_o[bank] |-> offer_lane_o[bank] == '0);
  end
`endif

endmodule
