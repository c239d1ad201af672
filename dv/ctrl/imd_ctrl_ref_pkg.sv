// Control unit reference model

package imd_ctrl_ref_pkg;
  import imd_pkg::*;

  // Register offsets and values from the register map
  localparam logic [11:0] RegId = 12'h000;
  localparam logic [11:0] RegVersion = 12'h004;
  localparam logic [11:0] RegFeatures = 12'h008;
  localparam logic [11:0] RegParams = 12'h00c;
  localparam logic [11:0] RegSmem = 12'h010;
  localparam logic [11:0] RegStatus = 12'h014;
  localparam logic [11:0] RegRemoteShare = 12'h018;
  localparam logic [11:0] RegEccInject = 12'h01c;
  localparam logic [11:0] RegLaunch = 12'h020;
  localparam logic [11:0] RegLaunchStatus = 12'h024;
  localparam logic [11:0] RegErrStatus = 12'h030;
  localparam logic [11:0] RegErrInfo = 12'h034;
  localparam logic [11:0] RegErrOffset = 12'h038;
  localparam logic [11:0] RegErrCount = 12'h03c;
  localparam logic [11:0] RegIrqEnable = 12'h040;
  localparam logic [11:0] RegCeCount = 12'h044;
  localparam logic [11:0] RegWatchLimit = 12'h050;
  localparam logic [11:0] RegWatchWaitLimit = 12'h054;
  localparam logic [11:0] RegWatchExpired = 12'h058;
  localparam logic [11:0] RegWatchWaitExpired = 12'h05c;
  localparam logic [11:0] RegLast = 12'h05c;
  localparam logic [11:0] RegBlockBase = 12'h100;
  localparam logic [31:0] ExpectId = 32'h494d_4453;
  localparam logic [31:0] ExpectVersion = 32'h0001_0000;
  localparam logic [31:0] BlockCfgMask = 32'h80ff_ffff;
  localparam logic [2:0] KindCorrected = 3'd1;
  localparam logic [2:0] KindUncorrected = 3'd2;
  localparam logic [2:0] KindExited = 3'd3;
  localparam logic [2:0] KindRange = 3'd4;
  localparam logic [2:0] KindLaunch = 3'd5;
  localparam logic [2:0] KindWatchdog = 3'd6;
  localparam logic [2:0] KindPosted = 3'd7;
  localparam int unsigned CountMax = 32'h0000_ffff;
  localparam int unsigned ExtraMax = 15;
  localparam int unsigned LimitReset = 64;
  localparam int unsigned LimitUnit = 1024;

  // Watchdog offsets: item class in bits 10:8, index in bits 6:0
  localparam int unsigned ClassTracker = 0;
  localparam int unsigned ClassCopy = 1;
  localparam int unsigned ClassFence = 2;
  localparam int unsigned ClassExit = 3;
  localparam int unsigned ClassWait = 4;

  // Addresses that must stay unmapped in every build
  localparam int unsigned UnmappedCount = 14;
  localparam logic [11:0] Unmapped[UnmappedCount] = '{
      12'h028,
      12'h02c,
      12'h048,
      12'h04c,
      12'h060,
      12'h064,
      12'h080,
      12'h0f8,
      12'h0fc,
      12'h200,
      12'hffc,
      12'h001,
      12'h102,
      12'h01b
  };

  typedef struct {
    bit        valid;
    bit [2:0]  kind;
    bit [3:0]  source;
    bit [17:0] offset;
    bit [3:0]  extra;
    bit [3:0]  extra_ce;
  } report_t;

  class imd_ctrl_ref;
    string                    name;
    cfg_t                     cfg;
    int                       sms;
    int unsigned              rng;
    int                       errors;
    int                       checks;

    // Register state
    bit          [       4:0] share;
    bit                       irq_enable;
    bit          [       3:0] inject_sm;
    bit                       inject_double;
    bit                       inject_armed;
    bit          [       1:0] launch_result;
    bit          [       7:0] launch_id;
    bit          [      15:0] watch_limit;
    bit          [      15:0] watch_wait_limit;
    bit          [MaxSms-1:0] watch_expired;
    bit          [MaxSms-1:0] watch_wait_expired;
    bit          [MaxSms-1:0] watch_care;
    bit          [      31:0] block_cfg          [MaxSms];
    bit          [      31:0] rank_map0          [MaxSms];
    bit          [      31:0] rank_map1          [MaxSms];

    // Node state
    bit                       live               [MaxSms];
    bit                       launched           [MaxSms];
    bit          [      31:0] live_cfg           [MaxSms];
    bit          [      63:0] live_map           [MaxSms];

    // Error log
    bit                       log_valid;
    bit          [       2:0] log_kind;
    bit          [       3:0] log_reporter;
    bit          [       3:0] log_source;
    bit          [      17:0] log_offset;
    int                       log_count;
    int                       ce_count;

    function new(cfg_t build, string build_name, int unsigned seed);
      cfg = build;
      sms = int'(build.cluster_sms);
      name = build_name;
      rng = seed;
      errors = 0;
      checks = 0;
      reset();
    endfunction

    // Seeded xorshift
    function int unsigned next_random();
      rng ^= rng << 13;
      rng ^= rng >> 17;
      rng ^= rng << 5;
      return rng;
    endfunction

    function int unsigned pick(int unsigned limit);
      return next_random() % limit;
    endfunction

    // Count a check; the message is formatted only on a mismatch
    function void check(string what, int index, logic [31:0] got, logic [31:0] expected,
                        logic [31:0] care = '1);
      checks++;
      if (((got ^ expected) & care) != '0) begin
        errors++;
        if (errors <= 20) begin
          $display("[%s] ERROR at %0t: %s 0x%0h: got %08h, expected %08h (mask %08h)", name, $time,
                   what, index, got, expected, care);
        end
      end
    endfunction

    function void clear_log();
      log_valid = 1'b0;
      log_kind = '0;
      log_reporter = '0;
      log_source = '0;
      log_offset = '0;
      log_count = 0;
      ce_count = 0;
    endfunction

    function void reset();
      share = 5'd4;
      irq_enable = 1'b0;
      inject_sm = '0;
      inject_double = 1'b0;
      inject_armed = 1'b0;
      launch_result = '0;
      launch_id = '0;
      watch_limit = 16'(LimitReset);
      watch_wait_limit = '0;
      watch_expired = '0;
      watch_wait_expired = '0;
      watch_care = '1;
      for (int sm = 0; sm < MaxSms; sm++) begin
        block_cfg[sm] = '0;
        rank_map0[sm] = '0;
        rank_map1[sm] = '0;
        live[sm] = 1'b0;
        launched[sm] = 1'b0;
        live_cfg[sm] = '0;
        live_map[sm] = '0;
      end
      clear_log();
    endfunction

    function int unsigned saturate(int unsigned count);
      return (count > CountMax) ? CountMax : count;
    endfunction

    // Apply one report and the unreported errors it carries, in arrival order
    function void report(bit [2:0] kind, bit [3:0] reporter, bit [3:0] source, bit [17:0] offset,
                         bit [3:0] extra = '0, bit [3:0] extra_ce = '0);
      bit take;
      take = !log_valid || (log_kind == KindCorrected && kind == KindUncorrected);
      if (log_valid && log_count < CountMax) begin
        log_count++;
      end
      if (take) begin
        log_valid = 1'b1;
        log_kind = kind;
        log_reporter = reporter;
        log_source = source;
        log_offset = offset;
      end
      if (kind == KindCorrected && ce_count < CountMax) begin
        ce_count++;
      end

      // Unreported errors never take the record, and the report names its corrected ones
      log_count = saturate(log_count + 32'(extra));
      ce_count  = saturate(ce_count + 32'(extra_ce));
    endfunction

    // Launch as the register map states it
    function void launch(bit [7:0] id);
      bit [MaxSms-1:0] marked;
      int              first_offending;
      marked = '0;
      first_offending = -1;
      for (int sm = 0; sm < sms; sm++) begin
        marked[sm] = block_cfg[sm][31] && (block_cfg[sm][7:0] == id);
      end
      for (int sm = sms - 1; sm >= 0; sm--) begin
        if (live[sm] && (live_cfg[sm][7:0] == id || marked[sm])) begin
          first_offending = sm;
        end
      end
      launch_id = id;
      if (marked == '0 || first_offending >= 0) begin
        launch_result = 2'd2;
        report(KindLaunch, (first_offending < 0) ? 4'd0 : 4'(first_offending), 4'd0, 18'(id));
      end else begin
        launch_result = 2'd1;
        for (int sm = 0; sm < sms; sm++) begin
          if (marked[sm]) begin
            live[sm] = 1'b1;
            launched[sm] = 1'b1;
            live_cfg[sm] = block_cfg[sm] & 32'h00ff_ffff;
            live_map[sm] = {rank_map1[sm], rank_map0[sm]};
            block_cfg[sm][31] = 1'b0;
          end
        end
      end
    endfunction

    function logic [31:0] merge(logic [31:0] old_word, logic [31:0] new_word, logic [3:0] strobe);
      logic [31:0] merged;
      for (int b = 0; b < 4; b++) begin
        merged[8*b+:8] = strobe[b] ? new_word[8*b+:8] : old_word[8*b+:8];
      end
      return merged;
    endfunction

    function bit per_sm(logic [11:0] addr, output int sm, output int index);
      sm = int'(addr[7:4]);
      index = int'(addr[3:2]);
      return addr[11:8] == 4'h1 && addr[1:0] == 2'b00 && sm < sms;
    endfunction

    // Expected read of one address
    function void read(logic [11:0] addr, logic [MaxSms-1:0] init_done, logic [MaxSms-1:0] phase,
                       logic [MaxSms-1:0] arrived, logic [MaxSms-1:0] exiting,
                       output logic [31:0] value, output logic [31:0] care, output bit slverr);
      int sm;
      int index;
      logic [MaxSms-1:0] present;
      value = '0;
      care = '1;
      slverr = 1'b0;
      present = '0;
      for (int bit_index = 0; bit_index < sms; bit_index++) begin
        present[bit_index] = 1'b1;
      end
      if (per_sm(addr, sm, index)) begin
        unique case (index)
          0: value = block_cfg[sm];
          1: value = rank_map0[sm];
          2: value = rank_map1[sm];
          default: begin
            value = {
              12'b0,
              live_cfg[sm][11:8],
              live_cfg[sm][7:0],
              3'b0,
              exiting[sm],
              arrived[sm],
              phase[sm],
              init_done[sm],
              live[sm]
            };
            if (!live[sm] && launched[sm]) begin
              care = 32'h0000_0003;
            end
          end
        endcase
        return;
      end
      unique case (addr)
        RegId: value = ExpectId;
        RegVersion: value = ExpectVersion;
        RegFeatures: value = {29'b0, cfg.ecc, cfg.fpamo, cfg.mcast};
        RegParams: value = {8'b0, 8'(cfg.trackers), 8'(cfg.banks), 8'(cfg.cluster_sms)};
        RegSmem: value = 32'(cfg.smem_kib);
        RegStatus: value = {init_done & present, 15'b0, (init_done & present) == present};
        RegRemoteShare: value = 32'(share);
        RegEccInject: value = cfg.ecc ? {inject_armed, 22'b0, inject_double, 4'b0, inject_sm} : '0;
        RegLaunch: slverr = 1'b1;
        RegLaunchStatus: value = {16'b0, launch_id, 6'b0, launch_result};
        RegErrStatus:
        value = {29'b0, log_valid && log_kind == KindUncorrected, log_count != 0, log_valid};
        RegErrInfo: value = {16'b0, log_source, log_reporter, 5'b0, log_kind};
        RegErrOffset: value = 32'(log_offset);
        RegErrCount: value = 32'(log_count);
        RegIrqEnable: value = {31'b0, irq_enable};
        RegCeCount: value = 32'(ce_count);
        RegWatchLimit: value = 32'(watch_limit);
        RegWatchWaitLimit: value = 32'(watch_wait_limit);
        RegWatchExpired: begin
          value = 32'(watch_expired);
          care  = 32'(watch_care);
        end
        RegWatchWaitExpired: begin
          value = 32'(watch_wait_expired);
          care  = 32'(watch_care);
        end
        default: slverr = 1'b1;
      endcase
    endfunction

    // Expected effect of one write; returns the expected pslverr
    function bit write(logic [11:0] addr, logic [31:0] data, logic [3:0] strobe);
      int sm;
      int index;
      if (per_sm(addr, sm, index)) begin
        unique case (index)
          0: block_cfg[sm] = merge(block_cfg[sm], data, strobe) & BlockCfgMask;
          1: rank_map0[sm] = merge(rank_map0[sm], data, strobe);
          2: rank_map1[sm] = merge(rank_map1[sm], data, strobe);
          default: return 1'b1;
        endcase
        return 1'b0;
      end
      unique case (addr)
        RegRemoteShare: if (strobe[0]) share = data[4:0];
        RegEccInject: begin
          if (cfg.ecc) begin
            if (strobe[0]) inject_sm = data[3:0];
            if (strobe[1]) inject_double = data[8];
            if (strobe[3]) inject_armed = data[31];
          end
        end
        RegLaunch: launch(data[7:0]);
        RegErrStatus: if (data[0]) clear_log();
        RegIrqEnable: if (strobe[0]) irq_enable = data[0];
        RegWatchLimit: watch_limit = 16'(merge(32'(watch_limit), data, strobe));
        RegWatchWaitLimit: watch_wait_limit = 16'(merge(32'(watch_wait_limit), data, strobe));
        default: return 1'b1;
      endcase
      return 1'b0;
    endfunction

    // Compare the outputs toward the nodes and the host
    function void check_outputs(logic irq, logic [ShareW-1:0] remote_share,
                                ecc_inject_t [MaxSms-1:0] inject, node_cfg_t [MaxSms-1:0] node_cfg);
      check("irq", -1, 32'(irq), 32'(irq_enable && log_valid));
      check("remote_share", -1, 32'(remote_share), (share > 16) ? 32'd16 : 32'(share));
      for (int sm = 0; sm < sms; sm++) begin
        bit armed;
        armed = cfg.ecc && inject_armed && (inject_sm == 4'(sm));
        check("ecc_inject.armed of SM", sm, 32'(inject[sm].armed), 32'(armed));
        if (armed) begin
          check("ecc_inject.double_bit of SM", sm, 32'(inject[sm].double_bit), 32'(inject_double));
        end
        check("node_cfg.live of SM", sm, 32'(node_cfg[sm].live), 32'(live[sm]));
        if (live[sm]) begin
          check("node_cfg.cluster of SM", sm, 32'(node_cfg[sm].cluster), 32'(live_cfg[sm][7:0]));
          check("node_cfg.rank of SM", sm, 32'(node_cfg[sm].rank), 32'(live_cfg[sm][11:8]));
          check("node_cfg.size of SM", sm, 32'(node_cfg[sm].size), 32'(live_cfg[sm][16:12]));
          check("node_cfg.warps of SM", sm, 32'(node_cfg[sm].warps), 32'(live_cfg[sm][23:17]));
          for (int rank = 0; rank < MaxSms; rank++) begin
            check("node_cfg.rank_map of SM and rank", 16 * sm + rank,
                  32'(node_cfg[sm].rank_map[rank]), 32'(live_map[sm][4*rank+:4]));
          end
        end
      end
    endfunction

    function report_t make_report(bit [2:0] kind);
      report_t made;
      made.valid = 1'b1;
      made.kind = kind;
      made.source = 4'(pick(sms));
      made.offset = 18'(next_random());
      made.extra = '0;
      made.extra_ce = '0;
      return made;
    endfunction

    function report_t make_report_extra(bit [2:0] kind, bit [3:0] extra);
      report_t made;
      made = make_report(kind);
      made.extra = extra;
      made.extra_ce = 4'(pick(32'(extra) + 1));
      return made;
    endfunction
  endclass

endpackage
