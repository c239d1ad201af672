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
  localparam int unsigned Pairs = Banks / 2;
  localparam int unsigned PairIndexW = BankW - 1;
  localparam int unsigned DeficitW = 16;
  localparam int signed DeficitLimit = 4 * 16 * int'(Banks);
  // The charge comes one cycle late, so the credit side holds one more cycle's entitlement
  localparam int signed CreditLimit = DeficitLimit + 16 * int'(Banks) + 1;
  localparam int unsigned ShareMax = 16;
  // Copies of the order flops, one per group of bank pairs
  localparam int unsigned OrderCopies = 4;

  typedef logic [Banks-1:0] banks_t;

  // Side of the one operation in a bank pair
  typedef enum logic [1:0] {
    SideNone   = 2'd0,
    SideScrub  = 2'd1,
    SideRemote = 2'd2,
    SideLocal  = 2'd3
  } side_e;

  typedef logic [Requesters-1:0][1:0] pair_plain_t;

  // Deficit of remote bank cycles in sixteenths
  logic signed [    DeficitW-1:0]                   deficit;
  logic signed [    DeficitW-1:0]                   deficit_next;
  logic                                             charge_demand;
  banks_t                                           charge_mask;
  banks_t                                           charge_next;
  int signed                                        entitlement;
  int signed                                        deficit_sum;
  logic        [             5:0]                   remote_banks;

  // Order of the cycle
  logic        [ OrderCopies-1:0]                   remote_first;
  logic        [ OrderCopies-1:0]                   bulk_first;
  // Queue sources that come ahead of each one in the rotation after the last one granted
  logic        [QueueSources-1:0][QueueSources-1:0] ahead_of;
  logic        [QueueSources-1:0][QueueSources-1:0] ahead_of_next;

  // Copies of the atomic pipeline's stages, loaded from the grants
  astage_t                                          entered;
  astage_t                                          correcting;
  astage_t                                          entered_next;
  astage_t                                          executing;
  astage_t                                          rounding;
  banks_t                                           rounding_banks;
  banks_t                                           rounding_banks_next;

  // Per-cycle state
  logic        [     Sources-1:0]                   fp;
  logic        [     Sources-1:0]                   eligible;
  logic        [     Sources-1:0]                   picked;
  logic        [     Sources-1:0]                   same_pair;
  logic        [     Sources-1:0]                   wb_blocked;
  logic        [     Sources-1:0]                   fits;
  logic        [     Sources-1:0][       Pairs-1:0] fits_in_pair;
  banks_t      [     Sources-1:0]                   source_banks;
  banks_t      [     Sources-1:0]                   source_piggyback;
  logic        [     Sources-1:0][       Pairs-1:0] in_pair;
  banks_t                                           wb_banks;
  banks_t                                           remote_op_banks;
  banks_t                                           ahead_remote;
  banks_t                                           ahead_local;
  pair_plain_t [       Pairs-1:0]                   alone;
  logic                                             op_granted;

  function automatic side_e source_side(int source);
    if (source == int'(SrcScrub)) begin
      return SideScrub;
    end else if (source == int'(SrcOrdered) || source == int'(SrcBulk)) begin
      return SideRemote;
    end
    return SideLocal;
  endfunction

  // Order of the queue sources after a grant to one of them: the next one first, itself last
  function automatic logic [QueueSources-1:0][QueueSources-1:0] rotation_after(int last);
    logic [QueueSources-1:0][QueueSources-1:0] ahead;
    for (int source = 0; source < QueueSources; source++) begin
      for (int other = 0; other < QueueSources; other++) begin
        logic [1:0] source_turn;
        logic [1:0] other_turn;
        source_turn = 2'(source - last - 1);
        other_turn = 2'(other - last - 1);
        ahead[source][other] = other_turn < source_turn;
      end
    end
    return ahead;
  endfunction

  // Take a plain requester's words of a pair, both or neither where they form one access
  function automatic logic [1:0] plain_take(logic [1:0] request, logic paired, logic [1:0] taken);
    logic [1:0] grant;
    grant = request & ~taken;
    if (paired && grant != 2'b11) begin
      grant = '0;
    end
    return grant;
  endfunction

  // Grant one bank pair's plain requests in priority order: write-back, scrub, then the side
  // that is owed bank cycles, with its operation ahead of its plain requesters, then the other
  // side. The operation is taken to win its words, and the caller decides whether it does.
  function automatic pair_plain_t pair_grant(logic [1:0] reserved, pair_plain_t request,
                                             logic [Requesters-1:0] paired, logic remote_turn,
                                             logic bulk_turn, side_e side, logic [1:0] words);
    pair_plain_t grant;
    logic [1:0] taken;
    grant = '0;
    taken = reserved | ((side == SideScrub) ? words : '0);
    for (int turn = 0; turn < 2; turn++) begin
      if ((turn == 0) == remote_turn) begin
        taken = taken | ((side == SideRemote) ? words : '0);
        if (bulk_turn) begin
          grant[Bulk] = plain_take(request[Bulk], paired[Bulk], taken);
          taken = taken | grant[Bulk];
          grant[Ordered] = plain_take(request[Ordered], paired[Ordered], taken);
          taken = taken | grant[Ordered];
        end else begin
          grant[Ordered] = plain_take(request[Ordered], paired[Ordered], taken);
          taken = taken | grant[Ordered];
          grant[Bulk] = plain_take(request[Bulk], paired[Bulk], taken);
          taken = taken | grant[Bulk];
        end
      end else begin
        taken = taken | ((side == SideLocal) ? words : '0);
        grant[Local] = plain_take(request[Local], paired[Local], taken);
        taken = taken | grant[Local];
      end
    end
    return grant;
  endfunction

  // Grant a pair in each of the four orders and select by the order flops, so the order is not
  // a multiplexer inside the priority chain
  function automatic pair_plain_t ordered_grant(logic [1:0] reserved, pair_plain_t request,
                                                logic [Requesters-1:0] paired, logic remote_turn,
                                                logic bulk_turn, side_e side, logic [1:0] words);
    pair_plain_t grant;
    grant = '0;
    for (int order = 0; order < 4; order++) begin
      if ({remote_turn, bulk_turn} == 2'(order)) begin
        grant = grant | pair_grant(reserved, request, paired, order[1], order[0], side, words);
      end
    end
    return grant;
  endfunction

  // Reserve the banks of the operation in the round stage, which the write-back register writes
  // next cycle. The banks come decoded from this unit's copy of the stages, so the grants start
  // from flops. They are reserved whether or not the operation writes, because the write flag
  // is settled only in the execute stage, and an operation that does not write leaves the
  // bank idle for that cycle.
  always_comb begin
    rounding_banks_next = '0;
    for (int word = 0; word < 2; word++) begin
      rounding_banks_next[{
        executing.pair[BankW-2:0], 1'(word)
      }] = executing.valid && executing.words[word];
    end
  end

  assign wb_banks = rounding_banks;

  // Decode every source's banks and bank pair. An operation may share a bank with the write-back
  // of the same word and take its value, but only where the write-back writes, because the
  // written value is what it takes. Any other operation on a reserved bank waits.
  always_comb begin
    for (int source = 0; source < Sources; source++) begin
      fp[source] = (op_i[source].kind == AopAmo) && amo_is_fp(op_i[source].amo);
      source_banks[source] = '0;
      in_pair[source] = '0;
      in_pair[source][op_i[source].pair[PairIndexW-1:0]] = 1'b1;
      for (int word = 0; word < 2; word++) begin
        source_banks[source][{
          op_i[source].pair[PairIndexW-1:0], 1'(word)
        }] = op_i[source].words[word];
      end
      same_pair[source] = wb_next_i.write && rounding.pair == op_i[source].pair;
      source_piggyback[source] = same_pair[source] ? source_banks[source] & wb_banks : '0;
      wb_blocked[source] = (source_banks[source] & wb_banks) != '0 && !same_pair[source];
    end
  end

  // Keep an operation back while a result it needs is not final. The stages are this unit's own
  // copies of its grants: the operation granted last cycle reads its banks now and the one
  // before is in the correct stage. The compare takes the bank pair and the words, not the row,
  // so an operation on another row of the same banks may wait as well. That wait ends with the
  // floating-point operation's two cycles, and it keeps a full address compare off the pick.
  always_comb begin
    for (int source = 0; source < Sources; source++) begin
      logic ahead;
      logic two_ahead;
      ahead = entered.valid && entered.pair[PairIndexW-1:0] == op_i[source].pair[PairIndexW-1:0]
              && |(entered.words & op_i[source].words);
      two_ahead = correcting.valid && correcting.fp
                  && correcting.pair[PairIndexW-1:0] == op_i[source].pair[PairIndexW-1:0]
                  && |(correcting.words & op_i[source].words);
      eligible[source] = op_valid_i[source] && !(ahead && (entered.fp || fp[source])) && !two_ahead;
    end
  end

  // Pick one operation: scrubs first, then the first queue in the rotation after the last one
  // granted, from a registered table of which queues come ahead of which
  always_comb begin
    picked = '0;
    picked[SrcScrub] = eligible[SrcScrub];
    for (int source = 0; source < QueueSources; source++) begin
      picked[source] = eligible[source] && !eligible[SrcScrub]
                       && (ahead_of[source] & eligible[QueueSources-1:0]) == '0;
    end
  end

  always_comb begin
    ahead_of_next = ahead_of;
    if (op_granted && !picked[SrcScrub]) begin
      for (int source = 0; source < QueueSources; source++) begin
        if (picked[source]) begin
          ahead_of_next = rotation_after(source);
        end
      end
    end
  end

  always_comb begin
    enter_op_o = '0;
    for (int source = 0; source < Sources; source++) begin
      enter_op_o = enter_op_o | (picked[source] ? op_i[source] : '0);
    end
  end

  // Grant every bank pair without an operation. The side that goes first has no operation in
  // a pair whose operation belongs to the other side, so its grants here are the banks taken
  // ahead of that operation.
  always_comb begin
    for (int index = 0; index < Pairs; index++) begin
      pair_plain_t                  request;
      logic        [Requesters-1:0] paired;
      for (int requester = 0; requester < Requesters; requester++) begin
        request[requester] = plain_banks_i[requester][2*index+:2];
        paired[requester]  = &pair_banks_i[requester][2*index+:2];
      end
      alone[index] = ordered_grant(
        wb_banks[2*index+:2],
        request,
        paired,
        remote_first[index*OrderCopies/Pairs],
        bulk_first[index*OrderCopies/Pairs],
        SideNone,
        '0
      );
      ahead_remote[2*index+:2] = remote_first[index*OrderCopies/Pairs] ? '0 : alone[index][Local];
      ahead_local[2*index+:2] = remote_first[index*OrderCopies/Pairs]
                                ? alone[index][Ordered] | alone[index][Bulk] : '0;
    end
  end

  // An operation wins its banks unless a write-back to another word or a plain access of the
  // side ahead of it holds one
  always_comb begin
    for (int source = 0; source < Sources; source++) begin
      banks_t ahead;
      case (source_side(
          source
      ))
        SideRemote: ahead = ahead_remote;
        SideLocal: ahead = ahead_local;
        default: ahead = '0;
      endcase
      fits[source] = !wb_blocked[source] && (source_banks[source] & ahead) == '0;
      for (int index = 0; index < Pairs; index++) begin
        fits_in_pair[source][index] = in_pair[source][index] && !wb_blocked[source]
                                      && (source_banks[source][2*index+:2]
                                          & ahead[2*index+:2]) == '0;
      end
    end
  end

  assign op_grant_o = picked & fits;
  assign op_granted = op_grant_o != '0;
  assign enter_o = op_granted;

  // Read the banks of the granted operation, each pair from its own decision
  always_comb begin
    op_read_banks_o = '0;
    remote_op_banks = '0;
    for (int source = 0; source < Sources; source++) begin
      for (int index = 0; index < Pairs; index++) begin
        if (picked[source] && fits_in_pair[source][index]) begin
          op_read_banks_o[2*index+:2] = op_read_banks_o[2*index+:2]
                                        | (source_banks[source][2*index+:2]
                                           & ~source_piggyback[source][2*index+:2]);
        end
      end
      if (source_side(source) == SideRemote) begin
        remote_op_banks = remote_op_banks | (op_grant_o[source] ? source_banks[source] : '0);
      end
    end
  end

  // Grant every bank pair for each source's operation beside the pick, so the pick only selects
  // among the results
  always_comb begin
    for (int index = 0; index < Pairs; index++) begin
      pair_plain_t                  request;
      logic        [Requesters-1:0] paired;
      pair_plain_t                  chosen;
      for (int requester = 0; requester < Requesters; requester++) begin
        request[requester] = plain_banks_i[requester][2*index+:2];
        paired[requester]  = &pair_banks_i[requester][2*index+:2];
      end
      chosen = (picked == '0) ? alone[index] : '0;
      for (int source = 0; source < Sources; source++) begin
        pair_plain_t with_op;
        with_op = ordered_grant(
          wb_banks[2*index+:2],
          request,
          paired,
          remote_first[index*OrderCopies/Pairs],
          bulk_first[index*OrderCopies/Pairs],
          source_side(
            source
          ),
          source_banks[source][2*index+:2]
        );
        if (picked[source]) begin
          chosen = chosen | (fits_in_pair[source][index] ? with_op : alone[index]);
        end
      end
      for (int requester = 0; requester < Requesters; requester++) begin
        plain_grant_o[requester][2*index+:2] = chosen[requester];
      end
    end
  end

  // Load the stage copies from the granted operation
  always_comb begin
    entered_next       = '0;
    entered_next.valid = op_granted;
    entered_next.fp    = (enter_op_o.kind == AopAmo) && amo_is_fp(enter_op_o.amo);
    entered_next.pair  = enter_op_o.pair;
    entered_next.words = enter_op_o.words;
  end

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

  assign charge_next = plain_grant_o[Ordered] | plain_grant_o[Bulk] | remote_op_banks;

  // Decide the side that goes first from the charged deficit and the share, so a share of 0
  // keeps the remote side from going first from the next cycle on
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      deficit        <= '0;
      remote_first   <= '0;
      charge_demand  <= 1'b0;
      charge_mask    <= '0;
      bulk_first     <= '0;
      ahead_of       <= rotation_after(0);
      entered        <= '0;
      correcting     <= '0;
      executing      <= '0;
      rounding       <= '0;
      rounding_banks <= '0;
    end else begin
      bulk_first     <= ~bulk_first;
      charge_demand  <= remote_demand_i;
      charge_mask    <= charge_next;
      deficit        <= deficit_next;
      remote_first   <= {OrderCopies{deficit_next > 0 && remote_share_i != '0}};
      ahead_of       <= ahead_of_next;
      entered        <= entered_next;
      correcting     <= entered;
      executing      <= correcting;
      rounding       <= executing;
      rounding_banks <= rounding_banks_next;
    end
  end

  // Only the write flag and the pair of the round stage are used here, and the other stage fields
  // are checked against this unit's own copies
  logic unused_stage_bits;
  assign unused_stage_bits = wb_next_i.valid ^ wb_next_i.fp ^ enter_stage_i.write
                             ^ correct_stage_i.write ^ entered.write ^ correcting.write ^ executing.write
                             ^ rounding.write;

`ifndef SYNTHESIS
  // Last queue source granted, for the reference's own rotation, and the picked operation's banks
  logic   [1:0] last_source;
  banks_t       op_banks;

  always_comb begin
    op_banks = '0;
    for (int source = 0; source < Sources; source++) begin
      op_banks = op_banks | (picked[source] ? source_banks[source] : '0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_source <= '0;
    end else if (op_granted && !picked[SrcScrub]) begin
      for (int source = 0; source < QueueSources; source++) begin
        if (picked[source]) begin
          last_source <= 2'(source);
        end
      end
    end
  end

  // Reference: the full address compare against the pipeline's own stage ports, and every bank in
  // turn down the priority order for the operation picked here
  logic   [   Sources-1:0]            reference_eligible;
  logic   [   Sources-1:0]            reference_picked;
  logic   [   Sources-1:0]            reference_op_grant;
  banks_t                             reference_read_banks;
  logic   [Requesters-1:0][Banks-1:0] reference_plain;

  function automatic banks_t reference_take(banks_t request, banks_t pair, banks_t blocked);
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

  always_comb begin
    banks_t reference_banks;
    banks_t reference_shared;
    banks_t reference_reserved;
    banks_t taken;
    logic granted;
    logic first_remote;
    logic [1:0] reference_source;
    reference_banks    = '0;
    reference_shared   = '0;
    reference_reserved = '0;
    for (int word = 0; word < 2; word++) begin
      reference_reserved[{
        wb_next_i.pair[BankW-2:0], 1'(word)
      }] = wb_next_i.valid && wb_next_i.words[word];
    end
    for (int source = 0; source < Sources; source++) begin
      logic ahead;
      logic two_ahead;
      ahead = enter_stage_i.valid && enter_stage_i.pair == op_i[source].pair
              && |(enter_stage_i.words & op_i[source].words);
      two_ahead = correct_stage_i.valid && correct_stage_i.pair == op_i[source].pair
                  && |(correct_stage_i.words & op_i[source].words);
      reference_eligible[source] = op_valid_i[source]
                                   && !(ahead && (enter_stage_i.fp || fp[source]))
                                   && !(two_ahead && correct_stage_i.fp);
    end
    reference_picked = '0;
    reference_source = '0;
    if (eligible[SrcScrub]) begin
      reference_picked[SrcScrub] = 1'b1;
    end else begin
      for (int offset = QueueSources; offset >= 1; offset--) begin
        reference_source = last_source + 2'(offset);
        if (eligible[{1'b0, reference_source}]) begin
          reference_picked = '0;
          reference_picked[{1'b0, reference_source}] = 1'b1;
        end
      end
    end
    for (int source = 0; source < Sources; source++) begin
      if (reference_picked[source]) begin
        for (int word = 0; word < 2; word++) begin
          reference_banks[{op_i[source].pair[BankW-2:0], 1'(word)}] = op_i[source].words[word];
          reference_shared[{
            op_i[source].pair[BankW-2:0], 1'(word)
          }] = op_i[source].words[word] && wb_next_i.write && wb_next_i.words[word] &&
              wb_next_i.pair == op_i[source].pair;
        end
      end
    end
    taken           = reference_reserved;
    granted         = 1'b0;
    reference_plain = '0;
    first_remote    = remote_first[0];
    if (reference_picked[SrcScrub] && (reference_banks & taken & ~reference_shared) == '0) begin
      granted = 1'b1;
      taken   = taken | reference_banks;
    end
    for (int side = 0; side < 2; side++) begin
      logic remote_turn;
      logic bulk_turn;
      remote_turn = (side == 0) ? first_remote : !first_remote;
      bulk_turn   = bulk_first[0];
      if (remote_turn) begin
        if ((reference_picked[SrcOrdered] || reference_picked[SrcBulk])
            && (reference_banks & taken & ~reference_shared) == '0) begin
          granted = 1'b1;
          taken   = taken | reference_banks;
        end
        for (int turn = 0; turn < 2; turn++) begin
          if (bulk_turn) begin
            reference_plain[Bulk] = reference_take(plain_banks_i[Bulk], pair_banks_i[Bulk], taken);
            taken = taken | reference_plain[Bulk];
          end else begin
            reference_plain[Ordered] =
                reference_take(plain_banks_i[Ordered], pair_banks_i[Ordered], taken);
            taken = taken | reference_plain[Ordered];
          end
          bulk_turn = !bulk_turn;
        end
      end else begin
        if ((reference_picked[SrcOwn] || reference_picked[SrcLocal])
            && (reference_banks & taken & ~reference_shared) == '0) begin
          granted = 1'b1;
          taken   = taken | reference_banks;
        end
        reference_plain[Local] = reference_take(plain_banks_i[Local], pair_banks_i[Local], taken);
        taken = taken | reference_plain[Local];
      end
    end
    reference_op_grant   = granted ? reference_picked : '0;
    reference_read_banks = granted ? reference_banks & ~reference_shared : '0;
  end

  // The bank pair compare may hold more operations than the full address compare, never fewer
  hold_covers_reference_a :
  assert property (@(posedge clk) disable iff (!rst_n) (eligible & ~reference_eligible) == '0);
  reference_grants_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   op_grant_o == reference_op_grant && op_read_banks_o == reference_read_banks
                   && plain_grant_o == reference_plain);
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
  order_copies_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (remote_first == '0 || remote_first == '1)
                   && (bulk_first == '0 || bulk_first == '1));
  deficit_bounded_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   int'(deficit) <= CreditLimit && int'(deficit) >= -DeficitLimit);
  entered_is_enter_stage_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   entered.valid == enter_stage_i.valid
                   && (!entered.valid || (entered.fp == enter_stage_i.fp
                                          && entered.pair == enter_stage_i.pair
                                          && entered.words == enter_stage_i.words)));
  rounding_is_round_stage_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rounding.valid == wb_next_i.valid
                   && (!rounding.valid || (rounding.fp == wb_next_i.fp
                                           && rounding.pair == wb_next_i.pair
                                           && rounding.words == wb_next_i.words))
                   && (!wb_next_i.write || wb_next_i.valid));
  correcting_is_correct_stage_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   correcting.valid == correct_stage_i.valid
                   && (!correcting.valid || (correcting.fp == correct_stage_i.fp
                                             && correcting.pair == correct_stage_i.pair
                                             && correcting.words == correct_stage_i.words)));
`endif

endmodule
