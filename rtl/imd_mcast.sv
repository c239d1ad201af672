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
  // Bulk room at each output
  input  logic  [Ports-1:0]             room_i,
  // Allocation results, by output and input
  input  logic  [Ports-1:0]             stage_offered_i,
  input  logic  [Ports-1:0][Ports-1:0]  first_i,
  input  logic  [Ports-1:0][Ports-1:0]  second_i,
  // Stage offers
  output logic  [Ports-1:0]             stage_valid_o,
  output logic  [Ports-1:0][Ports-1:0]  stage_request_o,
  output logic  [Ports-1:0][AgeW-1:0]   stage_age_o,
  output flit_t [Ports-1:0]             stage_flit_o,
  // Stage loads and forks
  output logic  [Ports-1:0]             load_o,
  output logic  [Ports-1:0]             fork_o,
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

  logic  [Ports-1:0][Ports-1:0] won;
  logic  [Ports-1:0]            stays;
  logic  [Ports-1:0]            blocked_stay;
  logic  [Ports-1:0]            blocked_load;

  // Mark reserved outputs
  always_comb begin
    reserved_o = '0;
    for (int unsigned port = 0; port < Ports; port++) begin
      for (int unsigned source = 0; source < Ports; source++) begin
        holder_o[port][source] = held_q[source][port];
      end
      reserved_o[port] = |holder_o[port];
    end
  end

  // Offer outputs that are free, unreserved and have room
  always_comb begin
    for (int unsigned source = 0; source < Ports; source++) begin
      stage_request_o[source] = mask_q[source] & ~reserved_o & room_i &
          {Ports{valid_q[source] && allowed_q[source]}};
    end
  end

  assign stage_valid_o = valid_q;
  assign stage_age_o = age_q;
  assign stage_flit_o = flit_q;

  // Fork once every output of the mask is held or won in this cycle
  always_comb begin
    for (int unsigned source = 0; source < Ports; source++) begin
      for (int unsigned port = 0; port < Ports; port++) begin
        won[source][port] = first_i[port][source] || second_i[port][source];
      end
      fork_o[source] = stage_offered_i[source] &&
          ((held_q[source] | won[source] | ~mask_q[source]) == '1);
      load_o[source] = head_valid_i[source] && head_multi_i[source] &&
          (!valid_q[source] || fork_o[source]);
      stays[source] = valid_q[source] && !fork_o[source];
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

  // Update the stages
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q   <= '0;
      held_q    <= '0;
      allowed_q <= '0;
      age_q     <= '0;
      older_q   <= '0;
    end else begin
      for (int unsigned source = 0; source < Ports; source++) begin
        if (load_o[source]) begin
          valid_q[source]   <= 1'b1;
          held_q[source]    <= '0;
          allowed_q[source] <= !blocked_load[source];
          age_q[source]     <= '0;
        end else if (fork_o[source]) begin
          valid_q[source]   <= 1'b0;
          held_q[source]    <= '0;
          allowed_q[source] <= 1'b0;
        end else begin
          held_q[source] <= held_q[source] | (won[source] & {Ports{stage_offered_i[source]}});
          allowed_q[source] <= valid_q[source] && !blocked_stay[source];
          if (valid_q[source] && age_q[source] != AgeMax) begin
            age_q[source] <= age_q[source] + 1'b1;
          end
        end
        for (int unsigned other = 0; other < Ports; other++) begin
          if (load_o[source]) begin
            older_q[source][other] <= (other != source) &&
                (stays[other] || (load_o[other] && other < source));
          end else begin
            older_q[source][other] <= older_q[source][other] && stays[other] && !load_o[other];
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned source = 0; source < Ports; source++) begin
      if (load_o[source]) begin
        flit_q[source] <= head_flit_i[source];
        mask_q[source] <= head_dest_i[source];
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
        stage_won[port][source] = won[source][port] && stage_offered_i[source];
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
    stage_offer_only_valid_a :
    assert property (@(posedge clk) disable iff (!rst_n) stage_offered_i[port] |-> valid_q[port]);
  end
`endif

endmodule
