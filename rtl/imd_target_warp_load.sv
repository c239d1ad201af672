// Target warp load decode

(* keep_hierarchy *)
module imd_target_warp_load
  import imd_pkg::*;
  import imd_target_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault,
    parameter type lmem_req_t = imd_pkg::lmem_req_t,
    parameter int unsigned Entries = 2,
    localparam int unsigned EntryW = (Entries > 1) ? $clog2(Entries) : 1,
    localparam int unsigned CodeW = bank_word_bits(Cfg)
) (
    input  logic                                                 clk,
    input  logic                                                 rst_n,
    input  logic       [    SmW-1:0]                             node_id_i,
    // Warp leaving the local queue
    input  logic                                                 push_i,
    input  lmem_req_t                                            req_i,
    // Decode register
    output logic       [Entries-1:0]                             entry_write_o,
    output logic       [Entries-1:0][Lanes-1:0]                  entry_active_o,
    output logic       [Entries-1:0][Lanes-1:0]                  entry_pending_o,
    output logic       [Entries-1:0][Lanes-1:0]                  entry_partial_o,
    output logic       [Entries-1:0][Lanes-1:0][WordOffsetW-1:0] entry_word_o,
    output logic       [Entries-1:0][Lanes-1:0][            3:0] entry_byte_en_o,
    output logic       [Entries-1:0][Lanes-1:0][      CodeW-1:0] entry_code_o,
    output logic       [Entries-1:0][Lanes-1:0][      LaneW-1:0] entry_leader_o,
    // Response slot allocation in the cycle after the push
    output logic                                                 alloc_o,
    output logic                                                 alloc_write_o,
    output logic       [  Lanes-1:0]                             alloc_range_o,
    output logic       [  Lanes-1:0]                             alloc_wait_o,
    output logic       [  Lanes-1:0][LaneW-1:0]                  alloc_leader_o,
    output err_event_t                                           reject_o
);

  localparam int unsigned Words = Cfg.smem_kib * 256;

  typedef logic [Lanes-1:0] lanes_t;

  lanes_t                              in_range;
  lanes_t                              usable;
  lanes_t                              duplicate;
  logic   [      Lanes-1:0][Lanes-1:0] same_word;
  lanes_t [            3:0]            byte_writers;
  lanes_t [            3:0]            last_writer;

  // Decoded warp
  lanes_t                              load_range;
  lanes_t                              load_pending;
  lanes_t                              load_partial;
  lanes_t                              load_wait;
  logic   [      Lanes-1:0][LaneW-1:0] load_leader;
  logic   [      Lanes-1:0][      3:0] load_byte_en;
  logic   [      Lanes-1:0][     31:0] load_data;
  logic   [      Lanes-1:0][CodeW-1:0] load_code;
  logic   [WordOffsetW-1:0]            range_word;
  logic   [     EntryW-1:0]            write_ptr;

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
      earlier           = lowest_lane(same_word[lane] & lanes_t'((64'(1) << lane) - 1));
      duplicate[lane]   = earlier != '0;
      load_leader[lane] = duplicate[lane] ? lane_index(earlier) : LaneW'(lane);
    end
  end

  assign load_pending = usable & ~duplicate;
  assign load_range   = req_i.active & ~in_range;

  // Report the lowest lane out of range
  always_comb begin
    lanes_t first_range;
    first_range = lowest_lane(load_range);
    range_word  = '0;
    for (int lane = 0; lane < Lanes; lane++) begin
      range_word = range_word | (first_range[lane] ? req_i.word[lane] : '0);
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
      load_data[lane] = '0;
      for (int index = 0; index < 4; index++) begin
        lanes_t sources;
        sources = same_word[lane] & last_writer[index];
        load_byte_en[lane][index] = sources != '0;
        for (int other = lane; other < Lanes; other++) begin
          load_data[lane][8*index+:8] |= sources[other] ? req_i.data[other][8*index+:8] : 8'h00;
        end
      end
    end

    assign load_partial[lane] = req_i.write && load_byte_en[lane] != 4'hf;
  end

  // Encode the merged words before they are registered
  for (genvar lane = 0; lane < Lanes; lane++) begin : g_encode
    if (Cfg.ecc) begin : g_ecc
      logic [EccWordW-1:0] code;
      imd_secded_enc u_encode (
          .data_i(load_data[lane]),
          .code_o(code)
      );
      assign load_code[lane] = CodeW'(code);
    end else begin : g_plain
      assign load_code[lane] = CodeW'(load_data[lane]);
    end
  end

  // Lanes on one word share one access, the lowest lane leading
  assign load_wait = req_i.write ? load_pending & load_partial : usable;

  // Fill the decode entries in turn
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr <= '0;
    end else if (push_i) begin
      write_ptr <= (write_ptr == EntryW'(Entries - 1)) ? '0 : write_ptr + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    for (int entry = 0; entry < Entries; entry++) begin
      if (push_i && write_ptr == EntryW'(entry)) begin
        entry_write_o[entry]   <= req_i.write;
        entry_active_o[entry]  <= usable;
        entry_pending_o[entry] <= load_pending;
        entry_partial_o[entry] <= load_partial;
        entry_word_o[entry]    <= req_i.word;
        entry_byte_en_o[entry] <= load_byte_en;
        entry_code_o[entry]    <= load_code;
        entry_leader_o[entry]  <= load_leader;
      end
    end
  end

  // Allocate the response slot and report a lane out of range in the next cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_o  <= 1'b0;
      reject_o <= '0;
    end else begin
      alloc_o        <= push_i;
      reject_o.valid <= 1'b0;
      if (push_i && load_range != '0) begin
        reject_o.valid  <= 1'b1;
        reject_o.kind   <= ErrRange;
        reject_o.source <= node_id_i;
        reject_o.offset <= OffsetW'({range_word, 2'b00});
      end
    end
  end

  always_ff @(posedge clk) begin
    if (push_i) begin
      alloc_write_o  <= req_i.write;
      alloc_range_o  <= load_range;
      alloc_wait_o   <= load_wait;
      alloc_leader_o <= load_leader;
    end
  end

`ifndef SYNTHESIS
  pending_only_usable_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (load_pending & ~usable) == '0 && (usable == '0 || load_pending != '0));
  for (genvar lane = 0; lane < Lanes; lane++) begin : g_checks
    leader_shares_word_a :
    assert property (@(posedge clk) disable iff (!rst_n)
                     usable[lane] |-> int'(load_leader[lane]) <= lane
                                      && load_pending[load_leader[lane]]
                                      && req_i.word[load_leader[lane]] == req_i.word[lane]);
  end
`endif

endmodule
