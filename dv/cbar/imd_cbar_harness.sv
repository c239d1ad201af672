// Cluster barrier test harness

module imd_cbar_harness
  import imd_pkg::*;
#(
    parameter  cfg_t        Cfg  = CfgDefault,
    parameter  int unsigned Seed = 1,
    parameter  string       Name = "default",
    localparam int unsigned Sms  = Cfg.cluster_sms
) (
    input  logic clk,
    output bit   done,
    output bit   failed
);

  // Release latency from the arrival cycle, as the specification states it
  localparam int unsigned Latency = 2;
  localparam int unsigned LatencyTarget = 20;
  localparam int unsigned Horizon = 8;
  localparam int Sizes[5] = '{1, 2, 4, 8, 16};

  logic                rst_n;
  node_cfg_t [Sms-1:0] node_cfg;
  logic      [Sms-1:0] arrive;
  logic      [Sms-1:0] release_pulse;
  logic      [Sms-1:0] phase;
  logic      [Sms-1:0] arrived;

  imd_cbar #(
      .Cfg(Cfg)
  ) u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .node_cfg_i(node_cfg),
      .arrive_i  (arrive),
      .release_o (release_pulse),
      .phase_o   (phase),
      .arrived_o (arrived)
  );

  // Testbench view of the clusters
  int unsigned rng;
  int          errors;
  int          checks;
  int          cycle;
  int          cluster_of      [    Sms];
  bit          model_arrived   [    Sms];
  bit          shadow          [    Sms];
  bit          model_phase     [    Sms];
  bit          live_before     [    Sms];
  bit          expect_release  [Horizon] [Sms];
  int          phases_released;
  int          worst_latency;
  int          latency_start;
  int          latency_seen;

  // Node behaviour
  bit          traffic;
  bit          waiting         [    Sms];
  int          delay           [    Sms];
  int          max_delay;

  function automatic int unsigned next_random();
    rng ^= rng << 13;
    rng ^= rng >> 17;
    rng ^= rng << 5;
    return rng;
  endfunction

  function automatic int pick(int limit);
    return int'(next_random() % limit);
  endfunction

  function automatic void check(string what, int index, int got, int expected);
    checks++;
    if (got != expected) begin
      errors++;
      if (errors <= 20) begin
        $display("[%s] ERROR at cycle %0d: %s %0d: got %0d, expected %0d", Name, cycle, what,
                 index, got, expected);
      end
    end
  endfunction

  // Model one cycle: arrivals of this cycle count, and a full cluster is released Latency later
  function automatic void model_cycle();
    bit done_cluster[Sms];
    for (int sm = 0; sm < Sms; sm++) begin
      done_cluster[sm] = 1'b0;
      if (cluster_of[sm] < 0) begin
        model_arrived[sm] = 1'b0;
      end else if (arrive[sm]) begin
        model_arrived[sm] = 1'b1;
      end
    end
    for (int sm = 0; sm < Sms; sm++) begin
      bit all;
      if (cluster_of[sm] < 0) continue;
      all = 1'b1;
      for (int other = 0; other < Sms; other++) begin
        if (cluster_of[other] == cluster_of[sm] && !model_arrived[other]) begin
          all = 1'b0;
        end
      end
      done_cluster[sm] = all;
    end
    for (int sm = 0; sm < Sms; sm++) begin
      if (done_cluster[sm]) begin
        model_arrived[sm] = 1'b0;
        expect_release[(cycle+Latency)%Horizon][sm] = 1'b1;
      end
    end
  endfunction

  // Compare the outputs of this cycle, then advance the model
  always @(negedge clk) begin
    if (rst_n) begin
      for (int sm = 0; sm < Sms; sm++) begin
        bit expected;
        expected = expect_release[cycle%Horizon][sm] && live_before[sm];
        check("release of SM", sm, int'(release_pulse[sm]), int'(expected));
        if (expected) begin
          model_phase[sm] = !model_phase[sm];
          phases_released++;
        end
        check("arrived of SM", sm, int'(arrived[sm]), int'(shadow[sm]));
        if (live_before[sm] && cluster_of[sm] >= 0) begin
          check("phase of SM", sm, int'(phase[sm]), int'(model_phase[sm]));
        end
        expect_release[cycle%Horizon][sm] = 1'b0;
      end
      if (latency_start >= 0 && release_pulse != '0) begin
        latency_seen  = cycle - latency_start;
        latency_start = -1;
      end
      model_cycle();
      for (int sm = 0; sm < Sms; sm++) begin
        bit released_next;
        released_next = expect_release[(cycle+1)%Horizon][sm];
        shadow[sm] = (cluster_of[sm] >= 0) && ((shadow[sm] && !released_next) || arrive[sm]);
        if (cluster_of[sm] < 0) begin
          model_phase[sm] = 1'b0;
        end
        live_before[sm] = (cluster_of[sm] >= 0);
      end
      cycle++;
    end
  end

  // Drive each node: wait a random delay, arrive once, wait for the release
  always @(posedge clk) begin
    #0.2;
    if (rst_n && traffic) begin
      arrive = '0;
      for (int sm = 0; sm < Sms; sm++) begin
        if (cluster_of[sm] < 0) begin
          waiting[sm] = 1'b0;
          continue;
        end
        if (waiting[sm] && release_pulse[sm]) begin
          waiting[sm] = 1'b0;
          delay[sm]   = pick(max_delay + 1) - 1;
        end
        if (!waiting[sm]) begin
          if (delay[sm] <= 0) begin
            arrive[sm]  = 1'b1;
            waiting[sm] = 1'b1;
          end else begin
            delay[sm]--;
          end
        end
      end
    end
  end

  task automatic clear_model();
    for (int sm = 0; sm < Sms; sm++) begin
      cluster_of[sm] = -1;
      model_arrived[sm] = 1'b0;
      shadow[sm] = 1'b0;
      model_phase[sm] = 1'b0;
      live_before[sm] = 1'b0;
      waiting[sm] = 1'b0;
      delay[sm] = 0;
      for (int slot = 0; slot < Horizon; slot++) begin
        expect_release[slot][sm] = 1'b0;
      end
    end
  endtask

  // Launch clusters of the given sizes on shuffled SMs
  task automatic launch(input int sizes[$]);
    int order[Sms];
    int next;
    for (int sm = 0; sm < Sms; sm++) begin
      order[sm] = sm;
    end
    for (int sm = Sms - 1; sm > 0; sm--) begin
      int other;
      int keep;
      other = pick(sm + 1);
      keep = order[sm];
      order[sm] = order[other];
      order[other] = keep;
    end
    @(posedge clk);
    #0.1;
    next = 0;
    foreach (sizes[cluster]) begin
      bit [7:0] id;
      id = 8'(16 * cluster + pick(16));
      for (int rank = 0; rank < sizes[cluster]; rank++) begin
        int sm;
        sm = order[next++];
        node_cfg[sm] = '0;
        node_cfg[sm].live = 1'b1;
        node_cfg[sm].cluster = id;
        node_cfg[sm].rank = RankW'(rank);
        node_cfg[sm].size = (RankW + 1)'(sizes[cluster]);
        node_cfg[sm].warps = (WarpW + 1)'(1 + pick(64));
        node_cfg[sm].rank_map = {next_random(), next_random()};
        cluster_of[sm] = int'(id);
        delay[sm] = pick(max_delay + 1);
      end
    end
  endtask

  // End every block, in one cycle or one SM at a time
  task automatic exit_all(input bit one_by_one);
    @(posedge clk);
    #0.1;
    for (int sm = 0; sm < Sms; sm++) begin
      if (cluster_of[sm] >= 0) begin
        if (one_by_one) begin
          @(posedge clk);
          #0.1;
        end
        node_cfg[sm].live = 1'b0;
        cluster_of[sm] = -1;
        waiting[sm] = 1'b0;
      end
    end
  endtask

  // Draw cluster sizes that fit the build
  task automatic random_sizes(output int sizes[$]);
    int left;
    sizes = {};
    left  = Sms;
    while (left > 0 && pick(
        8
    ) != 0) begin
      int size;
      size = Sizes[pick(5)];
      while (size > left) begin
        size /= 2;
      end
      sizes.push_back(size);
      left -= size;
    end
  endtask

  task automatic run_traffic(input int cycles, input int delay_limit);
    max_delay = delay_limit;
    traffic   = 1'b1;
    repeat (cycles) @(posedge clk);
    traffic = 1'b0;
    #0.3;
    arrive = '0;
    repeat (Horizon) @(posedge clk);
  endtask

  // Every SM of one cluster arrives in the same cycle
  task automatic test_latency();
    int sizes[$];
    int size;
    $display("[%s] release latency with every SM arriving in one cycle", Name);
    size = 16;
    while (size > Sms) begin
      size /= 2;
    end
    sizes = {size};
    launch(sizes);
    repeat (3) @(posedge clk);
    #0.2;
    for (int sm = 0; sm < Sms; sm++) begin
      if (cluster_of[sm] >= 0) begin
        arrive[sm]  = 1'b1;
        waiting[sm] = 1'b1;
      end
    end
    latency_seen  = -1;
    latency_start = cycle;
    @(posedge clk);
    #0.2;
    arrive = '0;
    repeat (LatencyTarget) @(posedge clk);
    check("release latency in cycles, cluster size", size, latency_seen, Latency);
    check("release latency within the target", size, int'(latency_seen <= LatencyTarget), 1);
    if (latency_seen > worst_latency) begin
      worst_latency = latency_seen;
    end
    $display("[%s] cluster of %0d: arrive to release %0d cycles (target %0d)", Name, size,
             latency_seen, LatencyTarget);
    run_traffic(200, 0);
    exit_all(1'b0);
    repeat (4) @(posedge clk);
  endtask

  // Fixed partitions of every cluster size, then random ones
  task automatic test_partitions();
    int sizes[$];
    $display("[%s] clusters of 1, 2, 4, 8 and 16 side by side", Name);
    for (int size = 1; size <= 16; size *= 2) begin
      if (size > Sms) break;
      sizes = {};
      for (int count = 0; count < Sms / size; count++) begin
        sizes.push_back(size);
      end
      launch(sizes);
      run_traffic(400, (size % 3 == 0) ? 0 : 6);
      exit_all(size % 2 == 0);
    end
    sizes = {};
    begin
      int used;
      used = 0;
      for (int size = 8; size >= 1; size /= 2) begin
        if (used + size <= Sms) begin
          sizes.push_back(size);
          used += size;
        end
      end
      while (used < Sms) begin
        sizes.push_back(1);
        used++;
      end
    end
    launch(sizes);
    run_traffic(600, 3);
    exit_all(1'b1);
    for (int round = 0; round < 30; round++) begin
      random_sizes(sizes);
      launch(sizes);
      run_traffic(100 + pick(300), pick(2) ? 0 : pick(12));
      exit_all(pick(2) == 0);
    end
  endtask

  // A member exits while the others wait, so the rest are released without it
  task automatic test_member_exit();
    int sizes[$];
    int leaving;
    $display("[%s] member exit while the others wait", Name);
    sizes = {(Sms >= 4) ? 4 : 2};
    launch(sizes);
    leaving = -1;
    for (int sm = 0; sm < Sms; sm++) begin
      if (cluster_of[sm] >= 0) leaving = sm;
    end
    @(posedge clk);
    #0.2;
    for (int sm = 0; sm < Sms; sm++) begin
      if (cluster_of[sm] >= 0 && sm != leaving) begin
        arrive[sm]  = 1'b1;
        waiting[sm] = 1'b1;
      end
    end
    @(posedge clk);
    #0.2;
    arrive = '0;
    repeat (5) @(posedge clk);
    #0.1;
    node_cfg[leaving].live = 1'b0;
    cluster_of[leaving] = -1;
    repeat (Horizon) @(posedge clk);
    exit_all(1'b0);
    repeat (4) @(posedge clk);
  endtask

  // Reset with arrivals pending, then launch again at once
  task automatic test_reset();
    int sizes[$];
    $display("[%s] reset in mid-traffic", Name);
    random_sizes(sizes);
    sizes.push_back(1);
    launch(sizes);
    max_delay = 3;
    traffic   = 1'b1;
    repeat (50 + pick(50)) @(posedge clk);
    #0.5;
    rst_n = 1'b0;
    traffic = 1'b0;
    arrive = '0;
    node_cfg = '0;
    clear_model();
    #0.1;
    check("release in reset", -1, int'(release_pulse), 0);
    check("phase in reset", -1, int'(phase), 0);
    check("arrived in reset", -1, int'(arrived), 0);
    repeat (2) @(posedge clk);
    #0.2;
    rst_n = 1'b1;
    launch(sizes);
    run_traffic(300, 2);
    exit_all(1'b0);
    repeat (4) @(posedge clk);
  endtask

  initial begin
    rng = Seed;
    errors = 0;
    checks = 0;
    cycle = 0;
    phases_released = 0;
    worst_latency = 0;
    latency_start = -1;
    latency_seen = -1;
    traffic = 1'b0;
    max_delay = 0;
    done = 1'b0;
    failed = 1'b0;
    rst_n = 1'b0;
    arrive = '0;
    node_cfg = '0;
    clear_model();
    repeat (3) @(posedge clk);
    #0.2;
    rst_n = 1'b1;
    repeat (4) @(posedge clk);

    test_latency();
    test_partitions();
    test_member_exit();
    test_reset();

    check("releases seen at all", -1, int'(phases_released > 100), 1);
    failed = (errors != 0);
    if (failed) begin
      $display("FAIL cbar %s: %0d of %0d checks failed", Name, errors, checks);
    end else begin
      $display("PASS cbar %s: %0d checks, %0d member releases, latency %0d cycles", Name, checks,
               phases_released, worst_latency);
    end
    done = 1'b1;
  end

endmodule
