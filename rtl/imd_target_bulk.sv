// Target bulk copy acknowledgments

module imd_target_bulk
  import imd_pkg::*;
  import imd_target_pkg::*;
#(
    parameter type rsp_flit_t = imd_pkg::rsp_flit_t
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic         [        SmW-1:0] node_id_i,
    // Space for the acknowledgment of a copy's last flit, reserved one cycle after it is loaded,
    // and a pulse for every acknowledgment that leaves
    output logic                           ready_o,
    output logic                           free_o,
    input  logic                           reserve_i,
    // Bulk flits leaving the bulk head, in arrival order
    input  logic                           retire_i,
    input  bulk_retire_t                   retire_info_i,
    // Bulk-head operations not yet written back when the flit retired, the write-back of this
    // cycle among them, and their write-backs
    input  logic         [PendingOpsW-1:0] retire_ops_i,
    input  logic                           op_done_i,
    // Acknowledgments out
    output logic                           rsp_valid_o,
    input  logic                           rsp_ready_i,
    output rsp_flit_t                      rsp_flit_o,
    output logic                           empty_o
);

  localparam int unsigned CountW = $clog2(AckDepth + 1);
  localparam int unsigned IndexW = (AckDepth > 1) ? $clog2(AckDepth) : 1;

  typedef struct packed {
    logic [SmW-1:0]   dest;
    logic [CopyW-1:0] copy;
    logic             epoch;
    status_e          status;
  } ack_t;

  // First failure of every copy in progress, per source and copy id
  status_e [  MaxSms-1:0][     Copies-1:0] copy_status;
  status_e                                 held_status;
  status_e                                 ack_status;
  logic    [  CountW-1:0]                  used;
  logic    [  CountW-1:0]                  used_next;
  logic                                    room;
  logic                                    push;
  ack_t                                    push_entry;
  logic                                    pop;

  // Acknowledgments held for their write-backs
  ack_t    [AckDepth-1:0]                  ack_entry;
  logic    [AckDepth-1:0]                  ack_held;
  logic    [AckDepth-1:0][PendingOpsW-1:0] ack_wait;
  logic    [  IndexW-1:0]                  push_index;
  logic    [  IndexW-1:0]                  pop_index;
  ack_t    [AckDepth-1:0]                  entry_next;
  logic    [AckDepth-1:0]                  held_next;
  logic    [AckDepth-1:0][PendingOpsW-1:0] wait_next;
  logic    [  IndexW-1:0]                  push_next;
  logic    [  IndexW-1:0]                  pop_next;
  ack_t                                    ack;
  logic                                    ack_valid;

  assign held_status = copy_status[retire_info_i.source][retire_info_i.copy];
  assign ack_status = (held_status != StOk) ? held_status : retire_info_i.status;
  assign used_next = used + CountW'(reserve_i) - CountW'(pop);
  assign ready_o = room;

  // Keep the first error and clear it with the acknowledgment
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_status <= '0;
      used        <= '0;
      room        <= 1'b1;
    end else begin
      if (retire_i) begin
        if (retire_info_i.last) begin
          copy_status[retire_info_i.source][retire_info_i.copy] <= StOk;
        end else if (held_status == StOk) begin
          copy_status[retire_info_i.source][retire_info_i.copy] <= retire_info_i.status;
        end
      end
      used <= used_next;
      room <= (used_next != CountW'(AckDepth));
    end
  end

  assign push = retire_i && retire_info_i.last;

  always_comb begin
    push_entry        = '0;
    push_entry.dest   = retire_info_i.source;
    push_entry.copy   = retire_info_i.copy;
    push_entry.epoch  = retire_info_i.epoch;
    push_entry.status = ack_status;
  end

  function automatic logic [IndexW-1:0] next_index(logic [IndexW-1:0] index);
    return (int'(index) == AckDepth - 1) ? '0 : index + 1'b1;
  endfunction

  assign pop = rsp_valid_o && rsp_ready_i;

  // Return the entry to the bulk head's count one cycle after it leaves
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_o <= 1'b0;
    end else begin
      free_o <= pop;
    end
  end

  // Count down the write-backs each acknowledgment still waits for
  always_comb begin
    held_next  = ack_held;
    entry_next = ack_entry;
    wait_next  = ack_wait;
    push_next  = push_index;
    pop_next   = pop_index;
    for (int entry = 0; entry < AckDepth; entry++) begin
      if (op_done_i && ack_wait[entry] != '0) begin
        wait_next[entry] = ack_wait[entry] - 1'b1;
      end
    end
    if (push) begin
      held_next[push_index]  = 1'b1;
      entry_next[push_index] = push_entry;
      wait_next[push_index]  = retire_ops_i - PendingOpsW'(op_done_i);
      push_next              = next_index(push_index);
    end
    if (pop) begin
      held_next[pop_index] = 1'b0;
      pop_next             = next_index(pop_index);
    end
  end

  // Register the next acknowledgment to leave, so the response comes from flops
  assign ack = entry_next[pop_next];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_held   <= '0;
      push_index <= '0;
      pop_index  <= '0;
      ack_valid  <= 1'b0;
    end else begin
      ack_held   <= held_next;
      push_index <= push_next;
      pop_index  <= pop_next;
      ack_valid  <= held_next[pop_next] && wait_next[pop_next] == '0;
    end
  end

  // Entries need no reset; a push sets them
  always_ff @(posedge clk) begin
    ack_entry         <= entry_next;
    ack_wait          <= wait_next;
    rsp_flit_o        <= '0;
    rsp_flit_o.dest   <= ack.dest;
    rsp_flit_o.source <= node_id_i;
    rsp_flit_o.kind   <= RspBulkAck;
    rsp_flit_o.status <= ack.status;
    rsp_flit_o.copy   <= ack.copy;
    rsp_flit_o.epoch  <= ack.epoch;
  end

  assign rsp_valid_o = ack_valid;
  assign empty_o = (used == '0);

`ifndef SYNTHESIS
  reserve_with_space_a :
  assert property (@(posedge clk) disable iff (!rst_n) reserve_i |-> ready_o);
  retire_ops_cover_write_back_a :
  assert property (@(posedge clk) disable iff (!rst_n) push && op_done_i |-> retire_ops_i != '0);
  push_reserved_a :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !ack_held[push_index]);
  valid_matches_state_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ack_valid == (ack_held[pop_index] && ack_wait[pop_index] == '0));
  room_matches_count_a :
  assert property (@(posedge clk) disable iff (!rst_n) room == (used != CountW'(AckDepth)));
  response_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rsp_valid_o && !rsp_ready_i |=> rsp_valid_o && $stable(
      rsp_flit_o
  ));
  acks_within_reservations_a :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(ack_held) <= int'(used));
`endif

endmodule
