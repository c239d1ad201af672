// Router output port

module imd_router_output #(
    parameter  int unsigned Channels   = 2,
    parameter  int unsigned OutCredits = 8,
    parameter  int unsigned Entries    = 28,
    parameter  int unsigned Reserve    = 4,
    parameter  type         flit_t     = logic,
    localparam int unsigned ChannelW   = (Channels > 1) ? $clog2(Channels) : 1
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic  [         1:0]               write_valid_i,
    input  logic  [         1:0][ChannelW-1:0] write_channel_i,
    input  flit_t [         1:0]               write_flit_i,
    output logic  [Channels-1:0]               room_o,
    output logic                               out_valid_o,
    output logic  [ChannelW-1:0]               out_channel_o,
    output flit_t                              out_flit_o,
    input  logic  [Channels-1:0]               out_credit_i
);

  localparam int unsigned ChannelLimit = (Channels > 1) ? Entries - Reserve : Entries;
  localparam int unsigned IndexW = $clog2(Entries);
  localparam int unsigned CountW = $clog2(ChannelLimit + 1);
  localparam int unsigned ClaimW = $clog2(Entries + 5);
  localparam int unsigned UsedW = $clog2(Entries + 1);

  typedef logic [IndexW-1:0] index_t;

  flit_t  [ Entries-1:0]              pool_q;
  logic   [ Entries-1:0]              free_q;
  logic   [ Entries-1:0]              below;
  logic   [ Entries-1:0]              first_hot;
  logic   [ Entries-1:0]              second_hot;
  logic   [         1:0][Entries-1:0] slot_hot;
  logic   [ Entries-1:0]              taken;
  logic   [ Entries-1:0]              released;
  index_t [         1:0]              slot_index;
  logic   [Channels-1:0][        1:0] push;
  logic   [Channels-1:0][ CountW-1:0] count;
  logic   [Channels-1:0][ ClaimW-1:0] claimed;
  logic   [  ClaimW-1:0]              claimed_total;
  logic   [   UsedW-1:0]              used_q;
  logic   [Channels-1:0]              head_valid;
  index_t [Channels-1:0]              head_index;
  logic   [Channels-1:0]              credit;
  logic   [Channels-1:0]              ready;
  logic   [Channels-1:0]              send;
  logic   [ChannelW-1:0]              pick;
  logic                               pick_valid;
  index_t                             send_index;
  logic                               out_valid_q;
  logic   [ChannelW-1:0]              out_channel_q;
  flit_t                              out_flit_q;

  // Find the two lowest free entries
  always_comb begin
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      below = (Entries'(1) << entry) - 1'b1;
      first_hot[entry] = free_q[entry] && ((free_q & below) == '0);
    end
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      below = (Entries'(1) << entry) - 1'b1;
      second_hot[entry] = free_q[entry] && !first_hot[entry] &&
          ((free_q & ~first_hot & below) == '0);
    end
  end

  assign slot_hot[0] = first_hot;
  assign slot_hot[1] = write_valid_i[0] ? second_hot : first_hot;

  always_comb begin
    for (int unsigned slot = 0; slot < 2; slot++) begin
      slot_index[slot] = '0;
      for (int unsigned entry = 0; entry < Entries; entry++) begin
        slot_index[slot] |= index_t'(entry) & {IndexW{slot_hot[slot][entry]}};
      end
    end
  end

  // Hold flits in registers, not a RAM, because two can land in one cycle
  for (genvar entry = 0; entry < Entries; entry++) begin : g_entry
    always_ff @(posedge clk) begin
      if (write_valid_i[1] && slot_hot[1][entry]) begin
        pool_q[entry] <= write_flit_i[1];
      end else if (write_valid_i[0] && slot_hot[0][entry]) begin
        pool_q[entry] <= write_flit_i[0];
      end
    end
  end

  // Track free entries
  always_comb begin
    taken = '0;
    for (int unsigned slot = 0; slot < 2; slot++) begin
      taken |= slot_hot[slot] & {Entries{write_valid_i[slot]}};
    end
    released = '0;
    released[send_index] = pick_valid;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_q <= '1;
    end else begin
      free_q <= (free_q & ~taken) | released;
    end
  end

  // Queue entry numbers and hold credit per channel
  for (genvar channel = 0; channel < Channels; channel++) begin : g_channel
    always_comb begin
      for (int unsigned slot = 0; slot < 2; slot++) begin
        push[channel][slot] = write_valid_i[slot] && (write_channel_i[slot] == ChannelW'(channel));
      end
    end

    imd_router_queue #(
        .entry_t(index_t),
        .Depth  (ChannelLimit)
    ) u_queue (
        .clk         (clk),
        .rst_n       (rst_n),
        .push_i      (push[channel]),
        .push_data_i (slot_index),
        .pop_i       (send[channel]),
        .head_valid_o(head_valid[channel]),
        .head_o      (head_index[channel]),
        .count_o     (count[channel])
    );

    imd_credit #(
        .Credits(OutCredits)
    ) u_credit (
        .clk        (clk),
        .rst_n      (rst_n),
        .take_i     (send[channel]),
        .return_i   (out_credit_i[channel]),
        .available_o(credit[channel])
    );

    assign claimed[channel] = ClaimW'(count[channel]) + ClaimW'(push[channel][0]) +
        ClaimW'(push[channel][1]);
    assign ready[channel] = head_valid[channel] && credit[channel];
  end

  // Offer room only for two more flits, because both grant slots may pick one channel
  always_comb begin
    claimed_total = ClaimW'(used_q) + ClaimW'(write_valid_i[0]) + ClaimW'(write_valid_i[1]);
    for (int unsigned channel = 0; channel < Channels; channel++) begin
      room_o[channel] = (claimed[channel] + ClaimW'(2) <= ClaimW'(ChannelLimit)) &&
          (claimed_total + ClaimW'(2) <= ClaimW'(Entries));
    end
  end

  // Count entries in use
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used_q <= '0;
    end else begin
      used_q <= used_q + UsedW'(write_valid_i[0]) + UsedW'(write_valid_i[1]) - UsedW'(pick_valid);
    end
  end

  // Pick one channel to drain, rotating
  if (Channels == 1) begin : g_single
    assign pick = '0;
    assign pick_valid = ready[0];
  end else begin : g_rotate
    logic rotate_q;

    assign pick = (ready[rotate_q] || !ready[!rotate_q]) ? rotate_q : !rotate_q;
    assign pick_valid = |ready;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rotate_q <= 1'b0;
      end else if (pick_valid) begin
        rotate_q <= !pick;
      end
    end
  end

  always_comb begin
    send = '0;
    send[pick] = pick_valid;
  end

  assign send_index = head_index[pick];

  // Register the link
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q   <= 1'b0;
      out_channel_q <= '0;
    end else begin
      out_valid_q   <= pick_valid;
      out_channel_q <= pick;
    end
  end

  always_ff @(posedge clk) begin
    if (pick_valid) begin
      out_flit_q <= pool_q[send_index];
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_channel_o = out_channel_q;
  assign out_flit_o = out_flit_q;

`ifndef SYNTHESIS
  int entries_in_use;
  int queued;

  always_comb begin
    entries_in_use = $countones(~free_q);
    queued = 0;
    for (int unsigned channel = 0; channel < Channels; channel++) begin
      queued += int'(count[channel]);
    end
  end

  send_onehot_a :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(send));
  send_ready_a :
  assert property (@(posedge clk) disable iff (!rst_n) (send & ~ready) == '0);
  work_conserving_a :
  assert property (@(posedge clk) disable iff (!rst_n) |ready |-> |send);
  claimed_total_a :
  assert property (@(posedge clk) disable iff (!rst_n) int'(claimed_total) <= int'(Entries));
  entries_counted_a :
  assert property (@(posedge clk) disable iff (!rst_n) entries_in_use == int'(used_q));
  channels_counted_a :
  assert property (@(posedge clk) disable iff (!rst_n) queued == int'(used_q));
  slot_onehot_a :
  assert property (@(posedge clk) disable iff (!rst_n) write_valid_i[0] |-> $onehot(slot_hot[0]));
  write_free_a :
  assert property (@(posedge clk) disable iff (!rst_n) write_valid_i[0] |-> free_q[slot_index[0]]);
  write_second_free_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   write_valid_i[1] |-> free_q[slot_index[1]] &&
                   (!write_valid_i[0] || (slot_index[1] != slot_index[0])));
  send_used_a :
  assert property (@(posedge clk) disable iff (!rst_n) pick_valid |-> !free_q[send_index]);
  for (genvar channel = 0; channel < Channels; channel++) begin : g_queue_check
    claimed_bound_a :
    assert property (@(posedge clk) disable iff (!rst_n)
                     int'(claimed[channel]) <= int'(ChannelLimit));
  end
  for (genvar slot = 0; slot < 2; slot++) begin : g_slot_check
    channel_range_a :
    assert property (@(posedge clk) disable iff (!rst_n)
                     write_valid_i[slot] |-> int'(write_channel_i[slot]) < Channels);
  end
`endif

endmodule
