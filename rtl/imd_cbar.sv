// Cluster barrier

module imd_cbar
  import imd_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault,
    localparam int unsigned Sms = Cfg.cluster_sms
) (
    input  logic                clk,
    input  logic                rst_n,
    input  node_cfg_t [Sms-1:0] node_cfg_i,
    input  logic      [Sms-1:0] arrive_i,
    output logic      [Sms-1:0] release_o,
    output logic      [Sms-1:0] phase_o,
    output logic      [Sms-1:0] arrived_o
);

  localparam int unsigned FanIn = 4;
  localparam int unsigned Groups = (Sms + FanIn - 1) / FanIn;

  // member[s][t] is set when SM t belongs to the cluster of SM s
  logic [Sms-1:0][   Sms-1:0] member;
  logic [Sms-1:0]             live;
  logic [Sms-1:0]             arrived_q;
  logic [Sms-1:0]             arrived_d;
  logic [Sms-1:0][Groups-1:0] group_d;
  logic [Sms-1:0][Groups-1:0] group_q;
  logic [Sms-1:0]             complete;
  logic [Sms-1:0]             release_q;
  logic [Sms-1:0]             phase_q;

  // Match live SMs by cluster id
  for (genvar sm = 0; sm < Sms; sm++) begin : g_live
    assign live[sm] = node_cfg_i[sm].live;
  end

  for (genvar row = 0; row < Sms; row++) begin : g_row
    for (genvar column = 0; column < Sms; column++) begin : g_column
      if (column < row) begin : g_mirror
        assign member[row][column] = member[column][row];
      end else begin : g_compare
        assign member[row][column] = live[row] && live[column] &&
            (node_cfg_i[row].cluster == node_cfg_i[column].cluster);
      end
    end
  end

  // Hold each arrival until its cluster completes or the block leaves
  assign arrived_d = live & ((arrived_q & ~complete) | arrive_i);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arrived_q <= '0;
    end else begin
      arrived_q <= arrived_d;
    end
  end

  // Combine four SMs per group in the first level. A row of an SM that is not live stays
  // empty, so the cycle in which a block is launched cannot complete on stale groups.
  always_comb begin
    group_d = '1;
    for (int sm = 0; sm < Sms; sm++) begin
      if (!live[sm]) begin
        group_d[sm] = '0;
      end
      for (int other = 0; other < Sms; other++) begin
        if (member[sm][other] && !arrived_d[other]) begin
          group_d[sm][other/FanIn] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_q <= '0;
    end else begin
      group_q <= group_d;
    end
  end

  // Combine the groups in the second level and release every member
  for (genvar sm = 0; sm < Sms; sm++) begin : g_complete
    assign complete[sm] = live[sm] && (&group_q[sm]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_q <= '0;
      phase_q   <= '0;
    end else begin
      release_q <= complete;
      phase_q   <= live & (phase_q ^ complete);
    end
  end

  assign release_o = release_q;
  assign phase_o   = phase_q;
  assign arrived_o = arrived_q;

  // Only the launch fields take part in the barrier
  logic unused_cfg;
  always_comb begin
    unused_cfg = 1'b0;
    for (int sm = 0; sm < Sms; sm++) begin
      unused_cfg ^= ^{node_cfg_i[sm].warps, node_cfg_i[sm].rank_map};
    end
  end

`ifndef SYNTHESIS
  // verilog_format: off
  for (genvar sm = 0; sm < Sms; sm++) begin : g_sm_a
    arrive_when_live_a :
    assert property (@(posedge clk) disable iff (!rst_n) arrive_i[sm] |-> live[sm]);
    one_arrival_per_phase_a :
    assert property (@(posedge clk) disable iff (!rst_n)
                     arrive_i[sm] |-> !arrived_q[sm] || complete[sm]);
    release_after_arrival_a :
    assert property (@(posedge clk) disable iff (!rst_n) complete[sm] |-> arrived_q[sm]);
    members_within_size_a :
    assert property (@(posedge clk) disable iff (!rst_n)
                     live[sm] |-> $countones(member[sm]) <= int'(node_cfg_i[sm].size));
    for (genvar other = 0; other < Sms; other++) begin : g_pair_a
      if (other != sm) begin : g_other_a
        members_share_phase_a :
        assert property (@(posedge clk) disable iff (!rst_n)
                         member[sm][other] && $past(member[sm][other])
                         |-> phase_q[sm] == phase_q[other]);
        members_released_together_a :
        assert property (@(posedge clk) disable iff (!rst_n)
                         member[sm][other] |-> complete[sm] == complete[other]);
        ranks_differ_a :
        assert property (@(posedge clk) disable iff (!rst_n)
                         member[sm][other] |-> node_cfg_i[sm].rank != node_cfg_i[other].rank);
      end
    end
  end
  // verilog_format: on
`endif

endmodule
