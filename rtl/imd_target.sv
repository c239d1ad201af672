// Target agent

module imd_target
  import imd_pkg::*;
  import imd_target_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault,
    parameter type req_flit_t = imd_pkg::req_flit_t,
    parameter type rsp_flit_t = imd_pkg::rsp_flit_t,
    parameter type lmem_req_t = imd_pkg::lmem_req_t,
    parameter type lmem_rsp_t = imd_pkg::lmem_rsp_t,
    parameter type issue_cmd_t = imd_pkg::issue_cmd_t,
    parameter type wrsp_t = imd_pkg::wrsp_t,
    localparam int unsigned Sms = Cfg.cluster_sms
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic        [        SmW-1:0] node_id_i,
    input  node_cfg_t                     node_cfg_i,
    input  logic        [     ShareW-1:0] remote_share_i,
    input  ecc_inject_t                   ecc_inject_i,
    output logic                          ecc_inject_taken_o,
    output logic                          init_done_o,
    // Request network ingress
    input  logic                          net_valid_i,
    input  logic                          net_channel_i,
    input  req_flit_t                     net_flit_i,
    output logic        [ReqChannels-1:0] net_credit_o,
    // Own-rank flits into the local queue
    input  logic                          own_valid_i,
    output logic                          own_ready_o,
    input  req_flit_t                     own_flit_i,
    // Local port
    input  logic                          lmem_req_valid_i,
    output logic                          lmem_req_ready_o,
    input  lmem_req_t                     lmem_req_i,
    input  logic                          lmem_req_behind_i,
    output logic                          lmem_rsp_valid_o,
    input  logic                          lmem_rsp_ready_i,
    output lmem_rsp_t                     lmem_rsp_o,
    output logic                          local_write_done_o,
    // Barrier waits of this node, in local-queue order
    input  logic                          wait_valid_i,
    output logic                          wait_ready_o,
    input  issue_cmd_t                    wait_i,
    output logic                          done_valid_o,
    input  logic                          done_ready_i,
    output wrsp_t                         done_o,
    output logic        [      Warps-1:0] wait_busy_o,
    output logic        [      Warps-1:0] wait_start_o,
    // Responses toward the response router
    output logic                          rsp_valid_o,
    output logic        [        Sms-1:0] rsp_dest_o,
    output rsp_flit_t                     rsp_flit_o,
    input  logic                          rsp_credit_i,
    output logic                          idle_o,
    output err_report_t                   err_o
);

  localparam int unsigned Banks = Cfg.banks;
  localparam int unsigned BankW = $clog2(Banks);
  localparam int unsigned GroupW = BankW - FlitPosW;
  localparam int unsigned RowW = WordOffsetW - BankW;
  localparam int unsigned Rows = bank_rows(Cfg);
  localparam int unsigned CodeW = bank_word_bits(Cfg);
  localparam int unsigned Sources = 5;
  localparam int unsigned RspSources = 3;
  localparam int unsigned PayloadW = ($bits(
      lmem_req_t
  ) > $bits(
      req_flit_t
  )) ? $bits(
      lmem_req_t
  ) : $bits(
      req_flit_t
  );
  localparam int unsigned OrderedQueue = int'(SrcOrdered);
  localparam int unsigned BulkQueue = int'(SrcBulk);
  localparam int unsigned OwnQueue = int'(SrcOwn);
  localparam int unsigned LocalLanes = int'(SrcLocal);
  localparam int unsigned Scrub = int'(SrcScrub);

  typedef logic [Banks-1:0] banks_t;

  // Local queue entry: a local-port warp or an own-rank flit
  typedef struct packed {
    local_kind_e         kind;
    logic [PayloadW-1:0] payload;
  } local_entry_t;

  // Initialization sweep
  logic                                                                init_done;
  logic                                                                init_ending;

  // Ingress queues
  logic         [         ReqChannels-1:0]                             channel_valid;
  logic         [         ReqChannels-1:0]                             channel_ready;
  req_flit_t    [         ReqChannels-1:0]                             channel_flit;
  logic                                                                ingress_empty;

  // Local queue
  logic                                                                local_valid;
  local_entry_t                                                        local_head;
  logic                                                                local_pop;
  logic                                                                wait_free;
  logic                                                                own_queue_valid;
  logic                                                                own_peek;
  logic                                                                own_take;
  logic                                                                warp_load;
  logic                                                                wait_load;

  // Flit heads: ordered, bulk, own
  logic         [          RspSources-1:0]                             flit_queue_valid;
  req_flit_t    [          RspSources-1:0]                             flit_queue_flit;
  logic         [          RspSources-1:0]                             flit_ready;
  logic         [          RspSources-1:0]                             flit_slot_ready;
  logic         [          RspSources-1:0][      SlotW-1:0]            flit_slot_index;
  logic         [          RspSources-1:0]                             flit_slot_free;
  logic         [          RspSources-1:0]                             flit_slot_alloc;
  rsp_head_t    [          RspSources-1:0]                             flit_slot_head;
  banks_t       [          RspSources-1:0]                             flit_banks;
  banks_t       [          RspSources-1:0]                             flit_pair_banks;
  logic         [          RspSources-1:0]                             flit_write;
  logic         [          RspSources-1:0][       RowW-1:0]            flit_row;
  logic         [          RspSources-1:0][  FlitWords-1:0][CodeW-1:0] flit_word_code;
  logic         [          RspSources-1:0][      Banks-1:0][CodeW-1:0] flit_code;
  banks_t       [          RspSources-1:0]                             flit_grant;
  logic         [          RspSources-1:0]                             flit_op_valid;
  aop_t         [          RspSources-1:0]                             flit_op;
  logic         [          RspSources-1:0]                             flit_op_done;
  logic         [          RspSources-1:0][PendingOpsW-1:0]            flit_pending_ops;
  logic         [          RspSources-1:0]                             flit_read_valid;
  logic         [          RspSources-1:0][  FlitWords-1:0]            flit_read_words;
  logic         [          RspSources-1:0][     GroupW-1:0]            flit_group;
  logic         [          RspSources-1:0][      SlotW-1:0]            flit_read_slot;
  logic         [          RspSources-1:0][        SmW-1:0]            flit_source;
  logic         [          RspSources-1:0]                             flit_written;
  logic         [          RspSources-1:0][      SlotW-1:0]            flit_written_slot;
  bulk_retire_t [          RspSources-1:0]                             flit_bulk;
  err_event_t   [          RspSources-1:0]                             flit_reject;
  logic         [          RspSources-1:0]                             flit_busy;
  logic         [          RspSources-1:0]                             flit_demand;

  // Local warp head
  logic                                                                warp_ready;
  logic                                                                warp_alloc;
  logic         [               SlotW-1:0]                             warp_alloc_slot;
  logic                                                                warp_alloc_write;
  logic         [               Lanes-1:0]                             warp_range;
  logic         [               Lanes-1:0]                             warp_wait;
  logic         [               Lanes-1:0][      LaneW-1:0]            warp_leader;
  banks_t                                                              warp_banks;
  logic         [               Banks-1:0][       RowW-1:0]            warp_rows;
  logic                                                                warp_write;
  logic         [               Banks-1:0][      CodeW-1:0]            warp_code;
  banks_t                                                              warp_grant;
  logic                                                                warp_op_valid;
  aop_t                                                                warp_op;
  logic                                                                warp_op_grant;
  logic         [               Lanes-1:0]                             warp_read_lanes;
  logic         [               Lanes-1:0][      BankW-1:0]            warp_lane_banks;
  logic         [               SlotW-1:0]                             warp_read_slot;
  logic                                                                warp_written;
  logic         [               SlotW-1:0]                             warp_written_slot;
  err_event_t                                                          warp_reject;
  logic                                                                warp_busy;
  logic                                                                lrsp_ready;
  logic         [               SlotW-1:0]                             lrsp_slot;
  logic                                                                lrsp_empty;

  // Barrier waits
  logic                                                                wait_busy;
  logic                                                                wait_retire;
  logic                                                                wait_op_valid;
  aop_t                                                                wait_op;
  logic                                                                wait_op_grant;
  logic                                                                txbar_idle;

  // Response slots and acknowledgments
  logic         [          RspSources-1:0]                             source_rsp_valid;
  logic         [          RspSources-1:0]                             source_rsp_ready;
  rsp_flit_t    [          RspSources-1:0]                             source_rsp_flit;
  logic         [          RspSources-1:0]                             source_empty;
  logic                                                                merge_empty;

  // Scrubs
  logic         [         WordOffsetW-1:0]                             scrub_push_word;
  logic                                                                scrub_valid;
  aop_t                                                                scrub_op;

  // Arbitration and the atomic pipeline
  logic         [             Sources-1:0]                             op_valid;
  aop_t         [             Sources-1:0]                             op_offer;
  astage_t      [             Sources-1:0]                             op_hold;
  logic         [             Sources-1:0]                             op_grant;
  logic                                                                op_granted;
  aop_t                                                                op_granted_op;
  banks_t                                                              op_read_banks;
  logic                                                                op_enter;
  aop_t                                                                op_entering;
  astage_t                                                             enter_stage;
  banks_t       [                     2:0]                             plain_banks;
  banks_t       [                     2:0]                             plain_pair_banks;
  banks_t       [                     2:0]                             plain_grant;
  logic         [                     2:0]                             plain_write;
  logic         [                     2:0][      Banks-1:0][RowW-1:0]  plain_rows;
  logic         [                     2:0][      Banks-1:0][CodeW-1:0] plain_code;
  banks_t                                                              wb_banks;
  logic                                                                core_idle;
  astage_t                                                             correct_stage;
  astage_t                                                             execute_stage;
  astage_t                                                             round_stage;
  logic                                                                wb_valid;
  logic         [               PairW-1:0]                             wb_pair;
  logic         [                     1:0]                             wb_words;
  logic         [                     1:0][      CodeW-1:0]            wb_code;
  logic                                                                done_valid;
  adone_t                                                              done;
  err_event_t                                                          atomic_event;
  logic         [                     1:0]                             atomic_corrected;
  logic                                                                atomic_idle;

  // Bank port registers and the macro inputs they drive with the write-back
  logic         [               Banks-1:0]                             port_req;
  logic         [               Banks-1:0]                             port_write;
  logic         [               Banks-1:0][       RowW-1:0]            port_row;
  logic         [               Banks-1:0][      CodeW-1:0]            port_code;
  logic         [               Banks-1:0]                             port_plain_read;
  logic         [               Banks-1:0][        SmW-1:0]            port_sm;
  logic         [               Banks-1:0]                             bank_req;
  logic         [               Banks-1:0]                             bank_write;
  logic         [               Banks-1:0][       RowW-1:0]            bank_row;
  logic         [               Banks-1:0][      CodeW-1:0]            bank_rdata;
  logic         [               Banks-1:0]                             bank_uncorrectable;
  logic         [               Banks-1:0][           31:0]            bank_clean;
  logic         [      $clog2(2*Banks+1)-1:0]                          read_errors;
  logic         [      $clog2(2*Banks+1)-1:0]                          read_corrected;

  // Errors
  err_event_t                                                          read_uncorrectable_event;
  err_event_t                                                          read_corrected_event;

  assign init_done_o = init_done;

  // Channel queues and the local queue
  imd_target_ingress #(
      .req_flit_t   (req_flit_t),
      .lmem_req_t   (lmem_req_t),
      .issue_cmd_t  (issue_cmd_t),
      .local_entry_t(local_entry_t)
  ) u_ingress (
      .clk              (clk),
      .rst_n            (rst_n),
      .init_done_i      (init_done),
      .init_ending_i    (init_ending),
      .net_valid_i      (net_valid_i),
      .net_channel_i    (net_channel_i),
      .net_flit_i       (net_flit_i),
      .net_credit_o     (net_credit_o),
      .own_valid_i      (own_valid_i),
      .own_ready_o      (own_ready_o),
      .own_flit_i       (own_flit_i),
      .lmem_req_valid_i (lmem_req_valid_i),
      .lmem_req_ready_o (lmem_req_ready_o),
      .lmem_req_i       (lmem_req_i),
      .lmem_req_behind_i(lmem_req_behind_i),
      .wait_valid_i     (wait_valid_i),
      .wait_ready_o     (wait_ready_o),
      .wait_i           (wait_i),
      .channel_valid_o  (channel_valid),
      .channel_flit_o   (channel_flit),
      .channel_ready_i  (channel_ready),
      .local_valid_o    (local_valid),
      .local_head_o     (local_head),
      .local_pop_i      (local_pop),
      .empty_o          (ingress_empty)
  );

  // One local entry is served at a time, in order. Own-rank flits follow each other into their
  // head, which holds one behind the flit it serves, and warps follow each other through the warp
  // head's decode register. Any other entry starts once the heads before it are empty.
  assign wait_free = !wait_busy || wait_retire;
  assign own_peek = init_done && local_valid && local_head.kind == LocalFlit;
  assign own_queue_valid = own_peek && wait_free && !warp_busy;
  assign own_take = own_queue_valid && flit_ready[OwnQueue];
  assign warp_load = init_done && local_valid && local_head.kind == LocalWarp && wait_free
                     && !flit_busy[OwnQueue] && warp_ready;
  assign wait_load = init_done && local_valid && local_head.kind == LocalWait && wait_free
                     && !warp_busy && !flit_busy[OwnQueue];
  assign local_pop = own_take || warp_load || wait_load;

  // Flit heads
  assign flit_queue_valid[OrderedQueue] = init_done && channel_valid[ChannelOrdered];
  assign flit_queue_valid[BulkQueue] = init_done && channel_valid[ChannelBulk];
  assign flit_queue_valid[OwnQueue] = own_queue_valid;
  assign flit_queue_flit[OrderedQueue] = channel_flit[ChannelOrdered];
  assign flit_queue_flit[BulkQueue] = channel_flit[ChannelBulk];
  assign flit_queue_flit[OwnQueue] = req_flit_t'(local_head.payload[$bits(req_flit_t)-1:0]);
  assign channel_ready[ChannelOrdered] = init_done && flit_ready[OrderedQueue];
  assign channel_ready[ChannelBulk] = init_done && flit_ready[BulkQueue];

  for (genvar source = 0; source < RspSources; source++) begin : g_flit
    (* keep_hierarchy *)
    imd_target_flit #(
        .Cfg(Cfg),
        .req_flit_t(req_flit_t),
        .aop_t(aop_t),
        .Source(src_e'(source))
    ) u_head (
        .clk(clk),
        .rst_n(rst_n),
        .live_i(node_cfg_i.live),
        .cluster_i(node_cfg_i.cluster),
        .queue_valid_i(flit_queue_valid[source]),
        .queue_flit_i(flit_queue_flit[source]),
        .queue_ready_o(flit_ready[source]),
        .slot_free_i(flit_slot_free[source]),
        .slot_alloc_o(flit_slot_alloc[source]),
        .slot_head_o(flit_slot_head[source]),
        .plain_banks_o(flit_banks[source]),
        .pair_banks_o(flit_pair_banks[source]),
        .plain_write_o(flit_write[source]),
        .row_o(flit_row[source]),
        .write_code_o(flit_word_code[source]),
        .plain_grant_i(flit_grant[source]),
        .op_valid_o(flit_op_valid[source]),
        .op_o(flit_op[source]),
        .op_grant_i(op_grant[source]),
        .op_done_i(flit_op_done[source]),
        .pending_ops_o(flit_pending_ops[source]),
        .op_hold_i(op_hold),
        .enter_stage_i(enter_stage),
        .correct_stage_i(correct_stage),
        .execute_stage_i(execute_stage),
        .round_stage_i(round_stage),
        .read_valid_o(flit_read_valid[source]),
        .read_words_o(flit_read_words[source]),
        .group_o(flit_group[source]),
        .read_slot_o(flit_read_slot[source]),
        .source_o(flit_source[source]),
        .written_o(flit_written[source]),
        .written_slot_o(flit_written_slot[source]),
        .bulk_o(flit_bulk[source]),
        .reject_o(flit_reject[source]),
        .busy_o(flit_busy[source]),
        .demand_o(flit_demand[source])
    );

    assign flit_op_done[source] = done_valid && int'(done.source) == source;

    // Spread each word's code over the banks of its position in the flit
    for (genvar bank = 0; bank < Banks; bank++) begin : g_code
      assign flit_code[source][bank] = flit_word_code[source][bank%FlitWords];
    end
  end

  // Response slots for ordered and own-rank flits
  for (genvar source = 0; source < RspSources; source++) begin : g_rsp
    if (source == BulkQueue) begin : g_acks
      (* keep_hierarchy *)
      imd_target_bulk #(
          .rsp_flit_t(rsp_flit_t)
      ) u_bulk (
          .clk(clk),
          .rst_n(rst_n),
          .node_id_i(node_id_i),
          .ready_o(flit_slot_ready[source]),
          .free_o(flit_slot_free[source]),
          .reserve_i(flit_slot_alloc[source]),
          .retire_i(flit_written[source]),
          .retire_info_i(flit_bulk[source]),
          .retire_ops_i(flit_pending_ops[source]),
          .op_done_i(flit_op_done[source]),
          .rsp_valid_o(source_rsp_valid[source]),
          .rsp_ready_i(source_rsp_ready[source]),
          .rsp_flit_o(source_rsp_flit[source]),
          .empty_o(source_empty[source])
      );
      assign flit_slot_index[source] = '0;
    end else begin : g_slots
      imd_target_rsp #(
          .Cfg(Cfg),
          .rsp_flit_t(rsp_flit_t),
          .adone_t(adone_t),
          .Source(src_e'(source))
      ) u_slots (
          .clk(clk),
          .rst_n(rst_n),
          .node_id_i(node_id_i),
          .ready_o(flit_slot_ready[source]),
          .alloc_slot_o(flit_slot_index[source]),
          .free_o(flit_slot_free[source]),
          .alloc_i(flit_slot_alloc[source]),
          .alloc_head_i(flit_slot_head[source]),
          .retire_i(flit_written[source]),
          .retire_slot_i(flit_written_slot[source]),
          .read_valid_i(flit_read_valid[source]),
          .read_words_i(flit_read_words[source]),
          .read_group_i(flit_group[source]),
          .read_slot_i(flit_read_slot[source]),
          .bank_data_i(bank_clean),
          .bank_poison_i(bank_uncorrectable),
          .done_valid_i(done_valid),
          .done_i(done),
          .rsp_valid_o(source_rsp_valid[source]),
          .rsp_ready_i(source_rsp_ready[source]),
          .rsp_flit_o(source_rsp_flit[source]),
          .empty_o(source_empty[source])
      );
    end
  end

  // Local warp head and its responses
  imd_target_warp #(
      .Cfg(Cfg),
      .lmem_req_t(lmem_req_t),
      .aop_t(aop_t)
  ) u_warp (
      .clk(clk),
      .rst_n(rst_n),
      .node_id_i(node_id_i),
      .ready_o(warp_ready),
      .push_i(warp_load),
      .req_i(lmem_req_t'(local_head.payload[$bits(lmem_req_t)-1:0])),
      .alloc_o(warp_alloc),
      .alloc_slot_o(warp_alloc_slot),
      .alloc_write_o(warp_alloc_write),
      .alloc_range_o(warp_range),
      .alloc_wait_o(warp_wait),
      .alloc_leader_o(warp_leader),
      .rsp_valid_i(lmem_rsp_valid_o),
      .rsp_ready_i(lmem_rsp_ready_i),
      .plain_banks_o(warp_banks),
      .rows_o(warp_rows),
      .plain_write_o(warp_write),
      .write_code_o(warp_code),
      .plain_grant_i(warp_grant),
      .op_valid_o(warp_op_valid),
      .op_o(warp_op),
      .op_grant_i(warp_op_grant),
      .op_hold_i(op_hold),
      .enter_stage_i(enter_stage),
      .correct_stage_i(correct_stage),
      .execute_stage_i(execute_stage),
      .round_stage_i(round_stage),
      .read_lanes_o(warp_read_lanes),
      .lane_banks_o(warp_lane_banks),
      .read_slot_o(warp_read_slot),
      .written_o(warp_written),
      .written_slot_o(warp_written_slot),
      .reject_o(warp_reject),
      .busy_o(warp_busy)
  );

  imd_target_lrsp #(
      .Cfg(Cfg),
      .lmem_rsp_t(lmem_rsp_t),
      .adone_t(adone_t)
  ) u_lrsp (
      .clk(clk),
      .rst_n(rst_n),
      .ready_o(lrsp_ready),
      .alloc_slot_o(lrsp_slot),
      .alloc_i(warp_alloc),
      .alloc_write_i(warp_alloc_write),
      .alloc_range_i(warp_range),
      .alloc_wait_i(warp_wait),
      .alloc_leader_i(warp_leader),
      .retire_i(warp_written),
      .retire_slot_i(warp_written_slot),
      .read_lanes_i(warp_read_lanes),
      .lane_banks_i(warp_lane_banks),
      .read_slot_i(warp_read_slot),
      .bank_data_i(bank_clean),
      .bank_poison_i(bank_uncorrectable),
      .done_valid_i(done_valid),
      .done_i(done),
      .rsp_valid_o(lmem_rsp_valid_o),
      .rsp_ready_i(lmem_rsp_ready_i),
      .rsp_o(lmem_rsp_o),
      .write_done_o(local_write_done_o),
      .empty_o(lrsp_empty)
  );

  // Barrier waits and wakes
  (* keep_hierarchy *)
  imd_txbar #(
      .Cfg(Cfg),
      .issue_cmd_t(issue_cmd_t),
      .wrsp_t(wrsp_t),
      .aop_t(aop_t),
      .adone_t(adone_t)
  ) u_txbar (
      .clk(clk),
      .rst_n(rst_n),
      .node_id_i(node_id_i),
      .load_i(wait_load),
      .cmd_i(issue_cmd_t'(local_head.payload[$bits(issue_cmd_t)-1:0])),
      .busy_o(wait_busy),
      .retire_o(wait_retire),
      .op_valid_o(wait_op_valid),
      .op_o(wait_op),
      .op_grant_i(wait_op_grant),
      .done_valid_i(done_valid),
      .done_i(done),
      .done_valid_o(done_valid_o),
      .done_ready_i(done_ready_i),
      .done_o(done_o),
      .wait_busy_o(wait_busy_o),
      .wait_start_o(wait_start_o),
      .idle_o(txbar_idle)
  );

  // Offers to the arbiter
  assign op_valid[OrderedQueue] = flit_op_valid[OrderedQueue];
  assign op_valid[BulkQueue] = flit_op_valid[BulkQueue];
  assign op_valid[OwnQueue] = flit_op_valid[OwnQueue];
  assign op_valid[LocalLanes] = warp_op_valid || wait_op_valid;
  assign op_valid[Scrub] = scrub_valid;
  assign op_offer[OrderedQueue] = flit_op[OrderedQueue];
  assign op_offer[BulkQueue] = flit_op[BulkQueue];
  assign op_offer[OwnQueue] = flit_op[OwnQueue];
  assign op_offer[LocalLanes] = wait_busy ? wait_op : warp_op;
  assign op_offer[Scrub] = scrub_op;
  assign warp_op_grant = op_grant[LocalLanes] && !wait_busy;

  // Words of every offered operation, for the hold of plain accesses
  always_comb begin
    for (int source = 0; source < Sources; source++) begin
      op_hold[source]       = '0;
      op_hold[source].valid = op_valid[source];
      op_hold[source].pair  = op_offer[source].pair;
      op_hold[source].words = op_offer[source].words;
    end
  end
  assign wait_op_grant = op_grant[LocalLanes] && wait_busy;

  // The local requester is whichever of the own-rank flit and the warp is loaded
  always_comb begin
    plain_banks[0]      = flit_banks[OrderedQueue];
    plain_banks[1]      = flit_banks[BulkQueue];
    plain_pair_banks[0] = flit_pair_banks[OrderedQueue];
    plain_pair_banks[1] = flit_pair_banks[BulkQueue];
    plain_write[0]      = flit_write[OrderedQueue];
    plain_write[1]      = 1'b1;
    plain_code[0]       = flit_code[OrderedQueue];
    plain_code[1]       = flit_code[BulkQueue];
    for (int bank = 0; bank < Banks; bank++) begin
      plain_rows[0][bank] = flit_row[OrderedQueue];
      plain_rows[1][bank] = flit_row[BulkQueue];
    end
    if (flit_busy[OwnQueue]) begin
      plain_banks[2]      = flit_banks[OwnQueue];
      plain_pair_banks[2] = flit_pair_banks[OwnQueue];
      plain_write[2]      = flit_write[OwnQueue];
      plain_code[2]       = flit_code[OwnQueue];
      for (int bank = 0; bank < Banks; bank++) begin
        plain_rows[2][bank] = flit_row[OwnQueue];
      end
    end else begin
      plain_banks[2]      = warp_banks;
      plain_pair_banks[2] = '0;
      plain_write[2]      = warp_write;
      plain_code[2]       = warp_code;
      plain_rows[2]       = warp_rows;
    end
  end

  imd_target_arb #(
      .Cfg  (Cfg),
      .aop_t(aop_t)
  ) u_arb (
      .clk(clk),
      .rst_n(rst_n),
      .remote_share_i(remote_share_i),
      .remote_demand_i(flit_demand[OrderedQueue] || flit_demand[BulkQueue]),
      .enter_stage_i(enter_stage),
      .correct_stage_i(correct_stage),
      .wb_next_i(round_stage),
      .op_valid_i(op_valid),
      .op_i(op_offer),
      .op_grant_o(op_grant),
      .enter_o(op_granted),
      .enter_op_o(op_granted_op),
      .op_read_banks_o(op_read_banks),
      .plain_banks_i(plain_banks),
      .pair_banks_i(plain_pair_banks),
      .plain_grant_o(plain_grant)
  );

  assign flit_grant[OrderedQueue] = plain_grant[0];
  assign flit_grant[BulkQueue] = plain_grant[1];
  assign flit_grant[OwnQueue] = flit_busy[OwnQueue] ? plain_grant[2] : '0;
  assign warp_grant = flit_busy[OwnQueue] ? '0 : plain_grant[2];

  // Atomic pipeline
  imd_atomic #(
      .Cfg(Cfg),
      .aop_t(aop_t),
      .adone_t(adone_t)
  ) u_atomic (
      .clk(clk),
      .rst_n(rst_n),
      .enter_i(op_enter),
      .op_i(op_entering),
      .read_code_i(bank_rdata),
      .correct_stage_o(correct_stage),
      .execute_stage_o(execute_stage),
      .round_stage_o(round_stage),
      .wb_valid_o(wb_valid),
      .wb_pair_o(wb_pair),
      .wb_words_o(wb_words),
      .wb_code_o(wb_code),
      .done_valid_o(done_valid),
      .done_o(done),
      .ecc_event_o(atomic_event),
      .ecc_corrected_o(atomic_corrected),
      .idle_o(atomic_idle)
  );

  // Bank port registers, sweep, scrubs and the error report
  imd_target_core #(
      .Cfg  (Cfg),
      .aop_t(aop_t)
  ) u_core (
      .clk(clk),
      .rst_n(rst_n),
      .node_id_i(node_id_i),
      .ecc_inject_i(ecc_inject_i),
      .ecc_inject_taken_o(ecc_inject_taken_o),
      .init_done_o(init_done),
      .init_ending_o(init_ending),
      .op_grant_i(op_granted),
      .op_i(op_granted_op),
      .op_read_banks_i(op_read_banks),
      .plain_grant_i(plain_grant),
      .plain_write_i(plain_write),
      .plain_rows_i(plain_rows),
      .plain_code_i(plain_code),
      .ordered_sm_i(flit_source[OrderedQueue]),
      .port_req_o(port_req),
      .port_write_o(port_write),
      .port_row_o(port_row),
      .port_code_o(port_code),
      .port_plain_read_o(port_plain_read),
      .port_sm_o(port_sm),
      .enter_o(op_enter),
      .enter_op_o(op_entering),
      .enter_stage_o(enter_stage),
      .scrub_push_i(read_corrected_event.valid),
      .scrub_word_i(scrub_push_word),
      .scrub_valid_o(scrub_valid),
      .scrub_op_o(scrub_op),
      .scrub_grant_i(op_grant[Scrub]),
      .read_uncorrectable_i(read_uncorrectable_event),
      .read_corrected_i(read_corrected_event),
      .read_errors_i(read_errors),
      .read_corrected_count_i(read_corrected),
      .atomic_event_i(atomic_event),
      .atomic_corrected_i(atomic_corrected),
      .flit_reject_i(flit_reject),
      .warp_reject_i(warp_reject),
      .err_o(err_o),
      .idle_o(core_idle)
  );

  // Banks and read decoding
  imd_target_banks #(
      .Cfg(Cfg)
  ) u_banks (
      .clk(clk),
      .rst_n(rst_n),
      .req_i(port_req),
      .write_i(port_write),
      .row_i(port_row),
      .wdata_i(port_code),
      .plain_read_i(port_plain_read),
      .read_sm_i(port_sm),
      .wb_valid_i(wb_valid),
      .wb_pair_i(wb_pair),
      .wb_words_i(wb_words),
      .wb_code_i(wb_code),
      .rdata_o(bank_rdata),
      .data_o(bank_clean),
      .poison_o(bank_uncorrectable),
      .uncorrectable_o(read_uncorrectable_event),
      .corrected_o(read_corrected_event),
      .scrub_word_o(scrub_push_word),
      .read_errors_o(read_errors),
      .read_corrected_o(read_corrected)
  );

  // Macro inputs as the banks see them
  always_comb begin
    wb_banks = '0;
    for (int word = 0; word < 2; word++) begin
      wb_banks[{wb_pair[BankW-2:0], 1'(word)}] = wb_valid && wb_words[word];
    end
    for (int bank = 0; bank < Banks; bank++) begin
      bank_req[bank]   = port_req[bank] || wb_banks[bank];
      bank_write[bank] = wb_banks[bank] || port_write[bank];
      bank_row[bank]   = wb_banks[bank] ? RowW'(wb_pair >> (BankW - 1)) : port_row[bank];
    end
  end

  // Send responses from the ordered slots, the own-rank slots and the bulk acknowledgments in turn
  imd_target_merge #(
      .rsp_flit_t(rsp_flit_t),
      .Sources   (RspSources),
      .Ports     (Sms),
      .Credits   (RouterInDepth)
  ) u_merge (
      .clk           (clk),
      .rst_n         (rst_n),
      .source_valid_i(source_rsp_valid),
      .source_ready_o(source_rsp_ready),
      .source_flit_i (source_rsp_flit),
      .rsp_valid_o   (rsp_valid_o),
      .rsp_dest_o    (rsp_dest_o),
      .rsp_flit_o    (rsp_flit_o),
      .rsp_credit_i  (rsp_credit_i),
      .empty_o       (merge_empty)
  );

  // The bulk head has no response slot, only the bulk head retires copies, a second faulty word
  // is counted before the event is chosen, the atomic pipeline counts its own corrections, and
  // the warp head keeps its own count of local response slots
  logic unused_queue_outputs;
  assign unused_queue_outputs = ^{flit_slot_head[BulkQueue], flit_read_valid[BulkQueue],
                                  flit_read_words[BulkQueue], flit_group[BulkQueue],
                                  flit_written_slot[BulkQueue], flit_bulk[OrderedQueue],
                                  flit_bulk[OwnQueue], flit_source[BulkQueue],
                                  flit_source[OwnQueue], flit_pending_ops[OrderedQueue],
                                  flit_pending_ops[OwnQueue], node_cfg_i.rank, node_cfg_i.size,
                                  node_cfg_i.warps, node_cfg_i.rank_map, flit_read_slot[BulkQueue],
                                  flit_slot_index[BulkQueue], lrsp_ready, lrsp_slot};

  assign idle_o = init_done && ingress_empty
                  && flit_busy == '0 && !warp_busy && source_empty == '1 && lrsp_empty
                  && merge_empty && atomic_idle && core_idle && txbar_idle;

`ifndef SYNTHESIS
  no_port_before_sweep_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !init_done |-> !own_ready_o && !lmem_req_ready_o && !wait_ready_o
                                  && channel_ready == '0);
  one_local_entry_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   $onehot0({flit_busy[OwnQueue], warp_busy, wait_busy}));
  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank_checks
    no_access_out_of_range_a :
    assert property (@(posedge clk) disable iff (!rst_n)
                     bank_req[bank] |-> int'(bank_row[bank]) < Rows);
    same_address_hold_a :
    assert property (@(posedge clk) disable iff (!rst_n)
                     init_done && port_req[bank] && (port_write[bank] || port_plain_read[bank])
                     |-> !(correct_stage.valid && correct_stage.words[bank%2]
                           && int'(correct_stage.pair[BankW-2:0]) == bank / 2
                           && RowW'(correct_stage.pair >> (BankW - 1)) == bank_row[bank])
                         && !(execute_stage.valid && execute_stage.words[bank%2]
                              && int'(execute_stage.pair[BankW-2:0]) == bank / 2
                              && RowW'(execute_stage.pair >> (BankW - 1)) == bank_row[bank])
                         && !(round_stage.valid && round_stage.words[bank%2]
                              && int'(round_stage.pair[BankW-2:0]) == bank / 2
                              && RowW'(round_stage.pair >> (BankW - 1)) == bank_row[bank]));
    no_plain_write_on_write_back_a :
    assert property (@(posedge clk) disable iff (!rst_n)
                     wb_banks[bank] && init_done |-> bank_write[bank]
                                                     && bank_row[bank] == RowW'(wb_pair >> (BankW - 1)));
  end
  for (genvar source = 0; source < RspSources; source++) begin : g_pool_checks
    reservation_has_room_a :
    assert property (@(posedge clk) disable iff (!rst_n)
                     flit_slot_alloc[source] |-> flit_slot_ready[source]);
    if (source != BulkQueue) begin : g_index
      reservation_in_ring_order_a :
      assert property (@(posedge clk) disable iff (!rst_n)
                       flit_slot_alloc[source] |-> g_flit[source].u_head.head_slot
                                                   == flit_slot_index[source]);
    end
  end
  local_slot_reserved_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   warp_alloc |-> lrsp_ready && lrsp_slot == warp_alloc_slot);
`endif

endmodule
