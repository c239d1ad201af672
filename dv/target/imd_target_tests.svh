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
  if (count_errors(ErrExited) != 4) begin
    fail($sformatf("%0d exited-rank reports, expected 4", count_errors(ErrExited)));
  end
  if (Sectors < (1 << SectorW) && count_errors(ErrRange) != 3) begin
    fail($sformatf("%0d range reports, expected 3", count_errors(ErrRange)));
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

task automatic run_all_tests();
  test_sweep();
  test_basic();
  test_waves();
  test_partial();
  test_local_order();
  test_atomics();
  test_forwarding();
  test_same_word_queues();
  test_ecc();
  test_scrub_vs_store();
  test_pair_atomicity();
  test_bulk_ack();
  test_refusals();
  test_remote_share();
  test_random();
  test_reset_mid_traffic();
endtask
