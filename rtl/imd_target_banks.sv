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
    input  logic                                  clk,
    input  logic                                  rst_n,
    // Bank port registers
    input  logic        [Banks-1:0]               req_i,
    input  logic        [Banks-1:0]               write_i,
    input  logic        [Banks-1:0][    RowW-1:0] row_i,
    input  logic        [Banks-1:0][   CodeW-1:0] wdata_i,
    input  logic        [Banks-1:0]               plain_read_i,
    input  logic        [Banks-1:0][     SmW-1:0] read_sm_i,
    // Write-back of the atomic pipeline, ahead of the port registers
    input  logic                                  wb_valid_i,
    input  logic        [    PairW-1:0]           wb_pair_i,
    input  logic        [          1:0]           wb_words_i,
    input  logic        [          1:0][CodeW-1:0] wb_code_i,
    output logic        [Banks-1:0]               wb_banks_o,
    // Read data one cycle later: raw codes, decoded words and poison
    output logic        [Banks-1:0][   CodeW-1:0] rdata_o,
    output logic        [Banks-1:0][        31:0] data_o,
    output logic        [Banks-1:0]               poison_o,
    // Errors of plain reads
    output err_event_t                            uncorrectable_o,
    output err_event_t                            corrected_o,
    output logic        [WordOffsetW-1:0]         scrub_word_o,
    output logic        [  ErrorsW-1:0]           read_errors_o,
    output logic        [  ErrorsW-1:0]           read_corrected_o,
    // Corrected words of every bank, whichever read it was
    output logic        [    Banks-1:0]           bank_corrected_o
);

  localparam int unsigned Rows = bank_rows(Cfg);
  localparam int unsigned RowAddrW = $clog2(Rows);

  logic [Banks-1:0]                  req;
  logic [Banks-1:0]                  write;
  logic [Banks-1:0][    RowW-1:0]    row;
  logic [Banks-1:0][   CodeW-1:0]    wdata;
  logic [Banks-1:0][        31:0]    bank_data;
  logic [Banks-1:0]                  bank_corrected;
  logic [Banks-1:0]                  plain_read_q;
  logic [Banks-1:0][    RowW-1:0]    read_row_q;
  logic [Banks-1:0][     SmW-1:0]    read_sm_q;

  // Banks written back this cycle
  always_comb begin
    wb_banks_o = '0;
    for (int word = 0; word < 2; word++) begin
      wb_banks_o[{wb_pair_i[BankW-2:0], 1'(word)}] = wb_valid_i && wb_words_i[word];
    end
  end

  // The write-back takes its banks from the port registers
  always_comb begin
    for (int bank = 0; bank < Banks; bank++) begin
      req[bank]   = req_i[bank] || wb_banks_o[bank];
      write[bank] = wb_banks_o[bank] || write_i[bank];
      row[bank]   = wb_banks_o[bank] ? RowW'(wb_pair_i >> (BankW - 1)) : row_i[bank];
      wdata[bank] = wb_banks_o[bank] ? wb_code_i[bank%2] : wdata_i[bank];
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

    // Decode plain reads one cycle later
    if (Cfg.ecc) begin : g_ecc
      logic [EccWordW-1:0] code;
      assign code = EccWordW'(rdata_o[bank]);
      imd_secded_dec u_decode (
          .code_i(code),
          .data_o(bank_data[bank]),
          .corrected_o(bank_corrected[bank]),
          .uncorrectable_o(poison_o[bank])
      );
    end else begin : g_plain
      assign bank_data[bank] = 32'(rdata_o[bank]);
      assign bank_corrected[bank] = 1'b0;
      assign poison_o[bank] = 1'b0;
    end

    // Return zero for a word that could not be corrected
    assign data_o[bank] = poison_o[bank] ? '0 : bank_data[bank];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plain_read_q <= '0;
    end else begin
      plain_read_q <= plain_read_i;
    end
  end

  always_ff @(posedge clk) begin
    read_row_q <= row;
    read_sm_q  <= read_sm_i;
  end

  // Log read errors and queue a scrub of the lowest corrected word
  always_comb begin
    uncorrectable_o = '0;
    corrected_o     = '0;
    scrub_word_o          = '0;
    for (int bank = Banks - 1; bank >= 0; bank--) begin
      if (plain_read_q[bank] && poison_o[bank]) begin
        uncorrectable_o.valid  = 1'b1;
        uncorrectable_o.kind   = ErrUncorrected;
        uncorrectable_o.source = read_sm_q[bank];
        uncorrectable_o.offset = OffsetW'({read_row_q[bank], BankW'(bank), 2'b00});
      end
      if (plain_read_q[bank] && bank_corrected[bank]) begin
        corrected_o.valid = 1'b1;
        corrected_o.kind = ErrCorrected;
        corrected_o.source = read_sm_q[bank];
        corrected_o.offset = OffsetW'({read_row_q[bank], BankW'(bank), 2'b00});
        scrub_word_o = WordOffsetW'({read_row_q[bank], BankW'(bank)});
      end
    end
  end


  assign read_errors_o = ErrorsW'($countones(plain_read_q & poison_o))
                         + ErrorsW'($countones(plain_read_q & bank_corrected));
  assign read_corrected_o = ErrorsW'($countones(plain_read_q & bank_corrected));
  assign bank_corrected_o = bank_corrected;

`ifndef SYNTHESIS
  write_back_alone_a :
  assert property (@(posedge clk) disable iff (!rst_n) (req_i & wb_banks_o) == '0);
  for (genvar bank = 0; bank < Banks; bank++) begin : g_checks
    row_in_range_a :
    assert property (@(posedge clk) disable iff (!rst_n) req[bank] |-> int'(row[bank]) < Rows);
  end
`endif

endmodule
