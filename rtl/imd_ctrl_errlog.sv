// Control error log

module imd_ctrl_errlog
  import imd_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault,
    localparam int unsigned Sms = Cfg.cluster_sms,
    localparam int unsigned CountW = 16
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  err_report_t [       Sms-1:0][1:0] err_i,
    input  err_report_t                       watch_err_i,
    input  logic                              launch_err_i,
    input  logic        [       SmW-1:0]      launch_err_sm_i,
    input  logic        [ClusterIdW-1:0]      launch_err_cluster_i,
    input  logic                              clear_i,
    output logic                              valid_o,
    output logic                              overflow_o,
    output logic                              uncorrectable_o,
    output err_kind_e                         kind_o,
    output logic        [       SmW-1:0]      reporter_o,
    output logic        [       SmW-1:0]      source_o,
    output logic        [   OffsetW-1:0]      offset_o,
    output logic        [    CountW-1:0]      count_o,
    output logic        [    CountW-1:0]      ce_count_o
);

  localparam int unsigned NodeReports = 2 * Sms;
  localparam int unsigned ExtraW = $bits(err_i[0][0].extra);
  localparam int unsigned WeightW = ExtraW + 1;
  localparam int unsigned ReportMax = 2 ** ExtraW;
  localparam int unsigned NodeCountW = $clog2(ReportMax * NodeReports + 1);
  localparam int unsigned WatchCountW = ExtraW + 1;
  localparam int unsigned TreeLevels = (NodeReports > 1) ? $clog2(NodeReports) : 1;
  localparam int unsigned TreeLeaves = 2 ** TreeLevels;
  localparam int unsigned BatchW = NodeCountW + 2;
  localparam logic [CountW-1:0] CountMax = '1;

  typedef struct packed {
    logic               valid;
    err_kind_e          kind;
    logic [SmW-1:0]     reporter;
    logic [SmW-1:0]     source;
    logic [OffsetW-1:0] offset;
  } record_t;

  // Registered node reports
  record_t [ NodeReports-1:0]                 node_q;
  logic    [ NodeReports-1:0][    ExtraW-1:0] node_extra_q;
  logic    [ NodeReports-1:0][    ExtraW-1:0] node_extra_ce_q;

  // Summary of one cycle of node reports
  logic    [ NodeReports-1:0]                 node_valid;
  logic    [ NodeReports-1:0]                 node_ue;
  logic    [ NodeReports-1:0]                 node_ce;
  logic    [ NodeReports-1:0][   WeightW-1:0] node_weight;
  logic    [ NodeReports-1:0][   WeightW-1:0] node_ce_weight;
  logic    [2*TreeLeaves-1:1][NodeCountW-1:0] count_tree;
  logic    [2*TreeLeaves-1:1][NodeCountW-1:0] ce_tree;
  logic    [ NodeReports-1:0]                 first_onehot;
  logic    [ NodeReports-1:0]                 ue_onehot;
  record_t                                    first;
  record_t                                    first_ue;
  logic    [  NodeCountW-1:0]                 node_count;
  logic    [  NodeCountW-1:0]                 node_ce_count;
  record_t                                    first_q;
  record_t                                    first_ue_q;
  logic    [  NodeCountW-1:0]                 node_count_q;
  logic    [  NodeCountW-1:0]                 node_ce_count_q;

  // Watchdog report, one per cycle
  record_t                                    watch_q;
  logic    [ WatchCountW-1:0]                 watch_count_q;

  // Batch with the watchdog and the launch refusal behind the node reports
  record_t                                    refusal;
  record_t                                    batch_first;
  record_t                                    batch_pick;
  logic                                       batch_any;
  logic    [      BatchW-1:0]                 batch_count;

  // Log state
  record_t                                    record_q;
  logic    [      CountW-1:0]                 count_q;
  logic    [      CountW-1:0]                 ce_count_q;
  record_t                                    record_keep;
  record_t                                    record_fresh;
  logic    [        CountW:0]                 count_sum;
  logic    [        CountW:0]                 ce_sum;
  logic    [      CountW-1:0]                 count_keep;
  logic    [      CountW-1:0]                 ce_keep;
  logic    [      CountW-1:0]                 count_fresh;

  // Register node reports
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      node_q          <= '0;
      node_extra_q    <= '0;
      node_extra_ce_q <= '0;
    end else begin
      for (int sm = 0; sm < Sms; sm++) begin
        for (int port = 0; port < 2; port++) begin
          node_q[2*sm+port].valid    <= err_i[sm][port].valid;
          node_q[2*sm+port].kind     <= err_i[sm][port].kind;
          node_q[2*sm+port].reporter <= SmW'(sm);
          node_q[2*sm+port].source   <= err_i[sm][port].source;
          node_q[2*sm+port].offset   <= err_i[sm][port].offset;
          node_extra_q[2*sm+port]    <= err_i[sm][port].extra;
          node_extra_ce_q[2*sm+port] <= err_i[sm][port].extra_ce;
        end
      end
    end
  end

  for (genvar index = 0; index < NodeReports; index++) begin : g_flags
    assign node_valid[index] = node_q[index].valid;
    assign node_ue[index] = node_q[index].valid && (node_q[index].kind == ErrUncorrected);
    assign node_ce[index] = node_q[index].valid && (node_q[index].kind == ErrCorrected);
  end

  // Weigh each report as itself plus its unreported errors, and the corrected ones alone
  for (genvar index = 0; index < NodeReports; index++) begin : g_weight
    assign node_weight[index] = node_valid[index] ? WeightW'(node_extra_q[index]) + 1'b1 : '0;
    assign node_ce_weight[index] = node_valid[index] ?
        WeightW'(node_extra_ce_q[index]) + WeightW'(node_ce[index]) : '0;
  end

  // Pick the lowest report and the lowest uncorrectable one
  assign first_onehot[0] = node_valid[0];
  assign ue_onehot[0] = node_ue[0];
  for (genvar index = 1; index < NodeReports; index++) begin : g_pick
    assign first_onehot[index] = node_valid[index] && !(|node_valid[index-1:0]);
    assign ue_onehot[index] = node_ue[index] && !(|node_ue[index-1:0]);
  end

  always_comb begin
    first    = '0;
    first_ue = '0;
    for (int index = 0; index < NodeReports; index++) begin
      first |= first_onehot[index] ? node_q[index] : '0;
      first_ue |= ue_onehot[index] ? node_q[index] : '0;
    end
  end

  // Sum the weights in a balanced tree to keep the depth at the log of the report count
  always_comb begin
    count_tree = '0;
    ce_tree    = '0;
    for (int index = 0; index < NodeReports; index++) begin
      count_tree[TreeLeaves+index] = NodeCountW'(node_weight[index]);
      ce_tree[TreeLeaves+index]    = NodeCountW'(node_ce_weight[index]);
    end
    for (int branch = TreeLeaves - 1; branch >= 1; branch--) begin
      count_tree[branch] = count_tree[2*branch] + count_tree[2*branch+1];
      ce_tree[branch]    = ce_tree[2*branch] + ce_tree[2*branch+1];
    end
  end

  assign node_count    = count_tree[1];
  assign node_ce_count = ce_tree[1];

  // Register the watchdog report beside the node batch
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_q       <= '0;
      watch_count_q <= '0;
    end else begin
      watch_q.valid    <= watch_err_i.valid;
      watch_q.kind     <= ErrWatchdog;
      watch_q.reporter <= watch_err_i.source;
      watch_q.source   <= watch_err_i.source;
      watch_q.offset   <= watch_err_i.offset;
      watch_count_q    <= watch_err_i.valid ? WatchCountW'(watch_err_i.extra) + 1'b1 : '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_q         <= '0;
      first_ue_q      <= '0;
      node_count_q    <= '0;
      node_ce_count_q <= '0;
    end else begin
      first_q         <= first;
      first_ue_q      <= first_ue;
      node_count_q    <= node_count;
      node_ce_count_q <= node_ce_count;
    end
  end

  // Append the launch refusal
  assign refusal = '{
          valid: launch_err_i,
          kind: ErrLaunch,
          reporter: launch_err_sm_i,
          source: '0,
          offset: OffsetW'(launch_err_cluster_i)
      };
  assign batch_first = first_q.valid ? first_q : watch_q.valid ? watch_q : refusal;
  assign batch_any = batch_first.valid;
  assign batch_count = BatchW'(node_count_q) + BatchW'(watch_count_q) + BatchW'(launch_err_i);

  // Hold the first report, unless it is corrected and an uncorrectable one is in the batch
  assign batch_pick = (batch_first.kind == ErrCorrected && first_ue_q.valid) ? first_ue_q :
      batch_first;

  always_comb begin
    record_keep = record_q;
    if (!record_q.valid) begin
      record_keep = batch_any ? batch_pick : '0;
    end else if (record_q.kind == ErrCorrected && first_ue_q.valid) begin
      record_keep = first_ue_q;
    end
  end

  assign record_fresh = batch_any ? batch_pick : '0;

  // Count every report after the first
  // An empty log always holds a zero count, so it takes the fresh count and the decrement
  // stays off the adder.
  assign count_sum = {1'b0, count_q} + (CountW + 1)'(batch_count);
  assign ce_sum = {1'b0, ce_count_q} + (CountW + 1)'(node_ce_count_q);
  assign count_fresh = batch_any ? CountW'(batch_count - 1'b1) : '0;
  assign count_keep = !record_q.valid ? count_fresh :
      count_sum[CountW] ? CountMax : count_sum[CountW-1:0];
  assign ce_keep = ce_sum[CountW] ? CountMax : ce_sum[CountW-1:0];

  // Apply a clear ahead of the batch of the same cycle; it selects late to stay off the adders
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_q   <= '0;
      count_q    <= '0;
      ce_count_q <= '0;
    end else if (clear_i) begin
      record_q   <= record_fresh;
      count_q    <= count_fresh;
      ce_count_q <= CountW'(node_ce_count_q);
    end else begin
      record_q   <= record_keep;
      count_q    <= count_keep;
      ce_count_q <= ce_keep;
    end
  end

  assign valid_o = record_q.valid;
  assign overflow_o = (count_q != '0);
  assign uncorrectable_o = record_q.valid && (record_q.kind == ErrUncorrected);
  assign kind_o = record_q.kind;
  assign reporter_o = record_q.reporter;
  assign source_o = record_q.source;
  assign offset_o = record_q.offset;
  assign count_o = count_q;
  assign ce_count_o = ce_count_q;

`ifndef SYNTHESIS
  // verilog_format: off
  for (genvar sm = 0; sm < Sms; sm++) begin : g_report_a
    for (genvar port = 0; port < 2; port++) begin : g_port_a
      report_kind_a :
      assert property (@(posedge clk) disable iff (!rst_n)
                       err_i[sm][port].valid |-> err_i[sm][port].kind != ErrNone);
      extra_with_report_a :
      assert property (@(posedge clk) disable iff (!rst_n)
                       err_i[sm][port].extra != '0 |-> err_i[sm][port].valid);
      corrected_within_extra_a :
      assert property (@(posedge clk) disable iff (!rst_n)
                       err_i[sm][port].extra_ce <= err_i[sm][port].extra);
    end
  end
  watch_kind_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   watch_err_i.valid |-> watch_err_i.kind == ErrWatchdog &&
                                         watch_err_i.extra_ce == '0);
  ce_within_count_a :
  assert property (@(posedge clk) disable iff (!rst_n) node_ce_count_q <= node_count_q);
  empty_count_a :
  assert property (@(posedge clk) disable iff (!rst_n) !record_q.valid |-> count_q == '0);
  empty_record_a :
  assert property (@(posedge clk) disable iff (!rst_n) !record_q.valid |-> record_q == '0);
  count_saturates_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   count_q == CountMax && !clear_i |=> count_q == CountMax);
  count_monotonic_a :
  assert property (@(posedge clk) disable iff (!rst_n) !clear_i |=> count_q >= $past(count_q));
  ce_saturates_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ce_count_q == CountMax && !clear_i |=> ce_count_q == CountMax);
  record_kept_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   record_q.valid && record_q.kind != ErrCorrected && !clear_i
                   |=> $stable(record_q));
  // verilog_format: on
`endif

endmodule
