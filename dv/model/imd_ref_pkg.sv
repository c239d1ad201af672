// Imst-DSM reference model

package imd_ref_pkg;
  import imd_pkg::*;

  localparam cfg_t Cfg = CfgDefault;
  localparam int unsigned Sms = Cfg.cluster_sms;
  localparam int unsigned MemBytes = Cfg.smem_kib * 1024;
  localparam int unsigned MemWords = MemBytes / 4;
  localparam int unsigned Rows = (Cfg.smem_kib * 256) / Cfg.banks;
  localparam int unsigned MaxBeats = 4;

  typedef logic [MaxBeats-1:0][Lanes-1:0][31:0] beats_t;

  // Warp instruction as the testbench issues it
  typedef struct packed {
    op_e                         op;
    amo_e                        amo;
    logic [2:0]                  size;
    logic [WarpW-1:0]            warp;
    logic [Lanes-1:0]            active;
    scope_e                      scope;
    logic                        phase;
    logic                        txbar_en;
    logic [OffsetW-1:0]          txbar;
    logic [AddrW-1:0]            addr;
    logic [MaxSms-1:0]           rank_mask;
    logic [OffsetW-1:0]          source_offset;
    logic [31:0]                 bytes;
    logic [Lanes-1:0][AddrW-1:0] lane_addr;
    beats_t                      data;
  } instr_t;

  // Expected warp response
  typedef struct packed {
    op_e                           op;
    logic [WarpW-1:0]              warp;
    logic [2:0]                    beats;
    logic [Lanes-1:0]              active;
    status_e                       status;
    status_e [Lanes-1:0]           lane_status;
    logic [Lanes-1:0]              shared;
    logic [Lanes-1:0][SmW-1:0]     phys;
    logic [Lanes-1:0][OffsetW-1:0] offset;
    beats_t                        data;
  } wexp_t;

  // Expected local response
  typedef struct packed {
    logic                              write;
    logic [Lanes-1:0]                  active;
    logic [Lanes-1:0]                  shared;
    logic [Lanes-1:0][WordOffsetW-1:0] word;
    lmem_rsp_t                         rsp;
  } lexp_t;

  // Error log record
  typedef struct packed {
    err_kind_e      kind;
    logic [SmW-1:0] sm;
    logic [SmW-1:0] source;
    logic [17:0]    offset;
  } err_rec_t;

  typedef struct packed {
    logic        valid;
    logic        overflow;
    err_rec_t    rec;
    logic [15:0] count;
    logic [15:0] ce_count;
  } err_log_t;

  // Memory images and fault state
  logic [31:0] mem[Sms][MemWords];
  logic [1:0] fault[Sms][MemWords];
  bit inject_armed;
  bit inject_double;
  int unsigned inject_sm;

  // Words that several SMs write without ordering
  bit shared_word[longint unsigned];
  logic [31:0] shared_seen[longint unsigned][$];
  logic [31:0] shared_last[longint unsigned][int unsigned];

  // Launch registers and live node state
  logic [31:0] block_cfg[MaxSms];
  logic [31:0] rank_map0[MaxSms];
  logic [31:0] rank_map1[MaxSms];
  node_cfg_t node[MaxSms];
  logic [31:0] launch_status;
  logic [4:0] remote_share;

  // Error log, with every event since the last clear
  err_log_t err_log;
  err_rec_t err_events[$];
  bit err_serial;

  int unsigned model_errors;

  // First posted error of each SM not yet reported by a release
  status_e posted_status[MaxSms];

  // Units modelled as built; a test may clear one to model a build without it
  bit txbar_built = 1'b1;
  bit bulk_built = 1'b1;

  // Barrier waits per SM and warp: parked, or released with the status of their completion
  typedef struct packed {
    logic               parked;
    logic               released;
    logic [OffsetW-1:0] offset;
    logic               phase;
    status_e            status;
  } waiter_t;

  waiter_t waiter[Sms][Warps];

  // Wake beats seen on the response ports, for the tests that check how waits were grouped
  typedef struct packed {
    logic [SmW-1:0]   sm;
    logic [Warps-1:0] mask;
    status_e          status;
    logic [63:0]      cycle;
  } wake_t;

  wake_t wake_log[$];

  localparam logic [1:0] FaultNone = 2'd0;
  localparam logic [1:0] FaultCorrected = 2'd1;
  localparam logic [1:0] FaultUncorrected = 2'd2;

  // Reset the whole model as the block resets
  function automatic void ref_reset();
    for (int sm = 0; sm < Sms; sm++) begin
      for (int w = 0; w < MemWords; w++) begin
        mem[sm][w]   = '0;
        fault[sm][w] = FaultNone;
      end
    end
    for (int sm = 0; sm < Sms; sm++) begin
      for (int w = 0; w < Warps; w++) waiter[sm][w] = '0;
    end
    wake_log.delete();
    for (int sm = 0; sm < MaxSms; sm++) begin
      block_cfg[sm] = '0;
      rank_map0[sm] = '0;
      rank_map1[sm] = '0;
      node[sm]      = '0;
    end
    shared_word.delete();
    shared_seen.delete();
    shared_last.delete();
    inject_armed  = 1'b0;
    inject_double = 1'b0;
    inject_sm     = 0;
    launch_status = '0;
    remote_share  = 5'd4;
    err_log       = '0;
    err_events.delete();
    err_serial = 1'b1;
    for (int sm = 0; sm < MaxSms; sm++) posted_status[sm] = StOk;
  endfunction

  function automatic void note_posted(int unsigned sm, status_e status);
    if (posted_status[sm] == StOk) posted_status[sm] = status;
  endfunction

  function automatic longint unsigned word_key(int unsigned sm, int unsigned word);
    return longint'(sm) * MemWords + word;
  endfunction

  // Error log
  function automatic void ref_log(err_kind_e kind, int unsigned sm, int unsigned source,
                                  int unsigned offset);
    err_rec_t rec;
    rec.kind   = kind;
    rec.sm     = SmW'(sm);
    rec.source = SmW'(source);
    rec.offset = 18'(offset);
    err_events.push_back(rec);
    if (kind == ErrCorrected && err_log.ce_count != 16'hffff) err_log.ce_count++;
    if (!err_log.valid) begin
      err_log.valid = 1'b1;
      err_log.rec   = rec;
    end else begin
      if (kind == ErrUncorrected && err_log.rec.kind == ErrCorrected) err_log.rec = rec;
      if (err_log.count != 16'hffff) err_log.count++;
      err_log.overflow = 1'b1;
    end
  endfunction

  function automatic void ref_log_clear();
    err_log = '0;
    err_events.delete();
    err_serial = 1'b1;
  endfunction

  // Watchdog: item classes, the record of an expired item and the cycles in which it is logged
  typedef enum int {
    WatchTracker = 0,
    WatchCopy = 1,
    WatchFence = 2,
    WatchExit = 3,
    WatchWait = 4
  } watch_class_e;

  localparam int unsigned WatchPeriod = 512;
  localparam int unsigned WatchShowCycles = 4;

  function automatic err_rec_t watchdog_record(int unsigned sm, watch_class_e item,
                                               int unsigned index);
    err_rec_t rec;
    rec.kind   = ErrWatchdog;
    rec.sm     = SmW'(sm);
    rec.source = SmW'(sm);
    rec.offset = 18'((int'(item) << 8) | (index & 'h7f));
    return rec;
  endfunction

  // An item started in cycle start is logged from start + L and seen in the registers by
  // start + 1.5 L + 4, where L is 1024 cycles per unit of the limit field
  function automatic void watchdog_window(longint unsigned start, int unsigned limit,
                                          output longint unsigned first,
                                          output longint unsigned last);
    first = start + 2 * WatchPeriod * limit;
    last  = start + 3 * WatchPeriod * limit + WatchShowCycles;
  endfunction

  function automatic void ref_log_watchdog(int unsigned sm, watch_class_e item,
                                           int unsigned index);
    err_rec_t rec = watchdog_record(sm, item, index);
    ref_log(ErrWatchdog, sm, sm, rec.offset);
  endfunction

  // Origin of every written value, kept only when diagnosing
  bit trace_writes;
  string write_origin[logic [31:0]];

  // Bank access with fault effects
  function automatic void bank_write(int unsigned sm, int unsigned word, logic [31:0] value);
    if (trace_writes) write_origin[value] = $sformatf("SM %0d word %0d", sm, word);
    mem[sm][word]   = value;
    fault[sm][word] = FaultNone;
    if (Cfg.ecc && inject_armed && inject_sm == sm) begin
      fault[sm][word] = inject_double ? FaultUncorrected : FaultCorrected;
      inject_armed = 1'b0;
    end
  endfunction

  // Read a word for an access; returns 1 when the word is poisoned
  function automatic bit bank_read(int unsigned sm, int unsigned word, int unsigned source,
                                   output logic [31:0] value);
    value = mem[sm][word];
    if (fault[sm][word] == FaultCorrected) begin
      ref_log(ErrCorrected, sm, source, word * 4);
      bank_write(sm, word, mem[sm][word]);
    end else if (fault[sm][word] == FaultUncorrected) begin
      ref_log(ErrUncorrected, sm, source, word * 4);
      value = '0;
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // Unordered words: every write is recorded, reads accept any recorded value
  function automatic void ref_share_word(int unsigned sm, int unsigned word);
    longint unsigned key = word_key(sm, word);
    if (!shared_word.exists(key)) begin
      shared_word[key] = 1'b1;
      shared_seen[key].push_back(mem[sm][word]);
    end
  endfunction

  // End unordered use of a word once its test has checked the outcome
  function automatic void ref_unshare_word(int unsigned sm, int unsigned word, logic [31:0] value);
    longint unsigned key = word_key(sm, word);
    shared_word.delete(key);
    shared_seen.delete(key);
    shared_last.delete(key);
    mem[sm][word] = value;
  endfunction

  function automatic bit is_shared(int unsigned sm, int unsigned word);
    return shared_word.exists(word_key(sm, word));
  endfunction

  function automatic void shared_write(int unsigned sm, int unsigned word, int unsigned writer,
                                       logic [31:0] value);
    longint unsigned key = word_key(sm, word);
    shared_seen[key].push_back(value);
    shared_last[key][writer] = value;
  endfunction

  function automatic bit shared_read_ok(int unsigned sm, int unsigned word, logic [31:0] value);
    longint unsigned key = word_key(sm, word);
    foreach (shared_seen[key][i]) if (shared_seen[key][i] == value) return 1'b1;
    return 1'b0;
  endfunction

  // Where else a value was written, for diagnosing a failed read
  function automatic string shared_origin(logic [31:0] value);
    string where = "";
    foreach (shared_seen[key]) begin
      foreach (shared_seen[key][i]) begin
        if (shared_seen[key][i] == value) begin
          where = {
            where, $sformatf(" SM %0d word %0d write %0d", key / MemWords, key % MemWords, i)
          };
        end
      end
    end
    for (int sm = 0; sm < Sms; sm++) begin
      for (int w = 0; w < MemWords; w++) begin
        if (mem[sm][w] == value && value != 0)
          where = {where, $sformatf(" image SM %0d word %0d", sm, w)};
      end
    end
    if (write_origin.exists(value)) where = {where, " last written to ", write_origin[value]};
    return (where == "") ? " nowhere" : where;
  endfunction

  // A shared word at rest holds the last value of one of its writers
  function automatic bit shared_final_ok(int unsigned sm, int unsigned word, logic [31:0] value);
    longint unsigned key = word_key(sm, word);
    if (!shared_last.exists(key)) return value == shared_seen[key][0];
    foreach (shared_last[key][writer]) if (shared_last[key][writer] == value) return 1'b1;
    return 1'b0;
  endfunction

  // Register shadows for the launch registers
  function automatic logic [31:0] merge_strb(logic [31:0] old, logic [31:0] value,
                                             logic [3:0] strb);
    logic [31:0] result = old;
    for (int b = 0; b < 4; b++) if (strb[b]) result[8*b+:8] = value[8*b+:8];
    return result;
  endfunction

  // Launch as the control unit decides it
  function automatic void ref_launch(logic [7:0] cluster);
    int offender = -1;
    bit marked = 1'b0;
    for (int sm = 0; sm < Sms; sm++) begin
      bit member = block_cfg[sm][31] && block_cfg[sm][7:0] == cluster;
      if (member) marked = 1'b1;
      if ((node[sm].live && node[sm].cluster == cluster) || (member && node[sm].live)) begin
        if (offender < 0) offender = sm;
      end
    end
    if (!marked && offender < 0) offender = 0;
    if (offender >= 0) begin
      launch_status = {16'h0, cluster, 8'h2};
      ref_log(ErrLaunch, offender, 0, cluster);
      return;
    end
    for (int sm = 0; sm < Sms; sm++) begin
      if (block_cfg[sm][31] && block_cfg[sm][7:0] == cluster) begin
        node[sm].live    = 1'b1;
        node[sm].cluster = block_cfg[sm][7:0];
        node[sm].rank    = block_cfg[sm][11:8];
        node[sm].size    = block_cfg[sm][16:12];
        node[sm].warps   = block_cfg[sm][23:17];
        for (int r = 0; r < 8; r++) begin
          node[sm].rank_map[r]   = rank_map0[sm][4*r+:4];
          node[sm].rank_map[r+8] = rank_map1[sm][4*r+:4];
        end
        block_cfg[sm][31] = 1'b0;
      end
    end
    launch_status = {16'h0, cluster, 8'h1};
  endfunction

  // Beat counts
  function automatic int unsigned data_beats(op_e op, amo_e amo, logic [2:0] size);
    if (op == OpStore) return (size <= 2) ? 1 : (size == 3) ? 2 : 4;
    if (op == OpAtomic) begin
      if (amo == AmoCas) return (size == 3) ? 4 : 2;
      return (size == 3) ? 2 : 1;
    end
    return 0;
  endfunction

  function automatic int unsigned response_beats(op_e op, logic [2:0] size);
    if (op == OpLoad) return (size <= 2) ? 1 : (size == 3) ? 2 : 4;
    if (op == OpAtomic) return (size == 3) ? 2 : 1;
    if (op inside {OpStore, OpTxbarExpect, OpTxbarArrive}) return 0;
    return 1;
  endfunction

  // Rank, range and alignment of one cluster address
  function automatic status_e address_check(int unsigned sm, logic [AddrW-1:0] addr,
                                            int unsigned bytes);
    int unsigned rank = addr[AddrW-1-:RankW];
    int unsigned offset = addr[OffsetW-1:0];
    if (rank >= node[sm].size) return StRank;
    if (offset + bytes > MemBytes) return StRange;
    if (offset % bytes != 0) return StAlign;
    return StOk;
  endfunction

  // Issue checks of one lane, in the order the specification gives
  function automatic status_e issue_check(int unsigned sm, instr_t in, int unsigned lane);
    int unsigned bytes = 1 << in.size;
    int unsigned rank = in.lane_addr[lane][AddrW-1-:RankW];
    int unsigned offset = in.lane_addr[lane][OffsetW-1:0];
    if (in.op == OpAtomic && amo_is_fp(in.amo) && (in.size == 3 || !Cfg.fpamo)) begin
      return StUnsupported;
    end
    if (rank >= node[sm].size) return StRank;
    if (offset + bytes > MemBytes) return StRange;
    if (in.op == OpStore && in.txbar_en && in.txbar + 8 > MemBytes) return StRange;
    if (offset % bytes != 0) return StAlign;
    if (in.op == OpStore && in.txbar_en && in.txbar % 8 != 0) return StAlign;
    return StOk;
  endfunction

  function automatic bit target_serves(int unsigned sm, int unsigned phys);
    return node[phys].live && node[phys].cluster == node[sm].cluster;
  endfunction


  // Transaction barrier word: pending bytes 31:0, pending arrivals 47:32, count 62:48, phase 63
  function automatic logic [63:0] barrier_value(bit phase, int unsigned count,
                                                int unsigned arrivals, int bytes);
    return {phase, 15'(count), 16'(arrivals), 32'(bytes)};
  endfunction

  function automatic logic [63:0] barrier_image(int unsigned sm, int unsigned offset);
    return {mem[sm][offset/4+1], mem[sm][offset/4]};
  endfunction

  // Release every warp parked on one barrier
  function automatic void barrier_wake(int unsigned sm, int unsigned offset, status_e status);
    for (int w = 0; w < Warps; w++) begin
      if (waiter[sm][w].parked && waiter[sm][w].offset == OffsetW'(offset)) begin
        waiter[sm][w].parked   = 1'b0;
        waiter[sm][w].released = 1'b1;
        waiter[sm][w].status   = status;
      end
    end
  endfunction

  // One indivisible update at the owner; a poisoned barrier is left as it is and wakes its waiters
  function automatic void barrier_update(int unsigned sm, int unsigned offset, int unsigned source,
                                         logic [31:0] bytes, int unsigned arrivals);
    logic [31:0] low;
    logic [31:0] high;
    bit poison;
    bit flip;
    poison = bank_read(sm, offset / 4, source, low);
    poison |= bank_read(sm, offset / 4 + 1, source, high);
    if (poison) begin
      barrier_wake(sm, offset, StPoison);
      return;
    end
    low = low + bytes;
    high[15:0] = high[15:0] - 16'(arrivals);
    flip = (high[15:0] == 16'h0 && low == 32'h0);
    if (flip) begin
      high[31]   = ~high[31];
      high[15:0] = {1'b0, high[30:16]};
    end
    bank_write(sm, offset / 4, low);
    bank_write(sm, offset / 4 + 1, high);
    if (flip) barrier_wake(sm, offset, StOk);
  endfunction

  // Floating point, rounded here from double precision to nearest even
  function automatic real pow2(int k);
    return $bitstoreal({1'b0, 11'(k + 1023), 52'h0});
  endfunction

  function automatic real fp_to_real(logic [31:0] bits, int ebits, int mbits);
    int unsigned bias = (1 << (ebits - 1)) - 1;
    logic sign = bits[ebits+mbits];
    int unsigned exponent = (bits >> mbits) & ((1 << ebits) - 1);
    longint unsigned mantissa = bits & ((1 << mbits) - 1);
    real value;
    if (exponent == 0) value = real'(mantissa) * pow2(1 - int'(bias) - mbits);
    else value = real'(mantissa + (64'd1 << mbits)) * pow2(int'(exponent) - int'(bias) - mbits);
    return sign ? -value : value;
  endfunction

  function automatic logic [31:0] real_to_fp(real x, int ebits, int mbits);
    logic [63:0] bits = $realtobits(x);
    logic sign = bits[63];
    int exponent = int'(bits[62:52]) - 1023;
    longint unsigned significand = {12'h001, bits[51:0]};
    int bias = (1 << (ebits - 1)) - 1;
    int emin = 1 - bias;
    int shift;
    longint unsigned kept;
    bit round_bit;
    bit sticky;
    logic [31:0] sign_bits = 32'(sign) << (ebits + mbits);
    if (bits[62:0] == '0) return sign_bits;
    shift = 52 - mbits + ((exponent < emin) ? emin - exponent : 0);
    if (shift > 60) shift = 60;
    kept = significand >> shift;
    round_bit = significand[shift-1];
    sticky = (significand & ((64'd1 << (shift - 1)) - 1)) != 0;
    if (round_bit && (sticky || kept[0])) kept++;
    if (exponent >= emin) begin
      if ((kept >> (mbits + 1)) != 0) begin
        kept >>= 1;
        exponent++;
      end
      if (exponent + bias >= (1 << ebits) - 1) return sign_bits | (((1 << ebits) - 1) << mbits);
      return sign_bits | (32'(exponent + bias) << mbits) | 32'(kept & ((64'd1 << mbits) - 1));
    end
    return sign_bits | 32'(kept);
  endfunction

  function automatic bit fp_is_nan(logic [31:0] bits, int ebits, int mbits);
    return ((bits >> mbits) & ((1 << ebits) - 1)) == (1 << ebits) - 1 &&
        (bits & ((1 << mbits) - 1)) != 0;
  endfunction

  function automatic bit fp_is_inf(logic [31:0] bits, int ebits, int mbits);
    return ((bits >> mbits) & ((1 << ebits) - 1)) == (1 << ebits) - 1 &&
        (bits & ((1 << mbits) - 1)) == 0;
  endfunction

  function automatic logic [31:0] fp_add(logic [31:0] a, logic [31:0] b, int ebits, int mbits,
                                         logic [31:0] nan);
    int unsigned sign_pos = ebits + mbits;
    if (fp_is_nan(a, ebits, mbits) || fp_is_nan(b, ebits, mbits)) return nan;
    if (fp_is_inf(a, ebits, mbits) && fp_is_inf(b, ebits, mbits)) begin
      return (a[sign_pos] == b[sign_pos]) ? a : nan;
    end
    if (fp_is_inf(a, ebits, mbits)) return a;
    if (fp_is_inf(b, ebits, mbits)) return b;
    return real_to_fp(fp_to_real(a, ebits, mbits) + fp_to_real(b, ebits, mbits), ebits, mbits);
  endfunction

  // Order binary32 values as unsigned keys, with -0 below +0
  function automatic logic [31:0] fp_order_key(logic [31:0] bits);
    return bits[31] ? ~bits : (bits | 32'h8000_0000);
  endfunction

  function automatic logic [31:0] fp_minmax(logic [31:0] a, logic [31:0] b, bit max);
    bit a_less;
    if (fp_is_nan(a, 8, 23) && fp_is_nan(b, 8, 23)) return 32'h7fc0_0000;
    if (fp_is_nan(a, 8, 23)) return b;
    if (fp_is_nan(b, 8, 23)) return a;
    a_less = fp_order_key(a) < fp_order_key(b);
    return (a_less != max) ? a : b;
  endfunction

  // One atomic function on a 32-bit or 64-bit word
  function automatic logic [63:0] amo_result(amo_e amo, bit wide, logic [63:0] old,
                                             logic [63:0] operand, logic [63:0] compare);
    logic [63:0] result;
    int unsigned width = wide ? 64 : 32;
    logic [63:0] mask = wide ? '1 : 64'hffff_ffff;
    logic signed [63:0] so = wide ? $signed(old) : 64'($signed(old[31:0]));
    logic signed [63:0] sp = wide ? $signed(operand) : 64'($signed(operand[31:0]));
    old &= mask;
    operand &= mask;
    compare &= mask;
    case (amo)
      AmoAdd:  result = old + operand;
      AmoMinS: result = (so < sp) ? old : operand;
      AmoMaxS: result = (so > sp) ? old : operand;
      AmoMinU: result = (old < operand) ? old : operand;
      AmoMaxU: result = (old > operand) ? old : operand;
      AmoAnd:  result = old & operand;
      AmoOr:   result = old | operand;
      AmoXor:  result = old ^ operand;
      AmoExch: result = operand;
      AmoCas:  result = (old == compare) ? operand : old;
      AmoFAdd: result = 64'(fp_add(old[31:0], operand[31:0], 8, 23, 32'h7fc0_0000));
      AmoFMin: result = 64'(fp_minmax(old[31:0], operand[31:0], 1'b0));
      AmoFMax: result = 64'(fp_minmax(old[31:0], operand[31:0], 1'b1));
      AmoHAdd2: begin
        result[15:0]  = 16'(fp_add(32'(old[15:0]), 32'(operand[15:0]), 5, 10, 32'h7e00));
        result[31:16] = 16'(fp_add(32'(old[31:16]), 32'(operand[31:16]), 5, 10, 32'h7e00));
        result[63:32] = '0;
      end
      AmoBAdd2: begin
        result[15:0]  = 16'(fp_add(32'(old[15:0]), 32'(operand[15:0]), 8, 7, 32'h7fc0));
        result[31:16] = 16'(fp_add(32'(old[31:16]), 32'(operand[31:16]), 8, 7, 32'h7fc0));
        result[63:32] = '0;
      end
      default: result = old;
    endcase
    return result & mask;
  endfunction

  // Expected status of a response: the lowest failing lane
  function automatic status_e first_status(status_e [Lanes-1:0] lane_status,
                                           logic [Lanes-1:0] active);
    for (int l = 0; l < Lanes; l++) if (active[l] && lane_status[l] != StOk) return lane_status[l];
    return StOk;
  endfunction

  // Load: each passing lane reads its bytes; a flit to a node that does not serve fails whole
  function automatic void do_load(int unsigned sm, instr_t in, ref wexp_t exp);
    int unsigned bytes = 1 << in.size;
    int unsigned words = (bytes + 3) / 4;
    longint unsigned flit_seen[longint unsigned];
    logic [31:0] read_value[longint unsigned];
    bit read_poison[longint unsigned];
    for (int l = 0; l < Lanes; l++) begin
      int unsigned rank;
      int unsigned offset;
      int unsigned phys;
      bit poison = 1'b0;
      logic [127:0] value = '0;
      if (!in.active[l]) continue;
      exp.lane_status[l] = issue_check(sm, in, l);
      if (exp.lane_status[l] != StOk) continue;
      rank = in.lane_addr[l][AddrW-1-:RankW];
      offset = in.lane_addr[l][OffsetW-1:0];
      phys = node[sm].rank_map[rank];
      exp.phys[l] = SmW'(phys);
      exp.offset[l] = OffsetW'(offset);
      if (!target_serves(sm, phys)) begin
        longint unsigned flit = longint'(phys) * 65536 + offset / 32;
        if (!flit_seen.exists(flit)) begin
          flit_seen[flit] = 1;
          ref_log(ErrExited, phys, sm, (offset / 32) * 32);
        end
        exp.lane_status[l] = StExited;
        continue;
      end
      for (int w = 0; w < words; w++) begin
        int unsigned word = offset / 4 + w;
        longint unsigned key = word_key(phys, word);
        logic [31:0] word_value;
        if (!read_value.exists(key)) begin
          read_poison[key] = bank_read(phys, word, sm, word_value);
          read_value[key]  = word_value;
        end
        if (is_shared(phys, word)) exp.shared[l] = 1'b1;
        poison |= read_poison[key];
        value[32*w+:32] = read_value[key];
      end
      if (poison) begin
        exp.lane_status[l] = StPoison;
        continue;
      end
      if (bytes < 4) value = (value >> (8 * (offset % 4))) & ((128'd1 << (8 * bytes)) - 1);
      for (int b = 0; b < int'(exp.beats); b++) exp.data[b][l] = value[32*b+:32];
    end
  endfunction

  // Store: lanes in order, so the higher lane's byte wins
  function automatic void do_store(int unsigned sm, instr_t in);
    int unsigned bytes = 1 << in.size;
    int unsigned first_failing = 0;
    bit failing = 1'b0;
    status_e issue_status = StOk;
    status_e target_status = StOk;
    longint unsigned flit_seen[longint unsigned];
    logic [31:0] word_value[longint unsigned];
    logic [3:0] word_enable[longint unsigned];
    int unsigned counted[int unsigned];
    for (int l = 0; l < Lanes; l++) begin
      int unsigned rank;
      int unsigned offset;
      int unsigned phys;
      status_e status;
      if (!in.active[l]) continue;
      status = issue_check(sm, in, l);
      if (status != StOk) begin
        if (!failing) begin
          first_failing = in.lane_addr[l][OffsetW-1:0];
          issue_status  = status;
        end
        failing = 1'b1;
        continue;
      end
      rank   = in.lane_addr[l][AddrW-1-:RankW];
      offset = in.lane_addr[l][OffsetW-1:0];
      phys   = node[sm].rank_map[rank];
      if (!target_serves(sm, phys)) begin
        longint unsigned flit = longint'(phys) * 65536 + offset / 32;
        if (!flit_seen.exists(flit)) begin
          flit_seen[flit] = 1;
          ref_log(ErrExited, phys, sm, (offset / 32) * 32);
          ref_log(ErrPosted, sm, phys, (offset / 32) * 32);
          if (target_status == StOk) target_status = StExited;
        end
        continue;
      end
      if (in.txbar_en && !txbar_built) begin
        longint unsigned flit = longint'(phys) * 65536 + offset / 32;
        if (!flit_seen.exists(flit)) begin
          flit_seen[flit] = 1;
          ref_log(ErrPosted, sm, phys, (offset / 32) * 32);
          if (target_status == StOk) target_status = StUnsupported;
        end
      end
      for (int b = 0; b < int'(bytes); b++) begin
        int unsigned byte_offset = offset + b;
        longint unsigned key = word_key(phys, byte_offset / 4);
        logic [7:0] value = in.data[b/4][l][8*(b%4)+:8];
        if (!word_value.exists(key)) begin
          word_value[key]  = '0;
          word_enable[key] = '0;
        end
        word_value[key][8*(byte_offset%4)+:8] = value;
        word_enable[key][byte_offset%4] = 1'b1;
      end
    end
    if (failing) ref_log(ErrPosted, sm, sm, first_failing);
    if (failing) note_posted(sm, issue_status);
    if (target_status != StOk) note_posted(sm, target_status);
    foreach (word_value[key]) begin
      int unsigned phys = key / MemWords;
      int unsigned word = key % MemWords;
      logic [31:0] merged = mem[phys][word];
      if (word_enable[key] != 4'hf) begin
        logic [31:0] old;
        if (bank_read(phys, word, sm, old)) continue;
        merged = old;
      end
      for (int b = 0; b < 4; b++) if (word_enable[key][b]) merged[8*b+:8] = word_value[key][8*b+:8];
      if (is_shared(phys, word)) shared_write(phys, word, sm, merged);
      bank_write(phys, word, merged);
      if (!counted.exists(phys)) counted[phys] = 0;
      counted[phys] += $countones(word_enable[key]);
    end

    // Count the written bytes into each destination's barrier once the data is in
    if (in.txbar_en && txbar_built) begin
      foreach (counted[phys]) barrier_update(phys, in.txbar, sm, -counted[phys], 0);
    end
  endfunction

  // Atomic: lanes in order, each returns the value it found
  function automatic void do_atomic(int unsigned sm, instr_t in, ref wexp_t exp);
    bit wide = (in.size == 3);
    int unsigned group_flits[longint unsigned];
    int unsigned word_uses[longint unsigned];
    for (int l = 0; l < Lanes; l++) begin
      int unsigned rank;
      int unsigned offset;
      int unsigned phys;
      int unsigned word;
      logic [63:0] old = '0;
      logic [63:0] operand;
      logic [63:0] compare;
      logic [63:0] result;
      bit poison = 1'b0;
      if (!in.active[l]) continue;
      exp.lane_status[l] = issue_check(sm, in, l);
      if (exp.lane_status[l] != StOk) continue;
      rank = in.lane_addr[l][AddrW-1-:RankW];
      offset = in.lane_addr[l][OffsetW-1:0];
      phys = node[sm].rank_map[rank];
      word = offset / 4;
      exp.phys[l] = SmW'(phys);
      exp.offset[l] = OffsetW'(offset);
      if (!target_serves(sm, phys)) begin
        // Lanes on one word travel in separate flits, so a group needs as many flits as its
        // busiest word has lanes
        longint unsigned group = longint'(phys) * 65536 + offset / 32;
        longint unsigned unit = word_key(phys, offset / (wide ? 8 : 4));
        if (in.amo == AmoCas) group = longint'(phys) * 65536 + offset / 16 + 32768;
        if (!group_flits.exists(group)) group_flits[group] = 0;
        if (!word_uses.exists(unit)) word_uses[unit] = 0;
        word_uses[unit]++;
        if (word_uses[unit] > group_flits[group]) begin
          group_flits[group]++;
          ref_log(ErrExited, phys, sm, (offset / 32) * 32);
        end
        exp.lane_status[l] = StExited;
        continue;
      end
      for (int w = 0; w < (wide ? 2 : 1); w++) begin
        logic [31:0] value;
        poison |= bank_read(phys, word + w, sm, value);
        old[32*w+:32] = value;
        if (is_shared(phys, word + w)) exp.shared[l] = 1'b1;
      end
      if (poison) begin
        exp.lane_status[l] = StPoison;
        continue;
      end
      if (in.amo == AmoCas) begin
        compare = wide ? {in.data[1][l], in.data[0][l]} : 64'(in.data[0][l]);
        operand = wide ? {in.data[3][l], in.data[2][l]} : 64'(in.data[1][l]);
      end else begin
        compare = '0;
        operand = wide ? {in.data[1][l], in.data[0][l]} : 64'(in.data[0][l]);
      end
      result = amo_result(in.amo, wide, old, operand, compare);
      if (in.amo != AmoCas || result != old) begin
        for (int w = 0; w < (wide ? 2 : 1); w++) begin
          if (is_shared(phys, word + w)) shared_write(phys, word + w, sm, result[32*w+:32]);
          bank_write(phys, word + w, result[32*w+:32]);
        end
      end
      exp.data[0][l] = old[31:0];
      if (wide) exp.data[1][l] = old[63:32];
    end
  endfunction

  // Posted barrier operation, checked like one 8-byte lane
  function automatic void do_barrier_update(int unsigned sm, instr_t in);
    status_e status = address_check(sm, in.addr, 8);
    int unsigned offset = in.addr[OffsetW-1:0];
    int unsigned phys;
    if (status != StOk) begin
      ref_log(ErrPosted, sm, sm, offset);
      note_posted(sm, status);
      return;
    end
    phys = node[sm].rank_map[in.addr[AddrW-1-:RankW]];
    if (!target_serves(sm, phys)) begin
      ref_log(ErrExited, phys, sm, (offset / 32) * 32);
      ref_log(ErrPosted, sm, phys, (offset / 32) * 32);
      note_posted(sm, StExited);
      return;
    end
    if (!txbar_built) begin
      ref_log(ErrPosted, sm, phys, (offset / 32) * 32);
      note_posted(sm, StUnsupported);
      return;
    end
    barrier_update(phys, offset, sm, (in.op == OpTxbarExpect) ? in.bytes : 32'h0, 1);
  endfunction

  // Wait on a barrier in the SM's own memory: at once, or parked until a flip or poison
  function automatic status_e do_wait(int unsigned sm, instr_t in);
    int unsigned offset = in.addr[OffsetW-1:0];
    waiter_t entry = '0;
    entry.offset = OffsetW'(offset);
    entry.phase  = in.phase;
    entry.status = StOk;
    if (offset + 8 > MemBytes) begin
      entry.status = StRange;
    end else if (offset % 8 != 0) begin
      entry.status = StAlign;
    end else begin
      logic [31:0] low;
      logic [31:0] high;
      bit poison = bank_read(sm, offset / 4, sm, low);
      poison |= bank_read(sm, offset / 4 + 1, sm, high);
      if (poison) begin
        entry.status = StPoison;
        barrier_wake(sm, offset, StPoison);
      end else if (high[31] == in.phase) begin
        entry.parked = 1'b1;
      end
    end
    entry.released = !entry.parked;
    waiter[sm][in.warp] = entry;
    return entry.status;
  endfunction

  // Bulk copy arguments, in the order the specification checks them
  function automatic status_e bulk_check(int unsigned sm, instr_t in);
    longint unsigned source = in.source_offset;
    longint unsigned destination = in.addr[OffsetW-1:0];
    longint unsigned size = in.bytes;
    if ($countones(in.rank_mask) > 1 && !Cfg.mcast) return StUnsupported;
    if (in.rank_mask == '0 || size == 0 || size > 65536 || source % 16 != 0 ||
        destination % 16 != 0 || size % 16 != 0 || (in.txbar_en && in.txbar % 8 != 0)) begin
      return StBulkArgs;
    end
    for (int r = 0; r < MaxSms; r++) if (in.rank_mask[r] && r >= node[sm].size) return StRank;
    if (source + size > MemBytes || destination + size > MemBytes ||
        (in.txbar_en && in.txbar + 8 > MemBytes)) begin
      return StRange;
    end
    return StOk;
  endfunction

  // Bulk copy as a memory-image update: the source as accepted lands in every destination
  function automatic status_e do_bulk(int unsigned sm, instr_t in);
    status_e status = bulk_check(sm, in);
    int unsigned source = in.source_offset;
    int unsigned destination = in.addr[OffsetW-1:0];
    int unsigned words = in.bytes / 4;
    logic [31:0] image[];
    bit poisoned = 1'b0;
    if (status != StOk) return status;

    // Read the source once; a poisoned word reads as zero and is sent as read
    image = new[words];
    for (int w = 0; w < words; w++) poisoned |= bank_read(sm, source / 4 + w, sm, image[w]);
    for (int r = 0; r < MaxSms; r++) begin
      int unsigned phys;
      if (!in.rank_mask[r]) continue;
      phys = node[sm].rank_map[r];
      if (!target_serves(sm, phys)) begin
        for (int sector = destination / 32; sector <= (destination + in.bytes - 1) / 32; sector++)
          ref_log(ErrExited, phys, sm, sector * 32);
        if (status == StOk) status = StExited;
        continue;
      end
      for (int w = 0; w < words; w++) begin
        int unsigned word = destination / 4 + w;
        if (is_shared(phys, word)) shared_write(phys, word, sm, image[w]);
        bank_write(phys, word, image[w]);
      end
      if (in.txbar_en) begin
        if (txbar_built) barrier_update(phys, in.txbar, sm, -in.bytes, 0);
        else if (status == StOk) status = StUnsupported;
      end
    end

    // Poison outranks every failure that an acknowledgment brings
    if (poisoned) status = StPoison;
    return status;
  endfunction

  // Apply an accepted warp instruction; returns 1 when it expects a response
  function automatic bit ref_issue(int unsigned sm, instr_t in, output wexp_t exp);
    exp        = '0;
    exp.op     = in.op;
    exp.warp   = in.warp;
    exp.beats  = 3'(response_beats(in.op, in.size));
    exp.active = in.active;
    case (in.op)
      OpLoad: do_load(sm, in, exp);
      OpStore: do_store(sm, in);
      OpAtomic: do_atomic(sm, in, exp);
      OpTxbarExpect, OpTxbarArrive: do_barrier_update(sm, in);
      OpTxbarWait: exp.status = txbar_built ? do_wait(sm, in) : StUnsupported;
      OpBulk: exp.status = bulk_built ? do_bulk(sm, in) : StUnsupported;
      OpFenceRel, OpCbarArrive: begin
        // A release reports the first posted error since the previous release
        exp.status = posted_status[sm];
        posted_status[sm] = StOk;
      end
      OpFenceAcq, OpCbarWait: exp.status = StOk;
      default: exp.status = StUnsupported;
    endcase

    // Loads and atomics report per lane; every other completion repeats its status in each lane
    if (in.op inside {OpLoad, OpAtomic}) begin
      exp.status = first_status(exp.lane_status, exp.active);
    end else begin
      exp.active = '1;
      for (int l = 0; l < Lanes; l++) exp.lane_status[l] = exp.status;
    end
    return exp.beats != 0;
  endfunction

  // Apply an accepted local request and give its expected response
  function automatic lexp_t ref_local(int unsigned sm, lmem_req_t req);
    lexp_t exp;
    bit failing = 1'b0;
    int unsigned first_failing = 0;
    logic [31:0] write_value[int unsigned];
    logic [3:0] write_enable[int unsigned];
    logic [31:0] read_value[int unsigned];
    bit read_poison[int unsigned];
    exp        = '0;
    exp.write  = req.write;
    exp.active = req.active;
    exp.word   = req.word;
    for (int l = 0; l < Lanes; l++) begin
      int unsigned word = req.word[l];
      if (!req.active[l]) begin
        if (trace_writes && req.write) begin
          write_origin[req.data[l]] =
              $sformatf("inactive lane %0d of a local write of SM %0d", l, sm);
        end
        continue;
      end
      if (word >= MemWords) begin
        exp.rsp.range_err[l] = 1'b1;
        if (!failing) first_failing = word * 4;
        failing = 1'b1;
        continue;
      end
      if (req.write) begin
        if (trace_writes && write_value.exists(word)) begin
          write_origin[write_value[word]] =
              $sformatf("local lane of SM %0d word %0d overridden by lane %0d", sm, word, l);
        end
        if (!write_value.exists(word)) begin
          write_value[word]  = '0;
          write_enable[word] = '0;
        end
        for (int b = 0; b < 4; b++) begin
          if (req.byte_en[l][b]) begin
            write_value[word][8*b+:8] = req.data[l][8*b+:8];
            write_enable[word][b] = 1'b1;
          end
        end
      end else begin
        logic [31:0] value;
        if (!read_value.exists(word)) begin
          read_poison[word] = bank_read(sm, word, sm, value);
          read_value[word]  = value;
        end
        if (is_shared(sm, word)) exp.shared[l] = 1'b1;
        if (read_poison[word]) exp.rsp.poison[l] = 1'b1;
        else exp.rsp.data[l] = read_value[word];
      end
    end
    if (failing) ref_log(ErrRange, sm, sm, first_failing);
    foreach (write_value[word]) begin
      logic [31:0] merged = mem[sm][word];
      if (write_enable[word] == 4'h0) continue;
      if (write_enable[word] != 4'hf) begin
        logic [31:0] old;
        if (bank_read(sm, word, sm, old)) begin
          for (int l = 0; l < Lanes; l++) begin
            if (req.active[l] && req.word[l] == word && req.byte_en[l] != 4'h0) begin
              exp.rsp.poison[l] = 1'b1;
            end
          end
          continue;
        end
        merged = old;
      end
      for (int b = 0; b < 4; b++)
      if (write_enable[word][b]) merged[8*b+:8] = write_value[word][8*b+:8];
      if (is_shared(sm, word)) shared_write(sm, word, Sms + sm, merged);
      bank_write(sm, word, merged);
    end
    return exp;
  endfunction

endpackage
