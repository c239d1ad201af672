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
    input logic [Ports-1:0][Ports-1:0] first_i,
    input logic [Ports-1:0][Ports-1:0] second_i
);

  localparam int unsigned AgeW = 2;

  typedef logic [1:0] flit_t;

  logic                         started = 1'b0;
  logic  [Ports-1:0]            stage_valid;
  logic  [Ports-1:0][Ports-1:0] stage_request;
  logic  [Ports-1:0][ AgeW-1:0] stage_age;
  flit_t [Ports-1:0]            stage_flit;
  logic  [Ports-1:0]            load;
  logic  [Ports-1:0]            fork_out;
  logic  [Ports-1:0]            reserved;
  logic  [Ports-1:0][Ports-1:0] holder;

  // Start every trace in reset
  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) begin
      assume (!rst_n);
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
      .room_i         (room_i),
      .stage_offered_i(stage_offered_i),
      .first_i        (first_i),
      .second_i       (second_i),
      .stage_valid_o  (stage_valid),
      .stage_request_o(stage_request),
      .stage_age_o    (stage_age),
      .stage_flit_o   (stage_flit),
      .load_o         (load),
      .fork_o         (fork_out),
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
      .room_i         (room_i),
      .stage_offered_i(stage_offered_i),
      .first_i        (first_i),
      .second_i       (second_i),
      .stage_valid_o  (stage_valid),
      .stage_request_o(stage_request),
      .stage_flit_o   (stage_flit),
      .load_o         (load),
      .fork_o         (fork_out),
      .reserved_o     (reserved),
      .holder_o       (holder)
  );

  logic unused_age;
  assign unused_age = ^stage_age;

endmodule
