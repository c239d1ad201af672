// Target flit queue head

module imd_target_flit
  import imd_pkg::*;
  import imd_target_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault,
    parameter type req_flit_t = imd_pkg::req_flit_t,
    parameter type aop_t = imd_target_pkg::aop_t,
    parameter src_e Source = SrcOrdered,
    localparam int unsigned Banks = Cfg.banks,
    localparam int unsigned BankW = $clog2(Banks),
    localparam int unsigned GroupW = BankW - FlitPosW,
    localparam int unsigned RowW = WordOffsetW - BankW,
    localparam int unsigned CodeW = bank_word_bits(Cfg),
    localparam int unsigned OpSources = 5,
    localparam int unsigned Holders = OpSources + 4
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic                                      live_i,
    input  logic         [ ClusterIdW-1:0]            cluster_i,
    // Queue; a flit moves in when valid and ready are both high
    input  logic                                      queue_valid_i,
    input  req_flit_t                                 queue_flit_i,
    output logic                                      queue_ready_o,
    // Response slot, or acknowledgment space on the bulk channel, reserved from this head's own
    // count and passed on one cycle later
    input  logic                                      slot_free_i,
    output logic                                      slot_alloc_o,
    output rsp_head_t                                 slot_head_o,
    // Plain bank access, with the write code of each word of the flit
    output logic         [      Banks-1:0]            plain_banks_o,
    output logic         [      Banks-1:0]            pair_banks_o,
    output logic                                      plain_write_o,
    output logic         [       RowW-1:0]            row_o,
    output logic         [  FlitWords-1:0][CodeW-1:0] write_code_o,
    input  logic         [      Banks-1:0]            plain_grant_i,
    // Atomic-pipeline operation
    output logic                                      op_valid_o,
    output aop_t                                      op_o,
    input  logic                                      op_grant_i,
    input  logic                                      op_done_i,
    output logic         [PendingOpsW-1:0]            pending_ops_o,
    // Words of every operation source's offer, and words the atomic pipeline reads now or has
    // read and not yet written
    input  astage_t      [  OpSources-1:0]            op_hold_i,
    input  astage_t                                   enter_stage_i,
    input  astage_t                                   correct_stage_i,
    input  astage_t                                   execute_stage_i,
    input  astage_t                                   round_stage_i,
    // Reads in the cycle the banks are read, and retirement once the last words are in the banks
    output logic                                      read_valid_o,
    output logic         [  FlitWords-1:0]            read_words_o,
    output logic         [     GroupW-1:0]            group_o,
    output logic         [      SlotW-1:0]            read_slot_o,
    output logic         [        SmW-1:0]            source_o,
    output logic                                      written_o,
    output logic         [      SlotW-1:0]            written_slot_o,
    output bulk_retire_t                              bulk_o,
    output err_event_t                                reject_o,
    output logic                                      busy_o,
    output logic                                      demand_o
);

  localparam int unsigned Sectors = Cfg.smem_kib * 1024 / FlitBytes;
  localparam int unsigned Barriers = Sectors * FlitBytes / 8;
  localparam int unsigned InflightW = PendingOpsW;
  localparam int unsigned FlitBytesW = $clog2(FlitBytes + 1);
  localparam int unsigned RunBytesW = FlitBytesW + 2;
  localparam int unsigned RunFlits = 4;
  localparam int unsigned UpdateAgeW = 2;
  localparam int unsigned UpdatePatience = 2;
  localparam int unsigned PoolSlots = (Source == SrcBulk) ? AckDepth : RspSlots;
  localparam int unsigned PoolW = $clog2(PoolSlots + 1);

  // Head register
  logic                                  head_valid;
  req_flit_t                             head_flit;
  status_e                               head_status;
  logic                                  head_read;
  logic                                  head_write;
  logic      [ FlitWords-1:0]            head_plain;
  logic      [ FlitWords-1:0]            head_pair;
  logic      [ FlitWords-1:0]            head_ops;
  logic      [     SlotW-1:0]            head_slot;
  logic      [ InflightW-1:0]            inflight;
  logic                                  head_barrier;
  logic                                  head_count;
  logic      [FlitBytesW-1:0]            head_bytes;

  // Flit that moved in while the head was busy
  logic                                  next_valid;
  req_flit_t                             next_flit;
  logic                                  take;

  // Response slot pool of this head
  logic      [     PoolW-1:0]            pool_free;
  logic      [     SlotW-1:0]            pool_slot;
  logic                                  pool_room;

  // Byte counts combined over a run of flits for one barrier
  logic      [ RunBytesW-1:0]            run_bytes;
  logic      [           1:0]            run_flits;

  // Waiting barrier update of the bulk head
  logic                                  update_valid;
  logic      [     PairW-1:0]            update_pair;
  logic      [ RunBytesW-1:0]            update_bytes;
  logic      [       SmW-1:0]            update_sm;
  logic                                  update_move;
  logic                                  update_room;
  logic                                  update_granted;
  logic      [UpdateAgeW-1:0]            update_age;
  aop_t                                  update_op;

  // Next state and the offer registered from it
  logic                                  head_valid_n;
  logic      [ FlitWords-1:0]            head_plain_n;
  logic      [ FlitWords-1:0]            head_ops_n;
  logic                                  head_barrier_n;
  req_flit_t                             head_flit_n;
  logic                                  head_write_n;
  logic      [     SlotW-1:0]            head_slot_n;
  logic                                  head_count_n;
  logic      [FlitBytesW-1:0]            head_bytes_n;
  logic      [ RunBytesW-1:0]            run_bytes_n;
  logic      [           1:0]            run_flits_n;
  logic                                  update_valid_n;
  logic      [     PairW-1:0]            update_pair_n;
  logic      [ RunBytesW-1:0]            update_bytes_n;
  logic      [       SmW-1:0]            update_sm_n;
  logic      [UpdateAgeW-1:0]            update_age_n;
  logic      [     Banks-1:0]            update_banks_n;
  logic      [ FlitWords-1:0]            update_held_n;
  logic      [     Banks-1:0]            wanted_n;
  logic                                  update_urgent_n;
  logic                                  update_offer_n;
  logic      [ FlitWords-1:0]            offer_plain_n;
  logic      [  FlitPosW-1:0]            op_position_n;
  logic                                  barrier_offer_n;

  // Decode of the flit that moves up next
  logic                                  cand_valid;
  req_flit_t                             cand_flit;
  logic                                  live_ok;
  logic                                  range_ok;
  logic                                  fp_refused;
  logic                                  op_refused;
  logic                                  access;
  status_e                               load_status;
  logic                                  load_read;
  logic                                  load_write;
  logic                                  load_atomic;
  logic                                  load_cas;
  logic                                  load_half;
  logic      [ FlitWords-1:0]            word_used;
  logic      [ FlitWords-1:0]            word_full;
  logic      [ FlitWords-1:0]            load_plain;
  logic      [ FlitWords-1:0]            load_pair;
  logic      [ FlitWords-1:0]            load_ops;
  logic                                  load_barrier;
  logic                                  load_count;
  logic      [FlitBytesW-1:0]            load_bytes;
  logic                                  needs_slot;
  logic                                  load;
  rsp_head_t                             slot_head;
  logic                                  retire;
  logic                                  busy_n;
  logic                                  demand_n;
  logic      [     Banks-1:0]            offer_banks_n;
  logic      [     Banks-1:0]            pair_banks_n;
  logic      [ FlitWords-1:0]            head_pair_n;
  logic                                  op_valid_n;

  // Per-cycle state
  logic      [ FlitWords-1:0]            granted_words;
  logic      [ FlitWords-1:0]            held_words;
  logic      [ FlitWords-1:0]            load_held;
  astage_t   [   Holders-1:0]            holders;
  logic      [ FlitWords-1:0]            op_onehot;
  logic                                  word_op_granted;
  logic                                  barrier_offered;
  logic      [ FlitWords-1:0]            plain_next;
  logic      [ FlitWords-1:0]            ops_next;
  logic      [ InflightW-1:0]            inflight_next;
  logic      [    GroupW-1:0]            group;
  logic      [    GroupW-1:0]            read_group_q;
  logic      [     SlotW-1:0]            read_slot_q;
  logic      [ FlitWords-1:0][CodeW-1:0] word_code;
  logic      [ FlitWords-1:0][CodeW-1:0] load_code;
  logic                                  next_joins;
  logic                                  join_run;
  logic                                  barrier_granted;
  logic                                  run_close;
  aop_t                                  word_op;
  aop_t                                  barrier_op;

  // The waiting flit moves up ahead of the queue
  assign take = queue_valid_i && !next_valid;
  assign cand_valid = next_valid || take;
  assign cand_flit = next_valid ? next_flit : queue_flit_i;

  // Check the flit
  assign live_ok = live_i && cand_flit.cluster == cluster_i;
  assign range_ok = int'(cand_flit.sector) < Sectors
                    && (!cand_flit.txbar_en || int'(cand_flit.txbar) < Barriers);
  assign load_atomic = cand_flit.op == ReqAtomic;
  assign fp_refused = load_atomic && amo_is_fp(cand_flit.amo) && (!Cfg.fpamo || cand_flit.wide);
  assign op_refused = cand_flit.op == ReqTxbarWait;

  always_comb begin
    load_status = StOk;
    if (!live_ok) begin
      load_status = StExited;
    end else if (!range_ok) begin
      load_status = StRange;
    end else if (fp_refused || op_refused) begin
      load_status = StUnsupported;
    end
  end

  assign access = live_ok && range_ok && !fp_refused && !op_refused;
  assign load_read = cand_flit.op == ReqLoad;
  assign load_write = cand_flit.op inside {ReqStore, ReqBulk};
  assign load_cas = load_atomic && cand_flit.amo == AmoCas;
  assign load_half = |cand_flit.byte_en[FlitBytes-1:FlitBytes/2];

  // Barrier updates: stores and bulk data count their bytes, expect and arrive count an arrival
  assign load_count = load_write && cand_flit.txbar_en;
  assign load_barrier = access && (load_count
                                   || cand_flit.op inside {ReqTxbarExpect, ReqTxbarArrive});
  assign load_bytes = FlitBytesW'($countones(cand_flit.byte_en));

  // Sort the words into plain accesses and pipeline operations
  always_comb begin
    for (int word = 0; word < FlitWords; word++) begin
      word_used[word] = |cand_flit.byte_en[4*word+:4];
      word_full[word] = &cand_flit.byte_en[4*word+:4];
    end
    load_plain = '0;
    load_pair  = '0;
    load_ops   = '0;
    if (access) begin
      if (load_read) begin
        load_plain = word_used;
      end else if (load_write) begin
        load_plain = word_full;
        load_ops   = word_used & ~word_full;
      end else if (load_atomic) begin
        for (int word = 0; word < FlitWords; word++) begin
          if (load_cas && (word / 4 != int'(load_half))) begin
            load_ops[word] = 1'b0;
          end else if (cand_flit.wide) begin
            load_ops[word] = (word % 2 == 0) && (word_used[word] || word_used[word+1]);
          end else begin
            load_ops[word] = word_used[word];
          end
        end
      end
    end
    for (int pair = 0; pair < FlitWords / 2; pair++) begin
      load_pair[2*pair]   = load_plain[2*pair] && load_plain[2*pair+1];
      load_pair[2*pair+1] = load_plain[2*pair] && load_plain[2*pair+1];
    end
  end

  // Take this cycle's grants
  assign group = head_flit.sector[GroupW-1:0];
  assign row_o = RowW'(head_flit.sector >> GroupW);

  // Take the group's grants apart from the offer, because the arbiter's grant depends on the
  // offer and one block for both would read as a combinational loop
  assign granted_words = FlitWords'(plain_grant_i >> (FlitWords * group)) & head_plain;

  assign op_onehot = head_ops & ~(head_ops - 1'b1);
  assign update_granted = op_grant_i && update_valid;
  assign word_op_granted = op_grant_i && !update_valid && head_ops != '0;
  assign barrier_granted = op_grant_i && !update_valid && head_ops == '0;
  assign barrier_offered = op_valid_o && !update_valid && head_ops == '0;

  // Let the next flit for the same barrier carry this flit's bytes, up to the end of a packet.
  // Once the update is offered it is not taken back, so its count cannot change under a grant.
  assign next_joins = cand_valid && (!needs_slot || pool_room) && load_status == StOk
                      && load_barrier && load_count && cand_flit.op == head_flit.op
                      && cand_flit.txbar == head_flit.txbar;
  assign join_run = head_barrier && head_count && next_joins && run_flits != 2'(RunFlits - 1)
                    && head_flit.sector[1:0] != 2'b11 && !head_flit.copy_last
                    && !barrier_offered;

  // Hand the bulk head's update on in the cycle its last word is granted
  assign update_room = !update_valid || update_granted;
  assign update_move = (Source == SrcBulk) && head_valid && head_barrier && plain_next == '0
                       && ops_next == '0 && !join_run && update_room;
  assign run_close = barrier_granted || update_move;

  // Retire once every word is granted and the barrier update has entered the pipeline or, on
  // the bulk head, has been handed on
  assign plain_next = head_plain & ~granted_words;
  assign ops_next = head_ops & ~(word_op_granted ? op_onehot : '0);
  assign inflight_next = inflight + InflightW'(op_grant_i) - InflightW'(op_done_i);
  assign retire = head_valid && plain_next == '0 && ops_next == '0
                  && (!head_barrier || barrier_granted || join_run || update_move);

  // Reserve the response, or the bulk acknowledgment of a copy's last flit, from this head's own
  // pool. The count drops in the cycle of the reservation and rises one cycle after a slot of the
  // pool is released, so no other head can take the same slot.
  assign needs_slot = (Source != SrcBulk) || cand_flit.copy_last;
  assign pool_room = pool_free != '0;
  assign load = cand_valid && (!head_valid || retire) && (!needs_slot || pool_room);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pool_free <= PoolW'(PoolSlots);
      pool_slot <= '0;
    end else begin
      pool_free <= pool_free - PoolW'(load && needs_slot) + PoolW'(slot_free_i);
      if (load && needs_slot) begin
        pool_slot <= (pool_slot == SlotW'(PoolSlots - 1)) ? '0 : pool_slot + 1'b1;
      end
    end
  end

  always_comb begin
    slot_head = '0;
    slot_head.dest = cand_flit.source;
    slot_head.kind       = (Source == SrcBulk) ? RspBulkAck
                         : (load_read || load_atomic || cand_flit.op == ReqTxbarWait)
                           ? RspData : RspAck;
    slot_head.status = load_status;
    slot_head.tag = cand_flit.tag;
    slot_head.epoch = cand_flit.epoch;
    slot_head.copy = cand_flit.copy;
    slot_head.byte_en = load_read ? cand_flit.byte_en : '0;
    slot_head.wait_words = (load_read ? load_plain : '0) | load_ops;
    slot_head.hold = load_barrier;
  end

  // Pass the reservation on from flops. The slot is allocated one cycle after the flit moves
  // up, which is before its first word can be granted.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_alloc_o <= 1'b0;
    end else begin
      slot_alloc_o <= load && needs_slot;
    end
  end

  always_ff @(posedge clk) begin
    slot_head_o <= slot_head;
  end

  // Hold a flit that moves in while the head is busy, and take the next one only once it has
  // moved up. The ready output has a flop of its own, the inverse of the waiting flag, so that
  // the flag's load does not slow the output.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_valid    <= 1'b0;
      queue_ready_o <= 1'b1;
    end else begin
      next_valid    <= cand_valid && !load;
      queue_ready_o <= !(cand_valid && !load);
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      next_flit <= queue_flit_i;
    end
  end

  // Next state of the head
  always_comb begin
    head_valid_n   = load || (head_valid && !retire);
    head_plain_n   = load ? load_plain : plain_next;
    head_ops_n     = load ? load_ops : ops_next;
    head_barrier_n = load ? load_barrier : head_barrier && !retire && !barrier_granted;
    head_flit_n    = load ? cand_flit : head_flit;
    head_write_n   = load ? load_write : head_write;
    head_slot_n    = load ? pool_slot : head_slot;
    head_count_n   = load ? load_count : head_count;
    head_bytes_n   = load ? load_bytes : head_bytes;
    run_bytes_n    = run_bytes;
    run_flits_n    = run_flits;
    if (retire && join_run) begin
      run_bytes_n = run_bytes + RunBytesW'(head_bytes);
      run_flits_n = run_flits + 1'b1;
    end else if (run_close) begin
      run_bytes_n = '0;
      run_flits_n = '0;
    end
    update_valid_n = update_move || (update_valid && !update_granted);
    update_pair_n  = update_move ? PairW'(head_flit.txbar) : update_pair;
    update_bytes_n = update_move ? run_bytes + RunBytesW'(head_bytes) : update_bytes;
    update_sm_n    = update_move ? head_flit.source : update_sm;
    update_age_n   = update_age;
    if (update_move) begin
      update_age_n = '0;
    end else if (update_valid && !(&update_age)) begin
      update_age_n = update_age + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid   <= 1'b0;
      head_plain   <= '0;
      head_ops     <= '0;
      head_barrier <= 1'b0;
      inflight     <= '0;
      run_bytes    <= '0;
      run_flits    <= '0;
      update_valid <= 1'b0;
      update_age   <= '0;
    end else begin
      head_valid   <= head_valid_n;
      head_plain   <= head_plain_n;
      head_ops     <= head_ops_n;
      head_barrier <= head_barrier_n;
      inflight     <= inflight_next;
      run_bytes    <= run_bytes_n;
      run_flits    <= run_flits_n;
      update_valid <= update_valid_n;
      update_age   <= update_age_n;
    end
  end

  always_ff @(posedge clk) begin
    head_flit    <= head_flit_n;
    head_write   <= head_write_n;
    head_slot    <= head_slot_n;
    head_count   <= head_count_n;
    head_bytes   <= head_bytes_n;
    update_pair  <= update_pair_n;
    update_bytes <= update_bytes_n;
    update_sm    <= update_sm_n;
    if (load) begin
      head_status <= load_status;
      head_read   <= load_read;
      head_pair   <= load_pair;
      word_code   <= load_code;
    end
  end

  // Encode the write data as the flit moves up
  for (genvar word = 0; word < FlitWords; word++) begin : g_encode
    if (Cfg.ecc) begin : g_ecc
      logic [EccWordW-1:0] code;
      imd_secded_enc u_encode (
          .data_i(cand_flit.data[32*word+:32]),
          .code_o(code)
      );
      assign load_code[word] = CodeW'(code);
    end else begin : g_plain
      assign load_code[word] = CodeW'(cand_flit.data[32*word+:32]);
    end
  end

  // The hold does not depend on the kind of operation
  logic unused_stage_fp;
  always_comb begin
    unused_stage_fp = 1'b0;
    for (int index = 0; index < Holders; index++) begin
      unused_stage_fp = unused_stage_fp ^ holders[index].fp ^ holders[index].write;
    end
  end

  assign holders = {round_stage_i, execute_stage_i, correct_stage_i, enter_stage_i,
                    op_hold_i};

  // Hold words that an operation offered or in the pipeline will write, from registers only: the
  // offers of every operation source, the operation reading its banks and the stages ahead
  always_comb begin
    for (int word = 0; word < FlitWords; word++) begin
      logic [PairW-1:0] pair;
      logic [PairW-1:0] load_pair_index;
      pair = PairW'({head_flit.sector, 2'(word / 2)});
      load_pair_index = PairW'({cand_flit.sector, 2'(word / 2)});
      held_words[word] = 1'b0;
      load_held[word] = 1'b0;
      for (int index = 0; index < Holders; index++) begin
        if (holders[index].valid && holders[index].words[word%2]) begin
          held_words[word] = held_words[word] || holders[index].pair == pair;
          load_held[word] = load_held[word] || holders[index].pair == load_pair_index;
        end
      end
      update_held_n[word] = update_valid_n && update_pair_n
                            == PairW'({head_flit_n.sector, 2'(word / 2)});
    end
  end

  // Offer next cycle's plain words, registered per bank
  assign head_pair_n = load ? load_pair : head_pair;

  always_comb begin
    offer_plain_n = head_plain_n & ~(load ? load_held : held_words) & ~update_held_n;
    wanted_n      = '0;
    offer_banks_n = '0;
    pair_banks_n  = '0;
    for (int bank = 0; bank < Banks; bank++) begin
      if (bank / FlitWords == int'(head_flit_n.sector[GroupW-1:0])) begin
        wanted_n[bank]      = head_valid_n && head_plain_n[bank%FlitWords];
        offer_banks_n[bank] = offer_plain_n[bank%FlitWords];
        pair_banks_n[bank]  = head_pair_n[bank%FlitWords];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plain_banks_o <= '0;
    end else begin
      plain_banks_o <= offer_banks_n;
    end
  end

  always_ff @(posedge clk) begin
    pair_banks_o <= pair_banks_n;
  end

  // A bank's code is used only when the bank is granted, which is only in this flit's group
  assign write_code_o  = word_code;
  assign plain_write_o = head_write;

  // Pick the next operation word: the lowest of the loaded flit, or the lowest left after a grant
  function automatic logic [FlitPosW-1:0] lowest_word(logic [FlitWords-1:0] words);
    logic [FlitPosW-1:0] position;
    position = '0;
    for (int word = FlitWords - 1; word >= 0; word--) begin
      if (words[word]) begin
        position = FlitPosW'(word);
      end
    end
    return position;
  endfunction

  assign op_position_n = load ? lowest_word(load_ops)
                       : word_op_granted ? lowest_word(head_ops & ~op_onehot) : lowest_word(head_ops);

  always_comb begin
    logic [2*FlitBits-1:0] data;
    logic [           8:0] position;
    logic [           8:0] half_position;
    data            = {FlitBits'(0), head_flit_n.data};
    position        = {1'b0, op_position_n, 5'b0};
    half_position   = {2'b0, op_position_n[1:0], 5'b0};
    word_op         = '0;
    word_op.kind    = head_write_n ? AopMerge : AopAmo;
    word_op.amo     = head_flit_n.amo;
    word_op.wide    = head_flit_n.wide && !head_write_n;
    word_op.pair    = PairW'({head_flit_n.sector, op_position_n[FlitPosW-1:1]});
    word_op.words   = word_op.wide ? 2'b11 : (op_position_n[0] ? 2'b10 : 2'b01);
    word_op.source  = Source;
    word_op.sm      = head_flit_n.source;
    word_op.slot    = head_slot_n;
    word_op.lane    = LaneW'(op_position_n);
    word_op.byte_en = head_flit_n.byte_en[4*op_position_n+:4];
    if (head_flit_n.amo == AmoCas && !head_write_n) begin
      word_op.operand = data[half_position+:64];
      word_op.swap    = data[9'(FlitBits/2)+half_position+:64];
    end else begin
      word_op.operand = data[position+:64];
    end
    if (!word_op.wide) begin
      word_op.operand[63:32] = '0;
      word_op.swap[63:32]    = '0;
    end
  end

  // Update the barrier once the data is written and no later flit takes the count on
  assign barrier_offer_n = (Source != SrcBulk) && head_valid_n && head_barrier_n
                           && head_plain_n == '0 && head_ops_n == '0;

  always_comb begin
    logic [31:0] expected;
    expected = head_flit_n.data[64*head_flit_n.txbar[1:0]+:32];
    barrier_op = '0;
    barrier_op.kind = AopTxbar;
    barrier_op.amo = AmoAdd;
    barrier_op.wide = 1'b1;
    barrier_op.pair = PairW'(head_flit_n.txbar);
    barrier_op.words = 2'b11;
    barrier_op.source = Source;
    barrier_op.sm = head_flit_n.source;
    barrier_op.slot = head_slot_n;
    barrier_op.lane = LaneW'({head_flit_n.txbar[1:0], 1'b0});
    barrier_op.byte_en = 4'hf;
    barrier_op.operand[31:0]   = head_count_n ? -32'(run_bytes_n + RunBytesW'(head_bytes_n))
                                 : ((head_flit_n.op == ReqTxbarExpect) ? expected : '0);
    barrier_op.operand[47:32] = head_count_n ? 16'h0 : 16'h1;
  end

  always_comb begin
    update_banks_n = '0;
    for (int word = 0; word < 2; word++) begin
      update_banks_n[{update_pair_n[BankW-2:0], 1'(word)}] = 1'b1;
    end
  end

  // Keep the update off the banks the data stream is using. A packet's flits come one per
  // cycle, so banks granted this cycle come back at the update's write-back four cycles on.
  // With 16 banks every slot meets the data at its read or its write-back, so after a short
  // wait only the read is kept clear.
  assign update_urgent_n = head_valid_n && (head_plain_n & ~update_held_n) == '0
                           && (head_plain_n != '0 || head_ops_n != '0 || head_barrier_n);
  assign update_offer_n = update_valid_n
                          && (update_urgent_n || ((wanted_n & update_banks_n) == '0
                                                  && ((plain_grant_i & update_banks_n) == '0
                                                      || int'(update_age_n) >= UpdatePatience)));

  always_comb begin
    update_op               = '0;
    update_op.kind          = AopTxbar;
    update_op.amo           = AmoAdd;
    update_op.wide          = 1'b1;
    update_op.pair          = update_pair_n;
    update_op.words         = 2'b11;
    update_op.source        = Source;
    update_op.sm            = update_sm_n;
    update_op.lane          = LaneW'({update_pair_n[1:0], 1'b0});
    update_op.byte_en       = 4'hf;
    update_op.operand[31:0] = -32'(update_bytes_n);
  end

  // Offer the waiting update first, so the head's operations follow it in order
  assign op_valid_n = update_valid_n ? update_offer_n
                                     : head_valid_n && (head_ops_n != '0 || barrier_offer_n);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_valid_o <= 1'b0;
    end else begin
      op_valid_o <= op_valid_n;
    end
  end

  always_ff @(posedge clk) begin
    if (update_valid_n) begin
      op_o <= update_op;
    end else if (head_ops_n != '0) begin
      op_o <= word_op;
    end else begin
      op_o <= barrier_op;
    end
  end

  // Operations granted and not yet written back, the waiting update included. A write-back in
  // the cycle this is read is taken off by the reader.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_ops_o <= '0;
    end else begin
      pending_ops_o <= inflight_next + PendingOpsW'(update_valid_n);
    end
  end

  // Header fields used only when the flit is loaded
  logic unused_head_fields;
  assign unused_head_fields = ^{head_flit.dest, head_flit.cluster, head_flit.tag,
                                head_flit.txbar_en};

  // Present granted reads with the bank port registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_o <= 1'b0;
    end else begin
      read_valid_o <= head_valid && head_read && (granted_words != '0);
    end
  end

  always_ff @(posedge clk) begin
    read_words_o <= head_read ? granted_words : '0;
    read_group_q <= group;
    read_slot_q  <= head_slot;
  end

  assign group_o = read_group_q;
  assign read_slot_o = read_slot_q;
  assign source_o = head_flit.source;

  // Register busy and demand from the next state
  assign busy_n = head_valid_n || update_valid_n || (cand_valid && !load);
  assign demand_n = (head_valid_n && (head_plain_n != '0 || head_ops_n != '0))
                    || (update_valid_n && op_valid_n);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_o   <= 1'b0;
      demand_o <= 1'b0;
    end else begin
      busy_o   <= busy_n;
      demand_o <= demand_n;
    end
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
    bulk_o         <= '0;
    bulk_o.source  <= head_flit.source;
    bulk_o.copy    <= head_flit.copy;
    bulk_o.last    <= head_flit.copy_last;
    bulk_o.epoch   <= head_flit.epoch;
    bulk_o.status  <= head_status;
  end

  // Report refused flits once, in the cycle after they leave
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reject_o <= '0;
    end else begin
      reject_o        <= '0;
      reject_o.source <= head_flit.source;
      reject_o.offset <= OffsetW'({head_flit.sector, 5'b0});
      reject_o.kind   <= (head_status == StExited) ? ErrExited : ErrRange;
      reject_o.valid  <= retire && (head_status inside {StExited, StRange});
    end
  end

`ifndef SYNTHESIS
  logic [FlitWords-1:0] update_held;
  always_comb begin
    for (int word = 0; word < FlitWords; word++) begin
      update_held[word] = update_valid && update_pair == PairW'({head_flit.sector, 2'(word / 2)});
    end
  end

  grant_only_pending_a :
  assert property (@(posedge clk) disable iff (!rst_n) (plain_grant_i & ~plain_banks_o) == '0);
  op_grant_only_offered_a :
  assert property (@(posedge clk) disable iff (!rst_n) op_grant_i |-> op_valid_o);
  pair_granted_together_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (((plain_grant_i ^ (plain_grant_i >> 1)) & pair_banks_o & plain_banks_o
                     & {(Banks / 2) {2'b01}}) == '0));
  no_access_when_refused_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   head_valid && head_status inside {StExited, StRange}
                   |-> head_plain == '0 && head_ops == '0);
  inflight_bounded_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !(op_done_i && inflight == '0) && !(op_grant_i && &inflight));
  cas_one_half_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   queue_valid_i && queue_flit_i.op == ReqAtomic && queue_flit_i.amo == AmoCas
                   |-> !(|queue_flit_i.byte_en[FlitBytes-1:FlitBytes/2]
                         && |queue_flit_i.byte_en[FlitBytes/2-1:0]));
  run_only_ahead_of_its_flit_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   run_flits != '0 |-> head_valid && head_barrier && head_count);
  barrier_after_data_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   barrier_granted |-> head_plain == '0 && head_ops == '0);
  update_after_data_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   update_move |-> plain_next == '0 && ops_next == '0 && head_count);
  update_ahead_of_head_ops_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   op_grant_i && update_valid |-> op_o.kind == AopTxbar && ops_next == head_ops);
  update_pair_not_written_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   update_valid |-> (granted_words & update_held) == '0);
  pending_ops_bounded_a :
  assert property (@(posedge clk) disable iff (!rst_n) int'(inflight_next) + 1 < 2 ** PendingOpsW);
  ready_matches_waiting_a :
  assert property (@(posedge clk) disable iff (!rst_n) queue_ready_o == !next_valid);
  pool_bounded_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   int'(pool_free) <= PoolSlots
                   && !(slot_free_i && int'(pool_free) == PoolSlots));
  bulk_channel_op_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   queue_valid_i |-> (Source == SrcBulk) == (queue_flit_i.op == ReqBulk));
`endif

endmodule
