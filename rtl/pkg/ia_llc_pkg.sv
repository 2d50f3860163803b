// Sizes, address mapping and message types shared by every unit of the cache.
package ia_llc_pkg;

  // SIZES
  localparam int unsigned NumPorts = 8;
  localparam int unsigned PortBits = 3;
  localparam int unsigned NumStashPorts = 2;
  localparam int unsigned NumSlices = 4;
  localparam int unsigned SliceBits = 2;
  localparam int unsigned NumWays = 16;
  localparam int unsigned WayBits = 4;
  localparam int unsigned NumParts = 32;
  localparam int unsigned PartBits = 5;
  localparam int unsigned NumAgents = 8;
  localparam int unsigned AgentBits = 3;
  localparam int unsigned NumQueues = 256;
  localparam int unsigned QueueBits = 8;
  localparam int unsigned NumBanks = 8;
  localparam int unsigned BankBits = 3;

  // builds
  localparam int unsigned FullSetsPerSlice = 2048;
  localparam int unsigned FullPaWidth = 40;
  localparam int unsigned ReducedSetsPerSlice = 256;
  localparam int unsigned ReducedPaWidth = 37;

  // address
  localparam int unsigned LineOffsetBits = 6;
  localparam int unsigned MaxPaWidth = 40;
  localparam int unsigned LaWidth = MaxPaWidth - LineOffsetBits;  // 34
  localparam int unsigned MaxSetBits = 11;
  localparam int unsigned TagBits = 21;
  localparam int unsigned RrpvBits = 2;
  localparam int unsigned RrpvMax = 3;

  // line
  localparam int unsigned BeatBits = 256;
  localparam int unsigned BeatBytes = 32;
  localparam int unsigned BeatsPerLine = 2;
  localparam int unsigned LineBits = 512;
  localparam int unsigned LineBytes = 64;

  // buffers
  localparam int unsigned PoolEntries = 64;
  localparam int unsigned PoolBits = 6;
  localparam int unsigned PoolBanks = 4;
  localparam int unsigned PoolClientCap = 24;
  localparam int unsigned PoolHostEntries = 16;  // top entries, for host data beats
  localparam int unsigned PoolFreePorts = 4;    // entries the pool can free in one cycle
  localparam int unsigned TrackerEntries = 32;
  localparam int unsigned TrackerBits = 5;
  localparam int unsigned RetryEntries = 16;
  localparam int unsigned RobLines = 32;
  localparam int unsigned TidBits = 6;
  localparam int unsigned WdLanes = 2;  // write-data lanes into each slice

  // AXI
  localparam int unsigned AxiAddrWidth = 40;
  localparam int unsigned AxiDataWidth = 256;
  localparam int unsigned AxiStrbWidth = 32;
  localparam int unsigned AxiIdWidth = 8;
  localparam int unsigned AxiUserWidth = 10;
  localparam int unsigned MemIdWidth = 7;

  typedef enum logic [1:0] {
    AxiBurstFixed = 2'b00,
    AxiBurstIncr  = 2'b01,
    AxiBurstWrap  = 2'b10
  } axi_burst_e;

  typedef enum logic [1:0] {
    AxiRespOkay   = 2'b00,
    AxiRespExOkay = 2'b01,
    AxiRespSlvErr = 2'b10,
    AxiRespDecErr = 2'b11
  } axi_resp_e;

  // AxUSER fields
  localparam int unsigned UserStashBit = 9;
  localparam int unsigned UserDirectBit = 8;

  typedef logic [LaWidth-1:0] la_t;
  typedef logic [MaxSetBits-1:0] set_t;
  typedef logic [TagBits-1:0] tag_t;
  typedef logic [WayBits-1:0] way_t;
  typedef logic [PartBits-1:0] part_t;
  typedef logic [PortBits-1:0] port_t;
  typedef logic [TidBits-1:0] tid_t;
  typedef logic [PoolBits-1:0] pool_idx_t;
  typedef logic [TrackerBits-1:0] trk_idx_t;
  typedef logic [SliceBits-1:0] slice_t;

  // TAG ENTRY
  typedef enum logic [1:0] {
    StI = 2'b00,  // invalid
    StP = 2'b01,  // fill pending, way reserved
    StC = 2'b10,  // clean
    StD = 2'b11   // dirty
  } line_state_e;

  typedef struct packed {
    tag_t                 tag;
    line_state_e          state;
    logic [NumAgents-1:0] sharers;
    logic                 owner;
    part_t                part;
    logic [RrpvBits-1:0]  rrpv;
    logic                 disabled;
    logic                 reserved;
  } tag_entry_t;  // 41 bits

  localparam int unsigned TagEntryBits = $bits(tag_entry_t);
  localparam int unsigned TagCheckBits = 7;
  localparam int unsigned TagWordBits = TagEntryBits + TagCheckBits;  // 48
  localparam int unsigned TagRowBits = NumWays * TagWordBits;  // 768

  typedef struct packed {
    logic [TagCheckBits-1:0] check;
    tag_entry_t              entry;
  } tag_word_t;

  typedef tag_entry_t [NumWays-1:0] tag_row_t;
  typedef tag_word_t [NumWays-1:0] tag_code_row_t;

  // DATA CODING
  // A beat is four 64-bit words. Word 0 is coded together with the beat's
  // poison bit as a (73,65) word, the other three as (72,64) words.
  localparam int unsigned DataCheckBits = 8;
  localparam int unsigned BeatCodeBits = BeatBits + 4 * DataCheckBits + 1;  // 289
  localparam int unsigned LineCodeBits = BeatsPerLine * BeatCodeBits;  // 578

  // ADDRESS MAPPING
  function automatic slice_t fold_slice(la_t la);
    slice_t folded;
    folded = '0;
    for (int unsigned group = 1; group < LaWidth / 2; group++) begin
      folded ^= la[2*group+:2];
    end
    return folded;
  endfunction

  function automatic slice_t slice_of(la_t la);
    return la[1:0] ^ fold_slice(la);
  endfunction

  function automatic set_t set_of(la_t la, int unsigned set_bits);
    la_t mask;
    mask = (la_t'(1) << set_bits) - la_t'(1);
    return set_t'((la >> 2) & mask);
  endfunction

  function automatic tag_t tag_of(la_t la, int unsigned set_bits);
    return tag_t'(la >> (2 + set_bits));
  endfunction

  // LA[1:0] is not stored; it is rebuilt from the slice number and the fold.
  function automatic la_t la_of(tag_t tag, set_t set, slice_t slice, int unsigned set_bits);
    la_t upper;
    la_t mask;
    mask  = (la_t'(1) << set_bits) - la_t'(1);
    upper = (la_t'(tag) << (2 + set_bits)) | ((la_t'(set) & mask) << 2);
    return upper | la_t'(slice_t'(slice ^ fold_slice(upper)));
  endfunction

  // CLIENT AXI
  typedef struct packed {
    logic [AxiIdWidth-1:0]   id;
    logic [AxiAddrWidth-1:0] addr;
    logic [7:0]              len;
    logic [2:0]              size;
    axi_burst_e              burst;
    logic                    lock;
    logic [3:0]              cache;
    logic [2:0]              prot;
    logic [3:0]              qos;
    logic [AxiUserWidth-1:0] user;
  } axi_ax_t;

  typedef struct packed {
    logic [AxiDataWidth-1:0] data;
    logic [AxiStrbWidth-1:0] strb;
    logic                    last;
  } axi_w_t;

  typedef struct packed {
    logic [AxiIdWidth-1:0] id;
    axi_resp_e             resp;
  } axi_b_t;

  typedef struct packed {
    logic [AxiIdWidth-1:0]   id;
    logic [AxiDataWidth-1:0] data;
    axi_resp_e               resp;
    logic                    last;
  } axi_r_t;

  // MEMORY AXI
  // RUSER and WUSER carry one poison bit per beat.
  typedef struct packed {
    logic [MemIdWidth-1:0]   id;
    logic [AxiAddrWidth-1:0] addr;
    logic [7:0]              len;
    logic [2:0]              size;
    axi_burst_e              burst;
    logic [3:0]              cache;
    logic [2:0]              prot;
  } mem_ax_t;

  typedef struct packed {
    logic [AxiDataWidth-1:0] data;
    logic [AxiStrbWidth-1:0] strb;
    logic                    last;
    logic                    poison;
  } mem_w_t;

  typedef struct packed {
    logic [MemIdWidth-1:0] id;
    axi_resp_e             resp;
  } mem_b_t;

  typedef struct packed {
    logic [MemIdWidth-1:0]   id;
    logic [AxiDataWidth-1:0] data;
    axi_resp_e               resp;
    logic                    last;
    logic                    poison;
  } mem_r_t;

  // FRONT END TO SLICE
  typedef enum logic [1:0] {
    OpRead  = 2'b00,
    OpWrite = 2'b01,
    OpStash = 2'b10
  } client_op_e;

  typedef struct packed {
    client_op_e op;
    logic       full;  // write or stash with all 64 strobes set
    la_t        line;
    part_t      part;
    port_t      port;
    tid_t       tid;   // reorder slot of a read, write slot of a write
    pool_idx_t  pool;  // pool entry holding the write data
  } slice_req_t;

  typedef struct packed {
    logic [BeatBits-1:0]  data;
    logic [BeatBytes-1:0] strb;
    logic                 half;  // which half of the line this beat fills
    logic                 last;  // second and last beat of the line
  } wd_beat_t;

  typedef struct packed {
    port_t                    port;
    tid_t                     tid;
    logic [BeatsPerLine-1:0]  poison;  // per half
    logic [LineBits-1:0]      data;
  } slice_rsp_t;

  typedef struct packed {
    port_t port;
    tid_t  tid;
  } slice_ack_t;

  // MAINTENANCE
  typedef enum logic [1:0] {
    MaintNone     = 2'd0,
    MaintClean    = 2'd1,
    MaintInval    = 2'd2,
    MaintCleanInv = 2'd3
  } maint_op_e;

  // Scope of one operation, held stable from its start pulse until done.
  typedef struct packed {
    maint_op_e op;
    logic      by_part;  // partition scope, else line address range
    part_t     part;
    la_t       first;    // first line of the range
    la_t       last;     // last line of the range, inclusive
  } maint_cmd_t;

  // CONFIGURATION TO SLICES
  typedef struct packed {
    logic        scrub_enable;
    logic [15:0] scrub_interval;  // cycles between patrol passes
    logic        errset_clear;    // one-cycle pulse
    logic        maint_start;     // one-cycle pulse, every slice starts its walk
    maint_cmd_t  maint;
  } slice_cfg_t;

  // A quota counts lines of the whole cache; the full build holds 131,072.
  localparam int unsigned QuotaBits = 18;
  typedef logic [QuotaBits-1:0] quota_t;

  typedef struct packed {
    logic [NumParts-1:0] at_max;   // total at or above maximum
    logic [NumParts-1:0] protect;  // total at or below minimum plus guard band
  } quota_flags_t;

  // SLICE EVENTS TO CONFIGURATION
  typedef enum logic [3:0] {
    ErrNone        = 4'd0,
    ErrTagCorr     = 4'd1,
    ErrTagUncorr   = 4'd2,
    ErrDataCorr    = 4'd3,
    ErrDataUncorr  = 4'd4,
    ErrMemRead     = 4'd5,
    ErrMemWrite    = 4'd6,
    ErrOrphanWb    = 4'd7,
    ErrHostProto   = 4'd8,
    ErrErrsetFull  = 4'd9,
    ErrBufCorr     = 4'd10,  // line buffer pool or reorder buffer
    ErrBufUncorr   = 4'd11
  } err_kind_e;

  // An event may stand for several of one kind, reported together.
  localparam int unsigned ErrMoreBits = 6;
  localparam int unsigned ErrMaxBatch = 1 << ErrMoreBits;

  typedef struct packed {
    logic                   valid;
    err_kind_e              kind;
    logic [ErrMoreBits-1:0] more;  // events of this kind beyond the first
    la_t                    line;  // request line address where one is known
    set_t                   set;
    way_t                   way;
  } err_event_t;

  // error sources per slice: tag path, data array, memory interface, host
  localparam int unsigned SliceErrSources = 4;

  // Largest batch each source reports, a power of two. A gatherer reports a
  // kind's whole backlog, which is at most one cycle's events of that kind
  // for each kind it gathers.
  localparam int unsigned ErrBatchTag  = 64;     // backlog below 64, S0 held meanwhile
  localparam int unsigned ErrBatchData = 8;      // four kinds, two of a kind a cycle
  localparam int unsigned ErrBatchMem  = 16;     // four kinds, three of a kind a cycle
  localparam int unsigned ErrBatchHost = 4;      // two kinds, a pass and a lost beat
  localparam int unsigned ErrBatchHostPort = 8;  // seven drops at most, a power of two
  localparam int unsigned ErrBatchFe   = 16;     // two kinds, eight ports
  localparam int unsigned ErrTagGroup  = 4;      // ways of one tag event input

  localparam int unsigned NumErrKinds = 12;

  // Units that report errors. Slice events name their slice and source too.
  typedef enum logic [1:0] {
    ErrUnitSlice = 2'd0,
    ErrUnitHost  = 2'd1,
    ErrUnitFe    = 2'd2
  } err_unit_e;

  typedef struct packed {
    err_kind_e                          kind;
    err_unit_e                          unit;
    slice_t                             slice;   // slice events only
    logic [$clog2(SliceErrSources)-1:0] source;  // slice events only
    la_t                                line;
    set_t                               set;
    way_t                               way;
  } err_capture_t;

  // SLICE EVENTS TO COUNTERS
  typedef enum logic [1:0] {
    WtNone  = 2'd0,
    WtAtMax = 2'd1,  // partition at its maximum and none of its lines in the set
    WtNoWay = 2'd2   // no eligible way in the set
  } stash_wt_e;

  // One lookup outcome per slice and cycle, counted centrally.
  typedef struct packed {
    logic      hit;       // client or host request that hit
    logic      miss;      // client or host request that missed
    part_t     part;      // partition of the request
    stash_wt_e stash_wt;  // a stash written through, with its reason
    logic      quota_override;  // host request took a protected way
  } slice_stat_t;

  typedef logic [15:0] occ_count_t;

endpackage
