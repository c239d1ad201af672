// Request trackers

module imd_req_tracker
  import imd_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault,
    parameter type rsp_flit_t = imd_pkg::rsp_flit_t,
    localparam int unsigned Trackers = Cfg.trackers,
    localparam int unsigned IdxW = $clog2(Trackers)
) (
    input  logic                    clk,
    input  logic                    rst_n,
    // Allocation, one tracker per flit
    output logic                    alloc_valid_o,
    output logic      [   TagW-1:0] alloc_tag_o,
    input  logic                    alloc_i,
    input  logic                    alloc_posted_i,
    input  logic                    alloc_write_i,
    // Offset of a posted flit, kept for its error report
    input  logic                    note_i,
    input  logic      [   TagW-1:0] note_tag_i,
    input  logic      [OffsetW-1:0] note_offset_i,
    // Responses
    input  logic                    rsp_valid_i,
    input  rsp_flit_t               rsp_flit_i,
    input  logic      [   TagW-1:0] query_tag_i,
    output logic                    query_responded_o,
    input  logic                    free_i,
    input  logic      [   TagW-1:0] free_tag_i,
    // Scope accounting and posted errors
    output logic                    write_acked_o,
    output logic      [    SmW-1:0] write_acked_source_o,
    output logic                    write_acked_epoch_o,
    output logic                    posted_err_o,
    output logic      [    SmW-1:0] posted_err_source_o,
    output status_e                 posted_err_status_o,
    output logic      [OffsetW-1:0] posted_err_offset_o,
    output logic                    idle_o
);

  logic    [   Trackers-1:0] busy;
  logic    [   Trackers-1:0] responded;
  logic    [   Trackers-1:0] posted;
  logic    [   Trackers-1:0] writes;
  logic    [    OffsetW-1:0] offsets         [Trackers];

  logic                      rsp_take;
  logic                      rsp_q_valid;
  logic    [       TagW-1:0] rsp_q_tag;
  logic    [        SmW-1:0] rsp_q_source;
  status_e                   rsp_q_status;
  logic                      rsp_q_epoch;
  logic                      rsp_q_posted;

  logic    [   Trackers-1:0] alloc_mask;
  logic    [   Trackers-1:0] free_mask;
  logic    [   Trackers-1:0] busy_next;
  logic    [MaxTrackers-1:0] free_candidates;
  logic    [         TagW:0] lowest;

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

  // Take every response except bulk acknowledgments, which name no tracker
  assign rsp_take = rsp_valid_i && (rsp_flit_i.kind != RspBulkAck);

  // Register the response for the posted and write bookkeeping
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_q_valid <= 1'b0;
    end else begin
      rsp_q_valid <= rsp_take;
    end
  end

  always_ff @(posedge clk) begin
    if (rsp_take) begin
      rsp_q_tag    <= rsp_flit_i.tag;
      rsp_q_source <= rsp_flit_i.source;
      rsp_q_status <= rsp_flit_i.status;
      rsp_q_epoch  <= rsp_flit_i.epoch;
    end
  end

  assign rsp_q_posted = posted[rsp_q_tag[IdxW-1:0]];

  // Free posted trackers on their acknowledgment, the rest after reassembly
  always_comb begin
    alloc_mask = '0;
    free_mask  = '0;
    if (alloc_i) begin
      alloc_mask[alloc_tag_o[IdxW-1:0]] = 1'b1;
    end
    if (free_i) begin
      free_mask[free_tag_i[IdxW-1:0]] = 1'b1;
    end
    if (rsp_q_valid && rsp_q_posted) begin
      free_mask[rsp_q_tag[IdxW-1:0]] = 1'b1;
    end
  end

  assign busy_next = (busy & ~free_mask) | alloc_mask;

  // Pick the next free tracker a cycle ahead
  always_comb begin
    free_candidates = '0;
    free_candidates[Trackers-1:0] = ~busy_next;
  end

  assign lowest = lowest_set(free_candidates);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy          <= '0;
      responded     <= '0;
      posted        <= '0;
      writes        <= '0;
      alloc_valid_o <= 1'b0;
      alloc_tag_o   <= '0;
    end else begin
      busy          <= busy_next;
      alloc_valid_o <= lowest[TagW];
      alloc_tag_o   <= lowest[TagW-1:0];
      if (alloc_i) begin
        responded[alloc_tag_o[IdxW-1:0]] <= 1'b0;
        posted[alloc_tag_o[IdxW-1:0]]    <= alloc_posted_i;
        writes[alloc_tag_o[IdxW-1:0]]    <= alloc_write_i;
      end
      if (rsp_take) begin
        responded[rsp_flit_i.tag[IdxW-1:0]] <= 1'b1;
      end
    end
  end

  // Keep posted offsets
  always_ff @(posedge clk) begin
    if (note_i) begin
      offsets[note_tag_i[IdxW-1:0]] <= note_offset_i;
    end
  end

  assign query_responded_o = responded[query_tag_i[IdxW-1:0]];

  // Report acknowledged writes and failed posted writes
  assign write_acked_o = rsp_q_valid && writes[rsp_q_tag[IdxW-1:0]];
  assign write_acked_source_o = rsp_q_source;
  assign write_acked_epoch_o = rsp_q_epoch;
  assign posted_err_o = rsp_q_valid && rsp_q_posted && (rsp_q_status != StOk);
  assign posted_err_source_o = rsp_q_source;
  assign posted_err_status_o = rsp_q_status;
  assign posted_err_offset_o = offsets[rsp_q_tag[IdxW-1:0]];

  assign idle_o = (busy == '0);

  // Ignore tag bits above the tracker count and payload fields read elsewhere
  logic unused_fields;
  assign unused_fields = ^{note_tag_i, query_tag_i, rsp_flit_i.dest, rsp_flit_i.poison,
                           rsp_flit_i.copy, rsp_flit_i.data};

`ifndef SYNTHESIS
  tag_in_range_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rsp_take |-> int'(rsp_flit_i.tag) < Trackers);
  alloc_free_tracker_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   alloc_i |-> alloc_valid_o && !busy[alloc_tag_o[$clog2(
      Trackers
  )-1:0]]);
  response_names_busy_a :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_take |-> busy[rsp_flit_i.tag[$clog2(
      Trackers
  )-1:0]]);
  single_response_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rsp_take |-> !responded[rsp_flit_i.tag[$clog2(
      Trackers
  )-1:0]]);
  free_busy_a :
  assert property (@(posedge clk) disable iff (!rst_n) free_i |-> busy[free_tag_i[$clog2(
      Trackers
  )-1:0]] && responded[free_tag_i[$clog2(
      Trackers
  )-1:0]] && !posted[free_tag_i[$clog2(
      Trackers
  )-1:0]]);
  single_free_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   free_i && rsp_q_valid && rsp_q_posted |-> free_tag_i != rsp_q_tag);
  no_alloc_of_freed_a :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_i |-> !free_mask[alloc_tag_o[$clog2(
      Trackers
  )-1:0]]);
`endif

endmodule
