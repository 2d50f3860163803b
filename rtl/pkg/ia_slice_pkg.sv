// Messages between the units inside one slice.
package ia_slice_pkg;

  import ia_llc_pkg::*;

  // LINE BUFFER POOL
  // One row holds half a line with its strobes.
  typedef struct packed {
    logic [BeatBytes-1:0]                    strb;
    logic                                    poison;
    logic [BeatBits/64-1:0][DataCheckBits-1:0] check;
    logic [BeatBits-1:0]                     data;
  } pool_row_t;  // 321 bits

  // DATA ARRAY
  localparam int unsigned DatTagBits = 12;  // opaque requester tag carried with a read
  typedef logic [DatTagBits-1:0] dat_tag_t;

  // A stored beat with its check bits, SECDED per 64 bits, and its poison.
  typedef struct packed {
    logic                                      poison;
    logic [BeatBits/64-1:0][DataCheckBits-1:0] check;
    logic [BeatBits-1:0]                       data;
  } dat_beat_code_t;

  typedef dat_beat_code_t [BeatsPerLine-1:0] dat_line_code_t;

  typedef struct packed {
    set_t     set;
    way_t     way;
    dat_tag_t tag;
  } dat_rd_req_t;

  typedef struct packed {
    dat_tag_t                tag;
    logic [LineBits-1:0]     data;    // corrected
    logic [BeatsPerLine-1:0] poison;  // stored poison or uncorrectable, per half
  } dat_rd_rsp_t;

  // A write with any strobe clear is merged into the stored line.
  typedef struct packed {
    set_t                    set;
    way_t                    way;
    logic [LineBits-1:0]     data;
    logic [LineBytes-1:0]    strb;
    logic [BeatsPerLine-1:0] poison;
  } dat_wr_req_t;

  typedef struct packed {
    set_t set;
    way_t way;
  } dat_wr_done_t;

  // PIPELINE
  typedef enum logic [2:0] {
    SrcClient = 3'd0,
    SrcInst   = 3'd1,
    SrcScrub  = 3'd2,
    SrcHreq   = 3'd3,
    SrcHwb    = 3'd4,
    SrcHrsp   = 3'd5,
    SrcMaint  = 3'd6
  } pipe_src_e;

  // TRACKER
  typedef enum logic [2:0] {
    TrkReadMiss     = 3'd0,  // fill, answer waiters, install clean
    TrkReadBypass   = 3'd1,  // fill, answer the reader, no install
    TrkWriteMiss    = 3'd2,  // fill, merge client data, install dirty
    TrkWriteAlloc   = 3'd3,  // full line or stash, install dirty without fill
    TrkWriteHit     = 3'd4,  // merge client data into the resident line
    TrkWriteThrough = 3'd5,  // client data to memory, no allocation
    TrkHostFill     = 3'd6,  // fill and install clean for a host request, nobody answered
    TrkMaintWb      = 3'd7   // resident line to memory for the walker, through the victim path
  } trk_kind_e;

  typedef struct packed {
    trk_kind_e kind;
    la_t       line;
    set_t      set;
    way_t      way;
    part_t     part;
    logic      victim_valid;  // dirty victim to write back
    la_t       victim_line;
    way_t      victim_way;    // equals way for an eviction into the same way
    pool_idx_t fill_pool;     // fill buffer, valid for kinds that fill
    pool_idx_t victim_pool;   // victim buffer, valid with victim_valid
    pool_idx_t data_pool;     // client write data, valid for write kinds
    logic      data_full;     // client write data has every strobe set
    port_t     port;          // first reader of a read kind
    tid_t      tid;
    logic      poison_fill;   // set is in the error-set table: poison instead of memory
  } trk_alloc_t;

  typedef struct packed {
    port_t port;
    tid_t  tid;
  } trk_waiter_t;

  // Install pass that moves a way from P to C or D.
  typedef struct packed {
    trk_idx_t idx;
    la_t      line;
    set_t     set;
    way_t     way;
    part_t    part;
    logic     dirty;
  } trk_install_t;

  // CAM result, one cycle after the lookup
  typedef struct packed {
    logic               match;      // line or victim address locked by an entry
    trk_idx_t           idx;
    logic               coalesce;   // matching entry still takes read waiters
    logic [NumWays-1:0] busy_ways;  // ways of the looked-up set held by any entry
    logic [NumWays-1:0] wb_ways;    // of those, ways held only by a walker write-back
  } trk_cam_rsp_t;

endpackage
