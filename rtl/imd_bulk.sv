// Bulk copy engine

module imd_bulk
  import imd_pkg::*;
#(
  parameter cfg_t Cfg = CfgDefault,
  parameter type issue_cmd_t = imd_pkg::issue_cmd_t,
  parameter type wrsp_t = imd_pkg::wrsp_t,
  parameter type req_flit_t = imd_pkg::req_flit_t,
  parameter type rsp_flit_t = imd_pkg::rsp_flit_t,
  parameter type lmem_read_t = imd_pkg::lmem_read_t,
  parameter type lmem_rsp_t = imd_pkg::lmem_rsp_t
) (
  input  logic                    clk,
  input  logic                    rst_n,
  input  logic [         SmW-1:0] node_id_i,
  input  node_cfg_t               node_cfg_i,
  input  logic                    epoch_i,
  // Copy commands and completions
  input  logic                    cmd_valid_i,
  output logic                    cmd_ready_o,
  input  issue_cmd_t              cmd_i,
  output logic                    done_valid_o,
  input  logic                    done_ready_i,
  output wrsp_t                   done_o,
  // Packet reads through the local queue
  output logic                    read_valid_o,
  input  logic                    read_ready_i,
  output lmem_read_t              read_o,
  input  logic                    read_rsp_valid_i,
  input  lmem_rsp_t               read_rsp_i,
  // Bulk channel
  output logic                    net_valid_o,
  input  logic                    net_ready_i,
  output req_flit_t               net_flit_o,
  // Responses to this node, of which the bulk acknowledgments are taken
  input  logic                    rsp_valid_i,
  input  rsp_flit_t               rsp_flit_i,
  // Scope accounting
  output logic                    count_valid_o,
  output logic [      MaxSms-1:0] count_mask_o,
  output logic                    acked_valid_o,
  output logic [         SmW-1:0] acked_source_o,
  output logic                    acked_epoch_o,
  // Exit and watchdog
  input  logic [      MaxSms-1:0] hold_dest_i,
  output logic [      MaxSms-1:0] busy_dest_o,
  output logic                    idle_o,
  output logic [      Copies-1:0] copy_busy_o,
  output logic [      Copies-1:0] copy_start_o
);

  localparam int unsigned SmemBytes = smem_bytes(Cfg);
  localparam int unsigned EndW = OffsetW + 1;
  localparam int unsigned MaxCopyBytes = 64 * 1024;
  localparam int unsigned PacketBytes = 128;
  localparam int unsigned Packets = 5;

  typedef enum logic [2:0] {
    CopyFree    = 3'd0,
    CopyQueued  = 3'd1,
    CopySending = 3'd2,
    CopyWaiting = 3'd3,
    CopyDone    = 3'd4
  } copy_state_e;

  typedef struct packed {
    logic [WarpW-1:0]       warp;
    logic [MaxSms-1:0]      dest;
    logic                   epoch;
    logic [OffsetW-1:0]     start;
    logic [EndW-1:0]        finish;
    logic [WordOffsetW-1:0] shift;
    logic                   txbar_en;
    logic [BarrierW-1:0]    txbar;
  } copy_t;

  // Copy table
  copy_state_e [Copies-1:0]             state_q;
  copy_t       [Copies-1:0]             copy_q;
  status_e     [Copies-1:0]             status_q;
  logic        [Copies-1:0][MaxSms-1:0] pending_q;

  // Command check stage
  logic                    check_valid_q;
  issue_cmd_t              check_q;
  logic [Copies-1:0]       free_q;
  logic [Copies-1:0]       free;
  logic [Copies-1:0]       free_pick;
  logic [CopyW-1:0]        free_index;
  logic [MaxSms-1:0]       rank_mask;
  logic [MaxSms-1:0]       physical;
  logic [OffsetW-1:0]      target_offset;
  logic [EndW-1:0]         source_end;
  logic [EndW-1:0]         target_end;
  logic [EndW-1:0]         barrier_end;
  logic [MaxSms-1:0]       beyond_cluster;
  status_e                 check_status;
  logic                    check_write;
  copy_t                   check_copy;

  // Stream of the copy being read
  logic                    stream_valid_q;
  logic [CopyW-1:0]        stream_copy_q;
  logic [OffsetW-1:0]      cursor_q;
  logic [CopyW-1:0]        rotate_q;
  logic [Copies-1:0]       startable;
  logic [Copies-1:0]       start_pick;
  logic [CopyW-1:0]        start_index;
  logic                    start;
  copy_t                   stream;
  logic [OffsetW-1:0]      packet_base;
  logic [EndW-1:0]         packet_end;
  logic                    packet_last;
  logic [3:0]              chunk_first;
  logic [3:0]              chunk_limit;
  logic [7:0]              chunks;
  logic [WordOffsetW-1:0]  read_word;
  logic                    desc_ready;
  logic                    issue;
  logic                    read_valid_q;
  logic                    done_valid_q;
  lmem_read_t              read_q;

  // Sender and completion
  logic                    poison;
  logic [CopyW-1:0]        poison_copy;
  logic                    send_empty;
  logic [Copies-1:0]       finished;
  logic [Copies-1:0]       finish_pick;
  logic [CopyW-1:0]        finish_index;
  logic                    done_load;
  logic                    ack_valid;
  logic [CopyW-1:0]        ack_copy;
  logic                    unused_fields;

  // Take one command at a time into the check stage
  always_comb begin
    free = free_q;
    free_pick = free & ~(free - 1'b1);
    free_index = '0;
    for (int unsigned copy = 0; copy < Copies; copy++) begin
      free_index |= CopyW'(copy) & {CopyW{free_pick[copy]}};
    end
  end

  // Register the command ready from the next cycle's check stage and free entries
  logic              cmd_ready_q;
  logic              cmd_ready_next;
  logic [Copies-1:0] free_next;

  always_comb begin
    free_next = free_q & ~(free_pick & {Copies{check_write}});
    free_next |= finish_pick & {Copies{done_load}};
  end

  assign cmd_ready_next = !(cmd_valid_i && cmd_ready_q) && (free_next != '0);

  // Drive the port from a copy of the ready register. Both are kept, because synthesis would
  // otherwise merge them and put the fanout buffers back in front of the port.
  (* keep *)
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_ready_q <= 1'b1;
    end else begin
      cmd_ready_q <= cmd_ready_next;
    end
  end

  (* keep *)
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_ready_o <= 1'b1;
    end else begin
      cmd_ready_o <= cmd_ready_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_valid_q <= 1'b0;
    end else begin
      check_valid_q <= cmd_valid_i && cmd_ready_q;
    end
  end

  always_ff @(posedge clk) begin
    if (cmd_valid_i && cmd_ready_q) begin
      check_q <= cmd_i;
    end
  end

  // Check the arguments in the specification's order
  assign rank_mask = check_q.rank_mask;
  assign target_offset = addr_offset(check_q.addr);
  assign source_end = EndW'(check_q.source_offset) + EndW'(check_q.bytes[BulkBytesW-1:0]);
  assign target_end = EndW'(target_offset) + EndW'(check_q.bytes[BulkBytesW-1:0]);
  assign barrier_end = EndW'(check_q.txbar) + EndW'(8);

  always_comb begin
    for (int unsigned rank = 0; rank < MaxSms; rank++) begin
      beyond_cluster[rank] = rank_mask[rank] && (rank >= int'(node_cfg_i.size));
    end
  end

  always_comb begin
    check_status = StOk;
    if (!Cfg.mcast && ((rank_mask & (rank_mask - 1'b1)) != '0)) begin
      check_status = StUnsupported;
    end else if ((rank_mask == '0) || (check_q.bytes == '0) ||
                 (check_q.bytes > 32'(MaxCopyBytes)) || (check_q.source_offset[3:0] != '0) ||
                 (target_offset[3:0] != '0) || (check_q.bytes[3:0] != '0) ||
                 (check_q.txbar_en && (check_q.txbar[2:0] != '0))) begin
      check_status = StBulkArgs;
    end else if (beyond_cluster != '0) begin
      check_status = StRank;
    end else if ((source_end > EndW'(SmemBytes)) || (target_end > EndW'(SmemBytes)) ||
                 (check_q.txbar_en && (barrier_end > EndW'(SmemBytes)))) begin
      check_status = StRange;
    end
  end

  // Translate ranks to physical SMs
  always_comb begin
    physical = '0;
    for (int unsigned rank = 0; rank < MaxSms; rank++) begin
      if (rank_mask[rank]) begin
        physical[node_cfg_i.rank_map[rank]] = 1'b1;
      end
    end
  end

  always_comb begin
    check_copy          = '0;
    check_copy.warp     = check_q.warp;
    check_copy.dest     = physical;
    check_copy.epoch    = epoch_i;
    check_copy.start    = target_offset;
    check_copy.finish   = target_end;
    check_copy.shift    = WordOffsetW'(check_q.source_offset >> 2) - WordOffsetW'(target_offset >> 2);
    check_copy.txbar_en = check_q.txbar_en;
    check_copy.txbar    = BarrierW'(check_q.txbar >> 3);
  end

  assign check_write = check_valid_q;

  // Register the count toward the scope unit, which sees it long before the first acknowledgment
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_valid_o <= 1'b0;
      count_mask_o  <= '0;
    end else begin
      count_valid_o <= check_write && (check_status == StOk);
      count_mask_o  <= physical;
    end
  end

  // Pick the next copy to read, rotating, and skip copies held for an exit
  always_comb begin
    for (int unsigned copy = 0; copy < Copies; copy++) begin
      startable[copy] = (state_q[copy] == CopyQueued) && ((copy_q[copy].dest & hold_dest_i) == '0);
    end
    start_pick = '0;
    for (int unsigned step = 0; step < Copies; step++) begin
      if (start_pick == '0 && startable[CopyW'(rotate_q + CopyW'(step))]) begin
        start_pick[CopyW'(rotate_q + CopyW'(step))] = 1'b1;
      end
    end
    start_index = '0;
    for (int unsigned copy = 0; copy < Copies; copy++) begin
      start_index |= CopyW'(copy) & {CopyW{start_pick[copy]}};
    end
  end

  assign start = !stream_valid_q && (startable != '0);

  // Cut the stream into destination packets
  assign stream = copy_q[stream_copy_q];
  assign packet_base = {cursor_q[OffsetW-1:7], 7'd0};
  assign packet_end = EndW'(packet_base) + EndW'(PacketBytes);
  assign packet_last = (stream.finish <= packet_end);
  assign chunk_first = {1'b0, cursor_q[6:4]};
  assign chunk_limit = (packet_last && (stream.finish[6:4] != '0)) ? {1'b0, stream.finish[6:4]} : 4'd8;
  assign read_word = WordOffsetW'(packet_base >> 2) + stream.shift;

  always_comb begin
    for (int unsigned chunk = 0; chunk < 8; chunk++) begin
      chunks[chunk] = (4'(chunk) >= chunk_first) && (4'(chunk) < chunk_limit);
    end
  end

  // Issue a read into the output register, which also pushes its descriptor
  assign issue = stream_valid_q && desc_ready && (!read_valid_q || read_ready_i);

  // Drive the read valid port from its own copy
  (* keep *)
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
    end else if (issue) begin
      read_valid_q <= 1'b1;
    end else if (read_ready_i) begin
      read_valid_q <= 1'b0;
    end
  end

  (* keep *)
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_o <= 1'b0;
    end else if (issue) begin
      read_valid_o <= 1'b1;
    end else if (read_ready_i) begin
      read_valid_o <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      read_q.start  <= read_word;
      read_q.chunks <= chunks;
    end
  end

  assign read_o = read_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_valid_q <= 1'b0;
      stream_copy_q  <= '0;
      cursor_q       <= '0;
      rotate_q       <= '0;
    end else if (start) begin
      stream_valid_q <= 1'b1;
      stream_copy_q  <= start_index;
      cursor_q       <= copy_q[start_index].start;
      rotate_q       <= start_index + 1'b1;
    end else if (issue) begin
      stream_valid_q <= !packet_last;
      cursor_q       <= OffsetW'(packet_end);
    end
  end

  // Send flits from the packet buffer
  imd_bulk_send #(
    .req_flit_t(req_flit_t),
    .lmem_rsp_t(lmem_rsp_t),
    .Packets(Packets)
  ) u_send (
    .clk(clk),
    .rst_n(rst_n),
    .node_id_i(node_id_i),
    .cluster_i(node_cfg_i.cluster),
    .desc_ready_o(desc_ready),
    .desc_valid_i(issue),
    .desc_copy_i(stream_copy_q),
    .desc_dest_i(stream.dest),
    .desc_sector_i(packet_base[OffsetW-1:5]),
    .desc_chunks_i(chunks),
    .desc_last_i(packet_last),
    .desc_epoch_i(stream.epoch),
    .desc_txbar_en_i(stream.txbar_en),
    .desc_txbar_i(stream.txbar),
    .read_valid_i(read_rsp_valid_i),
    .read_i(read_rsp_i),
    .net_valid_o(net_valid_o),
    .net_ready_i(net_ready_i),
    .net_flit_o(net_flit_o),
    .poison_o(poison),
    .poison_copy_o(poison_copy),
    .empty_o(send_empty)
  );

  // Take the bulk acknowledgments out of the response stream
  assign ack_valid = rsp_valid_i && (rsp_flit_i.kind == RspBulkAck);
  assign ack_copy  = rsp_flit_i.copy;

  // Update the copy table
  (* keep *)
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q   <= '{default: CopyFree};
      free_q    <= '1;
      status_q  <= '{default: StOk};
      pending_q <= '0;
    end else begin
      if (check_write) begin
        state_q[free_index]   <= (check_status == StOk) ? CopyQueued : CopyDone;
        free_q[free_index]    <= 1'b0;
        status_q[free_index]  <= check_status;
        pending_q[free_index] <= (check_status == StOk) ? physical : '0;
      end
      if (start) begin
        state_q[start_index] <= CopySending;
      end
      if (issue && packet_last) begin
        state_q[stream_copy_q] <= CopyWaiting;
      end
      if (poison && (status_q[poison_copy] == StOk)) begin
        status_q[poison_copy] <= StPoison;
      end
      if (ack_valid) begin
        pending_q[ack_copy][rsp_flit_i.source] <= 1'b0;
        if ((rsp_flit_i.status != StOk) && (status_q[ack_copy] == StOk) &&
            !(poison && (poison_copy == ack_copy))) begin
          status_q[ack_copy] <= rsp_flit_i.status;
        end
      end
      if (done_load) begin
        state_q[finish_index] <= CopyFree;
        free_q[finish_index]  <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (check_write) begin
      copy_q[free_index] <= check_copy;
    end
  end

  // Complete copies whose destinations have all answered
  always_comb begin
    for (int unsigned copy = 0; copy < Copies; copy++) begin
      finished[copy] = (state_q[copy] == CopyDone) ||
          ((state_q[copy] == CopyWaiting) && (pending_q[copy] == '0));
    end
    finish_pick = finished & ~(finished - 1'b1);
    finish_index = '0;
    for (int unsigned copy = 0; copy < Copies; copy++) begin
      finish_index |= CopyW'(copy) & {CopyW{finish_pick[copy]}};
    end
  end

  assign done_load = (finished != '0) && (!done_valid_q || done_ready_i);

  // Drive the completion valid port from its own copy
  (* keep *)
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_valid_q <= 1'b0;
    end else if (done_load) begin
      done_valid_q <= 1'b1;
    end else if (done_ready_i) begin
      done_valid_q <= 1'b0;
    end
  end

  (* keep *)
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_valid_o <= 1'b0;
    end else if (done_load) begin
      done_valid_o <= 1'b1;
    end else if (done_ready_i) begin
      done_valid_o <= 1'b0;
    end
  end

  // Keep the beat's payload out of reset, because one status flop drives every lane's status
  // and a flop without reset drives that fanout from its own output
  always_ff @(posedge clk) begin
    if (done_load) begin
      done_o             <= '0;
      done_o.op          <= OpBulk;
      done_o.warp        <= copy_q[finish_index].warp;
      done_o.status      <= status_q[finish_index];
      done_o.lane_status <= {Lanes{status_q[finish_index]}};
      done_o.last        <= 1'b1;
    end
  end

  // Report acknowledgments to the scope unit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acked_valid_o  <= 1'b0;
      acked_source_o <= '0;
      acked_epoch_o  <= 1'b0;
    end else begin
      acked_valid_o  <= ack_valid;
      acked_source_o <= rsp_flit_i.source;
      acked_epoch_o  <= copy_q[ack_copy].epoch;
    end
  end

  // Report begun copies and activity from registers. A copy that begins shows in the next cycle,
  // as the state does, and an acknowledged destination clears one cycle after its state.
  logic [MaxSms-1:0] busy_dest;
  logic              idle;

  always_comb begin
    busy_dest = '0;
    for (int unsigned copy = 0; copy < Copies; copy++) begin
      if (state_q[copy] inside {CopySending, CopyWaiting}) begin
        busy_dest |= pending_q[copy];
      end
    end
    if (start) begin
      busy_dest |= pending_q[start_index];
    end
  end

  // Keep the busy flags in their own registers, so no inverter sits before the port
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_busy_o <= '0;
    end else begin
      if (check_write) begin
        copy_busy_o[free_index] <= 1'b1;
      end
      if (done_load) begin
        copy_busy_o[finish_index] <= 1'b0;
      end
    end
  end

  // Register the watchdog's start pulse
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_start_o <= '0;
    end else begin
      copy_start_o <= '0;
      copy_start_o[free_index] <= check_write;
    end
  end

  // Only an accepted command makes the engine busy, so the registered idle is never late to fall
  assign idle = (free_q == '1) && !check_valid_q && !done_valid_q && send_empty && !read_valid_q &&
      !(cmd_valid_i && cmd_ready_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_dest_o <= '0;
      idle_o      <= 1'b1;
    end else begin
      busy_dest_o <= busy_dest;
      idle_o      <= idle;
    end
  end

  // Fields a copy does not use
  assign unused_fields = ^{check_q.op, check_q.amo, check_q.size, check_q.active, check_q.scope,
                           check_q.phase, check_q.addr[AddrW-1:OffsetW], cursor_q[3:0],
                           stream.warp, stream.start, stream.finish[EndW-1:7], stream.finish[3:0],
                           node_cfg_i.live, node_cfg_i.rank, node_cfg_i.warps, rsp_flit_i.dest,
                           rsp_flit_i.poison, rsp_flit_i.tag, rsp_flit_i.epoch, rsp_flit_i.data};

`ifndef SYNTHESIS

  for (genvar copy = 0; copy < Copies; copy++) begin : g_free_check
    free_tracks_state_a :
    assert property (@(posedge clk) disable iff (!rst_n)
                     free_q[copy] == (state_q[copy] == CopyFree));
  end
  cmd_ready_now_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   cmd_ready_o == (!check_valid_q && free_q != '0));
  port_copies_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   cmd_ready_o == cmd_ready_q && read_valid_o == read_valid_q &&
                   done_valid_o == done_valid_q && copy_busy_o == ~free_q);
  check_slot_free_a :
  assert property (@(posedge clk) disable iff (!rst_n) check_write |-> free[free_index]);
  ack_expected_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ack_valid |-> state_q[ack_copy] == CopyWaiting ||
                                   state_q[ack_copy] == CopySending);
  ack_pending_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ack_valid |-> pending_q[ack_copy][rsp_flit_i.source]);
  stream_copy_sending_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   stream_valid_q |-> state_q[stream_copy_q] == CopySending);
  read_has_lanes_a :
  assert property (@(posedge clk) disable iff (!rst_n) read_valid_o |-> read_q.chunks != '0);
  read_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   read_valid_o && !read_ready_i |=> read_valid_o && $stable(read_o));
  done_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   done_valid_o && !done_ready_i |=> done_valid_o && $stable(done_o));
  done_one_per_copy_a :
  assert property (@(posedge clk) disable iff (!rst_n) done_load |-> finished[finish_index]);
`endif

endmodule
