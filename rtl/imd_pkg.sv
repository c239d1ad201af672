// Imst-DSM package

`ifndef IMD_CLUSTER_SMS
`define IMD_CLUSTER_SMS 16
`endif
`ifndef IMD_SMEM_KIB
`define IMD_SMEM_KIB 256
`endif
`ifndef IMD_BANKS
`define IMD_BANKS 32
`endif
`ifndef IMD_TRACKERS
`define IMD_TRACKERS 64
`endif

package imd_pkg;

  // Feature bits, cleared by IMD_NO_<FEATURE> at build time
`ifdef IMD_NO_MCAST
  localparam bit FeatureMcast = 1'b0;
`else
  localparam bit FeatureMcast = 1'b1;
`endif
`ifdef IMD_NO_FPAMO
  localparam bit FeatureFpamo = 1'b0;
`else
  localparam bit FeatureFpamo = 1'b1;
`endif
`ifdef IMD_NO_ECC
  localparam bit FeatureEcc = 1'b0;
`else
  localparam bit FeatureEcc = 1'b1;
`endif

  // Build configuration
  typedef struct packed {
    int unsigned cluster_sms;
    int unsigned smem_kib;
    int unsigned banks;
    int unsigned trackers;
    bit          mcast;
    bit          fpamo;
    bit          ecc;
  } cfg_t;

  localparam cfg_t CfgDefault = '{
      cluster_sms: `IMD_CLUSTER_SMS,
      smem_kib: `IMD_SMEM_KIB,
      banks: `IMD_BANKS,
      trackers: `IMD_TRACKERS,
      mcast: FeatureMcast,
      fpamo: FeatureFpamo,
      ecc: FeatureEcc
  };

  // Block identity
  localparam logic [31:0] BlockId = 32'h494D_4453;
  localparam logic [31:0] BlockVersion = 32'h0001_0000;

  // Fixed widths, sized for the largest build
  localparam int unsigned MaxSms = 16;
  localparam int unsigned SmW = 4;
  localparam int unsigned Lanes = 32;
  localparam int unsigned LaneW = 5;
  localparam int unsigned Warps = 64;
  localparam int unsigned WarpW = 6;
  localparam int unsigned RankW = 4;
  localparam int unsigned OffsetW = 18;
  localparam int unsigned AddrW = RankW + OffsetW;
  localparam int unsigned WordOffsetW = OffsetW - 2;
  localparam int unsigned FlitBytes = 32;
  localparam int unsigned FlitBits = 8 * FlitBytes;
  localparam int unsigned FlitWords = FlitBytes / 4;
  localparam int unsigned SectorW = OffsetW - 5;
  localparam int unsigned BarrierW = OffsetW - 3;
  localparam int unsigned MaxTrackers = 128;
  localparam int unsigned TagW = 7;
  localparam int unsigned ClusterIdW = 8;
  localparam int unsigned Copies = 8;
  localparam int unsigned CopyW = 3;
  localparam int unsigned BulkBytesW = 17;
  localparam int unsigned BeatBits = Lanes * 32;
  localparam int unsigned ApbAddrW = 12;
  localparam int unsigned ShareW = 5;
  localparam int unsigned DataWordW = 32;
  localparam int unsigned EccWordW = 39;

  // Link buffering
  localparam int unsigned RouterInDepth = 8;
  localparam int unsigned TargetQueueDepth = 8;
  localparam int unsigned ResponseQueueDepth = 8;

  // Local port merge. A local request returns in six cycles alone but in eight within a stream of
  // one warp per cycle, and the merge covers the stream. It keeps one request more than the round
  // trip, because a response frees its entry only in the next cycle.
  localparam int unsigned LocalRoundTrip = 8;
  localparam int unsigned LocalPending = LocalRoundTrip + 1;
  localparam int unsigned LocalWrites = LocalPending;

  // Request network channels
  localparam int unsigned ChannelOrdered = 0;
  localparam int unsigned ChannelBulk = 1;
  localparam int unsigned ReqChannels = 2;
  localparam int unsigned RspChannels = 1;

  // Derived sizes
  function automatic int unsigned smem_bytes(cfg_t cfg);
    return cfg.smem_kib * 1024;
  endfunction

  function automatic int unsigned bank_rows(cfg_t cfg);
    return (cfg.smem_kib * 256) / cfg.banks;
  endfunction

  function automatic int unsigned bank_word_bits(cfg_t cfg);
    return cfg.ecc ? EccWordW : DataWordW;
  endfunction

  // Warp instruction opcodes
  typedef enum logic [3:0] {
    OpLoad        = 4'h0,
    OpStore       = 4'h1,
    OpAtomic      = 4'h2,
    OpTxbarExpect = 4'h3,
    OpTxbarArrive = 4'h4,
    OpTxbarWait   = 4'h5,
    OpBulk        = 4'h6,
    OpFenceRel    = 4'h7,
    OpFenceAcq    = 4'h8,
    OpCbarArrive  = 4'h9,
    OpCbarWait    = 4'ha
  } op_e;

  // Atomic functions
  typedef enum logic [3:0] {
    AmoAdd   = 4'h0,
    AmoMinS  = 4'h1,
    AmoMaxS  = 4'h2,
    AmoMinU  = 4'h3,
    AmoMaxU  = 4'h4,
    AmoAnd   = 4'h5,
    AmoOr    = 4'h6,
    AmoXor   = 4'h7,
    AmoExch  = 4'h8,
    AmoCas   = 4'h9,
    AmoFAdd  = 4'ha,
    AmoFMin  = 4'hb,
    AmoFMax  = 4'hc,
    AmoHAdd2 = 4'hd,
    AmoBAdd2 = 4'he
  } amo_e;

  // Fence scopes
  typedef enum logic [1:0] {
    ScopeBlock   = 2'd0,
    ScopeCluster = 2'd1,
    ScopeDevice  = 2'd2
  } scope_e;

  // Lane and completion statuses
  typedef enum logic [2:0] {
    StOk          = 3'd0,
    StRank        = 3'd1,
    StRange       = 3'd2,
    StAlign       = 3'd3,
    StExited      = 3'd4,
    StPoison      = 3'd5,
    StUnsupported = 3'd6,
    StBulkArgs    = 3'd7
  } status_e;

  // Request flit operations
  typedef enum logic [2:0] {
    ReqLoad        = 3'd0,
    ReqStore       = 3'd1,
    ReqAtomic      = 3'd2,
    ReqTxbarExpect = 3'd3,
    ReqTxbarArrive = 3'd4,
    ReqTxbarWait   = 3'd5,
    ReqBulk        = 3'd6
  } req_op_e;

  // Response flit kinds
  typedef enum logic [1:0] {
    RspData    = 2'd0,
    RspAck     = 2'd1,
    RspBulkAck = 2'd2
  } rsp_kind_e;

  // Request flit, 32 bytes of payload with its header on sideband wires
  typedef struct packed {
    logic [MaxSms-1:0]     dest;
    logic [SmW-1:0]        source;
    logic [ClusterIdW-1:0] cluster;
    req_op_e               op;
    amo_e                  amo;
    logic                  wide;
    logic [SectorW-1:0]    sector;
    logic [FlitBytes-1:0]  byte_en;
    logic [TagW-1:0]       tag;
    logic                  epoch;
    logic                  txbar_en;
    logic [BarrierW-1:0]   txbar;
    logic [CopyW-1:0]      copy;
    logic                  copy_last;
    logic [FlitBits-1:0]   data;
  } req_flit_t;

  // Response flit
  typedef struct packed {
    logic [SmW-1:0]       dest;
    logic [SmW-1:0]       source;
    rsp_kind_e            kind;
    status_e              status;
    logic [FlitWords-1:0] poison;
    logic [TagW-1:0]      tag;
    logic                 epoch;
    logic [CopyW-1:0]     copy;
    logic [FlitBits-1:0]  data;
  } rsp_flit_t;

  // Warp instruction sideband, carried on the command beat
  typedef struct packed {
    op_e                  op;
    amo_e                 amo;
    logic [2:0]           size;
    logic [WarpW-1:0]     warp;
    logic [Lanes-1:0]     active;
    scope_e               scope;
    logic                 phase;
    logic                 txbar_en;
    logic [OffsetW-1:0]   txbar;
    logic [AddrW-1:0]     addr;
    logic [MaxSms-1:0]    rank_mask;
    logic [OffsetW-1:0]   source_offset;
    logic [31:0]          bytes;
  } issue_cmd_t;

  // Warp issue beat
  typedef struct packed {
    logic                last;
    issue_cmd_t          cmd;
    logic [BeatBits-1:0] data;
  } issue_beat_t;

  // Warp response beat
  typedef struct packed {
    op_e                       op;
    logic [WarpW-1:0]          warp;
    logic [Warps-1:0]          warp_mask;
    status_e                   status;
    status_e [Lanes-1:0]       lane_status;
    logic [1:0]                beat;
    logic                      last;
    logic [BeatBits-1:0]       data;
  } wrsp_t;

  // Local shared-memory request, one warp
  typedef struct packed {
    logic                              write;
    logic [Lanes-1:0]                  active;
    logic [Lanes-1:0][WordOffsetW-1:0] word;
    logic [Lanes-1:0][3:0]             byte_en;
    logic [Lanes-1:0][31:0]            data;
  } lmem_req_t;

  // Packet read of the bulk engine, 32 consecutive words in 16-byte chunks
  typedef struct packed {
    logic [WordOffsetW-1:0] start;
    logic [7:0]             chunks;
  } lmem_read_t;

  // Local shared-memory response
  typedef struct packed {
    logic [Lanes-1:0]       range_err;
    logic [Lanes-1:0]       poison;
    logic [Lanes-1:0][31:0] data;
  } lmem_rsp_t;

  // Per-node launch state distributed by the control unit
  typedef struct packed {
    logic                       live;
    logic [ClusterIdW-1:0]      cluster;
    logic [RankW-1:0]           rank;
    logic [RankW:0]             size;
    logic [WarpW:0]             warps;
    logic [MaxSms-1:0][SmW-1:0] rank_map;
  } node_cfg_t;

  // One-shot ECC fault injection into the next bank write of a node
  typedef struct packed {
    logic armed;
    logic double_bit;
  } ecc_inject_t;

  // What the watchdog watches in one node; start marks an item that became busy this cycle
  typedef struct packed {
    logic [MaxTrackers-1:0] tracker_busy;
    logic [MaxTrackers-1:0] tracker_start;
    logic [Copies-1:0]      copy_busy;
    logic [Copies-1:0]      copy_start;
    logic                   fence_busy;
    logic                   fence_start;
    logic [Warps-1:0]       wait_busy;
    logic [Warps-1:0]       wait_start;
  } watch_t;

  // Error log event kinds
  typedef enum logic [2:0] {
    ErrNone        = 3'd0,
    ErrCorrected   = 3'd1,
    ErrUncorrected = 3'd2,
    ErrExited      = 3'd3,
    ErrRange       = 3'd4,
    ErrLaunch      = 3'd5,
    ErrWatchdog    = 3'd6,
    ErrPosted      = 3'd7
  } err_kind_e;

  // Error report from a unit to the log: extra counts the errors of the same cycle that were not
  // reported, and extra_ce the corrected ECC errors among them. The width holds a target's worst
  // cycle (every bank of a read, two atomic words and four refusals) without saturating.
  localparam int unsigned ErrExtraW = 6;

  typedef struct packed {
    logic                 valid;
    err_kind_e            kind;
    logic [SmW-1:0]       source;
    logic [OffsetW-1:0]   offset;
    logic [ErrExtraW-1:0] extra;
    logic [ErrExtraW-1:0] extra_ce;
  } err_report_t;

  // Decode helpers
  function automatic logic [RankW-1:0] addr_rank(logic [AddrW-1:0] addr);
    return addr[AddrW-1-:RankW];
  endfunction

  function automatic logic [OffsetW-1:0] addr_offset(logic [AddrW-1:0] addr);
    return addr[OffsetW-1:0];
  endfunction

  function automatic bit amo_is_fp(amo_e amo);
    return amo inside {AmoFAdd, AmoFMin, AmoFMax, AmoHAdd2, AmoBAdd2};
  endfunction

endpackage
