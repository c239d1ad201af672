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
    // Occupancy for the hold and the interlock
    output astage_t                           correct_stage_o,
    output astage_t                           execute_stage_o,
    // Write-back
    output logic                              wb_valid_o,
    output logic       [PairW-1:0]            wb_pair_o,
    output logic       [      1:0]            wb_words_o,
    output logic       [      1:0][CodeW-1:0] wb_code_o,
    // Completion and errors
    output logic                              done_valid_o,
    output adone_t                            done_o,
    output err_event_t                        ecc_event_o,
    output logic                              idle_o
);

  localparam int unsigned BankW = $clog2(Banks);
  localparam int unsigned WordW = DataWordW;

  // Correction stage
  logic                          correct_valid;
  aop_t                          correct_op;
  logic                          correct_fp;
  logic [        1:0][CodeW-1:0] correct_code;
  logic [        1:0][WordW-1:0] memory_word;
  logic [        1:0]            memory_corrected;
  logic [        1:0]            memory_uncorrectable;
  logic [        1:0]            ahead_hit;
  logic [        1:0]            write_hit;
  logic [        1:0]            written_hit;
  logic [        1:0][WordW-1:0] correct_word;
  logic [        1:0]            correct_poison;
  logic [        1:0]            from_memory;
  logic [        1:0]            used_corrected;
  logic [        1:0]            used_uncorrectable;
  logic [  WordW-1:0]            align_old;
  logic [OffsetW-1:0]            ecc_offset;

  // Execute stage
  logic                          execute_valid;
  aop_t                          execute_op;
  logic                          execute_fp;
  logic [        1:0][WordW-1:0] execute_word;
  logic [        1:0]            execute_word_poison;
  logic [        1:0]            execute_take_ahead;
  logic                          execute_force;
  logic [        1:0][WordW-1:0] execute_old;
  logic [        1:0]            execute_old_poison;
  logic [       63:0]            execute_old_value;
  logic [       63:0]            int_result;
  logic                          int_write;
  logic [  WordW-1:0]            merged;
  logic [       63:0]            execute_result;
  logic                          execute_request;
  logic [       31:0]            barrier_bytes;
  logic [       15:0]            barrier_count;
  logic                          barrier_complete;
  logic [       63:0]            barrier_result;
  logic                          execute_flip;

  // Write stage
  logic                          write_valid;
  aop_t                          write_op;
  logic                          write_fp;
  logic [        1:0][WordW-1:0] write_old;
  logic [        1:0]            write_old_poison;
  logic [       63:0]            write_result;
  logic                          write_request;
  logic                          write_force;
  logic                          write_poisoned;
  logic                          write_flip;
  logic                          write_effective;
  logic [  WordW-1:0]            fp_result;
  logic [       63:0]            final_value;
  logic [        1:0][WordW-1:0] forward_word;
  logic [        1:0]            forward_poison;
  logic [        1:0][WordW-1:0] new_word;
  logic [        1:0][WordW-1:0] written_next;

  // Written stage, the value a write-back left in memory last cycle
  logic                          written_valid;
  logic [  PairW-1:0]            written_pair;
  logic [        1:0]            written_words;
  logic [        1:0][WordW-1:0] written_word;
  logic [        1:0]            written_poison;

  // Advance valid bits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      correct_valid <= 1'b0;
      execute_valid <= 1'b0;
      write_valid   <= 1'b0;
      written_valid <= 1'b0;
    end else begin
      correct_valid <= enter_i;
      execute_valid <= correct_valid;
      write_valid   <= execute_valid;
      written_valid <= write_valid;
    end
  end

  // Load the correction stage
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

  // Forward from younger to older stages ahead
  always_comb begin
    for (int word = 0; word < 2; word++) begin
      ahead_hit[word] = execute_valid && execute_op.pair == correct_op.pair
                        && execute_op.words[word];
      write_hit[word] = write_valid && write_op.pair == correct_op.pair && write_op.words[word];
      written_hit[word] = written_valid && written_pair == correct_op.pair && written_words[word];
      from_memory[word] = 1'b0;
      if (ahead_hit[word]) begin
        correct_word[word]   = '0;
        correct_poison[word] = 1'b0;
      end else if (write_hit[word]) begin
        correct_word[word]   = forward_word[word];
        correct_poison[word] = forward_poison[word];
      end else if (written_hit[word]) begin
        correct_word[word]   = written_word[word];
        correct_poison[word] = written_poison[word];
      end else begin
        correct_word[word]   = memory_word[word];
        correct_poison[word] = memory_uncorrectable[word];
        from_memory[word]    = 1'b1;
      end
    end
  end

  assign used_corrected = correct_op.words & from_memory & memory_corrected;
  assign used_uncorrectable = correct_op.words & from_memory & memory_uncorrectable;
  assign align_old = correct_op.words[1] ? correct_word[1] : correct_word[0];

  // Report errors of operations other than scrubs
  always_comb begin
    ecc_event_o = '0;
    ecc_offset  = OffsetW'({correct_op.pair, 1'b0, 2'b00});
    if (correct_valid && correct_op.kind != AopScrub) begin
      if (|used_uncorrectable) begin
        ecc_event_o.valid  = 1'b1;
        ecc_event_o.kind   = ErrUncorrected;
        ecc_event_o.offset = ecc_offset | OffsetW'({!used_uncorrectable[0], 2'b00});
      end else if (|used_corrected) begin
        ecc_event_o.valid  = 1'b1;
        ecc_event_o.kind   = ErrCorrected;
        ecc_event_o.offset = ecc_offset | OffsetW'({!used_corrected[0], 2'b00});
      end
      ecc_event_o.second = &(used_uncorrectable | used_corrected);
      ecc_event_o.source = correct_op.sm;
    end
  end

  // Load the execute stage
  always_ff @(posedge clk) begin
    if (correct_valid) begin
      execute_op          <= correct_op;
      execute_fp          <= correct_fp;
      execute_word        <= correct_word;
      execute_word_poison <= correct_poison;
      execute_take_ahead  <= ahead_hit & correct_op.words;
      execute_force       <= |used_corrected;
    end
  end

  // Take the result of the operation just ahead
  always_comb begin
    for (int word = 0; word < 2; word++) begin
      execute_old[word] = execute_take_ahead[word] ? forward_word[word] : execute_word[word];
      execute_old_poison[word] = execute_take_ahead[word] ? forward_poison[word]
                                                          : execute_word_poison[word];
    end
    if (execute_op.wide) begin
      execute_old_value = {execute_old[1], execute_old[0]};
    end else begin
      execute_old_value = {32'h0, execute_op.words[1] ? execute_old[1] : execute_old[0]};
    end
  end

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

  // Load the write stage
  always_ff @(posedge clk) begin
    if (execute_valid) begin
      write_op         <= execute_op;
      write_fp         <= execute_fp;
      write_old        <= execute_old;
      write_old_poison <= execute_old_poison;
      write_result     <= execute_result;
      write_request    <= execute_request;
      write_force      <= execute_force;
      write_poisoned   <= |(execute_old_poison & execute_op.words);
      write_flip       <= execute_flip;
    end
  end

  // Floating-point stages span correction, execute and write
  if (Cfg.fpamo) begin : g_fp
    imd_fp_pkg::fp_align_t align_next;
    imd_fp_pkg::fp_align_t execute_align;
    imd_fp_pkg::fp_sum_t   sum_next;
    imd_fp_pkg::fp_sum_t   write_sum;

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
      write_sum <= sum_next;
    end

    imd_fp_round u_round (
        .check_i (fp_primed[1]),
        .stage_i (write_sum),
        .result_o(fp_result)
    );
  end else begin : g_no_fp
    logic unused_align;
    assign unused_align = ^align_old;
    assign fp_result = '0;
  end

  assign final_value = write_fp ? {32'h0, fp_result} : write_result;
  assign write_effective = (write_request || write_force) && !write_poisoned;

  // Per-word values after this write
  always_comb begin
    for (int word = 0; word < 2; word++) begin
      logic [WordW-1:0] result_word;
      logic [WordW-1:0] final_word;
      result_word = write_op.wide ? write_result[32*word+:32] : write_result[31:0];
      final_word = write_op.wide ? final_value[32*word+:32] : final_value[31:0];
      forward_word[word] = (write_effective && write_request) ? result_word : write_old[word];
      forward_poison[word] = !write_effective && write_old_poison[word];
      new_word[word] = write_request ? final_word : write_old[word];
      written_next[word] = write_effective ? new_word[word] : write_old[word];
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
      assign wb_code_o[word] = CodeW'(code);
    end else begin : g_plain
      assign wb_code_o[word] = CodeW'(new_word[word]);
    end
  end

  assign wb_valid_o = write_valid && write_effective;
  assign wb_pair_o  = write_op.pair;
  assign wb_words_o = write_op.words;

  // Hold the last written value for an operation that skipped its bank read
  always_ff @(posedge clk) begin
    if (write_valid) begin
      written_pair   <= write_op.pair;
      written_words  <= write_op.words;
      written_word   <= written_next;
      written_poison <= {2{!write_effective}} & write_old_poison;
    end
  end

  // Complete
  always_comb begin
    done_o        = '0;
    done_o.kind   = write_op.kind;
    done_o.wide   = write_op.wide;
    done_o.words  = write_op.words;
    done_o.source = write_op.source;
    done_o.slot   = write_op.slot;
    done_o.lane   = write_op.lane;
    done_o.poison = write_poisoned;
    done_o.pair   = write_op.pair;
    done_o.flip   = write_flip && !write_poisoned;
    done_o.warp   = write_op.warp;
    if (write_poisoned) begin
      done_o.old = '0;
    end else if (write_op.wide) begin
      done_o.old = {write_old[1], write_old[0]};
    end else begin
      done_o.old = {32'h0, write_op.words[1] ? write_old[1] : write_old[0]};
    end
  end

  assign done_valid_o = write_valid && write_op.kind != AopScrub;

  // Occupancy
  always_comb begin
    correct_stage_o       = '0;
    correct_stage_o.valid = correct_valid;
    correct_stage_o.fp    = correct_fp;
    correct_stage_o.pair  = correct_op.pair;
    correct_stage_o.words = correct_op.words;
    execute_stage_o       = '0;
    execute_stage_o.valid = execute_valid;
    execute_stage_o.fp    = execute_fp;
    execute_stage_o.pair  = execute_op.pair;
    execute_stage_o.words = execute_op.words;
  end

  assign idle_o = !correct_valid && !execute_valid && !write_valid;

  // Operands are consumed in the execute stage
  logic unused_write_fields;
  assign unused_write_fields = ^{write_op.amo, write_op.operand, write_op.swap, write_op.byte_en,
                                 write_op.sm};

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
                   correct_valid && |(write_hit & correct_op.words) |-> !write_fp);
  take_ahead_integer_only_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   execute_valid && |execute_take_ahead |-> !write_fp && !execute_fp);
  no_write_of_poison_a :
  assert property (@(posedge clk) disable iff (!rst_n) wb_valid_o |-> !write_poisoned);
  scrub_writes_corrected_only_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   wb_valid_o && write_op.kind == AopScrub |-> write_force);
`endif

endmodule
