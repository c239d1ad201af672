// Scope acknowledgment counters

module imd_scope_count
  import imd_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault,
    localparam int unsigned Sms = Cfg.cluster_sms
) (
    input  logic                          clk,
    /* verilator lint_off SYNCASYNCNET */  // The assertions sample rst_n in disable iff
    input  logic                          rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic [   SmW-1:0]             node_id_i,
    input  logic                          epoch_i,
    // Flits sent and acknowledged
    input  logic                          write_sent_i,
    input  logic [   SmW-1:0]             write_sent_dest_i,
    input  logic                          write_sent_epoch_i,
    input  logic                          write_acked_i,
    input  logic [   SmW-1:0]             write_acked_source_i,
    input  logic                          write_acked_epoch_i,
    // Local-port writes accepted and performed
    input  logic                          local_write_i,
    input  logic                          local_write_done_i,
    // Bulk copies counted and acknowledged
    input  logic                          bulk_count_i,
    input  logic [MaxSms-1:0]             bulk_count_mask_i,
    input  logic                          bulk_acked_i,
    input  logic [   SmW-1:0]             bulk_acked_source_i,
    input  logic                          bulk_acked_epoch_i,
    // Non-zero counters by epoch and physical destination
    output logic [       1:0][MaxSms-1:0] pending_o,
    output logic                          any_o,
    output logic                          any_next_o
);

  // A tracker, a local write or a copy each hold one count. Every counted local write holds an
  // owner entry of the local port merge, because the merge reports a write one cycle after
  // taking it and the target reports it performed no later than the cycle in which the merge
  // takes its response and frees the entry. So LocalWrites equals the merge's LocalPending.
  localparam int unsigned CountMax = Cfg.trackers + LocalWrites + Copies;
  localparam int unsigned CountW = $clog2(CountMax + 1);
  localparam int unsigned LocalW = $clog2(LocalWrites + 1);

  logic [1:0][   Sms-1:0][CountW-1:0] count;
  logic [1:0][   Sms-1:0][       1:0] raise;
  logic [1:0][   Sms-1:0][       1:0] lower;
  logic [1:0][LocalW-1:0]             local_count;
  logic                               local_done_epoch;

  // Retire local writes oldest epoch first, because they are performed in acceptance order and an
  // epoch is entered only once its earlier writes are all done
  assign local_done_epoch = (local_count[!epoch_i] != '0) ? !epoch_i : epoch_i;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      local_count <= '0;
    end else begin
      for (int epoch = 0; epoch < 2; epoch++) begin
        local_count[epoch] <= local_count[epoch] +
            LocalW'(local_write_i && (epoch_i == 1'(epoch))) -
            LocalW'(local_write_done_i && (local_done_epoch == 1'(epoch)));
      end
    end
  end

  // Sum the events of each counter
  always_comb begin
    for (int epoch = 0; epoch < 2; epoch++) begin
      for (int dest = 0; dest < Sms; dest++) begin
        logic own;
        logic current;
        own = (node_id_i == SmW'(dest));
        current = (epoch_i == 1'(epoch));
        raise[epoch][dest] = 2'(write_sent_i && (write_sent_dest_i == SmW'(dest)) &&
                                (write_sent_epoch_i == 1'(epoch))) +
            2'(local_write_i && own && current) +
            2'(bulk_count_i && bulk_count_mask_i[dest] && current);
        lower[epoch][dest] = 2'(write_acked_i && (write_acked_source_i == SmW'(dest)) &&
                                (write_acked_epoch_i == 1'(epoch))) +
            2'(local_write_done_i && own && (local_done_epoch == 1'(epoch))) +
            2'(bulk_acked_i && (bulk_acked_source_i == SmW'(dest)) &&
               (bulk_acked_epoch_i == 1'(epoch)));
      end
    end
  end

  // Update the counters, with a register for each counter that is not zero
  logic [1:0][Sms-1:0][CountW-1:0] count_next;
  logic [1:0][Sms-1:0]             pending;

  always_comb begin
    for (int epoch = 0; epoch < 2; epoch++) begin
      for (int dest = 0; dest < Sms; dest++) begin
        count_next[epoch][dest] = count[epoch][dest] + CountW'(raise[epoch][dest]) -
            CountW'(lower[epoch][dest]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count   <= '0;
      pending <= '0;
      any_o   <= 1'b0;
    end else begin
      count <= count_next;
      for (int epoch = 0; epoch < 2; epoch++) begin
        for (int dest = 0; dest < Sms; dest++) begin
          pending[epoch][dest] <= (count_next[epoch][dest] != '0);
        end
      end
      any_o <= (count_next != '0);
    end
  end

  assign any_next_o = (count_next != '0);

  always_comb begin
    pending_o = '0;
    for (int epoch = 0; epoch < 2; epoch++) begin
      for (int dest = 0; dest < Sms; dest++) begin
        pending_o[epoch][dest] = pending[epoch][dest];
      end
    end
  end

`ifndef SYNTHESIS
  pending_matches_count_a :
  assert property (@(posedge clk) disable iff (!rst_n) any_o == (count != '0));
  for (genvar epoch = 0; epoch < 2; epoch++) begin : g_epoch_checks
    for (genvar dest = 0; dest < Sms; dest++) begin : g_dest_checks
      count_no_underflow_a :
      assert property (@(posedge clk) disable iff (!rst_n)
                       CountW'(lower[epoch][dest]) <=
                       count[epoch][dest] + CountW'(raise[epoch][dest]));
      count_no_overflow_a :
      assert property (@(posedge clk) disable iff (!rst_n)
                       {1'b0, count[epoch][dest]} + (CountW + 1)'(raise[epoch][dest]) <=
                       (CountW + 1)'(CountMax));
    end
    local_no_underflow_a :
    assert property (@(posedge clk) disable iff (!rst_n)
                     local_write_done_i && (local_done_epoch == 1'(epoch)) |->
                     local_count[epoch] != '0);
    local_no_overflow_a :
    assert property (@(posedge clk) disable iff (!rst_n)
                     local_write_i && (epoch_i == 1'(epoch)) |->
                     local_count[epoch] != LocalW'(LocalWrites));
  end
  sent_in_range_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   write_sent_i |-> int'(write_sent_dest_i) < Sms);
  acked_in_range_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   write_acked_i |-> int'(write_acked_source_i) < Sms);
  localparam logic [MaxSms-1:0] InCluster = MaxSms'((64'd1 << Sms) - 64'd1);

  bulk_mask_in_range_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   bulk_count_i |-> (bulk_count_mask_i & ~InCluster) == '0);
`endif

endmodule
