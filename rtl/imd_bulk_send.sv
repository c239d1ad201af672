// Bulk packet buffer and flit sender

module imd_bulk_send
  import imd_pkg::*;
#(
  parameter type         req_flit_t = imd_pkg::req_flit_t,
  parameter type         lmem_rsp_t = imd_pkg::lmem_rsp_t,
  parameter int unsigned Packets    = 5
) (
  input  logic                     clk,
  input  logic                     rst_n,
  input  logic [          SmW-1:0] node_id_i,
  input  logic [   ClusterIdW-1:0] cluster_i,
  // Packet descriptors, pushed when the read is issued
  output logic                     desc_ready_o,
  input  logic                     desc_valid_i,
  input  logic [    CopyW-1:0]     desc_copy_i,
  input  logic [   MaxSms-1:0]     desc_dest_i,
  input  logic [  SectorW-1:0]     desc_sector_i,
  input  logic [            7:0]   desc_chunks_i,
  input  logic                     desc_last_i,
  input  logic                     desc_epoch_i,
  input  logic                     desc_txbar_en_i,
  input  logic [ BarrierW-1:0]     desc_txbar_i,
  // Read data, in issue order
  input  logic                     read_valid_i,
  input  lmem_rsp_t                read_i,
  // Bulk channel
  output logic                     net_valid_o,
  input  logic                     net_ready_i,
  output req_flit_t                net_flit_o,
  // A flit of this copy carried a poisoned source word
  output logic                     poison_o,
  output logic [    CopyW-1:0]     poison_copy_o,
  output logic                     empty_o
);

  localparam int unsigned CountW = $clog2(Packets + 1);
  localparam int unsigned HalfLanes = Lanes / 2;

  typedef struct packed {
    logic [CopyW-1:0]    copy;
    logic [MaxSms-1:0]   dest;
    logic [SectorW-1:0]  sector;
    logic [7:0]          chunks;
    logic                last;
    logic                epoch;
    logic                txbar_en;
    logic [BarrierW-1:0] txbar;
  } desc_t;

  // Keep each half of the packet data, and the poison, in its own FIFO, so that no array is
  // larger than the flow's 4,096-bit memory limit
  typedef logic [HalfLanes-1:0][31:0] half_t;

  desc_t              desc_push;
  desc_t              desc;
  logic               desc_valid;
  logic               desc_pop;
  logic [CountW-1:0]  desc_count;
  half_t              packet_low;
  half_t              packet_high;
  logic [Lanes-1:0]   poison;
  logic               packet_valid;
  logic               high_valid;
  logic               packet_push_ready;
  logic               high_push_ready;
  logic [CountW-1:0]  packet_count;
  logic [CountW-1:0]  high_count;
  logic [1:0]         flit_q;
  logic [3:0]         flit_used;
  logic [3:0]         flit_left;
  logic [1:0]         flit;
  logic               flit_final;
  logic [7:0]         flit_lanes;
  logic               send;
  req_flit_t          flit_next;
  logic               net_valid_q;
  logic               unused_poison_ready;
  logic               unused_poison_valid;
  logic [CountW-1:0]  unused_poison_count;
  logic               unused_range;

  // Queue descriptors in issue order
  always_comb begin
    desc_push          = '0;
    desc_push.copy     = desc_copy_i;
    desc_push.dest     = desc_dest_i;
    desc_push.sector   = desc_sector_i;
    desc_push.chunks   = desc_chunks_i;
    desc_push.last     = desc_last_i;
    desc_push.epoch    = desc_epoch_i;
    desc_push.txbar_en = desc_txbar_en_i;
    desc_push.txbar    = desc_txbar_i;
  end

  imd_fifo #(
    .entry_t(desc_t),
    .Depth(Packets)
  ) u_desc (
    .clk(clk),
    .rst_n(rst_n),
    .push_valid_i(desc_valid_i),
    .push_ready_o(desc_ready_o),
    .push_data_i(desc_push),
    .pop_valid_o(desc_valid),
    .pop_ready_i(desc_pop),
    .pop_data_o(desc),
    .count_o(desc_count)
  );

  // Keep read data; a descriptor reserves its entry, so a response always fits
  imd_fifo #(
    .entry_t(half_t),
    .Depth(Packets)
  ) u_packet_low (
    .clk(clk),
    .rst_n(rst_n),
    .push_valid_i(read_valid_i),
    .push_ready_o(packet_push_ready),
    .push_data_i(read_i.data[0+:HalfLanes]),
    .pop_valid_o(packet_valid),
    .pop_ready_i(desc_pop),
    .pop_data_o(packet_low),
    .count_o(packet_count)
  );

  imd_fifo #(
    .entry_t(half_t),
    .Depth(Packets)
  ) u_packet_high (
    .clk(clk),
    .rst_n(rst_n),
    .push_valid_i(read_valid_i),
    .push_ready_o(high_push_ready),
    .push_data_i(read_i.data[HalfLanes+:HalfLanes]),
    .pop_valid_o(high_valid),
    .pop_ready_i(desc_pop),
    .pop_data_o(packet_high),
    .count_o(high_count)
  );

  imd_fifo #(
    .entry_t(logic [Lanes-1:0]),
    .Depth(Packets)
  ) u_poison (
    .clk(clk),
    .rst_n(rst_n),
    .push_valid_i(read_valid_i),
    .push_ready_o(unused_poison_ready),
    .push_data_i(read_i.poison),
    .pop_valid_o(unused_poison_valid),
    .pop_ready_i(desc_pop),
    .pop_data_o(poison),
    .count_o(unused_poison_count)
  );

  // Range errors cannot occur, because the copy was checked against the memory size
  assign unused_range = ^read_i.range_err;

  // Find the next flit with bytes in it
  always_comb begin
    for (int unsigned index = 0; index < 4; index++) begin
      flit_used[index] = |desc.chunks[2*index+:2];
      flit_left[index] = flit_used[index] && (2'(index) >= flit_q);
    end
    flit = '0;
    for (int index = 3; index >= 0; index--) begin
      if (flit_left[index]) begin
        flit = 2'(index);
      end
    end
    flit_final = (flit_left & ~(4'b0001 << flit)) == '0;
    flit_lanes = 8'(poison >> (8 * flit));
  end

  // Form the flit
  always_comb begin
    flit_next           = '0;
    flit_next.dest      = desc.dest;
    flit_next.source    = node_id_i;
    flit_next.cluster   = cluster_i;
    flit_next.op        = ReqBulk;
    flit_next.sector    = desc.sector + SectorW'(flit);
    flit_next.epoch     = desc.epoch;
    flit_next.txbar_en  = desc.txbar_en;
    flit_next.txbar     = desc.txbar;
    flit_next.copy      = desc.copy;
    flit_next.copy_last = desc.last && flit_final;
    flit_next.data      = flit[1] ? packet_high[8*flit[0]+:8] : packet_low[8*flit[0]+:8];
    for (int unsigned chunk = 0; chunk < 2; chunk++) begin
      flit_next.byte_en[16*chunk+:16] = {16{desc.chunks[2*flit+chunk]}};
    end
  end

  // Move the flit into the link register whenever that register empties
  assign send = desc_valid && packet_valid && (!net_valid_q || net_ready_i);
  assign desc_pop = send && flit_final;

  // Drive the valid port from its own copy. Both registers are kept, because synthesis would
  // otherwise merge them and put the fanout buffers back in front of the port.
  (* keep *)
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      net_valid_q <= 1'b0;
    end else if (send) begin
      net_valid_q <= 1'b1;
    end else if (net_ready_i) begin
      net_valid_q <= 1'b0;
    end
  end

  (* keep *)
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      net_valid_o <= 1'b0;
    end else if (send) begin
      net_valid_o <= 1'b1;
    end else if (net_ready_i) begin
      net_valid_o <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (send) begin
      net_flit_o <= flit_next;
    end
  end


  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flit_q <= '0;
    end else if (send) begin
      flit_q <= flit_final ? '0 : flit + 1'b1;
    end
  end

  // Report poisoned words of the active chunks
  always_comb begin
    poison_o = '0;
    for (int unsigned lane = 0; lane < 8; lane++) begin
      poison_o |= send && flit_lanes[lane] && desc.chunks[2*flit+lane/4];
    end
  end

  assign poison_copy_o = desc.copy;
  assign empty_o = !desc_valid && !net_valid_q;

`ifndef SYNTHESIS
  packet_room_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   read_valid_i |-> packet_push_ready && high_push_ready);
  data_follows_desc_a :
  assert property (@(posedge clk) disable iff (!rst_n) packet_count <= desc_count);
  halves_in_step_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   high_count == packet_count && high_valid == packet_valid);
  packets_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n) int'(desc_count) <= int'(Packets));
  desc_has_bytes_a :
  assert property (@(posedge clk) disable iff (!rst_n) desc_valid |-> desc.chunks != '0);
  flit_has_bytes_a :
  assert property (@(posedge clk) disable iff (!rst_n) desc_valid && packet_valid |-> |flit_left);
  flit_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   net_valid_o && !net_ready_i |=> net_valid_o && $stable(net_flit_o));
  port_copy_a :
  assert property (@(posedge clk) disable iff (!rst_n) net_valid_o == net_valid_q);
`endif

endmodule
