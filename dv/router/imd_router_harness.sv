// Router test harness

module imd_router_harness #(
    parameter  int unsigned Ports      = 4,
    parameter  int unsigned Channels   = 2,
    parameter  int unsigned InDepth    = imd_pkg::RouterInDepth,
    parameter  int unsigned OutCredits = imd_pkg::TargetQueueDepth,
    parameter  type         flit_t     = logic                                 [63:0],
    parameter  int unsigned Seed       = 1,
    parameter  bit          Throughput = 1'b0,
    parameter  bit          Multicast  = 1'b0,
    localparam int unsigned ChannelW   = (Channels > 1) ? $clog2(Channels) : 1
) (
    input  logic clk,
    output bit   done,
    output bit   failed
);

  localparam int unsigned FlitW = $bits(flit_t);
  localparam int unsigned SourceW = 5;
  localparam int unsigned SequenceW = 24;
  localparam int unsigned StampW = 20;
  localparam int unsigned Streams = Ports * Ports * Channels;
  localparam int unsigned BurstFlits = 4;
  localparam int unsigned MeasureWarmup = 500;
  localparam int unsigned MeasureCycles = 10000;
  localparam real UniformTarget = 0.75;
  localparam real PermutationTarget = 0.90;
  localparam int unsigned WaitBound = (Ports * Channels) / 2;

  typedef enum int {
    PatternRandom,
    PatternBurst,
    PatternPermutation
  } pattern_e;

  // Router ports
  logic                            rst_n;
  logic  [Ports-1:0]               in_valid;
  logic  [Ports-1:0][ChannelW-1:0] in_channel;
  logic  [Ports-1:0][   Ports-1:0] in_dest;
  flit_t [Ports-1:0]               in_flit;
  logic  [Ports-1:0][Channels-1:0] in_credit;
  logic  [Ports-1:0]               out_valid;
  logic  [Ports-1:0][ChannelW-1:0] out_channel;
  flit_t [Ports-1:0]               out_flit;
  logic  [Ports-1:0][Channels-1:0] out_credit;

  imd_router #(
      .Ports     (Ports),
      .Channels  (Channels),
      .InDepth   (InDepth),
      .OutCredits(OutCredits),
      .flit_t    (flit_t),
      .Multicast (Multicast)
  ) u_router (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid_i   (in_valid),
      .in_channel_i (in_channel),
      .in_dest_i    (in_dest),
      .in_flit_i    (in_flit),
      .in_credit_o  (in_credit),
      .out_valid_o  (out_valid),
      .out_channel_o(out_channel),
      .out_flit_o   (out_flit),
      .out_credit_i (out_credit)
  );

  // Stimulus and model state
  logic            [     31:0] random_state;
  logic            [FlitW-1:0] expected         [Streams] [       $];
  int                          source_credit    [  Ports] [Channels];
  int                          occupancy        [  Ports] [Channels];
  int                          stall            [  Ports];
  int unsigned                 sequence_number  [  Ports];
  int unsigned                 burst_dest       [  Ports];
  int unsigned                 burst_left       [  Ports];
  int unsigned                 permutation      [  Ports];
  bit                          injecting;
  int unsigned                 inject_percent;
  int unsigned                 release_percent;
  int unsigned                 stall_percent;
  int unsigned                 multicast_percent;
  longint unsigned             multicasts;
  bit                          consume_all;
  pattern_e                    pattern;
  int unsigned                 errors;
  longint unsigned             sent;
  longint unsigned             received;
  longint unsigned             discarded;
  longint unsigned             window_flits;
  bit                          counting;
  int unsigned                 cycle;
  int                          shortest_latency;
  int unsigned                 saturated_before;
  logic            [Ports-1:0] directed_mask    [  Ports];
  int unsigned                 directed_sequence[  Ports];
  bit                          credit_hold      [  Ports];
  int unsigned                 credit_pulses    [  Ports];
  bit                          watching;
  int unsigned                 watch_port;
  int unsigned                 watch_source     [       $];
  int unsigned                 watch_sequence   [       $];

  // Draw the next pseudo-random number
  function automatic logic [31:0] draw();
    logic [31:0] value;
    value = random_state;
    value ^= value << 13;
    value ^= value >> 17;
    value ^= value << 5;
    random_state = value;
    return value;
  endfunction

  function automatic int unsigned draw_below(int unsigned limit);
    return draw() % limit;
  endfunction

  function automatic int unsigned stream(int unsigned source, int unsigned dest,
                                         int unsigned channel);
    return (source * Ports + dest) * Channels + channel;
  endfunction

  // Report a mismatch, printing only the first few
  task automatic fail(string message);
    errors++;
    if (errors <= 10) begin
      $display("[router %0dx%0d] ERROR at %0t: %s", Ports, Channels, $time, message);
    end
  endtask

  // Clear the models, as a reset of every source and target would
  task automatic clear_models();
    for (int unsigned index = 0; index < Streams; index++) begin
      expected[index].delete();
    end
    for (int unsigned port = 0; port < Ports; port++) begin
      for (int unsigned channel = 0; channel < Channels; channel++) begin
        source_credit[port][channel] = InDepth;
        occupancy[port][channel] = 0;
      end
      stall[port] = 0;
      burst_left[port] = 0;
      directed_mask[port] = '0;
      credit_hold[port] = 1'b0;
      credit_pulses[port] = 0;
    end
  endtask

  // Pick a destination for the next flit of one source
  function automatic int unsigned next_dest(int unsigned source);
    int unsigned dest;
    case (pattern)
      PatternPermutation: dest = permutation[source];
      PatternBurst: begin
        if (burst_left[source] == 0) begin
          dest = draw_below(Ports - 1);
          if (dest >= source) begin
            dest++;
          end
          burst_dest[source] = dest;
          burst_left[source] = BurstFlits;
        end
        dest = burst_dest[source];
        burst_left[source]--;
      end
      default: dest = draw_below(Ports);
    endcase
    return dest;
  endfunction

  // Offer one flit on one input, if the source holds a credit
  task automatic offer(int unsigned source, bit force_offer);
    int unsigned              channel;
    int unsigned              dest;
    logic        [ Ports-1:0] mask;
    bit                       skip;
    logic        [FlitW+31:0] filler;
    logic        [ FlitW-1:0] bits;

    // Send a directed bulk flit as soon as the source holds a credit
    if (directed_mask[source] != '0) begin
      channel = Channels - 1;
      if (source_credit[source][channel] == 0) begin
        in_valid[source] <= 1'b0;
        return;
      end
      mask = directed_mask[source];
      directed_mask[source] = '0;
      directed_sequence[source] = sequence_number[source];
      if ($countones(mask) > 1) begin
        multicasts++;
      end
    end else begin
      if (Channels > 1 && pattern == PatternRandom) begin
        channel = draw_below(Channels);
        if (source_credit[source][channel] == 0) begin
          channel = Channels - 1 - channel;
        end
      end else begin
        channel = 0;
      end
      skip = !force_offer && (!injecting || draw_below(100) >= inject_percent);
      if (source_credit[source][channel] == 0 || skip) begin
        in_valid[source] <= 1'b0;
        return;
      end
      dest = next_dest(source);
      mask = Ports'(1) << dest;
      if (Multicast && channel == 1 && draw_below(100) < multicast_percent) begin
        mask = Ports'(draw()) | (Ports'(1) << dest) | (Ports'(1) << ((dest + 1) % Ports));
        multicasts++;
      end
    end
    for (int unsigned word = 0; word < FlitW; word += 32) begin
      filler[word+:32] = draw();
    end
    bits = filler[FlitW-1:0];
    bits[SourceW-1:0] = SourceW'(source);
    bits[SourceW+:SequenceW] = SequenceW'(sequence_number[source]);
    bits[SourceW+SequenceW+:StampW] = StampW'(cycle);
    sequence_number[source]++;

    // Expect one copy on every output of the mask
    for (int unsigned port = 0; port < Ports; port++) begin
      if (mask[port]) begin
        expected[stream(source, port, channel)].push_back(bits);
        sent++;
      end
    end
    source_credit[source][channel]--;

    in_valid[source] <= 1'b1;
    in_channel[source] <= ChannelW'(channel);
    in_dest[source] <= mask;
    in_flit[source] <= flit_t'(bits);
  endtask

  // Check every flit that leaves the router
  task automatic check_outputs();
    for (int unsigned port = 0; port < Ports; port++) begin
      int unsigned             channel;
      int unsigned             source;
      int unsigned             index;
      int                      latency;
      logic        [FlitW-1:0] bits;

      if (!out_valid[port]) begin
        continue;
      end
      channel = int'(out_channel[port]);
      bits = FlitW'(out_flit[port]);
      source = int'(bits[SourceW-1:0]);
      received++;
      latency = int'(StampW'(cycle - 1) - bits[SourceW+SequenceW+:StampW]);
      if (latency < shortest_latency) begin
        shortest_latency = latency;
      end
      if (counting) begin
        window_flits++;
      end
      if (channel >= Channels) begin
        fail($sformatf("output %0d: channel %0d out of range", port, channel));
        continue;
      end
      if (occupancy[port][channel] >= int'(OutCredits)) begin
        fail($sformatf("output %0d channel %0d: flit sent without credit", port, channel));
      end
      occupancy[port][channel]++;
      if (source >= Ports) begin
        fail($sformatf("output %0d: flit from unknown source %0d", port, source));
        continue;
      end
      if (watching && port == watch_port) begin
        watch_source.push_back(source);
        watch_sequence.push_back(int'(bits[SourceW+:SequenceW]));
      end
      index = stream(source, port, channel);
      if (expected[index].size() == 0) begin
        fail($sformatf(
             "output %0d channel %0d: unexpected flit from source %0d (sequence %0d)",
             port,
             channel,
             source,
             bits[SourceW+:SequenceW]
             ));
      end else if (expected[index][0] != bits) begin
        fail($sformatf(
             "output %0d channel %0d: source %0d sent sequence %0d, got sequence %0d",
             port,
             channel,
             source,
             expected[index][0][SourceW+:SequenceW],
             bits[SourceW+:SequenceW]
             ));
        void'(expected[index].pop_front());
      end else begin
        void'(expected[index].pop_front());
      end
    end
  endtask

  // Collect input credits at the sources
  task automatic collect_credits();
    for (int unsigned port = 0; port < Ports; port++) begin
      for (int unsigned channel = 0; channel < Channels; channel++) begin
        if (in_credit[port][channel]) begin
          source_credit[port][channel]++;
          if (source_credit[port][channel] > int'(InDepth)) begin
            fail($sformatf("input %0d channel %0d: more credits than entries", port, channel));
          end
        end
      end
    end
  endtask

  // Free target entries and return their credits
  task automatic return_credits();
    for (int unsigned port = 0; port < Ports; port++) begin
      if (stall[port] > 0) begin
        stall[port]--;
      end else if (!consume_all && draw_below(1000) < stall_percent * 10) begin
        stall[port] = int'(draw_below(40));
      end
      for (int unsigned channel = 0; channel < Channels; channel++) begin
        if (credit_hold[port] && credit_pulses[port] > 0 && occupancy[port][channel] > 0) begin
          credit_pulses[port]--;
          occupancy[port][channel]--;
          out_credit[port][channel] <= 1'b1;
        end else if (credit_hold[port]) begin
          out_credit[port][channel] <= 1'b0;
        end else if (occupancy[port][channel] > 0 && (consume_all || (stall[port] == 0 &&
                                                                    draw_below(
            100
        ) < release_percent))) begin
          occupancy[port][channel]--;
          out_credit[port][channel] <= 1'b1;
        end else begin
          out_credit[port][channel] <= 1'b0;
        end
      end
    end
  endtask

  // Run one clock of sources and targets
  always @(posedge clk) begin
    if (!rst_n) begin
      in_valid   <= '0;
      out_credit <= '0;
    end else begin
      cycle++;
      check_outputs();
      collect_credits();
      return_credits();
      for (int unsigned port = 0; port < Ports; port++) begin
        offer(port, 1'b0);
      end
    end
  end

  function automatic int unsigned outstanding();
    int unsigned count;
    count = 0;
    for (int unsigned index = 0; index < Streams; index++) begin
      count += expected[index].size();
    end
    return count;
  endfunction

  // Stop the sources and wait until every flit and credit is home
  task automatic drain(string phase);
    bit settled;
    injecting = 1'b0;
    consume_all = 1'b1;
    settled = 1'b0;
    for (int step = 0; step < 4000 && !settled; step++) begin
      @(posedge clk);
      settled = (outstanding() == 0);
      for (int unsigned port = 0; port < Ports; port++) begin
        for (int unsigned channel = 0; channel < Channels; channel++) begin
          settled &= (source_credit[port][channel] == int'(InDepth)) &&
              (occupancy[port][channel] == 0);
        end
      end
    end
    if (outstanding() != 0) begin
      fail($sformatf("%s: %0d flits lost", phase, outstanding()));
    end else if (!settled) begin
      fail($sformatf("%s: credits did not return", phase));
    end
    repeat (4) @(posedge clk);
    consume_all = 1'b0;
  endtask

  // Run random traffic for a number of cycles
  task automatic run_random(int unsigned cycles, int unsigned inject, int unsigned release_rate,
                            int unsigned stalls);
    pattern = PatternRandom;
    inject_percent = inject;
    release_percent = release_rate;
    stall_percent = stalls;
    consume_all = 1'b0;
    injecting = 1'b1;
    repeat (cycles) @(posedge clk);
  endtask

  // Measure delivered flits per input and cycle with every target draining
  task automatic measure(pattern_e measured, output real rate);
    pattern = measured;
    inject_percent = 100;
    consume_all = 1'b1;
    injecting = 1'b1;
    repeat (MeasureWarmup) @(posedge clk);
    window_flits = 0;
    saturated_before = u_router.saturated_heads;
    counting = 1'b1;
    repeat (MeasureCycles) @(posedge clk);
    counting = 1'b0;
    rate = real'(window_flits) / (real'(MeasureCycles) * Ports);
    $display("[router %0dx%0d] %0d heads reached the saturated age while measuring", Ports,
             Channels, u_router.saturated_heads - saturated_before);
  endtask

  // Hold reset for a few cycles, then offer a flit on every input in the first cycle after it
  task automatic pulse_reset(bit offer_after);
    @(negedge clk);
    rst_n = 1'b0;
    discarded += outstanding();
    clear_models();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    if (offer_after) begin
      for (int unsigned port = 0; port < Ports; port++) begin
        offer(port, 1'b1);
      end
    end
  endtask

  // Send one directed bulk flit and wait until the source has presented it
  task automatic send_directed(int unsigned source, logic [Ports-1:0] mask);
    directed_mask[source] = mask;
    while (directed_mask[source] != '0) begin
      @(posedge clk);
    end
  endtask

  function automatic bit all_credits_home(int unsigned source);
    return source_credit[source][Channels-1] == int'(InDepth);
  endfunction

  // Fill the bulk channel of one output with its target withholding credit, one flit at a
  // time, until the output has no room and no filler is left waiting at its input
  task automatic fill_output(int unsigned filler, int unsigned blocked);
    bit stuck;
    credit_hold[blocked] = 1'b1;
    stuck = 1'b0;
    for (int count = 0; count < 200 && !stuck; count++) begin
      send_directed(filler, Ports'(1) << blocked);
      stuck = 1'b1;
      for (int step = 0; step < 12 && stuck; step++) begin
        @(posedge clk);
        stuck = !all_credits_home(filler);
      end
    end
    if (!stuck) begin
      fail($sformatf("output %0d kept room for 200 flits with its target stalled", blocked));
      return;
    end

    // Free one target entry at a time until the waiting filler moves in
    for (int pulse = 0; pulse < 8 && !all_credits_home(filler); pulse++) begin
      credit_pulses[blocked] = 1;
      repeat (6) @(posedge clk);
    end
    if (!all_credits_home(filler)) begin
      fail($sformatf("filler for output %0d still waits after 8 freed entries", blocked));
    end
  endtask

  // Order in which a directed flit reached the watched output, or -1
  function automatic int arrival_index(int unsigned source);
    for (int index = 0; index < watch_source.size(); index++) begin
      if (watch_source[index] == source &&
          watch_sequence[index] == int'(SequenceW'(directed_sequence[source]))) begin
        return index;
      end
    end
    return -1;
  endfunction

  // Competitors reach a full output a dozen cycles apart, then its target drains. In the first
  // three arrangements one of three competitors is a multicast, first, second or last to arrive,
  // and the youngest must be the last through, because room for two goes to the two oldest. In
  // the fourth, two multicasts overlap on the output and the older must fork first.
  task automatic credit_order(int unsigned arrangement);
    int unsigned      inputs     [$];
    int unsigned      competitors[$];
    logic [Ports-1:0] masks      [$];
    int unsigned      blocked;
    int unsigned      other;
    int unsigned      third;
    int               index      [$];
    bit               arrived;

    // Pick distinct inputs and three outputs
    for (int unsigned port = 0; port < Ports; port++) begin
      inputs.push_back(port);
    end
    for (int unsigned port = Ports - 1; port > 0; port--) begin
      int unsigned pick;
      int unsigned swap;
      pick = draw_below(port + 1);
      swap = inputs[port];
      inputs[port] = inputs[pick];
      inputs[pick] = swap;
    end
    blocked = draw_below(Ports);
    other = (blocked + 1 + draw_below(Ports - 1)) % Ports;
    third = (other + 1) % Ports;
    if (third == blocked) begin
      third = (third + 1) % Ports;
    end
    if (arrangement < 3) begin
      for (int unsigned k = 0; k < 3; k++) begin
        competitors.push_back(inputs[k+1]);
        masks.push_back((k == arrangement) ? ((Ports'(1) << blocked) | (Ports'(1) << other)) :
                            (Ports'(1) << blocked));
      end
    end else begin
      competitors.push_back(inputs[1]);
      competitors.push_back(inputs[2]);
      masks.push_back((Ports'(1) << blocked) | (Ports'(1) << other));
      masks.push_back((Ports'(1) << blocked) | (Ports'(1) << third));
    end

    // Fill the output, then send the competitors
    injecting = 1'b0;
    consume_all = 1'b0;
    release_percent = 100;
    stall_percent = 0;
    fill_output(inputs[0], blocked);
    foreach (competitors[k]) begin
      send_directed(competitors[k], masks[k]);
      repeat (12) @(posedge clk);
    end

    // Drain the output and record what leaves it
    watch_source.delete();
    watch_sequence.delete();
    watch_port = blocked;
    watching = 1'b1;
    credit_hold[blocked] = 1'b0;
    arrived = 1'b0;
    for (int step = 0; step < 400 && !arrived; step++) begin
      @(posedge clk);
      arrived = 1'b1;
      foreach (competitors[k]) begin
        arrived &= (arrival_index(competitors[k]) >= 0);
      end
    end
    watching = 1'b0;
    foreach (competitors[k]) begin
      index.push_back(arrival_index(competitors[k]));
    end
    if (!arrived) begin
      fail($sformatf("credit order %0d: competitors for output %0d did not all arrive",
                     arrangement, blocked));
    end else if (arrangement < 3 && (index[2] < index[0] || index[2] < index[1])) begin
      fail($sformatf({"credit order %0d: output %0d took inputs %0d, %0d, %0d (multicast %0d) ",
                      "waiting in that order, and passed them as %0d, %0d, %0d, so the youngest ",
                      "was not last"}, arrangement, blocked, competitors[0], competitors[1],
                     competitors[2], competitors[arrangement], index[0], index[1], index[2]));
    end else if (arrangement == 3 && index[1] < index[0]) begin
      fail($sformatf({"credit order 3: output %0d passed the younger overlapping multicast ",
                      "from input %0d before the older from input %0d"}, blocked,
                     competitors[1], competitors[0]));
    end else begin
      $display("[router %0dx%0d] credit order %0d: output %0d passed inputs %p at %p", Ports,
               Channels, arrangement, blocked, competitors, index);
    end
    drain($sformatf("credit order %0d", arrangement));
  endtask

  initial begin
    string       name;
    real         uniform_rate;
    real         permutation_rate;
    int unsigned spread;

    name = $sformatf("router ports=%0d channels=%0d seed=%0d", Ports, Channels, Seed);
    random_state = 32'h9E37_79B9 ^ (Seed * 32'h0101_0101 + 1);
    done = 1'b0;
    failed = 1'b0;
    errors = 0;
    sent = 0;
    received = 0;
    discarded = 0;
    counting = 1'b0;
    cycle = 0;
    shortest_latency = 1 << 30;
    injecting = 1'b0;
    consume_all = 1'b0;
    pattern = PatternRandom;
    inject_percent = 0;
    release_percent = 100;
    stall_percent = 0;
    multicast_percent = 0;
    multicasts = 0;
    watching = 1'b0;
    watch_port = 0;
    rst_n = 1'b0;
    in_valid = '0;
    in_channel = '0;
    in_dest = '0;
    in_flit = '0;
    out_credit = '0;
    for (int unsigned port = 0; port < Ports; port++) begin
      sequence_number[port] = 0;
    end
    clear_models();

    // Build a derangement so no input sends to its own port
    spread = 1 + draw_below(Ports - 1);
    for (int unsigned port = 0; port < Ports; port++) begin
      permutation[port] = (port + spread) % Ports;
    end
    for (int unsigned round = 0; round < 4 * Ports; round++) begin
      int unsigned first;
      int unsigned second;
      int unsigned swap;
      first  = draw_below(Ports);
      second = draw_below(Ports);
      if (permutation[first] != second && permutation[second] != first) begin
        swap = permutation[first];
        permutation[first] = permutation[second];
        permutation[second] = swap;
      end
    end

    $display("[%s] starting", name);
    repeat (2) @(negedge clk);
    rst_n = 1'b1;

    // Random traffic under backpressure
    $display("[%s] random traffic, full rate", name);
    run_random(1500, 100, 100, 0);
    $display("[%s] random traffic, slow targets with stalls", name);
    run_random(2000, 70, 35, 2);
    $display("[%s] random traffic, starved targets", name);
    run_random(2000, 100, 8, 1);
    drain("random traffic");

    // Reset under traffic
    $display("[%s] reset in mid-traffic", name);
    run_random(400 + draw_below(200), 90, 60, 1);
    pulse_reset(1'b1);
    run_random(1000, 80, 50, 1);
    drain("reset in mid-traffic");

    // Multicasts with overlapping masks from every source, mixed with unicast on both channels
    if (Multicast) begin
      $display("[%s] overlapping multicasts from every source, full rate", name);
      multicast_percent = 50;
      run_random(2000, 100, 100, 0);
      $display("[%s] overlapping multicasts, slow targets with stalls", name);
      run_random(2000, 80, 30, 2);
      $display("[%s] multicast only on the bulk channel, starved targets", name);
      multicast_percent = 100;
      run_random(1500, 100, 10, 1);
      drain("multicast traffic");
      $display("[%s] reset in mid-multicast", name);
      multicast_percent = 60;
      run_random(300 + draw_below(200), 100, 60, 1);
      pulse_reset(1'b1);
      run_random(800, 90, 50, 1);
      drain("reset in mid-multicast");

      // Freed credit order between unicast and multicast flits
      $display("[%s] freed output credits go to the oldest waiting flit", name);
      for (int unsigned round = 0; round < 8; round++) begin
        credit_order(round % 4);
      end
      multicast_percent = 0;
      $display("[%s] %0d multicast flits sent", name, multicasts);
      if (multicasts == 0) begin
        fail("no multicast flit was sent");
      end
    end

    // Saturation throughput
    if (Throughput) begin
      $display("[%s] saturation, uniform destinations in bursts of %0d", name, BurstFlits);
      measure(PatternBurst, uniform_rate);
      drain("uniform saturation");
      $display("[%s] saturation, permutation", name);
      measure(PatternPermutation, permutation_rate);
      drain("permutation saturation");
      $display("[%s] uniform bursts: %.3f flit/cycle per input (target %.2f) %s", name,
               uniform_rate, UniformTarget, (uniform_rate >= UniformTarget) ? "met" : "MISSED");
      $display("[%s] permutation:    %.3f flit/cycle per input (target %.2f) %s", name,
               permutation_rate, PermutationTarget,
               (permutation_rate >= PermutationTarget) ? "met" : "MISSED");
      if (uniform_rate < UniformTarget) begin
        fail("uniform saturation throughput under target");
      end
      if (permutation_rate < PermutationTarget) begin
        fail("permutation saturation throughput under target");
      end
    end

    $display("[%s] shortest latency %0d cycles from input valid to output valid", name,
             shortest_latency);
    $display("[%s] head-of-line grant bound %0d missed eligible cycles, measured %0d", name,
             WaitBound, u_router.head_wait_peak);
    $display("[%s] longest head wait %0d cycles, %0d heads reached the saturated age", name,
             u_router.head_total_peak, u_router.saturated_heads);
    if (errors == 0 && sent > 0 && sent == received + discarded) begin
      $display("PASS %s flits=%0d dropped by reset=%0d", name, received, discarded);
    end else begin
      $display("FAIL %s errors=%0d sent=%0d received=%0d", name, errors, sent, received);
      failed = 1'b1;
    end
    done = 1'b1;
  end

endmodule
