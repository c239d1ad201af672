// Router testbench

module imd_router_tb;

  typedef struct packed {
    logic [39:0] payload;
    logic [23:0] sequence_number;
    logic [4:0]  source;
  } small_flit_t;

  localparam int unsigned Configs = 8;

  logic               clk;
  bit   [Configs-1:0] done;
  bit   [Configs-1:0] failed;

  // Clock
  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // One harness per configuration, all running at once
  imd_router_harness #(
      .Ports(2),
      .Channels(1),
      .flit_t(small_flit_t),
      .Seed(11)
  ) u_2x1 (
      .clk   (clk),
      .done  (done[0]),
      .failed(failed[0])
  );

  imd_router_harness #(
      .Ports(2),
      .Channels(2),
      .flit_t(small_flit_t),
      .Seed(12)
  ) u_2x2 (
      .clk   (clk),
      .done  (done[1]),
      .failed(failed[1])
  );

  imd_router_harness #(
      .Ports(4),
      .Channels(1),
      .flit_t(small_flit_t),
      .Seed(21)
  ) u_4x1 (
      .clk   (clk),
      .done  (done[2]),
      .failed(failed[2])
  );

  imd_router_harness #(
      .Ports(4),
      .Channels(2),
      .flit_t(small_flit_t),
      .Seed(22),
      .Multicast(1'b1)
  ) u_4x2 (
      .clk   (clk),
      .done  (done[3]),
      .failed(failed[3])
  );

  imd_router_harness #(
      .Ports(7),
      .Channels(1),
      .flit_t(small_flit_t),
      .Seed(31)
  ) u_7x1 (
      .clk   (clk),
      .done  (done[4]),
      .failed(failed[4])
  );

  imd_router_harness #(
      .Ports(7),
      .Channels(2),
      .flit_t(small_flit_t),
      .Seed(32),
      .Multicast(1'b1)
  ) u_7x2 (
      .clk   (clk),
      .done  (done[5]),
      .failed(failed[5])
  );

  imd_router_harness #(
      .Ports     (16),
      .Channels  (1),
      .OutCredits(imd_pkg::ResponseQueueDepth),
      .flit_t    (imd_pkg::rsp_flit_t),
      .Seed      (41),
      .Throughput(1'b1)
  ) u_16x1 (
      .clk   (clk),
      .done  (done[6]),
      .failed(failed[6])
  );

  imd_router_harness #(
      .Ports     (16),
      .Channels  (2),
      .flit_t    (imd_pkg::req_flit_t),
      .Seed      (42),
      .Throughput(1'b1),
      .Multicast (1'b1)
  ) u_16x2 (
      .clk   (clk),
      .done  (done[7]),
      .failed(failed[7])
  );

  // Wait for every configuration, then report
  initial begin
    fork
      wait (&done);
      begin
        #400000;
        $display("FAIL router testbench timed out");
        $fatal(1);
      end
    join_any
    if (|failed) begin
      $display("FAIL router: %0d of %0d configurations failed", $countones(failed), Configs);
      $fatal(1);
    end
    $display("PASS router: all %0d configurations", Configs);
    $finish;
  end

endmodule
