// Cluster barrier properties

module imd_cbar_check
  import imd_pkg::*;
#(
    parameter  cfg_t        Cfg = CfgDefault,
    localparam int unsigned Sms = Cfg.cluster_sms
) (
    input logic                clk,
    input logic                rst_n,
    input node_cfg_t [Sms-1:0] node_cfg_i,
    input logic      [Sms-1:0] arrive_i,
    input logic      [Sms-1:0] release_o,
    input logic      [Sms-1:0] phase_o
);

  logic [Sms-1:0]          live;
  logic [Sms-1:0]          live_q;
  logic [Sms-1:0]          launched;
  logic [Sms-1:0][Sms-1:0] member;
  logic [Sms-1:0]          arrived_q;
  logic [Sms-1:0]          counted_q;
  logic [Sms-1:0]          last_arrival;
  logic [Sms-1:0]          last_arrival_q;
  logic [Sms-1:0]          release_due_q;
  logic [Sms-1:0]          phase_q;
  logic [Sms-1:0]          members_arrived;
  logic [Sms-1:0]          members_released;
  logic [Sms-1:0]          launch_together;
  logic [Sms-1:0]          cluster_held;
  logic [Sms-1:0][ClusterIdW-1:0] cluster_q;

  // Find the members of each cluster
  always_comb begin
    for (int sm = 0; sm < Sms; sm++) begin
      live[sm] = node_cfg_i[sm].live;
      for (int other = 0; other < Sms; other++) begin
        member[sm][other] = node_cfg_i[sm].live && node_cfg_i[other].live &&
            (node_cfg_i[sm].cluster == node_cfg_i[other].cluster);
      end
    end
  end

  assign launched = live & ~live_q;

  // Detect the last arrival of each phase. An arrival stays set until its release, and counted_q
  // keeps a completed phase from counting again while its release is on its way. A node may
  // arrive for the next phase in the cycle of its release.
  always_comb begin
    for (int sm = 0; sm < Sms; sm++) begin
      last_arrival[sm] = live[sm];
      members_arrived[sm] = 1'b1;
      members_released[sm] = 1'b1;
      launch_together[sm] = 1'b1;
      for (int other = 0; other < Sms; other++) begin
        if (member[sm][other] && !((arrived_q[other] && !counted_q[other]) || arrive_i[other])) begin
          last_arrival[sm] = 1'b0;
        end
        if (member[sm][other] && !arrived_q[other]) begin
          members_arrived[sm] = 1'b0;
        end
        if (member[sm][other] && !release_o[other]) begin
          members_released[sm] = 1'b0;
        end
        if (member[sm][other] && launched[sm] && !launched[other]) begin
          launch_together[sm] = 1'b0;
        end
      end
      cluster_held[sm] = !(live[sm] && live_q[sm]) || (node_cfg_i[sm].cluster == cluster_q[sm]);
    end
  end

  // Follow arrivals, releases and phases
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q         <= '0;
      cluster_q      <= '0;
      arrived_q      <= '0;
      counted_q      <= '0;
      last_arrival_q <= '0;
      release_due_q  <= '0;
      phase_q        <= '0;
    end else begin
      live_q <= live;
      for (int sm = 0; sm < Sms; sm++) begin
        cluster_q[sm] <= node_cfg_i[sm].cluster;
      end
      arrived_q      <= live & ((arrived_q & ~release_o) | arrive_i);
      counted_q      <= live & ((counted_q & ~release_o) | last_arrival);
      last_arrival_q <= last_arrival;
      release_due_q  <= last_arrival_q & live;
      phase_q        <= phase_o;
    end
  end

`ifdef FORMAL
  for (genvar sm = 0; sm < Sms; sm++) begin : g_formal
    // Assume the nodes and the control unit follow the specification
    always_comb begin
      if (rst_n) begin
        assume (!arrive_i[sm] || live[sm]);
        assume (!arrive_i[sm] || !arrived_q[sm] || release_o[sm]);
        assume (cluster_held[sm]);
        assume (launch_together[sm]);
      end
    end

    release_after_all_arrived_f :
    assert property (@(posedge clk) !rst_n || !release_o[sm] ||
                     (arrived_q[sm] && members_arrived[sm]));
    one_release_per_phase_f :
    assert property (@(posedge clk) !rst_n || !release_o[sm] || counted_q[sm]);
    release_bound_f :
    assert property (@(posedge clk) !rst_n || !release_due_q[sm] || release_o[sm]);
    released_together_f :
    assert property (@(posedge clk) !rst_n || !release_o[sm] || !live[sm] ||
                     members_released[sm]);
    phase_flips_on_release_f :
    assert property (@(posedge clk) !rst_n || !(live[sm] && live_q[sm]) ||
                     ((phase_o[sm] ^ phase_q[sm]) == release_o[sm]));
  end
`else
  for (genvar sm = 0; sm < Sms; sm++) begin : g_sim
    // Check that the testbench follows the specification
    arrive_live_m :
    assert property (@(posedge clk) disable iff (!rst_n) arrive_i[sm] |-> live[sm]);
    arrive_once_m :
    assert property (@(posedge clk) disable iff (!rst_n) arrive_i[sm] |-> !arrived_q[sm] || release_o[sm]);
    cluster_held_m :
    assert property (@(posedge clk) disable iff (!rst_n)
                     live[sm] ##1 live[sm] |-> $stable(node_cfg_i[sm].cluster));
    launch_together_m :
    assert property (@(posedge clk) disable iff (!rst_n) $rose(live[sm]) |-> launch_together[sm]);

    release_after_all_arrived_a :
    assert property (@(posedge clk) disable iff (!rst_n)
                     release_o[sm] |-> arrived_q[sm] && members_arrived[sm]);
    one_release_per_phase_a :
    assert property (@(posedge clk) disable iff (!rst_n)
                     release_o[sm] |-> counted_q[sm]);
    release_bound_a :
    assert property (@(posedge clk) disable iff (!rst_n)
                     last_arrival[sm] ##1 live[sm] |=> release_o[sm]);
    released_together_a :
    assert property (@(posedge clk) disable iff (!rst_n)
                     release_o[sm] && live[sm] |-> members_released[sm]);
    phase_flips_on_release_a :
    assert property (@(posedge clk) disable iff (!rst_n)
                     live[sm] ##1 live[sm] |-> $changed(phase_o[sm]) == release_o[sm]);
  end
`endif

endmodule

bind imd_cbar imd_cbar_check #(
    .Cfg(Cfg)
) u_cbar_check (
    .clk       (clk),
    .rst_n     (rst_n),
    .node_cfg_i(node_cfg_i),
    .arrive_i  (arrive_i),
    .release_o (release_o),
    .phase_o   (phase_o)
);
