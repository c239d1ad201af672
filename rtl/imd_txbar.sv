// Transaction-barrier waits

module imd_txbar
  import imd_pkg::*;
  import imd_target_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault,
    parameter type issue_cmd_t = imd_pkg::issue_cmd_t,
    parameter type wrsp_t = imd_pkg::wrsp_t,
    parameter type aop_t = imd_target_pkg::aop_t,
    parameter type adone_t = imd_target_pkg::adone_t
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic       [  SmW-1:0] node_id_i,
    // Wait at the head of the local queue
    input  logic                   load_i,
    input  issue_cmd_t             cmd_i,
    output logic                   busy_o,
    output logic                   retire_o,
    // Barrier read in the atomic pipeline
    output logic                   op_valid_o,
    output aop_t                   op_o,
    input  logic                   op_grant_i,
    // Write-back
    input  logic                   done_valid_i,
    input  adone_t                 done_i,
    // Completions
    output logic                   done_valid_o,
    input  logic                   done_ready_i,
    output wrsp_t                  done_o,
    output logic       [Warps-1:0] wait_busy_o,
    output logic       [Warps-1:0] wait_start_o,
    output logic                   idle_o
);

  localparam int unsigned Barriers = Cfg.smem_kib * 1024 / 8;

  // Wait head
  logic                           head_valid;
  logic    [WarpW-1:0]            head_warp;
  logic                           head_phase;
  logic    [PairW-1:0]            head_pair;
  logic    [  SmW-1:0]            head_sm;
  status_e                        head_status;
  logic                           head_granted;
  logic                           head_valid_next;
  logic                           head_granted_next;
  status_e                        head_status_next;
  logic                           op_valid;
  logic                           retire;
  status_e                        load_status;

  // Waiter table, one entry per warp
  logic    [Warps-1:0]            parked;
  logic    [Warps-1:0][PairW-1:0] parked_pair;
  logic    [Warps-1:0]            ready;
  status_e [Warps-1:0]            ready_status;
  logic    [Warps-1:0]            park;
  logic    [Warps-1:0]            wake;
  logic    [Warps-1:0]            finish;
  status_e [Warps-1:0]            finish_status;
  logic    [Warps-1:0]            started;
  logic    [Warps-1:0]            ready_next;

  // Flip or poison seen at write-back, matched against the table one cycle later
  logic                           event_valid;
  logic    [PairW-1:0]            event_pair;
  logic                           event_poison;
  logic                           barrier_done;
  logic                           event_valid_next;

  // Completion beat
  logic                           beat_valid;
  logic    [Warps-1:0]            beat_mask;
  logic    [WarpW-1:0]            beat_warp;
  status_e                        beat_status;
  logic                           beat_load;
  logic    [WarpW-1:0]            first_ready;
  logic    [Warps-1:0]            beat_pick;
  logic                           beat_valid_next;
  logic                           idle;

  // Check the offset like an 8-byte lane
  always_comb begin
    load_status = StOk;
    if (int'(cmd_i.addr[OffsetW-1:3]) >= Barriers) begin
      load_status = StRange;
    end else if (cmd_i.addr[2:0] != '0) begin
      load_status = StAlign;
    end
  end

  assign head_valid_next   = load_i || (head_valid && !retire_o);

  assign head_granted_next = !load_i && head_valid && !retire_o && (head_granted || op_grant_i);
  assign head_status_next  = load_i ? load_status : head_status;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid   <= 1'b0;
      head_granted <= 1'b0;
      op_valid     <= 1'b0;
      retire       <= 1'b0;
    end else begin
      head_valid   <= head_valid_next;
      head_granted <= head_granted_next;
      op_valid     <= head_valid_next && head_status_next == StOk && !head_granted_next;
      retire       <= head_valid_next && (head_status_next != StOk || head_granted_next);
    end
  end

  always_ff @(posedge clk) begin
    if (load_i) begin
      head_warp   <= cmd_i.warp;
      head_phase  <= cmd_i.phase;
      head_pair   <= PairW'(cmd_i.addr[OffsetW-1:3]);
      head_sm     <= node_id_i;
      head_status <= load_status;
    end
  end

  // Read the barrier, or finish a refused wait at once. The wait retires in the cycle after its
  // grant, so that no input reaches retire_o in the same cycle.
  assign op_valid_o = op_valid;
  assign retire_o = retire;
  assign busy_o = head_valid;

  always_comb begin
    op_o            = '0;
    op_o.kind       = AopWait;
    op_o.amo        = AmoAdd;
    op_o.wide       = 1'b1;
    op_o.pair       = head_pair;
    op_o.words      = 2'b11;
    op_o.operand[0] = head_phase;
    op_o.source     = SrcLocal;
    op_o.sm         = head_sm;
    op_o.warp       = head_warp;
  end

  // Park, finish and wake in write-back order
  assign barrier_done = done_valid_i && done_i.kind inside {AopTxbar, AopWait};

  always_comb begin
    park          = '0;
    finish        = '0;
    finish_status = '{default: StOk};
    for (int warp = 0; warp < Warps; warp++) begin
      wake[warp] = event_valid && parked[warp] && parked_pair[warp] == event_pair;
      if (wake[warp]) begin
        finish[warp]        = 1'b1;
        finish_status[warp] = event_poison ? StPoison : StOk;
      end
    end
    if (head_valid && head_status != StOk) begin
      finish[head_warp]        = 1'b1;
      finish_status[head_warp] = head_status;
    end
    if (done_valid_i && done_i.kind == AopWait) begin
      if (done_i.poison) begin
        finish[done_i.warp]        = 1'b1;
        finish_status[done_i.warp] = StPoison;
      end else if (done_i.flip) begin
        finish[done_i.warp]        = 1'b1;
        finish_status[done_i.warp] = StOk;
      end else begin
        park[done_i.warp] = 1'b1;
      end
    end
  end

  assign event_valid_next = barrier_done && (done_i.flip && done_i.kind == AopTxbar || done_i.poison);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_valid  <= 1'b0;
      event_pair   <= '0;
      event_poison <= 1'b0;
    end else begin
      event_valid  <= event_valid_next;
      event_pair   <= done_i.pair;
      event_poison <= done_i.poison;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parked <= '0;
      ready  <= '0;
    end else begin
      parked <= (parked & ~wake) | park;
      ready  <= ready_next;
    end
  end

  // Register the park pulse, so that no write-back reaches wait_start_o in its own cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started <= '0;
    end else begin
      started <= park;
    end
  end

  always_ff @(posedge clk) begin
    for (int warp = 0; warp < Warps; warp++) begin
      if (park[warp]) begin
        parked_pair[warp] <= done_i.pair;
      end
      if (finish[warp]) begin
        ready_status[warp] <= finish_status[warp];
      end
    end
  end

  // Gather every ready warp that shares the lowest ready warp's status into one beat
  always_comb begin
    first_ready = '0;
    for (int warp = Warps - 1; warp >= 0; warp--) begin
      if (ready[warp]) begin
        first_ready = WarpW'(warp);
      end
    end
    for (int warp = 0; warp < Warps; warp++) begin
      beat_pick[warp] = ready[warp] && ready_status[warp] == ready_status[first_ready];
    end
  end

  assign beat_load = (ready != '0) && (!beat_valid || done_ready_i);
  assign beat_valid_next = beat_load || (beat_valid && !done_ready_i);
  assign ready_next = (ready & ~(beat_load ? beat_pick : '0)) | finish;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid <= 1'b0;
    end else begin
      beat_valid <= beat_valid_next;
    end
  end

  // Register idle from the next state, because the OR of the 64 ready flags alone used up the
  // output budget
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle <= 1'b1;
    end else begin
      idle <= !head_valid_next && !event_valid_next && ready_next == '0 && !beat_valid_next;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_load) begin
      beat_mask   <= beat_pick;
      beat_warp   <= first_ready;
      beat_status <= ready_status[first_ready];
    end
  end

  always_comb begin
    done_o             = '0;
    done_o.op          = OpTxbarWait;
    done_o.warp        = beat_warp;
    done_o.warp_mask   = beat_mask;
    done_o.status      = beat_status;
    done_o.lane_status = {Lanes{beat_status}};
    done_o.last        = 1'b1;
  end

  assign done_valid_o = beat_valid;
  assign wait_busy_o = parked;
  assign wait_start_o = started;
  assign idle_o = idle;

  // The wait reads only the phase of the old value
  logic unused_done_fields;
  assign unused_done_fields = ^{done_i.wide, done_i.words, done_i.source, done_i.slot, done_i.lane,
                                done_i.old, cmd_i.op, cmd_i.amo, cmd_i.size, cmd_i.active,
                                cmd_i.scope, cmd_i.txbar_en, cmd_i.txbar, cmd_i.rank_mask,
                                cmd_i.source_offset, cmd_i.bytes, cmd_i.addr[AddrW-1:OffsetW]};

`ifndef SYNTHESIS
  offer_until_grant_a :
  assert property (@(posedge clk) disable iff (!rst_n) op_grant_i |-> op_valid_o);
  load_when_free_a :
  assert property (@(posedge clk) disable iff (!rst_n) load_i |-> !head_valid || retire_o);
  one_wait_per_warp_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ((park | (finish & ~wake)) & (parked | ready)) == '0 && (park & finish) == '0);
  wake_only_parked_a :
  assert property (@(posedge clk) disable iff (!rst_n) (wake & ~parked) == '0);
  beat_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   done_valid_o && !done_ready_i |=> done_valid_o && $stable(
      done_o
  ));
  retire_matches_state_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   retire_o == (head_valid && (head_status != StOk || head_granted)));
  offer_matches_state_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   op_valid_o == (head_valid && head_status == StOk && !head_granted));
  idle_matches_state_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   idle_o == (!head_valid && !event_valid && ready == '0 && !beat_valid));
  beat_not_empty_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   done_valid_o |-> done_o.warp_mask[done_o.warp]);
`endif

endmodule
