// Response assembly register

module imd_req_assembly
  import imd_pkg::*;
#(
    parameter  int unsigned Beats = 4,
    localparam int unsigned BeatW = (Beats > 1) ? $clog2(Beats) : 1
) (
    input  logic                              clk,
    input  logic                              rst_n,
    // Lanes of a scattered flit
    input  logic                              write_i,
    input  logic [Lanes-1:0]                  write_lanes_i,
    input  logic [Beats-1:0][Lanes-1:0][31:0] write_value_i,
    // Beat toward the warp
    input  logic [BeatW-1:0]                  read_beat_i,
    output logic [Lanes-1:0][     31:0]       read_value_o
);

  logic [Beats-1:0][Lanes-1:0][31:0] assembly;

  // Write every beat of the scattered lanes
  always_ff @(posedge clk) begin
    if (write_i) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        if (write_lanes_i[lane]) begin
          for (int beat = 0; beat < Beats; beat++) begin
            assembly[beat][lane] <= write_value_i[beat][lane];
          end
        end
      end
    end
  end

  assign read_value_o = assembly[read_beat_i];

`ifndef SYNTHESIS
  read_beat_in_range_a :
  assert property (@(posedge clk) disable iff (!rst_n) int'(read_beat_i) < Beats);
  write_has_lanes_a :
  assert property (@(posedge clk) disable iff (!rst_n) write_i |-> write_lanes_i != '0);
`endif

endmodule
