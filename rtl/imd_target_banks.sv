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
    input  ecc_inject_t                           ecc_inject_i,
    output logic                                  ecc_inject_taken_o,
    output logic                                  init_done_o,
    // Bank ports after the sweep
    input  logic        [Banks-1:0]               req_i,
    input  logic        [Banks-1:0]               write_i,
    input  logic        [Banks-1:0][    RowW-1:0] row_i,
    input  logic        [Banks-1:0][   CodeW-1:0] wdata_i,
    input  logic        [Banks-1:0]               plain_read_i,
    input  logic        [Banks-1:0][     SmW-1:0] read_sm_i,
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

  logic                                 init_done;
  logic [RowAddrW-1:0]                  sweep_row;
  logic [   CodeW-1:0]                  zero_code;
  logic [   Banks-1:0]                  req;
  logic [   Banks-1:0]                  write;
  logic [   Banks-1:0][    RowW-1:0]    row;
  logic [   Banks-1:0][   CodeW-1:0]    wdata;
  logic [   Banks-1:0]                  inject_bank;
  logic                                 inject;
  logic [   Banks-1:0][        31:0]    bank_data;
  logic [   Banks-1:0]                  bank_corrected;
  logic [   Banks-1:0]                  plain_read_q;
  logic [   Banks-1:0][    RowW-1:0]    read_row_q;
  logic [   Banks-1:0][     SmW-1:0]    read_sm_q;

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

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done <= 1'b0;
      sweep_row <= '0;
    end else if (!init_done) begin
      if (sweep_row == RowAddrW'(Rows - 1)) begin
        init_done <= 1'b1;
      end else begin
        sweep_row <= sweep_row + 1'b1;
      end
    end
  end

  assign init_done_o = init_done;

  // The sweep owns every bank until it ends
  always_comb begin
    for (int bank = 0; bank < Banks; bank++) begin
      req[bank]   = init_done ? req_i[bank] : 1'b1;
      write[bank] = init_done ? write_i[bank] : 1'b1;
      row[bank]   = init_done ? row_i[bank] : RowW'(sweep_row);
      wdata[bank] = init_done ? wdata_i[bank] : zero_code;
    end
  end

  // Flip data bits of the lowest bank written in the first write cycle after an arm
  always_comb begin
    inject_bank = '0;
    for (int bank = Banks - 1; bank >= 0; bank--) begin
      if (req[bank] && write[bank]) begin
        inject_bank = '0;
        inject_bank[bank] = 1'b1;
      end
    end
  end

  // The control unit drops the arm one cycle after the pulse, so skip that cycle
  assign inject = init_done && ecc_inject_i.armed && !ecc_inject_taken_o && (inject_bank != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ecc_inject_taken_o <= 1'b0;
    end else begin
      ecc_inject_taken_o <= inject;
    end
  end

  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
    logic [CodeW-1:0] code_in;
    logic [CodeW-1:0] flip;

    // Without ECC an injection is acknowledged and leaves the data alone
    assign flip = (Cfg.ecc && inject && inject_bank[bank])
                  ? CodeW'(ecc_inject_i.double_bit ? 2'b11 : 2'b01) : '0;
    assign code_in = wdata[bank] ^ flip;

    imd_sram_1rw #(
        .Depth(Rows),
        .Width(CodeW)
    ) u_sram (
        .clk(clk),
        .req_i(req[bank]),
        .write_i(write[bank]),
        .addr_i(RowAddrW'(row[bank])),
        .wdata_i(code_in),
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
  no_port_during_sweep_a :
  assert property (@(posedge clk) disable iff (!rst_n) !init_done |-> req_i == '0);
  inject_one_bank_a :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(inject_bank));
  for (genvar bank = 0; bank < Banks; bank++) begin : g_checks
    row_in_range_a :
    assert property (@(posedge clk) disable iff (!rst_n) req[bank] |-> int'(row[bank]) < Rows);
  end
`endif

endmodule
