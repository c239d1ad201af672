// Request agent

module imd_req_agent
  import imd_pkg::*;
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
    // Ordered request channel
    output logic                          net_valid_o,
    input  logic                          net_ready_i,
    output req_flit_t                     net_flit_o,
    // Own-rank flits into the local queue
    output logic                          own_valid_o,
    input  logic                          own_ready_i,
    output req_flit_t                     own_flit_o,
    output logic                          own_hold_o,
    // Responses
    input  logic                          rsp_valid_i,
    input  rsp_flit_t                     rsp_flit_i,
    // Instructions for other units and their completions
    output logic                          side_valid_o,
    input  logic                          side_ready_i,
    output issue_cmd_t                    side_cmd_o,
    input  logic                          side_done_valid_i,
    output logic                          side_done_ready_o,
    input  wrsp_t                         side_done_i,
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

  localparam int unsigned InjectDepth = 4;
  localparam int unsigned InjectCountW = $clog2(InjectDepth + 1);
  localparam int unsigned FlightW = $clog2(MaxTrackers + 1);

  typedef struct packed {
    logic           own;
    logic           write;
    logic [SmW-1:0] dest;
    req_flit_t      flit;
  } inject_t;

  // Coalescer to tracker
  logic                         alloc_valid;
  logic      [   TagW-1:0]      alloc_tag;
  logic                         alloc;
  logic                         alloc_posted;
  logic                         alloc_write;
  logic                         note;
  logic      [   TagW-1:0]      note_tag;
  logic      [OffsetW-1:0]      note_offset;

  // Coalescer to injection queue
  logic                         flit_room;
  logic                         drained;
  logic                         flit_valid;
  req_flit_t                    flit;
  logic                         flit_own;
  logic                         flit_write;
  logic      [    SmW-1:0]      flit_dest;

  // Coalescer to reassembly
  logic                         ctx_valid;
  logic                         ctx_ready;
  op_e                          ctx_op;
  logic      [  WarpW-1:0]      ctx_warp;
  logic      [        2:0]      ctx_size;
  logic      [        1:0]      ctx_last_beat;
  logic                         ctx_has_flits;
  status_e   [  Lanes-1:0]      ctx_lane_status;
  logic      [  Lanes-1:0][4:0] ctx_lane_offset;
  logic                         walk_valid;
  logic      [   TagW-1:0]      walk_tag;
  logic      [  Lanes-1:0]      walk_lanes;
  logic                         walk_last;

  // Errors and state
  logic                         local_err_valid;
  logic                         local_err_ready;
  status_e                      local_err_status;
  logic      [OffsetW-1:0]      local_err_offset;
  logic                         posted_err;
  logic      [    SmW-1:0]      posted_err_source;
  status_e                      posted_err_status;
  logic      [OffsetW-1:0]      posted_err_offset;
  logic                         own_pending;
  logic                         coalesce_idle;
  logic                         tracker_idle;
  logic                         reassemble_idle;

  logic                         read_done;

  // Issue port after the copy limit
  logic                         coalesce_valid;
  logic                         coalesce_ready;
  logic                         copy_refused;

  // Reassembly to tracker
  logic      [   TagW-1:0]      query_tag;
  logic                         query_responded;
  logic                         free;
  logic      [   TagW-1:0]      free_tag;

  imd_req_coalesce #(
      .Cfg         (Cfg),
      .issue_beat_t(issue_beat_t),
      .req_flit_t  (req_flit_t)
  ) u_coalesce (
      .clk               (clk),
      .rst_n             (rst_n),
      .node_id_i         (node_id_i),
      .node_cfg_i        (node_cfg_i),
      .enable_i          (enable_i),
      .epoch_i           (epoch_i),
      .issue_valid_i     (coalesce_valid),
      .issue_ready_o     (coalesce_ready),
      .issue_beat_i      (issue_beat_i),
      .alloc_valid_i     (alloc_valid),
      .alloc_tag_i       (alloc_tag),
      .alloc_o           (alloc),
      .alloc_posted_o    (alloc_posted),
      .alloc_write_o     (alloc_write),
      .note_o            (note),
      .note_tag_o        (note_tag),
      .note_offset_o     (note_offset),
      .flit_room_i       (flit_room),
      .drained_i         (drained),
      .flit_valid_o      (flit_valid),
      .flit_o            (flit),
      .flit_own_o        (flit_own),
      .flit_write_o      (flit_write),
      .flit_dest_o       (flit_dest),
      .ctx_valid_o       (ctx_valid),
      .ctx_ready_i       (ctx_ready),
      .ctx_op_o          (ctx_op),
      .ctx_warp_o        (ctx_warp),
      .ctx_size_o        (ctx_size),
      .ctx_last_beat_o   (ctx_last_beat),
      .ctx_has_flits_o   (ctx_has_flits),
      .ctx_lane_status_o (ctx_lane_status),
      .ctx_lane_offset_o (ctx_lane_offset),
      .walk_valid_o      (walk_valid),
      .walk_tag_o        (walk_tag),
      .walk_lanes_o      (walk_lanes),
      .walk_last_o       (walk_last),
      .side_valid_o      (side_valid_o),
      .side_ready_i      (side_ready_i),
      .side_cmd_o        (side_cmd_o),
      .local_err_valid_o (local_err_valid),
      .local_err_ready_i (local_err_ready),
      .local_err_status_o(local_err_status),
      .local_err_offset_o(local_err_offset),
      .own_pending_o     (own_pending),
      .idle_o            (coalesce_idle)
  );

  imd_req_tracker #(
      .Cfg       (Cfg),
      .rsp_flit_t(rsp_flit_t)
  ) u_tracker (
      .clk                 (clk),
      .rst_n               (rst_n),
      .alloc_valid_o       (alloc_valid),
      .alloc_tag_o         (alloc_tag),
      .alloc_i             (alloc),
      .alloc_posted_i      (alloc_posted),
      .alloc_write_i       (alloc_write),
      .note_i              (note),
      .note_tag_i          (note_tag),
      .note_offset_i       (note_offset),
      .rsp_valid_i         (rsp_valid_i),
      .rsp_flit_i          (rsp_flit_i),
      .query_tag_i         (query_tag),
      .query_responded_o   (query_responded),
      .free_i              (free),
      .free_tag_i          (free_tag),
      .write_acked_o       (write_acked_o),
      .write_acked_source_o(write_acked_source_o),
      .write_acked_epoch_o (write_acked_epoch_o),
      .posted_err_o        (posted_err),
      .posted_err_source_o (posted_err_source),
      .posted_err_status_o (posted_err_status),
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
      .ctx_ready_o      (ctx_ready),
      .ctx_op_i         (ctx_op),
      .ctx_warp_i       (ctx_warp),
      .ctx_size_i       (ctx_size),
      .ctx_last_beat_i  (ctx_last_beat),
      .ctx_has_flits_i  (ctx_has_flits),
      .ctx_lane_status_i(ctx_lane_status),
      .ctx_lane_offset_i(ctx_lane_offset),
      .walk_valid_i     (walk_valid),
      .walk_tag_i       (walk_tag),
      .walk_lanes_i     (walk_lanes),
      .walk_last_i      (walk_last),
      .rsp_valid_i      (rsp_valid_i),
      .rsp_flit_i       (rsp_flit_i),
      .query_tag_o      (query_tag),
      .query_responded_i(query_responded),
      .free_o           (free),
      .free_tag_o       (free_tag),
      .side_done_valid_i(side_done_valid_i),
      .side_done_ready_o(side_done_ready_o),
      .side_done_i      (side_done_i),
      .wrsp_valid_o     (wrsp_valid_o),
      .wrsp_ready_i     (wrsp_ready_i),
      .wrsp_o           (wrsp_o),
      .read_done_o      (read_done),
      .idle_o           (reassemble_idle)
  );

  // Count copies from the command beat to the completion beat
  localparam int unsigned CopyCountW = $clog2(Copies + 1);

  logic                  command_next;
  logic                  copy_taken;
  logic                  copy_done;
  logic [CopyCountW-1:0] copies_open;

  assign copy_taken = issue_valid_i && issue_ready_o && command_next
      && (issue_beat_i.cmd.op == OpBulk);
  assign copy_done = side_done_valid_i && side_done_ready_o && (side_done_i.op == OpBulk);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      command_next <= 1'b1;
      copies_open  <= '0;
    end else begin
      if (issue_valid_i && issue_ready_o) begin
        command_next <= issue_beat_i.last;
      end
      copies_open <= copies_open + CopyCountW'(copy_taken) - CopyCountW'(copy_done);
    end
  end

  // Hold a ninth copy at the issue port
  assign copy_refused = command_next && (issue_beat_i.cmd.op == OpBulk)
      && (copies_open >= CopyCountW'(Copies));
  assign coalesce_valid = issue_valid_i && !copy_refused;
  assign issue_ready_o = coalesce_ready && !copy_refused;

  // Queue flits for injection in program order across both outputs
  inject_t                    inject_in;
  inject_t                    head;
  logic                       head_valid;
  logic                       head_ready;
  logic                       inject_push_ready;
  logic    [InjectCountW-1:0] inject_count;
  logic                       inject;

  assign inject_in = '{own: flit_own, write: flit_write, dest: flit_dest, flit: flit};

  imd_fifo #(
      .entry_t(inject_t),
      .Depth  (InjectDepth)
  ) u_inject (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_valid_i(flit_valid),
      .push_ready_o(inject_push_ready),
      .push_data_i (inject_in),
      .pop_valid_o (head_valid),
      .pop_ready_i (head_ready),
      .pop_data_o  (head),
      .count_o     (inject_count)
  );

  // Leave room for the flit in the gather register and one more
  assign flit_room = (inject_count <= InjectCountW'(InjectDepth - 2));
  assign drained   = (inject_count == '0);

  // Steer the head to the network or the local queue, holding flits to an exiting destination
  logic held;

  assign held = hold_dest_i[head.dest];
  assign net_valid_o = head_valid && !head.own && !held;
  assign own_valid_o = head_valid && head.own && !held;
  assign net_flit_o = head.flit;
  assign own_flit_o = head.flit;
  assign head_ready = !held && (head.own ? own_ready_i : net_ready_i);
  assign inject = head_valid && head_ready;

  // Count own-rank flits still inside the agent
  logic [InjectCountW-1:0] own_queued;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own_queued <= '0;
    end else begin
      own_queued <= own_queued + InjectCountW'(flit_valid && flit_own) -
          InjectCountW'(inject && head.own);
    end
  end

  assign own_hold_o = own_pending || (own_queued != '0);

  // Report injected writes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_sent_o       <= 1'b0;
      write_sent_dest_o  <= '0;
      write_sent_epoch_o <= 1'b0;
    end else begin
      write_sent_o       <= inject && head.write;
      write_sent_dest_o  <= head.dest;
      write_sent_epoch_o <= head.flit.epoch;
    end
  end

  // Report loads and atomics to the scope unit as they start and return
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_start_o <= 1'b0;
      read_done_o  <= 1'b0;
    end else begin
      read_start_o <= ctx_valid && ctx_ready;
      read_done_o  <= read_done;
    end
  end

  // Count requests in flight per destination, from injection to response
  logic [MaxSms-1:0][FlightW-1:0] in_flight;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight   <= '0;
      busy_dest_o <= '0;
    end else begin
      for (int dest = 0; dest < MaxSms; dest++) begin
        logic sent;
        logic answered;
        sent = inject && (head.dest == SmW'(dest));
        answered = rsp_valid_i && (rsp_flit_i.kind != RspBulkAck) &&
            (rsp_flit_i.source == SmW'(dest));
        in_flight[dest] <= in_flight[dest] + FlightW'(sent) - FlightW'(answered);
        busy_dest_o[dest] <= (in_flight[dest] != '0) || sent ||
            ((head_valid && head.own) && (head.dest == SmW'(dest)));
      end
    end
  end

  // Give the scope unit the status of each posted failure, acknowledgments first
  assign posted_fail_o = posted_err || (local_err_valid && local_err_ready);
  assign posted_fail_status_o = posted_err ? posted_err_status : local_err_status;

  // Hold a lane failure until the error port is free, so the coalescer sees a registered ready
  logic               local_err_pending;
  logic [OffsetW-1:0] local_err_pending_offset;

  assign local_err_ready = !local_err_pending;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      local_err_pending        <= 1'b0;
      local_err_pending_offset <= '0;
    end else if (local_err_valid && local_err_ready) begin
      local_err_pending        <= 1'b1;
      local_err_pending_offset <= local_err_offset;
    end else if (!posted_err) begin
      local_err_pending <= 1'b0;
    end
  end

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
        err_o.offset <= local_err_pending_offset;
      end
    end
  end

  assign idle_o = coalesce_idle && drained && tracker_idle && reassemble_idle && !local_err_pending;

`ifndef SYNTHESIS
  net_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   net_valid_o && !net_ready_i |=> (net_valid_o || held) && $stable(
      net_flit_o
  ));
  own_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   own_valid_o && !own_ready_i |=> (own_valid_o || held) && $stable(
      own_flit_o
  ));
  in_flight_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rsp_valid_i && (rsp_flit_i.kind != RspBulkAck) |->
                   in_flight[rsp_flit_i.source] != '0);
  inject_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) flit_valid |-> inject_push_ready);
  own_count_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n) own_queued <= InjectCountW'(InjectDepth));
  rsp_names_this_node_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rsp_valid_i && rsp_flit_i.kind != RspBulkAck |-> rsp_flit_i.dest == node_id_i);
  flit_from_this_node_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   head_valid |-> head.flit.source == node_id_i && $onehot(
      head.flit.dest
  ));
  own_flit_to_this_node_a :
  assert property (@(posedge clk) disable iff (!rst_n) own_valid_o |-> head.flit.dest[node_id_i]);
  not_ready_before_enable_a :
  assert property (@(posedge clk) disable iff (!rst_n) !enable_i |-> !issue_ready_o);
  copies_bounded_a :
  assert property (@(posedge clk) disable iff (!rst_n) copies_open <= CopyCountW'(Copies));
  copy_done_counted_a :
  assert property (@(posedge clk) disable iff (!rst_n) copy_done |-> copies_open != '0);
`endif

endmodule
