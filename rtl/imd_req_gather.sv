// Flit gather

(* keep_hierarchy *)
module imd_req_gather
  import imd_pkg::*;
  import imd_req_pkg::*;
#(
    parameter type req_flit_t = imd_pkg::req_flit_t,
    parameter int unsigned Buffers = 2
) (
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  logic       [       SmW-1:0]                     node_id_i,
    input  logic       [ClusterIdW-1:0]                     cluster_i,
    input  logic                                            epoch_i,
    // Flit selected this cycle
    input  logic                                            select_i,
    input  logic                                            select_buf_i,
    input  logic       [     Lanes-1:0]                     select_lanes_i,
    input  logic       [      TagW-1:0]                     select_tag_i,
    input  logic                                            select_last_i,
    input  logic                                            select_own_i,
    input  logic       [     AddrW-1:0]                     select_addr_i,
    input  logic       [       SmW-1:0]                     select_dest_i,
    input  issue_cmd_t                                      select_cmd_i,
    input  logic       [           2:0]                     select_size_i,
    input  logic       [     Lanes-1:0][     SubW-1:0]      select_offset_i,
    // Lane images of the buffer in the gather stage
    input  logic       [     Lanes-1:0][LaneBytes-1:0][7:0] image_i,
    // Flit toward the injection queue
    output logic                                            flit_valid_o,
    output req_flit_t                                       flit_o,
    output logic                                            flit_own_o,
    output logic                                            flit_write_o,
    output logic       [       SmW-1:0]                     flit_dest_o,
    // Flit in the gather stage, for buffer release
    output logic                                            gather_buf_o,
    output logic                                            gather_last_o,
    output logic       [     Lanes-1:0]                     gather_lanes_o,
    output logic       [AddrW-SubW-1:0]                     gather_sector_o,
    // Offset of a posted flit, kept for its error report
    output logic                                            note_o,
    output logic       [      TagW-1:0]                     note_tag_o,
    output logic       [   OffsetW-1:0]                     note_offset_o
);

  typedef logic [Lanes-1:0][LaneBytes-1:0][7:0] lane_image_t;

  logic                          flit_q_valid;
  logic                          flit_q_buf;
  logic [   Lanes-1:0]           flit_q_lanes;
  logic [   Lanes-1:0][SubW-1:0] flit_q_offset;
  logic [   AddrW-1:0]           flit_q_addr;
  logic [     SmW-1:0]           flit_q_dest;
  op_e                           flit_q_op;
  amo_e                          flit_q_amo;
  logic                          flit_q_txbar_en;
  logic [BarrierW-1:0]           flit_q_txbar;
  logic [         2:0]           flit_q_size;
  logic [    TagW-1:0]           flit_q_tag;
  logic                          flit_q_last;
  logic                          flit_q_own;
  logic                          flit_q_epoch;

  // Carry what the gather needs, so only the lane images are selected by buffer. The fields load
  // every cycle and count only with the valid bit, which keeps the fire signal's fanout small.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flit_q_valid <= 1'b0;
      flit_q_buf   <= 1'b0;
      flit_q_lanes <= '0;
      flit_q_tag   <= '0;
      flit_q_last  <= 1'b0;
      flit_q_own   <= 1'b0;
      flit_q_epoch <= 1'b0;
    end else begin
      flit_q_valid <= select_i;
      flit_q_buf   <= select_buf_i;
      flit_q_lanes <= select_lanes_i;
      flit_q_tag   <= select_tag_i;
      flit_q_last  <= select_last_i;
      flit_q_own   <= select_own_i;
      flit_q_epoch <= epoch_i;
    end
  end

  always_ff @(posedge clk) begin
    flit_q_addr     <= select_addr_i;
    flit_q_dest     <= select_dest_i;
    flit_q_op       <= select_cmd_i.op;
    flit_q_amo      <= select_cmd_i.amo;
    flit_q_txbar_en <= select_cmd_i.txbar_en;
    flit_q_txbar    <= select_cmd_i.txbar[OffsetW-1:3];
    flit_q_size     <= select_size_i;
    flit_q_offset   <= select_offset_i;
  end

  // Gather the header and data of the flit
  logic                                   gather_cas;
  logic        [     SubW-1:0]            gather_mask;
  lane_image_t                            gather_image;
  logic        [FlitBytes-1:0][Lanes-1:0] byte_cover;
  logic        [FlitBytes-1:0][Lanes-1:0] data_cover;
  logic        [FlitBytes-1:0][LaneW-1:0] winner;
  logic        [FlitBytes-1:0]            data_any;
  logic        [FlitBytes-1:0]            byte_en;
  logic        [ FlitBits-1:0]            flit_data;

  assign gather_cas   = (flit_q_op == OpAtomic) && (flit_q_amo == AmoCas);
  assign gather_mask  = block_mask(flit_q_size);
  assign gather_image = image_i;

  always_comb begin
    // Mark the bytes each lane covers, by sector position and by payload position
    for (int position = 0; position < FlitBytes; position++) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        logic [SubW-1:0] differ;
        differ = SubW'(position) ^ flit_q_offset[lane];
        byte_cover[position][lane] = flit_q_lanes[lane] && ((differ & gather_mask) == '0);
        data_cover[position][lane] = gather_cas ?
            (flit_q_lanes[lane] && ((differ & gather_mask & SubW'(5'h0f)) == '0)) :
            byte_cover[position][lane];
      end
      byte_en[position]  = (byte_cover[position] != '0);
      data_any[position] = (data_cover[position] != '0);

      // Let the highest lane win a byte written twice
      winner[position]   = '0;
      for (int lane = 0; lane < Lanes; lane++) begin
        if (data_cover[position][lane]) begin
          winner[position] = LaneW'(lane);
        end
      end
    end

    // Select each payload byte from its winning lane's image
    for (int position = 0; position < FlitBytes; position++) begin
      logic [3:0] image_byte;
      image_byte = gather_cas ? {position[4], position[2:0]} : position[3:0];
      flit_data[8*position+:8] = {8{data_any[position]}} &
          gather_image[winner[position]][image_byte];
    end
  end

  // Assemble the flit
  always_comb begin
    flit_o = '0;
    flit_o.dest = MaxSms'(1) << flit_q_dest;
    flit_o.source = node_id_i;
    flit_o.cluster = cluster_i;
    unique case (flit_q_op)
      OpStore: flit_o.op = ReqStore;
      OpAtomic: flit_o.op = ReqAtomic;
      OpTxbarExpect: flit_o.op = ReqTxbarExpect;
      OpTxbarArrive: flit_o.op = ReqTxbarArrive;
      default: flit_o.op = ReqLoad;
    endcase
    flit_o.amo = flit_q_amo;
    flit_o.wide = (flit_q_op == OpAtomic) && (flit_q_size == 3'd3);
    flit_o.sector = flit_q_addr[OffsetW-1:SubW];
    flit_o.byte_en = byte_en;
    flit_o.tag = flit_q_tag;
    flit_o.epoch = flit_q_epoch;
    if (flit_q_op == OpStore) begin
      flit_o.txbar_en = flit_q_txbar_en;
      flit_o.txbar = flit_q_txbar;
    end else if (is_txbar(flit_q_op)) begin
      flit_o.txbar_en = 1'b1;
      flit_o.txbar = flit_q_addr[OffsetW-1:3];
    end
    flit_o.data = flit_data;
  end

  assign flit_valid_o = flit_q_valid;
  assign flit_own_o = flit_q_own;
  assign flit_write_o = (flit_q_op != OpLoad);
  assign flit_dest_o = flit_q_dest;

  // Keep the offset of posted flits for error reports
  assign note_o = flit_q_valid && is_posted(flit_q_op);
  assign note_tag_o = flit_q_tag;
  assign note_offset_o = addr_offset(flit_q_addr);

  assign gather_buf_o = flit_q_buf;
  assign gather_last_o = flit_q_last;
  assign gather_lanes_o = flit_q_lanes;
  assign gather_sector_o = flit_q_addr[AddrW-1:SubW];

  // Leave the command fields that select nothing here
  logic unused_cmd;
  assign unused_cmd = ^{select_cmd_i.size, select_cmd_i.warp, select_cmd_i.active,
                        select_cmd_i.scope, select_cmd_i.phase, select_cmd_i.addr,
                        select_cmd_i.rank_mask, select_cmd_i.source_offset, select_cmd_i.bytes,
                        select_cmd_i.txbar[2:0]};

`ifndef SYNTHESIS
  flit_has_lanes_a :
  assert property (@(posedge clk) disable iff (!rst_n) flit_q_valid |-> flit_q_lanes != '0);
  flit_from_one_buffer_a :
  assert property (@(posedge clk) disable iff (!rst_n) flit_q_valid |-> int'(flit_q_buf) < Buffers);
`endif

endmodule
