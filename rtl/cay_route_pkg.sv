// Route lookup shared definitions

package cay_route_pkg;

  // Key and result fields
  localparam int unsigned TagWidth = 16;
  localparam int unsigned VrfWidth = 10;
  localparam int unsigned AddrWidth = 128;
  localparam int unsigned NextHopWidth = 16;
  localparam int unsigned LengthWidth = 8;

  // VRF table
  localparam int unsigned VrfCount = 1 << VrfWidth;
  localparam int unsigned LevelCodeWidth = 2;
  localparam int unsigned BucketIndexWidth = 15;

  // Bucket levels
  localparam int unsigned LevelCount = 4;
  localparam int unsigned Level1Buckets = 64;
  localparam int unsigned Level2Buckets = 256;
  localparam int unsigned Level3Buckets = 1024;
  localparam int unsigned RouteBuckets = 20480;
  localparam int unsigned Level1RowWords = 64;
  localparam int unsigned MacroRowWords = 256;
  localparam int unsigned UpperWordBits = 4096;
  localparam int unsigned RouteWordBits = 2048;
  localparam int unsigned UpperEntries = 46;
  localparam int unsigned RouteEntries = 23;

  // Entry and bucket word formats
  localparam int unsigned SuffixWidth = 64;
  localparam int unsigned PayloadWidth = 16;
  localparam int unsigned EntryBits = LengthWidth + SuffixWidth + PayloadWidth;
  localparam int unsigned ParityGroupBits = 128;
  localparam int unsigned UpperParityBits = UpperWordBits / ParityGroupBits;
  localparam int unsigned RouteParityBits = RouteWordBits / ParityGroupBits;
  localparam logic [LengthWidth-1:0] EmptyLength = 8'd255;
  localparam logic [LengthWidth-1:0] MaxPrefixLength = 8'd128;

  // Command path
  localparam int unsigned CmdFifoDepth = 64;
  localparam int unsigned RegWidth = 32;
  localparam int unsigned StagingWords = UpperWordBits / RegWidth;
  localparam int unsigned StagingWordIndexWidth = $clog2(StagingWords);
  localparam int unsigned ResultQueueDepth = 64;
  localparam int unsigned CounterWidth = 32;

  // Register window
  localparam int unsigned AxiAddrWidth = 12;
  localparam int unsigned AxiDataWidth = RegWidth;
  localparam int unsigned AxiStrbWidth = AxiDataWidth / 8;
  localparam int unsigned AxiRespWidth = 2;
  localparam int unsigned AxiProtWidth = 3;
  localparam logic [31:0] IdValue = 32'h4341_5952;
  localparam logic [31:0] VersionValue = 32'h0000_0100;

  // Step latencies in cycles
  localparam int unsigned LatFrontEnd = 2;
  localparam int unsigned LatVrf = 2;
  localparam int unsigned LatAddress = 1;
  localparam int unsigned LatMacro = 1;
  localparam int unsigned LatCompare = 1;
  localparam int unsigned LatSelect = 1;
  localparam int unsigned Level1FanoutStages = 0;
  localparam int unsigned Level1MuxStages = 1;
  localparam int unsigned Level2FanoutStages = 0;
  localparam int unsigned Level2MuxStages = 1;
  localparam int unsigned Level3FanoutStages = 1;
  localparam int unsigned Level3MuxStages = 2;
  localparam int unsigned RouteFanoutStages = 2;
  localparam int unsigned RouteMuxStages = 2;
  localparam int unsigned LatSpare = 1;
  localparam int unsigned LatResult = 2;
  localparam int unsigned Latency = 32;

  // Cycles of one level, from its input record to its output record
  function automatic int unsigned level_cycles(input int unsigned fanout_stages,
                                               input int unsigned mux_stages);
    return LatAddress + fanout_stages + LatMacro + mux_stages + LatCompare + LatSelect;
  endfunction

  localparam int unsigned LatLevel1 = level_cycles(Level1FanoutStages, Level1MuxStages);
  localparam int unsigned LatLevel2 = level_cycles(Level2FanoutStages, Level2MuxStages);
  localparam int unsigned LatLevel3 = level_cycles(Level3FanoutStages, Level3MuxStages);
  localparam int unsigned LatRoute = level_cycles(RouteFanoutStages, RouteMuxStages);

  // Pipeline offsets of each step's input record, counted from the accept cycle
  localparam int unsigned AtVrf = LatFrontEnd;
  localparam int unsigned AtLevel1 = AtVrf + LatVrf;
  localparam int unsigned AtLevel2 = AtLevel1 + LatLevel1;
  localparam int unsigned AtLevel3 = AtLevel2 + LatLevel2;
  localparam int unsigned AtRoute = AtLevel3 + LatLevel3;
  localparam int unsigned AtSpare = AtRoute + LatRoute;
  localparam int unsigned AtResult = AtSpare + LatSpare;
  localparam int unsigned LatencySum = AtResult + LatResult;

  // Tables that a walk or a slot reaches
  typedef enum logic [2:0] {
    TableLevel1 = 3'd0,
    TableLevel2 = 3'd1,
    TableLevel3 = 3'd2,
    TableRoute  = 3'd3,
    TableVrf    = 3'd4
  } cay_route_table_e;

  localparam int unsigned TableCount = 5;

  // Result status
  typedef enum logic [1:0] {
    StatusHit     = 2'd0,
    StatusNoRoute = 2'd1,
    StatusNoVrf   = 2'd2,
    StatusError   = 2'd3
  } cay_route_status_e;

  typedef struct packed {
    logic [TagWidth-1:0]  tag;
    logic [VrfWidth-1:0]  vrf;
    logic [AddrWidth-1:0] addr;
  } cay_route_key_t;

  typedef struct packed {
    logic [TagWidth-1:0]     tag;
    cay_route_status_e       status;
    logic [NextHopWidth-1:0] next_hop;
    logic [LengthWidth-1:0]  length;
  } cay_route_result_t;

  // VRF table entry, parity even over the whole entry
  typedef struct packed {
    logic                        parity;
    logic [BucketIndexWidth-1:0] index;
    logic [LevelCodeWidth-1:0]   level;
    logic                        valid;
  } cay_route_vrf_entry_t;

  localparam int unsigned VrfEntryBits = $bits(cay_route_vrf_entry_t);

  // Bucket entry
  typedef struct packed {
    logic [LengthWidth-1:0]  length;
    logic [SuffixWidth-1:0]  suffix;
    logic [PayloadWidth-1:0] payload;
  } cay_route_entry_t;

  // Walk record of one pipeline place: a key, a slot marker or a bubble
  typedef struct packed {
    logic                        key;
    logic                        slot;
    logic [TagWidth-1:0]         tag;
    logic [AddrWidth-1:0]        addr;
    logic                        done;
    cay_route_status_e           status;
    cay_route_table_e            target;
    logic [BucketIndexWidth-1:0] index;
    logic [NextHopWidth-1:0]     next_hop;
    logic [LengthWidth-1:0]      length;
  } cay_route_walk_t;

  // Commands
  typedef enum logic [3:0] {
    OpWriteBucket = 4'd1,
    OpWriteVrf    = 4'd2,
    OpReadBucket  = 4'd3,
    OpReadVrf     = 4'd4
  } cay_route_op_e;

  localparam int unsigned OpcodeWidth = 4;

  typedef struct packed {
    logic [BucketIndexWidth-1:0] index;
    logic [VrfWidth-1:0]         vrf;
    logic [LevelCodeWidth-1:0]   level;
    logic                        valid;
    logic [OpcodeWidth-1:0]      opcode;
  } cay_route_cmd_t;

  // Command FIFO entry: a CMD word or a DATA word with its index
  typedef struct packed {
    logic                             is_data;
    logic [StagingWordIndexWidth-1:0] word;
    logic [RegWidth-1:0]              value;
  } cay_route_fifo_entry_t;

  // Slot register contents
  typedef enum logic [1:0] {
    SlotNone  = 2'd0,
    SlotWrite = 2'd1,
    SlotRead  = 2'd2
  } cay_route_slot_op_e;

  typedef struct packed {
    cay_route_slot_op_e          op;
    logic [BucketIndexWidth-1:0] index;
  } cay_route_slot_t;

  // Command error bits that the engine sets
  typedef struct packed {
    logic discarded;
    logic invalid_bucket;
    logic range;
    logic invalid_command;
  } cay_route_cmd_errors_t;

  // Location of a parity error on a lookup read
  typedef struct packed {
    cay_route_table_e            target;
    logic [BucketIndexWidth-1:0] index;
  } cay_route_where_t;

  // STATUS bits
  localparam int unsigned StatusWidth = 6;
  localparam int unsigned StatusOverflowBit = 0;
  localparam int unsigned StatusInvalidCommandBit = 1;
  localparam int unsigned StatusRangeBit = 2;
  localparam int unsigned StatusInvalidBucketBit = 3;
  localparam int unsigned StatusDiscardedBit = 4;
  localparam int unsigned StatusParityBit = 5;
  localparam logic [StatusWidth-1:0] CommandErrorMask = 6'b01_1111;

  // Register offsets
  localparam logic [AxiAddrWidth-1:0] RegId = 12'h000;
  localparam logic [AxiAddrWidth-1:0] RegVersion = 12'h004;
  localparam logic [AxiAddrWidth-1:0] RegEngine = 12'h008;
  localparam logic [AxiAddrWidth-1:0] RegStatus = 12'h00C;
  localparam logic [AxiAddrWidth-1:0] RegIrqEnable = 12'h010;
  localparam logic [AxiAddrWidth-1:0] RegFifoFree = 12'h014;
  localparam logic [AxiAddrWidth-1:0] RegCmd = 12'h018;
  localparam logic [AxiAddrWidth-1:0] RegLookups = 12'h01C;
  localparam logic [AxiAddrWidth-1:0] RegParityCount = 12'h020;
  localparam logic [AxiAddrWidth-1:0] RegParityWhere = 12'h024;
  localparam logic [AxiAddrWidth-1:0] RegDataBase = 12'h200;
  localparam logic [AxiAddrWidth-1:0] RegReadbackBase = 12'h400;

  // ENGINE bits
  localparam int unsigned EngineBusyBit = 0;
  localparam int unsigned EngineInitDoneBit = 1;
  localparam int unsigned EngineReadbackValidBit = 2;

  // Bucket count of a level code
  function automatic int unsigned level_buckets(input logic [LevelCodeWidth-1:0] level);
    case (level)
      2'd0: return Level1Buckets;
      2'd1: return Level2Buckets;
      2'd2: return Level3Buckets;
      default: return RouteBuckets;
    endcase
  endfunction

endpackage
