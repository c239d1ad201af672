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
    // Atomic pipeline
    input  astage_t                             correct_stage_i,
    input  astage_t                             execute_stage_i,
    input  logic                                wb_valid_i,
    input  logic    [     PairW-1:0]            wb_pair_i,
    input  logic    [           1:0]            wb_words_i,
    output logic    [     Banks-1:0]            wb_banks_o,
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
  localparam int unsigned ShareMax = 16;

  typedef logic [Banks-1:0] banks_t;

  // Deficit of remote bank cycles in sixteenths
  logic signed [DeficitW-1:0] deficit;
  logic                       bulk_first;
  logic        [         1:0] last_source;

  // Per-cycle state
  logic        [ Sources-1:0] eligible;
  logic        [ Sources-1:0] picked;
  aop_t                       op;
  logic                       op_remote;
  logic                       op_local;
  logic                       remote_first;
  banks_t                     op_banks;
  banks_t                     piggyback;
  logic                       op_granted;
  banks_t                     taken;
  int unsigned                remote_banks;
  int signed                  entitlement;
  int signed                  deficit_sum;

  // Banks written back this cycle
  always_comb begin
    wb_banks_o = '0;
    for (int word = 0; word < 2; word++) begin
      wb_banks_o[{wb_pair_i[BankW-2:0], 1'(word)}] = wb_valid_i && wb_words_i[word];
    end
  end

  // The interlock reads the correct and execute stages only, and the banks of a write-back come
  // from the write-back register in its own cycle
  logic unused_stage_write;
  assign unused_stage_write = correct_stage_i.write ^ execute_stage_i.write;

  // Keep an operation back while a result it needs is not final
  always_comb begin
    for (int source = 0; source < Sources; source++) begin
      logic fp;
      logic ahead;
      logic two_ahead;
      fp = (op_i[source].kind == AopAmo) && amo_is_fp(op_i[source].amo);
      ahead = correct_stage_i.valid && correct_stage_i.pair == op_i[source].pair
              && |(correct_stage_i.words & op_i[source].words);
      two_ahead = execute_stage_i.valid && execute_stage_i.pair == op_i[source].pair
                  && |(execute_stage_i.words & op_i[source].words);
      eligible[source] = op_valid_i[source]
                         && !(ahead && (correct_stage_i.fp || fp))
                         && !(two_ahead && execute_stage_i.fp);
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

  // An operation may share a bank with the write-back of the same word and take its value
  always_comb begin
    op_banks  = '0;
    piggyback = '0;
    for (int word = 0; word < 2; word++) begin
      op_banks[{op.pair[BankW-2:0], 1'(word)}] = (picked != '0) && op.words[word];
      piggyback[{
        op.pair[BankW-2:0], 1'(word)
      }] = (picked != '0) && op.words[word] && wb_valid_i && wb_words_i[word] &&
          wb_pair_i == op.pair;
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
    taken         = wb_banks_o;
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

  // Charge the share for every bank cycle while remote requests wait
  always_comb begin
    int unsigned share;
    share = (int'(remote_share_i) > ShareMax) ? ShareMax : int'(remote_share_i);
    entitlement = int'(share * Banks) + ((share != 0) ? 1 : 0);
    remote_banks = $countones(plain_grant_o[Ordered] | plain_grant_o[Bulk]) +
        ((op_granted && op_remote) ? $countones(op_banks) : 0);
    deficit_sum = int'(deficit) + entitlement - 16 * int'(remote_banks);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      deficit     <= '0;
      bulk_first  <= 1'b0;
      last_source <= '0;
    end else begin
      bulk_first <= !bulk_first;
      if (remote_demand_i) begin
        if (deficit_sum > DeficitLimit) begin
          deficit <= DeficitW'(DeficitLimit);
        end else if (deficit_sum < -DeficitLimit) begin
          deficit <= DeficitW'(-DeficitLimit);
        end else begin
          deficit <= DeficitW'(deficit_sum);
        end
      end
      if (op_granted && !picked[SrcScrub]) begin
        for (int source = 0; source < QueueSources; source++) begin
          if (picked[source]) begin
            last_source <= 2'(source);
          end
        end
      end
    end
  end

  // Ignore credit left from a higher share once the share is 0
  assign remote_first = deficit > 0 && remote_share_i != '0;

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
                     | op_read_banks_o) & wb_banks_o) == '0);
  one_pick_a :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(picked));
  deficit_bounded_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   int'(deficit) <= DeficitLimit && int'(deficit) >= -DeficitLimit);
`endif

endmodule
