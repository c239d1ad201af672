// Bank path timing tests, included in imd_target_tb

// Two requests from different queues reach their heads with a relative timing that differs between
// queues and between designs, so every test here sweeps that timing at the ports and accepts each
// outcome of one serial order.
localparam int ModelBase = 1400;
localparam int ModelBarrier = (1800 - TxbarBase) * FlitBytes / 8;
localparam int ScrubBase = 1900;
localparam int SweepFirst = -6;
localparam int SweepLast = 6;
localparam bit [31:0] FpOne = 32'h3f80_0000;
localparam bit [31:0] FpTwo = 32'h4000_0000;

// One atomic lane of a race
typedef struct {
  stream_e   stream;
  amo_e      amo;
  bit [31:0] operand;
} race_op_t;

// Outcome of a race: both returned values and the final word
typedef struct {
  bit [31:0] first;
  bit [31:0] second;
  bit [31:0] word;
} race_outcome_t;

int park_watch = -1;
int park_pulses;

// Count the park pulses of the watched warp
always @(posedge clk) begin
  if (rst_n && park_watch >= 0 && wait_start[park_watch]) begin
    park_pulses++;
  end
end

// Name of a stream for the log
function automatic string stream_name(stream_e stream);
  case (stream)
    StreamOrdered: return "ordered queue";
    StreamOwn: return "own rank";
    default: return "bulk queue";
  endcase
endfunction

// Step to just after the next falling edge, so that both drivers see a request in the same cycle
task automatic next_edge();
  @(negedge clk);
  #0.2;
endtask

// Result of one 32-bit lane from the reference functions; an unsupported lane changes nothing
function automatic bit [31:0] lane_result(amo_e amo, bit [31:0] old, bit [31:0] operand);
  bit [63:0] result;
  bit        write;
  if (amo_is_fp(amo)) begin
    return Cfg.fpamo ? 32'(imd_target_fp_ref(int'(amo), old, operand)) : old;
  end
  integer_amo(amo, 1'b0, {32'h0, old}, {32'h0, operand}, '0, result, write);
  return write ? result[31:0] : old;
endfunction

// Outcome of running a, then b, on a word
function automatic race_outcome_t serial_outcome(race_op_t a, race_op_t b, bit [31:0] value,
                                                 bit a_first);
  race_outcome_t        outcome;
  bit            [31:0] middle;
  if (a_first) begin
    middle = lane_result(a.amo, value, a.operand);
    outcome.first = value;
    outcome.second = middle;
    outcome.word = lane_result(b.amo, middle, b.operand);
  end else begin
    middle = lane_result(b.amo, value, b.operand);
    outcome.second = value;
    outcome.first = middle;
    outcome.word = lane_result(a.amo, middle, a.operand);
  end
  return outcome;
endfunction

// Exact value of a normal FP32 number as a double
function automatic real fp32_real(bit [31:0] bits);
  bit [63:0] wide;
  wide = {bits[31], 11'(int'(bits[30:23]) + 896), bits[22:0], 29'h0};
  return $bitstoreal(wide);
endfunction

// Queue one atomic lane without applying it to the model, since the order across queues is free
task automatic post_race_op(int word, race_op_t op, output int tag);
  req_flit_t flit;
  take_tag(tag);
  flit = new_flit(ReqAtomic, op.stream == StreamOrdered ? remote_source() : NodeId,
                  word / FlitWords, tag);
  flit.amo = op.amo;
  flit.byte_en = 32'hf << (4 * (word % FlitWords));
  flit.data = word_data(word, op.operand);
  post(op.stream, flit, expected_header(flit, flit_status(flit)), 1'b1);
endtask

// Offer a at offset 0 and b at the given offset, and match the results against both serial orders.
// Returns 1 when a went first, 0 when b did, -1 for no serial order.
task automatic race_pair(int word, bit [31:0] value, race_op_t a, race_op_t b, int offset,
                         output int order);
  race_outcome_t seen;
  race_outcome_t a_first;
  race_outcome_t b_first;
  bit            check_a;
  bit            check_b;
  bit            a_match;
  bit            b_match;
  int            tag_a;
  int            tag_b;

  set_word(word, value);

  // Offer both requests
  next_edge();
  if (offset >= 0) begin
    post_race_op(word, a, tag_a);
    repeat (offset) next_edge();
    post_race_op(word, b, tag_b);
  end else begin
    post_race_op(word, b, tag_b);
    repeat (-offset) next_edge();
    post_race_op(word, a, tag_a);
  end
  drain();

  // Read the word back
  local_captured.delete();
  local_warp(1'b0, 32'h1, {Lanes{WordOffsetW'(word)}}, '0, '0, 1'b1);
  drain();
  seen.first  = captured[tag_a].data[32*(word%FlitWords)+:32];
  seen.second = captured[tag_b].data[32*(word%FlitWords)+:32];
  seen.word   = local_captured.size() > 0 ? local_captured[0].data[0] : 'x;
  local_captured.delete();

  // Compare with both serial orders, leaving out the value of a refused lane
  a_first = serial_outcome(a, b, value, 1'b1);
  b_first = serial_outcome(a, b, value, 1'b0);
  check_a = !amo_is_fp(a.amo) || Cfg.fpamo;
  check_b = !amo_is_fp(b.amo) || Cfg.fpamo;
  a_match = (!check_a || seen.first == a_first.first) && (!check_b || seen.second == a_first.second)
      && seen.word == a_first.word;
  b_match = (!check_a || seen.first == b_first.first) && (!check_b || seen.second == b_first.second)
      && seen.word == b_first.word;
  order = a_match ? 1 : b_match ? 0 : -1;
  $display("  offset %0d: %s returned %h, %s returned %h, word %h, order %0d", offset,
           a.amo.name(), seen.first, b.amo.name(), seen.second, seen.word, order);
  if (order < 0) begin
    fail($sformatf(
         "%s %h and %s %h on %h returned %h and %h, word %h",
         a.amo.name(),
         a.operand,
         b.amo.name(),
         b.operand,
         value,
         seen.first,
         seen.second,
         seen.word
         ));
    fail($sformatf(
         "serial orders give %h %h word %h, or %h %h word %h",
         a_first.first,
         a_first.second,
         a_first.word,
         b_first.first,
         b_first.second,
         b_first.word
         ));
  end
  memory[word] = (order == 0) ? b_first.word : a_first.word;
endtask

// Sweep a race over every offset with the queues both ways round; each order must show up
task automatic race_sweep(int first_sector, bit [31:0] value, race_op_t a, race_op_t b,
                          string a_name, string b_name);
  int seen_order[2];
  seen_order = '{0, 0};
  for (int swap = 0; swap < 2; swap++) begin
    race_op_t a_here;
    race_op_t b_here;
    a_here = a;
    b_here = b;
    if (swap != 0) begin
      a_here.stream = b.stream;
      b_here.stream = a.stream;
    end
    $display("  %s from the %s, %s from the %s (order 1 has the %s first)", a_name, stream_name(
             a_here.stream), b_name, stream_name(b_here.stream), a_name);
    for (int offset = SweepFirst; offset <= SweepLast; offset++) begin
      int word;
      int order;
      int round;
      round = swap * (SweepLast - SweepFirst + 1) + offset - SweepFirst;
      word  = (first_sector + round) * FlitWords + (round * 3) % FlitWords;
      race_pair(word, value, a_here, b_here, offset, order);
      if (order >= 0) begin
        seen_order[order]++;
      end
    end
  end
  $display("  %s first %0d times, %s first %0d times", a_name, seen_order[1], b_name,
           seen_order[0]);
  if (Cfg.fpamo && (seen_order[0] == 0 || seen_order[1] == 0)) begin
    fail($sformatf("the sweep never put the %s first", seen_order[1] == 0 ? a_name : b_name));
  end
endtask

// Integer exchange and FP add on one word from two queues
task automatic test_pipe_int_then_fp();
  race_op_t exchange;
  race_op_t fp_add;
  begin_test("pipe_int_then_fp");
  start_traffic();
  net_gap_percent = 0;
  local_gap_percent = 0;
  exchange = '{StreamOrdered, AmoExch, FpTwo};
  fp_add = '{StreamOwn, AmoFAdd, FpOne};
  race_sweep(ModelBase, FpOne, exchange, fp_add, "exchange", "FP add");
  end_test();
endtask

// FP add, then an integer add on its word from the other queue, which must see the rounded sum
task automatic test_pipe_fp_then_int_offsets();
  bit [31:0] values [2];
  bit [31:0] addends[2];
  begin_test("pipe_fp_then_int_offsets");
  start_traffic();
  net_gap_percent = 0;
  local_gap_percent = 0;
  // Both sums round up, the second across a binade, so a truncated sum differs in its low bits
  values = '{32'h3fc0_0001, 32'h4b7f_ffff};
  addends = '{32'h3e80_0003, 32'h3f40_0000};
  foreach (values[set]) begin
    race_op_t        fp_add;
    race_op_t        int_add;
    bit       [31:0] rounded;
    real             exact;
    rounded = lane_result(AmoFAdd, values[set], addends[set]);
    exact   = fp32_real(values[set]) + fp32_real(addends[set]);
    $display("  %h + %h rounds to %h", values[set], addends[set], rounded);
    if (Cfg.fpamo && fp32_real(rounded) <= exact) begin
      fail("the chosen sum does not round up");
    end
    fp_add  = '{StreamOrdered, AmoFAdd, addends[set]};
    int_add = '{StreamOwn, AmoAdd, 32'd1};
    race_sweep(ModelBase + 32 + 32 * set, values[set], fp_add, int_add, "FP add", "integer add");
  end
  end_test();
endtask

// CAS data for one word of a flit
function automatic bit [FlitBits-1:0] cas_lane_data(int word, bit [31:0] compare, bit [31:0] swap);
  /*verilator no_inline_task*/
  bit [FlitBits-1:0] data;
  data = random_data();
  data[32*(word%4)+:32] = compare;
  data[128+32*(word%4)+:32] = swap;
  return data;
endfunction

// Two remote CAS on a word, with local stores to the next rows of its bank in every cycle
task automatic test_pipe_cas_after_cas();
  begin_test("pipe_cas_after_cas");
  start_traffic();
  net_gap_percent   = 0;
  local_gap_percent = 0;
  for (int variant = 0; variant < 2; variant++) begin
    if (variant == 0) begin
      $display("  stores from the local port");
    end else begin
      $display("  stores from the own rank");
    end
    for (int offset = 1; offset <= 8; offset++) begin
      int                              word;
      int                              round;
      int                              stores;
      int                              tag_first;
      int                              tag_second;
      bit [Lanes-1:0]                  active;
      bit [Lanes-1:0][WordOffsetW-1:0] rows;
      bit [Lanes-1:0][           31:0] marks;
      round  = 8 * variant + offset - 1;
      word   = (ModelBase + 96 + round) * FlitWords + (round * 5) % FlitWords;
      stores = offset + 10;
      set_word(word, 32'd0);

      // Mark each store's row, so that a lost store shows
      active = '0;
      rows   = '0;
      marks  = '0;
      for (int index = 0; index < stores; index++) begin
        active[index] = 1'b1;
        rows[index]   = WordOffsetW'(word + Banks * (index + 1));
        marks[index]  = 32'h0bad_0000 + 32'(index);
      end
      local_warp(1'b1, active, rows, {Lanes{4'hf}}, marks);
      drain();

      // Offer the stores from three cycles ahead of the first CAS to past the second
      next_edge();
      for (int step = -3; step < stores - 3; step++) begin
        int row_word;
        row_word = word + Banks * (step + 4);
        if (step == 0) begin
          atomic(StreamOrdered, remote_source(), word / FlitWords, AmoCas, 1'b0,
                 8'(1 << (word % FlitWords)), cas_lane_data(word, 32'd0, 32'd3), 1'b0, tag_first);
        end
        if (step == offset) begin
          atomic(StreamOrdered, remote_source(), word / FlitWords, AmoCas, 1'b0,
                 8'(1 << (word % FlitWords)), cas_lane_data(word, 32'd0, 32'd5), 1'b0, tag_second);
        end
        if (variant == 0) begin
          local_warp(1'b1, 32'h1, {Lanes{WordOffsetW'(row_word)}}, {Lanes{4'hf}}, {Lanes{32'd2}});
        end else begin
          store(StreamOwn, NodeId, row_word / FlitWords, 32'hf << (4 * (row_word % FlitWords)),
                word_data(row_word, 32'd2));
        end
        next_edge();
      end
      drain();
      $display("  offset %0d: CAS returned %h then %h", offset,
               captured[tag_first].data[32*(word%FlitWords)+:32],
               captured[tag_second].data[32*(word%FlitWords)+:32]);
      if (memory[word] != 32'd3) begin
        fail($sformatf("the model holds %h after the two CAS, expected 3", memory[word]));
      end

      // Read back the word and every stored row
      local_check_words(word, 1);
      local_warp(1'b0, active, rows, '0, '0);
      drain();
    end
  end
  end_test();
endtask

// Wait for every completion, at most limit cycles; returns 0 on a time-out
task automatic settle_waits(int limit, output bit settled);
  int waited;
  waited = 0;
  while ((outstanding != 0 || wake_expect.size() != 0 || ordered_q.size() != 0
          || local_q.size() != 0 || local_busy) && waited < limit) begin
    @(negedge clk);
    waited++;
  end
  settled = waited < limit;
endtask

// Own-rank arrive, wait on the phase and remote arrive close together on a two-arrival barrier
task automatic test_pipe_park_wake_same_cycle();
  int parked_rounds;
  int finished_rounds;
  begin_test("pipe_park_wake_same_cycle");
  start_traffic();
  net_gap_percent = 0;
  local_gap_percent = 0;
  parked_rounds = 0;
  finished_rounds = 0;
  for (int gap = 1; gap <= 2; gap++) begin
    for (int offset = -3; offset <= 10; offset++) begin
      int index;
      int warp;
      int round;
      bit settled;
      round = 14 * (gap - 1) + offset + 3;
      index = ModelBarrier + round;
      warp  = 33 + round % 30;
      init_barrier(index, 1'b0, 2, 2, 0);
      park_watch  = warp;
      park_pulses = 0;

      // Offer the arrive, the wait gap cycles later and the remote arrive at the offset
      next_edge();
      for (int step = -3; step <= 10; step++) begin
        if (step == 0) begin
          barrier_flit(StreamOwn, ReqTxbarArrive, index);
        end
        if (step == gap) begin
          barrier_wait_cmd(barrier_offset(index), 1'b0, warp);
        end
        if (step == offset) begin
          barrier_flit(StreamOrdered, ReqTxbarArrive, index);
        end
        next_edge();
      end
      settle_waits(400, settled);
      if (!settled) begin
        fail($sformatf(
             "gap %0d offset %0d: warp %0d not completed 400 cycles after the arrives, parked %b",
             gap,
             offset,
             warp,
             wait_busy[warp]
             ));
        // Reset, because the parked warp would keep the target busy
        park_watch = -1;
        reset_target();
        wait_sweep();
        start_traffic();
        continue;
      end
      drain();

      // A second completion of the warp would fail in check_wake
      repeat (20) @(negedge clk);
      $display("  gap %0d offset %0d: warp %0d parked %0d time(s) and completed", gap, offset,
               warp, park_pulses);
      if (park_pulses > 1) begin
        fail($sformatf("warp %0d parked %0d times", warp, park_pulses));
      end
      if (park_pulses != 0) begin
        parked_rounds++;
      end else begin
        finished_rounds++;
      end
      if (wait_busy != '0) begin
        fail($sformatf("parked warps %h after the flip", wait_busy));
      end
      check_barrier_words(index);
      park_watch = -1;
    end
  end
  $display("  %0d rounds parked and were woken, %0d finished at once", parked_rounds,
           finished_rounds);
  if (parked_rounds == 0 || finished_rounds == 0) begin
    fail("the sweep did not reach both a parked and an unparked wait");
  end
  end_test();
endtask

// A load corrects a word, and a store to the word follows from each queue at growing distances
task automatic test_pipe_scrub_then_store_offsets();
  begin_test("pipe_scrub_then_store_offsets");
  start_traffic();
  net_gap_percent   = 0;
  local_gap_percent = 0;
  for (int stream_index = 0; stream_index < 3; stream_index++) begin
    if (stream_index < 2) begin
      $display("  stores from the %s", stream_name(stream_index == 0 ? StreamOrdered : StreamOwn));
    end else begin
      $display("  stores from the local port");
    end
    for (int distance = 1; distance <= 8; distance++) begin
      int               round;
      int               word;
      int               pair;
      int               sector;
      int               tag;
      int               reports;
      bit        [31:0] value;
      bit        [31:0] partner_value;
      bit        [31:0] seen;
      bit        [31:0] pair_en;
      req_flit_t        flit;
      round = 8 * stream_index + distance - 1;
      sector = ScrubBase + round;
      word = sector * FlitWords + (round * 3) % FlitWords;
      pair = word & ~1;
      pair_en = 32'hff << (4 * (pair % FlitWords));
      value = 32'h00c0_ff00 + 32'(round);
      partner_value = 32'h0a0a_0000 + 32'(round);
      set_word(word ^ 1, partner_value);
      inject_on_word(word, 1'b0, value);
      err_log.delete();

      // Load the pair, then store 2 to the word distance cycles later
      next_edge();
      take_tag(tag);
      flit = new_flit(ReqLoad, remote_source(), sector, tag);
      flit.byte_en = pair_en;
      send_flit(StreamOrdered, flit, stream_index != 0);
      repeat (distance) next_edge();
      case (stream_index)
        0:
        store(StreamOrdered, remote_source(), sector, 32'hf << (4 * (word % FlitWords)), word_data(
              word, 32'd2));
        1:
        store(StreamOwn, NodeId, sector, 32'hf << (4 * (word % FlitWords)), word_data(word, 32'd2));
        default:
        local_warp(1'b1, 32'h1, {Lanes{WordOffsetW'(word)}}, {Lanes{4'hf}}, {Lanes{32'd2}});
      endcase
      drain();

      // A load that races the store sees the word before or after it, and only before it the error
      seen = captured[tag].data[32*(word%FlitWords)+:32];
      reports = count_errors(ErrCorrected, word * 4);
      $display("  distance %0d: load read %h, %0d correction report(s)", distance, seen, reports);
      if (stream_index != 0) begin
        if ((seen != value && seen != 32'd2)
            || captured[tag].data[32*((word^1)%FlitWords)+:32] != partner_value
            || captured[tag].poison != '0) begin
          fail($sformatf(
               "load read %h beside %h, poison %b; expected %h or 2 beside %h",
               seen,
               captured[tag].data[32*((word^1)%FlitWords)+:32],
               captured[tag].poison,
               value,
               partner_value
               ));
        end
      end
      if (reports != ((Cfg.ecc && seen == value) ? 1 : 0)) begin
        fail($sformatf("%0d correction reports for a load that read %h", reports, seen));
      end

      // The word holds the store with good check bits
      local_check_words(word, 1);
      load(StreamOrdered, remote_source(), sector, pair_en);
      drain();
      if (count_errors(
              ErrCorrected, word * 4
          ) != reports || count_errors(
              ErrUncorrected
          ) != 0) begin
        fail("a read after the store found an error on the word");
      end
    end
  end
  end_test();
endtask

`IMD_TARGET_TEST(TargetTests + 0, test_pipe_int_then_fp)
`IMD_TARGET_TEST(TargetTests + 1, test_pipe_fp_then_int_offsets)
`IMD_TARGET_TEST(TargetTests + 2, test_pipe_cas_after_cas)
`IMD_TARGET_TEST(TargetTests + 3, test_pipe_park_wake_same_cycle)
`IMD_TARGET_TEST(TargetTests + 4, test_pipe_scrub_then_store_offsets)

localparam int ModelTests = 5;
