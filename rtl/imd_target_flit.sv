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
    localparam int unsigned CodeW = bank_word_bits(Cfg)
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic                                      live_i,
    input  logic         [ ClusterIdW-1:0]            cluster_i,
    // Queue
    input  logic                                      queue_valid_i,
    input  logic                                      peek_valid_i,
    input  req_flit_t                                 queue_flit_i,
    output logic                                      queue_pop_o,
    // Response slot, or acknowledgment space on the bulk channel
    input  logic                                      slot_ready_i,
    input  logic         [      SlotW-1:0]            slot_index_i,
    output logic                                      slot_alloc_o,
    output rsp_head_t                                 slot_head_o,
    // Plain bank access
    output logic         [      Banks-1:0]            plain_banks_o,
    output logic         [      Banks-1:0]            pair_banks_o,
    output logic                                      plain_write_o,
    output logic         [       RowW-1:0]            row_o,
    output logic         [      Banks-1:0][CodeW-1:0] write_code_o,
    input  logic         [      Banks-1:0]            plain_grant_i,
    // Atomic-pipeline operation
    output logic                                      op_valid_o,
    output aop_t                                      op_o,
    input  logic                                      op_grant_i,
    input  logic                                      op_done_i,
    output logic         [PendingOpsW-1:0]            pending_ops_o,
    // Words the atomic pipeline has read and not yet written
    input  astage_t                                   correct_stage_i,
    input  astage_t                                   execute_stage_i,
    input  astage_t                                   round_stage_i,
    // Read return and retirement
    output logic                                      read_valid_o,
    output logic         [  FlitWords-1:0]            read_words_o,
    output logic         [     GroupW-1:0]            group_o,
    output logic         [      SlotW-1:0]            slot_o,
    output logic         [        SmW-1:0]            source_o,
    output logic                                      retire_o,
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

  // Byte counts combined over a run of flits for one barrier
  logic      [ RunBytesW-1:0]            run_bytes;
  logic      [           1:0]            run_flits;

  // Waiting barrier update of the bulk head
  logic                                  update_valid;
  logic      [     PairW-1:0]            update_pair;
  logic      [ RunBytesW-1:0]            update_bytes;
  logic      [       SmW-1:0]            update_sm;
  logic      [     Banks-1:0]            update_banks;
  logic      [     Banks-1:0]            granted_last;
  logic      [     Banks-1:0]            wanted_banks;
  logic                                  update_move;
  logic                                  update_room;
  logic                                  update_urgent;
  logic                                  update_offer;
  logic                                  update_granted;
  logic      [UpdateAgeW-1:0]            update_age;
  aop_t                                  update_op;

  // Decode of the queue head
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

  // Per-cycle state
  logic      [ FlitWords-1:0]            granted_words;
  logic      [ FlitWords-1:0]            held_words;
  logic      [ FlitWords-1:0]            op_onehot;
  logic      [  FlitPosW-1:0]            op_position;
  logic      [ FlitWords-1:0]            plain_next;
  logic      [ FlitWords-1:0]            ops_next;
  logic      [ InflightW-1:0]            inflight_next;
  logic      [    GroupW-1:0]            group;
  logic      [ FlitWords-1:0][CodeW-1:0] word_code;
  logic                                  next_joins;
  logic                                  join_run;
  logic                                  barrier_offer;
  logic                                  barrier_granted;
  logic                                  run_close;
  logic      [ FlitWords-1:0]            update_held;
  aop_t                                  word_op;
  aop_t                                  barrier_op;

  // Check the flit
  assign live_ok = live_i && queue_flit_i.cluster == cluster_i;
  assign range_ok = int'(queue_flit_i.sector) < Sectors
                    && (!queue_flit_i.txbar_en || int'(queue_flit_i.txbar) < Barriers);
  assign load_atomic = queue_flit_i.op == ReqAtomic;
  assign fp_refused = load_atomic && amo_is_fp(
      queue_flit_i.amo
  ) && (!Cfg.fpamo || queue_flit_i.wide);
  assign op_refused = queue_flit_i.op == ReqTxbarWait;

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
  assign load_read = queue_flit_i.op == ReqLoad;
  assign load_write = queue_flit_i.op inside {ReqStore, ReqBulk};
  assign load_cas = load_atomic && queue_flit_i.amo == AmoCas;
  assign load_half = |queue_flit_i.byte_en[FlitBytes-1:FlitBytes/2];

  // Barrier updates: stores and bulk data count their bytes, expect and arrive count an arrival
  assign load_count = load_write && queue_flit_i.txbar_en;
  assign load_barrier = access && (load_count
                                   || queue_flit_i.op inside {ReqTxbarExpect, ReqTxbarArrive});
  assign load_bytes = FlitBytesW'($countones(queue_flit_i.byte_en));

  // Sort the words into plain accesses and pipeline operations
  always_comb begin
    for (int word = 0; word < FlitWords; word++) begin
      word_used[word] = |queue_flit_i.byte_en[4*word+:4];
      word_full[word] = &queue_flit_i.byte_en[4*word+:4];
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
          end else if (queue_flit_i.wide) begin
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

  // Reserve the response, or the bulk acknowledgment of a copy's last flit
  assign needs_slot = (Source != SrcBulk) || queue_flit_i.copy_last;
  assign load = queue_valid_i && (!head_valid || retire_o) && (!needs_slot || slot_ready_i);
  assign queue_pop_o = load;
  assign slot_alloc_o = load && needs_slot;

  always_comb begin
    slot_head_o = '0;
    slot_head_o.dest = queue_flit_i.source;
    slot_head_o.kind       = (Source == SrcBulk) ? RspBulkAck
                           : (load_read || load_atomic || queue_flit_i.op == ReqTxbarWait)
                             ? RspData : RspAck;
    slot_head_o.status = load_status;
    slot_head_o.tag = queue_flit_i.tag;
    slot_head_o.epoch = queue_flit_i.epoch;
    slot_head_o.copy = queue_flit_i.copy;
    slot_head_o.byte_en = load_read ? queue_flit_i.byte_en : '0;
    slot_head_o.wait_words = (load_read ? load_plain : '0) | load_ops;
    slot_head_o.hold = load_barrier;
  end

  // Load and advance the head
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid   <= 1'b0;
      head_plain   <= '0;
      head_ops     <= '0;
      head_barrier <= 1'b0;
      inflight     <= '0;
      run_bytes    <= '0;
      run_flits    <= '0;
    end else begin
      inflight <= inflight_next;
      if (load) begin
        head_valid   <= 1'b1;
        head_plain   <= load_plain;
        head_ops     <= load_ops;
        head_barrier <= load_barrier;
      end else begin
        head_valid   <= head_valid && !retire_o;
        head_plain   <= plain_next;
        head_ops     <= ops_next;
        head_barrier <= head_barrier && !retire_o && !barrier_granted;
      end
      if (retire_o && join_run) begin
        run_bytes <= run_bytes + RunBytesW'(head_bytes);
        run_flits <= run_flits + 1'b1;
      end else if (run_close) begin
        run_bytes <= '0;
        run_flits <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      head_flit   <= queue_flit_i;
      head_status <= load_status;
      head_read   <= load_read;
      head_write  <= load_write;
      head_pair   <= load_pair;
      head_slot   <= slot_index_i;
      head_count  <= load_count;
      head_bytes  <= load_bytes;
    end
  end

  // Place the sector's words on their banks
  assign group   = head_flit.sector[GroupW-1:0];
  assign row_o   = RowW'(head_flit.sector >> GroupW);
  assign group_o = group;

  for (genvar word = 0; word < FlitWords; word++) begin : g_encode
    if (Cfg.ecc) begin : g_ecc
      logic [EccWordW-1:0] code;
      imd_secded_enc u_encode (
          .data_i(head_flit.data[32*word+:32]),
          .code_o(code)
      );
      assign word_code[word] = CodeW'(code);
    end else begin : g_plain
      assign word_code[word] = CodeW'(head_flit.data[32*word+:32]);
    end
  end

  // The hold does not depend on the kind of operation
  logic unused_stage_fp;
  assign unused_stage_fp = ^{correct_stage_i.fp, correct_stage_i.write, execute_stage_i.fp,
                             execute_stage_i.write, round_stage_i.fp, round_stage_i.write};

  // Hold words that an operation ahead has read and not yet written, or not yet read
  always_comb begin
    for (int word = 0; word < FlitWords; word++) begin
      logic [PairW-1:0] pair;
      pair = PairW'({head_flit.sector, 2'(word / 2)});
      update_held[word] = update_valid && update_pair == pair;
      held_words[word] =
          (correct_stage_i.valid && correct_stage_i.pair == pair && correct_stage_i.words[word%2])
          || (execute_stage_i.valid && execute_stage_i.pair == pair
              && execute_stage_i.words[word%2])
          || (round_stage_i.valid && round_stage_i.pair == pair && round_stage_i.words[word%2])
          || update_held[word];
    end
  end

  always_comb begin
    wanted_banks  = '0;
    plain_banks_o = '0;
    pair_banks_o  = '0;
    write_code_o  = '0;
    for (int bank = 0; bank < Banks; bank++) begin
      if (bank / FlitWords == int'(group)) begin
        wanted_banks[bank] = head_valid && head_plain[bank%FlitWords];
        plain_banks_o[bank] = wanted_banks[bank] && !held_words[bank%FlitWords];
        pair_banks_o[bank] = head_pair[bank%FlitWords];
        write_code_o[bank] = word_code[bank%FlitWords];
      end
    end
  end

  // Take the group's grants apart from the offer, because the arbiter's grant depends on the
  // offer and one block for both would read as a combinational loop
  assign granted_words = FlitWords'(plain_grant_i >> (FlitWords * group)) & head_plain;

  assign plain_write_o = head_write;

  // Offer the lowest pending operation
  always_comb begin
    op_onehot   = head_ops & ~(head_ops - 1'b1);
    op_position = '0;
    for (int word = FlitWords - 1; word >= 0; word--) begin
      if (head_ops[word]) begin
        op_position = FlitPosW'(word);
      end
    end
  end

  always_comb begin
    logic [2*FlitBits-1:0] data;
    logic [           8:0] position;
    logic [           8:0] half_position;
    data            = {FlitBits'(0), head_flit.data};
    position        = {1'b0, op_position, 5'b0};
    half_position   = {2'b0, op_position[1:0], 5'b0};
    word_op         = '0;
    word_op.kind    = head_write ? AopMerge : AopAmo;
    word_op.amo     = head_flit.amo;
    word_op.wide    = head_flit.wide && !head_write;
    word_op.pair    = PairW'({head_flit.sector, op_position[FlitPosW-1:1]});
    word_op.words   = word_op.wide ? 2'b11 : (op_position[0] ? 2'b10 : 2'b01);
    word_op.source  = Source;
    word_op.sm      = head_flit.source;
    word_op.slot    = head_slot;
    word_op.lane    = LaneW'(op_position);
    word_op.byte_en = head_flit.byte_en[4*op_position+:4];
    if (head_flit.amo == AmoCas && !head_write) begin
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

  // Let the next flit for the same barrier carry this flit's bytes, up to the end of a packet
  assign next_joins = peek_valid_i && (!needs_slot || slot_ready_i) && load_status == StOk
                      && load_barrier && load_count && queue_flit_i.op == head_flit.op
                      && queue_flit_i.txbar == head_flit.txbar;
  assign join_run = head_barrier && head_count && next_joins && run_flits != 2'(RunFlits - 1)
                    && head_flit.sector[1:0] != 2'b11 && !head_flit.copy_last;

  // Update the barrier once the data is written and no later flit takes the count on
  assign barrier_offer = (Source != SrcBulk) && head_valid && head_barrier && head_plain == '0
                         && head_ops == '0 && !join_run;
  assign barrier_granted = op_grant_i && barrier_offer;
  assign run_close = barrier_granted || update_move;

  always_comb begin
    logic [31:0] expected;
    expected = head_flit.data[64*head_flit.txbar[1:0]+:32];
    barrier_op = '0;
    barrier_op.kind = AopTxbar;
    barrier_op.amo = AmoAdd;
    barrier_op.wide = 1'b1;
    barrier_op.pair = PairW'(head_flit.txbar);
    barrier_op.words = 2'b11;
    barrier_op.source = Source;
    barrier_op.sm = head_flit.source;
    barrier_op.slot = head_slot;
    barrier_op.lane = LaneW'({head_flit.txbar[1:0], 1'b0});
    barrier_op.byte_en = 4'hf;
    barrier_op.operand[31:0]   = head_count ? -32'(run_bytes + RunBytesW'(head_bytes))
                                 : ((head_flit.op == ReqTxbarExpect) ? expected : '0);
    barrier_op.operand[47:32] = head_count ? 16'h0 : 16'h1;
  end

  // Hand the bulk head's update on in the cycle its last word is granted
  assign update_room = !update_valid || update_granted;
  assign update_move = (Source == SrcBulk) && head_valid && head_barrier && plain_next == '0
                       && ops_next == '0 && !join_run && update_room;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_valid <= 1'b0;
      update_age   <= '0;
      granted_last <= '0;
    end else begin
      update_valid <= update_move || (update_valid && !update_granted);
      granted_last <= plain_grant_i;
      if (update_move) begin
        update_age <= '0;
      end else if (update_valid && !(&update_age)) begin
        update_age <= update_age + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (update_move) begin
      update_pair  <= PairW'(head_flit.txbar);
      update_bytes <= run_bytes + RunBytesW'(head_bytes);
      update_sm    <= head_flit.source;
    end
  end

  always_comb begin
    update_banks = '0;
    for (int word = 0; word < 2; word++) begin
      update_banks[{update_pair[BankW-2:0], 1'(word)}] = 1'b1;
    end
  end

  // Keep the update off the banks the data stream is using. A packet's flits come one per
  // cycle, so banks granted last cycle come back at the update's write-back four cycles on.
  // With 16 banks every slot meets the data at its read or its write-back, so after a short
  // wait only the read is kept clear.
  assign update_urgent = head_valid && (head_plain & ~update_held) == '0
                         && (head_plain != '0 || head_ops != '0 || (head_barrier && !join_run));
  assign update_offer = update_valid
                        && (update_urgent || ((wanted_banks & update_banks) == '0
                                              && ((granted_last & update_banks) == '0
                                                  || int'(update_age) >= UpdatePatience)));
  assign update_granted = op_grant_i && update_valid;

  always_comb begin
    update_op               = '0;
    update_op.kind          = AopTxbar;
    update_op.amo           = AmoAdd;
    update_op.wide          = 1'b1;
    update_op.pair          = update_pair;
    update_op.words         = 2'b11;
    update_op.source        = Source;
    update_op.sm            = update_sm;
    update_op.lane          = LaneW'({update_pair[1:0], 1'b0});
    update_op.byte_en       = 4'hf;
    update_op.operand[31:0] = -32'(update_bytes);
  end

  // Offer the waiting update first, so the head's operations follow it in order
  always_comb begin
    if (update_valid) begin
      op_o = update_op;
    end else if (head_ops != '0) begin
      op_o = word_op;
    end else begin
      op_o = barrier_op;
    end
  end

  assign op_valid_o = update_valid ? update_offer : head_valid && (head_ops != '0 || barrier_offer);

  // Retire once every word is granted and the barrier update has entered the pipeline or, on
  // the bulk head, has been handed on
  assign plain_next = head_plain & ~granted_words;
  assign ops_next = head_ops & ~((op_grant_i && !update_valid) ? op_onehot : '0);
  assign inflight_next = inflight + InflightW'(op_grant_i) - InflightW'(op_done_i);
  assign retire_o = head_valid && plain_next == '0 && ops_next == '0
                    && (!head_barrier || barrier_granted || join_run || update_move);

  // Operations still to write back once this cycle is over, the waiting update included
  assign pending_ops_o = inflight_next + PendingOpsW'(update_move || (update_valid
                                                                       && !update_granted));

  // Header fields used only when the flit is loaded
  logic unused_head_fields;
  assign unused_head_fields = ^{head_flit.dest, head_flit.cluster, head_flit.tag,
                                head_flit.txbar_en};

  assign read_valid_o = head_valid && head_read && (granted_words != '0);
  assign read_words_o = head_read ? granted_words : '0;
  assign slot_o = head_slot;
  assign source_o = head_flit.source;
  assign busy_o = head_valid || update_valid;
  assign demand_o = (head_valid && (head_plain != '0 || head_ops != '0)) || update_offer;

  always_comb begin
    bulk_o        = '0;
    bulk_o.source = head_flit.source;
    bulk_o.copy   = head_flit.copy;
    bulk_o.last   = head_flit.copy_last;
    bulk_o.epoch  = head_flit.epoch;
    bulk_o.status = head_status;
  end

  // Report refused flits once, as they leave
  always_comb begin
    reject_o        = '0;
    reject_o.source = head_flit.source;
    reject_o.offset = OffsetW'({head_flit.sector, 5'b0});
    reject_o.kind   = (head_status == StExited) ? ErrExited : ErrRange;
    reject_o.valid  = retire_o && (head_status inside {StExited, StRange});
  end

`ifndef SYNTHESIS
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
  bulk_channel_op_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   queue_valid_i |-> (Source == SrcBulk) == (queue_flit_i.op == ReqBulk));
`endif

endmodule
