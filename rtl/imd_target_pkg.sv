// Target agent internal types

package imd_target_pkg;

  import imd_pkg::*;

  // Word pairs and slots
  localparam int unsigned PairW = WordOffsetW - 1;
  localparam int unsigned FlitPosW = 3;
  localparam int unsigned SlotW = 3;
  localparam int unsigned RspSlots = 8;
  localparam int unsigned LocalSlots = 8;
  localparam int unsigned AckDepth = 4;
  localparam int unsigned PendingOpsW = 3;

  // Owner of an atomic-pipeline operation
  typedef enum logic [2:0] {
    SrcOrdered = 3'd0,
    SrcBulk    = 3'd1,
    SrcOwn     = 3'd2,
    SrcLocal   = 3'd3,
    SrcScrub   = 3'd4
  } src_e;

  // Atomic-pipeline operation kinds
  typedef enum logic [2:0] {
    AopAmo   = 3'd0,
    AopMerge = 3'd1,
    AopScrub = 3'd2,
    AopTxbar = 3'd3,
    AopWait  = 3'd4
  } aop_kind_e;

  // Phase bit of a barrier word
  localparam int unsigned BarrierPhase = 63;

  // One lane operation entering the atomic pipeline
  typedef struct packed {
    aop_kind_e        kind;
    amo_e             amo;
    logic             wide;
    logic [PairW-1:0] pair;
    logic [1:0]       words;
    logic [63:0]      operand;
    logic [63:0]      swap;
    logic [3:0]       byte_en;
    src_e             source;
    logic [SmW-1:0]   sm;
    logic [SlotW-1:0] slot;
    logic [LaneW-1:0] lane;
    logic [WarpW-1:0] warp;
  } aop_t;

  // Completion of an operation at write-back
  typedef struct packed {
    aop_kind_e        kind;
    logic             wide;
    logic [1:0]       words;
    src_e             source;
    logic [SlotW-1:0] slot;
    logic [LaneW-1:0] lane;
    logic             poison;
    logic [63:0]      old;
    logic [PairW-1:0] pair;
    logic             flip;
    logic [WarpW-1:0] warp;
  } adone_t;

  // Occupancy of one atomic-pipeline stage
  typedef struct packed {
    logic             valid;
    logic             fp;
    logic [PairW-1:0] pair;
    logic [1:0]       words;
    logic             write;
  } astage_t;

  // Response header fixed when a flit is loaded
  typedef struct packed {
    logic [SmW-1:0]       dest;
    rsp_kind_e            kind;
    status_e              status;
    logic [TagW-1:0]      tag;
    logic                 epoch;
    logic [CopyW-1:0]     copy;
    logic [FlitBytes-1:0] byte_en;
    logic [FlitWords-1:0] wait_words;
    logic                 hold;
  } rsp_head_t;

  // Bulk flit leaving the bulk head
  typedef struct packed {
    logic [SmW-1:0]   source;
    logic [CopyW-1:0] copy;
    logic             last;
    logic             epoch;
    status_e          status;
  } bulk_retire_t;

  // Error event before selection, with a mark for a second faulty word in it
  typedef struct packed {
    logic               valid;
    logic               second;
    err_kind_e          kind;
    logic [SmW-1:0]     source;
    logic [OffsetW-1:0] offset;
  } err_event_t;

  // Kinds of entries in the local queue, in acceptance order
  typedef enum logic [1:0] {
    LocalWarp = 2'd0,
    LocalFlit = 2'd1,
    LocalWait = 2'd2
  } local_kind_e;

  // Isolate the lowest set lane with a prefix OR of logarithmic depth
  function automatic logic [Lanes-1:0] lowest_lane(logic [Lanes-1:0] request);
    logic [Lanes-1:0] below;
    below = request << 1;
    for (int shift = 1; shift < Lanes; shift = shift * 2) begin
      below = below | (below << shift);
    end
    return request & ~below;
  endfunction

  // Encode a one-hot lane
  function automatic logic [LaneW-1:0] lane_index(logic [Lanes-1:0] onehot);
    logic [LaneW-1:0] index;
    index = '0;
    for (int lane = 0; lane < Lanes; lane++) begin
      index = index | (onehot[lane] ? LaneW'(lane) : '0);
    end
    return index;
  endfunction

endpackage
