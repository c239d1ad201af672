// Staging lane images

(* keep_hierarchy *)
module imd_req_image
  import imd_pkg::*;
  import imd_req_pkg::*;
#(
    parameter  int unsigned Buffers = 2,
    localparam int unsigned BufferW = (Buffers > 1) ? $clog2(Buffers) : 1
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    // Data beat or barrier command
    input  logic                                     write_i,
    input  logic [  BufferW-1:0]                     write_buf_i,
    input  logic [LaneBytes-1:0]                     write_position_i,
    input  logic [    Lanes-1:0][LaneBytes-1:0][7:0] write_image_i,
    // Buffer of the flit selected this cycle, read in the gather stage
    input  logic [  BufferW-1:0]                     select_buf_i,
    output logic [    Lanes-1:0][LaneBytes-1:0][7:0] read_image_o
);

  typedef logic [Lanes-1:0][LaneBytes-1:0][7:0] lane_image_t;

  lane_image_t [Buffers-1:0] image;
  logic        [BufferW-1:0] read_buf_q;

  // Write only the positions the beat fills
  // Each buffer decodes its own enable, so that every write has a constant index. A write at
  // the beat's buffer index inside the lane loop made a full-width multiplexer per byte.
  always_ff @(posedge clk) begin
    for (int buffer = 0; buffer < Buffers; buffer++) begin
      for (int position = 0; position < LaneBytes; position++) begin
        if (write_i && int'(write_buf_i) == buffer && write_position_i[position]) begin
          for (int lane = 0; lane < Lanes; lane++) begin
            image[buffer][lane][position] <= write_image_i[lane][position];
          end
        end
      end
    end
  end

  // Keep a copy of the gather stage's buffer register, so the read comes from flops alone
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_buf_q <= '0;
    end else begin
      read_buf_q <= select_buf_i;
    end
  end

  assign read_image_o = image[read_buf_q];

`ifndef SYNTHESIS
  write_buf_in_range_a :
  assert property (@(posedge clk) disable iff (!rst_n) write_i |-> int'(write_buf_i) < Buffers);
`endif

endmodule
