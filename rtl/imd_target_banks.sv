// Target memory banks

(* keep_hierarchy *)
module imd_target_banks
  import imd_pkg::*;
  import imd_target_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault,
    localparam int unsigned Banks = Cfg.banks,
    localparam int unsigned BankW = $clog2(Banks),
    localparam int unsigned RowW = WordOffsetW - BankW,
    localparam int unsigned CodeW = bank_word_bits(Cfg),
    localparam int unsigned ErrorsW = $clog2(2 * Banks + 1)
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    // Bank port registers
    input  logic       [      Banks-1:0]            req_i,
    input  logic       [      Banks-1:0]            write_i,
    input  logic       [      Banks-1:0][ RowW-1:0] row_i,
    input  logic       [      Banks-1:0][CodeW-1:0] wdata_i,
    input  logic       [      Banks-1:0]            plain_read_i,
    input  logic       [      Banks-1:0][  SmW-1:0] read_sm_i,
    // Write-back of the atomic pipeline, ahead of the port registers
    input  logic                                    wb_valid_i,
    input  logic       [      PairW-1:0]            wb_pair_i,
    input  logic       [            1:0]            wb_words_i,
    input  logic       [            1:0][CodeW-1:0] wb_code_i,
    // Raw codes one cycle after the read, decoded words and poison two cycles after it
    output logic       [      Banks-1:0][CodeW-1:0] rdata_o,
    output logic       [      Banks-1:0][     31:0] data_o,
    output logic       [      Banks-1:0]            poison_o,
    // Errors of plain reads, three cycles after the read
    output err_event_t                              uncorrectable_o,
    output err_event_t                              corrected_o,
    output logic       [WordOffsetW-1:0]            scrub_word_o,
    output logic       [    ErrorsW-1:0]            read_errors_o,
    output logic       [    ErrorsW-1:0]            read_corrected_o
);

  localparam int unsigned Rows = bank_rows(Cfg);
  localparam int unsigned RowAddrW = $clog2(Rows);

  logic       [      Banks-1:0]            wb_banks;
  logic       [      Banks-1:0]            req;
  logic       [      Banks-1:0]            write;
  logic       [      Banks-1:0][ RowW-1:0] row;
  logic       [      Banks-1:0][CodeW-1:0] wdata;
  logic       [      Banks-1:0][     31:0] bank_data;
  logic       [      Banks-1:0]            bank_poison;
  logic       [      Banks-1:0]            bank_corrected;

  // Reads in flight: the macro cycle, then the decode register
  logic       [      Banks-1:0]            read_q;
  logic       [      Banks-1:0]            plain_read_q;
  logic       [      Banks-1:0][ RowW-1:0] read_row_q;
  logic       [      Banks-1:0][  SmW-1:0] read_sm_q;
  logic       [      Banks-1:0]            plain_poison_q;
  logic       [      Banks-1:0]            plain_corrected_q;
  logic       [      Banks-1:0][ RowW-1:0] error_row_q;
  logic       [      Banks-1:0][  SmW-1:0] error_sm_q;

  // Error events from the decode register
  err_event_t                              uncorrectable;
  err_event_t                              corrected;
  logic       [WordOffsetW-1:0]            scrub_word;

  // Banks written back this cycle
  always_comb begin
    wb_banks = '0;
    for (int word = 0; word < 2; word++) begin
      wb_banks[{wb_pair_i[BankW-2:0], 1'(word)}] = wb_valid_i && wb_words_i[word];
    end
  end

  // The write-back takes its banks from the port registers
  always_comb begin
    for (int bank = 0; bank < Banks; bank++) begin
      req[bank]   = req_i[bank] || wb_banks[bank];
      write[bank] = wb_banks[bank] || write_i[bank];
      row[bank]   = wb_banks[bank] ? RowW'(wb_pair_i >> (BankW - 1)) : row_i[bank];
      wdata[bank] = wb_banks[bank] ? wb_code_i[bank%2] : wdata_i[bank];
    end
  end

  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
    imd_sram_1rw #(
        .Depth(Rows),
        .Width(CodeW)
    ) u_sram (
        .clk(clk),
        .req_i(req[bank]),
        .write_i(write[bank]),
        .addr_i(RowAddrW'(row[bank])),
        .wdata_i(wdata[bank]),
        .rdata_o(rdata_o[bank])
    );

    // Decode every read one cycle later
    if (Cfg.ecc) begin : g_ecc
      logic [EccWordW-1:0] code;
      assign code = EccWordW'(rdata_o[bank]);
      imd_secded_dec u_decode (
          .code_i(code),
          .data_o(bank_data[bank]),
          .corrected_o(bank_corrected[bank]),
          .uncorrectable_o(bank_poison[bank])
      );
    end else begin : g_plain
      assign bank_data[bank] = 32'(rdata_o[bank]);
      assign bank_corrected[bank] = 1'b0;
      assign bank_poison[bank] = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q            <= '0;
      plain_read_q      <= '0;
      plain_poison_q    <= '0;
      plain_corrected_q <= '0;
    end else begin
      read_q            <= req & ~write;
      plain_read_q      <= plain_read_i;
      plain_poison_q    <= plain_read_q & bank_poison;
      plain_corrected_q <= plain_read_q & bank_corrected;
    end
  end

  always_ff @(posedge clk) begin
    read_row_q  <= row;
    read_sm_q   <= read_sm_i;
    error_row_q <= read_row_q;
    error_sm_q  <= read_sm_q;
  end

  // Register the decoded words, returning zero for a word that could not be corrected, so that
  // the read decode ends at this part's own flops
  for (genvar bank = 0; bank < Banks; bank++) begin : g_decoded
    always_ff @(posedge clk) begin
      if (read_q[bank]) begin
        data_o[bank]   <= bank_poison[bank] ? '0 : bank_data[bank];
        poison_o[bank] <= bank_poison[bank];
      end
    end
  end

  // Log read errors and queue a scrub of the lowest corrected word
  always_comb begin
    uncorrectable = '0;
    corrected     = '0;
    scrub_word    = '0;
    for (int bank = Banks - 1; bank >= 0; bank--) begin
      if (plain_poison_q[bank]) begin
        uncorrectable.valid  = 1'b1;
        uncorrectable.kind   = ErrUncorrected;
        uncorrectable.source = error_sm_q[bank];
        uncorrectable.offset = OffsetW'({error_row_q[bank], BankW'(bank), 2'b00});
      end
      if (plain_corrected_q[bank]) begin
        corrected.valid  = 1'b1;
        corrected.kind   = ErrCorrected;
        corrected.source = error_sm_q[bank];
        corrected.offset = OffsetW'({error_row_q[bank], BankW'(bank), 2'b00});
        scrub_word       = WordOffsetW'({error_row_q[bank], BankW'(bank)});
      end
    end
  end

  // Register the events and their counts, so the error report leaves from flops
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      uncorrectable_o  <= '0;
      corrected_o      <= '0;
      scrub_word_o     <= '0;
      read_errors_o    <= '0;
      read_corrected_o <= '0;
    end else begin
      uncorrectable_o <= uncorrectable;
      corrected_o <= corrected;
      scrub_word_o <= scrub_word;
      read_errors_o <= ErrorsW'($countones(
          plain_poison_q
      )) + ErrorsW'($countones(
          plain_corrected_q
      ));
      read_corrected_o <= ErrorsW'($countones(plain_corrected_q));
    end
  end

`ifndef SYNTHESIS
  write_back_alone_a :
  assert property (@(posedge clk) disable iff (!rst_n) (req_i & wb_banks) == '0);
  for (genvar bank = 0; bank < Banks; bank++) begin : g_checks
    row_in_range_a :
    assert property (@(posedge clk) disable iff (!rst_n) req[bank] |-> int'(row[bank]) < Rows);
  end
`endif

endmodule
