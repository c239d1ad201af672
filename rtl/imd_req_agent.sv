// Request agent

module imd_req_agent
  import imd_pkg::*;
  import imd_req_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault,
    parameter type issue_beat_t = imd_pkg::issue_beat_t,
    parameter type wrsp_t = imd_pkg::wrsp_t,
    parameter type req_flit_t = imd_pkg::req_flit_t,
    parameter type rsp_flit_t = imd_pkg::rsp_flit_t
) (
    input  logic                          clk,
    /* verilator lint_off SYNCASYNCNET */  // The assertions sample rst_n in disable iff
    input  logic                          rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic        [        SmW-1:0] node_id_i,
    input  node_cfg_t                     node_cfg_i,
    input  logic                          enable_i,
    // Warp issue
    input  logic                          issue_valid_i,
    output logic                          issue_ready_o,
    input  issue_beat_t                   issue_beat_i,
    // Warp response
    output logic                          wrsp_valid_o,
    input  logic                          wrsp_ready_i,
    output wrsp_t                         wrsp_o,
    // Bulk channel from the bulk engine
    input  logic                          bulk_valid_i,
    output logic                          bulk_ready_o,
    input  req_flit_t                     bulk_flit_i,
    // Request link, both channels
    output logic                          link_valid_o,
    output logic                          link_channel_o,
    output req_flit_t                     link_flit_o,
    input  logic        [ReqChannels-1:0] link_credit_i,
    // Own-rank flits into the local queue
    output logic                          own_valid_o,
    input  logic                          own_ready_i,
    output req_flit_t                     own_flit_o,
    output logic                          own_hold_o,
    // Responses
    input  logic                          rsp_valid_i,
    input  rsp_flit_t                     rsp_flit_i,
    // Instructions for other units and their completions
    output logic        [  SideUnits-1:0] side_valid_o,
    input  logic        [  SideUnits-1:0] side_ready_i,
    output issue_cmd_t                    side_cmd_o,
    input  logic        [  SideUnits-1:0] side_done_valid_i,
    output logic        [  SideUnits-1:0] side_done_ready_o,
    input  wrsp_t       [  SideUnits-1:0] side_done_i,
    // Scope accounting
    input  logic                          epoch_i,
    output logic                          write_sent_o,
    output logic        [        SmW-1:0] write_sent_dest_o,
    output logic                          write_sent_epoch_o,
    output logic                          write_acked_o,
    output logic        [        SmW-1:0] write_acked_source_o,
    output logic                          write_acked_epoch_o,
    output logic                          read_start_o,
    output logic                          read_done_o,
    output logic                          posted_fail_o,
    output status_e                       posted_fail_status_o,
    // Exit and watchdog
    input  logic        [     MaxSms-1:0] hold_dest_i,
    output logic        [     MaxSms-1:0] busy_dest_o,
    output logic        [MaxTrackers-1:0] tracker_busy_o,
    output logic        [MaxTrackers-1:0] tracker_start_o,
    output logic                          idle_o,
    output err_report_t                   err_o
);

  localparam int unsigned Buffers = 2;
  localparam int unsigned InjectDepth = 4;

  // Coalescer and gather stage to tracker
  logic        [           1:0]                     alloc_ready;
  logic        [      TagW-1:0]                     alloc_tag;
  logic                                             alloc;
  logic                                             alloc_posted;
  logic                                             alloc_write;
  logic                                             note;
  logic        [      TagW-1:0]                     note_tag;
  logic        [   OffsetW-1:0]                     note_offset;

  // Coalescer to gather stage and lane images
  logic                                             select;
  logic                                             select_buf;
  logic        [     Lanes-1:0]                     select_lanes;
  logic                                             select_last;
  logic                                             select_own;
  logic        [     AddrW-1:0]                     select_addr;
  logic        [       SmW-1:0]                     select_dest;
  issue_cmd_t                                       select_cmd;
  logic        [           2:0]                     select_size;
  logic        [     Lanes-1:0][     SubW-1:0]      select_offset;
  logic                                             gather_buf;
  logic                                             gather_last;
  logic        [     Lanes-1:0]                     gather_lanes;
  logic        [AddrW-SubW-1:0]                     gather_sector;
  logic                                             image_write;
  logic                                             image_write_buf;
  logic        [ LaneBytes-1:0]                     image_positions;
  logic        [     Lanes-1:0][LaneBytes-1:0][7:0] image_data;
  logic        [     Lanes-1:0][LaneBytes-1:0][7:0] image;

  // Gather stage to injection queue
  logic                                             flit_room;
  logic                                             drained;
  logic                                             flit_valid;
  req_flit_t                                        flit;
  logic                                             flit_own;
  logic                                             flit_write;
  logic        [       SmW-1:0]                     flit_dest;

  // Coalescer to reassembly
  logic                                             ctx_valid;
  logic        [           1:0]                     ctx_room;
  op_e                                              ctx_op;
  logic        [     WarpW-1:0]                     ctx_warp;
  logic        [           2:0]                     ctx_size;
  logic        [           1:0]                     ctx_last_beat;
  logic                                             ctx_has_flits;
  status_e     [     Lanes-1:0]                     ctx_lane_status;
  logic        [     Lanes-1:0][          4:0]      ctx_lane_offset;
  logic                                             walk_valid;
  logic        [     Lanes-1:0]                     walk_lanes;
  logic                                             walk_last;

  // Errors and state
  logic                                             local_fail;
  status_e                                          local_fail_status;
  logic                                             local_err_pending;
  logic        [   OffsetW-1:0]                     local_err_offset;
  logic                                             posted_err;
  status_e                                          posted_err_status;
  logic        [       SmW-1:0]                     posted_err_source;
  logic        [   OffsetW-1:0]                     posted_err_offset;
  logic                                             own_hold;
  logic                                             own_inside;
  logic                                             own_inside_q;
  logic                                             coalesce_idle;
  logic                                             send_idle;
  logic                                             tracker_idle;
  logic                                             reassemble_idle;

  // Issue port after the skid register and the copy limit
  logic                                             enable_q;
  logic                                             issue_take;
  logic                                             skid_valid_q;
  issue_beat_t                                      skid_beat_q;
  logic                                             beat_valid;
  logic                                             beat_ready;
  issue_beat_t                                      beat;
  logic                                             coalesce_valid;
  logic                                             coalesce_ready;

  // Side commands and merged completions
  logic        [ SideUnits-1:0]                     side_valid;
  logic                                             side_ready;
  logic                                             done_valid;
  logic                                             done_ready;
  wrsp_t                                            done;
  logic                                             done_pushed;
  logic                                             done_idle;

  // Reassembly to tracker
  logic                                             free;
  logic        [      TagW-1:0]                     free_tag;

  imd_req_coalesce #(
      .Cfg         (Cfg),
      .issue_beat_t(issue_beat_t)
  ) u_coalesce (
      .clk                (clk),
      .rst_n              (rst_n),
      .node_id_i          (node_id_i),
      .node_cfg_i         (node_cfg_i),
      .enable_i           (enable_i),
      .issue_valid_i      (coalesce_valid),
      .issue_ready_o      (coalesce_ready),
      .issue_beat_i       (beat),
      .alloc_ready_i      (alloc_ready),
      .alloc_o            (alloc),
      .alloc_posted_o     (alloc_posted),
      .alloc_write_o      (alloc_write),
      .flit_room_i        (flit_room),
      .drained_i          (drained),
      .select_o           (select),
      .select_buf_o       (select_buf),
      .select_lanes_o     (select_lanes),
      .select_last_o      (select_last),
      .select_own_o       (select_own),
      .select_addr_o      (select_addr),
      .select_dest_o      (select_dest),
      .select_cmd_o       (select_cmd),
      .select_size_o      (select_size),
      .select_offset_o    (select_offset),
      .gather_valid_i     (flit_valid),
      .gather_own_i       (flit_own),
      .gather_buf_i       (gather_buf),
      .gather_last_i      (gather_last),
      .gather_lanes_i     (gather_lanes),
      .gather_sector_i    (gather_sector),
      .image_write_o      (image_write),
      .image_write_buf_o  (image_write_buf),
      .image_positions_o  (image_positions),
      .image_data_o       (image_data),
      .ctx_valid_o        (ctx_valid),
      .ctx_room_i         (ctx_room),
      .ctx_op_o           (ctx_op),
      .ctx_warp_o         (ctx_warp),
      .ctx_size_o         (ctx_size),
      .ctx_last_beat_o    (ctx_last_beat),
      .ctx_has_flits_o    (ctx_has_flits),
      .ctx_lane_status_o  (ctx_lane_status),
      .ctx_lane_offset_o  (ctx_lane_offset),
      .walk_valid_o       (walk_valid),
      .walk_lanes_o       (walk_lanes),
      .walk_last_o        (walk_last),
      .side_valid_o       (side_valid),
      .side_ready_i       (side_ready),
      .side_cmd_o         (side_cmd_o),
      .posted_err_i       (posted_err),
      .local_fail_o       (local_fail),
      .local_fail_status_o(local_fail_status),
      .local_err_pending_o(local_err_pending),
      .local_err_offset_o (local_err_offset),
      .own_hold_o         (own_hold),
      .idle_o             (coalesce_idle)
  );

  // Hold the lane data of both staging buffers
  imd_req_image #(
      .Buffers(Buffers)
  ) u_image (
      .clk             (clk),
      .rst_n           (rst_n),
      .write_i         (image_write),
      .write_buf_i     (image_write_buf),
      .write_position_i(image_positions),
      .write_image_i   (image_data),
      .select_buf_i    (select_buf),
      .read_image_o    (image)
  );

  // Form each selected flit from the lane images
  imd_req_gather #(
      .req_flit_t(req_flit_t),
      .Buffers   (Buffers)
  ) u_gather (
      .clk            (clk),
      .rst_n          (rst_n),
      .node_id_i      (node_id_i),
      .cluster_i      (node_cfg_i.cluster),
      .epoch_i        (epoch_i),
      .select_i       (select),
      .select_buf_i   (select_buf),
      .select_lanes_i (select_lanes),
      .select_tag_i   (alloc_tag),
      .select_last_i  (select_last),
      .select_own_i   (select_own),
      .select_addr_i  (select_addr),
      .select_dest_i  (select_dest),
      .select_cmd_i   (select_cmd),
      .select_size_i  (select_size),
      .select_offset_i(select_offset),
      .image_i        (image),
      .flit_valid_o   (flit_valid),
      .flit_o         (flit),
      .flit_own_o     (flit_own),
      .flit_write_o   (flit_write),
      .flit_dest_o    (flit_dest),
      .gather_buf_o   (gather_buf),
      .gather_last_o  (gather_last),
      .gather_lanes_o (gather_lanes),
      .gather_sector_o(gather_sector),
      .note_o         (note),
      .note_tag_o     (note_tag),
      .note_offset_o  (note_offset)
  );

  // Responded flags, read by the reassembler's walk
  logic [MaxTrackers-1:0] responded;

  imd_req_tracker #(
      .Cfg       (Cfg),
      .rsp_flit_t(rsp_flit_t)
  ) u_tracker (
      .clk                 (clk),
      .rst_n               (rst_n),
      .alloc_ready_o       (alloc_ready),
      .alloc_tag_o         (alloc_tag),
      .alloc_i             (alloc),
      .alloc_posted_i      (alloc_posted),
      .alloc_write_i       (alloc_write),
      .note_i              (note),
      .note_tag_i          (note_tag),
      .note_offset_i       (note_offset),
      .rsp_valid_i         (rsp_valid_i),
      .rsp_flit_i          (rsp_flit_i),
      .responded_o         (responded),
      .free_i              (free),
      .free_tag_i          (free_tag),
      .write_acked_o       (write_acked_o),
      .write_acked_source_o(write_acked_source_o),
      .write_acked_epoch_o (write_acked_epoch_o),
      .posted_err_o        (posted_err),
      .posted_err_status_o (posted_err_status),
      .posted_err_source_o (posted_err_source),
      .posted_err_offset_o (posted_err_offset),
      .busy_o              (tracker_busy_o),
      .start_o             (tracker_start_o),
      .idle_o              (tracker_idle)
  );

  imd_req_reassemble #(
      .Cfg       (Cfg),
      .wrsp_t    (wrsp_t),
      .rsp_flit_t(rsp_flit_t)
  ) u_reassemble (
      .clk              (clk),
      .rst_n            (rst_n),
      .ctx_valid_i      (ctx_valid),
      .ctx_room_o       (ctx_room),
      .ctx_op_i         (ctx_op),
      .ctx_warp_i       (ctx_warp),
      .ctx_size_i       (ctx_size),
      .ctx_last_beat_i  (ctx_last_beat),
      .ctx_has_flits_i  (ctx_has_flits),
      .ctx_lane_status_i(ctx_lane_status),
      .ctx_lane_offset_i(ctx_lane_offset),
      .walk_valid_i     (walk_valid),
      .walk_tag_i       (alloc_tag),
      .walk_lanes_i     (walk_lanes),
      .walk_last_i      (walk_last),
      .rsp_valid_i      (rsp_valid_i),
      .rsp_flit_i       (rsp_flit_i),
      .responded_i      (responded),
      .free_o           (free),
      .free_tag_o       (free_tag),
      .side_done_valid_i(done_valid),
      .side_done_ready_o(done_ready),
      .side_done_i      (done),
      .wrsp_valid_o     (wrsp_valid_o),
      .wrsp_ready_i     (wrsp_ready_i),
      .wrsp_o           (wrsp_o),
      .read_done_o      (read_done_o),
      .idle_o           (reassemble_idle)
  );

  // Merge the side units' completions
  imd_req_done #(
      .wrsp_t(wrsp_t)
  ) u_done (
      .clk           (clk),
      .rst_n         (rst_n),
      .done_valid_i  (side_done_valid_i),
      .done_ready_o  (side_done_ready_o),
      .done_i        (side_done_i),
      .merged_valid_o(done_valid),
      .merged_ready_i(done_ready),
      .merged_o      (done),
      .idle_o        (done_idle)
  );

  // Steer side commands by unit
  assign side_valid_o = side_valid;
  assign side_ready   = (side_ready_i & side_valid) != '0;

  // Take issue beats behind a registered ready. A beat that the coalescer refuses waits in the
  // skid register, so the ready never depends on the beat. While 8 copies are counted, a command
  // beat is first seen waiting for one cycle, and it is taken in the next unless it is a copy.
  localparam int unsigned CopyCountW = $clog2(Copies + 1);

  logic                  command_next;
  logic                  command_next_d;
  logic                  copy_taken;
  logic                  copy_done;
  logic [CopyCountW-1:0] copies_open;
  logic [CopyCountW-1:0] copies_open_d;
  logic                  copies_full_q;
  logic                  copies_full_d;
  logic                  seen_other_q;
  logic                  seen_other_d;
  logic                  skid_valid_d;

  assign issue_take = issue_valid_i && issue_ready_o;
  assign beat_valid = skid_valid_q || issue_take;
  assign beat = skid_valid_q ? skid_beat_q : issue_beat_i;
  assign coalesce_valid = beat_valid;
  assign beat_ready = coalesce_ready;

  // Load the ready from the next state of its terms, so it comes straight from a flop
  assign skid_valid_d = (issue_take && !beat_ready) || (skid_valid_q && !beat_ready);
  assign seen_other_d = issue_valid_i && !issue_take && (issue_beat_i.cmd.op != OpBulk);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q      <= 1'b0;
      skid_valid_q  <= 1'b0;
      seen_other_q  <= 1'b0;
      issue_ready_o <= 1'b0;
    end else begin
      enable_q      <= enable_i;
      skid_valid_q  <= skid_valid_d;
      seen_other_q  <= seen_other_d;
      issue_ready_o <= enable_i && !skid_valid_d && (!copies_full_d || seen_other_d);
    end
  end

  always_ff @(posedge clk) begin
    if (issue_take && !beat_ready) begin
      skid_beat_q <= issue_beat_i;
    end
  end

  // Count copies from the command beat to the completion beat
  assign copy_taken = beat_valid && beat_ready && command_next && (beat.cmd.op == OpBulk);
  assign copy_done = done_valid && done_ready && (done.op == OpBulk);
  assign command_next_d = (beat_valid && beat_ready) ? beat.last : command_next;
  assign copies_open_d = copies_open + CopyCountW'(copy_taken) - CopyCountW'(copy_done);
  assign copies_full_d = command_next_d && (copies_open_d >= CopyCountW'(Copies));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      command_next  <= 1'b1;
      copies_open   <= '0;
      copies_full_q <= 1'b0;
    end else begin
      command_next  <= command_next_d;
      copies_open   <= copies_open_d;
      copies_full_q <= copies_full_d;
    end
  end

  // Send flits in program order to the link and the local queue
  imd_req_send #(
      .req_flit_t(req_flit_t),
      .rsp_flit_t(rsp_flit_t),
      .Depth     (InjectDepth)
  ) u_send (
      .clk               (clk),
      .rst_n             (rst_n),
      .push_valid_i      (flit_valid),
      .push_own_i        (flit_own),
      .push_write_i      (flit_write),
      .push_dest_i       (flit_dest),
      .push_flit_i       (flit),
      .room_o            (flit_room),
      .drained_o         (drained),
      .idle_o            (send_idle),
      .own_inside_o      (own_inside),
      .hold_dest_i       (hold_dest_i),
      .bulk_valid_i      (bulk_valid_i),
      .bulk_ready_o      (bulk_ready_o),
      .bulk_flit_i       (bulk_flit_i),
      .link_valid_o      (link_valid_o),
      .link_channel_o    (link_channel_o),
      .link_flit_o       (link_flit_o),
      .link_credit_i     (link_credit_i),
      .own_valid_o       (own_valid_o),
      .own_ready_i       (own_ready_i),
      .own_flit_o        (own_flit_o),
      .rsp_valid_i       (rsp_valid_i),
      .rsp_flit_i        (rsp_flit_i),
      .write_sent_o      (write_sent_o),
      .write_sent_dest_o (write_sent_dest_o),
      .write_sent_epoch_o(write_sent_epoch_o),
      .busy_dest_o       (busy_dest_o)
  );

  // Find the command beats with own-rank lanes at the issue port. A failing lane counts too, so
  // the flag covers every lane that the coalescer may send to this node.
  localparam int unsigned WaitCountW = 3;

  logic [    MaxSms-1:0] own_rank;
  logic                  issue_own;
  logic                  skid_own_q;
  logic                  wait_taken;
  logic                  wait_done;
  logic [WaitCountW-1:0] waits_open;
  logic [WaitCountW-1:0] waits_open_d;
  logic                  wait_open_q;

  always_comb begin
    issue_own = 1'b0;
    if (is_txbar(issue_beat_i.cmd.op)) begin
      issue_own = own_rank[addr_rank(issue_beat_i.cmd.addr)];
    end else if (is_memory(issue_beat_i.cmd.op)) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        issue_own = issue_own || (issue_beat_i.cmd.active[lane] &&
                                  own_rank[addr_rank(issue_beat_i.data[32*lane+:AddrW])]);
      end
    end
  end

  // Keep the flag with a beat that waits in the skid register. The coalescer raises its own hold
  // once it takes the beat, so the local port stays closed from the cycle after acceptance.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own_rank   <= '0;
      skid_own_q <= 1'b0;
    end else begin
      for (int rank = 0; rank < MaxSms; rank++) begin
        own_rank[rank] <= (node_cfg_i.rank_map[rank] == node_id_i) &&
            ((RankW + 1)'(rank) < node_cfg_i.size);
      end
      if (issue_take && !beat_ready) begin
        skid_own_q <= command_next && issue_own;
      end else if (!skid_valid_d) begin
        skid_own_q <= 1'b0;
      end
    end
  end

  // Count barrier waits from acceptance until the target takes them. A wait reads its barrier
  // through the local queue, so it closes the local port like an own-rank access. The skid
  // register, both staging buffers and the side register hold at most four.
  assign wait_taken = issue_take && command_next && (issue_beat_i.cmd.op == OpTxbarWait);
  assign wait_done = side_valid_o[SideWait] && side_ready_i[SideWait];
  assign waits_open_d = waits_open + WaitCountW'(wait_taken) - WaitCountW'(wait_done);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waits_open  <= '0;
      wait_open_q <= 1'b0;
    end else begin
      waits_open  <= waits_open_d;
      wait_open_q <= (waits_open_d != '0);
    end
  end

  // Hold the local port from the coalescer's register, the own-rank flits still in the send
  // stage, the skid register's flag and the open waits. Every term comes from a register, one
  // cycle after the event that sets it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own_inside_q <= 1'b0;
    end else begin
      own_inside_q <= own_inside;
    end
  end

  assign own_hold_o = own_hold || own_inside_q || skid_own_q || wait_open_q;

  // Report loads and atomics to the scope unit as they start
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_start_o <= 1'b0;
    end else begin
      read_start_o <= ctx_valid;
    end
  end

  // Give the scope unit the status of each posted failure in the cycle its acknowledgment is
  // counted, acknowledgments first. A lane failure reaches it one cycle after the coalescer
  // starts the instruction, which is ahead of any later fence.
  assign posted_fail_o = posted_err || local_fail;
  assign posted_fail_status_o = posted_err ? posted_err_status : local_fail_status;

  // Report posted-write errors, acknowledgments ahead of lane failures
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_o <= '0;
    end else begin
      err_o <= '0;
      if (posted_err) begin
        err_o.valid  <= 1'b1;
        err_o.kind   <= ErrPosted;
        err_o.source <= posted_err_source;
        err_o.offset <= posted_err_offset;
      end else if (local_err_pending) begin
        err_o.valid  <= 1'b1;
        err_o.kind   <= ErrPosted;
        err_o.source <= node_id_i;
        err_o.offset <= local_err_offset;
      end
    end
  end

  // Register idle. Work arrives only through the issue port and the completion queues, so a beat
  // or completion taken in this cycle clears it at once. Each part registers its own term, so
  // the flag is the AND of registers loaded in the same cycle.
  logic idle_rest_q;

  assign done_pushed = (side_done_valid_i & side_done_ready_o) != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_rest_q <= 1'b0;
    end else begin
      idle_rest_q <= !flit_valid && !local_err_pending && !skid_valid_q && !issue_take &&
          !done_pushed;
    end
  end

  assign idle_o = idle_rest_q && coalesce_idle && send_idle && tracker_idle && reassemble_idle &&
      done_idle;

`ifndef SYNTHESIS
  // Show the flit leaving the send queue to the node's checks, which read it by hierarchy
  logic      sent;
  req_flit_t sent_flit;

  logic      unused_sent;

  assign sent = u_send.take;
  assign sent_flit = u_send.head.flit;
  assign unused_sent = ^sent_flit;

  rsp_names_this_node_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rsp_valid_i && rsp_flit_i.kind != RspBulkAck |-> rsp_flit_i.dest == node_id_i);
  flit_from_this_node_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   sent |-> sent_flit.source == node_id_i && $onehot(
      sent_flit.dest
  ));
  own_flit_to_this_node_a :
  assert property (@(posedge clk) disable iff (!rst_n) own_valid_o |-> own_flit_o.dest[node_id_i]);
  skid_only_when_refused_a :
  assert property (@(posedge clk) disable iff (!rst_n) skid_valid_q |-> !issue_ready_o);
  not_ready_before_enable_a :
  assert property (@(posedge clk) disable iff (!rst_n) !enable_i |-> !issue_ready_o);
  ready_matches_state_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   issue_ready_o == (enable_q && !skid_valid_q && (!copies_full_q || seen_other_q)));
  ninth_copy_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   copy_taken |-> copies_open < CopyCountW'(Copies));
  issue_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   issue_valid_i && !issue_ready_o |=> issue_valid_i && $stable(
      issue_beat_i
  ));
  copies_bounded_a :
  assert property (@(posedge clk) disable iff (!rst_n) copies_open <= CopyCountW'(Copies));
  image_read_follows_gather_a :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> gather_buf == $past(select_buf));
  copy_done_counted_a :
  assert property (@(posedge clk) disable iff (!rst_n) copy_done |-> copies_open != '0);

  // Find the command beats that reach this node's memory, from the rank map
  function automatic logic beat_reaches_own(op_e op, logic [Lanes-1:0] active,
                                            logic [AddrW-1:0] addr, logic [BeatBits-1:0] data);
    logic [RankW-1:0] rank;
    logic             own;
    own = (op == OpTxbarWait);
    if (is_txbar(op)) begin
      rank = addr_rank(addr);
      own  = (node_cfg_i.rank_map[rank] == node_id_i) && ((RankW + 1)'(rank) < node_cfg_i.size);
    end else if (is_memory(op)) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        rank = addr_rank(data[32*lane+:AddrW]);
        own = own || (active[lane] && (node_cfg_i.rank_map[rank] == node_id_i) &&
            ((RankW + 1)'(rank) < node_cfg_i.size));
      end
    end
    return own;
  endfunction

  // A command beat with own-rank lanes closes the local port from the cycle after its
  // acceptance, also while it waits in the skid register, and every own-rank flit or wait is
  // offered to the target only after a cycle of hold, in which the local port took nothing
  logic skid_reaches_own;
  logic issue_reaches_own;

  assign skid_reaches_own = skid_valid_q && command_next && beat_reaches_own(
      skid_beat_q.cmd.op, skid_beat_q.cmd.active, skid_beat_q.cmd.addr, skid_beat_q.data
  );
  assign issue_reaches_own = issue_take && command_next && beat_reaches_own(
      issue_beat_i.cmd.op, issue_beat_i.cmd.active, issue_beat_i.cmd.addr, issue_beat_i.data
  );

  own_beat_in_skid_held_a :
  assert property (@(posedge clk) disable iff (!rst_n) skid_reaches_own |-> own_hold_o);
  own_beat_taken_held_a :
  assert property (@(posedge clk) disable iff (!rst_n) issue_reaches_own |=> own_hold_o);
  own_flit_after_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n) own_valid_o |-> $past(own_hold_o));
  wait_after_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n) side_valid_o[SideWait] |-> $past(
      own_hold_o
  ));
  waits_bounded_a :
  assert property (@(posedge clk) disable iff (!rst_n) waits_open <= WaitCountW'(4));
  wait_done_counted_a :
  assert property (@(posedge clk) disable iff (!rst_n) wait_done |-> waits_open != '0);
`endif

endmodule
