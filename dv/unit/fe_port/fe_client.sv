// AXI client of one port: random bursts, its own reference memory and the R and B checks.
module fe_client
  import ia_llc_pkg::*;
  import fe_tb_pkg::*;
#(
  parameter int unsigned PortId = 0
) (
  input  logic    clk_i,
  input  logic    rst_ni,
  output logic    aw_valid_o,
  input  logic    aw_ready_i,
  output axi_ax_t aw_o,
  output logic    w_valid_o,
  input  logic    w_ready_i,
  output axi_w_t  w_o,
  input  logic    b_valid_i,
  output logic    b_ready_o,
  input  axi_b_t  b_i,
  output logic    ar_valid_o,
  input  logic    ar_ready_i,
  output axi_ax_t ar_o,
  input  logic    r_valid_i,
  output logic    r_ready_o,
  input  axi_r_t  r_i
);

  // Traffic kinds
  localparam int KindMixed = 0;      // every burst type, size and length
  localparam int KindFullLines = 1;  // aligned whole-line writes and reads
  localparam int KindLongReads = 2;  // INCR reads of 8 lines
  localparam int KindLineReads = 3;  // one-line bursts, full lines when written
  localparam int KindWrapRevisit = 4;  // WRAP writes that come back to their first line

  typedef struct {
    axi_ax_t   ax;
    int        beats;
    int        sent;                 // W beats handed over
    la_t       lines[$];
    int        first_slot;           // write slot of its first line access
    la_t       accesses[$];          // line of each access, in issue order
  } burst_t;

  typedef struct {
    logic [BeatBits-1:0]  data;
    logic [BeatBytes-1:0] strb;
    logic                 last;
  } w_item_t;

  // SETTINGS
  int                      reads_left;
  int                      writes_left;
  int                      kind;
  int                      id_count;
  int                      max_len;
  int                      r_ready_pct;
  int                      b_ready_pct;
  int                      issue_pct;
  logic [AxiUserWidth-1:0] user_cfg;
  longint                  region;

  // STATE
  line_t                   ref_mem[la_t];
  int                      write_lock[la_t];
  int                      write_id[la_t];
  int                      read_lock[la_t];
  burst_t                  rd_q[int][$];
  burst_t                  wr_q[int][$];
  axi_ax_t                 ar_queue[$];
  axi_ax_t                 aw_queue[$];
  w_item_t                 w_queue[$];
  la_t                     recent[$];
  int                      outstanding_reads;
  int                      outstanding_writes;
  axi_ax_t                 w_order[$];   // AW order, for counting W beats
  axi_ax_t                 w_owner;
  int                      w_owner_left;
  bit                      r_open;
  int                      r_id;
  int                      r_beat;
  int                      next_slot;    // write slot of the next line access

  // RESULTS
  int                      beats_checked;
  int                      bursts_read;
  int                      bursts_written;
  int                      slverr_beats;

  int                      phase_seen;

  initial begin
    reads_left  = 0;
    writes_left = 0;
    phase_seen  = 0;
    w_owner_left = 0;
    region      = longint'(PortId) << 33;
  end

  task automatic load_settings();
    reads_left  = cfg_reads[PortId];
    writes_left = cfg_writes[PortId];
    kind        = cfg_kind[PortId];
    id_count    = cfg_ids[PortId];
    max_len     = cfg_max_len[PortId];
    r_ready_pct = cfg_r_ready_pct[PortId];
    b_ready_pct = cfg_b_ready_pct[PortId];
    issue_pct   = cfg_issue_pct[PortId];
    user_cfg    = cfg_user[PortId];
    phase_seen  = phase;
  endtask

  function automatic bit idle();
    return reads_left == 0 && writes_left == 0 && outstanding_reads == 0 &&
           outstanding_writes == 0 && ar_queue.size() == 0 && aw_queue.size() == 0 &&
           w_queue.size() == 0;
  endfunction

  function automatic la_t line_of(longint addr);
    return la_t'((addr >> LineOffsetBits) & ((longint'(1) << TbLaBits) - 1));
  endfunction

  function automatic line_t ref_line(la_t line);
    if (ref_mem.exists(line)) return ref_mem[line];
    return initial_line(line);
  endfunction

  // Beat address by the AXI burst rules.
  function automatic longint beat_addr(axi_ax_t ax, int beat);
    longint bytes;
    longint aligned;
    longint total;
    longint lower;
    longint addr;
    bytes   = longint'(1) << ax.size;
    aligned = (longint'(ax.addr) / bytes) * bytes;
    case (ax.burst)
      AxiBurstFixed: return longint'(ax.addr);
      AxiBurstWrap: begin
        total = bytes * (longint'(ax.len) + 1);
        lower = (longint'(ax.addr) / total) * total;
        addr  = longint'(ax.addr) + longint'(beat) * bytes;
        if (addr >= lower + total) addr -= total;
        return addr;
      end
      default: return (beat == 0) ? longint'(ax.addr) : aligned + longint'(beat) * bytes;
    endcase
  endfunction

  function automatic void lines_of(axi_ax_t ax, ref la_t lines[$]);
    la_t seen[la_t];
    lines.delete();
    for (int beat = 0; beat <= int'(ax.len); beat++) begin
      la_t line;
      line = line_of(beat_addr(ax, beat));
      if (!seen.exists(line)) begin
        seen[line] = line;
        lines.push_back(line);
      end
    end
  endfunction

  // Line accesses of a write burst: one for each line it touches, or for
  // each beat of a FIXED burst. A WRAP container of several lines that starts
  // inside a line comes back to it at the end and still writes it once.
  function automatic void accesses_of(axi_ax_t ax, ref la_t accesses[$]);
    la_t lines[$];
    accesses.delete();
    if (ax.burst == AxiBurstFixed) begin
      for (int beat = 0; beat <= int'(ax.len); beat++) accesses.push_back(line_of(ax.addr));
      return;
    end
    lines_of(ax, lines);
    foreach (lines[index]) accesses.push_back(lines[index]);
    if (lines.size() > 1 && line_of(beat_addr(ax, int'(ax.len))) == lines[0]) split_wraps++;
  endfunction

  // Reads keep off lines with a write in flight and writes off lines with a
  // read in flight. Writes of one ID may overlap, since AXI orders them.
  function automatic bit lines_free(la_t lines[$], bit is_write, int id);
    foreach (lines[index]) begin
      if (write_lock.exists(lines[index]) && write_lock[lines[index]] != 0) begin
        if (!is_write || write_id[lines[index]] != id) return 1'b0;
      end
      if (is_write && read_lock.exists(lines[index]) && read_lock[lines[index]] != 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic void lock(la_t lines[$], bit is_write, int delta);
    foreach (lines[index]) begin
      if (is_write) begin
        if (!write_lock.exists(lines[index])) write_lock[lines[index]] = 0;
        write_lock[lines[index]] += delta;
      end else begin
        if (!read_lock.exists(lines[index])) read_lock[lines[index]] = 0;
        read_lock[lines[index]] += delta;
      end
    end
  endfunction

  function automatic axi_ax_t random_burst(bit is_write);
    axi_ax_t ax;
    int      pick;
    longint  offset;
    ax       = '0;
    ax.id    = AxiIdWidth'($urandom_range(id_count - 1));
    ax.lock  = 1'($urandom_range(1));
    ax.cache = 4'($urandom);
    ax.prot  = 3'($urandom);
    ax.qos   = 4'($urandom);
    ax.user  = user_cfg;
    // bits the settings leave free: 7:5 of a direct partition, 9 of a read
    if (user_cfg[UserDirectBit]) ax.user[7:5] = 3'($urandom);
    if (!is_write) ax.user[UserStashBit] = 1'($urandom);
    offset = longint'($urandom_range(32'hffff));
    // reads often, and writes sometimes, go back to lines written lately
    if (recent.size() != 0 && $urandom_range(9) < (is_write ? 3 : 5)) begin
      offset = (longint'(recent[$urandom_range(recent.size() - 1)]) << LineOffsetBits) |
               longint'($urandom_range(63));
      offset = offset & 64'hffff;
    end
    pick = $urandom_range(99);
    case (kind)
      KindFullLines: begin
        ax.burst = AxiBurstIncr;
        ax.size  = 3'd5;
        ax.len   = 8'($urandom_range(3) * 2 + 1);
        offset   = offset & ~longint'(63);
      end
      KindLongReads: begin
        ax.burst = AxiBurstIncr;
        ax.size  = 3'd5;
        ax.len   = 8'd15;
        offset   = offset & ~longint'(63);
      end
      KindLineReads: begin
        ax.burst = AxiBurstIncr;
        ax.size  = 3'd5;
        ax.len   = 8'd1;
        offset   = offset & ~longint'(63);
      end
      KindWrapRevisit: begin
        ax.burst = AxiBurstWrap;
        if (pick < 60) begin
          // one-line container from inside a half
          ax.size = 3'($urandom_range(4, 2));
          ax.len  = 8'((64 >> ax.size) - 1);
          offset  = (offset & ~longint'(63)) | (longint'($urandom_range(1)) << 5) |
                    (longint'($urandom_range((32 >> ax.size) - 1, 1)) << ax.size);
        end else begin
          // container of several lines from inside its first line
          ax.size = 3'($urandom_range(5, 3));
          ax.len  = 8'((2 << $urandom_range(3)) - 1);
          if (((int'(ax.len) + 1) << ax.size) <= 64) ax.len = 8'((128 >> ax.size) - 1);
          offset = (offset & ~longint'(63)) |
                   (longint'($urandom_range((64 >> ax.size) - 1, 1)) << ax.size);
        end
      end
      default: begin
        ax.size = 3'($urandom_range(5));
        if (pick < 15) begin
          ax.burst = AxiBurstFixed;
          ax.len   = 8'($urandom_range(7));
        end else if (pick < 35) begin
          ax.burst = AxiBurstWrap;
          ax.len   = 8'((2 << $urandom_range(3)) - 1);
          offset   = offset & ~((longint'(1) << ax.size) - 1);
        end else begin
          ax.burst = AxiBurstIncr;
          if (pick < 70) ax.len = 8'($urandom_range(3));
          else if (pick < 90) ax.len = 8'($urandom_range(31, 4));
          else ax.len = 8'($urandom_range(max_len, 32));
        end
      end
    endcase
    if (int'(ax.len) > max_len) ax.len = 8'(max_len);
    // aliases above the address width are ignored by the design
    ax.addr = AxiAddrWidth'(region + offset) | (AxiAddrWidth'($urandom_range(7)) << TbPaWidth);
    return ax;
  endfunction

  // ISSUE
  task automatic try_read();
    axi_ax_t ax;
    burst_t  burst;
    ax = random_burst(1'b0);
    lines_of(ax, burst.lines);
    if (!lines_free(burst.lines, 1'b0, int'(ax.id))) return;
    burst.ax    = ax;
    burst.beats = int'(ax.len) + 1;
    burst.sent  = 0;
    lock(burst.lines, 1'b0, 1);
    rd_q[int'(ax.id)].push_back(burst);
    ar_queue.push_back(ax);
    reads_left--;
    outstanding_reads++;
  endtask

  task automatic try_write();
    axi_ax_t ax;
    burst_t  burst;
    bit      dense;
    ax = random_burst(1'b1);
    lines_of(ax, burst.lines);
    if (!lines_free(burst.lines, 1'b1, int'(ax.id))) return;
    foreach (burst.lines[index]) write_id[burst.lines[index]] = int'(ax.id);
    burst.ax    = ax;
    burst.beats = int'(ax.len) + 1;
    burst.sent  = 0;
    accesses_of(ax, burst.accesses);
    burst.first_slot = next_slot;
    next_slot = (next_slot + burst.accesses.size()) % ia_fe_pkg::WriteSlots;
    lock(burst.lines, 1'b1, 1);
    // half of the WRAP revisit bursts set every strobe, so their lines can be full
    dense = (kind == KindFullLines) || (kind == KindLineReads) || (kind == KindWrapRevisit && $urandom_range(1) == 1);
    for (int beat = 0; beat < burst.beats; beat++) begin
      w_item_t item;
      longint  addr;
      longint  aligned;
      la_t     line;
      line_t   value;
      int      low;
      int      high;
      addr    = beat_addr(ax, beat);
      aligned = (addr >> ax.size) << ax.size;
      low     = int'(addr & 31);
      high    = int'((aligned & 31) + (longint'(1) << ax.size) - 1);
      item.data = {8{$urandom}};
      item.strb = '0;
      item.last = (beat == burst.beats - 1);
      for (int lane = low; lane <= high; lane++) begin
        if (dense || $urandom_range(9) < 8) item.strb[lane] = 1'b1;
      end
      // stray strobes outside the beat's lanes must be ignored
      if (kind == KindMixed && $urandom_range(19) == 0 && (low > 0 || high < 31)) begin
        for (int lane = 0; lane < 32; lane++) begin
          if (lane < low || lane > high) item.strb[lane] = 1'($urandom);
        end
      end
      line  = line_of(addr);
      value = ref_line(line);
      for (int lane = low; lane <= high; lane++) begin
        if (item.strb[lane]) begin
          value[(int'(addr[5]) * 32 + lane) * 8+:8] = item.data[lane*8+:8];
        end
      end
      ref_mem[line] = value;
      w_queue.push_back(item);
    end
    foreach (burst.lines[index]) begin
      recent.push_back(burst.lines[index]);
      if (recent.size() > 64) void'(recent.pop_front());
    end
    wr_q[int'(ax.id)].push_back(burst);
    aw_queue.push_back(ax);
    writes_left--;
    outstanding_writes++;
  endtask

  // R CHECK
  task automatic check_r(axi_r_t beat);
    burst_t burst;
    longint addr;
    la_t    line;
    int     half;
    logic [BeatBits-1:0] expected;
    line_t  whole;
    bit     poisoned;
    if (r_open && int'(beat.id) != r_id) begin
      tb_error($sformatf("port %0d: R beat of ID %0d inside a burst of ID %0d", PortId, beat.id,
                         r_id));
      return;
    end
    if (!rd_q.exists(int'(beat.id)) || rd_q[int'(beat.id)].size() == 0) begin
      tb_error($sformatf("port %0d: R beat of ID %0d with no read outstanding", PortId, beat.id));
      return;
    end
    if (!r_open) begin
      r_open = 1'b1;
      r_id   = int'(beat.id);
      r_beat = 0;
    end
    burst    = rd_q[r_id][0];
    addr     = beat_addr(burst.ax, r_beat);
    line     = line_of(addr);
    half     = int'(addr[5]);
    whole    = ref_line(line);
    expected = whole[half*BeatBits+:BeatBits];
    poisoned = half_poisoned(line, half);
    if (PortId == 0 && rob_double_armed && line == rob_double_line && half == rob_double_half) begin
      poisoned = 1'b1;
      rob_double_armed = 1'b0;
    end
    if (poisoned) slverr_beats++;
    if (beat.resp != (poisoned ? AxiRespSlvErr : AxiRespOkay)) begin
      tb_error($sformatf("port %0d ID %0d beat %0d line %h half %0d: resp %0d, expected %0d",
                         PortId, r_id, r_beat, line, half, beat.resp, poisoned ? 2 : 0));
    end
    if (!poisoned && beat.data != expected) begin
      tb_error($sformatf("port %0d ID %0d beat %0d addr %h: data %h, expected %h", PortId, r_id,
                         r_beat, addr, beat.data, expected));
    end
    if (beat.last != (r_beat == burst.beats - 1)) begin
      tb_error($sformatf("port %0d ID %0d beat %0d of %0d: last %0d", PortId, r_id, r_beat,
                         burst.beats, beat.last));
    end
    beats_checked++;
    r_beat++;
    if (r_beat == burst.beats || beat.last) begin
      lock(burst.lines, 1'b0, -1);
      void'(rd_q[r_id].pop_front());
      r_open = 1'b0;
      outstanding_reads--;
      bursts_read++;
    end
  endtask

  task automatic check_b(axi_b_t b);
    burst_t burst;
    if (!wr_q.exists(int'(b.id)) || wr_q[int'(b.id)].size() == 0) begin
      tb_error($sformatf("port %0d: B of ID %0d with no write outstanding", PortId, b.id));
      return;
    end
    burst = wr_q[int'(b.id)][0];
    if (burst.sent != burst.beats) begin
      tb_error($sformatf("port %0d: B of ID %0d before its %0d W beats were sent (%0d)", PortId,
                         b.id, burst.beats, burst.sent));
    end
    if (b.resp != AxiRespOkay) tb_error($sformatf("port %0d: B resp %0d", PortId, b.resp));
    check_slots(burst);
    lock(burst.lines, 1'b1, -1);
    void'(wr_q[int'(b.id)].pop_front());
    outstanding_writes--;
    bursts_written++;
  endtask

  // The burst's write slots must hold exactly its line accesses, so a line it
  // touches was written by one access and no access was added or lost.
  task automatic check_slots(burst_t burst);
    int expected[la_t];
    int seen[la_t];
    bit mismatch;
    la_t line;
    for (int index = 0; index < burst.accesses.size(); index++) begin
      int slot;
      slot = (burst.first_slot + index) % ia_fe_pkg::WriteSlots;
      if (!expected.exists(burst.accesses[index])) expected[burst.accesses[index]] = 0;
      expected[burst.accesses[index]]++;
      if (wslot_lines[PortId][slot].size() == 0) begin
        tb_error($sformatf("port %0d ID %0d: write slot %0d of the burst was not used", PortId,
                           burst.ax.id, slot));
        continue;
      end
      line = wslot_lines[PortId][slot].pop_front();
      if (!seen.exists(line)) seen[line] = 0;
      seen[line]++;
    end
    mismatch = (seen.num() != expected.num());
    foreach (expected[key]) begin
      if (!seen.exists(key) || seen[key] != expected[key]) mismatch = 1'b1;
    end
    if (mismatch) begin
      tb_error($sformatf("port %0d ID %0d %s burst at %h len %0d size %0d: line accesses %p, expected %p",
                         PortId, burst.ax.id, burst.ax.burst.name(), burst.ax.addr, burst.ax.len,
                         burst.ax.size, seen, expected));
    end
  endtask

  // W beats are counted against the burst whose AW came first.
  task automatic count_w();
    int id;
    id = int'(w_owner.id);
    if (!wr_q.exists(id)) return;
    for (int index = 0; index < wr_q[id].size(); index++) begin
      if (wr_q[id][index].sent < wr_q[id][index].beats && wr_q[id][index].ax == w_owner) begin
        wr_q[id][index].sent++;
        return;
      end
    end
  endtask

  // RESET
  // A reset drops every transaction. Lines with a write in flight may or may
  // not have been written, so the reference takes the slices' copy of them.
  bit  resync;
  la_t unsettled[$];

  task automatic drop_all();
    foreach (write_lock[line]) begin
      if (write_lock[line] != 0) unsettled.push_back(line);
    end
    write_lock.delete();
    read_lock.delete();
    rd_q.delete();
    wr_q.delete();
    ar_queue.delete();
    aw_queue.delete();
    w_queue.delete();
    w_order.delete();
    w_owner_left       = 0;
    next_slot          = 0;
    outstanding_reads  = 0;
    outstanding_writes = 0;
    reads_left         = 0;
    writes_left        = 0;
    r_open             = 1'b0;
    resync             = 1'b1;
  endtask

  task automatic sync_after_reset();
    foreach (unsettled[index]) ref_mem[unsettled[index]] = read_line(unsettled[index]);
    unsettled.delete();
    resync = 1'b0;
  endtask

  // DRIVER
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_o <= 1'b0;
      w_valid_o  <= 1'b0;
      ar_valid_o <= 1'b0;
      r_ready_o  <= 1'b0;
      b_ready_o  <= 1'b0;
      aw_o       <= '0;
      w_o        <= '0;
      ar_o       <= '0;
      drop_all();
    end else begin
      bit aw_busy;
      bit w_busy;
      bit ar_busy;
      if (resync) sync_after_reset();
      aw_busy = aw_valid_o;
      w_busy  = w_valid_o;
      ar_busy = ar_valid_o;

      // handshakes of the cycle that ends here
      if (ar_valid_o && ar_ready_i) ar_busy = 1'b0;
      if (aw_valid_o && aw_ready_i) aw_busy = 1'b0;
      if (w_valid_o && w_ready_i) begin
        w_busy = 1'b0;
        if (w_owner_left == 0) begin
          w_owner      = w_order.pop_front();
          w_owner_left = int'(w_owner.len) + 1;
        end
        count_w();
        w_owner_left--;
      end
      if (r_valid_i && r_ready_o) check_r(r_i);
      if (b_valid_i && b_ready_o) check_b(b_i);

      if (phase != phase_seen) load_settings();
      client_idle[PortId] = idle() && (phase == phase_seen);

      // new bursts
      if (reads_left > 0 && ar_queue.size() < 2 && $urandom_range(99) < issue_pct) try_read();
      if (writes_left > 0 && aw_queue.size() < 8 && w_queue.size() < 32 &&
          $urandom_range(99) < issue_pct) begin
        try_write();
      end

      // channel drivers
      if (!ar_busy && ar_queue.size() != 0 && $urandom_range(99) < issue_pct) begin
        ar_o    <= ar_queue.pop_front();
        ar_busy = 1'b1;
      end
      if (!aw_busy && aw_queue.size() != 0 && $urandom_range(99) < issue_pct) begin
        axi_ax_t ax;
        ax = aw_queue.pop_front();
        w_order.push_back(ax);
        aw_o    <= ax;
        aw_busy = 1'b1;
      end
      if (!w_busy && w_queue.size() != 0 && $urandom_range(99) < issue_pct) begin
        w_item_t item;
        item    = w_queue.pop_front();
        w_o     <= '{data: item.data, strb: item.strb, last: item.last};
        w_busy  = 1'b1;
      end
      ar_valid_o <= ar_busy;
      aw_valid_o <= aw_busy;
      w_valid_o  <= w_busy;
      r_ready_o  <= ($urandom_range(99) < r_ready_pct);
      b_ready_o  <= ($urandom_range(99) < b_ready_pct);
    end
  end

endmodule
