// Lane check and grouping

module imd_req_check
  import imd_pkg::*;
  import imd_req_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic    [    SmW-1:0]            node_id_i,
    input  logic    [    RankW:0]            cluster_size_i,
    input  logic    [ MaxSms-1:0][  SmW-1:0] rank_map_i,
    // Command beat
    input  logic                             load_i,
    input  op_e                              op_i,
    input  amo_e                             amo_i,
    input  logic    [        2:0]            size_i,
    input  logic    [  Lanes-1:0]            active_i,
    input  logic    [  Lanes-1:0][AddrW-1:0] addr_i,
    input  logic                             txbar_i,
    input  logic    [OffsetW-1:0]            barrier_i,
    // Results in the cycle after the command beat
    output logic    [  Lanes-1:0]            send_o,
    output status_e [  Lanes-1:0]            status_o,
    output logic    [  Lanes-1:0][  SmW-1:0] dest_o,
    output logic    [  Lanes-1:0]            lane_own_o,
    output logic    [  Lanes-1:0][Lanes-1:0] same_o,
    output logic    [  Lanes-1:0]            leaders_o,
    output logic                             posted_fail_o,
    output status_e                          fail_status_o,
    output logic    [OffsetW-1:0]            fail_offset_o
);

  localparam int unsigned SmemBytes = smem_bytes(Cfg);

  op_e                                 setup_op;
  amo_e                                setup_amo;
  logic [        2:0]                  setup_size;
  logic                                setup_unsupported;
  logic                                setup_cas;
  logic [  Lanes-1:0][RankW+SectorW:0] setup_key;
  logic [  Lanes-1:0]                  setup_failed;
  logic [  Lanes-1:0]                  setup_failed_onehot;

  // Keep a copy of the last command for the checks, so they need no buffer select
  op_e                                 setup_op_q;
  amo_e                                setup_amo_q;
  logic [        2:0]                  setup_size_q;
  logic [  Lanes-1:0]                  setup_active_q;
  logic [  Lanes-1:0][      AddrW-1:0] setup_addr_q;
  logic                                setup_txbar_q;
  logic [OffsetW-1:0]                  setup_barrier_q;
  logic                                barrier_range;
  logic                                barrier_align;

  always_ff @(posedge clk) begin
    if (load_i) begin
      setup_op_q      <= op_i;
      setup_amo_q     <= amo_i;
      setup_size_q    <= size_i;
      setup_active_q  <= active_i;
      setup_addr_q    <= addr_i;
      setup_txbar_q   <= txbar_i;
      setup_barrier_q <= barrier_i;
    end
  end

  always_comb begin
    setup_op = setup_op_q;
    setup_amo = setup_amo_q;
    setup_size = setup_size_q;
    setup_cas = (setup_op == OpAtomic) && (setup_amo == AmoCas);

    // Reject unsupported instructions as a whole
    setup_unsupported = (setup_size > 3'd4) || !(is_memory(setup_op) || is_side(setup_op));
    if (setup_op == OpAtomic) begin
      if (!(setup_size inside {3'd2, 3'd3}) || (4'(setup_amo) == 4'hf)) begin
        setup_unsupported = 1'b1;
      end
      if (amo_is_fp(setup_amo) && ((setup_size == 3'd3) || !Cfg.fpamo)) begin
        setup_unsupported = 1'b1;
      end
    end

    // A store counted into a barrier also needs the barrier in range and 8-byte aligned
    barrier_range = setup_txbar_q && ({1'b0, setup_barrier_q} > (OffsetW + 1)'(SmemBytes - 8));
    barrier_align = setup_txbar_q && (setup_barrier_q[2:0] != '0);

    // Check each lane for rank, range and alignment, in that order
    for (int lane = 0; lane < Lanes; lane++) begin
      logic [  RankW-1:0] rank;
      logic [OffsetW-1:0] offset;
      logic [        4:0] past_end;
      rank   = addr_rank(setup_addr_q[lane]);
      offset = addr_offset(setup_addr_q[lane]);
      // Compare against one constant per size rather than adding the size to the offset
      for (int size = 0; size <= 4; size++) begin
        past_end[size] = ({1'b0, offset} > (OffsetW + 1)'(SmemBytes - (1 << size)));
      end
      dest_o[lane] = rank_map_i[rank];
      lane_own_o[lane] = (rank_map_i[rank] == node_id_i);
      setup_key[lane] = {rank, offset[OffsetW-1:SubW], setup_cas && offset[4]};
      status_o[lane] =
          !setup_active_q[lane] ? StOk :
          setup_unsupported ? StUnsupported :
          ({1'b0, rank} >= cluster_size_i) ? StRank :
          (((setup_size <= 3'd4) && past_end[setup_size]) || barrier_range) ? StRange :
          (((offset[SubW-1:0] & ~block_mask(setup_size)) != '0) || barrier_align) ? StAlign : StOk;
      send_o[lane] = setup_active_q[lane] && (status_o[lane] == StOk) && is_memory(setup_op);
    end

    // Find the lowest failing lane, reported for posted instructions
    for (int lane = 0; lane < Lanes; lane++) begin
      setup_failed[lane] = setup_active_q[lane] && (status_o[lane] != StOk);
    end
    setup_failed_onehot = Lanes'(lowest_onehot(PickW'(setup_failed)));
    fail_status_o = StOk;
    fail_offset_o = '0;
    for (int lane = 0; lane < Lanes; lane++) begin
      fail_status_o = status_e'(fail_status_o | ({3{setup_failed_onehot[lane]}} & status_o[lane]));
      fail_offset_o = fail_offset_o |
          ({OffsetW{setup_failed_onehot[lane]}} & addr_offset(setup_addr_q[lane]));
    end
    posted_fail_o = is_posted(setup_op) && (setup_failed != '0);

    // Compare lanes by rank and sector, and by half-sector for CAS
    same_o = '0;
    for (int lane = 0; lane < Lanes; lane++) begin
      for (int other = lane + 1; other < Lanes; other++) begin
        same_o[lane][other] = (setup_key[lane] == setup_key[other]);
        same_o[other][lane] = same_o[lane][other];
      end
    end

    // Pick the lowest sending lane of each group as its leader
    for (int lane = 0; lane < Lanes; lane++) begin
      leaders_o[lane] = send_o[lane] &&
          ((send_o & same_o[lane] & ((Lanes'(1) << lane) - Lanes'(1))) == '0);
    end
  end

`ifndef SYNTHESIS
  sending_lanes_active_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (send_o & ~setup_active_q) == '0 && (leaders_o & ~send_o) == '0);
  leader_per_group_a :
  assert property (@(posedge clk) disable iff (!rst_n) (send_o != '0) |-> (leaders_o != '0));
  fail_lane_reported_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (setup_failed != '0) |-> (fail_status_o != StOk));
`endif

endmodule
