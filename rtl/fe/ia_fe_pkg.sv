// Burst arithmetic and internal types of the client front end.
package ia_fe_pkg;

  import ia_llc_pkg::*;

  // SIZES
  localparam int unsigned ReadSlots = 1 << TidBits;  // reorder lines per port, one per read tag
  localparam int unsigned SlotBits = $clog2(ReadSlots);
  localparam int unsigned ReadBursts = ReadSlots;  // read burst queue, one macro per port
  localparam int unsigned WriteSlotBits = 5;  // write lines awaiting their ack per port
  localparam int unsigned WriteSlots = 1 << WriteSlotBits;
  localparam int unsigned ReadBurstBits = $clog2(ReadBursts);
  localparam int unsigned BurstBeatBits = 9;  // beats of a burst, 1..256
  localparam int unsigned LineBeatBits = 7;  // beats of a burst inside one line, 1..64
  localparam int unsigned OffsetBits = LineOffsetBits;  // beat address inside its line
  localparam int unsigned MaxSize = 5;  // 32-byte beats
  localparam int unsigned RobParity = 2;  // reorder banks per half

  typedef logic [AxiAddrWidth-1:0] addr_t;
  typedef logic [SlotBits-1:0] slot_t;
  typedef logic [ReadBurstBits-1:0] burst_idx_t;
  typedef logic [BurstBeatBits-1:0] burst_beats_t;
  typedef logic [LineBeatBits-1:0] line_beats_t;
  typedef logic [OffsetBits-1:0] offset_t;

  // AXI BURST ARITHMETIC
  // Sizes above the bus width are treated as full beats.
  function automatic logic [2:0] legal_size(logic [2:0] size);
    return (size > 3'(MaxSize)) ? 3'(MaxSize) : size;
  endfunction

  function automatic addr_t size_mask(logic [2:0] size);
    return (addr_t'(1) << legal_size(size)) - addr_t'(1);
  endfunction

  // A wrap container holds len+1 beats, and len+1 is 2, 4, 8 or 16, so the
  // container size is a shift and never a multiply.
  function automatic addr_t wrap_mask(logic [7:0] len, logic [2:0] size);
    return ((addr_t'(len) + addr_t'(1)) << legal_size(size)) - addr_t'(1);
  endfunction

  function automatic addr_t next_beat(addr_t addr, logic [2:0] size, axi_burst_e burst,
                                      logic [7:0] len);
    addr_t stepped;
    addr_t mask;
    stepped = (addr & ~size_mask(size)) + size_mask(size) + addr_t'(1);
    mask    = wrap_mask(len, size);
    case (burst)
      AxiBurstFixed: return addr;
      AxiBurstWrap: return (addr & ~mask) | (stepped & mask);
      default: return stepped;
    endcase
  endfunction

  // Address of the first beat after the run of beats that ends a line visit.
  function automatic addr_t next_line(addr_t addr, logic [2:0] size, axi_burst_e burst,
                                      logic [7:0] len);
    addr_t line_start;
    addr_t stepped;
    addr_t mask;
    line_start = addr & ~(addr_t'(LineBytes) - addr_t'(1));
    stepped    = line_start + addr_t'(LineBytes);
    mask       = wrap_mask(len, size);
    case (burst)
      AxiBurstFixed: return addr;
      AxiBurstWrap: return (addr & ~mask) | (stepped & mask);
      default: return stepped;
    endcase
  endfunction

  // Beats of the burst that fall in the line of addr before the burst leaves it.
  function automatic line_beats_t line_beats(logic [LineOffsetBits-1:0] offset, logic [2:0] size,
                                             axi_burst_e burst, logic [7:0] len,
                                             burst_beats_t remaining);
    logic [LineBeatBits-1:0] room;
    logic [LineBeatBits-1:0] aligned;
    aligned = {1'b0, offset & ~LineOffsetBits'(size_mask(size))};
    room    = (LineBeatBits'(LineBytes) - aligned) >> legal_size(size);
    if (burst == AxiBurstFixed) return line_beats_t'(1);
    // a container of one line or less never leaves its line
    if (burst == AxiBurstWrap && wrap_mask(len, size) < addr_t'(LineBytes)) begin
      return line_beats_t'(remaining);
    end
    if (burst_beats_t'(room) < remaining) return room;
    return line_beats_t'(remaining);
  endfunction

  // Beats of a WRAP burst that come back to its first line at the end, zero
  // for a burst that never leaves its line or starts at a line boundary.
  function automatic burst_beats_t back_beats(logic [LineOffsetBits-1:0] offset, logic [2:0] size,
                                              axi_burst_e burst, logic [7:0] len);
    logic [LineOffsetBits-1:0] aligned;
    aligned = offset & ~LineOffsetBits'(size_mask(size));
    if (burst != AxiBurstWrap || wrap_mask(len, size) < addr_t'(LineBytes)) return '0;
    return burst_beats_t'(aligned) >> legal_size(size);
  endfunction

  // Byte lanes of one beat on the 32-byte bus.
  function automatic logic [BeatBytes-1:0] lane_mask(logic [4:0] lane, logic [2:0] size);
    logic [BeatBytes-1:0] span;
    logic [          4:0] aligned;
    aligned = lane & ~5'(size_mask(size));
    span = (legal_size(size) == 3'(MaxSize)) ?
        '1 : (BeatBytes'(1) << (6'd1 << legal_size(size))) - BeatBytes'(1);
    return (span << aligned) & ('1 << lane);
  endfunction

  // WRITE-DATA BEAT CONTROL TOWARD THE CROSSBAR
  // A WRAP line that the burst comes back to keeps its lane parked meanwhile.
  typedef struct packed {
    logic open;      // first beat of a line, which needs a free lane
    logic parkable;  // that line will be parked
    logic park;      // the line waits on its lane after this beat
    logic resume;    // first beat back on the parked line
  } wd_ctl_t;

  // READ BURST QUEUE ENTRY
  typedef struct packed {
    logic [AxiIdWidth-1:0] id;
    offset_t               offset;  // start address inside its line
    logic [2:0]            size;
    axi_burst_e            burst;
    logic [7:0]            len;
  } rd_burst_t;

  // POSITION OF THE R STREAM
  // Lines are counted, not addressed, so the beat offset inside the line is
  // enough even for a wrap container of several lines. Slots are taken and
  // freed in ring order, so the slot of an idle cursor is that of the next burst.
  typedef struct packed {
    logic         active;
    slot_t        slot;
    offset_t      offset;      // address of the beat inside its line
    line_beats_t  line_left;   // beats left in this line, this one included
    burst_beats_t burst_left;  // beats left in the burst, this one included
  } rd_cursor_t;

endpackage
