// Atomic read-modify-write pipeline

(* keep_hierarchy *)
module imd_atomic
  import imd_pkg::*;
  import imd_target_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault,
    parameter type aop_t = imd_target_pkg::aop_t,
    parameter type adone_t = imd_target_pkg::adone_t,
    localparam int unsigned Banks = Cfg.banks,
    localparam int unsigned CodeW = bank_word_bits(Cfg)
) (
    input  logic                              clk,
    input  logic                              rst_n,
    // Bank read stage
    input  logic                              enter_i,
    input  aop_t                              op_i,
    input  logic       [Banks-1:0][CodeW-1:0] read_code_i,
    // Occupancy for the hold, the interlock and the write-back reservation
    output astage_t                           correct_stage_o,
    output astage_t                           execute_stage_o,
    output astage_t                           round_stage_o,
    // Write-back register
    output logic                              wb_valid_o,
    output logic       [PairW-1:0]            wb_pair_o,
    output logic       [      1:0]            wb_words_o,
    output logic       [      1:0][CodeW-1:0] wb_code_o,
    // Completion and errors
    output logic                              done_valid_o,
    output adone_t                            done_o,
    output err_event_t                        ecc_event_o,
    output logic       [      1:0]            ecc_corrected_o,
    output logic                              idle_o
);

  localparam int unsigned BankW = $clog2(Banks);
  localparam int unsigned WordW = DataWordW;

  // Correct stage
  logic                                correct_valid;
  aop_t                                correct_op;
  logic                                correct_fp;
  logic       [        1:0][CodeW-1:0] correct_code;
  logic       [        1:0][WordW-1:0] memory_word;
  logic       [        1:0]            memory_corrected;
  logic       [        1:0]            memory_uncorrectable;
  logic       [        1:0]            execute_hit;
  logic       [        1:0]            round_hit;
  logic       [        1:0]            wb_hit;
  logic       [        1:0]            written_hit;
  logic       [        1:0][WordW-1:0] forwarded_word;
  logic       [        1:0]            forwarded_poison;
  logic       [        1:0][WordW-1:0] correct_word;
  logic       [        1:0]            correct_poison;
  logic       [        1:0]            from_memory;
  logic       [        1:0]            used_corrected;
  logic       [        1:0]            used_uncorrectable;
  logic       [  WordW-1:0]            align_old;
  logic       [OffsetW-1:0]            ecc_offset;
  err_event_t                          ecc_event;

  // Execute stage
  logic                                execute_valid;
  aop_t                                execute_op;
  logic                                execute_fp;
  logic       [        1:0][WordW-1:0] execute_word;
  logic       [        1:0]            execute_word_poison;
  logic       [        1:0]            execute_take_ahead;
  logic                                execute_force;
  logic       [        1:0][WordW-1:0] execute_old;
  logic       [        1:0]            execute_old_poison;
  logic       [       63:0]            execute_old_value;
  logic                                execute_poisoned;
  logic       [       63:0]            int_result;
  logic                                int_write;
  logic       [  WordW-1:0]            merged;
  logic       [       63:0]            execute_result;
  logic                                execute_request;
  logic       [       31:0]            barrier_bytes;
  logic       [       15:0]            barrier_count;
  logic                                barrier_complete;
  logic       [       63:0]            barrier_result;
  logic                                execute_flip;

  // Round stage
  logic                                round_valid;
  aop_t                                round_op;
  logic                                round_fp;
  logic       [        1:0][WordW-1:0] round_old;
  logic       [        1:0]            round_old_poison;
  logic       [       63:0]            round_result;
  logic                                round_request;
  logic                                round_force;
  logic                                round_poisoned;
  logic                                round_write;
  logic                                round_reserve;
  logic                                round_flip;
  logic       [  WordW-1:0]            fp_result;
  logic       [       63:0]            final_value;
  logic       [        1:0][WordW-1:0] round_forward_word;
  logic       [        1:0]            round_forward_poison;
  logic       [        1:0][WordW-1:0] new_word;
  logic       [        1:0][WordW-1:0] after_word;
  logic       [        1:0][CodeW-1:0] new_code;
  adone_t                              round_done;

  // Write-back register
  logic                                wb_stage_valid;
  logic                                wb_write;
  logic                                wb_done_valid;
  logic       [  PairW-1:0]            wb_pair;
  logic       [        1:0]            wb_words;
  logic       [        1:0][CodeW-1:0] wb_code;
  logic       [        1:0][WordW-1:0] wb_word;
  logic       [        1:0]            wb_poison;
  adone_t                              wb_done;

  // Written register, the value the write-back register left in memory last cycle
  logic                                written_valid;
  logic       [  PairW-1:0]            written_pair;
  logic       [        1:0]            written_words;
  logic       [        1:0][WordW-1:0] written_word;
  logic       [        1:0]            written_poison;

  // Advance valid bits. The reservation bit has its own flop, because round_write fans out into
  // the forwarding and would reach round_stage_o too late.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      correct_valid  <= 1'b0;
      execute_valid  <= 1'b0;
      round_valid    <= 1'b0;
      round_reserve  <= 1'b0;
      wb_stage_valid <= 1'b0;
      wb_write       <= 1'b0;
      wb_done_valid  <= 1'b0;
      written_valid  <= 1'b0;
    end else begin
      correct_valid  <= enter_i;
      execute_valid  <= correct_valid;
      round_valid    <= execute_valid;
      round_reserve  <= execute_valid && (execute_request || execute_force) && !execute_poisoned;
      wb_stage_valid <= round_valid;
      wb_write       <= round_reserve;
      wb_done_valid  <= round_valid && round_op.kind != AopScrub;
      written_valid  <= wb_stage_valid;
    end
  end

  // Load the correct stage
  always_ff @(posedge clk) begin
    if (enter_i) begin
      correct_op <= op_i;
      correct_fp <= (op_i.kind == AopAmo) && amo_is_fp(op_i.amo);
    end
  end

  // Select the pair from the banks
  always_comb begin
    for (int word = 0; word < 2; word++) begin
      correct_code[word] = read_code_i[{correct_op.pair[BankW-2:0], 1'(word)}];
    end
  end

  // Correct both words
  for (genvar word = 0; word < 2; word++) begin : g_decode
    if (Cfg.ecc) begin : g_ecc
      logic [EccWordW-1:0] code;
      assign code = EccWordW'(correct_code[word]);
      imd_secded_dec u_decode (
          .code_i(code),
          .data_o(memory_word[word]),
          .corrected_o(memory_corrected[word]),
          .uncorrectable_o(memory_uncorrectable[word])
      );
    end else begin : g_plain
      assign memory_word[word] = WordW'(correct_code[word]);
      assign memory_corrected[word] = 1'b0;
      assign memory_uncorrectable[word] = 1'b0;
    end
  end

  // Forward the youngest value of each word from the stages ahead
  always_comb begin
    for (int word = 0; word < 2; word++) begin
      execute_hit[word] = execute_valid && execute_op.pair == correct_op.pair
                          && execute_op.words[word];
      round_hit[word] = round_valid && round_op.pair == correct_op.pair && round_op.words[word];
      wb_hit[word] = wb_stage_valid && wb_pair == correct_op.pair && wb_words[word];
      written_hit[word] = written_valid && written_pair == correct_op.pair && written_words[word];
      from_memory[word] = !(execute_hit[word] || round_hit[word] || wb_hit[word]
                            || written_hit[word]);
      if (execute_hit[word]) begin
        forwarded_word[word]   = '0;
        forwarded_poison[word] = 1'b0;
      end else if (round_hit[word]) begin
        forwarded_word[word]   = round_forward_word[word];
        forwarded_poison[word] = round_forward_poison[word];
      end else if (wb_hit[word]) begin
        forwarded_word[word]   = wb_word[word];
        forwarded_poison[word] = wb_poison[word];
      end else begin
        forwarded_word[word]   = written_word[word];
        forwarded_poison[word] = written_poison[word];
      end
    end
  end

  // Put the memory word last, because the read data arrives late in the cycle
  always_comb begin
    for (int word = 0; word < 2; word++) begin
      correct_word[word] = from_memory[word] ? memory_word[word] : forwarded_word[word];
      correct_poison[word] = from_memory[word] ? memory_uncorrectable[word]
                                               : forwarded_poison[word];
    end
  end

  assign used_corrected = correct_op.words & from_memory & memory_corrected;
  assign used_uncorrectable = correct_op.words & from_memory & memory_uncorrectable;
  assign align_old = correct_op.words[1] ? correct_word[1] : correct_word[0];

  // Report errors of operations other than scrubs
  always_comb begin
    ecc_event  = '0;
    ecc_offset = OffsetW'({correct_op.pair, 1'b0, 2'b00});
    if (correct_valid && correct_op.kind != AopScrub) begin
      if (|used_uncorrectable) begin
        ecc_event.valid  = 1'b1;
        ecc_event.kind   = ErrUncorrected;
        ecc_event.offset = ecc_offset | OffsetW'({!used_uncorrectable[0], 2'b00});
      end else if (|used_corrected) begin
        ecc_event.valid  = 1'b1;
        ecc_event.kind   = ErrCorrected;
        ecc_event.offset = ecc_offset | OffsetW'({!used_corrected[0], 2'b00});
      end
      ecc_event.second = &(used_uncorrectable | used_corrected);
      ecc_event.source = correct_op.sm;
    end
  end

  // Register the report, so no read data reaches an output in its own cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ecc_event_o     <= '0;
      ecc_corrected_o <= '0;
    end else begin
      ecc_event_o     <= ecc_event;
      ecc_corrected_o <= ecc_event.valid ? used_corrected : '0;
    end
  end

  // Load the execute stage. Stage registers load every cycle and are qualified by their valid
  // bits, so the valid flops that drive the occupancy outputs carry no enable fanout.
  always_ff @(posedge clk) begin
    execute_op          <= correct_op;
    execute_fp          <= correct_fp;
    execute_word        <= correct_word;
    execute_word_poison <= correct_poison;
    execute_take_ahead  <= execute_hit & correct_op.words;
    execute_force       <= |used_corrected;
  end

  // Take the result of the operation just ahead
  always_comb begin
    for (int word = 0; word < 2; word++) begin
      execute_old[word] = execute_take_ahead[word] ? round_forward_word[word] : execute_word[word];
      execute_old_poison[word] = execute_take_ahead[word] ? round_forward_poison[word]
                                                          : execute_word_poison[word];
    end
    if (execute_op.wide) begin
      execute_old_value = {execute_old[1], execute_old[0]};
    end else begin
      execute_old_value = {32'h0, execute_op.words[1] ? execute_old[1] : execute_old[0]};
    end
  end

  assign execute_poisoned = |(execute_old_poison & execute_op.words);

  // Integer functions
  imd_amo_int u_amo_int (
      .amo_i(execute_op.amo),
      .wide_i(execute_op.wide),
      .old_i(execute_old_value),
      .operand_i(execute_op.operand),
      .swap_i(execute_op.swap),
      .result_o(int_result),
      .write_o(int_write)
  );

  // Merge the bytes of a partial store
  always_comb begin
    for (int byte_index = 0; byte_index < 4; byte_index++) begin
      merged[8*byte_index+:8] = execute_op.byte_en[byte_index]
                                ? execute_op.operand[8*byte_index+:8]
                                : execute_old_value[8*byte_index+:8];
    end
  end

  // Count a barrier update and flip the phase when bytes and arrivals both reach zero
  always_comb begin
    logic [31:0] old_bytes;
    logic [31:0] delta;
    logic        bytes_zero;
    old_bytes = execute_old_value[31:0];
    delta = execute_op.operand[31:0];
    barrier_bytes = old_bytes + delta;
    // Test the sum for zero without its carry chain, so the flip fits the stage
    bytes_zero = (old_bytes ^ delta) == ((old_bytes | delta) << 1);
    barrier_count = execute_old_value[47:32] - execute_op.operand[47:32];
    barrier_complete = bytes_zero && execute_old_value[47:32] == execute_op.operand[47:32];
    if (barrier_complete) begin
      barrier_result = {
        !execute_old_value[BarrierPhase],
        execute_old_value[62:48],
        1'b0,
        execute_old_value[62:48],
        32'h0
      };
    end else begin
      barrier_result = {execute_old_value[63:48], barrier_count, barrier_bytes};
    end
  end

  // A wait finds its phase complete when the phase bit has moved on
  assign execute_flip = (execute_op.kind == AopWait)
                        ? execute_old_value[BarrierPhase] != execute_op.operand[0]
                        : barrier_complete;

  // Choose the result by kind
  always_comb begin
    execute_result  = execute_old_value;
    execute_request = 1'b0;
    unique case (execute_op.kind)
      AopAmo: begin
        execute_result  = int_result;
        execute_request = execute_fp || int_write;
      end
      AopMerge: begin
        execute_result  = {32'h0, merged};
        execute_request = 1'b1;
      end
      AopTxbar: begin
        execute_result  = barrier_result;
        execute_request = 1'b1;
      end
      default: begin
        execute_result  = execute_old_value;
        execute_request = 1'b0;
      end
    endcase
  end

  // Load the round stage
  always_ff @(posedge clk) begin
    round_op         <= execute_op;
    round_fp         <= execute_fp;
    round_old        <= execute_old;
    round_old_poison <= execute_old_poison;
    round_result     <= execute_result;
    round_request    <= execute_request;
    round_force      <= execute_force;
    round_poisoned   <= execute_poisoned;
    round_write      <= (execute_request || execute_force) && !execute_poisoned;
    round_flip       <= execute_flip;
  end

  // Floating-point stages span correct, execute and round
  if (Cfg.fpamo) begin : g_fp
    imd_fp_pkg::fp_align_t align_next;
    imd_fp_pkg::fp_align_t execute_align;
    imd_fp_pkg::fp_sum_t   sum_next;
    imd_fp_pkg::fp_sum_t   round_sum;

    imd_fp_align u_align (
        .amo_i(correct_op.amo),
        .old_i(align_old),
        .operand_i(correct_op.operand[31:0]),
        .stage_o(align_next)
    );

    // Load every cycle, so the next stage always sees a value its own stage produced
    always_ff @(posedge clk) begin
      execute_align <= align_next;
    end

    // Check stage invariants only once both stage registers hold values their stages produced
    logic [1:0] fp_primed;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        fp_primed <= '0;
      end else begin
        fp_primed <= {fp_primed[0], 1'b1};
      end
    end

    imd_fp_sum u_sum (
        .check_i(fp_primed[0]),
        .stage_i(execute_align),
        .stage_o(sum_next)
    );

    always_ff @(posedge clk) begin
      round_sum <= sum_next;
    end

    imd_fp_round u_round (
        .check_i (fp_primed[1]),
        .stage_i (round_sum),
        .result_o(fp_result)
    );
  end else begin : g_no_fp
    logic unused_align;
    assign unused_align = ^align_old;
    assign fp_result = '0;
  end

  assign final_value = round_fp ? {32'h0, fp_result} : round_result;

  // Per-word values after this operation; only the integer result is forwarded from here
  always_comb begin
    for (int word = 0; word < 2; word++) begin
      logic [WordW-1:0] result_word;
      logic [WordW-1:0] final_word;
      result_word = round_op.wide ? round_result[32*word+:32] : round_result[31:0];
      final_word = round_op.wide ? final_value[32*word+:32] : final_value[31:0];
      round_forward_word[word] = (round_write && round_request) ? result_word : round_old[word];
      round_forward_poison[word] = !round_write && round_old_poison[word];
      new_word[word] = round_request ? final_word : round_old[word];
      after_word[word] = round_write ? new_word[word] : round_old[word];
    end
  end

  // Encode the write-back
  for (genvar word = 0; word < 2; word++) begin : g_encode
    if (Cfg.ecc) begin : g_ecc
      logic [EccWordW-1:0] code;
      imd_secded_enc u_encode (
          .data_i(new_word[word]),
          .code_o(code)
      );
      assign new_code[word] = CodeW'(code);
    end else begin : g_plain
      assign new_code[word] = CodeW'(new_word[word]);
    end
  end

  // Complete
  always_comb begin
    round_done        = '0;
    round_done.kind   = round_op.kind;
    round_done.wide   = round_op.wide;
    round_done.words  = round_op.words;
    round_done.source = round_op.source;
    round_done.slot   = round_op.slot;
    round_done.lane   = round_op.lane;
    round_done.poison = round_poisoned;
    round_done.pair   = round_op.pair;
    round_done.flip   = round_flip && !round_poisoned;
    round_done.warp   = round_op.warp;
    if (round_poisoned) begin
      round_done.old = '0;
    end else if (round_op.wide) begin
      round_done.old = {round_old[1], round_old[0]};
    end else begin
      round_done.old = {32'h0, round_op.words[1] ? round_old[1] : round_old[0]};
    end
  end

  // Load the write-back register
  always_ff @(posedge clk) begin
    wb_pair   <= round_op.pair;
    wb_words  <= round_op.words;
    wb_code   <= new_code;
    wb_word   <= after_word;
    wb_poison <= {2{!round_write}} & round_old_poison;
    wb_done   <= round_done;
  end

  // Drive the bank write and the completion straight from the register
  assign wb_valid_o   = wb_write;
  assign wb_pair_o    = wb_pair;
  assign wb_words_o   = wb_words;
  assign wb_code_o    = wb_code;
  assign done_valid_o = wb_done_valid;
  assign done_o       = wb_done;

  // Keep the last written value for an operation that shared the bank with that write
  always_ff @(posedge clk) begin
    written_pair   <= wb_pair;
    written_words  <= wb_words;
    written_word   <= wb_word;
    written_poison <= wb_poison;
  end

  // Occupancy
  always_comb begin
    correct_stage_o       = '0;
    correct_stage_o.valid = correct_valid;
    correct_stage_o.fp    = correct_fp;
    correct_stage_o.pair  = correct_op.pair;
    correct_stage_o.words = correct_op.words;
    correct_stage_o.write = 1'b0;
    execute_stage_o       = '0;
    execute_stage_o.valid = execute_valid;
    execute_stage_o.fp    = execute_fp;
    execute_stage_o.pair  = execute_op.pair;
    execute_stage_o.words = execute_op.words;
    execute_stage_o.write = 1'b0;
    round_stage_o         = '0;
    round_stage_o.valid   = round_valid;
    round_stage_o.fp      = round_fp;
    round_stage_o.pair    = round_op.pair;
    round_stage_o.words   = round_op.words;
    round_stage_o.write   = round_reserve;
  end

  assign idle_o = !correct_valid && !execute_valid && !round_valid && !wb_stage_valid;

  // Operands are consumed in the execute stage
  logic unused_round_fields;
  assign unused_round_fields = ^{round_op.amo, round_op.operand, round_op.swap, round_op.byte_en,
                                 round_op.sm, round_force};

`ifndef SYNTHESIS
  logic enter_fp;
  assign enter_fp = (op_i.kind == AopAmo) && amo_is_fp(op_i.amo);

  enter_words_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   enter_i |-> op_i.words != 2'b00 && (!op_i.wide || op_i.words == 2'b11));
  barrier_wide_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   enter_i && op_i.kind inside {AopTxbar, AopWait} |-> op_i.wide);
  fp_narrow_a :
  assert property (@(posedge clk) disable iff (!rst_n) enter_i && enter_fp |-> !op_i.wide);
  fp_not_final_ahead_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   enter_i && correct_valid && correct_op.pair == op_i.pair
                   && |(correct_op.words & op_i.words) |-> !correct_fp && !enter_fp);
  fp_not_final_two_ahead_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   enter_i && execute_valid && execute_op.pair == op_i.pair
                   && |(execute_op.words & op_i.words) |-> !execute_fp);
  forward_integer_only_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   correct_valid && |(round_hit & correct_op.words) |-> !round_fp);
  take_ahead_integer_only_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   execute_valid && |execute_take_ahead |-> !round_fp && !execute_fp);
  no_write_of_poison_a :
  assert property (@(posedge clk) disable iff (!rst_n) wb_valid_o |-> !wb_done.poison);
  scrub_writes_corrected_only_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   round_stage_o.write && round_op.kind == AopScrub |-> round_force);
  write_back_as_reserved_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   round_stage_o.write |=> wb_valid_o && wb_pair_o == $past(
      round_stage_o.pair
  ) && wb_words_o == $past(
      round_stage_o.words
  ));
  no_write_back_unreserved_a :
  assert property (@(posedge clk) disable iff (!rst_n) !round_stage_o.write |=> !wb_valid_o);
`endif

endmodule
