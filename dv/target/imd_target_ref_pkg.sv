// Target reference model

package imd_target_ref_pkg;

  import imd_pkg::*;

  import "DPI-C" function int unsigned imd_target_fp_ref(
    input int unsigned amo,
    input int unsigned old_value,
    input int unsigned operand
  );

  // Error state of a word after an injection
  typedef enum int {
    EccClean,
    EccSingle,
    EccDouble
  } ecc_e;

  // Memory image of the target
  bit [31:0] memory[];
  ecc_e ecc[];
  int corrected_reads;
  int uncorrectable_reads;

  function automatic void clear(int words);
    memory = new[words];
    ecc = new[words];
    foreach (memory[word]) begin
      memory[word] = '0;
      ecc[word] = EccClean;
    end
    corrected_reads = 0;
    uncorrectable_reads = 0;
  endfunction

  // Read one word; a single-bit error is corrected and later scrubbed
  function automatic void read_word(int word, output bit [31:0] data, output bit poison);
    poison = 1'b0;
    data   = memory[word];
    if (ecc[word] == EccDouble) begin
      poison = 1'b1;
      data   = '0;
      uncorrectable_reads++;
    end else if (ecc[word] == EccSingle) begin
      corrected_reads++;
      ecc[word] = EccClean;
    end
  endfunction

  // Write bytes of one word; a partial write over an uncorrectable word is lost
  function automatic void write_word(int word, bit [3:0] byte_en, bit [31:0] data,
                                     output bit poison);
    poison = 1'b0;
    if (byte_en == 4'hf) begin
      memory[word] = data;
      ecc[word] = EccClean;
    end else if (byte_en != '0) begin
      if (ecc[word] == EccDouble) begin
        poison = 1'b1;
        uncorrectable_reads++;
      end else begin
        if (ecc[word] == EccSingle) begin
          corrected_reads++;
        end
        for (int index = 0; index < 4; index++) begin
          if (byte_en[index]) begin
            memory[word][8*index+:8] = data[8*index+:8];
          end
        end
        ecc[word] = EccClean;
      end
    end
  endfunction

  // Integer atomic functions written from the instruction definitions
  function automatic void integer_amo(amo_e amo, bit wide, bit [63:0] old, bit [63:0] operand,
                                      bit [63:0] swap, output bit [63:0] result, output bit write);
    /*verilator no_inline_task*/
    longint signed          old_signed;
    longint signed          operand_signed;
    longint unsigned        old_unsigned;
    longint unsigned        operand_unsigned;
    bit              [63:0] mask;
    mask = wide ? '1 : 64'h0000_0000_ffff_ffff;
    old = old & mask;
    operand = operand & mask;
    swap = swap & mask;
    old_unsigned = old;
    operand_unsigned = operand;
    old_signed = wide ? longint'(old) : longint'(int'(old[31:0]));
    operand_signed = wide ? longint'(operand) : longint'(int'(operand[31:0]));
    write = 1'b1;
    case (amo)
      AmoAdd:  result = old + operand;
      AmoMinS: result = (old_signed < operand_signed) ? old : operand;
      AmoMaxS: result = (old_signed > operand_signed) ? old : operand;
      AmoMinU: result = (old_unsigned < operand_unsigned) ? old : operand;
      AmoMaxU: result = (old_unsigned > operand_unsigned) ? old : operand;
      AmoAnd:  result = old & operand;
      AmoOr:   result = old | operand;
      AmoXor:  result = old ^ operand;
      AmoExch: result = operand;
      AmoCas: begin
        write  = (old == operand);
        result = write ? swap : old;
      end
      default: begin
        write  = 1'b0;
        result = old;
      end
    endcase
    result = result & mask;
  endfunction

  // One atomic lane on a 32-bit word or an aligned 64-bit pair
  function automatic void atomic_lane(int word, amo_e amo, bit wide, bit [63:0] operand,
                                      bit [63:0] swap, output bit [63:0] old, output bit poison);
    bit [63:0] result;
    bit        write;
    int        count;
    count = wide ? 2 : 1;
    poison = 1'b0;
    old = '0;
    for (int index = 0; index < count; index++) begin
      old[32*index+:32] = memory[word+index];
      if (ecc[word+index] == EccDouble) begin
        poison = 1'b1;
      end
    end
    if (poison) begin
      uncorrectable_reads++;
      old = '0;
      return;
    end
    if (amo_is_fp(amo)) begin
      result = {32'h0, 32'(imd_target_fp_ref(int'(amo), old[31:0], operand[31:0]))};
      write  = 1'b1;
    end else begin
      integer_amo(amo, wide, old, operand, swap, result, write);
    end
    for (int index = 0; index < count; index++) begin
      if (ecc[word+index] == EccSingle) begin
        corrected_reads++;
        ecc[word+index] = EccClean;
      end
      if (write) begin
        memory[word+index] = result[32*index+:32];
      end
    end
  endfunction

  // The two serial orders of a 32-bit CAS and a store to one word, with the CAS's old value and
  // the word after both. The memory image is left as it was.
  function automatic void cas_store_orders(int word, bit [31:0] compare, bit [31:0] swap,
                                           bit [3:0] byte_en, bit [31:0] data,
                                           output bit [31:0] old_first, output bit [31:0] final_first,
                                           output bit [31:0] old_second,
                                           output bit [31:0] final_second);
    bit [31:0] saved_word;
    ecc_e      saved_ecc;
    int        saved_corrected;
    int        saved_uncorrectable;
    bit [63:0] old;
    bit        poison;
    saved_word = memory[word];
    saved_ecc = ecc[word];
    saved_corrected = corrected_reads;
    saved_uncorrectable = uncorrectable_reads;

    // CAS first, then the store
    atomic_lane(word, AmoCas, 1'b0, {32'h0, compare}, {32'h0, swap}, old, poison);
    write_word(word, byte_en, data, poison);
    old_first = old[31:0];
    final_first = memory[word];
    memory[word] = saved_word;
    ecc[word] = saved_ecc;

    // Store first, then the CAS
    write_word(word, byte_en, data, poison);
    atomic_lane(word, AmoCas, 1'b0, {32'h0, compare}, {32'h0, swap}, old, poison);
    old_second = old[31:0];
    final_second = memory[word];
    memory[word] = saved_word;
    ecc[word] = saved_ecc;
    corrected_reads = saved_corrected;
    uncorrectable_reads = saved_uncorrectable;
  endfunction

  // Transaction barriers: bytes in bits 31:0, pending arrivals in 47:32, arrival count in 62:48,
  // phase in 63, at an 8-byte aligned word pair
  bit parked[Warps];
  int parked_word[Warps];

  function automatic void clear_waiters();
    foreach (parked[warp]) begin
      parked[warp] = 1'b0;
      parked_word[warp] = -1;
    end
  endfunction

  // Warps parked on a barrier, released by a flip or a poisoned read of it
  function automatic bit [Warps-1:0] release_waiters(int word);
    bit [Warps-1:0] mask;
    mask = '0;
    foreach (parked[warp]) begin
      if (parked[warp] && parked_word[warp] == word) begin
        mask[warp] = 1'b1;
        parked[warp] = 1'b0;
      end
    end
    return mask;
  endfunction

  // Add bytes, take arrivals and flip the phase when both reach zero
  function automatic void barrier_update(int word, int bytes, int arrivals, output bit poison,
                                         output bit [Warps-1:0] woken);
    bit [63:0] value;
    int        pending_bytes;
    int        pending_arrivals;
    woken  = '0;
    poison = (ecc[word] == EccDouble) || (ecc[word+1] == EccDouble);
    if (poison) begin
      uncorrectable_reads++;
      woken = release_waiters(word);
      return;
    end
    for (int index = 0; index < 2; index++) begin
      if (ecc[word+index] == EccSingle) begin
        corrected_reads++;
        ecc[word+index] = EccClean;
      end
    end
    value = {memory[word+1], memory[word]};
    pending_bytes = int'(value[31:0]) + bytes;
    pending_arrivals = int'(value[47:32]) - arrivals;
    value[31:0] = 32'(pending_bytes);
    value[47:32] = 16'(pending_arrivals);
    if (value[31:0] == 0 && value[47:32] == 0) begin
      value[63] = !value[63];
      value[47:32] = {1'b0, value[62:48]};
      woken = release_waiters(word);
    end
    memory[word] = value[31:0];
    memory[word+1] = value[63:32];
  endfunction

  // A wait completes at once with its status, or parks
  function automatic void barrier_wait(int offset, bit phase, int warp, output bit done,
                                       output status_e status, output bit [Warps-1:0] woken);
    int word;
    done = 1'b1;
    woken = '0;
    status = StOk;
    word = offset / 4;
    if (offset / 8 >= memory.size() / 2) begin
      status = StRange;
      return;
    end
    if (offset % 8 != 0) begin
      status = StAlign;
      return;
    end
    if (ecc[word] == EccDouble || ecc[word+1] == EccDouble) begin
      uncorrectable_reads++;
      status = StPoison;
      woken = release_waiters(word);
      return;
    end
    for (int index = 0; index < 2; index++) begin
      if (ecc[word+index] == EccSingle) begin
        corrected_reads++;
        ecc[word+index] = EccClean;
      end
    end
    if (memory[word+1][31] != phase) begin
      return;
    end
    done = 1'b0;
    parked[warp] = 1'b1;
    parked_word[warp] = word;
  endfunction

endpackage
