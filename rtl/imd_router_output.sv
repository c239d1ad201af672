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
    input  logic  [         1:0]               grant_valid_i,
    input  logic  [         1:0][ChannelW-1:0] grant_channel_i,
    input  flit_t [         1:0]               write_flit_i,
    // Bounds on the grants of this cycle for the room, one or two per channel and in total
    input  logic  [Channels-1:0]               land_one_i,
    input  logic  [Channels-1:0]               land_two_i,
    input  logic  [         1:0]               land_total_i,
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
  localparam int unsigned Banks = 2;
  localparam int unsigned Rows = Entries / Banks;
  localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;
  localparam int unsigned RowCountW = $clog2(Rows + 3);

  typedef logic [IndexW-1:0] index_t;

  logic   [ Entries-1:0]                free_q;
  logic   [   Banks-1:0][     Rows-1:0] bank_free;
  logic   [   Banks-1:0][     Rows-1:0] bank_first;
  logic   [   Banks-1:0][     RowW-1:0] bank_row;
  logic   [   Banks-1:0][RowCountW-1:0] bank_used_q;
  logic   [   Banks-1:0][RowCountW-1:0] bank_claimed;
  logic   [   Banks-1:0][RowCountW-1:0] bank_used_next;
  logic   [   Banks-1:0]                bank_fits_one;
  logic   [   Banks-1:0]                bank_fits_two;
  logic   [   Banks-1:0]                bank_lands_next;
  logic                                 primary_next;
  logic   [   Banks-1:0]                bank_write;
  logic   [   Banks-1:0]                bank_late;
  flit_t  [   Banks-1:0]                bank_wdata;
  logic   [   Banks-1:0][$bits(flit_t)-1:0] bank_rdata;
  logic   [   Banks-1:0]                bank_read;
  logic                                 primary;
  logic   [         1:0]                slot_bank;
  logic   [         1:0][Banks-1:0]     slot_lands;
  logic   [ Entries-1:0]                taken;
  logic   [ Entries-1:0]                released;
  index_t [         1:0]                slot_index;
  logic   [Channels-1:0][         1:0]  push;
  logic   [Channels-1:0][  CountW-1:0]  count;
  logic   [Channels-1:0][  ClaimW-1:0]  claimed;
  logic   [Channels-1:0][  ClaimW-1:0]  count_next;
  logic   [Channels-1:0][         2:0]  fits_next;
  logic   [         2:0]                banks_have_room;
  logic   [Channels-1:0]                room_q;
  logic   [         1:0]                write_valid_q;
  logic   [         1:0][ChannelW-1:0]  write_channel_q;
  logic   [Channels-1:0]                head_valid;
  index_t [Channels-1:0]                head_index;
  logic   [Channels-1:0]                credit;
  logic   [Channels-1:0]                ready;
  logic   [Channels-1:0]                send;
  logic   [ChannelW-1:0]                pick;
  logic                                 pick_valid;
  index_t                               send_index;
  logic                                 out_valid_q;
  logic   [ChannelW-1:0]                out_channel_q;
  logic                                 out_bank_q;
  logic                                 link_valid_q;
  logic   [ChannelW-1:0]                link_channel_q;
  flit_t                                link_flit_q;

  // Register the grants, which land in the next cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid_q   <= '0;
      write_channel_q <= '0;
    end else begin
      write_valid_q   <= grant_valid_i;
      write_channel_q <= grant_channel_i;
    end
  end

  // Split entries into two banks by the low index bit
  always_comb begin
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      for (int unsigned row = 0; row < Rows; row++) begin
        bank_free[bank][row] = free_q[Banks*row+bank];
      end
    end
  end

  // Find the lowest free row of each bank
  always_comb begin
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      logic [Rows-1:0] below;
      below = bank_free[bank] << 1;
      for (int unsigned step = 1; step < Rows; step = step * 2) begin
        below = below | (below << step);
      end
      bank_first[bank] = bank_free[bank] & ~below;
      bank_row[bank] = '0;
      for (int unsigned row = 0; row < Rows; row++) begin
        bank_row[bank] |= RowW'(row) & {RowW{bank_first[bank][row]}};
      end
    end
  end

  // Send a lone flit to the emptier bank and a pair to both banks
  assign primary = (bank_used_q[0] > bank_used_q[1]);
  assign slot_bank[0] = primary;
  assign slot_bank[1] = write_valid_q[0] ? !primary : primary;

  always_comb begin
    for (int unsigned slot = 0; slot < 2; slot++) begin
      slot_index[slot] = {bank_row[slot_bank[slot]], slot_bank[slot]};
      slot_lands[slot] = '0;
      slot_lands[slot][slot_bank[slot]] = write_valid_q[slot];
    end
  end

  // Hold flits in two one-write RAMs, so two flits can land in one cycle
  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
    assign bank_late[bank] = slot_lands[1][bank];
    assign bank_write[bank] = slot_lands[0][bank] || slot_lands[1][bank];
    assign bank_wdata[bank] = bank_late[bank] ? write_flit_i[1] : write_flit_i[0];
    assign bank_read[bank] = pick_valid && (send_index[0] == 1'(bank));

    imd_sram_1r1w #(
        .Depth(Rows),
        .Width($bits(flit_t))
    ) u_pool (
        .clk         (clk),
        .read_i      (bank_read[bank]),
        .read_addr_i (send_index[IndexW-1:1]),
        .rdata_o     (bank_rdata[bank]),
        .write_i     (bank_write[bank]),
        .write_addr_i(bank_row[bank]),
        .wdata_i     (bank_wdata[bank])
    );
  end

  // Track free entries
  always_comb begin
    taken = '0;
    for (int unsigned slot = 0; slot < 2; slot++) begin
      if (write_valid_q[slot]) begin
        taken[slot_index[slot]] = 1'b1;
      end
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
        push[channel][slot] = write_valid_q[slot] && (write_channel_q[slot] == ChannelW'(channel));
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

  // Count entries in use per bank
  always_comb begin
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      bank_claimed[bank] = bank_used_q[bank] + RowCountW'(slot_lands[0][bank]) +
          RowCountW'(slot_lands[1][bank]);
      bank_used_next[bank] = bank_claimed[bank] - RowCountW'(bank_read[bank]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_used_q <= '0;
    end else begin
      bank_used_q <= bank_used_next;
    end
  end

  // Offer room only while the channel can take two more flits and each bank one more, because
  // both grant slots may pick one channel and a pair lands in both banks. The room of the next
  // cycle is prepared from the next counts for each number of grants landing, and the grants of
  // this cycle pick one at the end, which keeps the room computation off the allocation path.
  // The bounds on this cycle's grants pick the room, so it can be short for a cycle when fewer
  // flits land than the bounds allow.
  always_comb begin
    primary_next = (bank_used_next[0] > bank_used_next[1]);
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      bank_fits_one[bank] = (bank_used_next[bank] < RowCountW'(Rows));
      bank_fits_two[bank] = (bank_used_next[bank] + 1'b1 < RowCountW'(Rows));
    end
    for (int unsigned landing = 0; landing <= 2; landing++) begin
      banks_have_room[landing] = 1'b1;
      for (int unsigned bank = 0; bank < Banks; bank++) begin
        bank_lands_next[bank] = (primary_next == 1'(bank)) ? (landing > 0) : (landing == 2);
        banks_have_room[landing] &= bank_lands_next[bank] ? bank_fits_two[bank] :
            bank_fits_one[bank];
      end
    end
    for (int unsigned channel = 0; channel < Channels; channel++) begin
      count_next[channel] = claimed[channel] - ClaimW'(send[channel]);
      for (int unsigned landing = 0; landing <= 2; landing++) begin
        fits_next[channel][landing] = (count_next[channel] + ClaimW'(landing + 2) <=
            ClaimW'(ChannelLimit));
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      room_q <= '1;
    end else begin
      for (int unsigned channel = 0; channel < Channels; channel++) begin
        room_q[channel] <= (land_two_i[channel] ? fits_next[channel][2] :
                            land_one_i[channel] ? fits_next[channel][1] : fits_next[channel][0]) &&
            (land_total_i[1] ? banks_have_room[2] :
             land_total_i[0] ? banks_have_room[1] : banks_have_room[0]);
      end
    end
  end

  assign room_o = room_q;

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

  // Read the picked flit, then register it for the link, because the RAM output arrives too
  // late in the cycle to leave the unit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q    <= 1'b0;
      out_channel_q  <= '0;
      out_bank_q     <= 1'b0;
      link_valid_q   <= 1'b0;
      link_channel_q <= '0;
    end else begin
      out_valid_q    <= pick_valid;
      out_channel_q  <= pick;
      link_valid_q   <= out_valid_q;
      link_channel_q <= out_channel_q;
      if (pick_valid) begin
        out_bank_q <= send_index[0];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (out_valid_q) begin
      link_flit_q <= flit_t'(bank_rdata[out_bank_q]);
    end
  end

  assign out_valid_o = link_valid_q;
  assign out_channel_o = link_channel_q;
  assign out_flit_o = link_flit_q;

`ifndef SYNTHESIS
  int entries_in_use;
  int queued;
  int banked;
  logic [Channels-1:0] room_now;
  logic                land_exact_q;
  int                  landed         [Channels];
  int                  bound          [Channels];
  int                  landed_total;
  int                  bound_total;
  logic                land_covered;
  logic                land_exact;

  // Compare the bounds with the grants, and note the cycles whose room they prepared exactly
  always_comb begin
    land_covered = 1'b1;
    land_exact = 1'b1;
    landed_total = int'(grant_valid_i[0]) + int'(grant_valid_i[1]);
    bound_total = land_total_i[1] ? 2 : int'(land_total_i[0]);
    for (int unsigned channel = 0; channel < Channels; channel++) begin
      landed[channel] = 0;
      for (int unsigned slot = 0; slot < 2; slot++) begin
        if (grant_valid_i[slot] && grant_channel_i[slot] == ChannelW'(channel)) begin
          landed[channel]++;
        end
      end
      bound[channel] = land_two_i[channel] ? 2 : int'(land_one_i[channel]);
      land_covered &= landed[channel] <= bound[channel];
      land_exact &= landed[channel] == bound[channel];
    end
    land_covered &= landed_total <= bound_total;
    land_exact &= landed_total == bound_total;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      land_exact_q <= 1'b1;
    end else begin
      land_exact_q <= land_exact;
    end
  end

  // Work the room out again from the present state, which the prepared room must match
  always_comb begin
    for (int unsigned channel = 0; channel < Channels; channel++) begin
      room_now[channel] = (claimed[channel] + ClaimW'(2) <= ClaimW'(ChannelLimit)) &&
          (bank_claimed[0] < RowCountW'(Rows)) && (bank_claimed[1] < RowCountW'(Rows));
    end
  end

  always_comb begin
    entries_in_use = $countones(~free_q);
    banked = int'(bank_used_q[0]) + int'(bank_used_q[1]);
    queued = 0;
    for (int unsigned channel = 0; channel < Channels; channel++) begin
      queued += int'(count[channel]);
    end
  end

  even_entries_a :
  assert property (@(posedge clk) (Entries % Banks) == 0);
  room_safe_a :
  assert property (@(posedge clk) disable iff (!rst_n) (room_q & ~room_now) == '0);
  room_exact_a :
  assert property (@(posedge clk) disable iff (!rst_n) land_exact_q |-> room_q == room_now);
  land_covers_a :
  assert property (@(posedge clk) disable iff (!rst_n) land_covered);
  send_onehot_a :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(send));
  send_ready_a :
  assert property (@(posedge clk) disable iff (!rst_n) (send & ~ready) == '0);
  work_conserving_a :
  assert property (@(posedge clk) disable iff (!rst_n) |ready |-> |send);
  entries_counted_a :
  assert property (@(posedge clk) disable iff (!rst_n) entries_in_use == banked);
  channels_counted_a :
  assert property (@(posedge clk) disable iff (!rst_n) queued == banked);
  pair_splits_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   &write_valid_q |-> (slot_lands[0] & slot_lands[1]) == '0);
  for (genvar slot = 0; slot < 2; slot++) begin : g_slot_check
    write_free_a :
    assert property (@(posedge clk) disable iff (!rst_n)
                     write_valid_q[slot] |-> free_q[slot_index[slot]]);
    channel_range_a :
    assert property (@(posedge clk) disable iff (!rst_n)
                     write_valid_q[slot] |-> int'(write_channel_q[slot]) < Channels);
  end
  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank_check
    bank_bound_a :
    assert property (@(posedge clk) disable iff (!rst_n) int'(bank_used_q[bank]) <= int'(Rows));
  end
  send_used_a :
  assert property (@(posedge clk) disable iff (!rst_n) pick_valid |-> !free_q[send_index]);
  for (genvar channel = 0; channel < Channels; channel++) begin : g_queue_check
    claimed_bound_a :
    assert property (@(posedge clk) disable iff (!rst_n)
                     int'(claimed[channel]) <= int'(ChannelLimit));
  end
`endif

endmodule
