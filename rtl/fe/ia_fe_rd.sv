// Read side of a client port: AR bursts split into line requests, reorder slots and the R stream.
module ia_fe_rd
  import ia_llc_pkg::*;
  import ia_fe_pkg::*;
#(
  parameter int unsigned PortId  = 0,
  parameter int unsigned PaWidth = FullPaWidth
) (
  input logic                               clk_i,
  input logic                               rst_ni,
  input logic                               init_done_i,
  input logic [NumQueues-1:0][PartBits-1:0] part_table_i,

  // client AR and R
  input  logic    ar_valid_i,
  output logic    ar_ready_o,
  input  axi_ax_t ar_i,
  output logic    r_valid_o,
  input  logic    r_ready_i,
  output axi_r_t  r_o,

  // line requests toward the output queues
  output logic       push_valid_o,
  input  logic       push_ready_i,
  output slice_t     push_slice_o,
  output slice_req_t push_req_o,

  // responses from the crossbar; a blocked parity refuses the line this cycle
  input  logic                       rsp_valid_i,
  input  slice_rsp_t                 rsp_i,
  output logic       [RobParity-1:0] rsp_blocked_o
);

  `include "ia_assert.svh"

  localparam int unsigned LaBits = PaWidth - LineOffsetBits;
  localparam la_t LaMask = la_t'((64'(1) << LaBits) - 64'(1));

  // BURST TABLE
  logic [ReadBursts-1:0] bt_valid_q;
  logic [ReadBursts-1:0] bt_started_q;  // R stream has taken it
  logic [ReadBursts-1:0] bt_split_q;  // every line has a slot
  logic [ReadBursts-1:0] bt_placed_q;  // first slot known
  logic [ReadBursts-1:0][ReadBursts-1:0] bt_deps_q;  // older bursts of the same ID
  rd_burst_t [ReadBursts-1:0] bt_q;
  logic [ReadBurstBits:0] bt_head_q;  // index with a wrap bit
  logic [ReadBurstBits:0] bt_tail_q;
  burst_idx_t bt_head;
  burst_idx_t bt_tail;
  logic bt_full;

  // SPLITTER
  logic sp_valid_q;
  addr_t sp_addr_q;
  burst_beats_t sp_left_q;
  logic [2:0] sp_size_q;
  axi_burst_e sp_burst_q;
  logic [7:0] sp_len_q;
  logic [AxiUserWidth-1:0] sp_user_q;
  burst_idx_t sp_entry_q;
  logic sp_first_q;

  la_t sp_line;
  line_beats_t sp_beats;
  logic sp_last;
  part_t sp_part;
  logic sp_push;
  logic sp_done;
  logic ar_take;

  // REORDER SLOTS
  logic [RobLines-1:0] slot_busy_q;
  logic [RobLines-1:0] slot_present_q;
  slot_t alloc_q;

  // R STREAM
  rd_cursor_t cur_q;
  rd_cursor_t flight_cur_q;
  logic flight_q;
  logic r_valid_q;
  axi_r_t r_q;
  logic [RobParity-1:0] starve_q;  // reads of this parity yield for a cycle
  logic [RobParity-1:0] refused_q;  // a line of this parity was refused last cycle

  logic [ReadBursts-1:0] cand_base;
  logic [ReadBursts-1:0] cand_sram;
  logic [ReadBursts-1:0] cand_bypass;
  burst_idx_t pick_sram;
  burst_idx_t pick_bypass;
  rd_cursor_t cur;
  rd_burst_t cur_burst;
  logic src_sram;
  logic src_bypass;
  logic load_ok;
  logic landing_ok;
  logic rollback;
  logic sram_issue;
  logic bypass_issue;
  slot_t rsp_slot;
  logic rsp_take;
  rd_cursor_t done_cur;
  logic done_valid;
  logic free_slot;
  logic retire;

  logic [BeatBits-1:0] rob_data;
  logic rob_poison;
  logic rob_corrected;
  logic hold_valid;
  logic hold_half;
  logic hold_parity;
  logic hold_bank;  // the held half's bank is the one cur wants

  // AR ACCEPTANCE
  // Bursts retire out of order. The head moves over retired entries one per
  // cycle, and a new burst takes the tail only when the table is not full.
  assign bt_head = burst_idx_t'(bt_head_q);
  assign bt_tail = burst_idx_t'(bt_tail_q);
  assign bt_full = (bt_head == bt_tail) && (bt_head_q[ReadBurstBits] != bt_tail_q[ReadBurstBits]);
  assign ar_ready_o = init_done_i && !bt_full && (!sp_valid_q || sp_done);
  assign ar_take = ar_valid_i && ar_ready_o;

  // LINE SPLIT
  assign sp_line = la_t'(sp_addr_q >> LineOffsetBits) & LaMask;
  assign sp_beats = line_beats(
      sp_addr_q[LineOffsetBits-1:0], sp_size_q, sp_burst_q, sp_len_q, sp_left_q
  );
  assign sp_last = (burst_beats_t'(sp_beats) == sp_left_q);
  assign sp_part  = sp_user_q[UserDirectBit] ? sp_user_q[PartBits-1:0] :
                                               part_table_i[sp_user_q[QueueBits-1:0]];

  assign push_valid_o = sp_valid_q && !slot_busy_q[alloc_q];
  assign push_slice_o = slice_of(sp_line);
  always_comb begin
    push_req_o      = '0;
    push_req_o.op   = OpRead;
    push_req_o.line = sp_line;
    push_req_o.part = sp_part;
    push_req_o.port = port_t'(PortId);
    push_req_o.tid  = tid_t'(alloc_q);
  end

  assign sp_push = push_valid_o && push_ready_i;
  assign sp_done = sp_push && sp_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sp_valid_q <= 1'b0;
      sp_addr_q  <= '0;
      sp_left_q  <= '0;
      sp_size_q  <= '0;
      sp_burst_q <= AxiBurstIncr;
      sp_len_q   <= '0;
      sp_user_q  <= '0;
      sp_entry_q <= '0;
      sp_first_q <= 1'b0;
    end else if (ar_take) begin
      sp_valid_q <= 1'b1;
      sp_addr_q  <= ar_i.addr;
      sp_left_q  <= burst_beats_t'(ar_i.len) + 1'b1;
      sp_size_q  <= ar_i.size;
      sp_burst_q <= ar_i.burst;
      sp_len_q   <= ar_i.len;
      sp_user_q  <= ar_i.user;
      sp_entry_q <= bt_tail;
      sp_first_q <= 1'b1;
    end else if (sp_push) begin
      sp_valid_q <= !sp_last;
      sp_addr_q  <= next_line(sp_addr_q, sp_size_q, sp_burst_q, sp_len_q);
      sp_left_q  <= sp_left_q - burst_beats_t'(sp_beats);
      sp_first_q <= 1'b0;
    end
  end

  // R STREAM SOURCE
  // A burst may start once its same-ID predecessors have issued their last
  // beat and every line has a slot. The oldest burst may start early, which lets a burst longer
  // than the buffer stream through it without holding R against its own slots.
  always_comb begin
    for (int unsigned entry = 0; entry < ReadBursts; entry++) begin
      cand_base[entry] = bt_valid_q[entry] && !bt_started_q[entry] && bt_placed_q[entry] &&
                         (bt_deps_q[entry] == '0) &&
                         (bt_split_q[entry] || burst_idx_t'(entry) == bt_head);
      cand_sram[entry] = cand_base[entry] && slot_present_q[bt_q[entry].first_slot] &&
                         !starve_q[bt_q[entry].first_slot[0]];
      cand_bypass[entry] = cand_base[entry] && rsp_valid_i && (rsp_slot == bt_q[entry].first_slot);
    end
  end

  assign rsp_slot = slot_t'(rsp_i.tid);

  // oldest first
  always_comb begin
    pick_sram   = '0;
    pick_bypass = '0;
    for (int unsigned step = ReadBursts; step > 0; step--) begin
      if (cand_sram[burst_idx_t'(bt_head+burst_idx_t'(step-1))]) begin
        pick_sram = burst_idx_t'(bt_head + burst_idx_t'(step - 1));
      end
      if (cand_bypass[burst_idx_t'(bt_head+burst_idx_t'(step-1))]) begin
        pick_bypass = burst_idx_t'(bt_head + burst_idx_t'(step - 1));
      end
    end
  end

  function automatic rd_cursor_t start_cursor(burst_idx_t entry, rd_burst_t burst);
    rd_cursor_t start;
    logic       unused_id;
    unused_id = ^burst.id;
    start.active = 1'b1;
    start.entry = entry;
    start.slot = burst.first_slot;
    start.offset = burst.offset;
    start.burst_left = burst_beats_t'(burst.len) + 1'b1;
    start.line_left =
        line_beats(burst.offset, burst.size, burst.burst, burst.len, start.burst_left);
    return start;
  endfunction

  function automatic rd_cursor_t advance(rd_cursor_t cursor, logic [2:0] size, axi_burst_e burst,
                                         logic [7:0] len);
    rd_cursor_t next;
    next            = cursor;
    next.burst_left = cursor.burst_left - 1'b1;
    next.offset     = offset_t'(next_beat(addr_t'(cursor.offset), size, burst, len));
    if (cursor.burst_left == burst_beats_t'(1)) begin
      next.active = 1'b0;
    end else if (cursor.line_left == line_beats_t'(1)) begin
      next.slot      = cursor.slot + 1'b1;
      next.line_left = line_beats(next.offset, size, burst, len, next.burst_left);
    end else begin
      next.line_left = cursor.line_left - 1'b1;
    end
    return next;
  endfunction

  // A start from the buffer may meet the held half's bank; it then waits a cycle.
  always_comb begin
    cur        = cur_q;
    src_sram   = 1'b0;
    src_bypass = 1'b0;
    if (cur_q.active) begin
      src_sram   = slot_present_q[cur_q.slot] && !starve_q[cur_q.slot[0]] &&
                   !(hold_valid && hold_parity == cur_q.slot[0] &&
                     hold_half == cur_q.offset[LineOffsetBits-1]);
      src_bypass = !slot_present_q[cur_q.slot] && rsp_valid_i && (rsp_slot == cur_q.slot);
    end else if (cand_sram != '0) begin
      cur      = start_cursor(pick_sram, bt_q[pick_sram]);
      src_sram = !hold_bank;
    end else if (cand_bypass != '0) begin
      cur        = start_cursor(pick_bypass, bt_q[pick_bypass]);
      src_bypass = 1'b1;
    end
  end

  assign cur_burst = bt_q[cur.entry];
  assign hold_bank = hold_valid && (hold_parity == bt_q[pick_sram].first_slot[0]) &&
                     (hold_half == bt_q[pick_sram].offset[LineOffsetBits-1]);

  // R ISSUE
  // A buffer read lands in the R register the next cycle. It is issued while
  // the register drains, and a landing that finds the register still full is
  // dropped and the cursor rewound, so one beat register serves the stream.
  assign load_ok = !r_valid_q || r_ready_i;
  assign landing_ok = flight_q && load_ok;
  assign rollback = flight_q && !load_ok;
  assign sram_issue = src_sram && load_ok;
  assign bypass_issue = src_bypass && load_ok && !flight_q;

  // A line is refused when a due buffer read and the held half take both of
  // its banks. A read due but not issued still counts, so the ready toward
  // the slices does not depend on RREADY.
  always_comb begin
    for (int unsigned parity = 0; parity < RobParity; parity++) begin
      rsp_blocked_o[parity] = src_sram && (cur.slot[0] == parity[0]) && hold_valid &&
                              (hold_parity == parity[0]);
    end
  end

  assign rsp_take = rsp_valid_i && !rsp_blocked_o[rsp_slot[0]];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_q        <= '0;
      flight_cur_q <= '0;
      flight_q     <= 1'b0;
      starve_q     <= '0;
      refused_q    <= '0;
    end else begin
      if (rollback) begin
        cur_q <= flight_cur_q;
      end else if (sram_issue || bypass_issue) begin
        cur_q <= advance(cur, cur_burst.size, cur_burst.burst, cur_burst.len);
      end
      flight_q <= sram_issue;
      if (sram_issue) flight_cur_q <= cur;
      // A line refused twice in a row makes the reads yield once. A full-size
      // stream leaves a parity within two beats, so this rarely costs a beat.
      for (int unsigned parity = 0; parity < RobParity; parity++) begin
        refused_q[parity] <= rsp_valid_i && rsp_blocked_o[parity] && (rsp_slot[0] == parity[0]);
        starve_q[parity]  <= rsp_valid_i && rsp_blocked_o[parity] && (rsp_slot[0] == parity[0]) &&
                             refused_q[parity];
      end
    end
  end

  // STORAGE
  ia_fe_rob u_rob (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .wr_valid_i    (rsp_take),
    .wr_slot_i     (rsp_slot),
    .wr_data_i     (rsp_i.data),
    .wr_poison_i   (rsp_i.poison),
    .hold_valid_o  (hold_valid),
    .hold_half_o   (hold_half),
    .hold_parity_o (hold_parity),
    .rd_valid_i    (sram_issue),
    .rd_slot_i     (cur.slot),
    .rd_half_i     (cur.offset[LineOffsetBits-1]),
    .rd_data_o     (rob_data),
    .rd_poison_o   (rob_poison),
    .rd_corrected_o(rob_corrected)
  );

  // R REGISTER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q <= 1'b0;
      r_q       <= '0;
    end else if (landing_ok) begin
      r_valid_q <= 1'b1;
      r_q.id    <= bt_q[flight_cur_q.entry].id;
      r_q.data  <= rob_data;
      r_q.resp  <= rob_poison ? AxiRespSlvErr : AxiRespOkay;
      r_q.last  <= (flight_cur_q.burst_left == burst_beats_t'(1));
    end else if (bypass_issue) begin
      r_valid_q <= 1'b1;
      r_q.id <= cur_burst.id;
      r_q.data  <= cur.offset[LineOffsetBits-1] ? rsp_i.data[LineBits-1:BeatBits] :
                                                  rsp_i.data[BeatBits-1:0];
      r_q.resp <= rsp_i.poison[cur.offset[LineOffsetBits-1]] ? AxiRespSlvErr : AxiRespOkay;
      r_q.last <= (cur.burst_left == burst_beats_t'(1));
    end else if (r_ready_i) begin
      r_valid_q <= 1'b0;
    end
  end

  assign r_valid_o  = r_valid_q;
  assign r_o        = r_q;

  // BEAT RETIREMENT
  assign done_valid = landing_ok || bypass_issue;
  assign done_cur   = landing_ok ? flight_cur_q : cur;
  assign free_slot  = done_valid && (done_cur.line_left == line_beats_t'(1));
  assign retire     = done_valid && (done_cur.burst_left == burst_beats_t'(1));

  // SLOT STATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_busy_q    <= '0;
      slot_present_q <= '0;
      alloc_q        <= '0;
    end else begin
      if (sp_push) begin
        slot_busy_q[alloc_q] <= 1'b1;
        alloc_q              <= alloc_q + 1'b1;
      end
      // A held half is written the next cycle; until then reads keep off its bank.
      if (rsp_take) slot_present_q[rsp_slot] <= 1'b1;
      if (free_slot) begin
        slot_busy_q[done_cur.slot]    <= 1'b0;
        slot_present_q[done_cur.slot] <= 1'b0;
      end
    end
  end

  // BURST TABLE UPDATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bt_valid_q   <= '0;
      bt_started_q <= '0;
      bt_split_q   <= '0;
      bt_placed_q  <= '0;
      bt_deps_q    <= '0;
      bt_head_q    <= '0;
      bt_tail_q    <= '0;
    end else begin
      if (sp_push && sp_first_q) bt_placed_q[sp_entry_q] <= 1'b1;
      if (sp_done) bt_split_q[sp_entry_q] <= 1'b1;
      if ((sram_issue || bypass_issue) && !cur_q.active) bt_started_q[cur.entry] <= 1'b1;

      // R keeps issue order, so a burst whose last beat is issued no longer
      // holds back its same-ID successor. A landing rewound meanwhile is
      // reissued before any other burst can start.
      if ((sram_issue || bypass_issue) && cur.burst_left == burst_beats_t'(1)) begin
        for (int unsigned entry = 0; entry < ReadBursts; entry++) begin
          bt_deps_q[entry][cur.entry] <= 1'b0;
        end
      end
      if (retire) begin
        bt_valid_q[done_cur.entry] <= 1'b0;
        for (int unsigned entry = 0; entry < ReadBursts; entry++) begin
          bt_deps_q[entry][done_cur.entry] <= 1'b0;
        end
      end

      if (ar_take) begin
        bt_valid_q[bt_tail]   <= 1'b1;
        bt_started_q[bt_tail] <= 1'b0;
        bt_split_q[bt_tail]   <= 1'b0;
        bt_placed_q[bt_tail]  <= 1'b0;
        for (int unsigned entry = 0; entry < ReadBursts; entry++) begin
          bt_deps_q[bt_tail][entry] <= bt_valid_q[entry] && (bt_q[entry].id == ar_i.id) &&
                                       !(retire && done_cur.entry == burst_idx_t'(entry));
        end
        bt_tail_q <= bt_tail_q + 1'b1;
      end

      if (!bt_valid_q[bt_head] && bt_head_q != bt_tail_q) bt_head_q <= bt_head_q + 1'b1;
    end
  end

  // Payload is qualified by bt_valid_q.
  always_ff @(posedge clk_i) begin
    if (ar_take) begin
      bt_q[bt_tail].id     <= ar_i.id;
      bt_q[bt_tail].offset <= offset_t'(ar_i.addr);
      bt_q[bt_tail].size   <= ar_i.size;
      bt_q[bt_tail].burst  <= ar_i.burst;
      bt_q[bt_tail].len    <= ar_i.len;
    end
    if (sp_push && sp_first_q) bt_q[sp_entry_q].first_slot <= alloc_q;
  end

  // AR attributes without effect, the port field of a response and the cursor
  // fields a retiring beat does not need
  logic unused_fields;
  assign unused_fields = ^{ar_i.lock, ar_i.cache, ar_i.prot, ar_i.qos, rsp_i.port,
                           done_cur.active, done_cur.offset, rob_corrected, cur_burst.offset,
                           cur_burst.first_slot};

  // ASSERTIONS
  `IA_ASSERT_HANDSHAKE(RHandshake, r_valid_o, r_ready_i, r_o)
  `IA_ASSERT_HANDSHAKE(PushHandshake, push_valid_o, push_ready_i, push_req_o)
  `IA_ASSERT(ResponseToBusySlot, rsp_take |-> slot_busy_q[rsp_slot] && !slot_present_q[rsp_slot])
  `IA_ASSERT(ReadOfPresentSlot, sram_issue |-> slot_present_q[cur.slot])
  `IA_ASSERT(FreeOfBusySlot, free_slot |-> slot_busy_q[done_cur.slot])
  `IA_ASSERT(RetireOfValidBurst, retire |-> bt_valid_q[done_cur.entry])
  `IA_ASSERT(NoReadyInInit, !init_done_i |-> !ar_ready_o)
  `IA_ASSERT(OneSourcePerCycle, !(sram_issue && bypass_issue))
  `IA_ASSERT(SplitLineBeats, sp_valid_q |-> sp_beats != '0)
  `IA_ASSERT(TailEntryFree, ar_take |-> !bt_valid_q[bt_tail])
  `IA_ASSERT_KNOWN(RValidKnown, r_valid_o)
  `IA_ASSERT_KNOWN(PushValidKnown, push_valid_o)
  `IA_COVER(StartByBypass, bypass_issue && !cur_q.active)
  `IA_COVER(LandingDropped, rollback)
  `IA_COVER(ParityStarved, starve_q != '0)
  `IA_COVER(CorrectedBeat, landing_ok && rob_corrected)

endmodule
