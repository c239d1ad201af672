// Target testbench tests, included in imd_target_tb

// Word regions per stream, so that the order between streams never decides a result
localparam int OrderedBase = 0;
localparam int BulkBase = 256;
localparam int LocalBase = 512;
localparam int RegionSectors = 256;
localparam int ScratchBase = 1024;

function automatic int region_sector(int base);
  return base + $urandom_range(RegionSectors - 1);
endfunction

function automatic bit [Lanes-1:0][WordOffsetW-1:0] random_words(int base, int sectors);
  /*verilator no_inline_task*/
  bit [Lanes-1:0][WordOffsetW-1:0] words;
  for (int lane = 0; lane < Lanes; lane++) begin
    words[lane] = WordOffsetW'(base * FlitWords + $urandom_range(sectors * FlitWords - 1));
  end
  return words;
endfunction

task automatic start_traffic();
  drivers_enabled = 1'b1;
endtask

// Ports stay closed during the sweep; the first cycle after it serves a local access
task automatic test_sweep();
  int start;
  int done_cycle;
  int credited;
  bit ready_first;
  begin_test("sweep_first_cycle");
  reset_target();
  start = cycle;
  credited = flits_credited[ChannelOrdered];
  start_traffic();
  for (int index = 0; index < 4; index++) begin
    load(StreamOrdered, remote_source(), region_sector(OrderedBase), '1);
  end
  load(StreamOwn, NodeId, region_sector(LocalBase), '1);
  local_check_words(LocalBase * FlitWords + 40, 32);
  while (!init_done) begin
    @(negedge clk);
    #0.2;
    if (flits_credited[ChannelOrdered] != credited && !init_done) begin
      fail("a credit came back during the sweep");
    end
  end
  done_cycle  = cycle;
  ready_first = lmem_req_ready || own_ready;
  if (!ready_first) begin
    fail("no local port is ready in the first cycle after the sweep");
  end
  if (done_cycle - start < Rows || done_cycle - start > Rows + 3) begin
    fail($sformatf("sweep took %0d cycles for %0d rows", done_cycle - start, Rows));
  end
  $display("  sweep of %0d rows took %0d cycles", Rows, done_cycle - start);
  drain();
  end_test();
endtask

// Loads and stores through the ordered channel, own-rank flits and the local port
task automatic test_basic();
  begin_test("loads_stores");
  start_traffic();
  for (int index = 0; index < 40; index++) begin
    int sector;
    sector = region_sector(OrderedBase);
    store(StreamOrdered, remote_source(), sector, '1, random_data());
    load(StreamOrdered, remote_source(), sector, $urandom());
    sector = region_sector(LocalBase);
    store(StreamOwn, NodeId, sector, '1, random_data());
    load(StreamOwn, NodeId, sector, '1);
  end
  for (int index = 0; index < 20; index++) begin
    bit [Lanes-1:0][3:0] byte_en;
    bit [Lanes-1:0][31:0] data;
    bit [Lanes-1:0][WordOffsetW-1:0] words;
    words = random_words(LocalBase, RegionSectors);
    for (int lane = 0; lane < Lanes; lane++) begin
      byte_en[lane] = 4'hf;
      data[lane] = $urandom();
    end
    local_warp(1'b1, $urandom(), words, byte_en, data);
    local_warp(1'b0, $urandom(), words, '0, '0);
  end
  drain();
  end_test();
endtask

// Conflict-free, same-bank and broadcast warps, with their wave counts
task automatic warp_latency(bit write, bit [Lanes-1:0][WordOffsetW-1:0] words, output int latency);
  int start;
  int responses_before;
  bit [Lanes-1:0][3:0] byte_en;
  bit [Lanes-1:0][31:0] data;
  for (int lane = 0; lane < Lanes; lane++) begin
    byte_en[lane] = 4'hf;
    data[lane] = $urandom();
  end
  drain();
  responses_before = local_responses;
  start = cycle;
  local_warp(write, '1, words, byte_en, data);
  while (local_responses == responses_before) begin
    @(negedge clk);
  end
  latency = cycle - start;
endtask

task automatic test_waves();
  bit [Lanes-1:0][WordOffsetW-1:0] words;
  int free_latency;
  int bank_latency;
  int broadcast_latency;
  int write_latency;
  begin_test("waves");
  start_traffic();
  for (int lane = 0; lane < Lanes; lane++) begin
    words[lane] = WordOffsetW'(LocalBase * FlitWords + (lane % Banks) + Banks * (lane / Banks) * 7);
  end
  warp_latency(1'b1, words, write_latency);
  warp_latency(1'b0, words, free_latency);
  for (int lane = 0; lane < Lanes; lane++) begin
    words[lane] = WordOffsetW'(LocalBase * FlitWords + 5 + Banks * lane);
  end
  warp_latency(1'b1, words, bank_latency);
  warp_latency(1'b0, words, bank_latency);
  for (int lane = 0; lane < Lanes; lane++) begin
    words[lane] = WordOffsetW'(LocalBase * FlitWords + 77);
  end
  warp_latency(1'b0, words, broadcast_latency);
  $display("  local warp latency: %0d cycles spread, %0d same bank, %0d broadcast, %0d write",
           free_latency, bank_latency, broadcast_latency, write_latency);
  if (bank_latency < free_latency + Lanes - 1 - (Lanes / Banks)) begin
    fail("a same-bank warp finished in fewer waves than lanes");
  end
  if (broadcast_latency > free_latency) begin
    fail("a broadcast read took more than one wave");
  end
  // Half the lanes on one bank, the rest spread, repeated words mixed in
  for (int index = 0; index < 30; index++) begin
    for (int lane = 0; lane < Lanes; lane++) begin
      case ($urandom_range(
          2
      ))
        0: words[lane] = WordOffsetW'(LocalBase * FlitWords + 3 + Banks * $urandom_range(20));
        1: words[lane] = WordOffsetW'(LocalBase * FlitWords + $urandom_range(63));
        default: words[lane] = words[$urandom_range(Lanes-1)];
      endcase
    end
    local_warp($urandom_range(1), $urandom(), words, '1, {Lanes{$urandom()}});
  end
  drain();
  end_test();
endtask

// Partial-word stores from every stream, merged in the atomic pipeline
task automatic test_partial();
  begin_test("partial_writes");
  start_traffic();
  for (int index = 0; index < 60; index++) begin
    bit [31:0] byte_en;
    int        sector;
    for (int word = 0; word < FlitWords; word++) begin
      byte_en[4*word+:4] = $urandom_range(3) == 0 ? 4'h0 : random_byte_en(30);
    end
    sector = region_sector(OrderedBase);
    store(StreamOrdered, remote_source(), sector, byte_en, random_data());
    if (index % 4 == 0) begin
      load(StreamOrdered, remote_source(), sector, '1);
    end
    sector = region_sector(LocalBase);
    store(StreamOwn, NodeId, sector, byte_en, random_data());
    begin
      int source;
      int copy;
      source = remote_source();
      free_copy(source, copy);
      bulk(source, copy, region_sector(BulkBase), byte_en, random_data(), 1'b1);
    end
  end
  for (int index = 0; index < 20; index++) begin
    bit [Lanes-1:0][3:0] byte_en;
    bit [Lanes-1:0][WordOffsetW-1:0] words;
    words = random_words(LocalBase, 4);
    for (int lane = 0; lane < Lanes; lane++) begin
      byte_en[lane] = random_byte_en(20);
    end
    local_warp(1'b1, $urandom(), words, byte_en, {Lanes{$urandom()}});
  end
  drain();
  local_check_words(LocalBase * FlitWords, RegionSectors * FlitWords);
  local_check_words(BulkBase * FlitWords, RegionSectors * FlitWords);
  local_check_words(OrderedBase * FlitWords, RegionSectors * FlitWords);
  drain();
  end_test();
endtask

// Program order through the local queue, whichever port a request came through
task automatic test_local_order();
  int tag;
  begin_test("local_queue_order");
  start_traffic();
  local_gap_percent = 0;
  for (int index = 0; index < 40; index++) begin
    int                                 sector;
    int                                 word;
    bit [   Lanes-1:0][WordOffsetW-1:0] words;
    bit [FlitBits-1:0]                  data;
    sector = region_sector(LocalBase);
    word   = sector * FlitWords + $urandom_range(FlitWords - 1);
    words  = {Lanes{WordOffsetW'(word)}};
    data   = random_data();
    case (index % 5)
      0: begin
        store(StreamOwn, NodeId, sector, '1, data);
        local_warp(1'b0, 32'h1, words, '0, '0);
      end
      1: begin
        local_warp(1'b1, 32'h1, words, {Lanes{4'hf}}, {Lanes{$urandom()}});
        load(StreamOwn, NodeId, sector, '1);
      end
      2: begin
        atomic(StreamOwn, NodeId, sector, AmoAdd, 1'b0, 8'(1 << (word % FlitWords)), data, 1'b0,
               tag);
        local_warp(1'b0, 32'h3, words, '0, '0);
      end
      3: begin
        local_warp(1'b1, 32'h1, words, {Lanes{4'h2}}, {Lanes{$urandom()}});
        atomic(StreamOwn, NodeId, sector, AmoXor, 1'b0, 8'(1 << (word % FlitWords)), data, 1'b0,
               tag);
        load(StreamOwn, NodeId, sector, '1);
      end
      default: begin
        store(StreamOwn, NodeId, sector, 32'h0000_0f00, data);
        local_warp(1'b1, 32'h1, words, {Lanes{4'h8}}, {Lanes{$urandom()}});
        local_warp(1'b0, 32'h1, words, '0, '0);
      end
    endcase
  end
  drain();
  end_test();
endtask

// Every atomic function, 32 and 64 bits, and compare-and-swap in both halves
function automatic bit [31:0] fp_operand();
  /*verilator no_inline_task*/
  case ($urandom_range(
      9
  ))
    0: return 32'h0000_0000;
    1: return 32'h8000_0000;
    2: return 32'h7f80_0000;
    3: return 32'hff80_0000;
    4: return 32'h7fc0_0001;
    5: return 32'h0000_0001 + $urandom_range(1000);
    6: return {$urandom_range(1), 8'h7f, 23'(32'($urandom()))};
    default: return $urandom();
  endcase
endfunction

task automatic test_atomics();
  amo_e functions[$];
  int   tag;
  begin_test("atomics");
  start_traffic();
  functions = '{AmoAdd, AmoMinS, AmoMaxS, AmoMinU, AmoMaxU, AmoAnd, AmoOr, AmoXor, AmoExch};
  for (int round = 0; round < 8; round++) begin
    foreach (functions[index]) begin
      for (int wide = 0; wide < 2; wide++) begin
        stream_e                stream;
        bit      [FlitBits-1:0] data;
        int                     sector;
        stream = (round % 2 == 0) ? StreamOrdered : StreamOwn;
        sector = region_sector(stream == StreamOrdered ? OrderedBase : LocalBase);
        data   = random_data();
        if (round % 3 == 0) begin
          data[31:0]   = 32'h8000_0000;
          data[127:64] = 64'h7fff_ffff_ffff_ffff;
        end
        atomic(stream, stream == StreamOrdered ? remote_source() : NodeId, sector, functions[index],
               1'(wide), wide ? 8'(32'h55 & $urandom()) : 8'($urandom()), data, 1'b0, tag);
      end
    end
  end
  // Compare-and-swap: equal and unequal compares, both halves, 32 and 64 bits
  for (int round = 0; round < 24; round++) begin
    stream_e                  stream;
    bit        [FlitBits-1:0] data;
    bit                       wide;
    bit                       half;
    int                       sector;
    req_flit_t                flit;
    stream = (round % 2 == 0) ? StreamOrdered : StreamOwn;
    sector = region_sector(stream == StreamOrdered ? OrderedBase : LocalBase);
    wide   = round[2];
    half   = round[3];
    data   = random_data();
    for (int word = 0; word < 4; word++) begin
      if ($urandom_range(1) == 0) begin
        data[32*word+:32] = memory[sector*FlitWords+4*half+word];
      end
    end
    take_tag(tag);
    flit = new_flit(ReqAtomic, stream == StreamOrdered ? remote_source() : NodeId, sector, tag);
    flit.amo = AmoCas;
    flit.wide = wide;
    flit.data = data;
    flit.byte_en = '0;
    for (int word = 0; word < 4; word++) begin
      if ($urandom_range(3) != 0 && (!wide || word % 2 == 0)) begin
        flit.byte_en[16*half+4*word+:(4)] = 4'hf;
        if (wide) begin
          flit.byte_en[16*half+4*word+4+:4] = 4'hf;
        end
      end
    end
    if (flit.byte_en == '0) begin
      flit.byte_en[16*half+:4] = 4'hf;
      if (wide) begin
        flit.byte_en[16*half+4+:4] = 4'hf;
      end
    end
    send_flit(stream, flit);
  end
  // Floating-point functions, or unsupported without them
  for (int round = 0; round < 120; round++) begin
    amo_e                   amo;
    stream_e                stream;
    bit      [FlitBits-1:0] data;
    int                     sector;
    amo = amo_e'(AmoFAdd + round % 5);
    stream = (round % 2 == 0) ? StreamOrdered : StreamOwn;
    sector = region_sector(stream == StreamOrdered ? OrderedBase : LocalBase);
    for (int word = 0; word < FlitWords; word++) begin
      data[32*word+:32] = fp_operand();
    end
    atomic(stream, stream == StreamOrdered ? remote_source() : NodeId, sector, amo, round % 17 == 0,
           8'($urandom()) | 8'h1, data, 1'b0, tag);
  end
  drain();
  end_test();
endtask

// One word hammered by one stream: forwarding, the floating-point interlock and their timing
task automatic test_forwarding();
  amo_e chain[$];
  int sector;
  int word;
  int tag;
  int first;
  int start;
  int elapsed;
  begin_test("forwarding");
  start_traffic();
  sector = region_sector(OrderedBase);
  word   = $urandom_range(FlitWords - 1);
  chain  = '{AmoAdd, AmoAdd, AmoXor, AmoMaxU, AmoExch, AmoAdd, AmoCas, AmoMinS, AmoOr, AmoAnd};
  if (Cfg.fpamo) begin
    chain = '{
        AmoFAdd,
        AmoAdd,
        AmoFAdd,
        AmoFAdd,
        AmoExch,
        AmoFMax,
        AmoHAdd2,
        AmoBAdd2,
        AmoXor,
        AmoFAdd,
        AmoCas,
        AmoFMin,
        AmoAdd,
        AmoFAdd
    };
  end
  for (int round = 0; round < 4; round++) begin
    if (round == 2) begin
      drain();
    end
    foreach (chain[index]) begin
      bit      [FlitBits-1:0] data;
      stream_e                stream;
      data = random_data();
      if (chain[index] == AmoExch) begin
        data[32*word+:32] = 32'h3f80_0000;
      end
      if (chain[index] == AmoCas) begin
        data[32*(word%4)+:32] = memory[sector*FlitWords+word];
      end
      stream = (round < 2) ? StreamOrdered : StreamOwn;
      atomic(stream, stream == StreamOrdered ? remote_source() : NodeId, sector, chain[index], 1'b0,
             8'(1 << word), data, 1'b0, tag);
    end
  end
  // 64-bit and 32-bit operations on the halves of one pair
  for (int index = 0; index < 24; index++) begin
    bit [FlitBits-1:0] data;
    data = random_data();
    if (index % 3 == 0) begin
      atomic(StreamOwn, NodeId, sector + 1, AmoAdd, 1'b1, 8'h04, data, 1'b0, tag);
    end else begin
      atomic(StreamOwn, NodeId, sector + 1, (index % 3 == 1) ? AmoAdd : AmoXor, 1'b0,
             8'(1 << (2 + index % 2)), data, 1'b0, tag);
    end
  end
  drain();
  // Measure back-to-back integer adds on one word
  first = next_tag;
  start = cycle;
  for (int index = 0; index < 32; index++) begin
    atomic(StreamOrdered, remote_source(), sector, AmoAdd, 1'b0, 8'(1 << word), random_data(), 1'b0,
           tag);
  end
  drain();
  elapsed = cycle - start;
  $display("  32 dependent integer adds on one word: %0d cycles", elapsed);
  if (elapsed > 32 + 30) begin
    fail("dependent integer adds stall");
  end
  if (Cfg.fpamo) begin
    start = cycle;
    for (int index = 0; index < 16; index++) begin
      bit [FlitBits-1:0] data;
      data = random_data();
      data[32*word+:32] = 32'h3f80_0000;
      atomic(StreamOrdered, remote_source(), sector, AmoFAdd, 1'b0, 8'(1 << word), data, 1'b0, tag);
    end
    drain();
    $display("  16 dependent FP32 adds on one word: %0d cycles", cycle - start);
  end
  end_test();
endtask

// Adds from the ordered and local queues on one word keep every value distinct
task automatic check_add_chain(int tags[$], int first_lane[$], bit wide, bit [63:0] initial_value,
                               int count);
  bit [63:0] seen[$];
  foreach (tags[index]) begin
    rsp_flit_t flit;
    bit [63:0] old;
    flit = captured[tags[index]];
    old = wide ? flit.data[32*first_lane[index]+:64] : {32'h0, flit.data[32*first_lane[index]+:32]};
    seen.push_back(old);
  end
  seen.sort();
  foreach (seen[index]) begin
    bit [63:0] want;
    want = initial_value + 64'(index);
    if (!wide) begin
      want[63:32] = '0;
    end
    if (seen[index] != want) begin
      fail($sformatf(
           "old values are not one serial order: %0d-th smallest is %h, expected %h",
           index,
           seen[index],
           want
           ));
      break;
    end
  end
  if (seen.size() != count) begin
    fail("missing atomic responses");
  end
endtask

task automatic test_same_word_queues();
  int        tags          [$];
  int        lanes         [$];
  int        sector;
  int        word;
  int        tag;
  bit [63:0] initial_value;
  begin_test("same_word_across_queues");
  start_traffic();
  net_gap_percent = 0;
  for (int wide = 0; wide < 2; wide++) begin
    int count;
    sector = ScratchBase + wide;
    word = wide ? 2 : 5;
    initial_value = wide ? 64'h0000_0011_ffff_fff0 : 64'h7fff_fff8_7fff_fff8;
    store(StreamOrdered, remote_source(), sector, '1, {FlitWords / 2{initial_value}});
    drain();
    tags.delete();
    lanes.delete();
    count = 0;
    for (int index = 0; index < 24; index++) begin
      bit [FlitBits-1:0] data;
      data = '0;
      data[32*word+:32] = 32'd1;
      atomic(StreamOrdered, remote_source(), sector, AmoAdd, 1'(wide), 8'(1 << word), data, 1'b1,
             tag);
      tags.push_back(tag);
      lanes.push_back(word);
      atomic(StreamOwn, NodeId, sector, AmoAdd, 1'(wide), 8'(1 << word), data, 1'b1, tag);
      tags.push_back(tag);
      lanes.push_back(word);
      count += 2;
      if (index % 4 == 0) begin
        local_warp(1'b0, '1, {Lanes{WordOffsetW'(sector * FlitWords + word)}}, '0, '0, 1'b1);
      end
    end
    drain();
    check_add_chain(tags, lanes, 1'(wide), wide ? initial_value : {32'h0, initial_value[31:0]},
                    count);
    foreach (local_captured[index]) begin
      bit [31:0] value;
      value = local_captured[index].data[0];
      if (!wide && (value < initial_value[31:0] || value > initial_value[31:0] + 32'(count))) begin
        fail($sformatf("a local read saw %h outside the add chain", value));
      end
    end
    local_captured.delete();
  end
  end_test();
endtask

// Arm an injection and make exactly one word the next bank write
task automatic inject_on_word(int word, bit double_bit, bit [31:0] value);
  bit [Lanes-1:0][WordOffsetW-1:0] words;
  drain();
  ecc_inject.armed = 1'b1;
  ecc_inject.double_bit = double_bit;
  words = '0;
  words[0] = WordOffsetW'(word);
  local_warp(1'b1, 32'h1, words, {Lanes{4'hf}}, {Lanes{value}});
  drain();
  if (ecc_inject.armed) begin
    fail("the injection was not taken");
    ecc_inject.armed = 1'b0;
  end
  if (Cfg.ecc) begin
    ecc[word] = double_bit ? EccDouble : EccSingle;
  end
endtask

task automatic test_ecc();
  int word;
  int sector;
  int tag;
  int corrected;
  begin_test("ecc_scrub_poison");
  start_traffic();
  err_log.delete();
  // Single-bit error: corrected, logged once, scrubbed
  sector = ScratchBase + 4;
  word   = sector * FlitWords + 3;
  inject_on_word(word, 1'b0, 32'hcafe_f00d);
  load(StreamOwn, NodeId, sector, '1);
  drain();
  corrected = count_errors(ErrCorrected, word * 4);
  load(StreamOrdered, remote_source(), sector, '1);
  local_check_words(word, 1);
  drain();
  if (Cfg.ecc && (corrected != 1 || count_errors(ErrCorrected, word * 4) != 1)) begin
    fail($sformatf(
         "corrected error reported %0d times, then %0d",
         corrected,
         count_errors(
             ErrCorrected, word * 4
         )
         ));
  end
  if (!Cfg.ecc && err_log.size() != 0) begin
    fail("an error was reported without ECC");
  end
  // Single-bit error under an atomic
  word = sector * FlitWords + 6;
  inject_on_word(word, 1'b0, 32'h0000_1000);
  atomic(StreamOrdered, remote_source(), sector, AmoAdd, 1'b0, 8'h40, random_data(), 1'b0, tag);
  drain();
  load(StreamOrdered, remote_source(), sector, '1);
  drain();
  if (Cfg.ecc && count_errors(ErrCorrected, word * 4) != 1) begin
    fail("corrected error under an atomic not reported exactly once");
  end
  // Double-bit error: poison on loads and through a stream of forwarded atomics
  word = sector * FlitWords + 1;
  inject_on_word(word, 1'b1, 32'h1234_5678);
  load(StreamOrdered, remote_source(), sector, '1);
  drain();
  for (int index = 0; index < 8; index++) begin
    bit [FlitBits-1:0] data;
    data = random_data();
    atomic(StreamOwn, NodeId, sector, AmoAdd, 1'b0, 8'h02, data, 1'b0, tag);
    atomic(StreamOwn, NodeId, sector, AmoAdd, 1'b1, 8'h01, data, 1'b0, tag);
    // Poisoned operations write nothing, so their order across queues does not matter
    if (Cfg.ecc && index % 2 == 0) begin
      atomic(StreamOrdered, remote_source(), sector, AmoExch, 1'b0, 8'h02, data, 1'b0, tag);
    end
  end
  store(StreamOwn, NodeId, sector, 32'h0000_0010, random_data());
  drain();
  local_check_words(word, 1);
  drain();
  if (Cfg.ecc && count_errors(ErrUncorrected, word * 4) == 0) begin
    fail("uncorrectable error not reported");
  end
  // A full-word store repairs the word
  store(StreamOrdered, remote_source(), sector, 32'h0000_00f0, random_data());
  drain();
  load(StreamOwn, NodeId, sector, '1);
  local_check_words(word, 1);
  drain();
  end_test();
endtask

// A load that corrects a word is followed at once by a store; the scrub must not undo the store
task automatic test_scrub_vs_store();
  int sector;
  int word;
  begin_test("scrub_vs_store");
  start_traffic();
  err_log.delete();
  for (int round = 0; round < 6; round++) begin
    sector = ScratchBase + 8 + round;
    word   = sector * FlitWords + round % FlitWords;
    inject_on_word(word, 1'b0, 32'h5555_0000 + 32'(round));
    net_gap_percent = 0;
    if (round % 2 == 0) begin
      load(StreamOrdered, remote_source(), sector, '1);
      store(StreamOrdered, remote_source(), sector, 32'(4'hf) << (4 * (word % FlitWords)),
            random_data());
    end else begin
      bit [Lanes-1:0][WordOffsetW-1:0] words;
      words = {Lanes{WordOffsetW'(word)}};
      load(StreamOwn, NodeId, sector, '1);
      local_warp(1'b1, 32'h1, words, {Lanes{4'hf}}, {Lanes{32'hbeef_0000 + 32'(round)}});
    end
    drain();
    load(StreamOrdered, remote_source(), sector, '1);
    local_check_words(word, 1);
    drain();
    if (Cfg.ecc && count_errors(ErrCorrected, word * 4) != 1) begin
      fail($sformatf(
           "word %0d: %0d corrected reports, expected 1", word, count_errors(ErrCorrected, word * 4)
           ));
    end
  end
  end_test();
endtask

// A remote 64-bit store whose high bank is busy, against an own-rank 64-bit add on the pair
task automatic test_pair_atomicity();
  int        sector;
  int        word;
  int        tag;
  int        busy_word;
  bit [63:0] initial_value;
  bit [63:0] stored;
  bit [63:0] addend;
  begin_test("pair_atomicity");
  // Start from reset so that no remote credit is left from earlier tests
  reset_target();
  wait_sweep();
  start_traffic();
  remote_share = 5'd0;
  for (int round = 0; round < 6; round++) begin
    rsp_flit_t add_rsp;
    bit [63:0] old;
    bit [63:0] final_value;
    bit [Lanes-1:0][WordOffsetW-1:0] words;
    sector = ScratchBase + 16 + round;
    word = sector * FlitWords + 2 * (round % 4);
    busy_word = word + 1 + Banks * 3;
    initial_value = {32'h1111_0000 + 32'(round), 32'h2222_0000};
    stored = {32'h3333_0000, 32'h4444_0000 + 32'(round)};
    addend = 64'h0000_0001_0000_0001;
    store(StreamOrdered, remote_source(), sector, '1, {FlitWords / 2{initial_value}});
    drain();
    // Keep the pair's high bank busy with local reads, which win while the share is zero, and
    // send the store into that window, then the add behind more reads
    words = {Lanes{WordOffsetW'(busy_word)}};
    for (int index = 0; index < 16 + round; index++) begin
      local_warp(1'b0, '1, words, '0, '0, 1'b1);
    end
    repeat (4) @(negedge clk);
    begin
      req_flit_t flit;
      take_tag(tag);
      flit = new_flit(ReqStore, remote_source(), sector, tag);
      flit.byte_en = 32'hff << (4 * (word % FlitWords));
      flit.data = {FlitWords / 2{stored}};
      post(StreamOrdered, flit, expected_header(flit, StOk), 1'b0);
    end
    repeat (4) @(negedge clk);
    begin
      bit [FlitBits-1:0] data;
      data = {FlitWords / 2{addend}};
      atomic(StreamOwn, NodeId, sector, AmoAdd, 1'b1, 8'(1 << (word % FlitWords)), data, 1'b1, tag);
    end
    for (int index = 0; index < 4; index++) begin
      local_warp(1'b0, '1, words, '0, '0, 1'b1);
    end
    drain();
    local_captured.delete();
    add_rsp = captured[tag];
    old = add_rsp.data[32*(word%FlitWords)+:64];
    peek_word(word, final_value[31:0]);
    peek_word(word + 1, final_value[63:32]);
    $display("  round %0d: the add saw %h, the pair holds %h", round, old, final_value);
    if (old == initial_value) begin
      if (final_value != stored) begin
        fail($sformatf("add responses_before store, final %h expected %h", final_value, stored));
      end
    end else if (old == stored) begin
      if (final_value != stored + addend) begin
        fail($sformatf(
             "store responses_before add, final %h expected %h", final_value, stored + addend));
      end
    end else begin
      fail($sformatf(
           "the add saw a torn value %h (initial %h, stored %h)", old, initial_value, stored));
    end
    memory[word]   = final_value[31:0];
    memory[word+1] = final_value[63:32];
  end
  remote_share = 5'd4;
  end_test();
endtask

task automatic peek_word(int word, output bit [31:0] value);
  peek_row = word / Banks;
  #0.01;
  value = peek_data[word%Banks];
endtask

// A copy's acknowledgment leaves only after every one of its flits has written every word
task automatic test_bulk_ack();
  int source;
  begin_test("bulk_ack_order");
  reset_target();
  wait_sweep();
  start_traffic();
  remote_share = 5'd0;
  source = remote_source();
  for (int round = 0; round < 4; round++) begin
    int first_sector;
    int flits;
    first_sector = BulkBase + 16 * round;
    flits = 6;
    peek_words.delete();
    // Local reads keep the copy's banks busy so its flits are granted piecemeal
    for (int index = 0; index < 10; index++) begin
      bit [Lanes-1:0][WordOffsetW-1:0] words;
      for (int lane = 0; lane < Lanes; lane++) begin
        words[lane] = WordOffsetW'(ScratchBase * FlitWords + Banks * (lane % 4) + (lane % Banks));
      end
      local_warp(1'b0, '1, words, '0, '0, 1'b1);
    end
    for (int flit = 0; flit < flits; flit++) begin
      bit [31:0] byte_en;
      byte_en = '1;
      if (flit % 2 == 1) begin
        byte_en[4*(flit%FlitWords)+:4] = 4'h3;
      end
      bulk(source, round, first_sector + flit * Groups, byte_en, random_data(), flit == flits - 1);
      for (int word = 0; word < FlitWords; word++) begin
        peek_words.push_back((first_sector + flit * Groups) * FlitWords + word);
      end
    end
    drain();
    local_captured.delete();
  end
  if (peek_checks < 4) begin
    fail("acknowledgments were not checked against the banks");
  end
  peek_words.delete();
  // A copy with flits that fail keeps its first error, then the same copy id starts clean
  bulk(source, 5, BulkBase + 100, '1, random_data(), 1'b0);
  bulk(source, 5, BulkBase + 101, '1, random_data(), 1'b0, 1'b1);
  if (Sectors < (1 << SectorW)) begin
    bulk(source, 5, Sectors + 3, '1, random_data(), 1'b0);
  end
  bulk(source, 5, BulkBase + 102, '1, random_data(), 1'b1);
  drain();
  bulk(source, 5, BulkBase + 103, '1, random_data(), 1'b1);
  drain();
  if (acks_received[ack_key(source, 5)] != 2) begin
    fail("copy 5 did not get exactly one acknowledgment per copy");
  end
  remote_share = 5'd4;
  end_test();
endtask

// Refused flits: exited target, foreign cluster, out of range, unsupported operations
task automatic test_refusals();
  int tag;
  int sector;
  begin_test("refusals");
  start_traffic();
  err_log.delete();
  sector = region_sector(OrderedBase);
  node_cfg.live = 1'b0;
  store(StreamOrdered, remote_source(), sector, '1, random_data());
  load(StreamOrdered, remote_source(), sector, '1);
  atomic(StreamOwn, NodeId, sector, AmoAdd, 1'b0, 8'h1, random_data(), 1'b0, tag);
  drain();
  node_cfg.live = 1'b1;
  begin
    req_flit_t flit;
    take_tag(tag);
    flit = new_flit(ReqStore, remote_source(), sector, tag);
    flit.cluster = ClusterId + 1;
    flit.byte_en = '1;
    flit.data = random_data();
    send_flit(StreamOrdered, flit);
    for (int op = int'(ReqTxbarExpect); op <= int'(ReqTxbarWait); op++) begin
      take_tag(tag);
      flit = new_flit(req_op_e'(op), remote_source(), sector, tag);
      flit.byte_en = 32'hff;
      send_flit(StreamOrdered, flit);
    end
    take_tag(tag);
    flit = new_flit(ReqStore, remote_source(), sector, tag);
    flit.byte_en = 32'h0f0f_0f0f;
    flit.data = random_data();
    flit.txbar_en = 1'b1;
    send_flit(StreamOrdered, flit);
    take_tag(tag);
    flit = new_flit(ReqAtomic, remote_source(), sector, tag);
    flit.amo = AmoFAdd;
    flit.wide = 1'b1;
    flit.byte_en = 32'hff;
    send_flit(StreamOrdered, flit);
    if (Sectors < (1 << SectorW)) begin
      take_tag(tag);
      flit = new_flit(ReqLoad, remote_source(), Sectors + 5, tag);
      flit.byte_en = '1;
      send_flit(StreamOrdered, flit);
    end
  end
  if (Words < (1 << WordOffsetW)) begin
    bit [Lanes-1:0][WordOffsetW-1:0] words;
    words = random_words(LocalBase, 8);
    words[3] = WordOffsetW'(Words + 17);
    local_warp(1'b1, '1, words, {Lanes{4'hf}}, {Lanes{$urandom()}});
    local_warp(1'b0, '1, words, '0, '0);
  end
  load(StreamOrdered, remote_source(), sector, '1);
  drain();

  // Count every refusal once, including those folded into the extra field of a report
  begin
    int range_expected;
    int exited_reports;
    int range_reports;
    int counted;
    range_expected = (Sectors < (1 << SectorW) ? 1 : 0) + (Words < (1 << WordOffsetW) ? 2 : 0);
    exited_reports = count_errors(ErrExited);
    range_reports = count_errors(ErrRange);
    counted = 0;
    foreach (err_log[index]) begin
      counted += 1 + int'(err_log[index].extra);
    end
    $display("  %0d exited and %0d range reports, %0d refusals counted", exited_reports,
             range_reports, counted);
    if (exited_reports + range_reports != err_log.size()) begin
      fail("a report of another kind during the refusals");
    end
    if (exited_reports == 0 || exited_reports > 4 || range_reports > range_expected) begin
      fail($sformatf("%0d exited-rank and %0d range reports, expected at most 4 and %0d",
                     exited_reports, range_reports, range_expected));
    end
    if (counted != 4 + range_expected) begin
      fail($sformatf("%0d refusals counted, expected %0d", counted, 4 + range_expected));
    end
  end
  end_test();
endtask

// Remote share of all bank cycles under saturating local traffic, over 1,000-cycle windows
task automatic test_remote_share();
  int shares[$];
  begin_test("remote_share");
  start_traffic();
  shares = '{2, 4, 8};
  rsp_ready_percent = 100;
  lmem_ready_percent = 100;
  foreach (shares[index]) begin
    int copy;
    int window_start;
    int credited_start;
    int local_start;
    int windows;
    drain();
    remote_share = 5'(shares[index]);
    copy = 0;
    windows = 0;
    window_start = -1;
    credited_start = 0;
    local_start = 0;
    for (int step = 0; step < 4200; step++) begin
      while (ordered_q.size() < 4) begin
        store(StreamOrdered, remote_source(), OrderedBase + Groups * $urandom_range(200), '1,
              random_data());
      end
      while (bulk_q.size() < 4) begin
        int source;
        source = 1 + copy % (MaxSms - 1);
        if (source == NodeId) begin
          source = 0;
        end
        if (ack_expect.exists(ack_key(source, (copy / MaxSms) % Copies))) begin
          break;
        end
        bulk(source, (copy / MaxSms) % Copies, BulkBase + 1 + Groups * $urandom_range(200), '1,
             random_data(), 1'b1);
        copy++;
      end
      while (local_q.size() < 3) begin
        bit [Lanes-1:0][WordOffsetW-1:0] words;
        bit [Lanes-1:0]                  active;
        int                              row;
        row = $urandom_range(100);
        for (int lane = 0; lane < Lanes; lane++) begin
          words[lane] = WordOffsetW'(ScratchBase * FlitWords + Banks * (row + lane / Banks)
                                     + lane % Banks);
          active[lane] = lane < Banks;
        end
        local_warp(1'b0, active, words, '0, '0, 1'b1);
      end
      local_captured.delete();
      if (step == 200 || (window_start >= 0 && cycle - window_start >= 1000)) begin
        if (window_start >= 0) begin
          int remote_cycles;
          int local_cycles;
          int target;
          remote_cycles = FlitWords * (flits_credited[0] + flits_credited[1] - credited_start);
          local_cycles = Banks * (local_responses - local_start);
          // The link brings at most one flit, eight words, per cycle
          target = shares[index] * Banks * 1000 / 16;
          if (target > FlitWords * 1000) begin
            target = FlitWords * 1000;
          end
          $display(
              "  share %0d/16 window %0d: remote %0d bank cycles (%0.1f%%), configured %0.1f%%, required %0d, local %0d",
              shares[index], windows, remote_cycles, 100.0 * remote_cycles / (Banks * 1000.0),
              100.0 * shares[index] / 16.0, target, local_cycles);
          if (remote_cycles < target) begin
            fail($sformatf(
                 "remote got %0d bank cycles in a window, configured %0d", remote_cycles, target));
          end
          windows++;
        end
        window_start = cycle;
        credited_start = flits_credited[0] + flits_credited[1];
        local_start = local_responses;
      end
      @(negedge clk);
    end
    drain();
    local_captured.delete();
  end
  remote_share = 5'd4;
  end_test();
endtask

// Random traffic on every stream with backpressure on both response ports
task automatic random_traffic(int requests);
  int copies[MaxSms];
  for (int index = 0; index < requests; index++) begin
    int kind;
    kind = $urandom_range(99);
    if (kind < 30) begin
      stream_e stream;
      int      sector;
      int      tag;
      stream = ($urandom_range(1) == 0) ? StreamOrdered : StreamOwn;
      sector = region_sector(stream == StreamOrdered ? OrderedBase : LocalBase);
      case ($urandom_range(
          3
      ))
        0: load(stream, stream == StreamOrdered ? remote_source() : NodeId, sector, $urandom());
        1: begin
          bit [31:0] byte_en;
          for (int word = 0; word < FlitWords; word++) begin
            byte_en[4*word+:4] = $urandom_range(2) == 0 ? 4'h0 : random_byte_en(60);
          end
          store(stream, stream == StreamOrdered ? remote_source() : NodeId, sector, byte_en,
                random_data());
        end
        default: begin
          amo_e amo;
          bit   wide;
          amo  = amo_e'($urandom_range(Cfg.fpamo ? 14 : 8));
          wide = !amo_is_fp(amo) && $urandom_range(1);
          if (amo == AmoCas) begin
            amo = AmoAdd;
          end
          atomic(stream, stream == StreamOrdered ? remote_source() : NodeId, sector, amo, wide,
                 wide ? 8'(32'h55 & $urandom()) : 8'($urandom()), random_data(), 1'b0, tag);
        end
      endcase
    end else if (kind < 50) begin
      int source;
      int flits;
      source = remote_source();
      flits  = 1 + $urandom_range(3);
      free_copy(source, copies[source]);
      for (int flit = 0; flit < flits; flit++) begin
        bit [31:0] byte_en;
        byte_en = '1;
        if ($urandom_range(4) == 0) begin
          byte_en[4*$urandom_range(7)+:4] = random_byte_en(0);
        end
        bulk(source, copies[source], region_sector(BulkBase), byte_en, random_data(),
             flit == flits - 1);
      end
    end else begin
      bit [Lanes-1:0][WordOffsetW-1:0] words;
      bit [Lanes-1:0][            3:0] byte_en;
      bit [Lanes-1:0][           31:0] data;
      bit                              write;
      write = $urandom_range(1);
      words = random_words(LocalBase, ($urandom_range(3) == 0) ? 2 : RegionSectors);
      for (int lane = 0; lane < Lanes; lane++) begin
        byte_en[lane] = random_byte_en(70);
        data[lane] = $urandom();
      end
      local_warp(write, $urandom(), words, byte_en, data);
    end
    if (ordered_q.size() > 6 || local_q.size() > 6 || bulk_q.size() > 6) begin
      @(negedge clk);
    end
  end
endtask

task automatic test_random();
  begin_test("random_backpressure");
  start_traffic();
  rsp_ready_percent = 60;
  lmem_ready_percent = 50;
  net_gap_percent = 20;
  local_gap_percent = 30;
  random_traffic(1500);
  drain(50000);
  rsp_ready_percent = 100;
  lmem_ready_percent = 100;
  net_gap_percent = 0;
  local_gap_percent = 0;
  local_check_words(OrderedBase * FlitWords, 3 * RegionSectors * FlitWords);
  drain();
  end_test();
endtask

// Reset in the middle of traffic, then the first accesses after the sweep see zero
task automatic test_reset_mid_traffic();
  begin_test("reset_mid_traffic");
  start_traffic();
  rsp_ready_percent = 70;
  fork
    random_traffic(400);
  join_none
  repeat (150) @(negedge clk);
  #0.3;
  rst_n = 1'b0;
  disable fork;
  reset_target(3);
  if (idle || init_done) begin
    fail("target idle or initialized right after reset");
  end
  start_traffic();
  repeat (20) @(negedge clk);
  if (outstanding != 0) begin
    fail("responses expected after reset");
  end
  load(StreamOrdered, remote_source(), region_sector(OrderedBase), '1);
  load(StreamOwn, NodeId, region_sector(LocalBase), '1);
  local_check_words(LocalBase * FlitWords, 64);
  wait_sweep();
  if (!lmem_req_ready && !own_ready) begin
    fail("no port ready in the first cycle after the sweep");
  end
  rsp_ready_percent = 100;
  drain();
  local_check_words(OrderedBase * FlitWords, 3 * RegionSectors * FlitWords);
  drain();
  end_test();
endtask

// ---------------------------------------------------------------------------------------------
// Named cases of the atomic-pipeline model

localparam int PipeBase = ScratchBase + 64;
localparam bit [31:0] FpOneHalf = 32'h3fc0_0000;
localparam bit [31:0] FpQuarter = 32'h3e80_0000;

function automatic bit [FlitBits-1:0] word_data(int word, bit [31:0] value);
  /*verilator no_inline_task*/
  bit [FlitBits-1:0] data;
  data = random_data();
  data[32*(word%FlitWords)+:32] = value;
  return data;
endfunction

// Set one word through the ordered queue and wait until it is written
task automatic set_word(int word, bit [31:0] value);
  store(StreamOrdered, remote_source(), word / FlitWords, 32'hf << (4 * (word % FlitWords)),
        word_data(word, value));
  drain();
endtask

// An integer operation right behind a floating-point one on the same word takes the rounded result
task automatic test_pipe_fp_then_int();
  amo_e fp_functions [$];
  amo_e int_functions[$];
  int   tag;
  begin_test("pipe_fp_then_int");
  start_traffic();
  net_gap_percent = 0;
  fp_functions = '{AmoFAdd, AmoHAdd2, AmoBAdd2, AmoFMin, AmoFMax, AmoFAdd};
  int_functions = '{AmoAdd, AmoExch, AmoCas, AmoAdd, AmoXor, AmoAdd};
  foreach (fp_functions[round]) begin
    stream_e                stream;
    int                     word;
    int                     fp_entry;
    int                     int_entry;
    bit      [FlitBits-1:0] data;
    stream = (round % 2 == 0) ? StreamOrdered : StreamOwn;
    word   = (PipeBase + round) * FlitWords + round % FlitWords;
    set_word(word, FpOneHalf);
    clear_probes();
    atomic(stream, stream == StreamOrdered ? remote_source() : NodeId, word / FlitWords,
           fp_functions[round], 1'b0, 8'(1 << (word % FlitWords)), word_data(word, FpQuarter), 1'b0,
           tag);
    // The compare value comes from the model, which holds the floating-point result by now
    data = word_data(word, int_functions[round] == AmoExch ? 32'h1234_5678 : 32'd1);
    if (int_functions[round] == AmoCas) begin
      data[32*(word%4)+:32] = memory[word];
    end
    atomic(stream, stream == StreamOrdered ? remote_source() : NodeId, word / FlitWords,
           int_functions[round], 1'b0, 8'(1 << (word % FlitWords)), data, 1'b0, tag);
    drain();
    local_check_words(word, 1);
    drain();
    fp_entry  = entry_cycle(word, 0);
    int_entry = entry_cycle(word, 1);
    $display("  %s then %s: entries %0d cycles apart, %0d cycles held, word ends %h",
             fp_functions[round].name(), int_functions[round].name(), int_entry - fp_entry,
             fp_hold_cycles, memory[word]);
    if (Cfg.fpamo) begin
      if (fp_entry < 0 || int_entry < 0) begin
        fail("an operation never entered the atomic pipeline");
      end else if (int_entry - fp_entry > 3) begin
        fail($sformatf("the integer operation waited %0d cycles", int_entry - fp_entry - 1));
      end
      if (round < 2 && fp_hold_cycles == 0) begin
        fail("the integer operation was never offered while the FP result was not final");
      end
    end
  end
  end_test();
endtask

// Integer add on the low word, FP add on the high word, 64-bit add on the pair, back to back
task automatic test_pipe_held_operand();
  int tag;
  begin_test("pipe_held_operand");
  start_traffic();
  net_gap_percent = 0;
  for (int round = 0; round < 4; round++) begin
    stream_e                stream;
    int                     word;
    int                     source;
    bit      [FlitBits-1:0] data;
    stream = (round % 2 == 0) ? StreamOrdered : StreamOwn;
    source = (stream == StreamOrdered) ? remote_source() : NodeId;
    word   = (PipeBase + 8 + round) * FlitWords + 2 * (round % 4);
    set_word(word, 32'hffff_fff0 + 32'(round));
    set_word(word + 1, FpOneHalf);
    clear_probes();
    atomic(stream, source, word / FlitWords, AmoAdd, 1'b0, 8'(1 << (word % FlitWords)), word_data(
           word, 32'd7), 1'b0, tag);
    atomic(stream, source, word / FlitWords, AmoFAdd, 1'b0, 8'(1 << (word % FlitWords + 1)),
           word_data(word + 1, FpQuarter), 1'b0, tag);
    data = random_data();
    data[32*(word%FlitWords)+:64] = 64'h0000_0001_0000_0010;
    atomic(stream, source, word / FlitWords, AmoAdd, 1'b1, 8'(1 << (word % FlitWords)), data, 1'b0,
           tag);
    drain();
    local_check_words(word, 2);
    drain();
    $display("  round %0d: entries at %0d, %0d, %0d, %0d cycles held, pair ends %h_%h", round,
             entry_cycle(word, 0), entry_cycle(word + 1, 0), entry_cycle(word, 1), fp_hold_cycles,
             memory[word+1], memory[word]);
    if (Cfg.fpamo && fp_hold_cycles == 0) begin
      fail("the 64-bit add was never held behind the FP add");
    end
  end
  end_test();
endtask

// Two integer adds right behind each other on a word with a double-bit error
task automatic test_pipe_poison_forward();
  int tag;
  begin_test("pipe_poison_forward");
  start_traffic();
  net_gap_percent = 0;
  err_log.delete();
  for (int round = 0; round < 4; round++) begin
    stream_e stream;
    int      word;
    int      gap;
    stream = (round % 2 == 0) ? StreamOrdered : StreamOwn;
    word   = (PipeBase + 16 + round) * FlitWords + round * 3 % FlitWords;
    inject_on_word(word, 1'b1, 32'h0000_0100 + 32'(round));
    clear_probes();
    for (int index = 0; index < 2; index++) begin
      atomic(stream, stream == StreamOrdered ? remote_source() : NodeId, word / FlitWords, AmoAdd,
             1'b0, 8'(1 << (word % FlitWords)), word_data(word, 32'd1), 1'b0, tag);
    end
    drain();
    gap = entry_cycle(word, 1) - entry_cycle(word, 0);
    $display("  round %0d: adds entered %0d cycle(s) apart", round, gap);
    if (gap != 1) begin
      fail("the second add did not enter right behind the first");
    end
    // The word stays uncorrectable for a later load
    load(StreamOrdered, remote_source(), word / FlitWords, 32'hf << (4 * (word % FlitWords)));
    local_check_words(word, 1);
    drain();
  end
  if (Cfg.ecc && count_errors(ErrUncorrected) == 0) begin
    fail("no uncorrectable error reported");
  end
  end_test();
endtask

// 64-bit add on a pair whose low word is poisoned, then a 32-bit add on the good high word
task automatic test_pipe_poison_per_word();
  int tag;
  begin_test("pipe_poison_per_word");
  start_traffic();
  net_gap_percent = 0;
  for (int round = 0; round < 4; round++) begin
    stream_e                stream;
    int                     word;
    int                     source;
    int                     gap;
    bit      [FlitBits-1:0] data;
    stream = (round % 2 == 0) ? StreamOrdered : StreamOwn;
    source = (stream == StreamOrdered) ? remote_source() : NodeId;
    word   = (PipeBase + 24 + round) * FlitWords + 2 * round;
    set_word(word + 1, 32'h0000_5000 + 32'(round));
    inject_on_word(word, 1'b1, 32'h0000_0a00);
    clear_probes();
    data = random_data();
    data[32*(word%FlitWords)+:64] = 64'h0000_0001_0000_0001;
    atomic(stream, source, word / FlitWords, AmoAdd, 1'b1, 8'(1 << (word % FlitWords)), data, 1'b0,
           tag);
    atomic(stream, source, word / FlitWords, AmoAdd, 1'b0, 8'(1 << (word % FlitWords + 1)),
           word_data(word + 1, 32'd1), 1'b0, tag);
    drain();
    local_check_words(word, 2);
    drain();
    gap = entry_cycle(word + 1, 1) - entry_cycle(word + 1, 0);
    $display("  round %0d: the 32-bit add entered %0d cycle(s) after the 64-bit add", round, gap);
    if (gap != 1) begin
      fail("the 32-bit add did not enter right behind the 64-bit add");
    end
  end
  end_test();
endtask

// A local load the cycle after an add on its word waits for the write-back
task automatic test_pipe_same_address_hold();
  int tag;
  int held_rounds;
  begin_test("pipe_same_address_hold");
  start_traffic();
  net_gap_percent = 0;
  held_rounds = 0;
  // Own-rank add then local load: program order through the local queue
  for (int round = 0; round < 4; round++) begin
    int word;
    word = (PipeBase + 32 + round) * FlitWords + round;
    set_word(word, 32'h0000_0040 * 32'(round + 1));
    clear_probes();
    atomic(StreamOwn, NodeId, word / FlitWords, AmoAdd, 1'b0, 8'(1 << (word % FlitWords)),
           word_data(word, 32'd3), 1'b0, tag);
    local_warp(1'b0, 32'h1, {Lanes{WordOffsetW'(word)}}, '0, '0);
    drain();
    $display("  own-rank round %0d: load held %0d cycles", round, plain_hold_cycles);
    if (plain_hold_cycles == 0) begin
      fail("the local load was never held");
    end
  end
  // Remote add and local load at growing distances: the load returns the value of its own turn
  for (int offset = 0; offset < 10; offset++) begin
    int        word;
    bit [31:0] initial_word;
    bit [31:0] seen;
    int        add_entry;
    word = (PipeBase + 36 + offset) * FlitWords + offset % FlitWords;
    set_word(word, 32'h0000_1000 + 32'(offset));
    initial_word = memory[word];
    clear_probes();
    atomic(StreamOrdered, remote_source(), word / FlitWords, AmoAdd, 1'b0,
           8'(1 << (word % FlitWords)), word_data(word, 32'd5), 1'b0, tag);
    repeat (offset) @(negedge clk);
    local_captured.delete();
    local_warp(1'b0, 32'h1, {Lanes{WordOffsetW'(word)}}, '0, '0, 1'b1);
    drain();
    seen = local_captured[0].data[0];
    add_entry = entry_cycle(word, 0);
    $display("  remote offset %0d: add entered @%0d, load granted @%0d, held %0d, read %h", offset,
             add_entry, lane0_grant_cycle, plain_hold_cycles, seen);
    if (plain_hold_cycles != 0) begin
      held_rounds++;
    end
    if (lane0_grant_cycle > add_entry && seen != initial_word + 32'd5) begin
      fail($sformatf("load after the add read %h, expected %h", seen, initial_word + 32'd5));
    end
    if (lane0_grant_cycle < add_entry && seen != initial_word) begin
      fail($sformatf("load before the add read %h, expected %h", seen, initial_word));
    end
    local_captured.delete();
  end
  if (held_rounds == 0) begin
    fail("no remote round held the load");
  end
  end_test();
endtask

// Remote 64-bit load against a local 64-bit store on one pair, the load losing its low bank
task automatic test_pipe_pair_grant();
  int withheld;
  begin_test("pipe_pair_grant");
  reset_target();
  wait_sweep();
  start_traffic();
  net_gap_percent = 0;
  withheld = 0;
  for (int round = 0; round < 12; round++) begin
    int               sector;
    int               word;
    int               tag;
    int               load_tag;
    bit        [63:0] old_value;
    bit        [63:0] new_value;
    bit        [63:0] seen;
    req_flit_t        flit;
    sector = PipeBase + 48 + round;
    word = sector * FlitWords + 2 * (round % 4);
    old_value = {32'h0101_0000 + 32'(round), 32'h0202_0000 + 32'(round)};
    new_value = {32'h0303_0000 + 32'(round), 32'h0404_0000 + 32'(round)};
    remote_share = (round < 6) ? 5'd0 : 5'(4 * (1 + round % 2));
    store(StreamOrdered, remote_source(), sector, 32'hff << (4 * (word % FlitWords)),
          {FlitWords / 2{old_value}});
    drain();
    clear_probes();
    // Local reads of other rows keep the low bank contended, ahead of the store in the local queue
    begin
      bit [Lanes-1:0][WordOffsetW-1:0] words;
      for (int lane = 0; lane < Lanes; lane++) begin
        words[lane] = WordOffsetW'(word + Banks * (lane + 1));
      end
      for (int index = 0; index < 1 + round % 2; index++) begin
        local_warp(1'b0, '1, words, '0, '0, 1'b1);
      end
    end
    repeat (2 + round % 3) @(negedge clk);
    take_tag(tag);
    flit = new_flit(ReqLoad, remote_source(), sector, tag);
    flit.byte_en = 32'hff << (4 * (word % FlitWords));
    post(StreamOrdered, flit, expected_header(flit, StOk), 1'b1);
    load_tag = tag;
    repeat (round % 4) @(negedge clk);
    take_tag(tag);
    flit = new_flit(ReqStore, NodeId, sector, tag);
    flit.byte_en = 32'hff << (4 * (word % FlitWords));
    flit.data = {FlitWords / 2{new_value}};
    post(StreamOwn, flit, expected_header(flit, StOk), 1'b0);
    drain();
    local_captured.delete();
    seen = captured[load_tag].data[32*(word%FlitWords)+:64];
    memory[word] = new_value[31:0];
    memory[word+1] = new_value[63:32];
    $display("  round %0d: load read %h, pair withheld %0d cycles", round, seen,
             pair_withheld_cycles);
    withheld += pair_withheld_cycles;
    if (seen != old_value && seen != new_value) begin
      fail($sformatf("torn 64-bit load %h (old %h, new %h)", seen, old_value, new_value));
    end
    local_check_words(word, 2);
    drain();
  end
  if (withheld == 0) begin
    fail("the load never lost its low bank while its high bank was free");
  end
  remote_share = 5'd4;
  end_test();
endtask

// A local load corrects a word, and an add reaches it before the load's scrub
task automatic test_pipe_scrub_after_load();
  int tag;
  int ahead_rounds;
  begin_test("pipe_scrub_after_load");
  start_traffic();
  net_gap_percent = 0;
  err_log.delete();
  ahead_rounds = 0;
  for (int round = 0; round < 8; round++) begin
    int             word;
    int             add_entry;
    int             scrub_entry;
    int             reports;
    bit      [31:0] value;
    stream_e        stream;
    stream = (round < 4) ? StreamOwn : StreamOrdered;
    word   = (PipeBase + 64 + round) * FlitWords + (round * 5) % FlitWords;
    value  = 32'h00c0_0000 + 32'(round);
    inject_on_word(word, 1'b0, value);
    clear_probes();
    local_captured.delete();
    local_warp(1'b0, 32'h1, {Lanes{WordOffsetW'(word)}}, '0, '0, stream == StreamOrdered);
    if (stream == StreamOrdered) begin
      repeat (round - 4) @(negedge clk);
    end
    atomic(stream, stream == StreamOwn ? NodeId : remote_source(), word / FlitWords, AmoAdd, 1'b0,
           8'(1 << (word % FlitWords)), word_data(word, 32'd9), 1'b0, tag);
    drain();
    if (stream == StreamOrdered) begin
      // The load and the remote add meet in free order
      if (local_captured[0].data[0] != value && local_captured[0].data[0] != value + 32'd9) begin
        fail($sformatf("local load read %h", local_captured[0].data[0]));
      end
      local_captured.delete();
    end
    add_entry   = entry_cycle(word, 0, int'(imd_target_pkg::AopAmo));
    scrub_entry = entry_cycle(word, 0, int'(imd_target_pkg::AopScrub));
    if (add_entry >= 0 && (scrub_entry < 0 || scrub_entry > add_entry)) begin
      ahead_rounds++;
    end
    // A second read sees the add's result and reports nothing new
    reports = count_errors(ErrCorrected, word * 4);
    load(StreamOrdered, remote_source(), word / FlitWords, '1);
    local_check_words(word, 1);
    drain();
    $display("  round %0d: add entered @%0d, scrub @%0d, %0d correction report(s)", round,
             add_entry, scrub_entry, reports);
    if (Cfg.ecc && reports == 0) begin
      fail("the correction was not reported");
    end
    if (count_errors(ErrCorrected, word * 4) != reports) begin
      fail("a read after the add still found an error");
    end
  end
  if (Cfg.ecc && ahead_rounds == 0) begin
    fail("no add reached the word before its scrub");
  end
  end_test();
endtask

// A copy's first flit replays on bank conflicts while its last flit waits; the acknowledgment
// leaves only after both have written
task automatic test_msg_bulk_ack_order();
  int source;
  int partial;
  begin_test("msg_bulk_ack_order");
  reset_target();
  wait_sweep();
  start_traffic();
  remote_share = 5'd0;
  source = remote_source();
  partial = 0;
  for (int round = 0; round < 4; round++) begin
    int first_sector;
    int last_sector;
    first_sector = BulkBase + 32 + 2 * Groups * round;
    last_sector  = first_sector + 1;
    peek_words.delete();
    clear_probes();
    // Local reads of other rows hold the low half of the first flit's banks
    for (int index = 0; index < 6; index++) begin
      bit [Lanes-1:0][WordOffsetW-1:0] words;
      for (int lane = 0; lane < Lanes; lane++) begin
        words[lane] = WordOffsetW'((first_sector + Groups * (1 + lane % 8)) * FlitWords + lane % 4);
      end
      local_warp(1'b0, '1, words, '0, '0, 1'b1);
    end
    repeat (3) @(negedge clk);
    bulk(source, round, first_sector, '1, random_data(), 1'b0);
    bulk(source, round, last_sector, '1, random_data(), 1'b1);
    for (int word = 0; word < 2 * FlitWords; word++) begin
      peek_words.push_back(first_sector * FlitWords + word);
    end
    drain();
    local_captured.delete();
    $display("  round %0d: the first flit was granted in part in %0d cycles", round,
             bulk_partial_cycles);
    partial += bulk_partial_cycles;
  end
  if (partial == 0) begin
    fail("no copy flit was granted in part");
  end
  if (peek_checks == 0) begin
    fail("no acknowledgment was checked against the banks");
  end
  peek_words.delete();
  remote_share = 5'd4;
  end_test();
endtask

// Errors that meet in one cycle are reported once and counted in the extra field
task automatic test_error_count();
  int sector;
  int reported;
  int counted;
  begin_test("error_count");
  start_traffic();
  sector = PipeBase + 80;
  for (int word = 0; word < 3; word++) begin
    inject_on_word(sector * FlitWords + 2 * word, word == 0, 32'h0000_7000 + 32'(word));
  end
  err_log.delete();
  load(StreamOrdered, remote_source(), sector, '1);
  drain();
  reported = 0;
  counted  = 0;
  foreach (err_log[index]) begin
    reported++;
    counted += 1 + int'(err_log[index].extra);
  end
  $display("  %0d reports, %0d errors counted", reported, counted);
  if (Cfg.ecc) begin
    if (counted != 3) begin
      fail($sformatf("%0d errors counted for 3 faulty words", counted));
    end
    if (count_errors(ErrUncorrected, sector * FlitWords * 4) != 1) begin
      fail("the uncorrectable word was not the one reported");
    end
  end else if (reported != 0) begin
    fail("errors reported without ECC");
  end
  // Repair the words whose scrub was dropped
  store(StreamOrdered, remote_source(), sector, '1, random_data());
  drain();
  end_test();
endtask

// ---------------------------------------------------------------------------------------------
// Lanes of one local write on one word

localparam int MergeBase = ScratchBase + 128;

// Set a word through the local port and wait until it is written
task automatic set_local_word(int word, bit [31:0] value);
  local_warp(1'b1, 32'h1, {Lanes{WordOffsetW'(word)}}, {Lanes{4'hf}}, {Lanes{value}});
  drain();
endtask

// Race remote loads against one local write whose lanes all go to one word. Every load must see
// the word as it was before the write or after it, and the word takes one bank write.
task automatic merge_round(int word, bit [Lanes-1:0] active, bit [Lanes-1:0][3:0] byte_en,
                           bit [Lanes-1:0][31:0] data, int loads_before, int loads_after);
  int        tags       [$];
  bit [31:0] prior;
  bit [31:0] result;
  bit [ 3:0] written;
  int        saw_prior;
  int        saw_result;
  bit [31:0] load_en;
  prior   = memory[word];
  written = '0;
  for (int lane = 0; lane < Lanes; lane++) begin
    if (active[lane]) begin
      written = written | byte_en[lane];
    end
  end
  load_en = 32'hf << (4 * (word % FlitWords));
  clear_probes();
  watch_word = word;

  // Queue the loads on both sides of the write
  for (int index = 0; index < loads_before; index++) begin
    tags.push_back(next_tag);
    load(StreamOrdered, remote_source(), word / FlitWords, load_en, 1'b1);
  end
  repeat (loads_before) @(negedge clk);
  local_warp(1'b1, active, {Lanes{WordOffsetW'(word)}}, byte_en, data);
  result = memory[word];
  for (int index = 0; index < loads_after; index++) begin
    tags.push_back(next_tag);
    load(StreamOrdered, remote_source(), word / FlitWords, load_en, 1'b1);
  end
  drain();

  // Check every load against the two values the word may hold
  saw_prior  = 0;
  saw_result = 0;
  foreach (tags[index]) begin
    bit [31:0] seen;
    seen = captured[tags[index]].data[32*(word%FlitWords)+:32];
    if (seen == prior) begin
      saw_prior++;
    end
    if (seen == result) begin
      saw_result++;
    end
    if (seen != prior && seen != result) begin
      fail($sformatf("a load of word %0d saw %h, expected %h or %h", word, seen, prior, result));
    end
    if (captured[tags[index]].poison != '0) begin
      fail($sformatf("a load of word %0d returned poison", word));
    end
  end

  // Check the bank writes and the merges of the word
  if (watch_writes != int'(written != '0)) begin
    fail($sformatf("word %0d took %0d bank writes for one request", word, watch_writes));
  end
  if (entry_cycle(
          word, int'(written != 4'hf && written != '0), int'(imd_target_pkg::AopMerge)
      ) != -1) begin
    fail($sformatf("word %0d took more merges than one", word));
  end
  if (written != 4'hf && written != '0 && entry_cycle(
          word, 0, int'(imd_target_pkg::AopMerge)
      ) == -1) begin
    fail($sformatf("a partial write of word %0d was not merged", word));
  end
  $display("  word %0d bytes %b: %0d loads saw %h before the write, %0d saw %h after", word,
           written, saw_prior, prior, saw_result, result);
  clear_probes();
endtask

task automatic test_local_write_merge();
  begin_test("local_write_merge");
  start_traffic();
  net_gap_percent   = 0;
  local_gap_percent = 0;

  // Two full lanes on one word: the higher lane wins the whole word
  for (int round = 0; round < 8; round++) begin
    bit [Lanes-1:0][31:0] data;
    int word;
    word = MergeBase * FlitWords + 7 + Banks * round;
    set_local_word(word, 32'h5000_0007);
    data = '0;
    data[0] = 32'h6000_0007;
    data[5] = 32'h7000_0007;
    merge_round(word, 32'h21, {Lanes{4'hf}}, data, round % 4, 12);
    local_check_words(word, 1);
    drain();
  end

  // All lanes on one word with random byte enables; odd rounds leave one byte unwritten
  for (int round = 0; round < 24; round++) begin
    bit [Lanes-1:0][31:0] data;
    bit [Lanes-1:0][ 3:0] byte_en;
    bit [Lanes-1:0]       active;
    bit [      3:0]       keep;
    int                   word;
    word = (MergeBase + 8) * FlitWords + round % FlitWords + Banks * round;
    set_local_word(word, $urandom());
    keep   = (round % 2 == 1) ? ~(4'h1 << $urandom_range(3)) : 4'hf;
    active = (round % 3 == 2) ? $urandom() | 32'h1 : '1;
    for (int lane = 0; lane < Lanes; lane++) begin
      data[lane]    = $urandom();
      byte_en[lane] = 4'($urandom_range(15)) & keep;
    end
    merge_round(word, active, byte_en, data, round % 5, 16);
    local_check_words(word, 1);
    drain();
  end

  // Over an uncorrectable word the merged enables decide: a full union replaces the word
  err_log.delete();
  begin
    bit [Lanes-1:0][31:0] data;
    bit [Lanes-1:0][3:0] byte_en;
    int word;
    word = (MergeBase + 120) * FlitWords + 3;
    inject_on_word(word, 1'b1, 32'h1111_2222);
    data = '0;
    byte_en = '0;
    data[0] = 32'haaaa_bbbb;
    byte_en[0] = 4'h3;
    data[5] = 32'hcccc_dddd;
    byte_en[5] = 4'hc;
    local_warp(1'b1, 32'h21, {Lanes{WordOffsetW'(word)}}, byte_en, data);
    local_check_words(word, 1);
    drain();
    if (count_errors(ErrUncorrected, word * 4) != 0) begin
      fail("a write that covers the whole word read the uncorrectable word");
    end
  end

  // A partial union is one merge: every lane that enabled a byte is poisoned, and nothing written
  begin
    bit [Lanes-1:0][31:0] data;
    bit [Lanes-1:0][3:0] byte_en;
    int word;
    word = (MergeBase + 121) * FlitWords + 6;
    inject_on_word(word, 1'b1, 32'h3333_4444);
    data = '0;
    byte_en = '0;
    data[2] = 32'h0000_00ee;
    byte_en[2] = 4'h1;
    data[9] = 32'h00ff_0000;
    byte_en[9] = 4'h4;
    local_warp(1'b1, 32'h1204, {Lanes{WordOffsetW'(word)}}, byte_en, data);
    local_check_words(word, 1);
    drain();
    if (Cfg.ecc && count_errors(ErrUncorrected, word * 4) == 0) begin
      fail("the merge over the uncorrectable word was not reported");
    end
    set_local_word(word, 32'h0);
  end
  end_test();
endtask

// ---------------------------------------------------------------------------------------------
// Transaction barriers

localparam int TxbarBase = 1600;

// Byte offset of one barrier of the barrier region
function automatic int barrier_offset(int index);
  return TxbarBase * FlitBytes + 8 * index;
endfunction

task automatic init_barrier(int index, bit phase, int count, int pending, int bytes);
  int word;
  word = barrier_offset(index) / 4;
  set_word(word, 32'(bytes));
  set_word(word + 1, {phase, 15'(count), 16'(pending)});
endtask

// A barrier update flit: expect, arrive, or a store that counts its bytes
task automatic barrier_flit(stream_e stream, req_op_e op, int index, int bytes = 0,
                            int sector = -1, bit [31:0] byte_en = '0);
  req_flit_t flit;
  int        tag;
  int        offset;
  offset = barrier_offset(index);
  take_tag(tag);
  flit = new_flit(op, (stream == StreamOwn) ? NodeId : remote_source(),
                  (op == ReqStore) ? sector : offset / FlitBytes, tag);
  flit.txbar_en = 1'b1;
  flit.txbar = BarrierW'(offset / 8);
  if (op == ReqStore) begin
    flit.byte_en = byte_en;
    flit.data = random_data();
  end else begin
    flit.byte_en = 32'hff << (offset % FlitBytes);
    if (op == ReqTxbarExpect) begin
      flit.data[8*(offset%FlitBytes)+:32] = 32'(bytes);
    end
  end
  send_flit(stream, flit);
endtask

function automatic int barrier_updates();
  int found;
  found = 0;
  foreach (entries[index]) begin
    if (entries[index].kind == 3) begin
      found++;
    end
  end
  return found;
endfunction

task automatic check_barrier_words(int index);
  local_check_words(barrier_offset(index) / 4, 2);
  drain();
endtask

task automatic check_write_pulses();
  if (local_write_pulses != local_writes_issued) begin
    fail($sformatf("%0d local write completions for %0d local writes", local_write_pulses,
                   local_writes_issued));
  end
endtask

// Expect, stores, bulk data and arrive complete two phases; waits park, finish at once or fail
task automatic test_txbar_basic();
  int updates;
  int source;
  bit copy_epoch;
  begin_test("txbar_basic");
  reset_target();
  wait_sweep();
  start_traffic();
  init_barrier(0, 1'b0, 2, 2, 0);
  $display("  own expect of 64 bytes, then waits");
  barrier_flit(StreamOwn, ReqTxbarExpect, 0, 64);
  drain();
  barrier_wait_cmd(barrier_offset(0), 1'b0, 5);
  barrier_wait_cmd(barrier_offset(0), 1'b1, 6);
  barrier_wait_cmd(barrier_offset(0) + 4, 1'b0, 8);
  if (Words * 4 + 8 < (1 << OffsetW)) begin
    barrier_wait_cmd(Words * 4 + 8, 1'b0, 7);
  end
  drain();
  if (wait_busy != (Warps'(1) << 5)) begin
    fail($sformatf("parked warps %h, expected only warp 5", wait_busy));
  end
  $display("  remote stores of 32 and 24 bytes and an own store of 8 bytes");
  clear_probes();
  barrier_flit(StreamOrdered, ReqStore, 0, 0, TxbarBase + 4, '1);
  barrier_flit(StreamOrdered, ReqStore, 0, 0, TxbarBase + 5, 32'h00ff_ffff);
  barrier_flit(StreamOwn, ReqStore, 0, 0, TxbarBase + 9, 32'hff00);
  drain();
  if (wait_busy != (Warps'(1) << 5)) begin
    fail("warp 5 left the table before the phase completed");
  end
  check_barrier_words(0);
  $display("  own arrive completes phase 0");
  barrier_flit(StreamOwn, ReqTxbarArrive, 0);
  drain();
  if (wait_busy != '0) begin
    fail($sformatf("parked warps %h after the flip", wait_busy));
  end
  check_barrier_words(0);
  local_check_words((TxbarBase + 4) * FlitWords, 2 * FlitWords);
  $display("  bulk copy of two packets counts into phase 1");
  barrier_wait_cmd(barrier_offset(0), 1'b1, 9);
  drain();
  clear_probes();
  source = remote_source();
  for (int flit = 0; flit < 8; flit++) begin
    req_flit_t bulk_flit;
    bulk_flit = new_flit(ReqBulk, source, TxbarBase + 8 + flit, 0);
    if (flit == 0) begin
      copy_epoch = bulk_flit.epoch;
    end
    bulk_flit.epoch = copy_epoch;
    bulk_flit.copy = 3'd2;
    bulk_flit.copy_last = (flit == 7);
    bulk_flit.byte_en = '1;
    bulk_flit.data = random_data();
    bulk_flit.txbar_en = 1'b1;
    bulk_flit.txbar = BarrierW'(barrier_offset(0) / 8);
    void'(model_flit(bulk_flit));
    bulk_q.push_back(bulk_flit);
  end
  ack_expect[ack_key(source, 2)] = StOk;
  ack_epoch[ack_key(source, 2)] = copy_epoch;
  drain();
  updates = barrier_updates();
  if (updates < 1 || updates > 2) begin
    fail($sformatf("eight bulk flits in two packets made %0d barrier updates", updates));
  end
  barrier_flit(StreamOrdered, ReqTxbarExpect, 0, 256);
  drain();
  barrier_flit(StreamOrdered, ReqTxbarArrive, 0);
  drain();
  check_barrier_words(0);
  local_check_words((TxbarBase + 8) * FlitWords, 8 * FlitWords);
  check_write_pulses();
  end_test();
endtask

// Consecutive store flits for one barrier take one update per 128-byte block
task automatic test_txbar_combine();
  int updates;
  begin_test("txbar_combine");
  reset_target();
  wait_sweep();
  start_traffic();
  init_barrier(1, 1'b0, 1, 1, 0);
  barrier_wait_cmd(barrier_offset(1), 1'b0, 12);
  drain();
  clear_probes();
  $display("  one block of four ordered store flits");
  for (int flit = 0; flit < 4; flit++) begin
    barrier_flit(StreamOrdered, ReqStore, 1, 0, TxbarBase + 16 + flit, '1);
  end
  drain();
  updates = barrier_updates();
  if (updates != 1) begin
    fail($sformatf("four ordered flits in one block made %0d barrier updates", updates));
  end
  clear_probes();
  $display("  two blocks of own-rank store flits");
  for (int flit = 0; flit < 8; flit++) begin
    barrier_flit(StreamOwn, ReqStore, 1, 0, TxbarBase + 20 + flit, 32'h0000_ffff);
  end
  drain();
  updates = barrier_updates();
  if (updates < 2 || updates > 4) begin
    fail($sformatf("eight own-rank flits in two blocks made %0d barrier updates", updates));
  end
  check_barrier_words(1);
  $display("  expect covers the bytes already counted and completes the phase");
  barrier_flit(StreamOrdered, ReqTxbarExpect, 1, 4 * 32 + 8 * 16);
  drain();
  check_barrier_words(1);
  if (wait_busy != '0) begin
    fail("warp 12 still parked");
  end
  end_test();
endtask

// Many warps on one barrier wake in one beat under backpressure; another barrier's waiter stays
task automatic test_txbar_wake_many();
  int warps[$] = '{1, 2, 3, 40, 63};
  begin_test("txbar_wake_many");
  reset_target();
  wait_sweep();
  start_traffic();
  done_ready_percent = 40;
  init_barrier(2, 1'b0, 1, 1, 0);
  init_barrier(3, 1'b1, 1, 1, 0);
  foreach (warps[index]) begin
    barrier_wait_cmd(barrier_offset(2), 1'b0, warps[index]);
  end
  barrier_wait_cmd(barrier_offset(3), 1'b1, 10);
  drain();
  $display("  arrive releases five warps");
  wake_beats = 0;
  barrier_flit(StreamOrdered, ReqTxbarArrive, 2);
  drain();
  if (wake_beats != 1) begin
    fail($sformatf("one flip completed in %0d beats", wake_beats));
  end
  if (wait_busy != (Warps'(1) << 10)) begin
    fail($sformatf("parked warps %h, expected only warp 10", wait_busy));
  end
  $display("  the next phase, with waits and arrives in the local queue");
  foreach (warps[index]) begin
    barrier_wait_cmd(barrier_offset(2), 1'b1, warps[index]);
  end
  barrier_flit(StreamOwn, ReqTxbarArrive, 2);
  barrier_wait_cmd(barrier_offset(2), 1'b1, 11);
  barrier_flit(StreamOwn, ReqTxbarArrive, 3);
  drain();
  check_barrier_words(2);
  check_barrier_words(3);
  if (wait_busy != '0) begin
    fail($sformatf("parked warps %h at the end", wait_busy));
  end
  done_ready_percent = 100;
  end_test();
endtask

// An uncorrectable barrier word is left alone, logged, and wakes its waiters with poison. Without
// ECC the same arrive completes the phase and the later wait finds it complete.
task automatic test_txbar_poison();
  int word;
  begin_test("txbar_poison");
  reset_target();
  wait_sweep();
  start_traffic();
  init_barrier(4, 1'b0, 1, 1, 0);
  word = barrier_offset(4) / 4;
  barrier_wait_cmd(barrier_offset(4), 1'b0, 20);
  barrier_wait_cmd(barrier_offset(4), 1'b0, 21);
  drain();
  inject_on_word(word + 1, 1'b1, {1'b0, 15'd1, 16'd1});
  err_log.delete();
  $display("  arrive on the poisoned barrier");
  barrier_flit(StreamOrdered, ReqTxbarArrive, 4);
  drain();
  barrier_wait_cmd(barrier_offset(4), 1'b0, 22);
  drain();
  if (Cfg.ecc && count_errors(ErrUncorrected, barrier_offset(4) + 4) < 2) begin
    fail($sformatf("%0d uncorrectable reports of the barrier, expected 2",
                   count_errors(ErrUncorrected, barrier_offset(4) + 4)));
  end
  if (!Cfg.ecc && count_errors(ErrUncorrected) != 0) begin
    fail("an error was reported without ECC");
  end
  if (wait_busy != '0) begin
    fail($sformatf("parked warps %h", wait_busy));
  end
  check_barrier_words(4);
  end_test();
endtask

// Bulk data counted into a barrier on its own banks, against the same data uncounted
localparam int RateBase = 1700;
localparam int RatePackets = 16;
localparam int RateBarrier = ((RateBase - 4 - TxbarBase) * FlitBytes) / 8;

// Queue one copy of whole 128-byte packets from one source, counted or not
task automatic rate_copy(int source, int copy, int first_sector, int packets, int barrier);
  bit epoch;
  epoch = 1'($urandom_range(1));
  for (int flit = 0; flit < 4 * packets; flit++) begin
    req_flit_t bulk_flit;
    bulk_flit = new_flit(ReqBulk, source, first_sector + flit, 0);
    bulk_flit.epoch = epoch;
    bulk_flit.copy = CopyW'(copy);
    bulk_flit.copy_last = (flit == 4 * packets - 1);
    bulk_flit.byte_en = '1;
    bulk_flit.data = random_data();
    bulk_flit.txbar_en = (barrier >= 0);
    bulk_flit.txbar = BarrierW'(barrier_offset(barrier < 0 ? 0 : barrier) / 8);
    void'(model_flit(bulk_flit));
    bulk_q.push_back(bulk_flit);
  end
  ack_expect[ack_key(source, copy)] = StOk;
  ack_epoch[ack_key(source, copy)]  = epoch;
endtask

// Cycles from the first flit offered to the copy's acknowledgment
task automatic timed_rate_copy(int source, int copy, int barrier, output int cycles);
  int key;
  int start;
  int seen;
  key = ack_key(source, copy);
  seen = acks_received.exists(key) ? acks_received[key] : 0;
  peek_words.delete();
  for (int word = 0; word < 4 * RatePackets * FlitWords; word++) begin
    peek_words.push_back(RateBase * FlitWords + word);
  end
  if (barrier >= 0) begin
    peek_words.push_back(barrier_offset(barrier) / 4);
    peek_words.push_back(barrier_offset(barrier) / 4 + 1);
  end
  @(negedge clk);
  rate_copy(source, copy, RateBase, RatePackets, barrier);
  start = cycle;
  while ((acks_received.exists(key) ? acks_received[key] : 0) == seen
         && cycle - start < 20000) begin
    @(negedge clk);
  end
  cycles = cycle - start;
  drain();
  peek_words.delete();
endtask

task automatic test_txbar_bulk_rate();
  int   source;
  int   plain_cycles;
  int   counted_cycles;
  int   updates;
  int   checks;
  int   barrier_word;
  real  ratio;
  begin_test("txbar_bulk_rate");
  reset_target();
  wait_sweep();
  start_traffic();
  source = remote_source();
  barrier_word = barrier_offset(RateBarrier) / 4;
  if (barrier_word % Banks != 0) begin
    fail("the barrier does not share banks with the first flit of each packet");
  end

  $display("  %0d packets without and with a barrier on their banks", RatePackets);
  checks = peek_checks;
  timed_rate_copy(source, 1, -1, plain_cycles);
  init_barrier(RateBarrier, 1'b0, 1, 1, 0);
  barrier_flit(StreamOrdered, ReqTxbarExpect, RateBarrier, 4 * RatePackets * FlitBytes);
  barrier_wait_cmd(barrier_offset(RateBarrier), 1'b0, 30);
  drain();
  clear_probes();
  timed_rate_copy(source, 2, RateBarrier, counted_cycles);
  updates = barrier_updates();
  ratio = real'(plain_cycles) / real'(counted_cycles);
  $display("MEASURE target_bulk_txbar_rate %s: %0d cycles uncounted, %0d counted (%0.1f %%)",
           config_name, plain_cycles, counted_cycles, 100.0 * ratio);
  $display("  %0d barrier updates for %0d packets", updates, RatePackets);
  if (peek_checks != checks + 2) begin
    fail($sformatf("%0d acknowledgments checked against the banks, expected 2",
                   peek_checks - checks));
  end
  if (updates < RatePackets || updates > 4 * RatePackets) begin
    fail($sformatf("%0d barrier updates for %0d packets", updates, RatePackets));
  end
  if (Banks == 32 && ratio < 0.9) begin
    fail("a counted copy ran below 90 % of the uncounted rate");
  end
  if (wait_busy != '0) begin
    fail("the wait on the barrier is still parked");
  end
  check_barrier_words(RateBarrier);

  $display("  stores to the barrier and atomics beside a counted copy, woken on the last count");
  init_barrier(RateBarrier, 1'b0, 1, 1, 0);
  barrier_wait_cmd(barrier_offset(RateBarrier), 1'b0, 31);
  barrier_flit(StreamOrdered, ReqTxbarExpect, RateBarrier, 4 * RatePackets * FlitBytes + 8 * 32);
  drain();
  for (int word = 0; word < 4 * RatePackets * FlitWords; word++) begin
    wake_peek_words.push_back(RateBase * FlitWords + word);
  end
  checks = wake_peek_checks;
  rate_copy(source, 3, RateBase, RatePackets, RateBarrier);
  for (int flit = 0; flit < 8; flit++) begin
    int tag;
    barrier_flit(StreamOrdered, ReqStore, RateBarrier, 0, RateBase - 64 + flit, '1);
    atomic(StreamOrdered, remote_source(), OrderedBase + flit, AmoAdd, 1'b0, 8'hff,
           random_data(), 1'b0, tag);
    for (int word = 0; word < FlitWords; word++) begin
      wake_peek_words.push_back((RateBase - 64 + flit) * FlitWords + word);
    end
  end
  drain();
  wake_peek_words.delete();
  if (wake_peek_checks != checks + 1) begin
    fail("the wake was not checked against the banks");
  end
  check_barrier_words(RateBarrier);
  local_check_words(RateBase * FlitWords, 4 * RatePackets * FlitWords);
  drain();

  if (Cfg.ecc) begin
    $display("  a counted copy onto a poisoned barrier");
    init_barrier(RateBarrier, 1'b0, 1, 1, 0);
    barrier_wait_cmd(barrier_offset(RateBarrier), 1'b0, 32);
    drain();
    inject_on_word(barrier_word + 1, 1'b1, {1'b0, 15'd1, 16'd1});
    err_log.delete();
    rate_copy(source, 4, RateBase, 1, RateBarrier);
    drain();
    if (count_errors(ErrUncorrected, barrier_offset(RateBarrier) + 4) < 1) begin
      fail("the poisoned barrier was not reported");
    end
    if (wait_busy != '0) begin
      fail("the wait on the poisoned barrier is still parked");
    end
  end
  end_test();
endtask

// Every local write completes once, including writes that merge and writes out of range
task automatic test_local_write_done();
  begin_test("local_write_done");
  reset_target();
  wait_sweep();
  start_traffic();
  lmem_ready_percent = 30;
  for (int index = 0; index < 40; index++) begin
    bit [Lanes-1:0][3:0] byte_en;
    bit [Lanes-1:0][WordOffsetW-1:0] words;
    for (int lane = 0; lane < Lanes; lane++) begin
      byte_en[lane] = random_byte_en(50);
    end
    words = random_words(LocalBase, 4);
    if (index % 7 == 3 && Words < (1 << WordOffsetW)) begin
      words[5] = WordOffsetW'(Words + index);
    end
    local_warp(index % 3 != 0, '1, words, byte_en, {Lanes{$urandom()}});
    if (index % 5 == 0) begin
      load(StreamOwn, NodeId, region_sector(LocalBase), '1);
    end
  end
  drain();
  check_write_pulses();
  if (local_write_pulses == 0) begin
    fail("no local write completed");
  end
  lmem_ready_percent = 100;
  end_test();
endtask

// ---------------------------------------------------------------------------------------------
// Cases of the registered bank pipeline, checked at the ports

// Move the cases down where the memory ends below them. They then reuse sectors of earlier
// tests, which the model tracks like any other.
localparam int CaseShift = (Sectors >= 3000) ? 0 : 1000;
localparam int CasBase = 2100 - CaseShift;
localparam int CorrectBase = 2140 - CaseShift;
localparam int WritesBase = 2200 - CaseShift;
localparam int PartialBase = 2400 - CaseShift;
localparam int PartialRemoteBase = 2600 - CaseShift;

// Present two requests so that the second reaches its port a given number of cycles after the
// first. The drivers sample their queues on the falling edge, so both are queued just after one.
task automatic present_after(int cycles);
  repeat (cycles) @(negedge clk);
  #0.2;
endtask

// A remote CAS and a local store to one word at offsets of -2 to +2 cycles
task automatic test_pipe_cas_local_store();
  int cas_first;
  int store_first;
  int round;
  begin_test("pipe_cas_local_store");
  start_traffic();
  net_gap_percent = 0;
  local_gap_percent = 0;
  cas_first = 0;
  store_first = 0;
  round = 0;
  for (int compare = 0; compare < 3; compare++) begin
    for (int partial = 0; partial < 2; partial++) begin
      for (int offset = -2; offset <= 2; offset++) begin
        int                word;
        int                tag;
        int                seen_offset;
        bit [        31:0] initial_value;
        bit [        31:0] store_value;
        bit [        31:0] swap_value;
        bit [        31:0] compare_value;
        bit [        31:0] after_store;
        bit [         3:0] byte_en;
        bit [        31:0] old_first;
        bit [        31:0] final_first;
        bit [        31:0] old_second;
        bit [        31:0] final_second;
        bit [        31:0] seen_old;
        bit [        31:0] seen_final;
        bit [FlitBits-1:0] data;
        word = (CasBase + round) * FlitWords + round % FlitWords;
        initial_value = 32'h0a0a_0000 + 32'(round);
        store_value = 32'h0b0b_0000 + 32'(round << 8);
        swap_value = 32'h0c0c_0000 + 32'(round);
        byte_en = partial ? 4'h3 : 4'hf;
        set_word(word, initial_value);

        // Pick a compare that hits the old value, the stored value, or neither
        after_store = initial_value;
        for (int index = 0; index < 4; index++) begin
          if (byte_en[index]) begin
            after_store[8*index+:8] = store_value[8*index+:8];
          end
        end
        case (compare)
          0: compare_value = initial_value;
          1: compare_value = after_store;
          default: compare_value = 32'hdead_0000 + 32'(round);
        endcase
        cas_store_orders(word, compare_value, swap_value, byte_en, store_value, old_first,
                         final_first, old_second, final_second);

        // Queue the two so that the CAS reaches the network port offset cycles after the store
        data = random_data();
        data[32*(word%4)+:32] = compare_value;
        data[128+32*(word%4)+:32] = swap_value;
        @(negedge clk);
        #0.2;
        if (offset >= 0) begin
          local_warp(1'b1, 32'h1, {Lanes{WordOffsetW'(word)}}, {Lanes{byte_en}},
                     {Lanes{store_value}});
          present_after(offset);
          atomic(StreamOrdered, remote_source(), word / FlitWords, AmoCas, 1'b0,
                 8'(1 << (word % FlitWords)), data, 1'b1, tag);
        end else begin
          atomic(StreamOrdered, remote_source(), word / FlitWords, AmoCas, 1'b0,
                 8'(1 << (word % FlitWords)), data, 1'b1, tag);
          present_after(-offset);
          local_warp(1'b1, 32'h1, {Lanes{WordOffsetW'(word)}}, {Lanes{byte_en}},
                     {Lanes{store_value}});
        end
        drain();
        seen_offset = net_present_cycle[tag] - lmem_present_cycle;
        if (seen_offset != offset) begin
          fail($sformatf("the CAS reached its port %0d cycles after the store, intended %0d",
                         seen_offset, offset));
        end

        // Read the word back and match the pair against the two serial orders
        local_captured.delete();
        local_warp(1'b0, 32'h1, {Lanes{WordOffsetW'(word)}}, '0, '0, 1'b1);
        drain();
        seen_old = captured[tag].data[32*(word%FlitWords)+:32];
        seen_final = '0;
        if (local_captured.size() == 0) begin
          fail("no local response for the read of the word");
        end else begin
          seen_final = local_captured[0].data[0];
        end
        local_captured.delete();
        $display("  compare %0d, byte enables %h, CAS %0d cycles after the store: old %h, word %h",
                 compare, byte_en, offset, seen_old, seen_final);
        if (seen_old == old_first && seen_final == final_first) begin
          cas_first++;
        end else if (seen_old == old_second && seen_final == final_second) begin
          store_first++;
        end else begin
          fail($sformatf(
               "CAS saw %h and the word ends %h, which is no serial order: CAS first gives %h and %h, store first %h and %h",
               seen_old, seen_final, old_first, final_first, old_second, final_second));
        end
        if (captured[tag].poison != '0) begin
          fail("the CAS returned poison");
        end
        memory[word] = seen_final;
        round++;
      end
    end
  end
  $display("  %0d rounds in the order CAS then store, %0d store then CAS", cas_first, store_first);
  end_test();
endtask

// A load corrects word w and a store to w follows at once, on each queue
task automatic test_pipe_correct_then_store();
  stream_e loads [$];
  stream_e stores[$];
  bit      locals[$];
  int      round;
  begin_test("pipe_correct_then_store");
  start_traffic();
  net_gap_percent = 0;
  local_gap_percent = 0;
  err_log.delete();
  round = 0;
  // Pair the load and store queues: ordered, own rank, local port, and across the local queue
  for (int pair = 0; pair < 5; pair++) begin
    for (int gap = 0; gap < 4; gap++) begin
      int        sector;
      int        word;
      int        source;
      int        reports;
      bit [31:0] value;
      bit [31:0] stored;
      bit [ 3:0] byte_en;
      string     load_port;
      string     store_port;
      sector = CorrectBase + round;
      word = sector * FlitWords + (round * 3) % FlitWords;
      value = 32'h0e0e_0000 + 32'(round);
      stored = 32'h0f0f_0000 + 32'(round << 4);
      byte_en = (gap == 3) ? 4'h6 : 4'hf;
      source = remote_source();
      inject_on_word(word, 1'b0, value);
      err_log.delete();
      @(negedge clk);
      #0.2;

      // Load the word on its queue
      case (pair)
        0: begin
          load_port = "ordered";
          load(StreamOrdered, source, sector, '1);
        end
        1, 3: begin
          load_port = "own-rank";
          load(StreamOwn, NodeId, sector, '1);
        end
        default: begin
          load_port = "local";
          local_warp(1'b0, 32'h1, {Lanes{WordOffsetW'(word)}}, '0, '0);
        end
      endcase
      if (gap < 3) begin
        present_after(gap);
      end

      // Store to the word right behind it
      case (pair)
        0: begin
          store_port = "ordered";
          store(StreamOrdered, source, sector, 32'(byte_en) << (4 * (word % FlitWords)),
                word_data(word, stored));
        end
        1, 4: begin
          store_port = "own-rank";
          store(StreamOwn, NodeId, sector, 32'(byte_en) << (4 * (word % FlitWords)),
                word_data(word, stored));
        end
        default: begin
          store_port = "local";
          local_warp(1'b1, 32'h1, {Lanes{WordOffsetW'(word)}}, {Lanes{byte_en}}, {Lanes{stored}});
        end
      endcase
      drain();
      reports = count_errors(ErrCorrected, word * 4);

      // Read the word on every path, twice, with idle cycles between
      for (int pass = 0; pass < 2; pass++) begin
        load(StreamOrdered, remote_source(), sector, '1);
        load(StreamOwn, NodeId, sector, '1);
        local_check_words(word, 1);
        drain();
        repeat (20) @(negedge clk);
      end
      $display("  %s load, %s store %0d cycles later, byte enables %h: word %h, %0d report(s)",
               load_port, store_port, gap < 3 ? gap : 0, byte_en, memory[word], reports);
      // A merge reads the word, so it may meet the error again before the scrub
      if (Cfg.ecc && (reports == 0 || (byte_en == 4'hf && reports != 1))) begin
        fail($sformatf("word %0d: %0d corrected reports for one single-bit error", word, reports));
      end
      if (!Cfg.ecc && reports != 0) begin
        fail("a corrected error was reported without ECC");
      end
      if (count_errors(ErrCorrected, word * 4) != reports) begin
        fail($sformatf("word %0d: a read after the store found an error again", word));
      end
      if (count_errors(ErrUncorrected, word * 4) != 0) begin
        fail($sformatf("word %0d: an uncorrectable error after a single-bit one", word));
      end
      round++;
    end
  end
  end_test();
endtask

// An atomic on word w, then plain writes on w's bank in every following cycle
task automatic test_pipe_atomic_then_writes();
  amo_e functions[$];
  int   round;
  begin_test("pipe_atomic_then_writes");
  start_traffic();
  net_gap_percent = 0;
  local_gap_percent = 0;
  functions = '{AmoAdd, AmoExch, AmoCas, AmoXor};
  if (Cfg.fpamo) begin
    functions.push_back(AmoFAdd);
  end
  round = 0;
  foreach (functions[index]) begin
    for (int wide = 0; wide < 2; wide++) begin
      for (int own = 0; own < 2; own++) begin
        for (int onto = 0; onto < 2; onto++) begin
          int                              word;
          int                              tag;
          int                              hit;
          int                              lanes;
          bit [        63:0]               initial_value;
          bit [FlitBits-1:0]               data;
          bit [   Lanes-1:0][WordOffsetW-1:0] words;
          bit [   Lanes-1:0][           31:0] values;
          bit [   Lanes-1:0]               active;
          if (wide && amo_is_fp(functions[index])) begin
            continue;
          end
          // Move w over the banks, with the plain writes on other rows of its bank
          word = WritesBase * FlitWords + (2 * round) % Banks;
          hit = 1 + round % 8;
          lanes = 10;
          initial_value = {32'h0000_1000 + 32'(round), FpOneHalf};
          set_word(word, initial_value[31:0]);
          set_word(word + 1, initial_value[63:32]);
          data = random_data();
          data[32*(word%FlitWords)+:64] = {32'h0000_0002, FpQuarter};
          if (functions[index] == AmoCas) begin
            data[32*(word%4)+:64] = wide ? initial_value : {32'h0, initial_value[31:0]};
          end

          // Send the atomic, then one ordered store per cycle on other rows of the bank. In the
          // second variant of an ordered atomic the store at hit goes to w itself.
          @(negedge clk);
          #0.2;
          atomic(own ? StreamOwn : StreamOrdered, own ? NodeId : remote_source(), word / FlitWords,
                 functions[index], 1'(wide), 8'(1 << (word % FlitWords)), data, 1'b0, tag);
          for (int step = 1; step <= lanes; step++) begin
            int target;
            target = (!own && onto && step == hit) ? word : word + Banks * step;
            store(StreamOrdered, remote_source(), target / FlitWords,
                  32'hf << (4 * (target % FlitWords)), word_data(target, $urandom()));
          end

          // Write other rows of the bank from a local warp, one wave per lane. In the second
          // own-rank variant the lane at hit writes w.
          active = '0;
          words = '0;
          for (int lane = 0; lane < lanes; lane++) begin
            active[lane] = 1'b1;
            words[lane] = WordOffsetW'(word + Banks * (lanes + 1 + lane));
            values[lane] = $urandom();
          end
          if (own && onto) begin
            words[hit-1] = WordOffsetW'(word);
          end
          local_warp(1'b1, active, words, {Lanes{4'hf}}, values);
          drain();

          // Check every written word, and w with the atomic's result or the later write
          local_check_words(word, 2);
          for (int step = 1; step <= 2 * lanes + 1; step++) begin
            local_check_words(word + Banks * step, 1);
          end
          drain();
          $display("  %s%s from the %s queue, writes %s: w holds %h", functions[index].name(),
                   wide ? " (64-bit)" : "", own ? "own-rank" : "ordered",
                   onto ? $sformatf("onto w at step %0d", hit) : "on other rows", memory[word]);
          round++;
        end
      end
    end
  end
  end_test();
endtask

// Response pools of the target heads, and the stores offered on each head while responses are held
localparam int PoolOrdered = 0;
localparam int PoolOwn = 1;
localparam int PoolAck = 2;
localparam int PoolLocal = 3;
localparam int Pools = 4;
localparam int PoolOffers = 3;
localparam int MergeDepth = 4;

function automatic int pool_size(int pool);
  case (pool)
    PoolOrdered: return imd_target_pkg::RspSlots;
    PoolOwn: return imd_target_pkg::RspSlots;
    PoolAck: return imd_target_pkg::AckDepth;
    default: return imd_target_pkg::LocalSlots;
  endcase
endfunction

// Count the words of a sector that hold the given data in the banks
task automatic sector_matches(int sector, bit [FlitBits-1:0] data, output int hits);
  hits = 0;
  for (int word = 0; word < FlitWords; word++) begin
    peek_row = (sector * FlitWords + word) / Banks;
    #0.01;
    if (peek_data[(sector*FlitWords+word)%Banks] == data[32*word+:32]) begin
      hits++;
    end
  end
endtask

// Count the flits that leave a channel queue when some of its PoolOffers flits get a slot
function automatic int held_ahead(int granted);
  return (granted < PoolOffers) ? granted + 1 : granted;
endfunction

// One pool full and the others with room, or one pool one below full and the others full. The
// round starts from an idle target, uses up the response credits and fills the merge queue first,
// so that every later response stays in its pool. A store offered on a head reaches the banks only once its head has reserved
// a slot, so the banks show after the hold which heads went ahead.
task automatic pools_uneven_round(int round, int special, bit special_full);
  int                fill             [Pools];
  int                room             [Pools];
  int                done             [Pools];
  int                seen             [Pools];
  bit                expect_done      [Pools][PoolOffers];
  int                sectors          [Pools][PoolOffers];
  bit [FlitBits-1:0] old_data         [Pools][PoolOffers];
  bit [FlitBits-1:0] new_data         [Pools][PoolOffers];
  int                credited_before  [ReqChannels];
  int                first_pool;
  int                second_pool;
  bit                local_blocked;
  int                source;
  int                responses_before;
  int                warps;
  int                copies;
  int                waited;
  start_traffic();
  net_gap_percent = 0;
  local_gap_percent = 0;
  rsp_ready_percent = 0;
  lmem_ready_percent = 0;
  repeat (2) @(negedge clk);
  for (int pool = 0; pool < Pools; pool++) begin
    if (special_full) begin
      fill[pool] = pool_size(pool) - (pool == special ? 0 : 2);
    end else begin
      fill[pool] = pool_size(pool) - (pool == special ? 1 : 0);
    end
    room[pool] = pool_size(pool) - fill[pool];
    done[pool] = 0;
    seen[pool] = 0;
  end
  source = remote_source();
  responses_before = local_responses;
  warps = 0;
  copies = 0;

  // Use up the response credits and fill the merge queue with ordered responses
  for (int index = 0; index < MergeDepth + int'(RouterInDepth) - rsp_credits_held; index++) begin
    load(StreamOrdered, remote_source(), region_sector(OrderedBase), '1);
  end
  repeat (40) @(negedge clk);

  // Fill each pool: ordered loads, own-rank loads, last flits of copies, local reads
  for (int index = 0; index < fill[PoolOrdered]; index++) begin
    load(StreamOrdered, remote_source(), region_sector(OrderedBase), '1);
  end
  for (int index = 0; index < fill[PoolOwn]; index++) begin
    load(StreamOwn, NodeId, region_sector(LocalBase), '1);
  end
  for (int index = 0; index < fill[PoolAck]; index++) begin
    bulk(source, copies, region_sector(BulkBase), '1, random_data(), 1'b1);
    copies++;
  end
  for (int index = 0; index < fill[PoolLocal]; index++) begin
    local_warp(1'b0, '1, random_words(LocalBase, RegionSectors), '0, '0);
    warps++;
  end
  waited = 0;
  while ((ordered_q.size() != 0 || bulk_q.size() != 0 || local_q.size() != 0 || local_busy)
         && waited < 400) begin
    @(negedge clk);
    waited++;
  end
  if (waited >= 400) begin
    fail($sformatf("round %0d: the pools did not take their fill", round));
  end
  repeat (40) @(negedge clk);
  #0.2;

  // Pick a fresh sector and data for every store, each word differing from the model's
  for (int pool = 0; pool < Pools; pool++) begin
    for (int index = 0; index < PoolOffers; index++) begin
      sectors[pool][index] = ScratchBase + pool * PoolOffers + index;
      for (int word = 0; word < FlitWords; word++) begin
        bit [31:0] value;
        old_data[pool][index][32*word+:32] = memory[sectors[pool][index]*FlitWords+word];
        value = $urandom();
        if (value == old_data[pool][index][32*word+:32]) begin
          value = ~value;
        end
        new_data[pool][index][32*word+:32] = value;
      end
      expect_done[pool][index] = 1'b0;
    end
  end

  // Expect each flit queue to go ahead by its room
  for (int index = 0; index < PoolOffers; index++) begin
    expect_done[PoolOrdered][index] = index < room[PoolOrdered];
    expect_done[PoolAck][index] = index < room[PoolAck];
  end

  // Expect the local queue to go ahead in order until one entry meets a full pool
  first_pool = (special == PoolLocal) ? PoolLocal : PoolOwn;
  second_pool = (first_pool == PoolLocal) ? PoolOwn : PoolLocal;
  local_blocked = 1'b0;
  for (int index = 0; index < PoolOffers; index++) begin
    for (int turn = 0; turn < 2; turn++) begin
      int pool;
      pool = (turn == 0) ? first_pool : second_pool;
      if (!local_blocked && room[pool] > 0) begin
        expect_done[pool][index] = 1'b1;
        room[pool]--;
      end else begin
        local_blocked = 1'b1;
      end
    end
  end

  // Offer the stores on every head in the same cycle
  credited_before[ChannelOrdered] = flits_credited[ChannelOrdered];
  credited_before[ChannelBulk] = flits_credited[ChannelBulk];
  for (int index = 0; index < PoolOffers; index++) begin
    store(StreamOrdered, remote_source(), sectors[PoolOrdered][index], '1,
          new_data[PoolOrdered][index]);
    bulk(source, copies, sectors[PoolAck][index], '1, new_data[PoolAck][index], 1'b1);
    copies++;
  end
  for (int index = 0; index < PoolOffers; index++) begin
    for (int turn = 0; turn < 2; turn++) begin
      if ((turn == 0) == (first_pool == PoolOwn)) begin
        store(StreamOwn, NodeId, sectors[PoolOwn][index], '1, new_data[PoolOwn][index]);
      end else begin
        bit [Lanes-1:0]                  active;
        bit [Lanes-1:0][WordOffsetW-1:0] words;
        bit [Lanes-1:0][3:0]             byte_en;
        bit [Lanes-1:0][31:0]            data;
        active = '0;
        words = '0;
        byte_en = '0;
        data = '0;
        for (int lane = 0; lane < FlitWords; lane++) begin
          active[lane] = 1'b1;
          words[lane] = WordOffsetW'(sectors[PoolLocal][index] * FlitWords + lane);
          byte_en[lane] = 4'hf;
          data[lane] = new_data[PoolLocal][index][32*lane+:32];
        end
        local_warp(1'b1, active, words, byte_en, data);
        warps++;
      end
    end
  end
  repeat (100) @(negedge clk);
  #0.2;

  // Compare the stores in the banks with the model's count of free slots
  for (int pool = 0; pool < Pools; pool++) begin
    for (int index = 0; index < PoolOffers; index++) begin
      int hits;
      sector_matches(sectors[pool][index], new_data[pool][index], hits);
      done[pool] += expect_done[pool][index];
      seen[pool] += (hits == FlitWords);
      if (hits == FlitWords && !expect_done[pool][index]) begin
        fail($sformatf("round %0d: store %0d of pool %0d written, its pool had no free slot",
                       round, index, pool));
      end else if (hits != FlitWords && expect_done[pool][index]) begin
        fail($sformatf("round %0d: store %0d of pool %0d not written, its pool had a free slot",
                       round, index, pool));
      end
      if (hits != FlitWords && !expect_done[pool][index]) begin
        sector_matches(sectors[pool][index], old_data[pool][index], hits);
        if (hits != FlitWords) begin
          fail($sformatf("round %0d: store %0d of pool %0d partly written while it waits",
                         round, index, pool));
        end
      end
    end
  end
  // A flit head holds one flit beside the one it serves, so a flit that waits for its slot lets
  // one more leave the queue
  if (flits_credited[ChannelOrdered] - credited_before[ChannelOrdered]
      != held_ahead(done[PoolOrdered])) begin
    fail($sformatf("round %0d: %0d ordered flits left their queue, %0d slots were free", round,
                   flits_credited[ChannelOrdered] - credited_before[ChannelOrdered],
                   done[PoolOrdered]));
  end
  if (flits_credited[ChannelBulk] - credited_before[ChannelBulk]
      != held_ahead(done[PoolAck])) begin
    fail($sformatf("round %0d: %0d bulk flits left their queue, %0d acknowledgments were free",
                   round, flits_credited[ChannelBulk] - credited_before[ChannelBulk],
                   done[PoolAck]));
  end
  $display("  round %0d: pools %0d %0d %0d %0d filled to %0d %0d %0d %0d, stores written %0d %0d %0d %0d, expected %0d %0d %0d %0d",
           round, pool_size(PoolOrdered), pool_size(PoolOwn), pool_size(PoolAck),
           pool_size(PoolLocal), fill[PoolOrdered], fill[PoolOwn], fill[PoolAck],
           fill[PoolLocal], seen[PoolOrdered], seen[PoolOwn], seen[PoolAck], seen[PoolLocal],
           done[PoolOrdered], done[PoolOwn], done[PoolAck], done[PoolLocal]);

  // Lift the backpressure: every flit, copy and warp gets exactly one response
  rsp_ready_percent = round[0] ? 30 : 100;
  lmem_ready_percent = round[0] ? 30 : 100;
  drain(40000);
  if (local_responses - responses_before != warps) begin
    fail($sformatf("round %0d: %0d local responses for %0d warps", round,
                   local_responses - responses_before, warps));
  end
  for (int copy = 0; copy < copies; copy++) begin
    if (!acks_received.exists(ack_key(source, copy)) || acks_received[ack_key(source, copy)] != 1)
        begin
      fail($sformatf("round %0d: copy %0d got %0d acknowledgments", round, copy,
                     acks_received.exists(ack_key(source, copy)) ?
                     acks_received[ack_key(source, copy)] : 0));
    end
  end
  acks_received.delete();
  rsp_ready_percent = 100;
  lmem_ready_percent = 100;

  // Read every store back through the local port
  for (int pool = 0; pool < Pools; pool++) begin
    for (int index = 0; index < PoolOffers; index++) begin
      local_check_words(sectors[pool][index] * FlitWords, FlitWords);
    end
  end
  drain();
endtask

// Response pools near full, alike and apart, all heads offering, then backpressure lifted
task automatic test_pipe_pools_full();
  int pools[4];
  pools[0] = imd_target_pkg::RspSlots;
  pools[1] = imd_target_pkg::RspSlots;
  pools[2] = imd_target_pkg::AckDepth;
  pools[3] = imd_target_pkg::LocalSlots;
  begin_test("pipe_pools_full");
  // Fill to two below, one below and exactly the size of each pool, then to one below with
  // random backpressure on both responses
  for (int round = 0; round < 4; round++) begin
    int fill[4];
    int source;
    int responses_before;
    int credited_before;
    int warps;
    int flits;
    int copies;
    reset_target();
    wait_sweep();
    start_traffic();
    net_gap_percent = 0;
    local_gap_percent = 0;
    rsp_ready_percent = 0;
    lmem_ready_percent = 0;
    repeat (2) @(negedge clk);
    for (int pool = 0; pool < 4; pool++) begin
      fill[pool] = pools[pool] - 2 + (round < 3 ? round : 1);
    end
    source = remote_source();
    responses_before = local_responses;
    credited_before = flits_credited[ChannelOrdered] + flits_credited[ChannelBulk];
    warps = 0;
    flits = 0;
    copies = 0;

    // Fill each pool: ordered loads, own-rank loads, last flits of copies, local reads
    for (int index = 0; index < fill[0]; index++) begin
      load(StreamOrdered, remote_source(), region_sector(OrderedBase), '1);
      flits++;
    end
    for (int index = 0; index < fill[1]; index++) begin
      load(StreamOwn, NodeId, region_sector(LocalBase), '1);
      flits++;
    end
    for (int index = 0; index < fill[2]; index++) begin
      bulk(source, copies, region_sector(BulkBase), '1, random_data(), 1'b1);
      copies++;
    end
    for (int index = 0; index < fill[3]; index++) begin
      local_warp(1'b0, '1, random_words(LocalBase, RegionSectors), '0, '0);
      warps++;
    end
    repeat (60) @(negedge clk);
    #0.2;

    // Offer one more request on every head in the same cycle, and more behind each
    for (int index = 0; index < 3; index++) begin
      load(StreamOrdered, remote_source(), region_sector(OrderedBase), '1);
      bulk(source, copies, region_sector(BulkBase), '1, random_data(), 1'b1);
      copies++;
      local_warp(1'b0, '1, random_words(LocalBase, RegionSectors), '0, '0);
      load(StreamOwn, NodeId, region_sector(LocalBase), '1);
      store(StreamOwn, NodeId, region_sector(LocalBase), '1, random_data());
      flits += 3;
      warps++;
    end
    repeat (100) @(negedge clk);
    $display("  round %0d: pools %0d %0d %0d %0d filled to %0d %0d %0d %0d, %0d remote credits back while held",
             round, pools[0], pools[1], pools[2], pools[3], fill[0], fill[1], fill[2], fill[3],
             flits_credited[ChannelOrdered] + flits_credited[ChannelBulk] - credited_before);

    // Lift the backpressure: every flit, copy and warp gets exactly one response
    rsp_ready_percent = (round == 3) ? 30 : 100;
    lmem_ready_percent = (round == 3) ? 30 : 100;
    drain(40000);
    if (local_responses - responses_before != warps) begin
      fail($sformatf("%0d local responses for %0d warps", local_responses - responses_before,
                     warps));
    end
    for (int copy = 0; copy < copies; copy++) begin
      if (!acks_received.exists(ack_key(source, copy)) || acks_received[ack_key(source, copy)] != 1)
          begin
        fail($sformatf("copy %0d got %0d acknowledgments", copy,
                       acks_received.exists(ack_key(source, copy)) ?
                       acks_received[ack_key(source, copy)] : 0));
      end
    end
    acks_received.delete();
    rsp_ready_percent = 100;
    lmem_ready_percent = 100;
  end

  // Fill each pool in turn while the others have room, then each to one below while the others
  // are full
  for (int round = 4; round < 12; round++) begin
    pools_uneven_round(round, round % Pools, round < 8);
  end
  end_test();
endtask

// A local warp granted in part while remote flits take half the banks
task automatic test_pipe_warp_partial();
  int plain_cycles;
  int contended_cycles;
  begin_test("pipe_warp_partial");
  reset_target();
  wait_sweep();
  start_traffic();
  net_gap_percent = 0;
  local_gap_percent = 0;
  for (int phase = 0; phase < 2; phase++) begin
    int start;
    int copy;
    int source;
    int responses_before;
    remote_share = (phase == 0) ? 5'd4 : 5'd16;
    source = remote_source();
    copy = 0;
    responses_before = local_responses;
    start = cycle;
    for (int index = 0; index < 24; index++) begin
      bit [Lanes-1:0][WordOffsetW-1:0] words;
      bit [Lanes-1:0][            3:0] byte_en;
      bit [Lanes-1:0][           31:0] values;
      bit [Lanes-1:0]                  active;
      int                              order[$];

      // Keep remote flits on the low half of the banks, one per cycle, in the contended phase.
      // Ordered and bulk flits use different sectors, because their order between channels is
      // free.
      if (phase == 1) begin
        while (ordered_q.size() < 6) begin
          int sector;
          sector = PartialRemoteBase + Groups * $urandom_range(40) + $urandom_range(Groups / 2 - 1);
          if ($urandom_range(1) == 0) begin
            store(StreamOrdered, remote_source(), sector, '1, random_data());
          end else begin
            load(StreamOrdered, remote_source(), sector, '1);
          end
        end
        while (bulk_q.size() < 6 && !ack_expect.exists(ack_key(source, copy % Copies))) begin
          bulk(source, copy % Copies, PartialRemoteBase + 192 + Groups * $urandom_range(40)
               + $urandom_range(Groups / 2 - 1), '1, random_data(), 1'b1);
          copy++;
        end
      end

      // Give each bank one lane in shuffled order, some lanes sharing a word
      order.delete();
      for (int lane = 0; lane < Lanes; lane++) begin
        order.push_back(lane % Banks);
      end
      order.shuffle();
      active = '1;
      for (int lane = 0; lane < Lanes; lane++) begin
        words[lane] = WordOffsetW'(PartialBase * FlitWords + Banks * $urandom_range(15) + order[lane]);
        byte_en[lane] = random_byte_en(80);
        values[lane] = $urandom();
        if (index % 3 == 2 && lane % 8 == 7) begin
          words[lane] = words[lane-1];
        end
      end
      local_warp(index % 2 == 0, active, words, byte_en, values);
      while (local_q.size() > 2) begin
        @(negedge clk);
      end
    end
    while (local_expect.size() != 0 && cycle - start < 20000) begin
      @(negedge clk);
    end
    if (phase == 0) begin
      plain_cycles = cycle - start;
    end else begin
      contended_cycles = cycle - start;
    end
    drain();
  end
  $display("  24 warps took %0d cycles alone and %0d beside remote flits at a share of 16/16",
           plain_cycles, contended_cycles);
  if (contended_cycles <= plain_cycles) begin
    fail("remote flits never took a bank from the warps");
  end
  local_check_words(PartialBase * FlitWords, 16 * Banks);
  local_check_words(PartialRemoteBase * FlitWords, 384 * FlitWords);
  drain();
  remote_share = 5'd4;
  end_test();
endtask

// An atomic followed by plain writes on its bank in every following cycle
localparam int WriteBackBase = 1400;

task automatic test_pipe_write_back_bank();
  int stride;
  begin_test("pipe_write_back_bank");
  start_traffic();
  net_gap_percent = 0;
  stride = Banks / FlitWords;
  for (int round = 0; round < 4; round++) begin
    int        tag;
    int        sector;
    int        word;
    int        add_entry;
    stream_e   stream;
    sector = WriteBackBase + round;
    word   = sector * FlitWords + (round * 3) % FlitWords;
    stream = (round % 2 == 0) ? StreamOrdered : StreamOwn;
    set_word(word, 32'h0000_2000 + 32'(round));
    clear_probes();
    watch_word = word;
    atomic(stream, stream == StreamOrdered ? remote_source() : NodeId, sector, AmoAdd, 1'b0,
           8'(1 << (word % FlitWords)), word_data(word, 32'd9), 1'b0, tag);
    // Write every bank of the sector in other rows, one flit per cycle behind the add
    for (int row = 1; row <= 8; row++) begin
      store(StreamOrdered, remote_source(), sector + row * stride, '1, random_data());
    end
    drain();
    add_entry = entry_cycle(word, 0);
    $display("  round %0d: add entered @%0d from the %s queue, %0d write(s) of its word",
             round, add_entry, stream.name(), watch_writes);
    if (add_entry < 0) begin
      fail("the add never entered the atomic pipeline");
    end
    if (watch_writes != 1) begin
      fail($sformatf("the add's word took %0d bank writes, expected one", watch_writes));
    end
    watch_word = -1;
    local_check_words(word, 1);
    for (int row = 1; row <= 8; row++) begin
      local_check_words((sector + row * stride) * FlitWords, FlitWords);
    end
    drain();
  end
  end_test();
endtask

// Back-to-back local warps of one wave, reads and then writes, retire one per cycle
task automatic test_warp_rate();
  localparam int Warps = 16;
  bit [Lanes-1:0][WordOffsetW-1:0] words;
  bit [Lanes-1:0]                  active;
  int                              span;
  begin_test("warp_rate");
  start_traffic();
  drain();
  for (int write = 1; write >= 0; write--) begin
    clear_probes();
    for (int index = 0; index < Warps; index++) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        words[lane]  = WordOffsetW'(LocalBase * FlitWords + Banks * (index + 1) + lane % Banks);
        active[lane] = lane < Banks;
      end
      local_warp(1'(write), active, words, {Lanes{4'hf}}, {Lanes{$urandom()}});
    end
    drain();
    span = warp_retire_last - warp_retire_first + 1;
    $display("  %0d %0s warps of one wave retired in %0d cycles", warp_retires,
             write ? "write" : "read", span);
    if (warp_retires != Warps) begin
      fail($sformatf("%0d warps retired, expected %0d", warp_retires, Warps));
    end else if (span != Warps) begin
      fail($sformatf("%0d warps of one wave took %0d cycles, expected one each", Warps, span));
    end
  end
  end_test();
endtask

// One process per test, run in list order, so that the tests do not all inline into one
// function of the C++ model, which took the compiler most of an hour
`define IMD_TARGET_TEST(index, name) \
  initial begin \
    wait (test_turn == index); \
    if (test_only == "" || test_only == `"name`") begin \
      test_found = 1'b1; \
      if (test_only != "") begin \
        reset_target(); \
        wait_sweep(); \
      end \
      name(); \
    end \
    test_turn = index + 1; \
  end

`IMD_TARGET_TEST(0, test_sweep)
`IMD_TARGET_TEST(1, test_basic)
`IMD_TARGET_TEST(2, test_waves)
`IMD_TARGET_TEST(3, test_partial)
`IMD_TARGET_TEST(4, test_local_order)
`IMD_TARGET_TEST(5, test_atomics)
`IMD_TARGET_TEST(6, test_forwarding)
`IMD_TARGET_TEST(7, test_same_word_queues)
`IMD_TARGET_TEST(8, test_ecc)
`IMD_TARGET_TEST(9, test_scrub_vs_store)
`IMD_TARGET_TEST(10, test_pair_atomicity)
`IMD_TARGET_TEST(11, test_bulk_ack)
`IMD_TARGET_TEST(12, test_refusals)
`IMD_TARGET_TEST(13, test_remote_share)
`IMD_TARGET_TEST(14, test_random)
`IMD_TARGET_TEST(15, test_pipe_fp_then_int)
`IMD_TARGET_TEST(16, test_pipe_held_operand)
`IMD_TARGET_TEST(17, test_pipe_poison_forward)
`IMD_TARGET_TEST(18, test_pipe_poison_per_word)
`IMD_TARGET_TEST(19, test_pipe_same_address_hold)
`IMD_TARGET_TEST(20, test_pipe_pair_grant)
`IMD_TARGET_TEST(21, test_pipe_scrub_after_load)
`IMD_TARGET_TEST(22, test_msg_bulk_ack_order)
`IMD_TARGET_TEST(23, test_error_count)
`IMD_TARGET_TEST(24, test_local_write_merge)
`IMD_TARGET_TEST(25, test_txbar_basic)
`IMD_TARGET_TEST(26, test_txbar_combine)
`IMD_TARGET_TEST(27, test_txbar_wake_many)
`IMD_TARGET_TEST(28, test_txbar_poison)
`IMD_TARGET_TEST(29, test_local_write_done)
`IMD_TARGET_TEST(30, test_reset_mid_traffic)
`IMD_TARGET_TEST(31, test_txbar_bulk_rate)
`IMD_TARGET_TEST(32, test_pipe_cas_local_store)
`IMD_TARGET_TEST(33, test_pipe_correct_then_store)
`IMD_TARGET_TEST(34, test_pipe_atomic_then_writes)
`IMD_TARGET_TEST(35, test_pipe_pools_full)
`IMD_TARGET_TEST(36, test_pipe_warp_partial)
`IMD_TARGET_TEST(37, test_pipe_write_back_bank)
`IMD_TARGET_TEST(38, test_warp_rate)

localparam int TargetTests = 39;
