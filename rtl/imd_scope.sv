// Scope unit

module imd_scope
  import imd_pkg::*;
  import imd_req_pkg::lowest_onehot;
#(
    parameter cfg_t Cfg = CfgDefault,
    parameter type wrsp_t = imd_pkg::wrsp_t,
    localparam int unsigned Sms = Cfg.cluster_sms
) (
    input  logic                    clk,
    /* verilator lint_off SYNCASYNCNET */  // The assertions sample rst_n in disable iff
    input  logic                    rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic       [   SmW-1:0] node_id_i,
    input  node_cfg_t               node_cfg_i,
    // Fence and cluster-barrier instructions
    input  logic                    cmd_valid_i,
    output logic                    cmd_ready_o,
    input  issue_cmd_t              cmd_i,
    output logic                    done_valid_o,
    input  logic                    done_ready_i,
    output wrsp_t                   done_o,
    // Writes in flight
    output logic                    epoch_o,
    input  logic                    write_sent_i,
    input  logic       [   SmW-1:0] write_sent_dest_i,
    input  logic                    write_sent_epoch_i,
    input  logic                    write_acked_i,
    input  logic       [   SmW-1:0] write_acked_source_i,
    input  logic                    write_acked_epoch_i,
    input  logic                    local_write_i,
    input  logic                    local_write_done_i,
    input  logic                    bulk_count_i,
    input  logic       [MaxSms-1:0] bulk_count_mask_i,
    input  logic                    bulk_acked_i,
    input  logic       [   SmW-1:0] bulk_acked_source_i,
    input  logic                    bulk_acked_epoch_i,
    // Loads and atomics in flight, started and returned in program order
    input  logic                    read_start_i,
    input  logic                    read_done_i,
    // Posted errors
    input  logic                    posted_fail_i,
    input  status_e                 posted_fail_status_i,
    output status_e                 posted_status_o,
    // L1 handshakes
    output logic                    l1_drain_req_o,
    input  logic                    l1_drain_ack_i,
    output logic                    l1_inv_req_o,
    input  logic                    l1_inv_ack_i,
    // Cluster barrier
    output logic                    cbar_arrive_o,
    input  logic                    cbar_release_i,
    // Exit and watchdog
    output logic                    idle_o,
    output logic                    fence_busy_o,
    output logic                    fence_start_o,
    output logic       [ Warps-1:0] wait_busy_o,
    output logic       [ Warps-1:0] wait_start_o
);

  // Loads and atomics in flight never exceed the trackers plus the response register
  localparam int unsigned ReadW = $clog2(MaxTrackers) + 2;

  typedef enum logic [2:0] {
    RelIdle,
    RelDrain,
    RelL1Wait,
    RelL1Raise,
    RelL1Lower,
    RelEmit
  } rel_state_e;

  typedef enum logic [2:0] {
    AcqIdle,
    AcqReads,
    AcqL1Wait,
    AcqL1Raise,
    AcqL1Lower,
    AcqEmit
  } acq_state_e;

  // Index of a one-hot warp mask
  function automatic logic [WarpW-1:0] onehot_index(logic [Warps-1:0] onehot);
    logic [WarpW-1:0] index;
    index = '0;
    for (int warp = 0; warp < Warps; warp++) begin
      index = index | ({WarpW{onehot[warp]}} & WarpW'(warp));
    end
    return index;
  endfunction

  function automatic scope_e wider(scope_e left, scope_e right);
    return (left > right) ? left : right;
  endfunction

  // ---------------------------------------------------------------------------
  // Acknowledgment counters
  // ---------------------------------------------------------------------------

  logic                          epoch;
  logic [       1:0][MaxSms-1:0] pending;
  logic                          any_pending;
  logic                          any_pending_next;
  logic [MaxSms-1:0]             active_ranks;

  imd_scope_count #(
      .Cfg(Cfg)
  ) u_count (
      .clk                 (clk),
      .rst_n               (rst_n),
      .node_id_i           (node_id_i),
      .epoch_i             (epoch),
      .write_sent_i        (write_sent_i),
      .write_sent_dest_i   (write_sent_dest_i),
      .write_sent_epoch_i  (write_sent_epoch_i),
      .write_acked_i       (write_acked_i),
      .write_acked_source_i(write_acked_source_i),
      .write_acked_epoch_i (write_acked_epoch_i),
      .local_write_i       (local_write_i),
      .local_write_done_i  (local_write_done_i),
      .bulk_count_i        (bulk_count_i),
      .bulk_count_mask_i   (bulk_count_mask_i),
      .bulk_acked_i        (bulk_acked_i),
      .bulk_acked_source_i (bulk_acked_source_i),
      .bulk_acked_epoch_i  (bulk_acked_epoch_i),
      .pending_o           (pending),
      .any_o               (any_pending),
      .any_next_o          (any_pending_next)
  );

  assign active_ranks = MaxSms'((1 << Sms) - 1);

  // ---------------------------------------------------------------------------
  // Command register
  // ---------------------------------------------------------------------------

  logic               cmd_q_valid;
  op_e                cmd_q_op;
  logic   [WarpW-1:0] cmd_q_warp;
  scope_e             cmd_q_scope;
  logic               cmd_q_phase;
  logic   [Warps-1:0] cmd_q_bit;

  // Take every command at once; a warp has at most one fence or barrier operation outstanding
  assign cmd_ready_o = 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_q_valid <= 1'b0;
      cmd_q_op    <= OpFenceRel;
      cmd_q_warp  <= '0;
      cmd_q_scope <= ScopeBlock;
      cmd_q_phase <= 1'b0;
    end else begin
      cmd_q_valid <= cmd_valid_i;
      if (cmd_valid_i) begin
        cmd_q_op    <= cmd_i.op;
        cmd_q_warp  <= cmd_i.warp;
        cmd_q_scope <= (cmd_i.op == OpCbarArrive) ? ScopeCluster : cmd_i.scope;
        cmd_q_phase <= cmd_i.phase;
      end
    end
  end

  assign cmd_q_bit = Warps'(1) << cmd_q_warp;

  logic new_release;
  logic new_arrive;
  logic new_acquire;
  logic new_wait;

  assign new_release = cmd_q_valid && (cmd_q_op inside {OpFenceRel, OpCbarArrive});
  assign new_arrive = cmd_q_valid && (cmd_q_op == OpCbarArrive);
  assign new_acquire = cmd_q_valid && (cmd_q_op == OpFenceAcq);
  assign new_wait = cmd_q_valid && (cmd_q_op == OpCbarWait);

  // ---------------------------------------------------------------------------
  // Read sequence
  // ---------------------------------------------------------------------------

  logic [ReadW-1:0] read_started;
  logic [ReadW-1:0] read_returned;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_started  <= '0;
      read_returned <= '0;
    end else begin
      read_started  <= read_started + ReadW'(read_start_i);
      read_returned <= read_returned + ReadW'(read_done_i);
    end
  end

  // ---------------------------------------------------------------------------
  // Cluster barrier phase and parked waits
  // ---------------------------------------------------------------------------

  logic             cbar_phase;
  logic [Warps-1:0] parked;
  logic             parked_any;
  logic [Warps-1:0] unparked;
  logic             park;

  // Park a wait whose phase has not passed, counting a flip in the same cycle
  assign park = new_wait && (cmd_q_phase == cbar_phase) && !cbar_release_i;
  assign unparked = (cbar_release_i ? parked : '0) | ((new_wait && !park) ? cmd_q_bit : '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cbar_phase <= 1'b0;
      parked     <= '0;
      parked_any <= 1'b0;
    end else begin
      cbar_phase <= node_cfg_i.live && (cbar_phase ^ cbar_release_i);
      parked     <= (cbar_release_i ? '0 : parked) | (park ? cmd_q_bit : '0);
      parked_any <= (parked_any && !cbar_release_i) || park;
    end
  end

  // Register the watchdog's start, in the cycle the wait shows parked
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_start_o <= '0;
    end else begin
      wait_start_o <= park ? cmd_q_bit : '0;
    end
  end

  assign wait_busy_o = parked;

  // ---------------------------------------------------------------------------
  // Releases
  // ---------------------------------------------------------------------------

  rel_state_e             rel_state;
  logic       [Warps-1:0] rel_waiting;
  logic                   rel_waiting_any;
  logic       [Warps-1:0] rel_waiting_arrive;
  scope_e                 rel_waiting_scope;
  logic       [Warps-1:0] rel_active;
  logic       [Warps-1:0] rel_active_arrive;
  scope_e                 rel_active_scope;
  logic                   rel_left;
  status_e                rel_status;
  status_e                posted_status;
  status_e                exit_status;
  logic                   exit_shown;
  logic                   live_q;
  logic                   teardown;
  logic                   rel_flip;
  logic                   rel_drained;
  logic                   rel_emit;
  logic                   rel_emit_take;
  logic       [Warps-1:0] rel_emit_onehot;

  // Enter the other epoch only once every count of it is zero
  assign rel_flip = (rel_state == RelIdle) && (rel_waiting_any || new_release) &&
      ((pending[!epoch] & active_ranks) == '0);

  assign rel_drained = (rel_active_scope == ScopeBlock) ?
      !pending[rel_left][node_id_i] : ((pending[rel_left] & active_ranks) == '0);

  assign rel_emit = (rel_state == RelEmit);
  assign rel_emit_onehot = lowest_onehot(rel_active);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rel_state          <= RelIdle;
      rel_waiting        <= '0;
      rel_waiting_any    <= 1'b0;
      rel_waiting_arrive <= '0;
      rel_waiting_scope  <= ScopeBlock;
      rel_active         <= '0;
      rel_active_arrive  <= '0;
      rel_active_scope   <= ScopeBlock;
      rel_left           <= 1'b0;
      rel_status         <= StOk;
      posted_status      <= StOk;
      epoch              <= 1'b0;
      l1_drain_req_o     <= 1'b0;
    end else begin
      // Keep the first posted error until a release or the exit reports it
      if (posted_fail_i && (posted_status == StOk)) begin
        posted_status <= posted_fail_status_i;
      end
      if (teardown) begin
        posted_status <= posted_fail_i ? posted_fail_status_i : StOk;
      end

      // Collect releases until the next flip
      if (rel_flip) begin
        epoch <= !epoch;
        rel_left <= epoch;
        rel_active <= rel_waiting | (new_release ? cmd_q_bit : '0);
        rel_active_arrive <= rel_waiting_arrive | (new_arrive ? cmd_q_bit : '0);
        rel_active_scope <= (rel_waiting == '0) ? cmd_q_scope : new_release ? wider(
            rel_waiting_scope, cmd_q_scope
        ) : rel_waiting_scope;
        rel_waiting <= '0;
        rel_waiting_any <= 1'b0;
        rel_waiting_arrive <= '0;
        rel_state <= RelDrain;
      end else if (new_release) begin
        rel_waiting <= rel_waiting | cmd_q_bit;
        rel_waiting_any <= 1'b1;
        rel_waiting_arrive <= rel_waiting_arrive | (new_arrive ? cmd_q_bit : '0);
        rel_waiting_scope <= (rel_waiting == '0) ? cmd_q_scope : wider(
            rel_waiting_scope, cmd_q_scope
        );
      end

      // Wait for the epoch left behind, then the L1 drain for device scope. The L1 is not reset
      // with the block and may still hold the acknowledge of a drain from before a reset, so the
      // request rises only once the acknowledge is low.
      unique case (rel_state)
        RelDrain: begin
          if (rel_drained) begin
            rel_status    <= posted_status;
            posted_status <= posted_fail_i ? posted_fail_status_i : StOk;
            if (rel_active_scope != ScopeDevice) begin
              rel_state <= RelEmit;
            end else if (l1_drain_ack_i) begin
              rel_state <= RelL1Wait;
            end else begin
              l1_drain_req_o <= 1'b1;
              rel_state      <= RelL1Raise;
            end
          end
        end
        RelL1Wait: begin
          if (!l1_drain_ack_i) begin
            l1_drain_req_o <= 1'b1;
            rel_state      <= RelL1Raise;
          end
        end
        RelL1Raise: begin
          if (l1_drain_ack_i) begin
            l1_drain_req_o <= 1'b0;
            rel_state      <= RelL1Lower;
          end
        end
        RelL1Lower: begin
          if (!l1_drain_ack_i) begin
            rel_state <= RelEmit;
          end
        end
        RelEmit: begin
          if (rel_emit_take) begin
            rel_active <= rel_active & ~rel_emit_onehot;
            if (rel_active == rel_emit_onehot) begin
              rel_state <= RelIdle;
            end
          end
        end
        default: ;
      endcase
    end
  end

  // Drive the epoch output from a register of its own, because the epoch register also feeds
  // every counter and the buffer tree of those loads would lie in front of the port
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_o <= 1'b0;
    end else begin
      epoch_o <= epoch ^ rel_flip;
    end
  end

  // Find the teardown of the block
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
    end else begin
      live_q <= node_cfg_i.live;
    end
  end

  assign teardown = live_q && !node_cfg_i.live;

  // Show the status the exit reported until the next launch, while failures of accesses made
  // in between already collect for the next block
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exit_status <= StOk;
      exit_shown  <= 1'b0;
    end else if (teardown) begin
      exit_status <= posted_status;
      exit_shown  <= 1'b1;
    end else if (node_cfg_i.live) begin
      exit_shown <= 1'b0;
    end
  end

  assign posted_status_o = exit_shown ? exit_status : posted_status;

  // ---------------------------------------------------------------------------
  // Acquires and released barrier waits
  // ---------------------------------------------------------------------------

  acq_state_e             acq_state;
  logic       [Warps-1:0] acq_waiting;
  logic       [Warps-1:0] acq_waiting_group;
  logic                   acq_waiting_any;
  logic                   acq_waiting_device;
  logic       [ReadW-1:0] acq_waiting_reads;
  logic       [Warps-1:0] acq_active;
  logic       [Warps-1:0] acq_active_group;
  logic                   acq_active_device;
  logic       [ReadW-1:0] acq_active_reads;
  logic       [ReadW-1:0] reads_behind;
  logic                   acq_start;
  logic                   acq_arrive;
  logic       [Warps-1:0] acq_new;
  logic                   acq_new_device;
  logic                   acq_emit;
  logic                   acq_emit_take;
  logic                   acq_emit_group;
  logic       [Warps-1:0] acq_emit_onehot;

  // Start a batch with the reads accepted before its latest member, so later loads cannot hold it
  assign acq_new = new_acquire ? cmd_q_bit : '0;
  assign acq_new_device = new_acquire && (cmd_q_scope == ScopeDevice);
  assign acq_arrive = new_acquire || (unparked != '0);
  assign acq_start = (acq_state == AcqIdle) &&
      ((acq_waiting != '0) || (acq_waiting_group != '0) || acq_arrive);
  assign reads_behind = read_returned - acq_active_reads;

  assign acq_emit = (acq_state == AcqEmit);
  assign acq_emit_group = (acq_active_group != '0);
  assign acq_emit_onehot = lowest_onehot(acq_emit_group ? acq_active_group : acq_active);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acq_state          <= AcqIdle;
      acq_waiting        <= '0;
      acq_waiting_group  <= '0;
      acq_waiting_any    <= 1'b0;
      acq_waiting_device <= 1'b0;
      acq_waiting_reads  <= '0;
      acq_active         <= '0;
      acq_active_group   <= '0;
      acq_active_device  <= 1'b0;
      acq_active_reads   <= '0;
      l1_inv_req_o       <= 1'b0;
    end else begin
      // Collect acquires and unparked waits
      if (acq_start) begin
        acq_active         <= acq_waiting | acq_new;
        acq_active_group   <= acq_waiting_group | unparked;
        acq_active_device  <= acq_waiting_device || acq_new_device;
        acq_active_reads   <= acq_arrive ? read_started : acq_waiting_reads;
        acq_waiting        <= '0;
        acq_waiting_group  <= '0;
        acq_waiting_any    <= 1'b0;
        acq_waiting_device <= 1'b0;
        acq_state          <= AcqReads;
      end else begin
        acq_waiting        <= acq_waiting | acq_new;
        acq_waiting_group  <= acq_waiting_group | unparked;
        acq_waiting_any    <= acq_waiting_any || acq_arrive;
        acq_waiting_device <= acq_waiting_device || acq_new_device;
      end
      if (acq_arrive) begin
        acq_waiting_reads <= read_started;
      end

      // Wait for earlier reads, then the L1 invalidate for device scope, raised only once the
      // acknowledge is low for the same reason as the drain
      unique case (acq_state)
        AcqReads: begin
          if (!reads_behind[ReadW-1]) begin
            if (!acq_active_device) begin
              acq_state <= AcqEmit;
            end else if (l1_inv_ack_i) begin
              acq_state <= AcqL1Wait;
            end else begin
              l1_inv_req_o <= 1'b1;
              acq_state    <= AcqL1Raise;
            end
          end
        end
        AcqL1Wait: begin
          if (!l1_inv_ack_i) begin
            l1_inv_req_o <= 1'b1;
            acq_state    <= AcqL1Raise;
          end
        end
        AcqL1Raise: begin
          if (l1_inv_ack_i) begin
            l1_inv_req_o <= 1'b0;
            acq_state    <= AcqL1Lower;
          end
        end
        AcqL1Lower: begin
          if (!l1_inv_ack_i) begin
            acq_state <= AcqEmit;
          end
        end
        AcqEmit: begin
          if (acq_emit_take) begin
            if (acq_emit_group) begin
              acq_active_group <= '0;
              if (acq_active == '0) begin
                acq_state <= AcqIdle;
              end
            end else begin
              acq_active <= acq_active & ~acq_emit_onehot;
              if (acq_active == acq_emit_onehot) begin
                acq_state <= AcqIdle;
              end
            end
          end
        end
        default: ;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Completion beats
  // ---------------------------------------------------------------------------

  logic  can_load;
  logic  prefer_acq;
  wrsp_t beat;

  assign can_load = !done_valid_o || done_ready_i;
  assign acq_emit_take = can_load && acq_emit && (prefer_acq || !rel_emit);
  assign rel_emit_take = can_load && rel_emit && !acq_emit_take;

  // Leave the lane statuses zero, because the request agent gives every lane the beat's status
  always_comb begin
    beat = '0;
    beat.status = StOk;
    beat.last = 1'b1;
    if (acq_emit_take) begin
      beat.warp = onehot_index(acq_emit_onehot);
      if (acq_emit_group) begin
        beat.op = OpCbarWait;
        beat.warp_mask = acq_active_group;
      end else begin
        beat.op = OpFenceAcq;
      end
    end else begin
      beat.warp = onehot_index(rel_emit_onehot);
      beat.op = ((rel_active_arrive & rel_emit_onehot) != '0) ? OpCbarArrive : OpFenceRel;
      beat.status = rel_status;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_valid_o <= 1'b0;
      done_o       <= '0;
      prefer_acq   <= 1'b0;
    end else begin
      if (acq_emit_take || rel_emit_take) begin
        done_valid_o <= 1'b1;
        done_o       <= beat;
        prefer_acq   <= rel_emit_take;
      end else if (done_ready_i) begin
        done_valid_o <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Cluster barrier arrivals
  // ---------------------------------------------------------------------------

  logic [WarpW:0] arrivals;
  logic           arrive_beat;

  // Count an arrival when its release completes
  assign arrive_beat = rel_emit_take && ((rel_active_arrive & rel_emit_onehot) != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arrivals      <= '0;
      cbar_arrive_o <= 1'b0;
    end else if (!node_cfg_i.live) begin
      arrivals      <= '0;
      cbar_arrive_o <= 1'b0;
    end else begin
      cbar_arrive_o <= 1'b0;
      if (arrive_beat) begin
        if (arrivals + (WarpW + 1)'(1) >= node_cfg_i.warps) begin
          arrivals      <= '0;
          cbar_arrive_o <= 1'b1;
        end else begin
          arrivals <= arrivals + (WarpW + 1)'(1);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Exit and watchdog
  // ---------------------------------------------------------------------------

  logic fence_busy;
  logic idle;
  logic rel_busy_next;
  logic acq_busy_next;
  logic fence_busy_next;
  logic idle_next;

  assign fence_busy = cmd_q_valid || (rel_state != RelIdle) || rel_waiting_any ||
      (acq_state != AcqIdle) || acq_waiting_any;
  assign idle = !fence_busy && !done_valid_o && !parked_any && !any_pending;

  // Register the exit and watchdog view from the next state of every term, so each output has
  // the value of the state it describes and comes straight from a flop
  assign rel_busy_next = (rel_state == RelIdle) ? rel_flip :
      !(rel_emit && rel_emit_take && (rel_active == rel_emit_onehot));
  assign acq_busy_next = (acq_state == AcqIdle) ? acq_start :
      !(acq_emit && acq_emit_take &&
        (acq_emit_group ? (acq_active == '0) : (acq_active == acq_emit_onehot)));
  assign fence_busy_next = cmd_valid_i || rel_busy_next || (!rel_flip &&
      (rel_waiting_any || new_release)) || acq_busy_next || (!acq_start &&
      (acq_waiting_any || acq_arrive));
  assign idle_next = !fence_busy_next &&
      !((acq_emit_take || rel_emit_take) || (done_valid_o && !done_ready_i)) &&
      !((parked_any && !cbar_release_i) || park) && !any_pending_next;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fence_busy_o  <= 1'b0;
      fence_start_o <= 1'b0;
      idle_o        <= 1'b1;
    end else begin
      fence_busy_o  <= fence_busy_next;
      fence_start_o <= fence_busy_next && !fence_busy_o;
      idle_o        <= idle_next;
    end
  end

  // Leave the rest of the launch state and the memory fields of a command to other units
  logic unused_fields;
  assign unused_fields = ^{node_cfg_i.cluster, node_cfg_i.rank, node_cfg_i.size,
                           node_cfg_i.rank_map, cmd_i};

`ifndef SYNTHESIS
  view_matches_state_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   fence_busy_o == fence_busy && idle_o == idle &&
                   fence_start_o == (fence_busy && !$past(
      fence_busy
  )));
  epoch_output_a :
  assert property (@(posedge clk) disable iff (!rst_n) epoch_o == epoch);
  waiting_flags_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rel_waiting_any == (rel_waiting != '0) &&
                   acq_waiting_any == ((acq_waiting | acq_waiting_group) != '0) &&
                   parked_any == (parked != '0));
  one_outstanding_per_warp_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   cmd_q_valid |-> ((rel_waiting | rel_active | acq_waiting | acq_active |
                                     acq_waiting_group | acq_active_group | parked) &
                                    cmd_q_bit) == '0);
  scope_commands_only_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   cmd_valid_i |-> cmd_i.op inside {OpFenceRel, OpFenceAcq, OpCbarArrive,
                                                    OpCbarWait});
  epoch_entered_empty_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rel_flip |-> (pending[!epoch] & active_ranks) == '0);
  epoch_flips_on_release_a :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(epoch) |-> $past(rel_flip));
  release_batch_named_a :
  assert property (@(posedge clk) disable iff (!rst_n) rel_state != RelIdle |-> rel_active != '0);
  acquire_batch_named_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   acq_state != AcqIdle |-> (acq_active | acq_active_group) != '0);
  logic [ReadW-1:0] reads_open;
  assign reads_open = read_started - read_returned;
  reads_never_ahead_a :
  assert property (@(posedge clk) disable iff (!rst_n) !reads_open[ReadW-1]);
  drain_request_holds_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   l1_drain_req_o && !l1_drain_ack_i |=> l1_drain_req_o);
  drain_request_waits_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !l1_drain_req_o && l1_drain_ack_i |=> !l1_drain_req_o);
  invalidate_request_holds_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   l1_inv_req_o && !l1_inv_ack_i |=> l1_inv_req_o);
  invalidate_request_waits_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !l1_inv_req_o && l1_inv_ack_i |=> !l1_inv_req_o);
  drain_only_for_device_a :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      l1_drain_req_o
  ) |-> rel_active_scope == ScopeDevice);
  invalidate_only_for_device_a :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(l1_inv_req_o) |-> acq_active_device);
  drain_request_in_raise_a :
  assert property (@(posedge clk) disable iff (!rst_n) l1_drain_req_o == (rel_state == RelL1Raise));
  invalidate_request_in_raise_a :
  assert property (@(posedge clk) disable iff (!rst_n) l1_inv_req_o == (acq_state == AcqL1Raise));
  done_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   done_valid_o && !done_ready_i |=> done_valid_o && $stable(
      done_o
  ));
  arrive_one_cycle_a :
  assert property (@(posedge clk) disable iff (!rst_n) cbar_arrive_o |=> !cbar_arrive_o);
  no_fence_at_teardown_a :
  assert property (@(posedge clk) disable iff (!rst_n) teardown |-> rel_state == RelIdle);
`endif

endmodule
