// Shared types, widths and constants of Gable-ECMP
package gbl_pkg;

  import gbl_cfg_pkg::*;

  // ---------------------------------------------------------------------------
  // Fixed port formats, the same in every build
  // ---------------------------------------------------------------------------

  localparam int unsigned KeyIdWidth = 16;
  localparam int unsigned VrfWidth = 10;
  localparam int unsigned AddrWidth = 128;
  localparam int unsigned PortIdWidth = 8;
  localparam int unsigned NexthopIdWidth = 16;
  localparam int unsigned RewriteWidth = 20;
  localparam int unsigned MtuClassWidth = 4;
  localparam int unsigned CodeWidth = 8;
  localparam int unsigned LenWidth = 8;

  localparam logic FamilyV4 = 1'b0;
  localparam logic FamilyV6 = 1'b1;

  typedef struct packed {
    logic [KeyIdWidth-1:0]  key_id;
    logic [VrfWidth-1:0]    vrf;
    logic                   family;
    logic [AddrWidth-1:0]   src_addr;
    logic [AddrWidth-1:0]   dst_addr;
    logic [7:0]             protocol;
    logic [15:0]            src_port;
    logic [15:0]            dst_port;
    logic [19:0]            flow_label;
    logic [PortIdWidth-1:0] ingress_port;
  } gbl_key_t;

  typedef enum logic [1:0] {
    ActForward = 2'd0,
    ActDrop    = 2'd1,
    ActTrap    = 2'd2
  } gbl_action_e;

  typedef enum logic [3:0] {
    RsnNone       = 4'd0,
    RsnNoRoute    = 4'd1,
    RsnRoute      = 4'd2,
    RsnParity     = 4'd3,
    RsnGroupInval = 4'd4,
    RsnNoMember   = 4'd5,
    RsnBadVrf     = 4'd6,
    RsnBadIndex   = 4'd7
  } gbl_reason_e;

  typedef enum logic [1:0] {
    SrcNone    = 2'd0,
    SrcTrie    = 2'd1,
    SrcTernary = 2'd2,
    SrcHost    = 2'd3
  } gbl_match_src_e;

  typedef struct packed {
    logic [PortIdWidth-1:0]   port;
    logic [RewriteWidth-1:0]  rewrite_ptr;
    logic [MtuClassWidth-1:0] mtu_class;
  } gbl_nexthop_t;

  typedef struct packed {
    logic [KeyIdWidth-1:0]     key_id;
    gbl_action_e               action;
    gbl_reason_e               reason;
    logic [CodeWidth-1:0]      code;
    gbl_match_src_e            match_src;
    logic [LenWidth-1:0]       match_len;
    logic                      backup;
    logic [NexthopIdWidth-1:0] nexthop;
    gbl_nexthop_t              hop;
  } gbl_result_t;

  // ---------------------------------------------------------------------------
  // Forwarding index
  // ---------------------------------------------------------------------------

  typedef enum logic [1:0] {
    FwdNexthop  = 2'd0,
    FwdUnderlay = 2'd1,
    FwdOverlay  = 2'd2,
    FwdSpecial  = 2'd3
  } gbl_fwd_type_e;

  // For FwdSpecial, index bit 15 selects trap (1) or drop (0) and bits 7:0 hold the code
  typedef struct packed {
    gbl_fwd_type_e type_sel;
    logic [15:0]   index;
  } gbl_fwd_t;

  localparam int unsigned FwdWidth = $bits(gbl_fwd_t);
  localparam int unsigned SpecialTrapBit = 15;

  // ---------------------------------------------------------------------------
  // Trie words
  // ---------------------------------------------------------------------------

  localparam int unsigned ChildBits = 2 ** Stride;
  localparam int unsigned InternalBits = ChildBits - 1;
  localparam int unsigned LevelIdxWidth = $clog2(Levels);
  localparam int unsigned V4Pad = V4Levels * Stride - V4AddrWidth;
  localparam int unsigned V6Pad = V6Levels * Stride - V6AddrWidth;
  localparam int unsigned TrieKeyWidth = Levels * Stride;

  // The low LeafWidth bits of a full node are its prefix part, laid out as a
  // leaf, so a leaf and a full node carry their prefixes in the same form
  typedef struct packed {
    logic [ChildBits-1:0]      child_bitmap;
    logic [NodePtrWidth-1:0]   child_base;
    logic                      child_leaf;
    logic [InternalBits-1:0]   internal_bitmap;
    logic [ResultPtrWidth-1:0] result_base;
  } gbl_node_t;

  typedef struct packed {
    logic [InternalBits-1:0]   internal_bitmap;
    logic [ResultPtrWidth-1:0] result_base;
  } gbl_leaf_t;

  localparam int unsigned NodeWidth = $bits(gbl_node_t);
  localparam int unsigned LeafWidth = $bits(gbl_leaf_t);
  localparam int unsigned RowWidth = NodeWidth + 1;
  localparam int unsigned HalfWidth = LeafWidth + 1;

  // Inline leaf: up to three prefixes held in the leaf, no result array. Bit 0
  // sits where an array leaf keeps result_base[0], which is always 0, and bit 1
  // stays 0 so an inline leaf never looks like a free record.
  localparam int unsigned InlinePosWidth = Stride + 1;
  localparam int unsigned InlineFullPos = ChildBits - 1;

  typedef struct packed {
    logic [InlinePosWidth-1:0] pos;
    gbl_fwd_t                  fwd;
  } gbl_inline_entry_t;

  localparam int unsigned InlineEntryWidth = $bits(gbl_inline_entry_t);
  localparam int unsigned InlineHeadWidth = 4;
  localparam int unsigned InlineSlotsFit = (LeafWidth > InlineHeadWidth) ?
      (LeafWidth - InlineHeadWidth) / InlineEntryWidth : 0;
  localparam int unsigned InlineSlots = (InlineSlotsFit > 3) ? 3 : InlineSlotsFit;
  localparam int unsigned InlineTypeSlots = (InlineSlots > 0) ? InlineSlots : 1;
  localparam bit InlineLeaves = InlineSlots > 0;

  typedef struct packed {
    gbl_inline_entry_t [InlineTypeSlots-1:0] entry;
    logic [1:0]                              count;
    logic                                    zero;
    logic                                    is_inline;
  } gbl_leaf_inline_t;

  localparam int unsigned LeafInlineWidth = $bits(gbl_leaf_inline_t);

  // Result memory: two entries and one parity bit a word
  typedef struct packed {
    logic     rsvd;
    gbl_fwd_t fwd;
  } gbl_result_entry_t;

  localparam int unsigned ResultEntryWidth = $bits(gbl_result_entry_t);
  localparam int unsigned ResultWordWidth = 2 * ResultEntryWidth + 1;

  // Result memory rows: ResultLanes words side by side, each lane its own
  // write enable, word w in lane w mod ResultLanes
  localparam int unsigned ResultLaneBits = (ResultLanes > 1) ? $clog2(ResultLanes) : 1;
  localparam int unsigned ResultRows = (ResultWords + ResultLanes - 1) / ResultLanes;
  localparam int unsigned ResultRowWidth = ResultLanes * ResultWordWidth;

  typedef logic [ResultRowWidth-1:0] gbl_result_row_t;

  // Node bank lines: NodeLanes rows side by side in the banks of levels 1 and
  // up, row r in lane r mod NodeLanes. The root table keeps one row a line.
  localparam int unsigned NodeLaneBits = (NodeLanes > 1) ? $clog2(NodeLanes) : 1;
  localparam int unsigned NodeLineWidth = NodeLanes * RowWidth;

  typedef logic [NodeLineWidth-1:0] gbl_node_line_t;

  function automatic int unsigned gbl_node_lanes(input int unsigned level);
    return (level == 0) ? 1 : NodeLanes;
  endfunction

  // ---------------------------------------------------------------------------
  // Group, bucket, activity, next-hop and seed words
  // ---------------------------------------------------------------------------

  localparam int unsigned BucketPtrWidth = $clog2(UnderlayBuckets);
  localparam int unsigned MemberIdxWidth = $clog2(MemberCount);
  localparam int unsigned MemberLimitWidth = $clog2(MemberCount) + 1;
  localparam int unsigned Log2SizeWidth = 4;
  localparam int unsigned ActTimeWidth = 15;

  typedef enum logic [1:0] {
    HashCrc32Low  = 2'd0,
    HashCrc32High = 2'd1,
    HashCrc16     = 2'd2,
    HashMixed     = 2'd3
  } gbl_hash_sel_e;

  typedef struct packed {
    logic                        valid;
    logic                        resilient;
    gbl_hash_sel_e               hash_sel;
    logic [Log2SizeWidth-1:0]    log2_size;
    logic [BucketPtrWidth-1:0]   bucket_base;
    logic [BucketPtrWidth-1:0]   member_base;
    logic [MemberLimitWidth-1:0] member_limit;
  } gbl_group_t;

  typedef struct packed {
    logic                      valid;
    logic [MemberIdxWidth-1:0] slot;
    logic [15:0]               target;
  } gbl_member_ref_t;

  typedef struct packed {
    gbl_member_ref_t primary;
    gbl_member_ref_t backup;
  } gbl_bucket_t;

  typedef struct packed {
    logic                    idle_mark;
    logic [ActTimeWidth-1:0] stamp;
  } gbl_activity_t;

  localparam int unsigned UnderlayIdxWidth = $clog2(UnderlayGroups);

  // Down bit write for an underlay group, read by the overlay stage
  typedef struct packed {
    logic                        valid;
    logic [UnderlayIdxWidth-1:0] group;
    logic                        down;
  } gbl_down_wr_t;

  // Bucket hit reported to the group engine
  typedef struct packed {
    logic                      valid;
    logic [BucketPtrWidth-1:0] bucket;
  } gbl_hit_t;

  typedef struct packed {
    logic        symmetric;
    logic [15:0] crc16_seed;
    logic [31:0] crc32_seed;
  } gbl_seed_t;

  typedef struct packed {
    logic                 valid;
    logic [VrfWidth-1:0]  vrf;
    logic [AddrWidth-1:0] addr;
    gbl_fwd_t             fwd;
  } gbl_host_way_t;

  // Ternary entry for /65 to /127, and /128 routes the host table can't place
  typedef struct packed {
    logic                 valid;
    logic [VrfWidth-1:0]  vrf;
    logic [LenWidth-1:0]  len;
    logic [AddrWidth-1:0] addr;
    gbl_fwd_t             fwd;
  } gbl_ternary_t;

  // Member table row, one per member slot of a group's member region
  localparam int unsigned GroupSizeWidth = GroupLog2Max + 1;
  localparam int unsigned WeightWidth = 16;

  typedef struct packed {
    logic                      valid;
    logic [15:0]               target;
    logic [WeightWidth-1:0]    weight;
    logic [GroupSizeWidth-1:0] quota;
    logic [GroupSizeWidth-1:0] count;
    logic                      alt_valid;
    logic [MemberIdxWidth-1:0] alt_slot;
  } gbl_member_t;

  // ---------------------------------------------------------------------------
  // Tables and maintenance access
  // ---------------------------------------------------------------------------

  localparam int unsigned TableIdWidth = 5;
  localparam int unsigned TableCount = 32;

  localparam logic [TableIdWidth-1:0] TblSeed = 5'd0;
  localparam logic [TableIdWidth-1:0] TblNode0 = 5'd1;  // levels 0 to 10 are 1 to 11
  localparam logic [TableIdWidth-1:0] TblResult = 5'd12;
  localparam logic [TableIdWidth-1:0] TblOvlGroup = 5'd13;
  localparam logic [TableIdWidth-1:0] TblOvlBucket = 5'd14;
  localparam logic [TableIdWidth-1:0] TblOvlActivity = 5'd15;
  localparam logic [TableIdWidth-1:0] TblUndGroup = 5'd16;
  localparam logic [TableIdWidth-1:0] TblUndBucket = 5'd17;
  localparam logic [TableIdWidth-1:0] TblUndActivity = 5'd18;
  localparam logic [TableIdWidth-1:0] TblNexthopA = 5'd19;
  localparam logic [TableIdWidth-1:0] TblNexthopB = 5'd20;
  localparam logic [TableIdWidth-1:0] TblHost0 = 5'd21;  // bank b way w is 21 + 4b + w
  localparam logic [TableIdWidth-1:0] TblOvlMember = 5'd29;
  localparam logic [TableIdWidth-1:0] TblUndMember = 5'd30;
  localparam logic [TableIdWidth-1:0] TblTernary = 5'd31;
  localparam int unsigned HostTables = 8;

  localparam int unsigned MntAddrWidth = 20;
  localparam int unsigned MntDataWidth = 192;

  // RAM wrapper: clocks from the access to the clock that uses the word, and
  // tile rows per group of registers in tables of many tiles
  localparam int unsigned SramReadLatency = 2;
  localparam int unsigned SramGroupRows = 4;

  // Rows of one RAM macro tile, and lines of a tile in the node line banks,
  // whose macros are 256 rows deep
  localparam int unsigned SramTileDepth = 2048;
  localparam int unsigned SramLineTileDepth = 256;

  // Lanes of a row or line access, the wider of the two laned tables
  localparam int unsigned MntLanes = (NodeLanes > ResultLanes) ? NodeLanes : ResultLanes;

  // Requesters at every table's port arbiter, in priority order for initialization
  localparam int unsigned MntReqs = 4;
  localparam int unsigned MntInit = 0;
  localparam int unsigned MntEngine = 1;
  localparam int unsigned MntRaw = 2;
  localparam int unsigned MntScrub = 3;

  // A fill writes the row at addr in every tile of the table, every lane of
  // it, and only initialization may set it. A lane mask that is not zero makes
  // a row access of the result memory or a line access of a node bank, whose
  // data and response are wide buses beside the request, and only the route
  // engine's array jobs set it.
  typedef struct packed {
    logic                    valid;
    logic                    we;
    logic                    fill;
    logic [    MntLanes-1:0] lanes;
    logic [MntAddrWidth-1:0] addr;
    logic [MntDataWidth-1:0] wdata;
  } gbl_mnt_req_t;

  typedef struct packed {
    logic                    rvalid;
    logic [MntDataWidth-1:0] rdata;
  } gbl_mnt_rsp_t;

  typedef struct packed {
    logic                    valid;
    logic [TableIdWidth-1:0] table_id;
    logic [MntAddrWidth-1:0] addr;
  } gbl_perr_t;

  function automatic bit gbl_table_exists(input logic [TableIdWidth-1:0] table_id);
    int unsigned id;
    id = 32'(table_id);
    if (id >= TableCount) return 1'b0;
    if (id >= 32'(TblNode0) && id < 32'(TblResult)) return (id - 32'(TblNode0)) < Levels;
    return 1'b1;
  endfunction

  // Tables whose port is chosen a clock before the access, so that their
  // maintenance grant comes a clock after the choice
  function automatic bit gbl_request_early(input logic [TableIdWidth-1:0] table_id);
    if (table_id > TblNode0 && table_id < TblResult) return 1'b1;
    return (table_id == TblResult) || (table_id == TblNexthopA) || (table_id == TblNexthopB) ||
        (table_id >= TblHost0 && table_id < TblOvlMember) || (table_id == TblOvlMember) ||
        (table_id == TblUndMember);
  endfunction

  // Clocks from a maintenance grant to its read word. The host table's ways
  // register their responses before the unit's ports, which costs a clock.
  function automatic int unsigned gbl_response_latency(input logic [TableIdWidth-1:0] table_id);
    if (table_id >= TblHost0 && table_id < TblOvlMember) return SramReadLatency + 1;
    return SramReadLatency;
  endfunction

  function automatic int unsigned gbl_table_rows(input logic [TableIdWidth-1:0] table_id);
    int unsigned id;
    id = 32'(table_id);
    if (!gbl_table_exists(table_id)) return 0;
    if (table_id == TblSeed) return VrfCount;
    if (id >= 32'(TblNode0) && id < 32'(TblResult)) return NodeRows[id-32'(TblNode0)];
    if (table_id == TblResult) return ResultWords;
    if (table_id == TblOvlGroup) return OverlayGroups;
    if (table_id == TblOvlBucket || table_id == TblOvlActivity) return OverlayBuckets;
    if (table_id == TblOvlMember) return OverlayBuckets;
    if (table_id == TblUndGroup) return UnderlayGroups;
    if (table_id == TblUndBucket || table_id == TblUndActivity) return UnderlayBuckets;
    if (table_id == TblUndMember) return UnderlayBuckets;
    if (table_id == TblNexthopA || table_id == TblNexthopB) return NexthopCount;
    if (table_id == TblTernary) return TernaryEntries;
    return HostSets;
  endfunction

  // Rows that initialization writes, with a fill wherever this is below the
  // table's rows. A laned table counts its RAM rows or lines, at most one
  // tile's, and every fill writes all lanes. The ternary entries are flops and
  // are written row by row.
  function automatic int unsigned gbl_init_rows(input logic [TableIdWidth-1:0] table_id);
    int unsigned id;
    int unsigned rows;
    int unsigned tile_rows;
    id        = 32'(table_id);
    rows      = gbl_table_rows(table_id);
    tile_rows = SramTileDepth;
    if (table_id == TblTernary) return rows;
    if (table_id == TblResult && ResultLanes > 1) begin
      rows = ResultRows;
    end else if (id > 32'(TblNode0) && id < 32'(TblResult) && NodeLanes > 1) begin
      rows      = (rows + NodeLanes - 1) / NodeLanes;
      tile_rows = SramLineTileDepth;
    end
    return (rows > tile_rows) ? tile_rows : rows;
  endfunction

  // Word width including the parity bit, which is always the top bit
  function automatic int unsigned gbl_table_width(input logic [TableIdWidth-1:0] table_id);
    if (table_id == TblSeed) return $bits(gbl_seed_t) + 1;
    if (table_id >= TblNode0 && table_id < TblResult) return RowWidth;
    if (table_id == TblResult) return ResultWordWidth;
    if (table_id == TblOvlGroup || table_id == TblUndGroup) return $bits(gbl_group_t) + 1;
    if (table_id == TblOvlBucket || table_id == TblUndBucket) return $bits(gbl_bucket_t) + 1;
    if (table_id == TblOvlActivity || table_id == TblUndActivity) return $bits(gbl_activity_t) + 1;
    if (table_id == TblNexthopA || table_id == TblNexthopB) return $bits(gbl_nexthop_t) + 1;
    if (table_id >= TblHost0 && table_id < TblOvlMember) return $bits(gbl_host_way_t) + 1;
    if (table_id == TblOvlMember || table_id == TblUndMember) return $bits(gbl_member_t) + 1;
    return $bits(gbl_ternary_t) + 1;
  endfunction

  // ---------------------------------------------------------------------------
  // Lookup pipeline
  // ---------------------------------------------------------------------------

  // Clock of each step, counting the key handshake as clock 0
  localparam int unsigned LevelClocks = 3;
  localparam int unsigned ClkWalkIn = 1;
  localparam int unsigned ClkWalkOut = ClkWalkIn + LevelClocks * Levels + 1;
  localparam int unsigned ClkMergeOut = ClkWalkOut + SramReadLatency + 2;
  localparam int unsigned ClkOverlayOut = ClkMergeOut + 6;
  localparam int unsigned ClkUnderlayOut = ClkOverlayOut + 6;
  localparam int unsigned ClkFifoWrite = ClkUnderlayOut + SramReadLatency + 2;
  localparam int unsigned HashLatency = 6;

  typedef struct packed {
    logic [31:0] crc32;
    logic [15:0] crc16;
  } gbl_hash_t;

  // A hit in the array form gives result_ptr and one in the inline form gives
  // fwd; at most one of the two is set
  typedef struct packed {
    logic                      bad_vrf;
    logic                      perr;
    logic                      hit;
    logic                      inline_hit;
    logic [LenWidth-1:0]       match_len;
    logic [ResultPtrWidth-1:0] result_ptr;
    gbl_fwd_t                  fwd;
  } gbl_walk_res_t;

  typedef struct packed {
    logic                perr;
    logic                host_hit;
    gbl_fwd_t            host_fwd;
    logic                ternary_hit;
    logic [LenWidth-1:0] ternary_len;
    gbl_fwd_t            ternary_fwd;
  } gbl_lp_res_t;

  typedef struct packed {
    logic [KeyIdWidth-1:0]     key_id;
    gbl_hash_t                 hash;
    gbl_action_e               action;
    gbl_reason_e               reason;
    logic [CodeWidth-1:0]      code;
    gbl_match_src_e            match_src;
    logic [LenWidth-1:0]       match_len;
    gbl_fwd_t                  fwd;
    logic                      direct;
    logic                      backup_valid;
    logic [NexthopIdWidth-1:0] nh_primary;
    logic [NexthopIdWidth-1:0] nh_backup;
  } gbl_lk_ctx_t;

  typedef struct packed {
    logic [KeyIdWidth-1:0]     key_id;
    gbl_action_e               action;
    gbl_reason_e               reason;
    logic [CodeWidth-1:0]      code;
    gbl_match_src_e            match_src;
    logic [LenWidth-1:0]       match_len;
    logic                      direct;
    logic                      backup_valid;
    logic [NexthopIdWidth-1:0] nh_primary;
    logic [NexthopIdWidth-1:0] nh_backup;
    gbl_nexthop_t              hop_primary;
    gbl_nexthop_t              hop_backup;
  } gbl_fifo_entry_t;

  localparam int unsigned ResultFifoDepth = 64;
  localparam int unsigned CreditWidth = $clog2(ResultFifoDepth + 1);
  localparam int unsigned DrainCountWidth = 16;

  // A drain mark has passed once the retirement count has reached it
  function automatic logic gbl_mark_passed(input logic [DrainCountWidth-1:0] retire_count,
                                           input logic [DrainCountWidth-1:0] mark);
    logic [DrainCountWidth-1:0] distance;
    distance = retire_count - mark;
    return !distance[DrainCountWidth-1];
  endfunction

  // Even parity over a maintenance-width word
  function automatic logic gbl_parity(input logic [MntDataWidth-1:0] word);
    return ^word;
  endfunction

  // ---------------------------------------------------------------------------
  // Command and completion streams
  // ---------------------------------------------------------------------------

  localparam int unsigned CmdDataWidth = 64;

  typedef enum logic [7:0] {
    OpNop          = 8'h00,
    OpRawRead      = 8'h01,
    OpRawWrite     = 8'h02,
    OpNexthopWrite = 8'h03,
    OpSeedWrite    = 8'h04,
    OpRouteAdd     = 8'h10,
    OpRouteDelete  = 8'h11,
    OpRouteModify  = 8'h12,
    OpRoutePrune   = 8'h13,
    OpGroupCreate  = 8'h20,
    OpGroupDelete  = 8'h21,
    OpGroupDown    = 8'h22,
    OpMemberAdd    = 8'h23,
    OpMemberRemove = 8'h24,
    OpMemberWeight = 8'h25,
    OpGroupSwap    = 8'h26
  } gbl_opcode_e;

  typedef enum logic [7:0] {
    StOk           = 8'h00,
    StMalformed    = 8'h01,
    StBadOpcode    = 8'h02,
    StRange        = 8'h03,
    StNotSupported = 8'h04,
    StParity       = 8'h05,
    StNoSpace      = 8'h06,
    StNotFound     = 8'h07,
    StExists       = 8'h08
  } gbl_status_e;

  typedef struct packed {
    logic [7:0]  opcode;
    logic [7:0]  tag;
    logic        fence;
    logic [6:0]  rsvd;
    logic [39:0] arg;
  } gbl_cmd_hdr_t;

  typedef struct packed {
    logic [7:0]  opcode;
    logic [7:0]  tag;
    gbl_status_e status;
    logic [7:0]  rsvd;
    logic [31:0] info;
  } gbl_cpl_hdr_t;

  // Raw write parity modes
  localparam logic [1:0] RawParityCompute = 2'd0;
  localparam logic [1:0] RawParityFlip = 2'd1;
  localparam logic [1:0] RawParityVerbatim = 2'd2;

  localparam int unsigned RawBeats = MntDataWidth / CmdDataWidth;

  // ---------------------------------------------------------------------------
  // Update engines
  // ---------------------------------------------------------------------------

  typedef enum logic [1:0] {
    EngRoute = 2'd0,
    EngLong  = 2'd1,
    EngGroup = 2'd2
  } gbl_engine_e;

  localparam int unsigned EngineCount = 3;

  // A command handed to an engine, already checked for framing and length
  typedef struct packed {
    gbl_cmd_hdr_t                          hdr;
    logic [RawBeats-1:0][CmdDataWidth-1:0] payload;
  } gbl_eng_cmd_t;

  // An engine's completion; the queue sends it once the mark has passed
  typedef struct packed {
    gbl_status_e                status;
    logic [31:0]                info;
    logic                       mark_valid;
    logic [DrainCountWidth-1:0] mark;
  } gbl_eng_cpl_t;

  // Tables reached through the group engine's own requesters
  localparam int unsigned GroupTables = 7;
  localparam int unsigned GrpOvlGroup = 0;
  localparam int unsigned GrpOvlBucket = 1;
  localparam int unsigned GrpOvlActivity = 2;
  localparam int unsigned GrpUndGroup = 3;
  localparam int unsigned GrpUndBucket = 4;
  localparam int unsigned GrpUndActivity = 5;
  localparam int unsigned GrpNexthop = 6;

  // Route header argument fields
  localparam int unsigned RouteArgVrfLsb = 0;
  localparam int unsigned RouteArgFamilyBit = 16;
  localparam int unsigned RouteArgLenLsb = 24;

  // ---------------------------------------------------------------------------
  // Node allocator
  // ---------------------------------------------------------------------------

  // Pool p serves node level p + 1; the last pool is the result memory
  localparam int unsigned PoolCount = Levels;
  localparam int unsigned PoolIdWidth = $clog2(PoolCount);
  localparam int unsigned PoolResult = PoolCount - 1;
  localparam int unsigned PoolAddrWidth = (NodePtrWidth > ResultPtrWidth - 1) ?
      NodePtrWidth : ResultPtrWidth - 1;
  localparam int unsigned OrderWidth = $clog2(PoolAddrWidth + 1);
  localparam int unsigned PoolStatWidth = 24;

  // Units of a pool: half rows of a node bank, or result words
  function automatic int unsigned gbl_pool_units(input int unsigned pool);
    if (pool == PoolResult) return ResultWords;
    return 2 * NodeRows[pool+1];
  endfunction

  // Pools of a build as their tables hold them; a pool may be given fewer
  function automatic logic [PoolCount-1:0][31:0] gbl_pool_units_all();
    logic [PoolCount-1:0][31:0] unit_count;
    for (int unsigned pool = 0; pool < PoolCount; pool++) unit_count[pool] = gbl_pool_units(pool);
    return unit_count;
  endfunction

  // A request or free counts units: up to 2 x ChildBits half rows, or result words
  localparam int unsigned UnitsWidth = $clog2(2 * ChildBits + 1);

  // A request with reserve set may take the pool's last block of the reserve
  // order. A request with held set takes the pool's held block, unit_count
  // naming the array that goes into it.
  typedef struct packed {
    logic [PoolIdWidth-1:0] pool;
    logic [UnitsWidth-1:0]  unit_count;
    logic                   reserve;
    logic                   held;
  } gbl_alloc_req_t;

  // whole: the answer is the last reserve-order block, taken whole
  typedef struct packed {
    logic                     ok;
    logic                     whole;
    logic [PoolAddrWidth-1:0] base;
  } gbl_alloc_rsp_t;

  // A freed block waits in limbo until its mark has passed, unless now is set.
  // With keep set it then goes to the pool's hold instead of its lists.
  typedef struct packed {
    logic [PoolIdWidth-1:0]     pool;
    logic [PoolAddrWidth-1:0]   base;
    logic [UnitsWidth-1:0]      unit_count;
    logic                       now;
    logic                       keep;
    logic [DrainCountWidth-1:0] mark;
  } gbl_free_t;

  typedef struct packed {
    logic [PoolStatWidth-1:0] allocated;
    logic [PoolStatWidth-1:0] free;
    logic [PoolStatWidth-1:0] leaked;
  } gbl_pool_stat_t;

  // ---------------------------------------------------------------------------
  // AXI4-Lite
  // ---------------------------------------------------------------------------

  localparam int unsigned AxilAddrWidth = 12;
  localparam int unsigned AxilDataWidth = 32;

  localparam logic [1:0] AxiRespOkay = 2'b00;
  localparam logic [1:0] AxiRespSlvErr = 2'b10;

  // Interrupt status bits
  localparam int unsigned IrqTrap = 0;
  localparam int unsigned IrqCmdError = 1;
  localparam int unsigned IrqParity = 2;
  localparam int unsigned IrqCount = 3;

  // Parity error sources reported to the registers
  localparam int unsigned PerrSrcHash = 0;
  localparam int unsigned PerrSrcWalk = 1;
  localparam int unsigned PerrSrcMerge = 2;
  localparam int unsigned PerrSrcOverlay = 3;
  localparam int unsigned PerrSrcUnderlay = 4;
  localparam int unsigned PerrSrcNexthop = 5;
  localparam int unsigned PerrSrcScrub = 6;
  localparam int unsigned PerrSrcCmd = 7;
  localparam int unsigned PerrSrcRoute = 8;
  localparam int unsigned PerrSrcAlloc = 9;
  localparam int unsigned PerrSrcLong = 10;
  localparam int unsigned PerrSrcLongEng = 11;
  localparam int unsigned PerrSrcGroup = 12;
  localparam int unsigned PerrSources = 13;

endpackage
