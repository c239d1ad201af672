// Watchdog

module imd_watchdog
  import imd_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault,
    localparam int unsigned Sms = Cfg.cluster_sms,
    localparam int unsigned LimitW = 16
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  watch_t      [   Sms-1:0] watch_i,
    input  logic        [   Sms-1:0] exit_busy_i,
    input  logic        [   Sms-1:0] exit_start_i,
    input  logic        [LimitW-1:0] limit_i,
    input  logic        [LimitW-1:0] wait_limit_i,
    output err_report_t              report_o,
    output logic        [   Sms-1:0] expired_o,
    output logic        [   Sms-1:0] wait_expired_o
);

  // Items are aged in groups of eight, one group of one node per cycle
  localparam int unsigned GroupSize = 8;
  localparam int unsigned Trackers = Cfg.trackers;
  localparam int unsigned CopyBase = Trackers;
  localparam int unsigned FenceSlot = CopyBase + Copies;
  localparam int unsigned ExitSlot = FenceSlot + 1;
  localparam int unsigned MainItems = ExitSlot + 1;
  localparam int unsigned MainGroups = (MainItems + GroupSize - 1) / GroupSize;
  localparam int unsigned MainSlots = MainGroups * GroupSize;
  localparam int unsigned WaitGroups = Warps / GroupSize;
  localparam int unsigned NodeGroups = MainGroups + WaitGroups;
  localparam int unsigned GroupW = $clog2(NodeGroups);
  localparam int unsigned SlotW = $clog2(GroupSize);
  localparam int unsigned CountW = $clog2(GroupSize + 1);

  // A pass starts every BasePeriod cycles and visits every group once
  localparam int unsigned BasePeriod = 512;
  localparam int unsigned BaseW = $clog2(BasePeriod);

  // Item classes in the reported offset
  localparam logic [2:0] ClassTracker = 3'd0;
  localparam logic [2:0] ClassCopy = 3'd1;
  localparam logic [2:0] ClassFence = 3'd2;
  localparam logic [2:0] ClassExit = 3'd3;
  localparam logic [2:0] ClassWait = 3'd4;

  typedef logic [1:0] age_t;

  // Item views
  logic [      Sms-1:0][MainSlots-1:0] main_busy;
  logic [      Sms-1:0][MainSlots-1:0] main_start;
  age_t [      Sms-1:0][MainSlots-1:0] main_age_q;
  age_t [      Sms-1:0][    Warps-1:0] wait_age_q;

  // Pass state
  logic [    BaseW-1:0]                base_count_q;
  logic [   LimitW-1:0]                main_count_q;
  logic [   LimitW-1:0]                wait_count_q;
  logic                                base_tick;
  logic                                main_due;
  logic                                wait_due;
  logic                                pass_q;
  logic                                pass_main_q;
  logic                                pass_wait_q;
  logic [      SmW-1:0]                pass_node_q;
  logic [   GroupW-1:0]                pass_group_q;
  logic                                pass_last;

  // Expiries of the visited group
  logic [GroupSize-1:0]                expire;
  logic [GroupSize-1:0]                expire_q;
  logic [      SmW-1:0]                expire_node_q;
  logic [   GroupW-1:0]                expire_group_q;
  logic [    SlotW-1:0]                first_slot;
  logic [   CountW-1:0]                expire_count;
  logic [          6:0]                item_index;
  logic [          2:0]                item_class;

  // Gather the watched items of each node
  for (genvar sm = 0; sm < Sms; sm++) begin : g_items
    always_comb begin
      main_busy[sm]  = '0;
      main_start[sm] = '0;
      for (int tracker = 0; tracker < Trackers; tracker++) begin
        main_busy[sm][tracker]  = watch_i[sm].tracker_busy[tracker];
        main_start[sm][tracker] = watch_i[sm].tracker_start[tracker];
      end
      for (int copy = 0; copy < Copies; copy++) begin
        main_busy[sm][CopyBase+copy]  = watch_i[sm].copy_busy[copy];
        main_start[sm][CopyBase+copy] = watch_i[sm].copy_start[copy];
      end
      main_busy[sm][FenceSlot]  = watch_i[sm].fence_busy;
      main_start[sm][FenceSlot] = watch_i[sm].fence_start;
      main_busy[sm][ExitSlot]   = exit_busy_i[sm];
      main_start[sm][ExitSlot]  = exit_start_i[sm];
    end
  end

  // Count base periods toward each limit; a limit of zero stops its class
  assign base_tick = (base_count_q == BaseW'(BasePeriod - 1));
  assign main_due  = base_tick && (limit_i != '0) && (main_count_q + 1'b1 >= limit_i);
  assign wait_due  = base_tick && (wait_limit_i != '0) && (wait_count_q + 1'b1 >= wait_limit_i);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      base_count_q <= '0;
      main_count_q <= '0;
      wait_count_q <= '0;
    end else begin
      base_count_q <= base_count_q + 1'b1;
      if (base_tick) begin
        main_count_q <= main_due ? '0 : main_count_q + 1'b1;
        wait_count_q <= wait_due ? '0 : wait_count_q + 1'b1;
      end
    end
  end

  // Walk every group of every node once per pass
  assign pass_last = (pass_group_q == GroupW'(NodeGroups - 1)) && (pass_node_q == SmW'(Sms - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_q       <= 1'b0;
      pass_main_q  <= 1'b0;
      pass_wait_q  <= 1'b0;
      pass_node_q  <= '0;
      pass_group_q <= '0;
    end else if (main_due || wait_due) begin
      pass_q       <= 1'b1;
      pass_main_q  <= main_due;
      pass_wait_q  <= wait_due;
      pass_node_q  <= '0;
      pass_group_q <= '0;
    end else if (pass_q) begin
      pass_q <= !pass_last;
      if (pass_group_q == GroupW'(NodeGroups - 1)) begin
        pass_group_q <= '0;
        pass_node_q  <= pass_node_q + 1'b1;
      end else begin
        pass_group_q <= pass_group_q + 1'b1;
      end
    end
  end

  // Age the items of the visited group; an item that ends or starts again drops its age
  for (genvar sm = 0; sm < Sms; sm++) begin : g_age
    for (genvar group = 0; group < NodeGroups; group++) begin : g_group
      logic visit;
      assign visit = pass_q && (pass_node_q == SmW'(sm)) && (pass_group_q == GroupW'(group));

      if (group < MainGroups) begin : g_main
        for (genvar slot = 0; slot < GroupSize; slot++) begin : g_slot
          localparam int unsigned Item = group * GroupSize + slot;
          always_ff @(posedge clk or negedge rst_n) begin
            if (!rst_n) begin
              main_age_q[sm][Item] <= '0;
            end else if (!main_busy[sm][Item] || main_start[sm][Item] || limit_i == '0) begin
              main_age_q[sm][Item] <= '0;
            end else if (visit && pass_main_q && main_age_q[sm][Item] != 2'd3) begin
              main_age_q[sm][Item] <= main_age_q[sm][Item] + 1'b1;
            end
          end
        end
      end else begin : g_wait
        for (genvar slot = 0; slot < GroupSize; slot++) begin : g_slot
          localparam int unsigned Item = (group - MainGroups) * GroupSize + slot;
          always_ff @(posedge clk or negedge rst_n) begin
            if (!rst_n) begin
              wait_age_q[sm][Item] <= '0;
            end else if (!watch_i[sm].wait_busy[Item] || watch_i[sm].wait_start[Item] ||
                         wait_limit_i == '0) begin
              wait_age_q[sm][Item] <= '0;
            end else if (visit && pass_wait_q && wait_age_q[sm][Item] != 2'd3) begin
              wait_age_q[sm][Item] <= wait_age_q[sm][Item] + 1'b1;
            end
          end
        end
      end
    end
  end

  // Find the items of the visited group that reach the last age now
  always_comb begin
    expire = '0;
    for (int sm = 0; sm < Sms; sm++) begin
      for (int group = 0; group < NodeGroups; group++) begin
        if (pass_q && pass_node_q == SmW'(sm) && pass_group_q == GroupW'(group)) begin
          for (int slot = 0; slot < GroupSize; slot++) begin
            if (group < MainGroups) begin
              expire[slot] = pass_main_q && main_busy[sm][group*GroupSize+slot] &&
                  !main_start[sm][group*GroupSize+slot] &&
                  main_age_q[sm][group*GroupSize+slot] == 2'd2;
            end else begin
              expire[slot] = pass_wait_q && watch_i[sm].wait_busy[(group-MainGroups)*GroupSize+slot]
                  && !watch_i[sm].wait_start[(group-MainGroups)*GroupSize+slot] &&
                  wait_age_q[sm][(group-MainGroups)*GroupSize+slot] == 2'd2;
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expire_q       <= '0;
      expire_node_q  <= '0;
      expire_group_q <= '0;
    end else begin
      expire_q       <= expire;
      expire_node_q  <= pass_node_q;
      expire_group_q <= pass_group_q;
    end
  end

  // Report the lowest expired item and count the rest of its group
  always_comb begin
    first_slot = '0;
    for (int slot = GroupSize - 1; slot >= 0; slot--) begin
      if (expire_q[slot]) begin
        first_slot = SlotW'(slot);
      end
    end
  end

  assign expire_count = CountW'($countones(expire_q));

  always_comb begin
    int unsigned item;
    if (int'(expire_group_q) < MainGroups) begin
      item = int'(expire_group_q) * GroupSize + int'(first_slot);
      if (item < CopyBase) begin
        item_class = ClassTracker;
        item_index = 7'(item);
      end else if (item < FenceSlot) begin
        item_class = ClassCopy;
        item_index = 7'(item - CopyBase);
      end else if (item == FenceSlot) begin
        item_class = ClassFence;
        item_index = '0;
      end else begin
        item_class = ClassExit;
        item_index = '0;
      end
    end else begin
      item = (int'(expire_group_q) - MainGroups) * GroupSize + int'(first_slot);
      item_class = ClassWait;
      item_index = 7'(item);
    end
  end

  always_comb begin
    report_o        = '0;
    report_o.valid  = (expire_q != '0);
    report_o.kind   = ErrWatchdog;
    report_o.source = expire_node_q;
    report_o.offset = OffsetW'({item_class, 1'b0, item_index});
    report_o.extra  = (expire_q != '0) ? ErrExtraW'(expire_count - 1'b1) : '0;
  end

  // Flag nodes with a logged item still outstanding
  for (genvar sm = 0; sm < Sms; sm++) begin : g_expired
    logic [MainSlots-1:0] main_old;
    logic [    Warps-1:0] wait_old;
    for (genvar item = 0; item < MainSlots; item++) begin : g_main_old
      assign main_old[item] = (main_age_q[sm][item] == 2'd3);
    end
    for (genvar item = 0; item < Warps; item++) begin : g_wait_old
      assign wait_old[item] = (wait_age_q[sm][item] == 2'd3);
    end
    assign expired_o[sm] = |main_old;
    assign wait_expired_o[sm] = |wait_old;
  end

  // Trackers past the build's count never take part
  logic unused_watch;
  always_comb begin
    unused_watch = 1'b0;
    for (int sm = 0; sm < Sms; sm++) begin
      unused_watch ^= ^{watch_i[sm].tracker_busy, watch_i[sm].tracker_start};
    end
  end

`ifndef SYNTHESIS
  // verilog_format: off
  initial begin
    pass_fits_period_a : assert (Sms * NodeGroups <= BasePeriod);
  end
  pass_ends_before_next_a :
  assert property (@(posedge clk) disable iff (!rst_n) (main_due || wait_due) |-> !pass_q);
  report_count_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   report_o.valid |-> int'(report_o.extra) < GroupSize);
  for (genvar sm = 0; sm < Sms; sm++) begin : g_sm_a
    for (genvar item = Trackers; item < MaxTrackers; item++) begin : g_idle_a
      unused_tracker_idle_a :
      assert property (@(posedge clk) disable iff (!rst_n) !watch_i[sm].tracker_busy[item]);
    end
    start_marks_busy_a :
    assert property (@(posedge clk) disable iff (!rst_n)
                     (watch_i[sm].fence_start |-> watch_i[sm].fence_busy)
                     and (exit_start_i[sm] |-> exit_busy_i[sm]));
  end
  // verilog_format: on
`endif

endmodule
