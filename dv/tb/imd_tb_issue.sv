// Warp issue and response bus-functional model

module imd_tb_issue
  import imd_pkg::*;
  import imd_ref_pkg::*;
  import imd_tb_pkg::*;
#(
    parameter int unsigned Sm = 0
) (
    input  logic        clk,
    input  logic        rst_n,
    output logic        issue_valid_o,
    input  logic        issue_ready_i,
    output issue_beat_t issue_beat_o,
    input  logic        wrsp_valid_i,
    output logic        wrsp_ready_o,
    input  wrsp_t       wrsp_i
);

  instr_t          current;
  int unsigned     beat;
  int unsigned     beats;
  int unsigned     gap;
  int unsigned     bubble;
  longint unsigned command_cycle;

  // Build one beat; fields the fabric must ignore carry junk
  function automatic issue_beat_t make_beat(instr_t in, int unsigned index, int unsigned count);
    issue_beat_t result;
    result.last              = (index == count - 1);
    result.cmd.op            = in.op;
    result.cmd.amo           = in.amo;
    result.cmd.size          = in.size;
    result.cmd.warp          = in.warp;
    result.cmd.active        = in.active;
    result.cmd.scope         = in.scope;
    result.cmd.phase         = in.phase;
    result.cmd.txbar_en      = in.txbar_en;
    result.cmd.txbar         = in.txbar;
    result.cmd.addr          = in.addr;
    result.cmd.rank_mask     = in.rank_mask;
    result.cmd.source_offset = in.source_offset;
    result.cmd.bytes         = in.bytes;
    if (index == 0) begin
      for (int l = 0; l < Lanes; l++) begin
        result.data[32*l+:32] = {10'($urandom), in.lane_addr[l]};
      end
    end else begin
      result.cmd  = ~result.cmd;
      result.data = in.data[index-1];
    end
    return result;
  endfunction

  // Drive beats; an instruction waits while its warp has a response outstanding
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_valid_o <= 1'b0;
      issue_beat_o  <= '0;
      driver_busy[Sm] = 1'b0;
      command_taken[Sm] = 1'b0;
      gap    = 0;
      bubble = 0;
    end else begin
      automatic bit load_beat = 1'b0;

      // Hand the instruction to the model with its command beat, which is when the port has
      // accepted it; its data beats only complete the transfer
      if (issue_valid_o && issue_ready_i && beat == 0) begin
        issue_event_t event_entry;
        command_cycle             = cycle;
        event_entry.sm            = SmW'(Sm);
        event_entry.in            = current;
        event_entry.command_cycle = command_cycle;
        issue_events.push_back(event_entry);
        command_taken[Sm] = 1'b1;
        if (response_beats(current.op, current.size) != 0) wpending[Sm][current.warp] = 1'b1;
      end

      // Retire an accepted beat
      if (issue_valid_o && issue_ready_i) begin
        if (beat == beats - 1) begin
          driver_busy[Sm] = 1'b0;
          command_taken[Sm] = 1'b0;
          gap = (issue_gap_max[Sm] == 0) ? 0 : $urandom_range(issue_gap_max[Sm]);
        end else begin
          beat++;
          load_beat = 1'b1;
          bubble = ($urandom_range(99) < beat_bubble_pct[Sm]) ? $urandom_range(2, 1) : 0;
        end
      end else if (driver_busy[Sm] && bubble > 0) begin
        bubble--;
      end

      // Start the next instruction
      if (!driver_busy[Sm]) begin
        if (gap > 0) begin
          gap--;
        end else if (issue_q[Sm].size() != 0 && !wpending[Sm][issue_q[Sm][0].warp]) begin
          current         = issue_q[Sm].pop_front();
          driver_busy[Sm] = 1'b1;
          beat            = 0;
          beats           = 1 + data_beats(current.op, current.amo, current.size);
          bubble          = 0;
          load_beat       = 1'b1;
        end
      end

      issue_valid_o <= driver_busy[Sm] && bubble == 0;
      if (load_beat) issue_beat_o <= make_beat(current, beat, beats);
    end
  end

  // Check a barrier wake, which completes every warp in its mask at once
  function automatic void check_wake(wrsp_t rsp);
    int lowest = -1;
    wake_t entry;
    for (int w = Warps - 1; w >= 0; w--) if (rsp.warp_mask[w]) lowest = w;
    if (lowest < 0) begin
      tb_error($sformatf("SM %0d: txbar.wait completion for warp %0d with an empty warp_mask", Sm,
                         rsp.warp));
      return;
    end
    if (rsp.warp != WarpW'(lowest)) begin
      tb_error($sformatf("SM %0d: wake names warp %0d, lowest warp of mask %h is %0d", Sm,
                         rsp.warp, rsp.warp_mask, lowest));
    end
    if (rsp.beat != 0 || !rsp.last || rsp.data != '0) begin
      tb_error($sformatf("SM %0d: wake beat %0d last %0d with data, expected one empty beat", Sm,
                         rsp.beat, rsp.last));
    end
    for (int l = 0; l < Lanes; l++) begin
      if (rsp.lane_status[l] != rsp.status) begin
        tb_error($sformatf("SM %0d: wake lane %0d status %s, beat status %s", Sm, l,
                           rsp.lane_status[l].name(), rsp.status.name()));
        break;
      end
    end

    // Retire each warp of the mask against the model's waiter table
    for (int w = 0; w < Warps; w++) begin
      if (!rsp.warp_mask[w]) continue;
      if (!wpending[Sm][w] || wexp[Sm][w].op != OpTxbarWait) begin
        tb_error($sformatf("SM %0d: wake for warp %0d, which has no wait outstanding", Sm, w));
        continue;
      end
      if (!waiter[Sm][w].released) begin
        tb_error($sformatf(
                 "SM %0d warp %0d: woken while the barrier at %h has not left phase %0d", Sm, w,
                 waiter[Sm][w].offset, waiter[Sm][w].phase));
      end else if (waiter[Sm][w].status != rsp.status) begin
        tb_error($sformatf("SM %0d warp %0d: wait completed with %s, expected %s", Sm, w,
                           rsp.status.name(), waiter[Sm][w].status.name()));
      end
      waiter[Sm][w]              = '0;
      wpending[Sm][w]            = 1'b0;
      wseen[Sm][w].status        = rsp.status;
      wseen[Sm][w].lane_status   = rsp.lane_status;
      completions[Sm]++;
    end
    entry.sm     = SmW'(Sm);
    entry.mask   = rsp.warp_mask;
    entry.status = rsp.status;
    entry.cycle  = cycle;
    wake_log.push_back(entry);
  endfunction

  // Take responses with random backpressure
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wrsp_ready_o <= 1'b0;
    end else begin
      if (wrsp_valid_i && wrsp_ready_o && txbar_built && wrsp_i.op == OpTxbarWait) begin
        check_wake(wrsp_i);
      end else if (wrsp_valid_i && wrsp_ready_o) begin
        wrsp_event_t event_entry;
        event_entry.sm  = SmW'(Sm);
        event_entry.rsp = wrsp_i;
        wrsp_events.push_back(event_entry);
      end
      wrsp_ready_o <= ($urandom_range(99) < wrsp_ready_pct[Sm]);
    end
  end

`ifndef SYNTHESIS
  wrsp_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   wrsp_valid_i && !wrsp_ready_o |=> wrsp_valid_i && $stable(
      wrsp_i
  ))
  else tb_error($sformatf("SM %0d: response beat changed before it was taken", Sm));
  reset_quiet_a :
  assert property (@(posedge clk) !rst_n |-> !issue_ready_i && !wrsp_valid_i)
  else tb_error($sformatf("SM %0d: issue port active during reset", Sm));
`endif

endmodule
