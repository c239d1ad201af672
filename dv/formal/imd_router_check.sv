// Router properties

module imd_router_check #(
    parameter  int unsigned Ports      = 4,
    parameter  int unsigned Channels   = 2,
    parameter  int unsigned InDepth    = 8,
    parameter  int unsigned OutCredits = 8,
    parameter  type         flit_t     = logic,
    parameter  int unsigned Bound      = 24,
    parameter  bit          Multicast  = 1'b0,
    localparam int unsigned ChannelW   = (Channels > 1) ? $clog2(Channels) : 1
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            pick_i,
    input logic                            eager_i,
    input logic  [Ports-1:0]               in_valid_i,
    input logic  [Ports-1:0][ChannelW-1:0] in_channel_i,
    input logic  [Ports-1:0][   Ports-1:0] in_dest_i,
    input flit_t [Ports-1:0]               in_flit_i,
    input logic  [Ports-1:0][Channels-1:0] in_credit_o,
    input logic  [Ports-1:0]               out_valid_o,
    input logic  [Ports-1:0][ChannelW-1:0] out_channel_o,
    input flit_t [Ports-1:0]               out_flit_o,
    input logic  [Ports-1:0][Channels-1:0] out_credit_i
);

  localparam int unsigned PortW = (Ports > 1) ? $clog2(Ports) : 1;
  localparam int unsigned CreditW = $clog2(InDepth + 1);
  localparam int unsigned HeldW = $clog2(OutCredits + 1);
  localparam int unsigned AgeW = $clog2(Bound + 2);

  // Two flits of one stream, the second sent after the first
  typedef struct packed {
    logic                sent;
    logic                left;
    logic [PortW-1:0]    source;
    logic [ChannelW-1:0] channel;
    logic [Ports-1:0]    dest;
    flit_t               flit;
    logic [AgeW-1:0]     age;
  } track_t;

  track_t                                first_q;
  track_t                                second_q;
  logic   [Ports-1:0][Channels-1:0][CreditW-1:0] source_credit_q;
  logic   [Ports-1:0][Channels-1:0][  HeldW-1:0] target_held_q;
  logic   [Ports-1:0][Channels-1:0]              delivered;
  logic   [Ports-1:0]                            first_out;
  logic   [Ports-1:0]                            second_out;
  logic                                          take_first;
  logic                                          take_second;
  logic   [PortW-1:0]                            pick_source;
  logic                                          pick_valid;

  // Pick the lowest valid input as the candidate of this cycle
  always_comb begin
    pick_valid  = 1'b0;
    pick_source = '0;
    for (int port = Ports - 1; port >= 0; port--) begin
      if (in_valid_i[port]) begin
        pick_valid  = 1'b1;
        pick_source = PortW'(port);
      end
    end
  end

  assign take_first = pick_i && pick_valid && !first_q.sent;
  assign take_second = pick_i && first_q.sent && !second_q.sent &&
      in_valid_i[first_q.source] && (in_channel_i[first_q.source] == first_q.channel) &&
      (in_dest_i[first_q.source] == first_q.dest);

  // Find the tracked flits at the outputs
  always_comb begin
    for (int port = 0; port < Ports; port++) begin
      first_out[port] = first_q.sent && out_valid_o[port] && (out_flit_o[port] == first_q.flit);
      second_out[port] = second_q.sent && out_valid_o[port] &&
          (out_flit_o[port] == second_q.flit);
      for (int channel = 0; channel < Channels; channel++) begin
        delivered[port][channel] = out_valid_o[port] &&
            ((Channels == 1) || (out_channel_o[port] == ChannelW'(channel)));
      end
    end
  end

  // Follow the tracked flits and both sides of every credit loop
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_q         <= '0;
      second_q        <= '0;
      source_credit_q <= {(Ports * Channels) {CreditW'(InDepth)}};
      target_held_q   <= '0;
    end else begin
      if (take_first) begin
        first_q.sent    <= 1'b1;
        first_q.source  <= pick_source;
        first_q.channel <= in_channel_i[pick_source];
        first_q.dest    <= in_dest_i[pick_source];
        first_q.flit    <= in_flit_i[pick_source];
      end
      if (take_second) begin
        second_q.sent    <= 1'b1;
        second_q.source  <= first_q.source;
        second_q.channel <= first_q.channel;
        second_q.dest    <= first_q.dest;
        second_q.flit    <= in_flit_i[first_q.source];
      end
      if (first_out != '0) begin
        first_q.left <= 1'b1;
      end
      if (second_out != '0) begin
        second_q.left <= 1'b1;
      end
      if (first_q.sent && !first_q.left && first_q.age != '1) begin
        first_q.age <= first_q.age + 1'b1;
      end
      for (int port = 0; port < Ports; port++) begin
        for (int channel = 0; channel < Channels; channel++) begin
          source_credit_q[port][channel] <= source_credit_q[port][channel] +
              CreditW'(in_credit_o[port][channel]) -
              CreditW'(in_valid_i[port] &&
                       ((Channels == 1) || (in_channel_i[port] == ChannelW'(channel))));
          target_held_q[port][channel] <= target_held_q[port][channel] +
              HeldW'(delivered[port][channel]) - HeldW'(out_credit_i[port][channel]);
        end
      end
    end
  end

  // Rules of the sources, the targets and the tracked flits
  logic sources_legal;
  logic targets_legal;
  logic targets_eager;
  logic flits_distinct;

  always_comb begin
    sources_legal = 1'b1;
    targets_legal = 1'b1;
    targets_eager = 1'b1;
    flits_distinct = 1'b1;
    for (int port = 0; port < Ports; port++) begin
      if (in_valid_i[port]) begin
        if ($countones(in_dest_i[port]) != 1 || int'(in_channel_i[port]) >= Channels ||
            source_credit_q[port][in_channel_i[port]] == '0) begin
          sources_legal = 1'b0;
        end
        if ((first_q.sent && in_flit_i[port] == first_q.flit) ||
            (second_q.sent && in_flit_i[port] == second_q.flit) ||
            (take_second && port != int'(first_q.source) &&
             in_flit_i[port] == in_flit_i[first_q.source]) ||
            (take_first && port != int'(pick_source) &&
             in_flit_i[port] == in_flit_i[pick_source])) begin
          flits_distinct = 1'b0;
        end
      end
      for (int channel = 0; channel < Channels; channel++) begin
        if (out_credit_i[port][channel] && target_held_q[port][channel] == '0) begin
          targets_legal = 1'b0;
        end
        if (out_credit_i[port][channel] != (target_held_q[port][channel] != '0)) begin
          targets_eager = 1'b0;
        end
      end
    end
  end

  // Results at the outputs
  logic tracked_where;
  logic tracked_once;
  logic tracked_order;
  logic tracked_bound;

  always_comb begin
    tracked_where = 1'b1;
    for (int port = 0; port < Ports; port++) begin
      if ((first_out[port] || second_out[port]) &&
          (!first_q.dest[port] || out_channel_o[port] != first_q.channel)) begin
        tracked_where = 1'b0;
      end
    end
  end

  assign tracked_once = !(first_q.left && first_out != '0) && !(second_q.left && second_out != '0) &&
      $countones(first_out) <= 1 && $countones(second_out) <= 1;
  assign tracked_order = !(second_out != '0 && !first_q.left);
  assign tracked_bound = int'(first_q.age) <= Bound;

`ifdef FORMAL
  logic eager_q;
  logic eager_held = 1'b0;

  // Choose once whether the targets free every entry at once
  always_ff @(posedge clk) begin
    eager_held <= 1'b1;
    eager_q    <= eager_i;
  end

  always_comb begin
    if (eager_held) begin
      assume (eager_i == eager_q);
    end
    if (rst_n) begin
      assume (sources_legal);
      assume (targets_legal);
      assume (flits_distinct);
      assume (!eager_i || targets_eager);
    end
  end

  tracked_where_f :
  assert property (@(posedge clk) !rst_n || tracked_where);
  tracked_once_f :
  assert property (@(posedge clk) !rst_n || tracked_once);
  tracked_order_f :
  assert property (@(posedge clk) !rst_n || tracked_order);
  tracked_bound_f :
  assert property (@(posedge clk) !rst_n || !eager_i || tracked_bound);
`else
  // Leave multicast routers to their own testbench scoreboard
  if (!Multicast) begin : g_sim
  sources_legal_m :
  assert property (@(posedge clk) disable iff (!rst_n) sources_legal);
  targets_legal_m :
  assert property (@(posedge clk) disable iff (!rst_n) targets_legal);

  tracked_where_a :
  assert property (@(posedge clk) disable iff (!rst_n) |(first_out | second_out) |-> tracked_where);
  tracked_once_a :
  assert property (@(posedge clk) disable iff (!rst_n) first_q.left |-> first_out == '0);
  tracked_order_a :
  assert property (@(posedge clk) disable iff (!rst_n) second_out != '0 |-> first_q.left);
  tracked_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   take_first && eager_i |-> ##[1:Bound] (first_out != '0));
  end
`endif

endmodule
