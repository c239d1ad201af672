// Request trackers

(* keep_hierarchy *)
module imd_req_tracker
  import imd_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault,
    parameter type rsp_flit_t = imd_pkg::rsp_flit_t,
    localparam int unsigned Trackers = Cfg.trackers,
    localparam int unsigned IdxW = $clog2(Trackers)
) (
    input  logic                        clk,
    input  logic                        rst_n,
    // Allocation, one tracker per flit
    output logic      [            1:0] alloc_ready_o,
    output logic      [       TagW-1:0] alloc_tag_o,
    input  logic                        alloc_i,
    input  logic                        alloc_posted_i,
    input  logic                        alloc_write_i,
    // Offset of a posted flit, kept for its error report
    input  logic                        note_i,
    input  logic      [       TagW-1:0] note_tag_i,
    input  logic      [    OffsetW-1:0] note_offset_i,
    // Responses
    input  logic                        rsp_valid_i,
    input  rsp_flit_t                   rsp_flit_i,
    output logic      [MaxTrackers-1:0] responded_o,
    input  logic                        free_i,
    input  logic      [       TagW-1:0] free_tag_i,
    // Scope accounting and posted errors
    output logic                        write_acked_o,
    output logic      [        SmW-1:0] write_acked_source_o,
    output logic                        write_acked_epoch_o,
    output logic                        posted_err_o,
    output status_e                     posted_err_status_o,
    output logic      [        SmW-1:0] posted_err_source_o,
    output logic      [    OffsetW-1:0] posted_err_offset_o,
    // Watchdog view
    output logic      [MaxTrackers-1:0] busy_o,
    output logic      [MaxTrackers-1:0] start_o,
    output logic                        idle_o
);

  logic    [   Trackers-1:0]           busy;
  logic    [   Trackers-1:0]           taken;
  logic    [   Trackers-1:0]           responded;
  logic    [   Trackers-1:0]           posted;
  logic    [   Trackers-1:0]           writes;
  logic    [    OffsetW-1:0]           offsets         [Trackers];

  logic                                rsp_take;
  logic                                rsp_q_valid;
  logic    [       TagW-1:0]           rsp_q_tag;
  logic    [        SmW-1:0]           rsp_q_source;
  status_e                             rsp_q_status;
  logic                                rsp_q_epoch;
  logic                                rsp_q_posted;
  logic                                rsp_q_write;
  logic    [    OffsetW-1:0]           rsp_q_offset;

  logic    [       IdxW-1:0]           alloc_index;
  logic    [       IdxW-1:0]           free_index;
  logic    [       IdxW-1:0]           rsp_index;
  logic    [       IdxW-1:0]           rsp_q_index;
  logic    [   Trackers-1:0]           alloc_mask;
  logic    [   Trackers-1:0]           free_mask;
  logic    [MaxTrackers-1:0]           free_candidates;
  logic    [         TagW:0]           lowest;
  logic                                refill;
  logic    [            1:0]           ready_count;
  logic    [            1:0]           kept;
  logic    [            1:0][TagW-1:0] ready_tag;

  // Lowest set bit of a vector as a balanced tree
  function automatic logic [TagW:0] lowest_set(logic [MaxTrackers-1:0] vector);
    logic [MaxTrackers-1:0]           found;
    logic [MaxTrackers-1:0][TagW-1:0] index;
    for (int i = 0; i < MaxTrackers; i++) begin
      found[i] = vector[i];
      index[i] = TagW'(i);
    end
    for (int step = 1; step < MaxTrackers; step = step * 2) begin
      for (int i = 0; i < MaxTrackers; i = i + 2 * step) begin
        if (!found[i]) begin
          found[i] = found[i+step];
          index[i] = index[i+step];
        end
      end
    end
    return {found[0], index[0]};
  endfunction

  assign alloc_index = alloc_tag_o[IdxW-1:0];
  assign free_index = free_tag_i[IdxW-1:0];
  assign rsp_index = rsp_flit_i.tag[IdxW-1:0];
  assign rsp_q_index = rsp_q_tag[IdxW-1:0];

  // Take every response except bulk acknowledgments, which name no tracker
  assign rsp_take = rsp_valid_i && (rsp_flit_i.kind != RspBulkAck);

  // Register the response with its tracker's kind and offset for the posted and write bookkeeping
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_q_valid  <= 1'b0;
      rsp_q_posted <= 1'b0;
      rsp_q_write  <= 1'b0;
    end else begin
      rsp_q_valid  <= rsp_take;
      rsp_q_posted <= rsp_take && posted[rsp_index];
      rsp_q_write  <= rsp_take && writes[rsp_index];
    end
  end

  always_ff @(posedge clk) begin
    if (rsp_take) begin
      rsp_q_tag    <= rsp_flit_i.tag;
      rsp_q_source <= rsp_flit_i.source;
      rsp_q_status <= rsp_flit_i.status;
      rsp_q_epoch  <= rsp_flit_i.epoch;
      rsp_q_offset <= offsets[rsp_index];
    end
  end

  // Free posted trackers on their acknowledgment, the rest after reassembly
  always_comb begin
    alloc_mask = '0;
    free_mask = '0;
    alloc_mask[alloc_index] = alloc_i;
    free_mask[free_index] = free_i;
    if (rsp_q_valid && rsp_q_posted) begin
      free_mask[rsp_q_index] = 1'b1;
    end
  end

  // Keep up to two free trackers ready. The search sees only registered state, so an allocation
  // never waits on it.
  always_comb begin
    free_candidates = '0;
    free_candidates[Trackers-1:0] = ~taken;
  end

  assign lowest = lowest_set(free_candidates);
  assign refill = lowest[TagW] && (ready_count != 2'd2);
  assign kept = ready_count - 2'(alloc_i);
  assign alloc_tag_o = ready_tag[0];

  // Count the trackers ready in the next cycle, before this cycle's allocation. The coalescer
  // registers the count and subtracts its own allocation, so no allocation path leaves this part
  // and returns into it in one cycle.
  assign alloc_ready_o = ready_count + 2'(refill);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy        <= '0;
      taken       <= '0;
      responded   <= '0;
      posted      <= '0;
      writes      <= '0;
      ready_count <= '0;
      ready_tag   <= '0;
    end else begin
      busy <= (busy & ~free_mask) | alloc_mask;
      taken <= (taken & ~free_mask) | (refill ? Trackers'(1) << lowest[IdxW-1:0] : '0);
      ready_count <= kept + 2'(refill);
      if (alloc_i) begin
        ready_tag[0] <= ready_tag[1];
      end
      if (refill) begin
        ready_tag[kept[0]] <= lowest[TagW-1:0];
      end
      if (alloc_i) begin
        responded[alloc_index] <= 1'b0;
        posted[alloc_index]    <= alloc_posted_i;
        writes[alloc_index]    <= alloc_write_i;
      end
      if (rsp_take) begin
        responded[rsp_index] <= 1'b1;
      end
    end
  end

  // Keep posted offsets
  always_ff @(posedge clk) begin
    if (note_i) begin
      offsets[note_tag_i[IdxW-1:0]] <= note_offset_i;
    end
  end

  assign responded_o = MaxTrackers'(responded);

  // Report acknowledged writes and failed posted writes
  assign write_acked_o = rsp_q_write;
  assign write_acked_source_o = rsp_q_source;
  assign write_acked_epoch_o = rsp_q_epoch;
  assign posted_err_o = rsp_q_valid && rsp_q_posted && (rsp_q_status != StOk);
  assign posted_err_status_o = rsp_q_status;
  assign posted_err_source_o = rsp_q_source;
  assign posted_err_offset_o = rsp_q_offset;

  assign busy_o = MaxTrackers'(busy);

  // Register idle for the agent's idle flag
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_o <= 1'b0;
    end else begin
      idle_o <= (busy == '0);
    end
  end

  // Register the watchdog's start, in the cycle the tracker shows busy
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_o <= '0;
    end else begin
      start_o <= MaxTrackers'(alloc_mask);
    end
  end

  // Ignore tag bits above the tracker count and payload fields read elsewhere
  logic unused_fields;
  assign unused_fields = ^{note_tag_i, free_tag_i, rsp_flit_i.dest,
                           rsp_flit_i.poison, rsp_flit_i.copy, rsp_flit_i.data, rsp_flit_i.tag};

`ifndef SYNTHESIS
  tag_in_range_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rsp_take |-> int'(rsp_flit_i.tag) < Trackers);
  alloc_free_tracker_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   alloc_i |-> (ready_count != '0) && !busy[alloc_index] && taken[alloc_index]);
  busy_is_taken_a :
  assert property (@(posedge clk) disable iff (!rst_n) (busy & ~taken) == '0);
  ready_distinct_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ready_count == 2'd2 |-> ready_tag[0] != ready_tag[1]);
  response_names_busy_a :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_take |-> busy[rsp_index]);
  single_response_a :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_take |-> !responded[rsp_index]);
  free_busy_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   free_i |-> busy[free_index] && responded[free_index] && !posted[free_index]);
  single_free_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   free_i && rsp_q_valid && rsp_q_posted |-> free_tag_i != rsp_q_tag);
  no_alloc_of_freed_a :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_i |-> !free_mask[alloc_index]);
`endif

endmodule
