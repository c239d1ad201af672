// Single-hop crossbar router

module imd_router #(
    parameter  int unsigned Ports      = 4,
    parameter  int unsigned Channels   = 2,
    parameter  int unsigned InDepth    = imd_pkg::RouterInDepth,
    parameter  int unsigned OutCredits = imd_pkg::TargetQueueDepth,
    parameter  type         flit_t     = imd_pkg::req_flit_t,
    localparam int unsigned ChannelW   = (Channels > 1) ? $clog2(Channels) : 1
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic  [Ports-1:0]               in_valid_i,
    input  logic  [Ports-1:0][ChannelW-1:0] in_channel_i,
    input  logic  [Ports-1:0][   Ports-1:0] in_dest_i,
    input  flit_t [Ports-1:0]               in_flit_i,
    output logic  [Ports-1:0][Channels-1:0] in_credit_o,
    output logic  [Ports-1:0]               out_valid_o,
    output logic  [Ports-1:0][ChannelW-1:0] out_channel_o,
    output flit_t [Ports-1:0]               out_flit_o,
    input  logic  [Ports-1:0][Channels-1:0] out_credit_i
);

  localparam int unsigned AgeW = 6;
  localparam logic [AgeW-1:0] AgeMax = '1;
  localparam int unsigned OutEntries = 28;
  localparam int unsigned OutReserve = 4;
  localparam int unsigned FifoCountW = $clog2(InDepth + 1);
  localparam int unsigned PortW = $clog2(Ports);

  typedef struct packed {
    logic [Ports-1:0] dest;
    flit_t            flit;
  } entry_t;

  // Input buffers
  logic   [   Ports-1:0][Channels-1:0]                 push;
  logic   [   Ports-1:0][Channels-1:0]                 push_ready;
  logic   [   Ports-1:0][Channels-1:0]                 head_valid;
  entry_t [   Ports-1:0][Channels-1:0]                 head;
  logic   [   Ports-1:0][Channels-1:0][FifoCountW-1:0] fifo_count;
  logic   [   Ports-1:0][Channels-1:0]                 pop;
  logic   [   Ports-1:0][Channels-1:0][      AgeW-1:0] age_q;

  // Input-first offers
  logic   [Channels-1:0][   Ports-1:0]                 room_by_channel;
  logic   [   Ports-1:0][Channels-1:0]                 eligible;
  logic   [   Ports-1:0]                               offer_valid;
  logic   [   Ports-1:0][ChannelW-1:0]                 offer_channel;
  logic   [   Ports-1:0][   Ports-1:0]                 offer_dest;
  logic   [   Ports-1:0][    AgeW-1:0]                 offer_age;
  logic   [   Ports-1:0][   Ports-1:0]                 older;
  logic   [   Ports-1:0][   Ports-1:0]                 same_age;

  // Output grants
  logic   [   Ports-1:0][   Ports-1:0]                 request;
  logic   [   Ports-1:0][   Ports-1:0]                 first;
  logic   [   Ports-1:0][   Ports-1:0]                 second;
  logic   [   Ports-1:0]                               granted;

  // Traversal
  flit_t  [   Ports-1:0]                               switch_flit_q;
  logic   [   Ports-1:0][         1:0][  ChannelW-1:0] grant_channel;
  logic   [   Ports-1:0][         1:0][  ChannelW-1:0] slot_channel_q;
  logic   [   Ports-1:0][         1:0][     Ports-1:0] select_q;
  logic   [   Ports-1:0][         1:0][     PortW-1:0] select_index;
  logic   [   Ports-1:0][         1:0]                 slot_valid_q;
  flit_t  [   Ports-1:0][         1:0]                 write_flit;
  logic   [   Ports-1:0][Channels-1:0]                 room;
  logic   [   Ports-1:0][Channels-1:0]                 in_credit_q;

  // Buffer write
  for (genvar port = 0; port < Ports; port++) begin : g_input
    for (genvar channel = 0; channel < Channels; channel++) begin : g_channel
      assign push[port][channel] = in_valid_i[port] &&
          ((Channels == 1) || (in_channel_i[port] == ChannelW'(channel)));

      imd_fifo #(
          .entry_t(entry_t),
          .Depth  (InDepth)
      ) u_fifo (
          .clk         (clk),
          .rst_n       (rst_n),
          .push_valid_i(push[port][channel]),
          .push_ready_o(push_ready[port][channel]),
          .push_data_i ('{dest: in_dest_i[port], flit: in_flit_i[port]}),
          .pop_valid_o (head_valid[port][channel]),
          .pop_ready_i (pop[port][channel]),
          .pop_data_o  (head[port][channel]),
          .count_o     (fifo_count[port][channel])
      );

      // Age the head while it waits
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          age_q[port][channel] <= '0;
        end else if (pop[port][channel] || !head_valid[port][channel]) begin
          age_q[port][channel] <= '0;
        end else if (age_q[port][channel] != AgeMax) begin
          age_q[port][channel] <= age_q[port][channel] + 1'b1;
        end
      end

      // Offer only heads whose output queue has room
      assign eligible[port][channel] = head_valid[port][channel] &&
          |(head[port][channel].dest & room_by_channel[channel]);
    end
  end

  always_comb begin
    for (int unsigned port = 0; port < Ports; port++) begin
      for (int unsigned channel = 0; channel < Channels; channel++) begin
        room_by_channel[channel][port] = room[port][channel];
      end
    end
  end

  // Pick one channel per input, oldest first
  for (genvar port = 0; port < Ports; port++) begin : g_offer
    if (Channels == 1) begin : g_single
      assign offer_channel[port] = '0;
    end else begin : g_pair
      logic prefer_q;
      logic take_bulk;

      always_comb begin
        if (eligible[port][0] && eligible[port][1]) begin
          if (age_q[port][0] != age_q[port][1]) begin
            take_bulk = (age_q[port][1] > age_q[port][0]);
          end else begin
            take_bulk = prefer_q;
          end
        end else begin
          take_bulk = eligible[port][1];
        end
      end

      assign offer_channel[port] = take_bulk;

      // Rotate the tie-break after each grant
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          prefer_q <= 1'b0;
        end else if (granted[port]) begin
          prefer_q <= !take_bulk;
        end
      end
    end

    assign offer_valid[port] = |eligible[port];
    assign offer_dest[port]  = head[port][offer_channel[port]].dest;
    assign offer_age[port]   = age_q[port][offer_channel[port]];
  end

  // Compare ages once for all outputs
  always_comb begin
    for (int unsigned loser = 0; loser < Ports; loser++) begin
      for (int unsigned winner = 0; winner < Ports; winner++) begin
        older[loser][winner] = (offer_age[winner] > offer_age[loser]);
        same_age[loser][winner] = (winner != loser) && (offer_age[winner] == offer_age[loser]);
      end
    end
  end

  // Grant up to two offers per output
  for (genvar port = 0; port < Ports; port++) begin : g_alloc
    for (genvar source = 0; source < Ports; source++) begin : g_request
      assign request[port][source] = offer_valid[source] && offer_dest[source][port];
    end

    imd_age_arb #(
        .Requesters(Ports)
    ) u_arb (
        .clk       (clk),
        .rst_n     (rst_n),
        .request_i (request[port]),
        .older_i   (older),
        .same_age_i(same_age),
        .first_o   (first[port]),
        .second_o  (second[port])
    );
  end

  always_comb begin
    granted = '0;
    for (int unsigned port = 0; port < Ports; port++) begin
      granted |= first[port] | second[port];
    end
  end

  always_comb begin
    pop = '0;
    for (int unsigned port = 0; port < Ports; port++) begin
      pop[port][offer_channel[port]] = granted[port];
    end
  end

  // Load the switch registers
  always_ff @(posedge clk) begin
    for (int unsigned port = 0; port < Ports; port++) begin
      if (granted[port]) begin
        switch_flit_q[port] <= head[port][offer_channel[port]].flit;
      end
    end
  end

  // Register each slot's valid and channel, so the output buffers skip the crossbar delay
  always_comb begin
    for (int unsigned port = 0; port < Ports; port++) begin
      grant_channel[port] = '0;
      for (int unsigned source = 0; source < Ports; source++) begin
        grant_channel[port][0] |= offer_channel[source] & {ChannelW{first[port][source]}};
        grant_channel[port][1] |= offer_channel[source] & {ChannelW{second[port][source]}};
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      select_q       <= '0;
      slot_valid_q   <= '0;
      slot_channel_q <= '0;
      in_credit_q    <= '0;
    end else begin
      for (int unsigned port = 0; port < Ports; port++) begin
        select_q[port][0] <= first[port];
        select_q[port][1] <= second[port];
        slot_valid_q[port][0] <= |first[port];
        slot_valid_q[port][1] <= |second[port];
      end
      slot_channel_q <= grant_channel;
      in_credit_q    <= pop;
    end
  end

  assign in_credit_o = in_credit_q;

  // Cross the switch
  always_comb begin
    for (int unsigned port = 0; port < Ports; port++) begin
      for (int unsigned slot = 0; slot < 2; slot++) begin
        select_index[port][slot] = '0;
        for (int unsigned source = 0; source < Ports; source++) begin
          select_index[port][slot] |= PortW'(source) & {PortW{select_q[port][slot][source]}};
        end
        write_flit[port][slot] = switch_flit_q[select_index[port][slot]];
      end
    end
  end

  // Output queues and links
  for (genvar port = 0; port < Ports; port++) begin : g_output
    imd_router_output #(
        .Channels  (Channels),
        .OutCredits(OutCredits),
        .Entries   (OutEntries),
        .Reserve   (OutReserve),
        .flit_t    (flit_t)
    ) u_output (
        .clk            (clk),
        .rst_n          (rst_n),
        .write_valid_i  (slot_valid_q[port]),
        .write_channel_i(slot_channel_q[port]),
        .write_flit_i   (write_flit[port]),
        .room_o         (room[port]),
        .out_valid_o    (out_valid_o[port]),
        .out_channel_o  (out_channel_o[port]),
        .out_flit_o     (out_flit_o[port]),
        .out_credit_i   (out_credit_i[port])
    );
  end

`ifndef SYNTHESIS
  // A head that is not yet saturated misses at most this many cycles in which it was eligible
  localparam int unsigned WaitBound = (Ports * Channels) / 2;

  int unsigned wait_q          [Ports][Channels];
  int unsigned total_q         [Ports][Channels];
  int unsigned head_wait_peak;
  int unsigned head_total_peak;
  int unsigned saturated_heads;
  int unsigned wait_now;
  int unsigned total_now;
  int unsigned saturating_now;

  // Track each head for the grant bound
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned port = 0; port < Ports; port++) begin
        for (int unsigned channel = 0; channel < Channels; channel++) begin
          wait_q[port][channel]  <= 0;
          total_q[port][channel] <= 0;
        end
      end
    end else begin
      for (int unsigned port = 0; port < Ports; port++) begin
        for (int unsigned channel = 0; channel < Channels; channel++) begin
          if (pop[port][channel] || !head_valid[port][channel]) begin
            wait_q[port][channel]  <= 0;
            total_q[port][channel] <= 0;
          end else begin
            total_q[port][channel] <= total_q[port][channel] + 1;
            if (eligible[port][channel] && (age_q[port][channel] != AgeMax)) begin
              wait_q[port][channel] <= wait_q[port][channel] + 1;
            end
          end
        end
      end
    end
  end

  // Record peaks for the testbench; they survive reset
  always_comb begin
    wait_now = 0;
    total_now = 0;
    saturating_now = 0;
    for (int unsigned port = 0; port < Ports; port++) begin
      for (int unsigned channel = 0; channel < Channels; channel++) begin
        if (wait_q[port][channel] > wait_now) begin
          wait_now = wait_q[port][channel];
        end
        if (total_q[port][channel] > total_now) begin
          total_now = total_q[port][channel];
        end
        if (head_valid[port][channel] && !pop[port][channel] &&
            (age_q[port][channel] == AgeMax - 1'b1)) begin
          saturating_now++;
        end
      end
    end
  end

  initial begin
    head_wait_peak  = 0;
    head_total_peak = 0;
    saturated_heads = 0;
  end

  always @(posedge clk) begin
    if (wait_now > head_wait_peak) begin
      head_wait_peak <= wait_now;
    end
    if (total_now > head_total_peak) begin
      head_total_peak <= total_now;
    end
    saturated_heads <= saturated_heads + saturating_now;
  end

  // Count grants for the allocation checks
  logic [Ports-1:0] dest_single;
  int               output_grants  [Ports];
  int               inputs_granted;
  int               grants_issued;

  always_comb begin
    inputs_granted = $countones(granted);
    grants_issued  = 0;
    for (int unsigned port = 0; port < Ports; port++) begin
      dest_single[port]   = $onehot(in_dest_i[port]);
      output_grants[port] = $countones(first[port]) + $countones(second[port]);
      grants_issued += output_grants[port];
    end
  end

  for (genvar port = 0; port < Ports; port++) begin : g_input_check
    dest_onehot_a :
    assert property (@(posedge clk) disable iff (!rst_n) in_valid_i[port] |-> dest_single[port]);
    channel_range_a :
    assert property (@(posedge clk) disable iff (!rst_n)
                     in_valid_i[port] |-> int'(in_channel_i[port]) < Channels);
    one_grant_per_input_a :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(pop[port]));
    for (genvar channel = 0; channel < Channels; channel++) begin : g_channel_check
      input_credit_a :
      assert property (@(posedge clk) disable iff (!rst_n)
                       push[port][channel] |-> push_ready[port][channel]);
      fifo_bound_a :
      assert property (@(posedge clk) disable iff (!rst_n)
                       int'(fifo_count[port][channel]) <= int'(InDepth));
      pop_head_a :
      assert property (@(posedge clk) disable iff (!rst_n)
                       pop[port][channel] |-> head_valid[port][channel]);
      grant_bound_a :
      assert property (@(posedge clk) disable iff (!rst_n) wait_q[port][channel] <= WaitBound);
    end
  end

  for (genvar port = 0; port < Ports; port++) begin : g_output_check
    two_grants_per_output_a :
    assert property (@(posedge clk) disable iff (!rst_n) output_grants[port] <= 2);
    grant_offered_a :
    assert property (@(posedge clk) disable iff (!rst_n)
                     ((first[port] | second[port]) & ~request[port]) == '0);
  end

  one_grant_per_input_total_a :
  assert property (@(posedge clk) disable iff (!rst_n) inputs_granted == grants_issued);
`endif

endmodule
