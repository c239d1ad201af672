// Control registers and launch

module imd_ctrl
  import imd_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault,
    localparam int unsigned Sms = Cfg.cluster_sms
) (
    input  logic                            clk,
    /* verilator lint_off SYNCASYNCNET */  // The assertions sample rst_n in disable iff
    input  logic                            rst_n,
    /* verilator lint_on SYNCASYNCNET */
    // APB4 slave
    input  logic                            psel_i,
    input  logic                            penable_i,
    input  logic                            pwrite_i,
    input  logic        [ApbAddrW-1:0]      paddr_i,
    input  logic        [        31:0]      pwdata_i,
    input  logic        [         3:0]      pstrb_i,
    input  logic        [         2:0]      pprot_i,
    output logic        [        31:0]      prdata_o,
    output logic                            pready_o,
    output logic                            pslverr_o,
    output logic                            irq_o,
    // Node control
    output node_cfg_t   [     Sms-1:0]      node_cfg_o,
    output logic        [  ShareW-1:0]      remote_share_o,
    output ecc_inject_t [     Sms-1:0]      ecc_inject_o,
    input  logic        [     Sms-1:0]      ecc_inject_taken_i,
    input  logic        [     Sms-1:0]      init_done_i,
    input  err_report_t [     Sms-1:0][1:0] err_i,
    input  logic        [     Sms-1:0]      node_exit_i,
    // Block state, barrier and watchdog
    input  logic        [     Sms-1:0]      exit_busy_i,
    input  logic        [     Sms-1:0]      exit_start_i,
    input  logic        [     Sms-1:0]      cbar_phase_i,
    input  logic        [     Sms-1:0]      cbar_arrived_i,
    input  watch_t      [     Sms-1:0]      watch_i
);

  localparam int unsigned CountW = 16;
  localparam int unsigned LimitW = 16;
  localparam logic [LimitW-1:0] LimitReset = LimitW'(64);
  localparam logic [ShareW-1:0] ShareFull = ShareW'(16);
  localparam logic [ShareW-1:0] ShareReset = ShareW'(4);

  // Register offsets
  localparam logic [ApbAddrW-1:0] AddrId = 12'h000;
  localparam logic [ApbAddrW-1:0] AddrVersion = 12'h004;
  localparam logic [ApbAddrW-1:0] AddrFeatures = 12'h008;
  localparam logic [ApbAddrW-1:0] AddrParams = 12'h00c;
  localparam logic [ApbAddrW-1:0] AddrSmem = 12'h010;
  localparam logic [ApbAddrW-1:0] AddrStatus = 12'h014;
  localparam logic [ApbAddrW-1:0] AddrRemoteShare = 12'h018;
  localparam logic [ApbAddrW-1:0] AddrEccInject = 12'h01c;
  localparam logic [ApbAddrW-1:0] AddrLaunch = 12'h020;
  localparam logic [ApbAddrW-1:0] AddrLaunchStatus = 12'h024;
  localparam logic [ApbAddrW-1:0] AddrErrStatus = 12'h030;
  localparam logic [ApbAddrW-1:0] AddrErrInfo = 12'h034;
  localparam logic [ApbAddrW-1:0] AddrErrOffset = 12'h038;
  localparam logic [ApbAddrW-1:0] AddrErrCount = 12'h03c;
  localparam logic [ApbAddrW-1:0] AddrIrqEnable = 12'h040;
  localparam logic [ApbAddrW-1:0] AddrCeCount = 12'h044;
  localparam logic [ApbAddrW-1:0] AddrWatchLimit = 12'h050;
  localparam logic [ApbAddrW-1:0] AddrWatchWaitLimit = 12'h054;
  localparam logic [ApbAddrW-1:0] AddrWatchExpired = 12'h058;
  localparam logic [ApbAddrW-1:0] AddrWatchWaitExpired = 12'h05c;

  // Per-SM registers sit at 0x100 + 16 * sm
  localparam logic [ApbAddrW-9:0] BlockPage = 4'h1;

  // Register selects
  typedef enum logic [4:0] {
    RegNone,
    RegId,
    RegVersion,
    RegFeatures,
    RegParams,
    RegSmem,
    RegStatus,
    RegRemoteShare,
    RegEccInject,
    RegLaunch,
    RegLaunchStatus,
    RegErrStatus,
    RegErrInfo,
    RegErrOffset,
    RegErrCount,
    RegIrqEnable,
    RegCeCount,
    RegWatchLimit,
    RegWatchWaitLimit,
    RegWatchExpired,
    RegWatchWaitExpired,
    RegBlockCfg,
    RegRankMap0,
    RegRankMap1,
    RegBlockState
  } reg_e;

  typedef enum logic [1:0] {
    LaunchNone    = 2'd0,
    LaunchDone    = 2'd1,
    LaunchRefused = 2'd2
  } launch_result_e;

  // Staged block configuration, as held in BLOCK_CFG
  typedef struct packed {
    logic                  member;
    logic [WarpW:0]        warps;
    logic [RankW:0]        size;
    logic [RankW-1:0]      rank;
    logic [ClusterIdW-1:0] cluster;
  } block_cfg_t;

  typedef logic [MaxSms-1:0][SmW-1:0] rank_map_t;

  function automatic logic [31:0] merge_bytes(logic [31:0] old_word, logic [31:0] new_word,
                                              logic [3:0] strobe);
    logic [31:0] merged;
    for (int b = 0; b < 4; b++) begin
      merged[8*b+:8] = strobe[b] ? new_word[8*b+:8] : old_word[8*b+:8];
    end
    return merged;
  endfunction

  function automatic logic [31:0] block_cfg_word(block_cfg_t cfg);
    return {cfg.member, 7'b0, cfg.warps, cfg.size, cfg.rank, cfg.cluster};
  endfunction

  // Write BLOCK_CFG fields under byte strobes, reserved bits 30:24 already dropped
  function automatic block_cfg_t block_cfg_write(block_cfg_t old_cfg, logic [24:0] word,
                                                 logic [3:0] strobe);
    block_cfg_t cfg;
    cfg.cluster = strobe[0] ? word[7:0] : old_cfg.cluster;
    cfg.rank = strobe[1] ? word[11:8] : old_cfg.rank;
    cfg.size = {
      strobe[2] ? word[16] : old_cfg.size[4], strobe[1] ? word[15:12] : old_cfg.size[3:0]
    };
    cfg.warps = strobe[2] ? word[23:17] : old_cfg.warps;
    cfg.member = strobe[3] ? word[24] : old_cfg.member;
    return cfg;
  endfunction

  // APB phases
  logic                            pready_q;
  logic                            capture;
  logic                            write_q;
  reg_e                            write_sel_q;
  logic           [       Sms-1:0] write_sm_q;
  logic           [          31:0] write_data_q;
  logic           [           3:0] write_strobe_q;
  reg_e                            reg_sel;
  logic           [       SmW-1:0] reg_sm;
  logic           [       Sms-1:0] reg_sm_onehot;
  logic                            readable;
  logic                            writable;
  logic                            decode_error;
  logic           [          31:0] read_data;
  logic           [          31:0] prdata_q;
  logic                            pslverr_q;
  logic           [           2:0] unused_prot;

  // Global registers
  logic           [    ShareW-1:0] share_q;
  logic                            irq_enable_q;
  launch_result_e                  launch_result_q;
  logic           [ClusterIdW-1:0] launch_id_q;
  logic           [    LimitW-1:0] watch_limit_q;
  logic           [    LimitW-1:0] watch_wait_limit_q;

  // Watchdog
  err_report_t                     watch_err;
  logic           [       Sms-1:0] watch_expired;
  logic           [       Sms-1:0] watch_wait_expired;

  // ECC injection
  logic           [          31:0] inject_word;

  // Per-SM staging and live state
  block_cfg_t     [       Sms-1:0] block_cfg_q;
  rank_map_t      [       Sms-1:0] rank_map_q;
  node_cfg_t      [       Sms-1:0] node_cfg_q;
  logic           [       Sms-1:0] live;
  block_cfg_t                      sel_block_cfg;
  rank_map_t                       sel_rank_map;
  logic                            sel_live;
  logic           [ClusterIdW-1:0] sel_cluster;
  logic           [     RankW-1:0] sel_rank;
  logic                            sel_init_done;
  logic                            sel_phase;
  logic                            sel_arrived;
  logic                            sel_exiting;

  // Launch plan, formed in the setup phase
  logic           [ClusterIdW-1:0] plan_id;
  logic           [       Sms-1:0] plan_marked;
  logic           [       Sms-1:0] plan_offending;
  logic           [       Sms-1:0] plan_first;
  logic           [       SmW-1:0] plan_sm;
  logic           [       Sms-1:0] plan_members_q;
  logic                            plan_refuse_q;
  logic           [       SmW-1:0] plan_sm_q;
  logic           [ClusterIdW-1:0] plan_id_q;
  logic                            launch_commit;
  logic                            launch_ok;
  logic                            launch_refused;

  // Error log
  logic                            log_clear;
  logic                            log_valid;
  logic                            log_overflow;
  logic                            log_uncorrectable;
  err_kind_e                       log_kind;
  logic           [       SmW-1:0] log_reporter;
  logic           [       SmW-1:0] log_source;
  logic           [   OffsetW-1:0] log_offset;
  logic           [    CountW-1:0] log_count;
  logic           [    CountW-1:0] log_ce_count;

  // Decode the address
  always_comb begin
    reg_sel = RegNone;
    reg_sm  = paddr_i[7:4];
    if (paddr_i[1:0] == 2'b00) begin
      if (paddr_i[ApbAddrW-1:8] == BlockPage) begin
        if (32'(paddr_i[7:4]) < Sms) begin
          unique case (paddr_i[3:2])
            2'd0: reg_sel = RegBlockCfg;
            2'd1: reg_sel = RegRankMap0;
            2'd2: reg_sel = RegRankMap1;
            default: reg_sel = RegBlockState;
          endcase
        end
      end else begin
        unique case (paddr_i)
          AddrId: reg_sel = RegId;
          AddrVersion: reg_sel = RegVersion;
          AddrFeatures: reg_sel = RegFeatures;
          AddrParams: reg_sel = RegParams;
          AddrSmem: reg_sel = RegSmem;
          AddrStatus: reg_sel = RegStatus;
          AddrRemoteShare: reg_sel = RegRemoteShare;
          AddrEccInject: reg_sel = RegEccInject;
          AddrLaunch: reg_sel = RegLaunch;
          AddrLaunchStatus: reg_sel = RegLaunchStatus;
          AddrErrStatus: reg_sel = RegErrStatus;
          AddrErrInfo: reg_sel = RegErrInfo;
          AddrErrOffset: reg_sel = RegErrOffset;
          AddrErrCount: reg_sel = RegErrCount;
          AddrIrqEnable: reg_sel = RegIrqEnable;
          AddrCeCount: reg_sel = RegCeCount;
          AddrWatchLimit: reg_sel = RegWatchLimit;
          AddrWatchWaitLimit: reg_sel = RegWatchWaitLimit;
          AddrWatchExpired: reg_sel = RegWatchExpired;
          AddrWatchWaitExpired: reg_sel = RegWatchWaitExpired;
          default: reg_sel = RegNone;
        endcase
      end
    end
  end

  for (genvar sm = 0; sm < Sms; sm++) begin : g_sm_select
    assign reg_sm_onehot[sm] = (reg_sm == SmW'(sm));
  end

  assign readable = (reg_sel != RegNone) && (reg_sel != RegLaunch);
  assign writable = reg_sel inside {RegRemoteShare, RegEccInject, RegLaunch, RegErrStatus,
                                    RegIrqEnable, RegWatchLimit, RegWatchWaitLimit, RegBlockCfg,
                                    RegRankMap0, RegRankMap1};
  assign decode_error = pwrite_i ? !writable : !readable;

  // Sample the transfer in the setup phase, or again while an access waits
  assign capture = psel_i && (!penable_i || !pready_q);

  // A capture is always followed by the completing access cycle, because pready is high from the
  // second cycle after reset on. Writes therefore commit from these registers alone, which keeps
  // the APB inputs off the paths into the error log and the launch state.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pready_q  <= 1'b0;
      prdata_q  <= '0;
      pslverr_q <= 1'b0;
      write_q   <= 1'b0;
    end else begin
      pready_q  <= 1'b1;
      prdata_q  <= (capture && !pwrite_i && readable) ? read_data : '0;
      pslverr_q <= capture && decode_error;
      write_q   <= capture && pwrite_i;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_sel_q    <= RegNone;
      write_sm_q     <= '0;
      write_data_q   <= '0;
      write_strobe_q <= '0;
    end else if (capture) begin
      write_sel_q    <= reg_sel;
      write_sm_q     <= reg_sm_onehot;
      write_data_q   <= pwdata_i;
      write_strobe_q <= pstrb_i;
    end
  end

  assign prdata_o = prdata_q;
  assign pready_o = pready_q;
  assign pslverr_o = pslverr_q;
  assign unused_prot = pprot_i;

  // Select the addressed SM
  always_comb begin
    sel_block_cfg = '0;
    sel_rank_map  = '0;
    sel_live      = 1'b0;
    sel_cluster   = '0;
    sel_rank      = '0;
    sel_init_done = 1'b0;
    sel_phase     = 1'b0;
    sel_arrived   = 1'b0;
    sel_exiting   = 1'b0;
    for (int sm = 0; sm < Sms; sm++) begin
      if (reg_sm_onehot[sm]) begin
        sel_block_cfg = block_cfg_q[sm];
        sel_rank_map  = rank_map_q[sm];
        sel_live      = node_cfg_q[sm].live;
        sel_cluster   = node_cfg_q[sm].cluster;
        sel_rank      = node_cfg_q[sm].rank;
        sel_init_done = init_done_i[sm];
        sel_phase     = cbar_phase_i[sm];
        sel_arrived   = cbar_arrived_i[sm];
        sel_exiting   = exit_busy_i[sm];
      end
    end
  end

  // Read data
  always_comb begin
    read_data = '0;
    unique case (reg_sel)
      RegId: read_data = BlockId;
      RegVersion: read_data = BlockVersion;
      RegFeatures: read_data = {29'b0, Cfg.ecc, Cfg.fpamo, Cfg.mcast};
      RegParams: read_data = {8'b0, 8'(Cfg.trackers), 8'(Cfg.banks), 8'(Cfg.cluster_sms)};
      RegSmem: read_data = 32'(Cfg.smem_kib);
      RegStatus: read_data = {16'(init_done_i), 15'b0, &init_done_i};
      RegRemoteShare: read_data = 32'(share_q);
      RegEccInject: read_data = inject_word;
      RegLaunchStatus: read_data = {16'b0, launch_id_q, 6'b0, launch_result_q};
      RegErrStatus: read_data = {29'b0, log_uncorrectable, log_overflow, log_valid};
      RegErrInfo: read_data = {16'b0, log_source, log_reporter, 5'b0, log_kind};
      RegErrOffset: read_data = 32'(log_offset);
      RegErrCount: read_data = 32'(log_count);
      RegIrqEnable: read_data = {31'b0, irq_enable_q};
      RegCeCount: read_data = 32'(log_ce_count);
      RegWatchLimit: read_data = 32'(watch_limit_q);
      RegWatchWaitLimit: read_data = 32'(watch_wait_limit_q);
      RegWatchExpired: read_data = 32'(watch_expired);
      RegWatchWaitExpired: read_data = 32'(watch_wait_expired);
      RegBlockCfg: read_data = block_cfg_word(sel_block_cfg);
      RegRankMap0: read_data = sel_rank_map[7:0];
      RegRankMap1: read_data = sel_rank_map[15:8];
      RegBlockState:
      read_data = {
        12'b0,
        sel_rank,
        sel_cluster,
        3'b0,
        sel_exiting,
        sel_arrived,
        sel_phase,
        sel_init_done,
        sel_live
      };
      default: read_data = '0;
    endcase
  end

  // Global registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      share_q            <= ShareReset;
      irq_enable_q       <= 1'b0;
      watch_limit_q      <= LimitReset;
      watch_wait_limit_q <= '0;
    end else if (write_q) begin
      if (write_sel_q == RegRemoteShare && write_strobe_q[0]) begin
        share_q <= write_data_q[ShareW-1:0];
      end
      if (write_sel_q == RegIrqEnable && write_strobe_q[0]) begin
        irq_enable_q <= write_data_q[0];
      end
      if (write_sel_q == RegWatchLimit) begin
        watch_limit_q <= merge_bytes(32'(watch_limit_q), write_data_q, write_strobe_q) [LimitW-1:0];
      end
      if (write_sel_q == RegWatchWaitLimit) begin
        watch_wait_limit_q <=
            merge_bytes(32'(watch_wait_limit_q), write_data_q, write_strobe_q) [LimitW-1:0];
      end
    end
  end

  // Watch trackers, copies, fences, exits and parked waits
  imd_watchdog #(
      .Cfg(Cfg)
  ) u_watchdog (
      .clk           (clk),
      .rst_n         (rst_n),
      .watch_i       (watch_i),
      .exit_busy_i   (exit_busy_i),
      .exit_start_i  (exit_start_i),
      .limit_i       (watch_limit_q),
      .wait_limit_i  (watch_wait_limit_q),
      .report_o      (watch_err),
      .expired_o     (watch_expired),
      .wait_expired_o(watch_wait_expired)
  );

  assign remote_share_o = (share_q > ShareFull) ? ShareFull : share_q;

  // ECC injection, one SM at a time
  if (Cfg.ecc) begin : g_inject
    logic [SmW-1:0] inject_sm_q;
    logic [SmW-1:0] inject_sm_d;
    logic           inject_double_q;
    logic           inject_double_d;
    logic           inject_armed_q;
    logic           inject_armed_d;
    logic [Sms-1:0] armed_sm_q;
    logic [Sms-1:0] target_onehot;
    logic           taken;

    // Decode the armed SM into a register of its own, so each node's arm leaves from a flop
    for (genvar sm = 0; sm < Sms; sm++) begin : g_target
      assign target_onehot[sm] = (inject_sm_q == SmW'(sm));
      assign ecc_inject_o[sm].armed = armed_sm_q[sm];
      assign ecc_inject_o[sm].double_bit = inject_double_q;
    end

    assign taken = inject_armed_q && |(ecc_inject_taken_i & target_onehot);

    // Drop the arm with the take it answers, so a write that skips byte 3 cannot revive it
    always_comb begin
      inject_sm_d     = inject_sm_q;
      inject_double_d = inject_double_q;
      inject_armed_d  = inject_armed_q && !taken;
      if (write_q && write_sel_q == RegEccInject) begin
        if (write_strobe_q[0]) begin
          inject_sm_d = write_data_q[SmW-1:0];
        end
        if (write_strobe_q[1]) begin
          inject_double_d = write_data_q[8];
        end
        if (write_strobe_q[3]) begin
          inject_armed_d = write_data_q[31];
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        inject_sm_q     <= '0;
        inject_double_q <= 1'b0;
        inject_armed_q  <= 1'b0;
        armed_sm_q      <= '0;
      end else begin
        inject_sm_q     <= inject_sm_d;
        inject_double_q <= inject_double_d;
        inject_armed_q  <= inject_armed_d;
        for (int sm = 0; sm < Sms; sm++) begin
          armed_sm_q[sm] <= inject_armed_d && (inject_sm_d == SmW'(sm));
        end
      end
    end

`ifndef SYNTHESIS
    armed_decode_a :
    assert property (@(posedge clk) disable iff (!rst_n)
                     armed_sm_q == (inject_armed_q ? target_onehot : '0));
`endif

    assign inject_word = {inject_armed_q, 22'b0, inject_double_q, 4'b0, inject_sm_q};
  end else begin : g_no_inject
    logic [Sms-1:0] unused_taken;

    assign unused_taken = ecc_inject_taken_i;
    assign inject_word  = '0;
    assign ecc_inject_o = '0;
  end

  // Plan a launch from the setup-phase write data
  assign plan_id = pwdata_i[ClusterIdW-1:0];

  for (genvar sm = 0; sm < Sms; sm++) begin : g_plan
    assign live[sm] = node_cfg_q[sm].live;
    assign plan_marked[sm] = block_cfg_q[sm].member && (block_cfg_q[sm].cluster == plan_id);
    assign plan_offending[sm] = live[sm] &&
        (plan_marked[sm] || (node_cfg_q[sm].cluster == plan_id));
  end

  assign plan_first[0] = plan_offending[0];
  for (genvar sm = 1; sm < Sms; sm++) begin : g_first
    assign plan_first[sm] = plan_offending[sm] && !(|plan_offending[sm-1:0]);
  end

  always_comb begin
    plan_sm = '0;
    for (int sm = 0; sm < Sms; sm++) begin
      plan_sm |= plan_first[sm] ? SmW'(sm) : '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plan_members_q <= '0;
      plan_refuse_q  <= 1'b0;
      plan_sm_q      <= '0;
      plan_id_q      <= '0;
    end else if (capture) begin
      plan_members_q <= plan_marked;
      plan_refuse_q  <= !(|plan_marked) || (|plan_offending);
      plan_sm_q      <= plan_sm;
      plan_id_q      <= plan_id;
    end
  end

  // Commit the launch in the access phase
  assign launch_commit = write_q && (write_sel_q == RegLaunch);
  assign launch_ok = launch_commit && !plan_refuse_q;
  assign launch_refused = launch_commit && plan_refuse_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      launch_result_q <= LaunchNone;
      launch_id_q     <= '0;
    end else if (launch_commit) begin
      launch_result_q <= plan_refuse_q ? LaunchRefused : LaunchDone;
      launch_id_q     <= plan_id_q;
    end
  end

  // Per-SM staging registers
  for (genvar sm = 0; sm < Sms; sm++) begin : g_block
    logic write_cfg;
    logic write_map0;
    logic write_map1;

    assign write_cfg  = write_q && write_sm_q[sm] && (write_sel_q == RegBlockCfg);
    assign write_map0 = write_q && write_sm_q[sm] && (write_sel_q == RegRankMap0);
    assign write_map1 = write_q && write_sm_q[sm] && (write_sel_q == RegRankMap1);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        block_cfg_q[sm] <= '0;
        rank_map_q[sm]  <= '0;
      end else begin
        if (write_cfg) begin
          block_cfg_q[sm] <= block_cfg_write(
              block_cfg_q[sm], {write_data_q[31], write_data_q[23:0]}, write_strobe_q);
        end else if (launch_ok && plan_members_q[sm]) begin
          block_cfg_q[sm].member <= 1'b0;
        end
        if (write_map0) begin
          rank_map_q[sm][7:0] <= merge_bytes(rank_map_q[sm][7:0], write_data_q, write_strobe_q);
        end
        if (write_map1) begin
          rank_map_q[sm][15:8] <= merge_bytes(rank_map_q[sm][15:8], write_data_q, write_strobe_q);
        end
      end
    end

    // Load the node at launch; only an exit clears it
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        node_cfg_q[sm] <= '0;
      end else if (launch_ok && plan_members_q[sm]) begin
        node_cfg_q[sm].live     <= 1'b1;
        node_cfg_q[sm].cluster  <= block_cfg_q[sm].cluster;
        node_cfg_q[sm].rank     <= block_cfg_q[sm].rank;
        node_cfg_q[sm].size     <= block_cfg_q[sm].size;
        node_cfg_q[sm].warps    <= block_cfg_q[sm].warps;
        node_cfg_q[sm].rank_map <= rank_map_q[sm];
      end else if (node_exit_i[sm]) begin
        node_cfg_q[sm].live <= 1'b0;
      end
    end
  end

  assign node_cfg_o = node_cfg_q;

  // Error log
  assign log_clear  = write_q && (write_sel_q == RegErrStatus) && write_data_q[0];

  imd_ctrl_errlog #(
      .Cfg(Cfg)
  ) u_errlog (
      .clk                 (clk),
      .rst_n               (rst_n),
      .err_i               (err_i),
      .watch_err_i         (watch_err),
      .launch_err_i        (launch_refused),
      .launch_err_sm_i     (plan_sm_q),
      .launch_err_cluster_i(plan_id_q),
      .clear_i             (log_clear),
      .valid_o             (log_valid),
      .overflow_o          (log_overflow),
      .uncorrectable_o     (log_uncorrectable),
      .kind_o              (log_kind),
      .reporter_o          (log_reporter),
      .source_o            (log_source),
      .offset_o            (log_offset),
      .count_o             (log_count),
      .ce_count_o          (log_ce_count)
  );

  assign irq_o = irq_enable_q && log_valid;

`ifndef SYNTHESIS
  // verilog_format: off
  // APB protocol
  enable_in_transfer_a :
  assert property (@(posedge clk) disable iff (!rst_n) penable_i |-> psel_i);
  setup_then_access_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   psel_i && !penable_i |=> psel_i && penable_i);
  access_after_setup_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   psel_i && penable_i |-> $past(psel_i && (!penable_i || !pready_o)));
  access_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   psel_i && penable_i |-> $stable(paddr_i) && $stable(pwrite_i));
  access_data_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   psel_i && penable_i && pwrite_i |-> $stable(pwdata_i) && $stable(pstrb_i));
  write_in_access_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   write_q |-> psel_i && penable_i && pready_o && pwrite_i);
  slverr_in_access_a :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr_o |-> psel_i && penable_i);

  // Node configuration
  for (genvar sm = 0; sm < Sms; sm++) begin : g_node_a
    cfg_stable_while_live_a :
    assert property (@(posedge clk) disable iff (!rst_n)
                     node_cfg_o[sm].live |=> !node_cfg_o[sm].live || $stable(node_cfg_o[sm]));
    live_by_launch_a :
    assert property (@(posedge clk) disable iff (!rst_n)
                     !node_cfg_o[sm].live |=> !node_cfg_o[sm].live ||
                                              $past(launch_ok && plan_members_q[sm]));
    exit_while_live_a :
    assert property (@(posedge clk) disable iff (!rst_n) node_exit_i[sm] |-> node_cfg_o[sm].live);
    inject_taken_armed_a :
    assert property (@(posedge clk) disable iff (!rst_n)
                     ecc_inject_taken_i[sm] |-> ecc_inject_o[sm].armed);
  end

  // ECC injection, share and interrupt
  logic [Sms-1:0] armed_by_sm;

  for (genvar sm = 0; sm < Sms; sm++) begin : g_armed_a
    assign armed_by_sm[sm] = ecc_inject_o[sm].armed;
  end

  inject_one_target_a :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(armed_by_sm));
  share_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n) remote_share_o <= ShareFull);
  irq_level_a :
  assert property (@(posedge clk) disable iff (!rst_n) irq_o == (irq_enable_q && log_valid));
  // verilog_format: on
`endif

endmodule
