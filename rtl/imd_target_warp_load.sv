// Target warp load decode

(* keep_hierarchy *)
module imd_target_warp_load
  import imd_pkg::*;
  import imd_target_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault,
    parameter type lmem_req_t = imd_pkg::lmem_req_t
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  lmem_req_t                              req_i,
    output logic      [      Lanes-1:0]            usable_o,
    output logic      [      Lanes-1:0]            range_o,
    output logic      [WordOffsetW-1:0]            range_word_o,
    output logic      [      Lanes-1:0]            pending_o,
    output logic      [      Lanes-1:0][LaneW-1:0] leader_o,
    output logic      [      Lanes-1:0]            partial_o,
    output logic      [      Lanes-1:0][      3:0] byte_en_o,
    output logic      [      Lanes-1:0][     31:0] data_o
);

  localparam int unsigned Words = Cfg.smem_kib * 256;

  typedef logic [Lanes-1:0] lanes_t;

  lanes_t                        in_range;
  lanes_t                        usable;
  lanes_t                        duplicate;
  logic   [Lanes-1:0][Lanes-1:0] same_word;
  lanes_t [      3:0]            byte_writers;
  lanes_t [      3:0]            last_writer;

  // Compare each pair of usable lanes once
  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      in_range[lane] = int'(req_i.word[lane]) < Words;
      usable[lane] = req_i.active[lane] && in_range[lane]
                     && (!req_i.write || req_i.byte_en[lane] != '0);
    end
    for (int lane = 0; lane < Lanes; lane++) begin
      same_word[lane][lane] = usable[lane];
      for (int other = lane + 1; other < Lanes; other++) begin
        same_word[lane][other] = usable[lane] && usable[other]
                                 && req_i.word[other] == req_i.word[lane];
        same_word[other][lane] = same_word[lane][other];
      end
    end
  end

  // Lead each word by its lowest lane
  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      lanes_t earlier;
      earlier         = lowest_lane(same_word[lane] & lanes_t'((64'(1) << lane) - 1));
      duplicate[lane] = earlier != '0;
      leader_o[lane]  = duplicate[lane] ? lane_index(earlier) : LaneW'(lane);
    end
  end

  assign usable_o  = usable;
  assign pending_o = usable & ~duplicate;
  assign range_o   = req_i.active & ~in_range;

  // Report the lowest lane out of range
  always_comb begin
    lanes_t first_range;
    first_range  = lowest_lane(range_o);
    range_word_o = '0;
    for (int lane = 0; lane < Lanes; lane++) begin
      range_word_o = range_word_o | (first_range[lane] ? req_i.word[lane] : '0);
    end
  end

  // Mark the highest lane writing each byte of its word
  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      for (int index = 0; index < 4; index++) begin
        byte_writers[index][lane] = req_i.byte_en[lane][index];
      end
    end
    for (int lane = 0; lane < Lanes; lane++) begin
      for (int index = 0; index < 4; index++) begin
        lanes_t writers;
        writers = same_word[lane] & byte_writers[index];
        last_writer[index][lane] = usable[lane] && byte_writers[index][lane]
                                   && ((writers >> lane) >> 1) == '0;
      end
    end
  end

  // Merge the lanes of a write that meet on one word, so the word takes one bank access. Only a
  // leader's merge is used, and no lane below a leader shares its word, so those lanes are skipped.
  for (genvar lane = 0; lane < Lanes; lane++) begin : g_merge
    always_comb begin
      data_o[lane] = '0;
      for (int index = 0; index < 4; index++) begin
        lanes_t sources;
        sources = same_word[lane] & last_writer[index];
        byte_en_o[lane][index] = sources != '0;
        for (int other = lane; other < Lanes; other++) begin
          data_o[lane][8*index+:8] |= sources[other] ? req_i.data[other][8*index+:8] : 8'h00;
        end
      end
    end

    assign partial_o[lane] = req_i.write && byte_en_o[lane] != 4'hf;
  end

`ifndef SYNTHESIS
  pending_only_usable_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (pending_o & ~usable) == '0 && (usable == '0 || pending_o != '0));
  for (genvar lane = 0; lane < Lanes; lane++) begin : g_checks
    leader_shares_word_a :
    assert property (@(posedge clk) disable iff (!rst_n)
                     usable[lane] |-> int'(leader_o[lane]) <= lane
                                      && pending_o[leader_o[lane]]
                                      && req_i.word[leader_o[lane]] == req_i.word[lane]);
  end
`endif

endmodule
