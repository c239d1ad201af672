// Target bank arbiter

(* keep_hierarchy *)
module imd_target_arb
  import imd_pkg::*;
  import imd_target_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault,
    parameter type aop_t = imd_target_pkg::aop_t,
    localparam int unsigned Banks = Cfg.banks,
    localparam int unsigned BankW = $clog2(Banks),
    localparam int unsigned Requesters = 3,
    localparam int unsigned Sources = 5
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic    [    ShareW-1:0]            remote_share_i,
    input  logic                                remote_demand_i,
    // Atomic pipeline: the operation reading its banks, the next ahead, the next write-back
    input  astage_t                             enter_stage_i,
    input  astage_t                             correct_stage_i,
    input  astage_t                             wb_next_i,
    // Operations offered by every source, indexed by src_e
    input  logic    [   Sources-1:0]            op_valid_i,
    input  aop_t    [   Sources-1:0]            op_i,
    output logic    [   Sources-1:0]            op_grant_o,
    output logic                                enter_o,
    output aop_t                                enter_op_o,
    output logic    [     Banks-1:0]            op_read_banks_o,
    // Plain requests: ordered, bulk, local
    input  logic    [Requesters-1:0][Banks-1:0] plain_banks_i,
    input  logic    [Requesters-1:0][Banks-1:0] pair_banks_i,
    output logic    [Requesters-1:0][Banks-1:0] plain_grant_o
);

  localparam int unsigned Ordered = 0;
  localparam int unsigned Bulk = 1;
  localparam int unsigned Local = 2;
  localparam int unsigned QueueSources = 4;
  localparam int unsigned DeficitW = 16;
  localparam int signed DeficitLimit = 4 * 16 * int'(Banks);
  // The charge comes one cycle late, so the credit side holds one more cycle's entitlement
  localparam int signed CreditLimit = DeficitLimit + 16 * int'(Banks) + 1;
  localparam int unsigned ShareMax = 16;

  typedef logic [Banks-1:0] banks_t;

  // Deficit of remote bank cycles in sixteenths
  logic signed [DeficitW-1:0] deficit;
  logic signed [DeficitW-1:0] deficit_next;
  logic                       remote_owed;
  logic                       charge_demand;

  logic                       bulk_first;
  logic        [         1:0] last_source;

  // Per-cycle state
  logic        [ Sources-1:0] eligible;
  logic        [ Sources-1:0] picked;
  aop_t                       op;
  logic                       op_remote;
  logic                       op_local;
  logic                       remote_first;
  banks_t                     wb_banks;
  banks_t     [  Sources-1:0] source_banks;
  banks_t     [  Sources-1:0] source_piggyback;
  banks_t                     charge_mask;
  banks_t                     op_banks;
  banks_t                     piggyback;
  logic                       op_granted;
  banks_t                     taken;
  logic        [         5:0] remote_banks;
  int signed                  entitlement;
  int signed                  deficit_sum;

  // Reserve the banks the write-back register writes next cycle
  always_comb begin
    wb_banks = '0;
    for (int word = 0; word < 2; word++) begin
      wb_banks[{wb_next_i.pair[BankW-2:0], 1'(word)}] = wb_next_i.write && wb_next_i.words[word];
    end
  end

  // Keep an operation back while a result it needs is not final. A granted operation reads its
  // banks next cycle, so the operation reading now is one ahead and the correct stage two ahead.
  always_comb begin
    for (int source = 0; source < Sources; source++) begin
      logic fp;
      logic ahead;
      logic two_ahead;
      fp = (op_i[source].kind == AopAmo) && amo_is_fp(op_i[source].amo);
      ahead = enter_stage_i.valid && enter_stage_i.pair == op_i[source].pair
              && |(enter_stage_i.words & op_i[source].words);
      two_ahead = correct_stage_i.valid && correct_stage_i.pair == op_i[source].pair
                  && |(correct_stage_i.words & op_i[source].words);
      eligible[source] = op_valid_i[source]
                         && !(ahead && (enter_stage_i.fp || fp))
                         && !(two_ahead && correct_stage_i.fp);
    end
  end

  // Pick one operation: scrubs first, the queues in turn
  always_comb begin
    logic [1:0] source;
    picked = '0;
    source = '0;
    if (eligible[SrcScrub]) begin
      picked[SrcScrub] = 1'b1;
    end else begin
      for (int offset = QueueSources; offset >= 1; offset--) begin
        source = last_source + 2'(offset);
        if (eligible[{1'b0, source}]) begin
          picked = '0;
          picked[{1'b0, source}] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    op = '0;
    for (int source = 0; source < Sources; source++) begin
      if (picked[source]) begin
        op = op_i[source];
      end
    end
  end

  assign op_remote = picked[SrcOrdered] || picked[SrcBulk];
  assign op_local  = picked[SrcOwn] || picked[SrcLocal];

  // Decode every source's banks beside the pick, so the pick only selects them. An operation may
  // share a bank with the write-back of the same word and take its value. It shares only a bank
  // that is written, because an unwritten bank is not reserved and a plain access may take it.
  always_comb begin
    for (int source = 0; source < Sources; source++) begin
      source_banks[source]     = '0;
      source_piggyback[source] = '0;
      for (int word = 0; word < 2; word++) begin
        source_banks[source][{op_i[source].pair[BankW-2:0], 1'(word)}] = op_i[source].words[word];
        source_piggyback[source][{op_i[source].pair[BankW-2:0], 1'(word)}] =
            op_i[source].words[word] && wb_next_i.write && wb_next_i.words[word]
            && wb_next_i.pair == op_i[source].pair;
      end
    end
  end

  always_comb begin
    op_banks  = '0;
    piggyback = '0;
    for (int source = 0; source < Sources; source++) begin
      op_banks  = op_banks | (picked[source] ? source_banks[source] : '0);
      piggyback = piggyback | (picked[source] ? source_piggyback[source] : '0);
    end
  end

  function automatic banks_t plain_take(banks_t request, banks_t pair, banks_t blocked);
    banks_t grant;
    grant = request & ~blocked;
    for (int bank = 0; bank < Banks; bank += 2) begin
      if (pair[bank] && pair[bank+1]) begin
        grant[bank]   = grant[bank] && grant[bank+1];
        grant[bank+1] = grant[bank];
      end
    end
    return grant;
  endfunction

  // Grant in priority order: write-back, scrub, then the side that is owed bank cycles
  always_comb begin
    logic first_remote;
    taken         = wb_banks;
    op_granted    = 1'b0;
    plain_grant_o = '0;
    first_remote  = remote_first;

    if (picked[SrcScrub] && (op_banks & taken & ~piggyback) == '0) begin
      op_granted = 1'b1;
      taken      = taken | op_banks;
    end

    for (int side = 0; side < 2; side++) begin
      logic remote_turn;
      logic bulk_turn;
      remote_turn = (side == 0) ? first_remote : !first_remote;
      bulk_turn   = bulk_first;
      if (remote_turn) begin
        if (op_remote && (op_banks & taken & ~piggyback) == '0) begin
          op_granted = 1'b1;
          taken      = taken | op_banks;
        end
        for (int turn = 0; turn < 2; turn++) begin
          if (bulk_turn) begin
            plain_grant_o[Bulk] = plain_take(plain_banks_i[Bulk], pair_banks_i[Bulk], taken);
            taken = taken | plain_grant_o[Bulk];
          end else begin
            plain_grant_o[Ordered] =
                plain_take(plain_banks_i[Ordered], pair_banks_i[Ordered], taken);
            taken = taken | plain_grant_o[Ordered];
          end
          bulk_turn = !bulk_turn;
        end
      end else begin
        if (op_local && (op_banks & taken & ~piggyback) == '0) begin
          op_granted = 1'b1;
          taken      = taken | op_banks;
        end
        plain_grant_o[Local] = plain_take(plain_banks_i[Local], pair_banks_i[Local], taken);
        taken = taken | plain_grant_o[Local];
      end
    end
  end

  assign enter_o = op_granted;
  assign enter_op_o = op;
  assign op_grant_o = op_granted ? picked : '0;
  assign op_read_banks_o = op_granted ? op_banks & ~piggyback : '0;

  // Charge the share for every bank cycle while remote requests wait, from last cycle's
  // registered grants, so the charge stays off the grant path
  always_comb begin
    int unsigned share;
    share = (int'(remote_share_i) > ShareMax) ? ShareMax : int'(remote_share_i);
    entitlement = int'(share * Banks) + ((share != 0) ? 1 : 0);
    remote_banks = 6'($countones(charge_mask));
    deficit_sum = int'(deficit) + entitlement - 16 * int'(remote_banks);
    if (!charge_demand) begin
      deficit_next = deficit;
    end else if (deficit_sum > CreditLimit) begin
      deficit_next = DeficitW'(CreditLimit);
    end else if (deficit_sum < -DeficitLimit) begin
      deficit_next = DeficitW'(-DeficitLimit);
    end else begin
      deficit_next = DeficitW'(deficit_sum);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      deficit       <= '0;
      remote_owed   <= 1'b0;
      charge_demand <= 1'b0;
      charge_mask   <= '0;
      bulk_first    <= 1'b0;
      last_source   <= '0;
    end else begin
      bulk_first    <= !bulk_first;
      charge_demand <= remote_demand_i;
      charge_mask   <= plain_grant_o[Ordered] | plain_grant_o[Bulk]
                       | ((op_granted && op_remote) ? op_banks : '0);
      deficit       <= deficit_next;
      remote_owed   <= deficit_next > 0;
      if (op_granted && !picked[SrcScrub]) begin
        for (int source = 0; source < QueueSources; source++) begin
          if (picked[source]) begin
            last_source <= 2'(source);
          end
        end
      end
    end
  end

  // A write-back reserves its banks whatever its kind, and only the round stage says whether it
  // writes
  logic unused_stage_bits;
  assign unused_stage_bits = wb_next_i.valid ^ wb_next_i.fp ^ enter_stage_i.write
                             ^ correct_stage_i.write;

  // Ignore credit left from a higher share once the share is 0
  assign remote_first = remote_owed && remote_share_i != '0;

`ifndef SYNTHESIS
  banks_granted_once_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ((plain_grant_o[Ordered] & plain_grant_o[Bulk]) | (plain_grant_o[Ordered]
                    & plain_grant_o[Local]) | (plain_grant_o[Bulk] & plain_grant_o[Local])) == '0);
  plain_not_on_operation_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   enter_o |-> ((plain_grant_o[Ordered] | plain_grant_o[Bulk]
                                 | plain_grant_o[Local]) & op_banks) == '0);
  write_back_priority_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ((plain_grant_o[Ordered] | plain_grant_o[Bulk] | plain_grant_o[Local]
                     | op_read_banks_o) & wb_banks) == '0);
  one_pick_a :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(picked));
  deficit_bounded_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   int'(deficit) <= CreditLimit && int'(deficit) >= -DeficitLimit);
`endif

endmodule
