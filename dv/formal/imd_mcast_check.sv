// Multicast stage properties

module imd_mcast_check #(
    parameter int unsigned Ports  = 4,
    parameter type         flit_t = logic,
    parameter int unsigned Bound  = 2
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic  [Ports-1:0]            head_valid_i,
    input logic  [Ports-1:0]            head_multi_i,
    input logic  [Ports-1:0][Ports-1:0] head_dest_i,
    input flit_t [Ports-1:0]            head_flit_i,
    input logic  [Ports-1:0]            load_i,
    input logic  [Ports-1:0]            fork_i,
    input logic  [Ports-1:0][Ports-1:0] won_i,
    input logic  [Ports-1:0]            stage_valid_o,
    input logic  [Ports-1:0][Ports-1:0] stage_mask_o,
    input logic  [Ports-1:0]            stage_allowed_o,
    input flit_t [Ports-1:0]            stage_flit_o,
    input logic  [Ports-1:0]            reserved_o,
    input logic  [Ports-1:0][Ports-1:0] holder_o
);

  localparam int unsigned WaitW = $clog2(Bound + 2);

  // Record the stages as loaded and which of them came first
  logic  [Ports-1:0]            valid_q;
  logic  [Ports-1:0][Ports-1:0] mask_q;
  flit_t [Ports-1:0]            flit_q;
  logic  [Ports-1:0][Ports-1:0] before_q;
  logic  [Ports-1:0][WaitW-1:0] wait_q;
  logic  [Ports-1:0][Ports-1:0] held_q;

  logic  [Ports-1:0][Ports-1:0] request;
  logic  [Ports-1:0][Ports-1:0] overlap;
  logic  [Ports-1:0]            blocked;
  logic  [Ports-1:0]            served;
  logic  [Ports-1:0]            free;

  // Work out each stage's request as the router does
  always_comb begin
    for (int source = 0; source < Ports; source++) begin
      request[source] = stage_mask_o[source] & ~reserved_o & {Ports{stage_allowed_o[source]}};
    end
  end

  // Find stages that wait behind an older overlapping one
  always_comb begin
    for (int source = 0; source < Ports; source++) begin
      blocked[source] = 1'b0;
      for (int other = 0; other < Ports; other++) begin
        overlap[source][other] = (other != source) && valid_q[source] && valid_q[other] &&
            ((mask_q[source] & mask_q[other]) != '0);
        if (overlap[source][other] && before_q[other][source]) begin
          blocked[source] = 1'b1;
        end
      end
    end
  end

  // Count the cycles a stage waits unblocked with every request granted; an output without room
  // is never granted, so it keeps the stage from counting
  always_comb begin
    for (int source = 0; source < Ports; source++) begin
      served[source] = (request[source] & ~won_i[source]) == '0;
      free[source] = valid_q[source] && !blocked[source] && served[source];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q  <= '0;
      before_q <= '0;
      wait_q   <= '0;
      held_q   <= '0;
    end else begin
      for (int source = 0; source < Ports; source++) begin
        if (load_i[source]) begin
          valid_q[source] <= 1'b1;
          held_q[source]  <= '0;
        end else if (fork_i[source]) begin
          valid_q[source] <= 1'b0;
          held_q[source]  <= '0;
        end else begin
          held_q[source] <= held_q[source] | won_i[source];
        end
        if (free[source] && !fork_i[source] && !load_i[source]) begin
          if (wait_q[source] != '1) begin
            wait_q[source] <= wait_q[source] + 1'b1;
          end
        end else begin
          wait_q[source] <= '0;
        end
        for (int other = 0; other < Ports; other++) begin
          if (load_i[other]) begin
            before_q[source][other] <= (source != other) &&
                ((valid_q[source] && !fork_i[source]) || (load_i[source] && source < other));
          end else if (load_i[source]) begin
            before_q[source][other] <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int source = 0; source < Ports; source++) begin
      if (load_i[source]) begin
        mask_q[source] <= head_dest_i[source];
        flit_q[source] <= head_flit_i[source];
      end
    end
  end

  // Constrain the allocator and the input buffers
  logic allocator_legal;

  always_comb begin
    allocator_legal = 1'b1;
    for (int source = 0; source < Ports; source++) begin
      if ((won_i[source] & ~request[source]) != '0) begin
        allocator_legal = 1'b0;
      end
      if (head_valid_i[source] && head_multi_i[source] && ($countones(
              head_dest_i[source]
          ) <= 1)) begin
        allocator_legal = 1'b0;
      end
    end
  end

  // Check the results at the ports
  logic mcast_stage;
  logic mcast_one_holder;
  logic mcast_fork_held;
  logic mcast_older_first;
  logic mcast_bound;

  always_comb begin
    mcast_stage = 1'b1;
    mcast_one_holder = 1'b1;
    mcast_fork_held = 1'b1;
    mcast_older_first = 1'b1;
    mcast_bound = 1'b1;
    for (int source = 0; source < Ports; source++) begin
      if (stage_valid_o[source] != valid_q[source] ||
          (valid_q[source] && stage_flit_o[source] != flit_q[source]) ||
          (load_i[source] && valid_q[source] && !fork_i[source]) ||
          (valid_q[source] && stage_mask_o[source] != mask_q[source]) ||
          (stage_allowed_o[source] && !valid_q[source]) ||
          (fork_i[source] && !valid_q[source])) begin
        mcast_stage = 1'b0;
      end
      if (fork_i[source] && (mask_q[source] & ~(holder_o_column(source) | won_i[source])) != '0) begin
        mcast_fork_held = 1'b0;
      end
      if (blocked[source] && (fork_i[source] || holder_o_column(source) != '0)) begin
        mcast_older_first = 1'b0;
      end
      if (holder_o_column(source) != held_q[source]) begin
        mcast_one_holder = 1'b0;
      end
      if (int'(wait_q[source]) >= Bound) begin
        mcast_bound = 1'b0;
      end
    end
    for (int port = 0; port < Ports; port++) begin
      if (($countones(holder_o[port]) > 1) || reserved_o[port] != (holder_o[port] != '0)) begin
        mcast_one_holder = 1'b0;
      end
      for (int source = 0; source < Ports; source++) begin
        if (holder_o[port][source] && !(valid_q[source] && mask_q[source][port])) begin
          mcast_one_holder = 1'b0;
        end
      end
    end
  end

  function automatic logic [Ports-1:0] holder_o_column(int source);
    for (int port = 0; port < Ports; port++) begin
      holder_o_column[port] = holder_o[port][source];
    end
  endfunction

`ifdef FORMAL
  always_comb begin
    if (rst_n) begin
      assume (allocator_legal);
    end
  end

  mcast_stage_f :
  assert property (@(posedge clk) !rst_n || mcast_stage);
  mcast_one_holder_f :
  assert property (@(posedge clk) !rst_n || mcast_one_holder);
  mcast_fork_held_f :
  assert property (@(posedge clk) !rst_n || mcast_fork_held);
  mcast_older_first_f :
  assert property (@(posedge clk) !rst_n || mcast_older_first);
  mcast_bound_f :
  assert property (@(posedge clk) !rst_n || mcast_bound);
`else
  allocator_legal_m :
  assert property (@(posedge clk) disable iff (!rst_n) allocator_legal);

  for (genvar source = 0; source < Ports; source++) begin : g_stage
    mcast_stage_a :
    assert property (@(posedge clk) disable iff (!rst_n) stage_valid_o[source] == valid_q[source]);
    mcast_flit_a :
    assert property (@(posedge clk) disable iff (!rst_n)
                     valid_q[source] |-> stage_flit_o[source] == flit_q[source]);
    mcast_held_a :
    assert property (@(posedge clk) disable iff (!rst_n) holder_o_column(source) == held_q[source]);
    mcast_mask_a :
    assert property (@(posedge clk) disable iff (!rst_n)
                     valid_q[source] |-> stage_mask_o[source] == mask_q[source]);
    mcast_allowed_a :
    assert property (@(posedge clk) disable iff (!rst_n)
                     stage_allowed_o[source] |-> valid_q[source]);
    mcast_no_overwrite_a :
    assert property (@(posedge clk) disable iff (!rst_n)
                     load_i[source] && valid_q[source] |-> fork_i[source]);
    mcast_fork_held_a :
    assert property (@(posedge clk) disable iff (!rst_n)
                     fork_i[source] |->
                     valid_q[source] &&
                     (mask_q[source] & ~(holder_o_column(
        source
    ) | won_i[source])) == '0);
    mcast_older_first_a :
    assert property (@(posedge clk) disable iff (!rst_n)
                     blocked[source] |-> !fork_i[source] && holder_o_column(
        source
    ) == '0);
    mcast_bound_a :
    assert property (@(posedge clk) disable iff (!rst_n)
                     free[source] && wait_q[source] == WaitW'(Bound - 1) |-> fork_i[source]);
  end

  for (genvar port = 0; port < Ports; port++) begin : g_output
    mcast_one_holder_a :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
        holder_o[port]
    ) && reserved_o[port] == (holder_o[port] != '0));
    mcast_holder_valid_a :
    assert property (@(posedge clk) disable iff (!rst_n) (holder_o[port] & ~(valid_q & mask_column(
        port
    ))) == '0);
  end

  function automatic logic [Ports-1:0] mask_column(int port);
    for (int source = 0; source < Ports; source++) begin
      mask_column[source] = mask_q[source][port];
    end
  endfunction
`endif

endmodule
