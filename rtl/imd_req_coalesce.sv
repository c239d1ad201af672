// Request coalescer

(* keep_hierarchy *)
module imd_req_coalesce
  import imd_pkg::*;
  import imd_req_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault,
    parameter type issue_beat_t = imd_pkg::issue_beat_t
) (
    input  logic                                             clk,
    input  logic                                             rst_n,
    input  logic        [       SmW-1:0]                     node_id_i,
    input  node_cfg_t                                        node_cfg_i,
    input  logic                                             enable_i,
    // Warp issue
    input  logic                                             issue_valid_i,
    output logic                                             issue_ready_o,
    input  issue_beat_t                                      issue_beat_i,
    // Tracker allocation
    input  logic        [           1:0]                     alloc_ready_i,
    output logic                                             alloc_o,
    output logic                                             alloc_posted_o,
    output logic                                             alloc_write_o,
    // Flit selected for the gather stage
    input  logic                                             flit_room_i,
    input  logic                                             drained_i,
    output logic                                             select_o,
    output logic                                             select_buf_o,
    output logic        [     Lanes-1:0]                     select_lanes_o,
    output logic                                             select_last_o,
    output logic                                             select_own_o,
    output logic        [     AddrW-1:0]                     select_addr_o,
    output logic        [       SmW-1:0]                     select_dest_o,
    output issue_cmd_t                                       select_cmd_o,
    output logic        [           2:0]                     select_size_o,
    output logic        [     Lanes-1:0][     SubW-1:0]      select_offset_o,
    // Flit in the gather stage
    input  logic                                             gather_valid_i,
    input  logic                                             gather_own_i,
    input  logic                                             gather_buf_i,
    input  logic                                             gather_last_i,
    input  logic        [     Lanes-1:0]                     gather_lanes_i,
    input  logic        [AddrW-SubW-1:0]                     gather_sector_i,
    // Lane image writes
    output logic                                             image_write_o,
    output logic                                             image_write_buf_o,
    output logic        [ LaneBytes-1:0]                     image_positions_o,
    output logic        [     Lanes-1:0][LaneBytes-1:0][7:0] image_data_o,
    // Completion context of a load or atomic instruction
    output logic                                             ctx_valid_o,
    input  logic        [           1:0]                     ctx_room_i,
    output op_e                                              ctx_op_o,
    output logic        [     WarpW-1:0]                     ctx_warp_o,
    output logic        [           2:0]                     ctx_size_o,
    output logic        [           1:0]                     ctx_last_beat_o,
    output logic                                             ctx_has_flits_o,
    output status_e     [     Lanes-1:0]                     ctx_lane_status_o,
    output logic        [     Lanes-1:0][          4:0]      ctx_lane_offset_o,
    // Lanes served by each load or atomic flit
    output logic                                             walk_valid_o,
    output logic        [     Lanes-1:0]                     walk_lanes_o,
    output logic                                             walk_last_o,
    // Instructions for other units
    output logic        [ SideUnits-1:0]                     side_valid_o,
    input  logic                                             side_ready_i,
    output issue_cmd_t                                       side_cmd_o,
    // Lane failures of posted instructions
    input  logic                                             posted_err_i,
    output logic                                             local_fail_o,
    output status_e                                          local_fail_status_o,
    output logic                                             local_err_pending_o,
    output logic        [   OffsetW-1:0]                     local_err_offset_o,
    output logic                                             own_hold_o,
    output logic                                             idle_o
);

  localparam int unsigned Buffers = 2;

  // Placement of a lane's registers in its 16-byte image
  typedef enum logic [1:0] {
    LayoutWord   = 2'd0,
    LayoutDouble = 2'd1,
    LayoutQuad   = 2'd2,
    LayoutPair   = 2'd3
  } layout_e;

  // Staging buffers
  logic       [Buffers-1:0]                       buf_busy;
  logic       [Buffers-1:0]                       buf_full;
  logic       [Buffers-1:0]                       buf_setup;
  logic       [Buffers-1:0]                       buf_selected;
  logic       [Buffers-1:0]                       buf_started;
  logic       [Buffers-1:0]                       buf_own;
  issue_cmd_t [Buffers-1:0]                       buf_cmd;
  logic       [Buffers-1:0][      2:0]            buf_size;
  layout_e    [Buffers-1:0]                       buf_layout;
  logic       [Buffers-1:0][Lanes-1:0][AddrW-1:0] buf_addr;
  logic       [Buffers-1:0][      2:0]            buf_beats;

  // Setup results per buffer
  logic       [Buffers-1:0][Lanes-1:0]            buf_send;
  status_e    [Buffers-1:0][Lanes-1:0]            buf_status;
  logic       [Buffers-1:0][Lanes-1:0][  SmW-1:0] buf_dest;
  logic       [Buffers-1:0][Lanes-1:0]            buf_lane_own;
  logic       [Buffers-1:0][Lanes-1:0][Lanes-1:0] buf_same;
  logic       [Buffers-1:0][Lanes-1:0]            buf_rem;
  logic       [Buffers-1:0][Lanes-1:0]            buf_residual;

  logic                                           enable;
  logic                                           fill;
  logic                                           side_q_valid;
  logic                                           filling;
  logic                                           work;
  logic                                           setup_go;
  logic                                           setup_buf;
  logic       [ MaxSms-1:0]                       own_rank;

  // ---------------------------------------------------------------------------
  // Issue port
  // ---------------------------------------------------------------------------

  issue_cmd_t                                     in_cmd;
  logic                                           issue_ready;
  logic                                           accept;
  logic                                           command_beat;
  logic                                           data_beat;
  logic                                           in_own;
  logic       [        2:0]                       in_size;
  layout_e                                        in_layout;
  logic       [  Lanes-1:0]                       in_active;
  logic       [        1:0]                       data_index;
  logic       [  Lanes-1:0][AddrW-1:0]            in_addr;

  assign in_cmd = issue_beat_i.cmd;
  assign issue_ready = enable && (filling || !buf_busy[fill]);
  assign accept = issue_valid_i && issue_ready;
  assign command_beat = accept && !filling;
  assign data_beat = accept && filling;
  assign data_index = buf_beats[fill][1:0];

  // Decode the command beat
  always_comb begin
    in_size   = is_txbar(in_cmd.op) ? 3'd3 : in_cmd.size;
    in_active = is_txbar(in_cmd.op) ? Lanes'(1) : in_cmd.active;
    in_layout = LayoutWord;
    if (in_cmd.op == OpAtomic) begin
      if (in_cmd.amo == AmoCas) begin
        in_layout = (in_cmd.size == 3'd3) ? LayoutQuad : LayoutPair;
      end else if (in_cmd.size == 3'd3) begin
        in_layout = LayoutDouble;
      end
    end else if (in_cmd.size == 3'd3) begin
      in_layout = LayoutDouble;
    end else if (in_cmd.size == 3'd4) begin
      in_layout = LayoutQuad;
    end
    in_own = 1'b0;
    if (is_txbar(in_cmd.op)) begin
      in_own = own_rank[addr_rank(in_cmd.addr)];
    end else if (is_memory(in_cmd.op)) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        in_own = in_own | (in_active[lane] && own_rank[issue_beat_i.data[32*lane+OffsetW+:RankW]]);
      end
    end
  end

  // Mark the ranks that map to this node
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable   <= 1'b0;
      own_rank <= '0;
    end else begin
      enable <= enable_i;
      for (int rank = 0; rank < MaxSms; rank++) begin
        own_rank[rank] <= (node_cfg_i.rank_map[rank] == node_id_i) &&
            ((RankW + 1)'(rank) < node_cfg_i.size);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Check lanes, build grouping keys and pick group leaders
  // ---------------------------------------------------------------------------

  logic    [  Lanes-1:0]              setup_send;
  status_e [  Lanes-1:0]              setup_status;
  logic    [  Lanes-1:0][    SmW-1:0] setup_dest;
  logic    [  Lanes-1:0]              setup_lane_own;
  logic    [  Lanes-1:0][  Lanes-1:0] setup_same;
  logic    [  Lanes-1:0]              setup_leaders;
  logic                               setup_posted_fail;
  status_e                            setup_fail_status;
  logic    [OffsetW-1:0]              setup_fail_offset;
  logic    [Buffers-1:0]              buf_posted_fail;
  status_e [Buffers-1:0]              buf_fail_status;
  logic    [Buffers-1:0][OffsetW-1:0] buf_fail_offset;

  imd_req_check #(
      .Cfg(Cfg)
  ) u_check (
      .clk           (clk),
      .rst_n         (rst_n),
      .node_id_i     (node_id_i),
      .cluster_size_i(node_cfg_i.size),
      .rank_map_i    (node_cfg_i.rank_map),
      .load_i        (command_beat),
      .op_i          (in_cmd.op),
      .amo_i         (in_cmd.amo),
      .size_i        (in_size),
      .active_i      (in_active),
      .addr_i        (in_addr),
      .txbar_i       ((in_cmd.op == OpStore) && in_cmd.txbar_en),
      .barrier_i     (in_cmd.txbar),
      .send_o        (setup_send),
      .status_o      (setup_status),
      .dest_o        (setup_dest),
      .lane_own_o    (setup_lane_own),
      .same_o        (setup_same),
      .leaders_o     (setup_leaders),
      .posted_fail_o (setup_posted_fail),
      .fail_status_o (setup_fail_status),
      .fail_offset_o (setup_fail_offset)
  );

  // ---------------------------------------------------------------------------
  // Select one flit's lanes per cycle
  // ---------------------------------------------------------------------------

  issue_cmd_t             work_cmd;
  logic                   work_ready;
  logic                   work_memory;
  logic                   work_side;
  logic                   work_posted;
  logic                   work_atomic;
  logic                   work_needs_ctx;
  logic                   in_class;
  logic       [Lanes-1:0] leader;
  logic       [Lanes-1:0] class_lanes;
  logic       [Lanes-1:0] atomic_lanes;
  logic       [Lanes-1:0] residual_next;
  logic       [Lanes-1:0] rem_next;
  logic       [AddrW-1:0] leader_addr;
  logic       [  SmW-1:0] leader_dest;
  logic       [AddrW-1:0] class_addr;
  logic       [  SmW-1:0] class_dest;
  logic       [Lanes-1:0] join_lanes;
  logic                   last_flit;
  logic                   has_work;
  logic                   flit_now;
  logic                   join_own;
  logic       [AddrW-1:0] join_addr;
  logic       [  SmW-1:0] join_dest;
  logic                   step;
  logic                   posted_fail;
  logic                   resources;
  logic                   start_ok;
  logic                   fire_flit;
  logic                   fire_none;
  logic                   fire_side;
  logic                   alloc_available;
  logic                   ctx_ready;
  logic                   local_err_valid;
  logic                   local_err_take;

  // Keep the tracker and context counts of the other parts in registers here, less this part's
  // own allocation and push of the last cycle. Selection then starts from registers of this part
  // alone, and no path returns into the tracker or the reassembler in one cycle.
  logic       [      1:0] alloc_ready_q;
  logic                   alloc_q;
  logic       [      1:0] ctx_room_q;
  logic                   ctx_push_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_ready_q <= '0;
      alloc_q       <= 1'b0;
      ctx_room_q    <= '0;
      ctx_push_q    <= 1'b0;
    end else begin
      alloc_ready_q <= alloc_ready_i;
      alloc_q       <= alloc_o;
      ctx_room_q    <= ctx_room_i;
      ctx_push_q    <= ctx_valid_o;
    end
  end

  assign alloc_available = (alloc_ready_q > 2'(alloc_q));
  assign ctx_ready = (ctx_room_q > 2'(ctx_push_q));

  assign work_cmd = buf_cmd[work];
  assign work_ready = buf_busy[work] && buf_full[work] && buf_setup[work] && !buf_selected[work]
      && !side_q_valid;
  assign work_memory = is_memory(work_cmd.op);
  assign work_side = is_side(work_cmd.op);
  assign work_posted = is_posted(work_cmd.op);
  assign work_atomic = (work_cmd.op == OpAtomic);
  assign work_needs_ctx = !work_posted && !work_side;

  // Group the working buffer's lanes into its next flit. An atomic group is first moved to the
  // residual register and sent from there, one round per cycle, which keeps the word compare off
  // the leader loop.
  always_comb begin
    logic [    Lanes-1:0]            rem;
    logic [    Lanes-1:0]            residual;
    logic [    Lanes-1:0][Lanes-1:0] same;
    logic [    Lanes-1:0][AddrW-1:0] addr;
    logic [    Lanes-1:0][  SmW-1:0] dest;
    logic                            wide;
    logic [    Lanes-1:0]            row;
    logic [    Lanes-1:0][      2:0] lane_word;
    logic [FlitWords-1:0][Lanes-1:0] on_word;

    // Take the working buffer's state
    rem = buf_rem[work];
    residual = buf_residual[work];
    same = buf_same[work];
    addr = buf_addr[work];
    dest = buf_dest[work];
    wide = (buf_size[work] == 3'd3);

    // Join the lowest remaining leader's lanes
    in_class = (residual != '0);
    leader = Lanes'(lowest_onehot(PickW'(rem)));
    row = '0;
    leader_addr = '0;
    leader_dest = '0;
    for (int lane = 0; lane < Lanes; lane++) begin
      row = row | ({Lanes{leader[lane]}} & same[lane]);
      leader_addr = leader_addr | ({AddrW{leader[lane]}} & addr[lane]);
      leader_dest = leader_dest | ({SmW{leader[lane]}} & dest[lane]);
    end
    class_lanes = (row | leader) & buf_send[work];

    // Send atomics on one word in lane order, one flit each
    for (int lane = 0; lane < Lanes; lane++) begin
      lane_word[lane] = wide ? {1'b0, addr[lane][4:3]} : addr[lane][4:2];
    end
    atomic_lanes = '0;
    for (int word = 0; word < FlitWords; word++) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        on_word[word][lane] = residual[lane] && (lane_word[lane] == 3'(word));
      end
      atomic_lanes = atomic_lanes | Lanes'(lowest_onehot(PickW'(on_word[word])));
    end

    // Advance the remaining and residual lanes
    join_lanes = in_class ? atomic_lanes : class_lanes;
    has_work = in_class || (rem != '0);
    flit_now = in_class || (!work_atomic && (rem != '0));
    residual_next = in_class ? (residual & ~atomic_lanes) : (work_atomic ? class_lanes : '0);
    rem_next = in_class ? rem : (rem & ~leader);
    last_flit = in_class ? ((residual_next == '0) && (rem == '0)) : (rem_next == '0);
    join_own = in_class ? ((residual & buf_lane_own[work]) != '0) :
        ((class_lanes & buf_lane_own[work]) != '0);
    join_addr = in_class ? class_addr : leader_addr;
    join_dest = in_class ? class_dest : leader_dest;

    posted_fail = buf_posted_fail[work];
  end

  assign resources = !flit_now || (alloc_available && flit_room_i);
  assign start_ok = buf_started[work] ||
      ((!work_needs_ctx || ctx_ready) && (!posted_fail || !local_err_pending_o));
  assign step = work_ready && work_memory && has_work && resources && start_ok;
  assign fire_flit = step && flit_now;
  assign fire_none = work_ready && !work_side && !has_work && start_ok;
  assign fire_side = work_ready && work_side && !gather_valid_i && drained_i;

  // Allocate a tracker per flit
  assign alloc_o = fire_flit;
  assign alloc_posted_o = work_posted;
  assign alloc_write_o = work_posted || work_atomic;

  // Describe the instruction for reassembly
  assign ctx_valid_o = work_ready && work_needs_ctx && !buf_started[work] && resources && ctx_ready;
  assign ctx_op_o = work_cmd.op;
  assign ctx_warp_o = work_cmd.warp;
  assign ctx_size_o = buf_size[work];
  assign ctx_has_flits_o = has_work;
  assign ctx_lane_status_o = buf_status[work];
  always_comb begin
    ctx_last_beat_o = 2'd0;
    if (work_cmd.op == OpLoad) begin
      ctx_last_beat_o = (buf_size[work] == 3'd4) ? 2'd3 : (buf_size[work] == 3'd3) ? 2'd1 : 2'd0;
    end else if (work_atomic && (buf_size[work] == 3'd3)) begin
      ctx_last_beat_o = 2'd1;
    end
    for (int lane = 0; lane < Lanes; lane++) begin
      ctx_lane_offset_o[lane] = buf_addr[work][lane][SubW-1:0];
    end
  end

  // Record the lanes of each flit
  assign walk_valid_o = fire_flit && work_needs_ctx;
  assign walk_lanes_o = join_lanes;
  assign walk_last_o = last_flit;

  // Report that lane once, at the first flit. The error report takes failed acknowledgments
  // first, so the lane failure is held until none is reported.
  assign local_err_valid = work_ready && posted_fail && !buf_started[work] && resources;
  assign local_err_take = local_err_valid && !local_err_pending_o;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      local_err_pending_o <= 1'b0;
      local_err_offset_o  <= '0;
      local_fail_o        <= 1'b0;
      local_fail_status_o <= StOk;
    end else begin
      local_fail_o <= local_err_take;
      if (local_err_take) begin
        local_err_pending_o <= 1'b1;
        local_err_offset_o  <= buf_fail_offset[work];
        local_fail_status_o <= buf_fail_status[work];
      end else if (!posted_err_i) begin
        local_err_pending_o <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Flit gather
  // ---------------------------------------------------------------------------

  // Hand the selected lanes to the gather stage
  assign select_o = fire_flit;
  assign select_buf_o = work;
  assign select_lanes_o = join_lanes;
  assign select_last_o = last_flit;
  assign select_own_o = join_own;
  assign select_addr_o = join_addr;
  assign select_dest_o = join_dest;
  assign select_cmd_o = work_cmd;
  assign select_size_o = buf_size[work];

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      select_offset_o[lane] = buf_addr[work][lane][SubW-1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Side port
  // ---------------------------------------------------------------------------

  // Keep one valid per unit, so the unit's valid comes straight from a register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      side_q_valid <= 1'b0;
      side_valid_o <= '0;
      side_cmd_o   <= '0;
    end else if (fire_side) begin
      side_q_valid <= 1'b1;
      side_valid_o <= side_unit(work_cmd.op);
      side_cmd_o   <= work_cmd;
    end else if (side_ready_i) begin
      side_q_valid <= 1'b0;
      side_valid_o <= '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Lane images
  // ---------------------------------------------------------------------------

  logic [LaneBytes-1:0]      beat_positions;
  logic [LaneBytes-1:0][1:0] image_source;

  // Find the positions a data beat fills, and the register byte each takes
  always_comb begin
    for (int position = 0; position < LaneBytes; position++) begin
      unique case (buf_layout[fill])
        LayoutDouble: beat_positions[position] = (data_index == {1'b0, position[2]});
        LayoutQuad: beat_positions[position] = (data_index == position[3:2]);
        LayoutPair: beat_positions[position] = (data_index == {1'b0, position[3]});
        default: beat_positions[position] = (data_index == 2'd0);
      endcase
      image_source[position] =
          ((buf_layout[fill] == LayoutWord) && (buf_size[fill] == 3'd0)) ? 2'd0 :
          ((buf_layout[fill] == LayoutWord) && (buf_size[fill] == 3'd1)) ? {1'b0, position[0]} :
          position[1:0];
    end
  end

  // Carry the expected byte count of a barrier in lane 0 as a 64-bit operand
  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      in_addr[lane] = is_txbar(in_cmd.op) ? in_cmd.addr : issue_beat_i.data[32*lane+:AddrW];
      for (int position = 0; position < LaneBytes; position++) begin
        image_data_o[lane][position] = command_beat ?
            ((in_cmd.op == OpTxbarExpect) && !position[2] ? in_cmd.bytes[8*position[1:0]+:8] : 8'h00) :
            issue_beat_i.data[32*lane+8*image_source[position]+:8];
      end
    end
  end

  // Load a barrier command whole and a data beat at the positions it fills
  assign image_write_o = (command_beat && is_txbar(
      in_cmd.op
  )) || (data_beat && (buf_beats[fill] != 3'd4));
  assign image_positions_o = command_beat ? '1 : beat_positions;

  assign image_write_buf_o = fill;

  // ---------------------------------------------------------------------------
  // Buffer state
  // ---------------------------------------------------------------------------

  logic [Buffers-1:0] release_buf;

  always_comb begin
    release_buf = '0;
    if (gather_valid_i && gather_last_i) begin
      release_buf[gather_buf_i] = 1'b1;
    end
    if (fire_none || fire_side) begin
      release_buf[work] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_busy     <= '0;
      buf_full     <= '0;
      buf_setup    <= '0;
      buf_selected <= '0;
      buf_started  <= '0;
      buf_own      <= '0;
      buf_beats    <= '0;
      buf_rem      <= '0;
      buf_residual <= '0;
      fill         <= 1'b0;
      filling      <= 1'b0;
      work         <= 1'b0;
      setup_go     <= 1'b0;
      setup_buf    <= 1'b0;
    end else begin
      // Accept beats
      setup_go <= command_beat;
      if (command_beat) begin
        setup_buf       <= fill;
        buf_busy[fill]  <= 1'b1;
        buf_own[fill]   <= in_own;
        buf_beats[fill] <= '0;
      end
      if (data_beat && (buf_beats[fill] != 3'd4)) begin
        buf_beats[fill] <= buf_beats[fill] + 3'd1;
      end
      if (accept && issue_beat_i.last) begin
        buf_full[fill] <= 1'b1;
        fill           <= !fill;
        filling        <= 1'b0;
      end else if (command_beat) begin
        filling <= 1'b1;
      end

      // Load the setup results
      if (setup_go) begin
        buf_setup[setup_buf]    <= 1'b1;
        buf_rem[setup_buf]      <= setup_leaders;
        buf_residual[setup_buf] <= '0;
      end

      // Advance the selection
      if (step) begin
        buf_rem[work]      <= rem_next;
        buf_residual[work] <= residual_next;
        buf_started[work]  <= 1'b1;
      end
      if ((fire_flit && last_flit) || fire_none || fire_side) begin
        buf_selected[work] <= 1'b1;
        buf_own[work]      <= 1'b0;
        work               <= !work;
      end

      // Release buffers
      for (int index = 0; index < Buffers; index++) begin
        if (release_buf[index]) begin
          buf_busy[index]     <= 1'b0;
          buf_full[index]     <= 1'b0;
          buf_setup[index]    <= 1'b0;
          buf_selected[index] <= 1'b0;
          buf_started[index]  <= 1'b0;
        end
      end
    end
  end

  // Store the command, lane addresses and setup results
  always_ff @(posedge clk) begin
    for (int index = 0; index < Buffers; index++) begin
      if (command_beat && (fill == 1'(index))) begin
        buf_cmd[index]    <= in_cmd;
        buf_size[index]   <= in_size;
        buf_layout[index] <= in_layout;
        buf_addr[index]   <= in_addr;
      end
      if (setup_go && (setup_buf == 1'(index))) begin
        buf_send[index]        <= setup_send;
        buf_status[index]      <= setup_status;
        buf_dest[index]        <= setup_dest;
        buf_lane_own[index]    <= setup_lane_own;
        buf_same[index]        <= setup_same;
        buf_posted_fail[index] <= setup_posted_fail;
        buf_fail_status[index] <= setup_fail_status;
        buf_fail_offset[index] <= setup_fail_offset;
      end
    end

    // Keep the leader's sector and rank for the atomic rounds that follow
    if (step && !in_class) begin
      class_addr <= leader_addr;
      class_dest <= leader_dest;
    end
  end

  // Leave the launch fields to the target
  logic unused_launch;
  assign unused_launch = ^{node_cfg_i.live, node_cfg_i.rank, node_cfg_i.warps, node_cfg_i.cluster};

  // Register the local port hold. It rises in the cycle after a command beat with own-rank lanes
  // is accepted, and the send stage adds the flits it still holds.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own_hold_o <= 1'b0;
    end else begin
      own_hold_o <= (buf_own != '0) || (gather_valid_i && gather_own_i) || (command_beat && in_own);
    end
  end

  // Load the issue port's ready from the next state of the buffers, so that the agent's skid
  // register sees it straight from a flop of its own
  logic               filling_next;
  logic               fill_next;
  logic [Buffers-1:0] busy_next;

  always_comb begin
    filling_next = filling;
    fill_next = fill;
    if (accept && issue_beat_i.last) begin
      filling_next = 1'b0;
      fill_next = !fill;
    end else if (command_beat) begin
      filling_next = 1'b1;
    end
    busy_next = buf_busy;
    if (command_beat) begin
      busy_next[fill] = 1'b1;
    end
    busy_next = busy_next & ~release_buf;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_ready_o <= 1'b0;
    end else begin
      issue_ready_o <= enable_i && (filling_next || !busy_next[fill_next]);
    end
  end

  // Register idle for the agent's idle flag
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_o <= 1'b0;
    end else begin
      idle_o <= (buf_busy == '0) && !side_q_valid;
    end
  end

`ifndef SYNTHESIS
  issue_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   issue_valid_i && !issue_ready |=> issue_valid_i && $stable(
      issue_beat_i
  ));
  side_one_unit_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   side_q_valid == (side_valid_o != '0) && $onehot0(
      side_valid_o
  ));
  side_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   side_q_valid && !side_ready_i |=> side_q_valid && $stable(
      side_cmd_o
  ));
  data_beats_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n) data_beat |-> buf_beats[fill] != 3'd4);
  select_has_lanes_a :
  assert property (@(posedge clk) disable iff (!rst_n) fire_flit |-> join_lanes != '0);
  select_sending_lanes_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   fire_flit |-> (join_lanes & ~buf_send[work]) == '0);
  atomic_rounds_only_a :
  assert property (@(posedge clk) disable iff (!rst_n) in_class |-> work_atomic);

  logic [Lanes-1:0] off_sector;
  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      off_sector[lane] = gather_lanes_i[lane] &&
          (buf_addr[gather_buf_i][lane][AddrW-1:SubW] != gather_sector_i);
    end
  end
  flit_one_sector_a :
  assert property (@(posedge clk) disable iff (!rst_n) gather_valid_i |-> off_sector == '0);
  single_fire_a :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({step, fire_none, fire_side}));
  issue_ready_next_a :
  assert property (@(posedge clk) disable iff (!rst_n) issue_ready_o == issue_ready);
  alloc_needs_tracker_a :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_o |-> alloc_available);
`endif

endmodule
