// Multicast stage proof harness

module imd_mcast_formal #(
    parameter int unsigned Ports = 4
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic [Ports-1:0]            head_valid_i,
    input logic [Ports-1:0]            head_multi_i,
    input logic [Ports-1:0][Ports-1:0] head_dest_i,
    input logic [Ports-1:0][      1:0] head_flit_i,
    input logic [Ports-1:0]            room_i,
    input logic [Ports-1:0]            stage_offered_i,
    input logic [Ports-1:0][Ports-1:0] grant_i
);

  localparam int unsigned AgeW = 2;

  typedef logic [1:0] flit_t;

  logic                         started = 1'b0;
  logic  [Ports-1:0]            stage_valid;
  logic  [Ports-1:0][Ports-1:0] stage_request;
  logic  [Ports-1:0][Ports-1:0] stage_need;
  logic  [Ports-1:0][Ports-1:0] stage_mask;
  logic  [Ports-1:0]            stage_allowed;
  logic  [Ports-1:0][ AgeW-1:0] stage_age;
  flit_t [Ports-1:0]            stage_flit;
  logic  [Ports-1:0]            load;
  logic  [Ports-1:0]            fork_out;
  logic  [Ports-1:0][Ports-1:0] won;
  logic  [Ports-1:0]            reserved;
  logic  [Ports-1:0][Ports-1:0] holder;

  // Start every trace in reset
  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // Offer a stage only with a request that has room, grant any of its requests, and fork and
  // load as the router does
  logic [Ports-1:0] offered;

  always_comb begin
    for (int unsigned source = 0; source < Ports; source++) begin
      stage_request[source] = stage_mask[source] & ~reserved & {Ports{stage_allowed[source]}};
      for (int unsigned port = 0; port < Ports; port++) begin
        stage_need[source][port] = stage_mask[source][port] && !holder[port][source];
      end
      offered[source] = stage_offered_i[source] && stage_valid[source] &&
          ((stage_request[source] & room_i) != '0);
      won[source] = grant_i[source] & stage_request[source] & room_i & {Ports{offered[source]}};
      fork_out[source] = offered[source] && ((stage_need[source] & ~won[source]) == '0);
      load[source] = head_valid_i[source] && head_multi_i[source] &&
          (!stage_valid[source] || fork_out[source]);
    end
  end

  imd_mcast #(
      .Ports (Ports),
      .AgeW  (AgeW),
      .flit_t(flit_t)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .head_valid_i   (head_valid_i),
      .head_multi_i   (head_multi_i),
      .head_dest_i    (head_dest_i),
      .head_flit_i    (head_flit_i),
      .load_i         (load),
      .fork_i         (fork_out),
      .won_i          (won),
      .stage_valid_o  (stage_valid),
      .stage_mask_o   (stage_mask),
      .stage_allowed_o(stage_allowed),
      .stage_age_o    (stage_age),
      .stage_flit_o   (stage_flit),
      .reserved_o     (reserved),
      .holder_o       (holder)
  );

  imd_mcast_check #(
      .Ports (Ports),
      .flit_t(flit_t)
  ) u_check (
      .clk            (clk),
      .rst_n          (rst_n),
      .head_valid_i   (head_valid_i),
      .head_multi_i   (head_multi_i),
      .head_dest_i    (head_dest_i),
      .head_flit_i    (head_flit_i),
      .load_i         (load),
      .fork_i         (fork_out),
      .won_i          (won),
      .stage_valid_o  (stage_valid),
      .stage_mask_o   (stage_mask),
      .stage_allowed_o(stage_allowed),
      .stage_flit_o   (stage_flit),
      .reserved_o     (reserved),
      .holder_o       (holder)
  );

  logic unused_age;
  assign unused_age = ^stage_age;

endmodule
