// Control unit test harness

module imd_ctrl_harness
  import imd_pkg::*;
  import imd_ctrl_ref_pkg::*;
#(
    parameter  cfg_t        Cfg  = CfgDefault,
    parameter  int unsigned Seed = 1,
    parameter  string       Name = "default",
    localparam int unsigned Sms  = Cfg.cluster_sms
) (
    input  logic clk,
    output bit   done,
    output bit   failed
);

  localparam int unsigned Reports = 2 * Sms;

  // DUT ports
  logic                            rst_n;
  logic                            psel;
  logic                            penable;
  logic                            pwrite;
  logic        [ApbAddrW-1:0]      paddr;
  logic        [        31:0]      pwdata;
  logic        [         3:0]      pstrb;
  logic        [         2:0]      pprot;
  logic        [        31:0]      prdata;
  logic                            pready;
  logic                            pslverr;
  logic                            irq;
  node_cfg_t   [     Sms-1:0]      node_cfg;
  logic        [  ShareW-1:0]      remote_share;
  ecc_inject_t [     Sms-1:0]      ecc_inject;
  logic        [     Sms-1:0]      ecc_inject_taken;
  logic        [     Sms-1:0]      init_done;
  err_report_t [     Sms-1:0][1:0] err;
  logic        [     Sms-1:0]      node_exit;
  logic        [     Sms-1:0]      exit_busy;
  logic        [     Sms-1:0]      exit_start;
  logic        [     Sms-1:0]      cbar_phase;
  logic        [     Sms-1:0]      cbar_arrived;
  watch_t      [     Sms-1:0]      watch;

  imd_ctrl #(
      .Cfg(Cfg)
  ) u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .psel_i            (psel),
      .penable_i         (penable),
      .pwrite_i          (pwrite),
      .paddr_i           (paddr),
      .pwdata_i          (pwdata),
      .pstrb_i           (pstrb),
      .pprot_i           (pprot),
      .prdata_o          (prdata),
      .pready_o          (pready),
      .pslverr_o         (pslverr),
      .irq_o             (irq),
      .node_cfg_o        (node_cfg),
      .remote_share_o    (remote_share),
      .ecc_inject_o      (ecc_inject),
      .ecc_inject_taken_i(ecc_inject_taken),
      .init_done_i       (init_done),
      .err_i             (err),
      .node_exit_i       (node_exit),
      .exit_busy_i       (exit_busy),
      .exit_start_i      (exit_start),
      .cbar_phase_i      (cbar_phase),
      .cbar_arrived_i    (cbar_arrived),
      .watch_i           (watch)
  );

  // Outputs widened to the largest build for the reference model
  ecc_inject_t [MaxSms-1:0] inject_all;
  node_cfg_t   [MaxSms-1:0] node_cfg_all;
  logic        [MaxSms-1:0] init_done_all;
  logic        [MaxSms-1:0] phase_all;
  logic        [MaxSms-1:0] arrived_all;
  logic        [MaxSms-1:0] exiting_all;

  always_comb begin
    inject_all    = '0;
    node_cfg_all  = '0;
    init_done_all = '0;
    phase_all     = '0;
    arrived_all   = '0;
    exiting_all   = '0;
    for (int sm = 0; sm < Sms; sm++) begin
      inject_all[sm]    = ecc_inject[sm];
      node_cfg_all[sm]  = node_cfg[sm];
      init_done_all[sm] = init_done[sm];
      phase_all[sm]     = cbar_phase[sm];
      arrived_all[sm]   = cbar_arrived[sm];
      exiting_all[sm]   = exit_busy[sm];
    end
  end

  // Cycle count for the watchdog timing
  int now;
  initial now = 0;
  always @(posedge clk) now++;

  imd_ctrl_ref        model;

  // APB host requests
  bit                 host_busy;
  bit                 host_write;
  logic        [11:0] host_addr;
  logic        [31:0] host_data;
  logic        [ 3:0] host_strobe;
  logic        [31:0] host_read_data;
  bit                 host_slverr;

  // Post a transfer just after a rising edge; its setup phase is the cycle that follows
  task automatic apb_post(input bit write, input logic [11:0] addr, input logic [31:0] data,
                          input logic [3:0] strobe);
    host_write  = write;
    host_addr   = addr;
    host_data   = data;
    host_strobe = strobe;
    host_busy   = 1'b1;
  endtask

  // Wait for the completing edge of the posted transfer
  task automatic apb_wait(output logic [31:0] read_data, output bit slverr);
    wait (!host_busy);
    read_data = host_read_data;
    slverr = host_slverr;
  endtask

  task automatic apb(input bit write, input logic [11:0] addr, input logic [31:0] data,
                     input logic [3:0] strobe, output logic [31:0] read_data, output bit slverr);
    apb_post(write, addr, data, strobe);
    apb_wait(read_data, slverr);
  endtask

  // Drive every transfer from one process, a little after each rising edge
  initial begin : g_host
    bit waiting;
    host_busy = 1'b0;
    forever begin
      wait (host_busy);
      #0.1;
      psel    = 1'b1;
      penable = 1'b0;
      pwrite  = host_write;
      paddr   = host_addr;
      pwdata  = host_write ? host_data : model.next_random();
      pstrb   = host_write ? host_strobe : 4'h0;
      pprot   = 3'(model.next_random());
      @(posedge clk);
      #0.1;
      penable = 1'b1;
      waiting = 1'b1;
      while (waiting) begin
        @(negedge clk);
        if (pready) begin
          host_read_data = prdata;
          host_slverr = pslverr;
          waiting = 1'b0;
        end
        @(posedge clk);
      end

      // Release the caller once the edge has settled, and go idle unless the next transfer follows
      #0.05;
      host_busy = 1'b0;
      #0.05;
      if (!host_busy) begin
        psel    = 1'b0;
        penable = 1'b0;
      end
    end
  end

  task automatic write_reg(input logic [11:0] addr, input logic [31:0] data,
                           input logic [3:0] strobe = 4'hf);
    logic [31:0] unused;
    bit          slverr;
    bit          expect_error;
    expect_error = model.write(addr, data, strobe);
    apb(1'b1, addr, data, strobe, unused, slverr);
    model.check("pslverr of write", int'(addr), 32'(slverr), 32'(expect_error));
  endtask

  task automatic read_reg(input logic [11:0] addr);
    logic [31:0] data;
    logic [31:0] expected;
    logic [31:0] care;
    bit          slverr;
    bit          expect_error;
    model.read(addr, init_done_all, phase_all, arrived_all, exiting_all, expected, care,
               expect_error);
    apb(1'b0, addr, '0, '0, data, slverr);
    model.check("pslverr of read", int'(addr), 32'(slverr), 32'(expect_error));
    model.check("read", int'(addr), data, expected, care);
  endtask

  task automatic settle();
    repeat (4) @(posedge clk);
  endtask

  task automatic check_outputs();
    model.check_outputs(irq, remote_share, inject_all, node_cfg_all);
  endtask

  // Read every register and compare every output
  task automatic check_all();
    for (int unsigned addr = 0; addr <= RegLast; addr += 4) begin
      read_reg(12'(addr));
    end
    for (int sm = 0; sm < MaxSms; sm++) begin
      for (int index = 0; index < 4; index++) begin
        read_reg(RegBlockBase + 12'(16 * sm + 4 * index));
      end
    end
    check_outputs();
  endtask

  // Stimulus is driven with blocking writes 0.2 ns after the rising edge. Two nonblocking writes
  // to one variable in one time step were not applied in program order under --timing.

  // Present one cycle of node reports
  task automatic send_reports(input report_t batch[Reports]);
    err_report_t [Sms-1:0][1:0] reports;
    for (int index = 0; index < Reports; index++) begin
      reports[index/2][index%2].valid = batch[index].valid;
      reports[index/2][index%2].kind = err_kind_e'(batch[index].kind);
      reports[index/2][index%2].source = batch[index].source;
      reports[index/2][index%2].offset = batch[index].offset;
      reports[index/2][index%2].extra = batch[index].extra;
      reports[index/2][index%2].extra_ce = batch[index].extra_ce;
      if (batch[index].valid) begin
        model.report(batch[index].kind, 4'(index / 2), batch[index].source, batch[index].offset,
                     batch[index].extra, batch[index].extra_ce);
      end
    end
    #0.2;
    err = reports;
    @(posedge clk);
    #0.2;
    err = '0;
  endtask

  function automatic void empty_batch(output report_t batch[Reports]);
    for (int index = 0; index < Reports; index++) begin
      batch[index] = '{default: '0};
    end
  endfunction

  task automatic exit_block(input int sm);
    #0.2;
    node_exit = Sms'(1) << sm;
    model.live[sm] = 1'b0;
    @(posedge clk);
    #0.2;
    node_exit = '0;
  endtask

  // Reset values and read-only identity
  task automatic test_reset_values();
    $display("[%s] reset values", Name);
    check_all();
  endtask

  // Every RW register takes what is written and drops reserved bits
  task automatic test_read_write();
    $display("[%s] register read and write", Name);
    for (int round = 0; round < 3; round++) begin
      write_reg(RegRemoteShare, model.next_random());
      read_reg(RegRemoteShare);
      check_outputs();
      write_reg(RegIrqEnable, model.next_random());
      read_reg(RegIrqEnable);
      for (int sm = 0; sm < Sms; sm++) begin
        write_reg(RegBlockBase + 12'(16 * sm), model.next_random() & 32'h7fff_ffff);
        write_reg(RegBlockBase + 12'(16 * sm + 4), model.next_random());
        write_reg(RegBlockBase + 12'(16 * sm + 8), model.next_random());
      end
      for (int sm = 0; sm < Sms; sm++) begin
        for (int index = 0; index < 4; index++) begin
          read_reg(RegBlockBase + 12'(16 * sm + 4 * index));
        end
      end
    end

    // Share values above 16 act as 16
    for (int share = 14; share < 32; share += 3) begin
      write_reg(RegRemoteShare, 32'(share));
      check_outputs();
    end
    write_reg(RegRemoteShare, 32'd4);
    write_reg(RegIrqEnable, 32'd0);
  endtask

  // Unmapped, read-only and write-only accesses
  task automatic test_slverr();
    $display("[%s] pslverr cases", Name);
    for (int index = 0; index < UnmappedCount; index++) begin
      read_reg(Unmapped[index]);
      write_reg(Unmapped[index], model.next_random());
    end
    for (int sm = Sms; sm < MaxSms; sm++) begin
      for (int index = 0; index < 4; index++) begin
        read_reg(RegBlockBase + 12'(16 * sm + 4 * index));
        write_reg(RegBlockBase + 12'(16 * sm + 4 * index), model.next_random());
      end
    end
    write_reg(RegId, 32'hffff_ffff);
    write_reg(RegVersion, 32'hffff_ffff);
    write_reg(RegFeatures, 32'hffff_ffff);
    write_reg(RegParams, 32'hffff_ffff);
    write_reg(RegSmem, 32'hffff_ffff);
    write_reg(RegStatus, 32'hffff_ffff);
    write_reg(RegLaunchStatus, 32'hffff_ffff);
    write_reg(RegErrInfo, 32'hffff_ffff);
    write_reg(RegErrOffset, 32'hffff_ffff);
    write_reg(RegErrCount, 32'hffff_ffff);
    write_reg(RegCeCount, 32'hffff_ffff);
    for (int sm = 0; sm < Sms; sm++) begin
      write_reg(RegBlockBase + 12'(16 * sm + 12), 32'hffff_ffff);
    end
    read_reg(RegLaunch);
    check_all();
  endtask

  // Byte strobes on RW registers
  task automatic test_strobes();
    $display("[%s] byte strobes", Name);
    for (int sm = 0; sm < Sms; sm++) begin
      for (int index = 0; index < 3; index++) begin
        write_reg(RegBlockBase + 12'(16 * sm + 4 * index), 32'h0000_0000);
        for (int strobe = 1; strobe < 16; strobe++) begin
          logic [31:0] data;
          data = model.next_random();
          if (index == 0) begin
            data[31] = 1'b0;
          end
          write_reg(RegBlockBase + 12'(16 * sm + 4 * index), data, 4'(strobe));
          read_reg(RegBlockBase + 12'(16 * sm + 4 * index));
        end
      end
    end
    for (int strobe = 0; strobe < 16; strobe++) begin
      write_reg(RegRemoteShare, model.next_random(), 4'(strobe));
      read_reg(RegRemoteShare);
      write_reg(RegIrqEnable, model.next_random(), 4'(strobe));
      read_reg(RegIrqEnable);
    end
    write_reg(RegRemoteShare, 32'd4);
    write_reg(RegIrqEnable, 32'd0);
    for (int strobe = 0; strobe < 16; strobe++) begin
      write_reg(RegEccInject, model.next_random() & 32'h7fff_ffff, 4'(strobe));
      read_reg(RegEccInject);
      check_outputs();
    end
    check_all();
  endtask

  // Stage one block of a cluster
  task automatic stage_block(input int sm, input bit [7:0] id, input int rank, input int size,
                             input int warps, input bit member);
    write_reg(RegBlockBase + 12'(16 * sm), {member, 7'b0, 7'(warps), 5'(size), 4'(rank), id});
    write_reg(RegBlockBase + 12'(16 * sm + 4), model.next_random());
    write_reg(RegBlockBase + 12'(16 * sm + 8), model.next_random());
  endtask

  task automatic launch_and_check(input bit [7:0] id, input int expect_result);
    write_reg(RegLaunch, {24'(model.next_random()), id});
    model.check("model result of launch", int'(id), 32'(model.launch_result), 32'(expect_result));
    settle();
    read_reg(RegLaunchStatus);
    read_reg(RegErrStatus);
    read_reg(RegErrInfo);
    read_reg(RegErrOffset);
    read_reg(RegErrCount);
    check_outputs();
  endtask

  // Launch and every refusal
  task automatic test_launch();
    int last;
    $display("[%s] launch and refusals", Name);
    last = Sms - 1;
    write_reg(RegErrStatus, 32'd1);
    for (int sm = 0; sm < Sms; sm++) begin
      stage_block(sm, 8'hee, 0, 1, 1, 1'b0);
    end

    // No SM marked
    launch_and_check(8'h11, 2);

    // Two-block cluster on the first and last SM
    stage_block(0, 8'h21, 0, 2, 64, 1'b1);
    stage_block(last, 8'h21, 1, 2, 5, 1'b1);
    launch_and_check(8'h21, 1);
    check_all();

    // Rewrite the staging of a live block; the node keeps its launch
    stage_block(0, 8'h21, 3, 16, 7, 1'b0);
    check_outputs();

    // Id already live
    if (Sms > 2) begin
      stage_block(1, 8'h21, 0, 1, 1, 1'b1);
      launch_and_check(8'h21, 2);
      stage_block(1, 8'h21, 0, 1, 1, 1'b0);
    end

    // Marked SM still live under another id
    stage_block(last, 8'h33, 0, 1, 9, 1'b1);
    launch_and_check(8'h33, 2);

    // Refusal reports the lowest offending SM
    if (Sms > 3) begin
      stage_block(1, 8'h44, 0, 2, 2, 1'b1);
      stage_block(2, 8'h44, 1, 2, 2, 1'b1);
      launch_and_check(8'h44, 1);
      stage_block(1, 8'h55, 0, 2, 2, 1'b1);
      stage_block(last, 8'h55, 1, 2, 2, 1'b1);
      launch_and_check(8'h55, 2);
      stage_block(1, 8'h55, 0, 2, 2, 1'b0);
    end

    // Exit frees the id and the SMs
    exit_block(0);
    exit_block(last);
    settle();
    check_all();
    stage_block(last, 8'h21, 0, 1, 3, 1'b1);
    launch_and_check(8'h21, 1);
    check_all();
    for (int sm = 0; sm < Sms; sm++) begin
      if (model.live[sm]) begin
        exit_block(sm);
      end
    end
    write_reg(RegErrStatus, 32'd1);
    check_all();
  endtask

  // First record, replacement, counting, clear and interrupt
  task automatic test_error_log();
    report_t batch[Reports];
    $display("[%s] error log", Name);
    write_reg(RegErrStatus, 32'd1);
    write_reg(RegIrqEnable, 32'd1);
    settle();
    check_all();

    // Corrected, then uncorrectable, then corrected again
    empty_batch(batch);
    batch[2*(Sms-1)] = model.make_report((KindCorrected));
    send_reports(batch);
    settle();
    check_all();
    empty_batch(batch);
    batch[1] = model.make_report((KindUncorrected));
    send_reports(batch);
    settle();
    model.check("uncorrectable replaced the corrected record", -1, 32'(model.log_kind),
                32'(KindUncorrected));
    check_all();
    empty_batch(batch);
    batch[0] = model.make_report((KindCorrected));
    send_reports(batch);
    batch[0] = model.make_report((KindUncorrected));
    send_reports(batch);
    settle();
    check_all();

    // Interrupt follows the enable
    write_reg(RegIrqEnable, 32'd0);
    check_outputs();
    write_reg(RegIrqEnable, 32'd1);
    write_reg(RegErrStatus, 32'd6);
    settle();
    check_all();
    write_reg(RegErrStatus, 32'd1);
    settle();
    check_all();

    // A held non-ECC record is not replaced
    empty_batch(batch);
    batch[Reports-1] = model.make_report(KindPosted);
    send_reports(batch);
    batch[Reports-1] = model.make_report((KindUncorrected));
    send_reports(batch);
    settle();
    check_all();
    write_reg(RegErrStatus, 32'd1);

    // Simultaneous reports: lowest SM, target before agent
    empty_batch(batch);
    for (int index = Reports - 1; index >= 1; index -= 2) begin
      batch[index] = model.make_report(KindRange);
    end
    batch[Reports-2] = model.make_report(KindExited);
    send_reports(batch);
    settle();
    check_all();
    write_reg(RegErrStatus, 32'd1);

    // Simultaneous corrected and uncorrectable: the uncorrectable is held
    empty_batch(batch);
    batch[0] = model.make_report(KindCorrected);
    batch[Reports/2] = model.make_report(KindUncorrected);
    batch[Reports/2+1] = model.make_report(KindCorrected);
    batch[Reports-1] = model.make_report(KindUncorrected);
    send_reports(batch);
    settle();
    check_all();
    write_reg(RegErrStatus, 32'd1);
    settle();
    check_all();
  endtask

  // Clear against a report in flight
  task automatic test_clear_race();
    report_t        batch  [Reports];
    logic    [31:0] unused;
    bit             slverr;
    $display("[%s] clear against new reports", Name);
    empty_batch(batch);
    batch[0] = model.make_report(KindExited);
    send_reports(batch);
    settle();

    // A report two cycles before the clearing write is cleared with the log
    batch[0] = model.make_report(KindRange);
    send_reports(batch);
    @(posedge clk);
    model.clear_log();
    apb(1'b1, RegErrStatus, 32'd1, 4'hf, unused, slverr);
    settle();
    check_all();

    // A report in the access cycle of the clearing write is kept
    batch[0] = model.make_report(KindExited);
    send_reports(batch);
    settle();
    model.clear_log();
    batch[1] = model.make_report((KindUncorrected));
    fork
      apb(1'b1, RegErrStatus, 32'd1, 4'hf, unused, slverr);
      begin
        @(posedge clk);
        send_reports(batch);
      end
    join
    settle();
    check_all();

    // Reports take three cycles to reach the log, so one from the cycle before the setup phase
    // meets the clear at the same edge and is kept
    empty_batch(batch);
    batch[0] = model.make_report(KindCorrected);
    batch[Reports-1] = model.make_report(KindRange);
    model.clear_log();
    send_reports(batch);
    apb(1'b1, RegErrStatus, 32'd1, 4'hf, unused, slverr);
    settle();
    check_all();

    // Such a report also goes ahead of a launch refusal at the same edge
    write_reg(RegErrStatus, 32'd1);
    settle();
    empty_batch(batch);
    batch[Reports-1] = model.make_report(KindCorrected);
    send_reports(batch);
    write_reg(RegLaunch, 32'h0000_00fe);
    settle();
    model.check("launch refusal queued behind the report", -1, 32'(model.log_kind),
                32'(KindCorrected));
    check_all();
    write_reg(RegErrStatus, 32'd1);
  endtask

  // Saturating counters
  task automatic test_saturation();
    report_t batch  [Reports];
    int      cycles;
    $display("[%s] counter saturation", Name);
    write_reg(RegErrStatus, 32'd1);
    cycles = 2 * (CountMax / Reports) + 4;
    for (int cycle = 0; cycle < cycles; cycle++) begin
      for (int index = 0; index < Reports; index++) begin
        batch[index] = model.make_report((index % 3 == 2) ? KindRange : KindCorrected);
      end
      send_reports(batch);
    end
    settle();
    model.check("model error count saturated", -1, 32'(model.log_count), CountMax);
    check_all();
    empty_batch(batch);
    batch[0] = model.make_report((KindCorrected));
    send_reports(batch);
    settle();
    check_all();
    write_reg(RegErrStatus, 32'd1);
    settle();
    check_all();
  endtask

  // Reports that carry unreported errors of the same port and cycle
  task automatic test_extra_errors();
    report_t        batch  [Reports];
    logic    [31:0] unused;
    bit             slverr;
    $display("[%s] reports with unreported errors", Name);
    write_reg(RegErrStatus, 32'd1);
    write_reg(RegIrqEnable, 32'd1);

    // One corrected report into an empty log, then one on the issuing side
    empty_batch(batch);
    batch[2*(Sms-1)] = model.make_report_extra(KindCorrected, 4'd5);
    send_reports(batch);
    settle();
    model.check("model count of one report with extra errors", -1, 32'(model.log_count), 32'd5);
    check_all();
    empty_batch(batch);
    batch[1] = model.make_report_extra(KindRange, 4'(ExtraMax));
    send_reports(batch);
    settle();
    check_all();

    // A held corrected record is replaced, and the extra errors of both are counted
    empty_batch(batch);
    batch[Reports-2] = model.make_report_extra(KindUncorrected, 4'd2);
    send_reports(batch);
    settle();
    check_all();
    write_reg(RegErrStatus, 32'd1);

    // Several reports in one cycle, an uncorrectable one behind a corrected one
    empty_batch(batch);
    batch[0] = model.make_report_extra(KindCorrected, 4'd3);
    batch[1] = model.make_report_extra(KindPosted, 4'(ExtraMax));
    batch[Reports/2] = model.make_report_extra(KindUncorrected, 4'd7);
    batch[Reports-1] = model.make_report(KindExited);
    send_reports(batch);
    settle();
    check_all();
    empty_batch(batch);
    for (int index = 0; index < Reports; index++) begin
      batch[index] = model.make_report_extra((index % 2 == 0) ? KindCorrected : KindRange,
                                             4'(model.next_random()));
    end
    send_reports(batch);
    settle();
    check_all();
    write_reg(RegErrStatus, 32'd1);

    // Every port at the largest extra in one cycle; the sum must not wrap
    empty_batch(batch);
    for (int index = 0; index < Reports; index++) begin
      batch[index] = model.make_report_extra(KindCorrected, 4'(ExtraMax));
      batch[index].extra_ce = 4'(ExtraMax);
    end
    send_reports(batch);
    settle();
    model.check("model count of a full cycle", -1, 32'(model.log_count),
                32'((ExtraMax + 1) * Reports - 1));
    model.check("model corrected count of a full cycle", -1, 32'(model.ce_count),
                32'((ExtraMax + 1) * Reports));
    check_all();
    write_reg(RegErrStatus, 32'd1);

    // A full cycle of mixed kinds meets a launch refusal at the same edge
    settle();
    empty_batch(batch);
    for (int index = 0; index < Reports; index++) begin
      batch[index] = model.make_report_extra(3'(1 + model.pick(7)), 4'(ExtraMax));
    end
    send_reports(batch);
    write_reg(RegLaunch, 32'h0000_00fd);
    settle();
    check_all();

    // A clear at the edge where such a cycle reaches the log keeps the whole cycle
    empty_batch(batch);
    for (int index = 0; index < Reports; index++) begin
      if (model.pick(2) == 0) begin
        batch[index] = model.make_report_extra(3'(1 + model.pick(7)), 4'(model.next_random()));
      end
    end
    batch[Reports-1] = model.make_report_extra(KindCorrected, 4'd9);
    model.clear_log();
    send_reports(batch);
    apb(1'b1, RegErrStatus, 32'd1, 4'hf, unused, slverr);
    settle();
    check_all();
    write_reg(RegErrStatus, 32'd1);

    // Saturate both counters with full cycles
    while (model.log_count < CountMax || model.ce_count < CountMax) begin
      for (int index = 0; index < Reports; index++) begin
        batch[index] = model.make_report_extra(KindCorrected, 4'(ExtraMax - model.pick(2)));
      end
      send_reports(batch);
    end
    settle();
    check_all();
    send_reports(batch);
    settle();
    check_all();
    write_reg(RegErrStatus, 32'd1);

    // Reach the largest count exactly, then pass it
    empty_batch(batch);
    for (int index = 0; index < Reports; index++) begin
      batch[index] = model.make_report_extra(KindRange, 4'(ExtraMax));
    end
    while (model.log_count + (ExtraMax + 1) * Reports <= CountMax) begin
      send_reports(batch);
    end
    settle();
    check_all();
    empty_batch(batch);
    while (model.log_count < CountMax) begin
      int unsigned left;
      left = CountMax - model.log_count;
      batch[Sms] =
          model.make_report_extra(KindCorrected, 4'((left > ExtraMax + 1) ? ExtraMax : left - 1));
      send_reports(batch);
      settle();
      check_all();
    end
    model.check("model count at the largest value", -1, 32'(model.log_count), CountMax);
    batch[Sms] = model.make_report_extra(KindRange, 4'd1);
    send_reports(batch);
    settle();
    check_all();
    write_reg(RegErrStatus, 32'd1);
    write_reg(RegIrqEnable, 32'd0);
    settle();
    check_all();
  endtask

  // ECC injection arming and taking
  task automatic test_inject();
    logic [31:0] unused;
    bit          slverr;
    $display("[%s] ECC injection", Name);
    if (!Cfg.ecc) begin
      write_reg(RegEccInject, 32'h8000_0101);
      read_reg(RegEccInject);
      check_outputs();
      return;
    end
    for (int round = 0; round < 2 * Sms; round++) begin
      int sm;
      sm = round % Sms;
      write_reg(RegEccInject, {1'b1, 22'b0, 1'(round / Sms), 4'b0, 4'(sm)});
      check_outputs();
      read_reg(RegEccInject);
      repeat (model.pick(4)) @(posedge clk);
      check_outputs();
      #0.2;
      ecc_inject_taken   = Sms'(1) << sm;
      model.inject_armed = 1'b0;
      @(posedge clk);
      #0.2;
      ecc_inject_taken = '0;
      @(posedge clk);
      check_outputs();
      read_reg(RegEccInject);
    end

    // Re-arm while armed moves the fault
    write_reg(RegEccInject, 32'h8000_0101);
    write_reg(RegEccInject, 32'h8000_0000 | 32'(Sms - 1));
    check_outputs();
    read_reg(RegEccInject);

    // Byte 0 alone retargets and keeps the arm
    write_reg(RegEccInject, 32'h0000_0000, 4'h1);
    check_outputs();
    read_reg(RegEccInject);

    // Writing 0 to the arm bit disarms
    write_reg(RegEccInject, 32'h0000_0000, 4'h8);
    check_outputs();
    read_reg(RegEccInject);

    // A take in the access cycle of a write that skips byte 3 disarms
    write_reg(RegEccInject, 32'h8000_0000);
    void'(model.write(RegEccInject, 32'h0000_0100, 4'h2));
    model.inject_armed = 1'b0;
    fork
      apb(1'b1, RegEccInject, 32'h0000_0100, 4'h2, unused, slverr);
      begin
        @(posedge clk);
        #0.2;
        ecc_inject_taken = Sms'(1);
        @(posedge clk);
        #0.2;
        ecc_inject_taken = '0;
      end
    join
    check_outputs();
    read_reg(RegEccInject);

    // A take in the access cycle of a write that arms again leaves it armed
    write_reg(RegEccInject, 32'h8000_0000);
    void'(model.write(RegEccInject, 32'h8000_0000, 4'hf));
    fork
      apb(1'b1, RegEccInject, 32'h8000_0000, 4'hf, unused, slverr);
      begin
        @(posedge clk);
        #0.2;
        ecc_inject_taken = Sms'(1);
        @(posedge clk);
        #0.2;
        ecc_inject_taken = '0;
      end
    join
    check_outputs();
    read_reg(RegEccInject);
    write_reg(RegEccInject, 32'h0);
    check_all();
  endtask

  // Watchdog items: class 0 trackers, 1 copies, 2 fence, 3 exit, 4 parked waits
  task automatic set_item(input int sm, input int item_class, input int index, input bit busy,
                          input bit start);
    unique case (item_class)
      ClassTracker: begin
        watch[sm].tracker_busy[index]  = busy;
        watch[sm].tracker_start[index] = start;
      end
      ClassCopy: begin
        watch[sm].copy_busy[index]  = busy;
        watch[sm].copy_start[index] = start;
      end
      ClassFence: begin
        watch[sm].fence_busy  = busy;
        watch[sm].fence_start = start;
      end
      ClassExit: begin
        exit_busy[sm]  = busy;
        exit_start[sm] = start;
      end
      default: begin
        watch[sm].wait_busy[index]  = busy;
        watch[sm].wait_start[index] = start;
      end
    endcase
  endtask

  // Start items in one cycle; they stay busy until ended
  task automatic start_items(input int sm[$], input int item_class[$], input int index[$]);
    #0.2;
    foreach (sm[item]) set_item(sm[item], item_class[item], index[item], 1'b1, 1'b1);
    @(posedge clk);
    #0.2;
    foreach (sm[item]) set_item(sm[item], item_class[item], index[item], 1'b1, 1'b0);
  endtask

  task automatic end_items();
    #0.2;
    watch = '0;
    exit_busy = '0;
    exit_start = '0;
    @(posedge clk);
  endtask

  // Poll an expired register until the SM's bit rises; returns the cycles since start
  task automatic wait_expired(input logic [11:0] addr, input int sm, input int start,
                              input int limit_cycles, output int seen);
    logic [31:0] data;
    bit          slverr;
    seen = -1;
    while (now - start <= limit_cycles + limit_cycles / 2 + 64) begin
      apb(1'b0, addr, '0, '0, data, slverr);
      if (data[sm]) begin
        seen = now - start;
        break;
      end
    end
  endtask

  task automatic check_window(input string what, input int seen, input int limit_cycles);
    model.check({what, " logged after the limit"}, seen, 32'(seen >= limit_cycles), 32'd1);
    model.check({what, " logged within 1.5 limits"}, seen,
                32'(seen >= 0 && seen <= limit_cycles + limit_cycles / 2 + 16), 32'd1);
  endtask

  task automatic test_watchdog();
    int sms[$];
    int classes[$];
    int indexes[$];
    int start;
    int seen;
    int limit_cycles;
    int last;
    $display("[%s] watchdog", Name);
    last = Sms - 1;
    write_reg(RegErrStatus, 32'd1);
    write_reg(RegIrqEnable, 32'd1);
    check_all();

    // Write the limits a pass period ahead of the items they should time
    write_reg(RegWatchLimit, 32'd1);
    write_reg(RegWatchWaitLimit, 32'd2);
    limit_cycles = LimitUnit;
    repeat (limit_cycles + 16) @(posedge clk);
    read_reg(RegWatchLimit);
    read_reg(RegWatchWaitLimit);

    // One tracker past a limit of 1024 cycles is logged once
    sms = {last};
    classes = {ClassTracker};
    indexes = {int'(Cfg.trackers) - 1};
    start = now;
    start_items(sms, classes, indexes);
    wait_expired(RegWatchExpired, last, start, limit_cycles, seen);
    check_window("tracker", seen, limit_cycles);
    $display("[%s] tracker logged %0d cycles after its start, limit %0d", Name, seen, limit_cycles);
    model.report(KindWatchdog, 4'(last), 4'(last), 18'((ClassTracker << 8) | indexes[0]));
    model.watch_expired[last] = 1'b1;
    settle();
    check_all();
    repeat (2 * limit_cycles) @(posedge clk);
    check_all();
    end_items();
    model.watch_expired = '0;
    settle();
    check_all();
    write_reg(RegErrStatus, 32'd1);

    // Items of every class in several SMs, started in one cycle, are each counted once. They
    // are logged SM by SM, trackers first, so the first of them is held.
    sms = {};
    classes = {};
    indexes = {};
    for (int tracker = 0; tracker < int'(Cfg.trackers); tracker += 3) begin
      sms.push_back(0);
      classes.push_back(ClassTracker);
      indexes.push_back(tracker);
    end
    for (int copy = 0; copy < Copies; copy++) begin
      sms.push_back(last);
      classes.push_back(ClassCopy);
      indexes.push_back(copy);
    end
    sms.push_back(last);
    classes.push_back(ClassFence);
    indexes.push_back(0);
    for (int sm = 0; sm < Sms; sm++) begin
      sms.push_back(sm);
      classes.push_back(ClassExit);
      indexes.push_back(0);
    end
    start = now;
    start_items(sms, classes, indexes);
    repeat (limit_cycles + limit_cycles / 2 + 32) @(posedge clk);
    for (int sm = 0; sm < Sms; sm++) begin
      for (int item_class = ClassTracker; item_class <= ClassExit; item_class++) begin
        foreach (sms[item]) begin
          if (sms[item] == sm && classes[item] == item_class) begin
            model.report(KindWatchdog, 4'(sm), 4'(sm), 18'((item_class << 8) | indexes[item]));
          end
        end
      end
      model.watch_expired[sm] = 1'b1;
    end
    check_all();
    end_items();
    model.watch_expired = '0;
    settle();
    check_all();
    write_reg(RegErrStatus, 32'd1);

    // Parked waits have their own limit, here 2048 cycles
    sms = {};
    classes = {};
    indexes = {};
    for (int warp = 0; warp < Warps; warp++) begin
      sms.push_back(0);
      classes.push_back(ClassWait);
      indexes.push_back(warp);
    end
    start = now;
    start_items(sms, classes, indexes);
    wait_expired(RegWatchWaitExpired, 0, start, 2 * limit_cycles, seen);
    check_window("parked wait", seen, 2 * limit_cycles);
    foreach (sms[item]) begin
      model.report(KindWatchdog, 4'd0, 4'd0, 18'((ClassWait << 8) | indexes[item]));
    end
    model.watch_wait_expired[0] = 1'b1;
    settle();
    check_all();
    end_items();
    model.watch_wait_expired = '0;
    write_reg(RegWatchWaitLimit, 32'd0);
    write_reg(RegErrStatus, 32'd1);

    // Items that end or start again within the limit are never logged
    for (int round = 0; round < 6; round++) begin
      sms = {round % Sms};
      classes = {round % 5};
      indexes = {round};
      start_items(sms, classes, indexes);
      repeat (limit_cycles - 100 - 50 * round) @(posedge clk);
      if (round % 2 == 1) begin
        start_items(sms, classes, indexes);
        repeat (limit_cycles - 100) @(posedge clk);
      end
      end_items();
    end
    repeat (2 * limit_cycles) @(posedge clk);
    check_all();

    // A limit of zero stops the watch, and a limit written later counts from the write
    write_reg(RegWatchLimit, 32'd0);
    sms = {0};
    classes = {ClassFence};
    indexes = {0};
    start_items(sms, classes, indexes);
    repeat (3 * limit_cycles) @(posedge clk);
    check_all();
    start = now;
    write_reg(RegWatchLimit, 32'd1);
    wait_expired(RegWatchExpired, 0, start, limit_cycles, seen);
    check_window("fence after the limit is written", seen, limit_cycles);
    model.report(KindWatchdog, 4'd0, 4'd0, 18'(ClassFence << 8));
    model.watch_expired[0] = 1'b1;
    check_all();
    end_items();
    model.watch_expired = '0;
    write_reg(RegWatchLimit, 32'(LimitReset));
    write_reg(RegErrStatus, 32'd1);
    write_reg(RegIrqEnable, 32'd0);
    settle();
    check_all();
  endtask

  // Random register traffic, launches, exits and reports against the model
  task automatic test_random();
    report_t batch[Reports];
    $display("[%s] random traffic", Name);
    for (int step = 0; step < 600; step++) begin
      int choice;
      int sm;
      choice = model.pick(100);
      sm = model.pick(Sms);
      if (choice < 20) begin
        logic [31:0] data;
        data = model.next_random();
        data[7:0] = 8'(model.pick(4));
        data[31] = model.pick(3) != 0;
        write_reg(RegBlockBase + 12'(16 * sm), data, (model.pick(4
                  ) == 0) ? 4'(model.next_random()) : 4'hf);
      end else if (choice < 30) begin
        write_reg(RegBlockBase + 12'(16 * sm + 4 + 4 * model.pick(2)), model.next_random(),
                  4'(model.next_random()));
      end else if (choice < 42) begin
        write_reg(RegLaunch, 32'(model.pick(4)));
      end else if (choice < 50) begin
        if (model.live[sm]) begin
          exit_block(sm);
        end
      end else if (choice < 65) begin
        empty_batch(batch);
        for (int index = 0; index < Reports; index++) begin
          if (model.pick(4) == 0) begin
            batch[index] = model.make_report(3'(1 + model.pick(7)));
            if (model.pick(3) == 0) begin
              batch[index].extra = 4'(model.next_random());
              batch[index].extra_ce = 4'(model.pick(32'(batch[index].extra) + 1));
            end
          end
        end
        send_reports(batch);
        // Let the reports reach the log before the next access can race them
        settle();
      end else if (choice < 70) begin
        write_reg(RegErrStatus, model.next_random());
      end else if (choice < 74) begin
        write_reg(RegIrqEnable, model.next_random());
      end else if (choice < 78) begin
        write_reg(RegRemoteShare, model.next_random(), 4'(model.next_random()));
      end else if (choice < 82) begin
        write_reg(RegEccInject, model.next_random(), 4'(model.next_random()));
      end else if (choice < 86) begin
        write_reg(12'(model.next_random()), model.next_random(), 4'(model.next_random()));
      end else if (choice < 88) begin
        #0.2;
        init_done = init_done ^ (Sms'(1) << sm);
        @(posedge clk);
      end else if (choice < 90) begin
        #0.2;
        cbar_phase   = cbar_phase ^ Sms'(model.next_random());
        cbar_arrived = cbar_arrived ^ Sms'(model.next_random());
        exit_busy    = exit_busy ^ Sms'(model.next_random());
        @(posedge clk);
      end else begin
        settle();
        read_reg((model.pick(2) == 0) ? 12'(4 * model.pick(24)) : RegBlockBase + 12'(4 * model.pick(
                 4 * Sms)));
      end
      if (step % 100 == 99) begin
        settle();
        check_all();
      end
    end
    settle();
    check_all();
    for (int index = 0; index < Sms; index++) begin
      if (model.live[index]) begin
        exit_block(index);
      end
    end
    #0.2;
    init_done = '1;
    cbar_phase = '0;
    cbar_arrived = '0;
    exit_busy = '0;
    write_reg(RegEccInject, 32'h0);
  endtask

  // Reset in mid-traffic, then an access in the first cycle after it
  task automatic test_reset_midway();
    logic    [31:0] data;
    bit             slverr;
    logic    [11:0] first_reads[2] = '{RegWatchExpired, RegWatchWaitExpired};
    report_t        batch  [Reports];
    $display("[%s] reset in mid-traffic", Name);
    stage_block(0, 8'h7, 0, 1, 4, 1'b1);
    write_reg(RegLaunch, 32'h7);
    write_reg(RegRemoteShare, 32'd12);
    write_reg(RegIrqEnable, 32'd1);
    if (Cfg.ecc) begin
      write_reg(RegEccInject, 32'h8000_0100);
    end
    empty_batch(batch);
    batch[0] = model.make_report(KindRange);
    send_reports(batch);

    // Drop reset in the access phase of a write; the write waits and completes after reset
    apb_post(1'b1, RegRemoteShare, 32'd9, 4'hf);
    @(posedge clk);
    #0.5;
    rst_n = 1'b0;
    #0.1;
    model.check("pready in reset", -1, 32'(pready), 32'd0);
    model.check("irq in reset", -1, 32'(irq), 32'd0);
    repeat (2) @(posedge clk);
    model.reset();
    check_outputs();
    #0.2;
    rst_n = 1'b1;
    apb_wait(data, slverr);
    void'(model.write(RegRemoteShare, 32'd9, 4'hf));
    model.check("pslverr of a write held across reset", -1, 32'(slverr), 32'd0);
    check_all();

    // Start a read in the first cycle after reset
    #0.2;
    rst_n = 1'b0;
    repeat (2) @(posedge clk);
    #0.2;
    rst_n = 1'b1;
    model.reset();
    apb(1'b0, RegVersion, '0, '0, data, slverr);
    model.check("first read after reset", -1, data, ExpectVersion);
    model.check("pslverr of first read after reset", -1, 32'(slverr), 32'd0);
    check_all();

    // Read the watchdog's status in the first cycle after a reset, when nothing can have aged
    foreach (first_reads[index]) begin
      #0.2;
      rst_n = 1'b0;
      repeat (2) @(posedge clk);
      #0.2;
      rst_n = 1'b1;
      model.reset();
      read_reg(first_reads[index]);
    end
    check_all();

    // Start a read while in reset; it completes after the release
    #0.2;
    rst_n = 1'b0;
    apb_post(1'b0, RegId, '0, '0);
    repeat (3) @(posedge clk);
    model.check("pready in reset", -1, 32'(pready), 32'd0);
    #0.2;
    rst_n = 1'b1;
    model.reset();
    apb_wait(data, slverr);
    model.check("read held across reset", -1, data, ExpectId);
    write_reg(RegRemoteShare, 32'd3);
    check_all();
  endtask

  // Drive and run
  initial begin
    model = new(Cfg, Name, Seed);
    done = 1'b0;
    failed = 1'b0;
    rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    ecc_inject_taken = '0;
    node_exit = '0;
    err = '0;
    exit_busy = '0;
    exit_start = '0;
    cbar_phase = '0;
    cbar_arrived = '0;
    watch = '0;
    for (int sm = 0; sm < Sms; sm++) begin
      init_done[sm] = (sm % 3) != 1;
    end
    model.reset();
    repeat (3) @(posedge clk);
    #0.2;
    rst_n = 1'b1;
    @(posedge clk);

    test_reset_values();
    #0.2;
    init_done = '1;
    @(posedge clk);
    read_reg(RegStatus);
    test_read_write();
    test_slverr();
    test_strobes();
    test_launch();
    test_error_log();
    test_clear_race();
    test_saturation();
    test_extra_errors();
    test_inject();
    test_watchdog();
    test_random();
    test_reset_midway();

    failed = (model.errors != 0);
    if (failed) begin
      $display("FAIL ctrl %s: %0d of %0d checks failed", Name, model.errors, model.checks);
    end else begin
      $display("PASS ctrl %s: %0d checks", Name, model.checks);
    end
    done = 1'b1;
  end

  // Stop at the first failed check where only the first failure matters, as in a mutant run
  initial begin
    if ($test$plusargs("stop_on_fail")) begin
      forever begin
        @(posedge clk);
        if (model != null && model.errors != 0) begin
          $fatal(1, "ctrl %s: stopped at its first failed check", Name);
        end
      end
    end
  end

endmodule
