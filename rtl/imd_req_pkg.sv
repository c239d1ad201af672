// Request agent helpers

package imd_req_pkg;

  import imd_pkg::*;

  // Lane image and sector offset
  localparam int unsigned LaneBytes = 16;
  localparam int unsigned SubW = 5;

  // Lane and warp masks share one picker, sized for the wider
  localparam int unsigned PickW = (Warps > Lanes) ? Warps : Lanes;

  // Lowest set bit as a one-hot vector
  function automatic logic [PickW-1:0] lowest_onehot(logic [PickW-1:0] vector);
    logic [PickW-1:0] below;
    below = vector << 1;
    for (int step = 1; step < PickW; step = step * 2) begin
      below = below | (below << step);
    end
    return vector & ~below;
  endfunction

  // Offset bits that name the lane's aligned block inside a sector
  function automatic logic [SubW-1:0] block_mask(logic [2:0] size);
    return (size > 3'd4) ? '0 : ~((SubW'(1) << size) - SubW'(1));
  endfunction

  // Units that take side commands and return their completions
  localparam int unsigned SideUnits = 3;
  localparam int unsigned SideScope = 0;
  localparam int unsigned SideWait = 1;
  localparam int unsigned SideBulk = 2;

  // Instruction classes
  function automatic bit is_txbar(op_e op);
    return op inside {OpTxbarExpect, OpTxbarArrive};
  endfunction

  function automatic bit is_memory(op_e op);
    return op inside {OpLoad, OpStore, OpAtomic, OpTxbarExpect, OpTxbarArrive};
  endfunction

  function automatic bit is_side(op_e op);
    return op inside {OpTxbarWait, OpBulk, OpFenceRel, OpFenceAcq, OpCbarArrive, OpCbarWait};
  endfunction

  function automatic bit is_posted(op_e op);
    return op inside {OpStore, OpTxbarExpect, OpTxbarArrive};
  endfunction

  function automatic logic [SideUnits-1:0] side_unit(op_e op);
    logic [SideUnits-1:0] unit;
    unit = '0;
    if (op inside {OpFenceRel, OpFenceAcq, OpCbarArrive, OpCbarWait}) begin
      unit[SideScope] = 1'b1;
    end else if (op == OpTxbarWait) begin
      unit[SideWait] = 1'b1;
    end else begin
      unit[SideBulk] = 1'b1;
    end
    return unit;
  endfunction

endpackage
