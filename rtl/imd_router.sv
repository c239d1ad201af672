// Single-hop crossbar router

module imd_router #(
    parameter  int unsigned Ports      = 4,
    parameter  int unsigned Channels   = 2,
    parameter  int unsigned InDepth    = imd_pkg::RouterInDepth,
    parameter  int unsigned OutCredits = imd_pkg::TargetQueueDepth,
    parameter  type         flit_t     = imd_pkg::req_flit_t,
    // Fork bulk-channel flits with several destinations (request network of MCAST builds)
    parameter  bit          Multicast  = 1'b0,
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
  localparam int unsigned BulkChannel = (Channels > 1) ? imd_pkg::ChannelBulk : 0;
  // A multicast stage keeps its flit in the row it left, so the bulk rows need one spare
  localparam int unsigned ChannelRows = Multicast ? InDepth + 1 : InDepth;
  localparam int unsigned RowW = $clog2(ChannelRows);
  localparam int unsigned BufferDepth = (Channels > 1) ? (Channels << RowW) : ChannelRows;
  localparam int unsigned BufferAddrW = (Channels > 1) ? ChannelW + RowW : RowW;

  typedef logic [RowW-1:0] row_t;

  typedef struct packed {
    logic             multi;
    logic [Ports-1:0] dest;
  } entry_t;

  // Input buffers
  logic   [   Ports-1:0][Channels-1:0]                 push;
  logic   [   Ports-1:0][Channels-1:0]                 push_ready;
  logic   [   Ports-1:0][Channels-1:0]                 head_valid;
  entry_t [   Ports-1:0][Channels-1:0]                 head;
  row_t   [   Ports-1:0][Channels-1:0]                 write_row_q;
  row_t   [   Ports-1:0][Channels-1:0]                 read_row_q;
  logic   [   Ports-1:0]                               buffer_write;
  logic   [   Ports-1:0][BufferAddrW-1:0]              buffer_write_addr;
  logic   [   Ports-1:0][BufferAddrW-1:0]              buffer_read_addr;
  logic   [   Ports-1:0][$bits(flit_t)-1:0]            buffer_rdata;
  logic   [   Ports-1:0][Channels-1:0][FifoCountW-1:0] fifo_count;
  logic   [   Ports-1:0][Channels-1:0]                 pop;
  logic   [   Ports-1:0][Channels-1:0][      AgeW-1:0] age_q;

  // Input-first offers
  logic   [Channels-1:0][   Ports-1:0]                 room_by_channel;
  logic   [   Ports-1:0][Channels-1:0]                 eligible;
  logic   [   Ports-1:0]                               offer_valid;
  logic   [   Ports-1:0][ChannelW-1:0]                 offer_channel;
  logic   [   Ports-1:0][   Ports-1:0]                 offer_dest;
  logic   [   Ports-1:0][Channels-1:0][      AgeW-1:0] channel_age;
  logic   [   Ports-1:0][      AgeW-1:0]               bulk_age;
  logic   [   Ports-1:0][   Ports-1:0]                 older;
  logic   [   Ports-1:0][   Ports-1:0]                 same_age;

  // Output grants
  logic   [   Ports-1:0][   Ports-1:0]                 request;
  logic   [   Ports-1:0][   Ports-1:0]                 first;
  logic   [   Ports-1:0][   Ports-1:0]                 second;
  logic   [   Ports-1:0]                               granted;
  logic   [   Ports-1:0][   Ports-1:0]                 second_kept;
  logic   [   Ports-1:0][         1:0][     Ports-1:0] select_next;

  // Multicast stages
  logic   [   Ports-1:0]                               stage_valid;
  logic   [   Ports-1:0][   Ports-1:0]                 stage_request;
  logic   [   Ports-1:0][      AgeW-1:0]               stage_age;
  row_t   [   Ports-1:0]                               stage_row;
  logic   [   Ports-1:0]                               stage_offered;
  logic   [   Ports-1:0]                               stage_load;
  logic   [   Ports-1:0]                               stage_fork;
  logic   [   Ports-1:0]                               reserved;
  logic   [   Ports-1:0][   Ports-1:0]                 holder;

  // Traversal
  logic   [   Ports-1:0][         1:0]                 grant_valid;
  logic   [   Ports-1:0][         1:0][  ChannelW-1:0] grant_channel;
  logic   [   Ports-1:0][Channels-1:0]                 land_one;
  logic   [   Ports-1:0][Channels-1:0]                 land_two;
  logic   [   Ports-1:0][         1:0]                 land_total;
  logic   [   Ports-1:0][         1:0][     Ports-1:0] select_q;
  flit_t  [   Ports-1:0][         1:0]                 write_flit;
  logic   [   Ports-1:0][Channels-1:0]                 room;
  logic   [   Ports-1:0][Channels-1:0]                 in_credit_q;

  function automatic row_t next_row(row_t row);
    return (row == row_t'(ChannelRows - 1)) ? '0 : row + 1'b1;
  endfunction

  // Mark destination masks that are not exactly one port; the slang frontend of the synthesis
  // flow does not map $onehot, so the test is written out
  logic [Ports-1:0] in_multi;

  always_comb begin
    for (int unsigned port = 0; port < Ports; port++) begin
      in_multi[port] = Multicast && ((in_dest_i[port] == '0) ||
          ((in_dest_i[port] & (in_dest_i[port] - 1'b1)) != '0));
    end
  end

  // Buffer write
  for (genvar port = 0; port < Ports; port++) begin : g_input
    for (genvar channel = 0; channel < Channels; channel++) begin : g_channel
      assign push[port][channel] = in_valid_i[port] &&
          ((Channels == 1) || (in_channel_i[port] == ChannelW'(channel)));

      // Keep each head's destination in a register after the FIFO, so the allocation does not
      // start behind the FIFO's read multiplexer. A flit goes straight to the head register
      // when the FIFO behind it is empty, which keeps the timing of every head unchanged.
      logic                  queue_ready;
      logic                  queue_valid;
      entry_t                queue_head;
      logic [FifoCountW-1:0] queue_count;
      logic                  head_free;
      logic                  bypass;
      logic                  head_valid_q;
      entry_t                head_q;
      entry_t                in_entry;

      assign in_entry = '{multi: in_multi[port], dest: in_dest_i[port]};
      assign head_free = !head_valid_q || pop[port][channel];
      assign bypass = !queue_valid && head_free;
      assign push_ready[port][channel] = queue_ready &&
          (fifo_count[port][channel] != FifoCountW'(InDepth));
      assign fifo_count[port][channel] = queue_count + FifoCountW'(head_valid_q);

      imd_fifo #(
          .entry_t(entry_t),
          .Depth  (InDepth)
      ) u_fifo (
          .clk         (clk),
          .rst_n       (rst_n),
          .push_valid_i(push[port][channel] && push_ready[port][channel] && !bypass),
          .push_ready_o(queue_ready),
          .push_data_i (in_entry),
          .pop_valid_o (queue_valid),
          .pop_ready_i (head_free),
          .pop_data_o  (queue_head),
          .count_o     (queue_count)
      );

      // Refill the head register from the FIFO, or from the input when the FIFO is empty
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          head_valid_q <= 1'b0;
        end else if (head_free) begin
          head_valid_q <= queue_valid || (push[port][channel] && push_ready[port][channel]);
        end
      end

      always_ff @(posedge clk) begin
        if (head_free) begin
          head_q <= queue_valid ? queue_head : in_entry;
        end
      end

      assign head_valid[port][channel] = head_valid_q;
      assign head[port][channel] = head_q;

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

      // Follow the FIFO with the rows of its flits
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          write_row_q[port][channel] <= '0;
          read_row_q[port][channel]  <= '0;
        end else begin
          if (push[port][channel] && push_ready[port][channel]) begin
            write_row_q[port][channel] <= next_row(write_row_q[port][channel]);
          end
          if (pop[port][channel]) begin
            read_row_q[port][channel] <= next_row(read_row_q[port][channel]);
          end
        end
      end

      // Offer only heads whose output queue has room; a multicast head offers from its stage
      if (Multicast && channel == BulkChannel) begin : g_bulk
        assign eligible[port][channel] = stage_valid[port] ?
            |(stage_request[port] & room_by_channel[channel]) :
            head_valid[port][channel] && !head[port][channel].multi &&
            |(head[port][channel].dest & room_by_channel[channel]);
      end else begin : g_plain
        assign eligible[port][channel] = head_valid[port][channel] &&
            |(head[port][channel].dest & room_by_channel[channel]);
      end
    end

    // Keep the flits of both channels in one RAM, with each channel's rows at a fixed base
    always_comb begin
      row_t write_row;
      write_row = write_row_q[port][0];
      for (int unsigned channel = 1; channel < Channels; channel++) begin
        if (in_channel_i[port] == ChannelW'(channel)) begin
          write_row = write_row_q[port][channel];
        end
      end
      buffer_write[port] = |(push[port] & push_ready[port]);
      buffer_write_addr[port] = BufferAddrW'({in_channel_i[port], write_row});
    end

    imd_sram_1r1w #(
        .Depth(BufferDepth),
        .Width($bits(flit_t))
    ) u_buffer (
        .clk         (clk),
        .read_i      (offer_valid[port]),
        .read_addr_i (buffer_read_addr[port]),
        .rdata_o     (buffer_rdata[port]),
        .write_i     (buffer_write[port]),
        .write_addr_i(buffer_write_addr[port]),
        .wdata_i     (in_flit_i[port])
    );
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

      logic bulk_older;

      // Compare the channel ages from registers, ahead of eligibility
      always_comb begin
        if (channel_age[port][0] != channel_age[port][1]) begin
          bulk_older = (channel_age[port][1] > channel_age[port][0]);
        end else begin
          bulk_older = prefer_q;
        end
        take_bulk = (eligible[port][0] && eligible[port][1]) ? bulk_older : eligible[port][1];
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
    assign stage_offered[port] = offer_valid[port] && stage_valid[port] &&
        (offer_channel[port] == ChannelW'(BulkChannel));
    assign offer_dest[port] = stage_offered[port] ?
        (stage_request[port] & room_by_channel[BulkChannel]) :
        head[port][offer_channel[port]].dest;
  end

  // Age each channel's offer, which for the bulk channel is the stage while one waits
  always_comb begin
    for (int unsigned port = 0; port < Ports; port++) begin
      for (int unsigned channel = 0; channel < Channels; channel++) begin
        channel_age[port][channel] = (channel == BulkChannel) ? bulk_age[port] :
            age_q[port][channel];
      end
    end
  end

  // Replicate multicast flits in the request network only
  if (Multicast) begin : g_mcast
    logic  [Ports-1:0]            bulk_valid;
    logic  [Ports-1:0]            bulk_multi;
    logic  [Ports-1:0][Ports-1:0] bulk_dest;
    row_t  [Ports-1:0]            bulk_row;
    logic  [Ports-1:0][Ports-1:0] stage_mask;
    logic  [Ports-1:0]            stage_allowed;
    logic  [Ports-1:0][Ports-1:0] stage_need;
    logic  [Ports-1:0][Ports-1:0] stage_won;
    logic  [Ports-1:0]            reserved_next;
    logic  [Ports-1:0][Ports-1:0] request_reserved_q;

    always_comb begin
      for (int unsigned port = 0; port < Ports; port++) begin
        bulk_valid[port] = head_valid[port][BulkChannel];
        bulk_multi[port] = head[port][BulkChannel].multi;
        bulk_dest[port]  = head[port][BulkChannel].dest;
        bulk_row[port]   = read_row_q[port][BulkChannel];
      end
    end

    // Offer the outputs of a stage's mask that no stage holds, while it may collect
    always_comb begin
      for (int unsigned source = 0; source < Ports; source++) begin
        stage_request[source] = stage_mask[source] & ~request_reserved_q[source] &
            {Ports{stage_allowed[source]}};
        for (int unsigned port = 0; port < Ports; port++) begin
          stage_need[source][port] = stage_mask[source][port] && !holder[port][source];
        end
      end
    end

    // Fork a stage in the cycle it wins the last output of its mask, and load the next
    // multicast head into a stage that is empty or forks
    always_comb begin
      for (int unsigned source = 0; source < Ports; source++) begin
        for (int unsigned port = 0; port < Ports; port++) begin
          stage_won[source][port] = stage_offered[source] &&
              (first[port][source] || second[port][source]);
        end
        stage_fork[source] = stage_offered[source] &&
            ((stage_need[source] & ~stage_won[source]) == '0);
        stage_load[source] = bulk_valid[source] && bulk_multi[source] &&
            (!stage_valid[source] || stage_fork[source]);
      end
    end

    // Give each stage's request its own copy of the reserved outputs, so the allocation does not
    // start behind the fanout tree of one register. The copies follow the stage's held outputs and
    // carry keep, because synthesis would otherwise merge them into one register again.
    always_comb begin
      reserved_next = '0;
      for (int unsigned port = 0; port < Ports; port++) begin
        for (int unsigned source = 0; source < Ports; source++) begin
          reserved_next[port] |= !stage_fork[source] &&
              (holder[port][source] || stage_won[source][port]);
        end
      end
    end

    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        request_reserved_q <= '0;
      end else begin
        for (int unsigned source = 0; source < Ports; source++) begin
          request_reserved_q[source] <= reserved_next;
        end
      end
    end

    // Keep the age of each input's bulk offer, the stage's while one waits and the FIFO head's
    // otherwise, in a register of its own, so the stage's valid does not fan out into every age
    // comparison
    logic [Ports-1:0][AgeW-1:0] bulk_age_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        bulk_age_q <= '0;
      end else begin
        for (int unsigned port = 0; port < Ports; port++) begin
          if (stage_load[port]) begin
            bulk_age_q[port] <= '0;
          end else if (stage_valid[port] && !stage_fork[port]) begin
            bulk_age_q[port] <= (stage_age[port] == AgeMax) ? AgeMax : stage_age[port] + 1'b1;
          end else if (pop[port][BulkChannel] || !head_valid[port][BulkChannel]) begin
            bulk_age_q[port] <= '0;
          end else begin
            bulk_age_q[port] <= (age_q[port][BulkChannel] == AgeMax) ? AgeMax :
                age_q[port][BulkChannel] + 1'b1;
          end
        end
      end
    end

    assign bulk_age = bulk_age_q;

    // The stage holds the buffer row of its flit, which stays unwritten until the fork
    imd_mcast #(
        .Ports (Ports),
        .AgeW  (AgeW),
        .flit_t(row_t)
    ) u_mcast (
        .clk            (clk),
        .rst_n          (rst_n),
        .head_valid_i   (bulk_valid),
        .head_multi_i   (bulk_multi),
        .head_dest_i    (bulk_dest),
        .head_flit_i    (bulk_row),
        .load_i         (stage_load),
        .fork_i         (stage_fork),
        .won_i          (stage_won),
        .stage_valid_o  (stage_valid),
        .stage_mask_o   (stage_mask),
        .stage_allowed_o(stage_allowed),
        .stage_age_o    (stage_age),
        .stage_flit_o   (stage_row),
        .reserved_o     (reserved),
        .holder_o       (holder)
    );
  end else begin : g_unicast
    always_comb begin
      for (int unsigned port = 0; port < Ports; port++) begin
        bulk_age[port] = age_q[port][BulkChannel];
      end
    end

    assign stage_valid = '0;
    assign stage_request = '0;
    assign stage_age = '0;
    assign stage_row = '0;
    assign stage_load = '0;
    assign stage_fork = '0;
    assign reserved = '0;
    assign holder = '0;
  end

  // Compare ages once for all outputs, for every pair of channels from the age registers, so the
  // channel picks only select among the results
  logic [Ports-1:0][Ports-1:0][Channels-1:0][Channels-1:0] older_by_channel;
  logic [Ports-1:0][Ports-1:0][Channels-1:0][Channels-1:0] same_by_channel;

  always_comb begin
    for (int unsigned loser = 0; loser < Ports; loser++) begin
      for (int unsigned winner = 0; winner < Ports; winner++) begin
        for (int unsigned lose_channel = 0; lose_channel < Channels; lose_channel++) begin
          for (int unsigned win_channel = 0; win_channel < Channels; win_channel++) begin
            older_by_channel[loser][winner][lose_channel][win_channel] =
                (channel_age[winner][win_channel] > channel_age[loser][lose_channel]);
            same_by_channel[loser][winner][lose_channel][win_channel] = (winner != loser) &&
                (channel_age[winner][win_channel] == channel_age[loser][lose_channel]);
          end
        end
        older[loser][winner] =
            older_by_channel[loser][winner][offer_channel[loser]][offer_channel[winner]];
        same_age[loser][winner] =
            same_by_channel[loser][winner][offer_channel[loser]][offer_channel[winner]];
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

  // Drop the second grant of an output that holds a credit for a multicast
  always_comb begin
    for (int unsigned port = 0; port < Ports; port++) begin
      second_kept[port] = second[port] & ~{Ports{reserved[port]}};
    end
  end

  // A grant to a multicast stage only holds a credit, unless it completes the fork
  always_comb begin
    granted = '0;
    for (int unsigned port = 0; port < Ports; port++) begin
      granted |= first[port] | second_kept[port];
    end
    granted = (granted & ~stage_offered) | stage_fork;
  end

  always_comb begin
    pop = '0;
    for (int unsigned port = 0; port < Ports; port++) begin
      pop[port][offer_channel[port]] = granted[port] && !stage_offered[port];
      if (stage_load[port]) begin
        pop[port][BulkChannel] = 1'b1;
      end
    end
  end

  // Read the offered flit, so the buffer output is the switch register after a grant
  always_comb begin
    for (int unsigned port = 0; port < Ports; port++) begin
      row_t read_row;
      read_row = stage_offered[port] ? stage_row[port] : read_row_q[port][offer_channel[port]];
      buffer_read_addr[port] = BufferAddrW'({offer_channel[port], read_row});
    end
  end

  // Fill the two write slots of each output; a fork takes the second slot of an output it held
  always_comb begin
    for (int unsigned port = 0; port < Ports; port++) begin
      select_next[port][0] = first[port] & (~stage_offered | stage_fork);
      select_next[port][1] = reserved[port] ? (holder[port] & stage_fork) :
          (second[port] & (~stage_offered | stage_fork));
    end
  end

  // Pass each slot's valid and channel to the output, which registers them
  always_comb begin
    for (int unsigned port = 0; port < Ports; port++) begin
      grant_valid[port][0] = |select_next[port][0];
      grant_valid[port][1] = |select_next[port][1];
      grant_channel[port] = '0;
      for (int unsigned source = 0; source < Ports; source++) begin
        grant_channel[port][0] |= offer_channel[source] & {ChannelW{select_next[port][0][source]}};
        grant_channel[port][1] |= offer_channel[source] & {ChannelW{select_next[port][1][source]}};
      end
    end
  end

  // Bound the flits that can land at each output from the requests, ahead of the arbiters, so
  // the room is prepared beside the allocation. A stage grant counts as landing, and an output
  // held by a stage counts its fork in every cycle, so the room can be short for a cycle.
  localparam int unsigned Leaves = 1 << $clog2(Ports);

  // Find two set bits with a balanced tree, which keeps the test shallow
  function automatic logic at_least_two(logic [Ports-1:0] bits);
    logic [Leaves-1:0] any;
    logic [Leaves-1:0] two;
    any = Leaves'(bits);
    two = '0;
    for (int unsigned width = Leaves / 2; width >= 1; width = width / 2) begin
      for (int unsigned index = 0; index < width; index++) begin
        two[index] = two[2*index] || two[2*index+1] || (any[2*index] && any[2*index+1]);
        any[index] = any[2*index] || any[2*index+1];
      end
    end
    return two[0];
  endfunction

  always_comb begin
    for (int unsigned port = 0; port < Ports; port++) begin
      logic [Channels-1:0][Ports-1:0] on_channel;
      for (int unsigned channel = 0; channel < Channels; channel++) begin
        for (int unsigned source = 0; source < Ports; source++) begin
          on_channel[channel][source] = request[port][source] &&
              ((Channels == 1) || (offer_channel[source] == ChannelW'(channel)));
        end
        if (reserved[port]) begin
          land_one[port][channel] = |on_channel[channel] || (channel == BulkChannel);
          land_two[port][channel] = |on_channel[channel] && (channel == BulkChannel);
        end else begin
          land_one[port][channel] = |on_channel[channel];
          land_two[port][channel] = at_least_two(on_channel[channel]);
        end
      end
      land_total[port][0] = |request[port] || reserved[port];
      land_total[port][1] = reserved[port] ? |request[port] : at_least_two(request[port]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      select_q       <= '0;
      in_credit_q    <= '0;
    end else begin
      select_q       <= select_next;
      in_credit_q    <= pop;
    end
  end

  assign in_credit_o = in_credit_q;

  // Cross the switch as an AND-OR of the one-hot selects, which maps to about half the cells of
  // a multiplexer tree on an encoded select
  always_comb begin
    for (int unsigned port = 0; port < Ports; port++) begin
      for (int unsigned slot = 0; slot < 2; slot++) begin
        write_flit[port][slot] = '0;
        for (int unsigned source = 0; source < Ports; source++) begin
          write_flit[port][slot] |= flit_t'(buffer_rdata[source] &
              {$bits(flit_t){select_q[port][slot][source]}});
        end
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
        .grant_valid_i  (grant_valid[port]),
        .grant_channel_i(grant_channel[port]),
        .land_one_i     (land_one[port]),
        .land_two_i     (land_two[port]),
        .land_total_i   (land_total[port]),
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
            if (eligible[port][channel] && (age_q[port][channel] != AgeMax) &&
                (stage_valid == '0)) begin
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
    inputs_granted = $countones(granted & ~stage_offered);
    grants_issued  = 0;
    for (int unsigned port = 0; port < Ports; port++) begin
      dest_single[port] = $onehot(in_dest_i[port]) || (Multicast && in_dest_i[port] != '0 &&
          in_channel_i[port] == ChannelW'(BulkChannel));
      output_grants[port] = $countones(select_next[port][0]) + $countones(select_next[port][1]);
      grants_issued += $countones((first[port] | second_kept[port]) & ~stage_offered);
    end
  end

  for (genvar port = 0; port < Ports; port++) begin : g_input_check
    dest_onehot_a :
    assert property (@(posedge clk) disable iff (!rst_n) in_valid_i[port] |-> dest_single[port]);
    channel_range_a :
    assert property (@(posedge clk) disable iff (!rst_n)
                     in_valid_i[port] |-> int'(in_channel_i[port]) < Channels);
    // A multicast head moving into its stage pops beside the input's one grant
    one_grant_per_input_a :
    assert property (@(posedge clk) disable iff (!rst_n)
                     $onehot0(pop[port] & ~(Channels'(stage_load[port]) << BulkChannel)));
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
    reserved_single_write_a :
    assert property (@(posedge clk) disable iff (!rst_n)
                     reserved[port] |-> (select_next[port][1] & ~holder[port]) == '0);
    grant_offered_a :
    assert property (@(posedge clk) disable iff (!rst_n)
                     ((first[port] | second[port]) & ~request[port]) == '0);
  end

  for (genvar port = 0; port < Ports; port++) begin : g_age_check
    bulk_age_a :
    assert property (@(posedge clk) disable iff (!rst_n)
                     bulk_age[port] == (stage_valid[port] ? stage_age[port] :
                                        age_q[port][BulkChannel]));
  end

  if (Multicast) begin : g_reserved_check
    for (genvar source = 0; source < Ports; source++) begin : g_source
      reserved_copy_a :
      assert property (@(posedge clk) disable iff (!rst_n)
                       g_mcast.request_reserved_q[source] == reserved);
    end
  end

  multicast_two_channels_a :
  assert property (@(posedge clk) !Multicast || Channels == 2);
  one_grant_per_input_total_a :
  assert property (@(posedge clk) disable iff (!rst_n) inputs_granted == grants_issued);
`endif

endmodule
