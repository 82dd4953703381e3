// Cayuga-ACL shared definitions

package cay_acl_pkg;

  // Epoch pairs and bytes
  localparam int unsigned EpochCount = 2;
  localparam int unsigned ByteBits = 8;

  // AXI4-Lite port and register words
  localparam int unsigned AxiAddrWidth = 12;
  localparam int unsigned AxiDataWidth = 32;
  localparam int unsigned AxiStrbWidth = AxiDataWidth / ByteBits;
  localparam int unsigned AxiProtWidth = 3;
  localparam int unsigned AxiRespWidth = 2;
  localparam int unsigned RegWidth = AxiDataWidth;

  // Key fields
  localparam int unsigned TagWidth = 16;
  localparam int unsigned VrfWidth = 10;
  localparam int unsigned AddrWidth = 128;
  localparam int unsigned NextHdrWidth = 8;
  localparam int unsigned PortWidth = 16;
  localparam int unsigned TcpFlagsWidth = 8;
  localparam int unsigned DscpWidth = 6;

  // Labels and ranges
  localparam int unsigned LabelWidth = 20;
  localparam int unsigned LabelLenWidth = 5;
  localparam int unsigned RangeCount = 8;
  localparam int unsigned SearchKeyWidth = 120;
  localparam int unsigned RuleFieldsWidth = 80;

  // Rules and actions
  localparam int unsigned BankCount = 16;
  localparam int unsigned BankEntries = 128;
  localparam int unsigned RuleCount = BankCount * BankEntries;
  localparam int unsigned RuleIndexWidth = $clog2(RuleCount);
  localparam int unsigned BankIndexWidth = $clog2(BankCount);
  localparam int unsigned EntryIndexWidth = $clog2(BankEntries);
  localparam int unsigned ActionWidth = 64;
  localparam int unsigned CounterWidth = 64;
  localparam int unsigned ClassCount = 16;

  // Label trie
  localparam int unsigned StageCount = 16;
  localparam int unsigned StageIndexWidth = 4;
  localparam int unsigned StageWords = 1024;
  localparam int unsigned StageAddrWidth = $clog2(StageWords);
  localparam int unsigned TrieWordWidth = 1024;
  localparam int unsigned LeafRecordsPerWord = 4;
  localparam int unsigned LeafIndexWidth = StageAddrWidth + 2;
  localparam int unsigned ResultEntries = 16384;
  localparam int unsigned ResultIndexWidth = $clog2(ResultEntries);
  localparam int unsigned InternalBits = 510;
  localparam int unsigned ExternalBits = 256;
  localparam int unsigned ChunkBits = 64;
  localparam int unsigned ChunkCount = ExternalBits / ChunkBits;
  localparam int unsigned ResultChunkCount = 8;
  localparam int unsigned SkipBytesMax = 8;
  localparam int unsigned LeafBitsWidth = 120;
  localparam int unsigned ChunkBytes = ChunkBits / ByteBits;
  localparam int unsigned ByteCountWidth = 4;
  localparam int unsigned SkipCountWidth = $clog2(SkipBytesMax + 1);
  localparam int unsigned PrefixLenWidth = $clog2(AddrWidth + 1);

  // Queues and command path
  localparam int unsigned ResultQueueDepth = 64;
  localparam int unsigned CmdFifoDepth = 64;
  localparam int unsigned StagingWords = 33;
  localparam int unsigned StagingBits = StagingWords * RegWidth;
  localparam int unsigned StagingWordIndexWidth = 6;
  localparam int unsigned CmdIndexWidth = 16;

  // Step latencies in cycles
  localparam int unsigned LatFrontEnd = 2;
  localparam int unsigned LatTrieStages = 2 * StageCount;
  localparam int unsigned LatTrieResult = 2;
  localparam int unsigned LatAssembly = 1;
  localparam int unsigned LatCompare = 1;
  localparam int unsigned LatBankEncode = 1;
  localparam int unsigned LatCrossEncode = 1;
  localparam int unsigned LatAction = 2;
  localparam int unsigned LatOutput = 2;
  localparam int unsigned Latency = 44;

  // Pipeline offsets of each step's input, counted from the accept cycle
  localparam int unsigned AtTrie = LatFrontEnd;
  localparam int unsigned AtRange = AtTrie + LatTrieStages;
  localparam int unsigned AtAssembly = AtRange + LatTrieResult;
  localparam int unsigned AtCompare = AtAssembly + LatAssembly;
  localparam int unsigned AtBankEncode = AtCompare + LatCompare;
  localparam int unsigned AtCrossEncode = AtBankEncode + LatBankEncode;
  localparam int unsigned AtAction = AtCrossEncode + LatCrossEncode;
  localparam int unsigned AtOutput = AtAction + LatAction;
  localparam int unsigned LatencySum = AtOutput + LatOutput;

  // Update slot hold, from grant until the marker has passed every table
  localparam int unsigned SlotHoldCycles = Latency;

  // Register window identity
  localparam logic [RegWidth-1:0] IdValue = 32'h4341_594C;
  localparam logic [RegWidth-1:0] VersionValue = 32'h0001_0000;

  // Key on the input port
  typedef struct packed {
    logic [TagWidth-1:0]      tag;
    logic [VrfWidth-1:0]      vrf;
    logic [AddrWidth-1:0]     src_addr;
    logic [AddrWidth-1:0]     dst_addr;
    logic [NextHdrWidth-1:0]  next_hdr;
    logic [PortWidth-1:0]     src_port;
    logic [PortWidth-1:0]     dst_port;
    logic [TcpFlagsWidth-1:0] tcp_flags;
    logic [DscpWidth-1:0]     dscp;
  } cay_key_t;

  // Result on the output port
  typedef struct packed {
    logic [TagWidth-1:0]       tag;
    logic                      hit;
    logic [RuleIndexWidth-1:0] rule;
    logic [ActionWidth-1:0]    action;
    logic                      epoch;
  } cay_result_t;

  // Non-label rule fields, also the low 80 bits of the search key
  typedef struct packed {
    logic [PortWidth-1:0]     src_port;
    logic [PortWidth-1:0]     dst_port;
    logic [RangeCount-1:0]    src_range;
    logic [RangeCount-1:0]    dst_range;
    logic [NextHdrWidth-1:0]  next_hdr;
    logic [TcpFlagsWidth-1:0] tcp_flags;
    logic [DscpWidth-1:0]     dscp;
    logic [VrfWidth-1:0]      vrf;
  } cay_rule_fields_t;

  // Label fields of a rule or key
  typedef struct packed {
    logic [LabelWidth-1:0] src;
    logic [LabelWidth-1:0] dst;
  } cay_label_pair_t;

  // 120-bit search key
  typedef struct packed {
    cay_label_pair_t  labels;
    cay_rule_fields_t fields;
  } cay_search_key_t;

  // Label and its length from one trie
  typedef struct packed {
    logic [LabelLenWidth-1:0] len;
    logic [LabelWidth-1:0]    label;
  } cay_label_t;

  // Update tables
  localparam int unsigned TableIdWidth = 5;

  typedef enum logic [TableIdWidth-1:0] {
    TableClass         = 5'd0,
    TableDefaultMask   = 5'd1,
    TableSrcRange      = 5'd2,
    TableDstRange      = 5'd3,
    TableDefaultAction = 5'd4,
    TableSrcRoot       = 5'd5,
    TableDstRoot       = 5'd6,
    TableSrcTrie       = 5'd7,
    TableDstTrie       = 5'd8,
    TableSrcResult     = 5'd9,
    TableDstResult     = 5'd10,
    TableRule          = 5'd11,
    TableRuleValid     = 5'd12,
    TableAction        = 5'd13,
    TableCounter       = 5'd14
  } cay_table_e;

  // Command register opcodes
  localparam int unsigned OpcodeWidth = 3;

  typedef enum logic [OpcodeWidth-1:0] {
    OpWrite = 3'd1,
    OpRead  = 3'd2,
    OpFlip  = 3'd3
  } cay_opcode_e;

  // Command register layout
  localparam int unsigned CmdReservedWidth = RegWidth - CmdIndexWidth - TableIdWidth - 1 - OpcodeWidth;

  typedef struct packed {
    logic [CmdIndexWidth-1:0]    index;
    logic [CmdReservedWidth-1:0] reserved;
    logic [TableIdWidth-1:0]     table_id;
    logic                        clear;
    logic [OpcodeWidth-1:0]      opcode;
  } cay_cmd_reg_t;

  // Command FIFO entry
  typedef enum logic {
    EntryCommand = 1'b0,
    EntryData    = 1'b1
  } cay_entry_kind_e;

  typedef struct packed {
    cay_entry_kind_e                  kind;
    logic [StagingWordIndexWidth-1:0] word;
    logic [RegWidth-1:0]              payload;
  } cay_cmd_entry_t;

  // Update slot bus, held by the engine while its slot is in flight
  localparam int unsigned SlotOpWidth = 2;

  typedef enum logic [SlotOpWidth-1:0] {
    SlotIdle  = 2'd0,
    SlotWrite = 2'd1,
    SlotRead  = 2'd2
  } cay_slot_op_e;

  // Slot control as every table group holds it. The op field is loaded every
  // cycle and the others only with each command.
  typedef struct packed {
    cay_slot_op_e             op;
    cay_table_e               table_id;
    logic                     clear;
    logic                     epoch;
    logic [CmdIndexWidth-1:0] index;
  } cay_slot_ctl_t;

  // Slot decode of one table group at its slot marker
  typedef struct packed {
    logic here;
    logic write;
    logic read;
  } cay_slot_hit_t;

  // Decode a slot marker for the tables that table_hit selects
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic cay_slot_hit_t slot_decode(input logic marker, input cay_slot_ctl_t ctl,
                                                input logic table_hit);
    cay_slot_hit_t hit;
    hit.here  = marker && (ctl.op != SlotIdle) && table_hit;
    hit.write = hit.here && (ctl.op == SlotWrite);
    hit.read  = hit.here && (ctl.op == SlotRead);
    return hit;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Read-back registers of the register window, zero-extended table images
  typedef logic [StagingBits-1:0] cay_rdata_t;

  // Class table entry
  typedef struct packed {
    logic                    valid;
    logic [BankCount-1:0]    bank_mask;
    logic [NextHdrWidth-1:0] next_hdr_care;
    logic [NextHdrWidth-1:0] next_hdr_value;
    logic [VrfWidth-1:0]     vrf_care;
    logic [VrfWidth-1:0]     vrf_value;
  } cay_class_entry_t;

  // Port range, inclusive bounds
  typedef struct packed {
    logic [PortWidth-1:0] hi;
    logic [PortWidth-1:0] lo;
  } cay_range_t;

  // Rule write image: shared fields, next-epoch label half, next-epoch valid
  typedef struct packed {
    logic             valid;
    cay_label_pair_t  label_care;
    cay_label_pair_t  label_value;
    cay_rule_fields_t care;
    cay_rule_fields_t value;
  } cay_rule_write_t;

  // Trie result entry, one label half per epoch
  typedef struct packed {
    logic [EpochCount-1:0]       valid;
    cay_label_t [EpochCount-1:0] half;
  } cay_trie_result_t;

  // Child chunk of a bitmap node
  typedef enum logic {
    ChildNode = 1'b0,
    ChildLeaf = 1'b1
  } cay_child_kind_e;

  typedef struct packed {
    logic [StageIndexWidth-1:0] stage;
    cay_child_kind_e            kind;
    logic [LeafIndexWidth-1:0]  base;
  } cay_chunk_t;

  // Trie word kinds
  typedef enum logic {
    WordNode = 1'b0,
    WordLeaf = 1'b1
  } cay_word_kind_e;

  // Bitmap node, one trie word, padded to TrieWordWidth
  localparam int unsigned NodeReservedWidth = TrieWordWidth - 1 - EpochCount - StageIndexWidth
      - SkipCountWidth - ByteBits * SkipBytesMax - ChunkCount * $bits(
      cay_chunk_t
  ) - ResultChunkCount * ResultIndexWidth - ExternalBits - InternalBits;

  typedef struct packed {
    cay_word_kind_e                                    word_kind;
    logic [NodeReservedWidth-1:0]                      reserved;
    logic [EpochCount-1:0]                             valid;
    logic [StageIndexWidth-1:0]                        depth;
    logic [SkipCountWidth-1:0]                         skip;
    logic [ByteBits*SkipBytesMax-1:0]                  skip_bytes;
    cay_chunk_t [ChunkCount-1:0]                       chunk;
    logic [ResultChunkCount-1:0][ResultIndexWidth-1:0] result_base;
    logic [ExternalBits-1:0]                           external;
    logic [InternalBits-1:0]                           internal;
  } cay_trie_node_t;

  // Leaf record, four to a trie word
  typedef struct packed {
    logic [EpochCount-1:0]       valid;
    logic [PrefixLenWidth-1:0]   length;
    logic [ResultIndexWidth-1:0] result;
    logic [LeafBitsWidth-1:0]    bits;
  } cay_leaf_record_t;

  localparam int unsigned LeafReservedWidth = TrieWordWidth - 1 - LeafRecordsPerWord * $bits(
      cay_leaf_record_t
  );

  typedef struct packed {
    cay_word_kind_e                            word_kind;
    logic [LeafReservedWidth-1:0]              reserved;
    cay_leaf_record_t [LeafRecordsPerWord-1:0] record;
  } cay_trie_leaf_word_t;

  // Root, one per epoch, held in flops
  typedef struct packed {
    logic                        valid;
    logic                        zero_valid;
    logic [ResultIndexWidth-1:0] zero_result;
    cay_trie_node_t              node;
  } cay_trie_root_t;

  // Status bits
  typedef struct packed {
    logic epoch_fault;
    logic discarded;
    logic range;
    logic invalid;
    logic overflow;
  } cay_status_t;

  localparam int unsigned StatusWidth = $bits(cay_status_t);
  // Command errors halt the engine, an epoch fault does not. The mask is built by a
  // function because Icarus, which runs the gate-level reset check, cannot parse a
  // struct pattern with member names.
  function automatic cay_status_t command_error_mask();
    cay_status_t mask;
    mask = '1;
    mask.epoch_fault = 1'b0;
    return mask;
  endfunction

  localparam cay_status_t CommandErrorMask = command_error_mask();

  // Pipeline control that travels with every key or slot marker
  typedef struct packed {
    logic valid;
    logic slot;
    logic epoch;
  } cay_pipe_ctl_t;

  // Rank of a bit within its chunk: the popcounts of the whole bytes below it
  // and the bits below it in its own byte
  typedef struct packed {
    logic [ChunkBytes-1:0][ByteCountWidth-1:0] byte_counts;
    logic [ByteBits-2:0]                       low_bits;
  } cay_rank_t;

  // Walk state from one trie stage to the next, flags reset and data not. A
  // new match found in a data cycle is taken into the result pointer only in
  // the next access cycle, where take chooses between the new base and rank
  // and the pointer kept so far.
  typedef struct packed {
    cay_pipe_ctl_t ctl;
    logic          walk;
    logic          hit;
    logic          take;
    logic          fault;
  } cay_walk_flags_t;

  typedef struct packed {
    logic [AddrWidth-1:0]        addr;
    cay_chunk_t                  target;
    cay_rank_t                   target_rank;
    logic [ResultIndexWidth-1:0] match_base;
    cay_rank_t                   match_rank;
    logic [ResultIndexWidth-1:0] match_kept;
  } cay_walk_data_t;

  typedef struct packed {
    cay_walk_flags_t flags;
    cay_walk_data_t  data;
  } cay_walk_t;

  // Front end to tries, at offset AtTrie
  typedef struct packed {
    cay_pipe_ctl_t        ctl;
    logic [AddrWidth-1:0] src_addr;
    logic [AddrWidth-1:0] dst_addr;
  } cay_trie_req_t;

  // Front end to range encoder, at offset AtRange
  typedef struct packed {
    cay_pipe_ctl_t        ctl;
    logic [PortWidth-1:0] src_port;
    logic [PortWidth-1:0] dst_port;
  } cay_range_req_t;

  // Front end to the array, at offset AtAssembly
  typedef struct packed {
    cay_pipe_ctl_t            ctl;
    logic [TagWidth-1:0]      tag;
    logic [BankCount-1:0]     bank_mask;
    logic [PortWidth-1:0]     src_port;
    logic [PortWidth-1:0]     dst_port;
    logic [NextHdrWidth-1:0]  next_hdr;
    logic [TcpFlagsWidth-1:0] tcp_flags;
    logic [DscpWidth-1:0]     dscp;
    logic [VrfWidth-1:0]      vrf;
  } cay_side_t;

  // Array to resolve, at offset AtBankEncode
  typedef struct packed {
    cay_pipe_ctl_t        ctl;
    logic [TagWidth-1:0]  tag;
    logic [RuleCount-1:0] hits;
  } cay_match_t;

  // Payload widths of each table image, in bits
  localparam int unsigned ClassEntryBits = $bits(cay_class_entry_t);
  localparam int unsigned RuleWriteBits = $bits(cay_rule_write_t);
  localparam int unsigned TrieResultBits = $bits(cay_trie_result_t);
  localparam int unsigned TrieRootBits = $bits(cay_trie_root_t);

  localparam int unsigned RangeBits = $bits(cay_range_t);
  localparam int unsigned RuleValidBits = EpochCount;

  function automatic int unsigned max_bits(int unsigned a, int unsigned b);
    return (a > b) ? a : b;
  endfunction

  // Slot data bits of each table group, as wide as its widest write image.
  // The near half of a trie holds the root and stages 1 to 8, the far half
  // stages 9 to 15 and the result table.
  localparam int unsigned SlotNearStages = 8;
  localparam int unsigned FrontEndSlotBits = max_bits(ClassEntryBits, BankCount);
  localparam int unsigned RangeSlotBits = RangeBits;
  localparam int unsigned TrieNearSlotBits = max_bits(TrieRootBits, TrieWordWidth);
  localparam int unsigned TrieFarSlotBits = max_bits(TrieWordWidth, TrieResultBits);
  localparam int unsigned TrieSlotBits = max_bits(TrieNearSlotBits, TrieFarSlotBits);
  localparam int unsigned ArraySlotBits = RuleWriteBits;
  localparam int unsigned ResolveSlotBits = ActionWidth;
  localparam int unsigned SlotKeyBits = max_bits(FrontEndSlotBits, RangeSlotBits);
  localparam int unsigned SlotRuleBits = max_bits(ArraySlotBits, ResolveSlotBits);
  localparam int unsigned SlotDataBits = max_bits(
      max_bits(SlotKeyBits, TrieSlotBits), SlotRuleBits
  );

  // Read-back bits of each unit, as wide as its widest read image
  localparam int unsigned FrontEndReadBits = max_bits(ClassEntryBits, BankCount);
  localparam int unsigned RangeReadBits = RangeBits;
  localparam int unsigned TrieTableReadBits = max_bits(TrieRootBits, TrieWordWidth);
  localparam int unsigned TrieReadBits = max_bits(TrieTableReadBits, TrieResultBits);
  localparam int unsigned ArrayReadBits = RuleValidBits;
  localparam int unsigned ResolveReadBits = max_bits(ActionWidth, CounterWidth);
  localparam int unsigned KeyReadBits = max_bits(FrontEndReadBits, RangeReadBits);
  localparam int unsigned RuleReadBits = max_bits(ArrayReadBits, ResolveReadBits);
  localparam int unsigned ReadBits = max_bits(max_bits(KeyReadBits, TrieReadBits), RuleReadBits);

endpackage
