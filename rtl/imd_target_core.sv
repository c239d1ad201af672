// Target bank ports, scrubs and error report

(* keep_hierarchy *)
module imd_target_core
  import imd_pkg::*;
  import imd_target_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault,
    parameter type aop_t = imd_target_pkg::aop_t,
    localparam int unsigned Banks = Cfg.banks,
    localparam int unsigned BankW = $clog2(Banks),
    localparam int unsigned RowW = WordOffsetW - BankW,
    localparam int unsigned CodeW = bank_word_bits(Cfg),
    localparam int unsigned ErrorsW = $clog2(2 * Banks + 1),
    localparam int unsigned Heads = 3
) (
    input  logic                                                clk,
    input  logic                                                rst_n,
    input  logic        [        SmW-1:0]                       node_id_i,
    input  ecc_inject_t                                         ecc_inject_i,
    output logic                                                ecc_inject_taken_o,
    output logic                                                init_done_o,
    output logic                                                init_ending_o,
    // Grants of this cycle
    input  logic                                                op_grant_i,
    input  aop_t                                                op_i,
    input  logic        [      Banks-1:0]                       op_read_banks_i,
    input  logic        [      Heads-1:0][Banks-1:0]            plain_grant_i,
    // What the plain requesters offer: ordered, bulk, local
    input  logic        [      Heads-1:0]                       plain_write_i,
    input  logic        [      Heads-1:0][Banks-1:0][ RowW-1:0] plain_rows_i,
    input  logic        [      Heads-1:0][Banks-1:0][CodeW-1:0] plain_code_i,
    input  logic        [        SmW-1:0]                       ordered_sm_i,
    // Bank port registers, driving the macros in the next cycle
    output logic        [      Banks-1:0]                       port_req_o,
    output logic        [      Banks-1:0]                       port_write_o,
    output logic        [      Banks-1:0][ RowW-1:0]            port_row_o,
    output logic        [      Banks-1:0][CodeW-1:0]            port_code_o,
    output logic        [      Banks-1:0]                       port_plain_read_o,
    output logic        [      Banks-1:0][  SmW-1:0]            port_sm_o,
    // Operation reading its banks
    output logic                                                enter_o,
    output aop_t                                                enter_op_o,
    output astage_t                                             enter_stage_o,
    // Scrub queue
    input  logic                                                scrub_push_i,
    input  logic        [WordOffsetW-1:0]                       scrub_word_i,
    output logic                                                scrub_valid_o,
    output aop_t                                                scrub_op_o,
    input  logic                                                scrub_grant_i,
    // Error events of the cycle
    input  err_event_t                                          read_uncorrectable_i,
    input  err_event_t                                          read_corrected_i,
    input  logic        [    ErrorsW-1:0]                       read_errors_i,
    input  logic        [    ErrorsW-1:0]                       read_corrected_count_i,
    input  err_event_t                                          atomic_event_i,
    input  logic        [            1:0]                       atomic_corrected_i,
    input  err_event_t  [      Heads-1:0]                       flit_reject_i,
    input  err_event_t                                          warp_reject_i,
    output err_report_t                                         err_o,
    output logic                                                idle_o
);

  localparam int unsigned Ordered = 0;
  localparam int unsigned Bulk = 1;
  localparam int unsigned Local = 2;
  localparam int unsigned Rows = bank_rows(Cfg);
  localparam int unsigned RowAddrW = $clog2(Rows);

  typedef logic [Banks-1:0] banks_t;

  // Sweep
  logic                                     init_done;
  logic                                     init_done_next;
  logic                                     init_done_copy;
  logic                                     idle;
  logic        [   RowAddrW-1:0]            sweep_row;
  logic        [      CodeW-1:0]            zero_code;

  // Port loading
  banks_t                                   load_req;
  banks_t                                   load_write;
  logic        [      Banks-1:0][ RowW-1:0] load_row;
  logic        [      Banks-1:0][CodeW-1:0] load_code;
  banks_t                                   load_plain_read;
  logic        [      Banks-1:0][  SmW-1:0] load_sm;
  banks_t                                   inject_bank;
  logic                                     inject;
  logic                                     inject_taken;

  // Scrubs
  logic        [        SmW-1:0]            scrub_sm;
  logic                                     scrub_push;
  logic                                     scrub_free;
  logic                                     scrub_waiting;
  logic                                     scrub_valid_next;
  logic                                     scrub_waiting_next;
  logic        [WordOffsetW-1:0]            scrub_next;
  logic        [WordOffsetW-1:0]            scrub_word;
  logic                                     enter_fp;

  // Errors
  err_event_t                               chosen_event;
  int unsigned                              event_count;
  int unsigned                              corrected_count;

  // Sweep every row of every bank to zero with good check bits
  if (Cfg.ecc) begin : g_zero_ecc
    logic [EccWordW-1:0] code;
    imd_secded_enc u_zero (
        .data_i('0),
        .code_o(code)
    );
    assign zero_code = CodeW'(code);
  end else begin : g_zero_plain
    assign zero_code = '0;
  end

  assign init_done_next = init_done || sweep_row == RowAddrW'(Rows - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done <= 1'b0;
      sweep_row <= '0;
    end else if (!init_done && sweep_row != RowAddrW'(Rows - 1)) begin
      sweep_row <= sweep_row + 1'b1;
    end else begin
      init_done <= init_done_next;
    end
  end

  // Drive the output from a copy of the flag, because the flag itself fans out to every bank,
  // and mark the last cycle of the sweep for the ports that must open with the flag
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done_copy <= 1'b0;
      init_ending_o  <= 1'b0;
    end else begin
      init_done_copy <= init_done_next;
      init_ending_o  <= !init_done && sweep_row == RowAddrW'(Rows - 2);
    end
  end

  assign init_done_o = init_done_copy;

  // Select what each bank does next cycle: sweep, operation read, then plain grants
  always_comb begin
    for (int bank = 0; bank < Banks; bank++) begin
      load_req[bank]        = 1'b0;
      load_write[bank]      = 1'b0;
      load_row[bank]        = RowW'(op_i.pair >> (BankW - 1));
      load_code[bank]       = plain_code_i[Local][bank];
      load_plain_read[bank] = 1'b0;
      load_sm[bank]         = node_id_i;
      if (!init_done) begin
        load_req[bank]   = 1'b1;
        load_write[bank] = 1'b1;
        load_row[bank]   = RowW'(sweep_row);
        load_code[bank]  = zero_code;
      end else if (op_read_banks_i[bank]) begin
        load_req[bank] = 1'b1;
      end else if (plain_grant_i[Ordered][bank]) begin
        load_req[bank]        = 1'b1;
        load_write[bank]      = plain_write_i[Ordered];
        load_row[bank]        = plain_rows_i[Ordered][bank];
        load_code[bank]       = plain_code_i[Ordered][bank];
        load_plain_read[bank] = !plain_write_i[Ordered];
        load_sm[bank]         = ordered_sm_i;
      end else if (plain_grant_i[Bulk][bank]) begin
        load_req[bank]   = 1'b1;
        load_write[bank] = 1'b1;
        load_row[bank]   = plain_rows_i[Bulk][bank];
        load_code[bank]  = plain_code_i[Bulk][bank];
      end else if (plain_grant_i[Local][bank]) begin
        load_req[bank]        = 1'b1;
        load_write[bank]      = plain_write_i[Local];
        load_row[bank]        = plain_rows_i[Local][bank];
        load_code[bank]       = plain_code_i[Local][bank];
        load_plain_read[bank] = !plain_write_i[Local];
      end
    end
  end

  // Pick the lowest bank with a plain write for an armed injection
  always_comb begin
    inject_bank = '0;
    for (int bank = Banks - 1; bank >= 0; bank--) begin
      if (load_req[bank] && load_write[bank]) begin
        inject_bank = '0;
        inject_bank[bank] = 1'b1;
      end
    end
  end

  // The control unit drops the arm one cycle after the pulse, so skip the cycles up to it
  assign inject = init_done && ecc_inject_i.armed && !inject_taken && !ecc_inject_taken_o
                  && (inject_bank != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_req_o         <= '0;
      port_plain_read_o  <= '0;
      inject_taken       <= 1'b0;
      ecc_inject_taken_o <= 1'b0;
    end else begin
      port_req_o         <= load_req;
      port_plain_read_o  <= load_plain_read;
      inject_taken       <= inject;
      ecc_inject_taken_o <= inject_taken;
    end
  end

  // Without ECC an injection is acknowledged and leaves the data alone
  always_ff @(posedge clk) begin
    for (int bank = 0; bank < Banks; bank++) begin
      logic [CodeW-1:0] flip;
      flip = (Cfg.ecc && inject && inject_bank[bank])
             ? CodeW'(ecc_inject_i.double_bit ? 2'b11 : 2'b01) : '0;
      port_write_o[bank] <= load_write[bank];
      port_row_o[bank]   <= load_row[bank];
      port_code_o[bank]  <= load_code[bank] ^ flip;
      port_sm_o[bank]    <= load_sm[bank];
    end
  end

  // Operation reading its banks
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enter_o <= 1'b0;
    end else begin
      enter_o <= op_grant_i;
    end
  end

  always_ff @(posedge clk) begin
    if (op_grant_i) begin
      enter_op_o <= op_i;
      enter_fp   <= (op_i.kind == AopAmo) && amo_is_fp(op_i.amo);
    end
  end

  always_comb begin
    enter_stage_o       = '0;
    enter_stage_o.valid = enter_o;
    enter_stage_o.fp    = enter_fp;
    enter_stage_o.pair  = enter_op_o.pair;
    enter_stage_o.words = enter_op_o.words;
  end

  // Scrub offer register and one waiting scrub behind it. A scrub that finds both full is
  // dropped, and the word is corrected again on its next read.
  assign scrub_push = scrub_push_i && !scrub_waiting;
  assign scrub_free = !scrub_valid_o || scrub_grant_i;
  assign scrub_valid_next = scrub_free ? (scrub_waiting || scrub_push) : 1'b1;
  assign scrub_waiting_next = !scrub_free && (scrub_waiting || scrub_push);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_valid_o <= 1'b0;
      scrub_waiting <= 1'b0;
    end else begin
      scrub_valid_o <= scrub_valid_next;
      scrub_waiting <= scrub_waiting_next;
    end
  end

  always_ff @(posedge clk) begin
    if (scrub_free) begin
      scrub_word <= scrub_waiting ? scrub_next : scrub_word_i;
    end
    if (scrub_push) begin
      scrub_next <= scrub_word_i;
    end
  end

  // Register the node id for the scrub offer, so no input reaches an output
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_sm <= '0;
    end else begin
      scrub_sm <= node_id_i;
    end
  end

  always_comb begin
    scrub_op_o        = '0;
    scrub_op_o.kind   = AopScrub;
    scrub_op_o.amo    = AmoAdd;
    scrub_op_o.pair   = PairW'(scrub_word >> 1);
    scrub_op_o.words  = scrub_word[0] ? 2'b10 : 2'b01;
    scrub_op_o.source = SrcScrub;
    scrub_op_o.sm     = scrub_sm;
  end

  // Report one error per cycle, the most severe first
  always_comb begin
    chosen_event = '0;
    if (read_uncorrectable_i.valid) begin
      chosen_event = read_uncorrectable_i;
    end else if (atomic_event_i.valid) begin
      chosen_event = atomic_event_i;
    end else if (read_corrected_i.valid) begin
      chosen_event = read_corrected_i;
    end else if (flit_reject_i[Ordered].valid) begin
      chosen_event = flit_reject_i[Ordered];
    end else if (flit_reject_i[Bulk].valid) begin
      chosen_event = flit_reject_i[Bulk];
    end else if (flit_reject_i[Local].valid) begin
      chosen_event = flit_reject_i[Local];
    end else if (warp_reject_i.valid) begin
      chosen_event = warp_reject_i;
    end
  end

  // Count every event of the cycle, so the log learns how many went unreported
  always_comb begin
    event_count = int'(read_errors_i) + int'(atomic_event_i.valid) + int'(atomic_event_i.second) +
        int'(flit_reject_i[Ordered].valid) + int'(flit_reject_i[Bulk].valid) +
        int'(flit_reject_i[Local].valid) + int'(warp_reject_i.valid);
  end

  // Count the corrected words of the cycle
  always_comb begin
    corrected_count = int'(read_corrected_count_i) + $countones(atomic_corrected_i);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_o <= '0;
    end else begin
      err_o <= '0;
      err_o.valid <= chosen_event.valid;
      err_o.kind <= chosen_event.kind;
      err_o.source <= chosen_event.source;
      err_o.offset <= chosen_event.offset;
      err_o.extra <= chosen_event.valid ? ErrExtraW'(event_count - 1) : '0;
      err_o.extra_ce <= chosen_event.valid ?
          ErrExtraW'(corrected_count - int'(chosen_event.kind == ErrCorrected)) : '0;
    end
  end

  // Register idle from the next state of the flags it covers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle <= 1'b0;
    end else begin
      idle <= init_done_next && load_req == '0 && !op_grant_i && !scrub_valid_next;
    end
  end

  assign idle_o = idle;

  // A second faulty word is counted before the event is chosen
  logic unused_second;
  assign unused_second = chosen_event.second;

`ifndef SYNTHESIS
  extra_only_with_report_a :
  assert property (@(posedge clk) disable iff (!rst_n) err_o.extra != '0 |-> err_o.valid);
  extra_fits_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   chosen_event.valid |-> event_count <= 2 ** ErrExtraW
                                          && corrected_count <= event_count);
  corrected_within_extra_a :
  assert property (@(posedge clk) disable iff (!rst_n) err_o.extra_ce <= err_o.extra);
  no_grant_during_sweep_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !init_done |-> !op_grant_i && plain_grant_i == '0);
  one_requester_per_bank_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ((plain_grant_i[Ordered] & plain_grant_i[Bulk]) | (plain_grant_i[Ordered]
                    & plain_grant_i[Local]) | (plain_grant_i[Bulk] & plain_grant_i[Local])
                    | ((plain_grant_i[Ordered] | plain_grant_i[Bulk] | plain_grant_i[Local])
                       & op_read_banks_i)) == '0);
  idle_matches_state_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   idle_o == (init_done && port_req_o == '0 && !enter_o && !scrub_valid_o));
  scrub_waits_behind_offer_a :
  assert property (@(posedge clk) disable iff (!rst_n) scrub_waiting |-> scrub_valid_o);
  init_done_copy_a :
  assert property (@(posedge clk) disable iff (!rst_n) init_done_o == init_done);
  init_ending_before_done_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   init_ending_o == (!init_done && init_done_next));
  inject_one_bank_a :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(inject_bank));
  for (genvar bank = 0; bank < Banks; bank++) begin : g_checks
    row_in_range_a :
    assert property (@(posedge clk) disable iff (!rst_n)
                     port_req_o[bank] |-> int'(port_row_o[bank]) < Rows);
  end
`endif

endmodule
