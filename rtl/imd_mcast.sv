// Multicast replicator for the bulk channel

module imd_mcast #(
  parameter  int unsigned Ports  = 4,
  parameter  int unsigned AgeW   = 6,
  parameter  type         flit_t = imd_pkg::req_flit_t
) (
  input  logic                          clk,
  input  logic                          rst_n,
  // Bulk FIFO heads
  input  logic  [Ports-1:0]             head_valid_i,
  input  logic  [Ports-1:0]             head_multi_i,
  input  logic  [Ports-1:0][Ports-1:0]  head_dest_i,
  input  flit_t [Ports-1:0]             head_flit_i,
  // Stage loads and forks, and the outputs each stage won, by input and output
  input  logic  [Ports-1:0]             load_i,
  input  logic  [Ports-1:0]             fork_i,
  input  logic  [Ports-1:0][Ports-1:0]  won_i,
  // Stages, each with its mask and whether it may collect outputs
  output logic  [Ports-1:0]             stage_valid_o,
  output logic  [Ports-1:0][Ports-1:0]  stage_mask_o,
  output logic  [Ports-1:0]             stage_allowed_o,
  output logic  [Ports-1:0][AgeW-1:0]   stage_age_o,
  output flit_t [Ports-1:0]             stage_flit_o,
  // Outputs holding a credit for a stage, and the holder of each
  output logic  [Ports-1:0]             reserved_o,
  output logic  [Ports-1:0][Ports-1:0]  holder_o
);

  localparam logic [AgeW-1:0] AgeMax = '1;

  logic  [Ports-1:0]            valid_q;
  flit_t [Ports-1:0]            flit_q;
  logic  [Ports-1:0][Ports-1:0] mask_q;
  logic  [Ports-1:0][Ports-1:0] held_q;
  logic  [Ports-1:0]            allowed_q;
  logic  [Ports-1:0][AgeW-1:0]  age_q;
  // Row i marks the stages whose flit is older than the flit of stage i
  logic  [Ports-1:0][Ports-1:0] older_q;

  logic  [Ports-1:0]            reserved_q;

  // Port copies of the stage registers
  logic  [Ports-1:0]            port_valid_q;
  logic  [Ports-1:0][Ports-1:0] port_mask_q;
  logic  [Ports-1:0][Ports-1:0] port_held_q;
  logic  [Ports-1:0][AgeW-1:0]  port_age_q;

  logic  [Ports-1:0]            stays;
  logic  [Ports-1:0][Ports-1:0] held_next;
  logic  [Ports-1:0]            reserved_next;
  logic  [Ports-1:0]            blocked_stay;
  logic  [Ports-1:0]            blocked_load;
  logic  [Ports-1:0]            valid_next;
  logic  [Ports-1:0][AgeW-1:0]  age_next;

  // Hold the outputs won until the fork, and keep their reduction in a register
  always_comb begin
    reserved_next = '0;
    for (int unsigned source = 0; source < Ports; source++) begin
      held_next[source] = fork_i[source] ? '0 : (held_q[source] | won_i[source]);
      reserved_next |= held_next[source];
    end
  end

  always_comb begin
    for (int unsigned port = 0; port < Ports; port++) begin
      for (int unsigned source = 0; source < Ports; source++) begin
        holder_o[port][source] = port_held_q[source][port];
      end
    end
  end

  assign reserved_o = reserved_q;

  assign stage_valid_o = port_valid_q;
  assign stage_mask_o = port_mask_q;
  assign stage_allowed_o = allowed_q;
  assign stage_age_o = port_age_q;
  assign stage_flit_o = flit_q;

  always_comb begin
    for (int unsigned source = 0; source < Ports; source++) begin
      stays[source] = valid_q[source] && !fork_i[source];
    end
  end

  // Block a stage behind an older overlapping one; a new flit is younger than every stage
  // present and than a flit loading at a lower input in the same cycle
  always_comb begin
    for (int unsigned source = 0; source < Ports; source++) begin
      blocked_stay[source] = 1'b0;
      blocked_load[source] = 1'b0;
      for (int unsigned other = 0; other < Ports; other++) begin
        if (other != source) begin
          blocked_stay[source] |= older_q[source][other] && valid_q[other] &&
              |(mask_q[source] & mask_q[other]);
          blocked_load[source] |= valid_q[other] && |(head_dest_i[source] & mask_q[other]);
          if (other < source) begin
            blocked_load[source] |= head_valid_i[other] && head_multi_i[other] &&
                |(head_dest_i[source] & head_dest_i[other]);
          end
        end
      end
    end
  end

  // Load, age and fork the stages
  always_comb begin
    for (int unsigned source = 0; source < Ports; source++) begin
      valid_next[source] = valid_q[source];
      age_next[source]   = age_q[source];
      if (load_i[source]) begin
        valid_next[source] = 1'b1;
        age_next[source]   = '0;
      end else if (fork_i[source]) begin
        valid_next[source] = 1'b0;
      end else if (valid_q[source] && age_q[source] != AgeMax) begin
        age_next[source] = age_q[source] + 1'b1;
      end
    end
  end

  // Update the stages
  (* keep *)
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q    <= '0;
      held_q     <= '0;
      reserved_q <= '0;
      allowed_q  <= '0;
      age_q      <= '0;
      older_q    <= '0;
    end else begin
      reserved_q <= reserved_next;
      held_q     <= held_next;
      valid_q    <= valid_next;
      age_q      <= age_next;
      for (int unsigned source = 0; source < Ports; source++) begin
        if (load_i[source]) begin
          allowed_q[source] <= !blocked_load[source];
        end else if (fork_i[source]) begin
          allowed_q[source] <= 1'b0;
        end else begin
          allowed_q[source] <= valid_q[source] && !blocked_stay[source];
        end
        for (int unsigned other = 0; other < Ports; other++) begin
          if (load_i[source]) begin
            older_q[source][other] <= (other != source) &&
                (stays[other] || (load_i[other] && other < source));
          end else begin
            older_q[source][other] <= older_q[source][other] && stays[other] && !load_i[other];
          end
        end
      end
    end
  end

  (* keep *)
  always_ff @(posedge clk) begin
    for (int unsigned source = 0; source < Ports; source++) begin
      if (load_i[source]) begin
        flit_q[source] <= head_flit_i[source];
        mask_q[source] <= head_dest_i[source];
      end
    end
  end

  // Drive the ports from copies of the stage registers. Every copy and its original are kept,
  // because synthesis would otherwise merge each pair and put the fanout buffers back.
  (* keep *)
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_valid_q <= '0;
      port_held_q  <= '0;
      port_age_q   <= '0;
    end else begin
      port_valid_q <= valid_next;
      port_held_q  <= held_next;
      port_age_q   <= age_next;
    end
  end

  (* keep *)
  always_ff @(posedge clk) begin
    for (int unsigned source = 0; source < Ports; source++) begin
      if (load_i[source]) begin
        port_mask_q[source] <= head_dest_i[source];
      end
    end
  end

`ifndef SYNTHESIS
  logic [Ports-1:0][Ports-1:0] overlap;
  logic [Ports-1:0]            collecting;
  logic [Ports-1:0][Ports-1:0] stage_won;

  always_comb begin
    for (int unsigned source = 0; source < Ports; source++) begin
      collecting[source] = valid_q[source] && (allowed_q[source] || held_q[source] != '0);
      for (int unsigned port = 0; port < Ports; port++) begin
        stage_won[port][source] = won_i[source][port];
      end
      for (int unsigned other = 0; other < Ports; other++) begin
        overlap[source][other] = (other != source) && collecting[source] && collecting[other] &&
            |(mask_q[source] & mask_q[other]);
      end
    end
  end

  for (genvar port = 0; port < Ports; port++) begin : g_check
    one_holder_a :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(holder_o[port]));
    reserved_held_a :
    assert property (@(posedge clk) disable iff (!rst_n) reserved_q[port] == |holder_o[port]);
    held_in_mask_a :
    assert property (@(posedge clk) disable iff (!rst_n)
                     (held_q[port] & ~mask_q[port]) == '0);
    held_only_valid_a :
    assert property (@(posedge clk) disable iff (!rst_n) !valid_q[port] |-> held_q[port] == '0);
    multi_mask_a :
    assert property (@(posedge clk) disable iff (!rst_n) valid_q[port] |-> !$onehot0(mask_q[port]));
    one_collector_per_output_a :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(stage_won[port]));
    no_overlapping_collectors_a :
    assert property (@(posedge clk) disable iff (!rst_n) overlap[port] == '0);
    allowed_only_valid_a :
    assert property (@(posedge clk) disable iff (!rst_n) allowed_q[port] |-> valid_q[port]);
    won_requested_a :
    assert property (@(posedge clk) disable iff (!rst_n)
                     (won_i[port] & ~(mask_q[port] & ~reserved_q)) == '0 &&
                     (won_i[port] == '0 || allowed_q[port]));
    fork_complete_a :
    assert property (@(posedge clk) disable iff (!rst_n)
                     fork_i[port] |-> valid_q[port] &&
                                      (mask_q[port] & ~held_q[port] & ~won_i[port]) == '0);
    port_copy_a :
    assert property (@(posedge clk) disable iff (!rst_n)
                     port_valid_q[port] == valid_q[port] && port_held_q[port] == held_q[port] &&
                     port_age_q[port] == age_q[port] &&
                     (!valid_q[port] || port_mask_q[port] == mask_q[port]));
    load_free_a :
    assert property (@(posedge clk) disable iff (!rst_n)
                     load_i[port] |-> head_valid_i[port] && head_multi_i[port] &&
                                      (!valid_q[port] || fork_i[port]));
  end
`endif

endmodule
