// Response reassembly

(* keep_hierarchy *)
module imd_req_reassemble
  import imd_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault,
    parameter type wrsp_t = imd_pkg::wrsp_t,
    parameter type rsp_flit_t = imd_pkg::rsp_flit_t,
    localparam int unsigned Trackers = Cfg.trackers
) (
    input  logic                             clk,
    input  logic                             rst_n,
    // Completion contexts in program order
    input  logic                             ctx_valid_i,
    output logic      [            1:0]      ctx_room_o,
    input  op_e                              ctx_op_i,
    input  logic      [      WarpW-1:0]      ctx_warp_i,
    input  logic      [            2:0]      ctx_size_i,
    input  logic      [            1:0]      ctx_last_beat_i,
    input  logic                             ctx_has_flits_i,
    input  status_e   [      Lanes-1:0]      ctx_lane_status_i,
    input  logic      [      Lanes-1:0][4:0] ctx_lane_offset_i,
    // Flits of those instructions in allocation order
    input  logic                             walk_valid_i,
    input  logic      [       TagW-1:0]      walk_tag_i,
    input  logic      [      Lanes-1:0]      walk_lanes_i,
    input  logic                             walk_last_i,
    // Responses and tracker state
    input  logic                             rsp_valid_i,
    input  rsp_flit_t                        rsp_flit_i,
    input  logic      [MaxTrackers-1:0]      responded_i,
    output logic                             free_o,
    output logic      [       TagW-1:0]      free_tag_o,
    // Completions from other units
    input  logic                             side_done_valid_i,
    output logic                             side_done_ready_o,
    input  wrsp_t                            side_done_i,
    // Warp response
    output logic                             wrsp_valid_o,
    input  logic                             wrsp_ready_i,
    output wrsp_t                            wrsp_o,
    output logic                             read_done_o,
    output logic                             idle_o
);

  localparam int unsigned SlotAddrW = (Trackers > 1) ? $clog2(Trackers) : 1;
  localparam int unsigned RegisterBeats = 4;

  typedef struct packed {
    op_e                   op;
    logic [WarpW-1:0]      warp;
    logic [2:0]            size;
    logic [1:0]            last_beat;
    logic                  has_flits;
    status_e [Lanes-1:0]   lane_status;
    logic [Lanes-1:0][4:0] lane_offset;
  } ctx_t;

  typedef struct packed {
    logic [TagW-1:0]  tag;
    logic [Lanes-1:0] lanes;
    logic             last;
  } walk_t;

  typedef struct packed {
    status_e              status;
    logic [FlitWords-1:0] poison;
    logic [FlitBits-1:0]  data;
  } slot_t;

  ctx_t ctx_in;
  ctx_t ctx;
  logic ctx_valid;
  logic ctx_pop;
  logic ctx_empty;
  logic ctx_push_ready;
  walk_t walk_in;
  walk_t walk_head;
  logic walk_head_valid;
  logic walk_push_ready;
  logic walk_empty;
  logic [1:0] walk_room;

  // Queue contexts and walk entries
  assign ctx_in = '{
          op: ctx_op_i,
          warp: ctx_warp_i,
          size: ctx_size_i,
          last_beat: ctx_last_beat_i,
          has_flits: ctx_has_flits_i,
          lane_status: ctx_lane_status_i,
          lane_offset: ctx_lane_offset_i
      };

  imd_req_ram_fifo #(
      .entry_t(ctx_t),
      .Depth  (Trackers)
  ) u_ctx_fifo (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_valid_i(ctx_valid_i),
      .push_ready_o(ctx_push_ready),
      .push_data_i (ctx_in),
      .pop_valid_o (ctx_valid),
      .pop_ready_i (ctx_pop),
      .pop_data_o  (ctx),
      .room_o      (ctx_room_o),
      .empty_o     (ctx_empty)
  );

  assign walk_in = '{tag: walk_tag_i, lanes: walk_lanes_i, last: walk_last_i};

  logic walk_pop;

  imd_req_ram_fifo #(
      .entry_t(walk_t),
      .Depth  (Trackers)
  ) u_walk_fifo (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_valid_i(walk_valid_i),
      .push_ready_o(walk_push_ready),
      .push_data_i (walk_in),
      .pop_valid_o (walk_head_valid),
      .pop_ready_i (walk_pop),
      .pop_data_o  (walk_head),
      .room_o      (walk_room),
      .empty_o     (walk_empty)
  );

  // The walk queue holds one entry per busy tracker, so it never fills
  logic unused_walk_room;
  assign unused_walk_room = ^walk_room;

  // Keep one response slot per tracker
  logic slot_write;
  slot_t slot_in;
  logic [$bits(slot_t)-1:0] slot_read_data;
  slot_t slot;

  assign slot_write = rsp_valid_i && (rsp_flit_i.kind != RspBulkAck);
  assign slot_in = '{
          status: rsp_flit_i.status,
          poison: rsp_flit_i.poison,
          data: rsp_flit_i.data
      };

  imd_sram_1r1w #(
      .Depth(Trackers),
      .Width($bits(slot_t))
  ) u_slots (
      .clk         (clk),
      .read_i      (walk_pop),
      .read_addr_i (walk_head.tag[SlotAddrW-1:0]),
      .rdata_o     (slot_read_data),
      .write_i     (slot_write),
      .write_addr_i(rsp_flit_i.tag[SlotAddrW-1:0]),
      .wdata_i     (slot_in)
  );

  assign slot = slot_t'(slot_read_data);

  // ---------------------------------------------------------------------------
  // Walk the flits of the oldest context
  // ---------------------------------------------------------------------------

  logic                                         walk_done;
  logic                                         read_valid;
  logic    [         TagW-1:0]                  read_tag;
  logic    [        Lanes-1:0]                  read_lanes;
  logic                                         read_last;
  logic    [        Lanes-1:0][     31:0]       assembly_beat;
  status_e [        Lanes-1:0]                  rsp_status;
  logic    [        Lanes-1:0]                  written;
  logic    [RegisterBeats-1:0][Lanes-1:0][31:0] lane_value;
  status_e [        Lanes-1:0]                  lane_result;

  logic                                         scatter;

  // Read a slot once its response is in. An entry of a later context waits in the read stage,
  // where the RAM holds its output until the next read. The tracker's responded flags are read
  // here by the walk head's tag, so the check does not leave this part and return in one cycle.
  logic                                         head_responded;

  assign head_responded = responded_i[walk_head.tag];
  assign scatter = read_valid && ctx_valid && ctx.has_flits && !walk_done;
  assign walk_pop = walk_head_valid && head_responded && (!read_valid || scatter);

  // Extract each lane's registers and status from its slot
  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      logic [ 4:0] offset;
      logic [ 2:0] word0;
      logic [ 2:0] word1;
      logic [ 2:0] word2;
      logic [ 2:0] word3;
      logic [31:0] first;
      logic        poisoned;
      offset = ctx.lane_offset[lane];
      word0 = (ctx.size == 3'd4) ? {offset[4], 2'b00} :
          (ctx.size == 3'd3) ? {offset[4:3], 1'b0} : offset[4:2];
      word1 = (ctx.size == 3'd4) ? {offset[4], 2'b01} : {offset[4:3], 1'b1};
      word2 = {offset[4], 2'b10};
      word3 = {offset[4], 2'b11};
      first = slot.data[32*word0+:32];
      lane_value[0][lane] = (ctx.size == 3'd0) ? {24'h0, first[8*offset[1:0]+:8]} :
          (ctx.size == 3'd1) ? {16'h0, first[16*offset[1]+:16]} : first;
      lane_value[1][lane] = slot.data[32*word1+:32];
      lane_value[2][lane] = slot.data[32*word2+:32];
      lane_value[3][lane] = slot.data[32*word3+:32];
      poisoned = slot.poison[word0] || ((ctx.size >= 3'd3) && slot.poison[word1]) ||
          ((ctx.size == 3'd4) && (slot.poison[word2] || slot.poison[word3]));
      lane_result[lane] = (slot.status != StOk) ? slot.status : poisoned ? StPoison : StOk;
    end
  end

  // ---------------------------------------------------------------------------
  // Warp response beats
  // ---------------------------------------------------------------------------

  logic                emit_ready;
  logic    [      1:0] emit_beat;
  logic                emit_last;
  wrsp_t               emit;
  status_e [Lanes-1:0] final_status;
  logic    [Lanes-1:0] failing;
  logic    [Lanes-1:0] failing_below;
  logic    [Lanes-1:0] failing_onehot;

  status_e [Lanes-1:0] merged_status;
  logic    [Lanes-1:0] merged_written;

  // Send the first beat in the cycle the last flit is scattered. A scattered lane bypasses the
  // assembly register with its beat 0 value only, because a beat leaves in the cycle of a scatter
  // only when it is the first.
  assign emit_ready = ctx_valid && (!ctx.has_flits || walk_done || (scatter && read_last));
  assign emit_last  = (emit_beat == ctx.last_beat);

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      merged_status[lane] = (scatter && read_lanes[lane]) ? lane_result[lane] : rsp_status[lane];
      merged_written[lane] = (scatter && read_lanes[lane]) ? (lane_result[lane] == StOk) :
          written[lane];
      final_status[lane] = status_e'(ctx.lane_status[lane] | merged_status[lane]);
      failing[lane] = (final_status[lane] != StOk);
    end
    failing_below = failing << 1;
    for (int step = 1; step < Lanes; step = step * 2) begin
      failing_below = failing_below | (failing_below << step);
    end
    failing_onehot = failing & ~failing_below;
    emit = '0;
    emit.op = ctx.op;
    emit.warp = ctx.warp;
    emit.status = StOk;
    for (int lane = 0; lane < Lanes; lane++) begin
      emit.status = status_e'(emit.status | ({3{failing_onehot[lane]}} & final_status[lane]));
      emit.data[32*lane+:32] = {32{merged_written[lane]}} &
          ((scatter && read_lanes[lane]) ? lane_value[0][lane] : assembly_beat[lane]);
    end
    emit.lane_status = final_status;
    emit.beat = emit_beat;
    emit.last = emit_last;
  end

  // Merge with completions from other units, keeping a response's beats together
  logic out_valid;
  logic can_load;
  logic take_walker;
  logic take_side;
  logic lock_walker;
  logic lock_side;
  logic prefer_side;

  // Offer the side completions a ready that does not wait on their valid, so the merge in the
  // completion part never sees its own valid return as a ready in the same cycle. The walker
  // yields to a completion that has waited since the last cycle, which keeps the late valid off
  // the context queue's pop.
  logic side_waiting;
  logic side_first;

  assign can_load = !out_valid || wrsp_ready_i;
  assign side_first = !lock_walker && (lock_side || (prefer_side && side_waiting) || !emit_ready);
  assign side_done_ready_o = can_load && side_first;
  assign take_side = side_done_ready_o && side_done_valid_i;
  assign take_walker = can_load && emit_ready && !lock_side &&
      !(prefer_side && side_waiting && !lock_walker);
  assign ctx_pop = take_walker && emit_last;

  // Register the return of a load or atomic for the scope unit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_done_o <= 1'b0;
    end else begin
      read_done_o <= ctx_pop;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid    <= 1'b0;
      wrsp_o       <= '0;
      lock_walker  <= 1'b0;
      lock_side    <= 1'b0;
      prefer_side  <= 1'b0;
      side_waiting <= 1'b0;
    end else begin
      side_waiting <= side_done_valid_i && !take_side;
      if (take_walker) begin
        out_valid   <= 1'b1;
        wrsp_o      <= emit;
        lock_walker <= !emit_last;
        if (emit_last) begin
          prefer_side <= 1'b1;
        end
      end else if (take_side) begin
        out_valid <= 1'b1;
        wrsp_o    <= side_done_i;
        lock_side <= !side_done_i.last;
        if (side_done_i.last) begin
          prefer_side <= 1'b0;
        end
      end else if (wrsp_ready_i) begin
        out_valid <= 1'b0;
      end
    end
  end

  assign wrsp_valid_o = out_valid;

  // Advance the walk and the beat count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_done  <= 1'b0;
      read_valid <= 1'b0;
      read_tag   <= '0;
      read_lanes <= '0;
      read_last  <= 1'b0;
      rsp_status <= '0;
      written    <= '0;
      emit_beat  <= '0;
    end else begin
      read_valid <= walk_pop || (read_valid && !scatter);
      if (walk_pop) begin
        read_tag   <= walk_head.tag;
        read_lanes <= walk_head.lanes;
        read_last  <= walk_head.last;
      end
      for (int lane = 0; lane < Lanes; lane++) begin
        rsp_status[lane] <= (take_walker && emit_last) ? StOk : merged_status[lane];
        written[lane] <= !(take_walker && emit_last) && merged_written[lane];
      end
      if (take_walker && emit_last) begin
        walk_done <= 1'b0;
      end else if (scatter && read_last) begin
        walk_done <= 1'b1;
      end
      if (take_walker) begin
        emit_beat <= emit_last ? 2'd0 : emit_beat + 2'd1;
      end
    end
  end

  // Collect the lane registers of the instruction being reassembled
  imd_req_assembly #(
      .Beats(RegisterBeats)
  ) u_assembly (
      .clk          (clk),
      .rst_n        (rst_n),
      .write_i      (scatter),
      .write_lanes_i(read_lanes),
      .write_value_i(lane_value),
      .read_beat_i  (emit_beat),
      .read_value_o (assembly_beat)
  );

  // Release the tracker once its slot has been read
  assign free_o = scatter;
  assign free_tag_o = read_tag;

  // Leave the header fields to the tracker
  logic unused_fields;
  assign unused_fields = ^{rsp_flit_i.dest, rsp_flit_i.source, rsp_flit_i.epoch, rsp_flit_i.copy};

  // Register idle for the agent's idle flag
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_o <= 1'b0;
    end else begin
      idle_o <= ctx_empty && walk_empty && !read_valid && !walk_done && !out_valid;
    end
  end

`ifndef SYNTHESIS
  walk_never_full_a :
  assert property (@(posedge clk) disable iff (!rst_n) walk_valid_i |-> walk_push_ready);
  read_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   read_valid && !scatter |=> read_valid && $stable(
      read_tag
  ) && $stable(
      slot_read_data
  ));
  first_beat_on_scatter_a :
  assert property (@(posedge clk) disable iff (!rst_n) scatter && read_last |-> emit_beat == '0);
  slot_tag_in_range_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   slot_write |-> int'(rsp_flit_i.tag) < Trackers);
  wrsp_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   wrsp_valid_o && !wrsp_ready_i |=> wrsp_valid_o && $stable(
      wrsp_o
  ));
  side_done_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   side_done_valid_i && !side_done_ready_o |=> side_done_valid_i);
  exclusive_lock_a :
  assert property (@(posedge clk) disable iff (!rst_n) !(lock_walker && lock_side));
  side_still_waiting_a :
  assert property (@(posedge clk) disable iff (!rst_n) side_waiting |-> side_done_valid_i);
  one_taker_a :
  assert property (@(posedge clk) disable iff (!rst_n) !(take_walker && take_side));
  ctx_push_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) ctx_valid_i |-> ctx_push_ready);
`endif

endmodule
