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
  output logic       [RobParity-1:0] rsp_blocked_o,

  // reorder buffer ECC events
  output logic err_corrected_o,
  output logic err_uncorrected_o
);

  `include "ia_assert.svh"

  localparam int unsigned LaBits = PaWidth - LineOffsetBits;
  localparam la_t LaMask = la_t'((64'(1) << LaBits) - 64'(1));

  // BURST QUEUE
  // Bursts are served in AR order. A macro holds the queue behind a two-entry
  // head in flops, and a burst arriving at an empty queue goes to the head.
  logic [ReadBurstBits:0] bq_write_q;  // ring pointers with a wrap bit
  logic [ReadBurstBits:0] bq_read_q;
  logic [ReadBurstBits:0] bq_count;  // entries in the macro
  logic bq_pending_q;  // macro read issued last cycle
  logic bq_read;
  logic bq_write;
  logic bq_bypass;
  rd_burst_t bq_in;
  rd_burst_t bq_rdata;
  logic head_in_valid;
  logic head_in_ready;
  rd_burst_t head_in;
  logic head_valid;
  logic head_pop;
  rd_burst_t head;
  logic [1:0] head_count;

  // SPLITTER
  logic sp_valid_q;
  addr_t sp_addr_q;
  burst_beats_t sp_left_q;
  logic [2:0] sp_size_q;
  axi_burst_e sp_burst_q;
  logic [7:0] sp_len_q;
  part_t sp_part_q;

  la_t sp_line;
  line_beats_t sp_beats;
  logic sp_last;
  part_t ar_part;
  logic sp_push;
  logic sp_done;
  logic ar_take;
  burst_beats_t ar_back_beats;

  // REORDER SLOTS
  logic [ReadSlots-1:0] slot_present_q;
  logic [SlotBits:0] alloc_q;  // ring pointers with a wrap bit
  logic [SlotBits:0] free_q;
  logic slots_full;

  // R STREAM
  rd_cursor_t cur_q;
  logic flight_q;  // buffer read issued last cycle
  logic r_valid_q;
  logic [AxiIdWidth-1:0] r_id_q;
  logic r_last_q;

  rd_cursor_t cur;
  rd_burst_t cur_burst;
  logic starting;
  logic src_sram;
  logic load_ok;
  logic sram_issue;
  slot_t rsp_slot;
  logic rsp_take;
  logic line_done;
  logic free_slot;
  logic free_wrap;
  logic keep_first;
  slot_t first_slot;
  logic cur_returns;
  burst_beats_t cur_back_beats;
  slot_t cur_wrap_lines;
  rd_cursor_t cur_next;

  logic [BeatBits-1:0] rob_data;
  logic rob_poison;
  logic rob_corrected;
  logic rob_uncorrected;
  logic hold_valid;
  logic hold_half;
  logic hold_parity;

  // AR ACCEPTANCE
  // A macro read due this cycle takes the port, so AR waits; the decision
  // uses registered state only. The queue needs no full check because every
  // queued burst but the newest holds a slot, which bounds the macro to
  // ReadSlots - 1 entries.
  assign bq_count = bq_write_q - bq_read_q;
  assign bq_read = (bq_count != '0) && (head_count + 2'(bq_pending_q) <= 2'd1);
  assign ar_ready_o = init_done_i && !bq_read && (!sp_valid_q || sp_done);
  assign ar_take = ar_valid_i && ar_ready_o;

  assign bq_in.id = ar_i.id;
  assign bq_in.offset = offset_t'(ar_i.addr);
  assign bq_in.size = ar_i.size;
  assign bq_in.burst = ar_i.burst;
  assign bq_in.len = ar_i.len;

  assign bq_bypass = ar_take && (bq_count == '0) && !bq_pending_q && head_in_ready;
  assign bq_write = ar_take && !bq_bypass;

  // BURST QUEUE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bq_write_q   <= '0;
      bq_read_q    <= '0;
      bq_pending_q <= 1'b0;
    end else begin
      bq_pending_q <= bq_read;
      if (bq_write) bq_write_q <= bq_write_q + 1'b1;
      if (bq_read) bq_read_q <= bq_read_q + 1'b1;
    end
  end

  ia_ram #(
    .Depth(ReadBursts),
    .Width($bits(rd_burst_t)),
    .Macro(1'b1)
  ) u_bursts (
    .clk_i  (clk_i),
    .ce_i   (bq_read || bq_write),
    .we_i   (bq_write),
    .addr_i (bq_write ? burst_idx_t'(bq_write_q) : burst_idx_t'(bq_read_q)),
    .wdata_i(bq_in),
    .rdata_o(bq_rdata)
  );

  assign head_in_valid = bq_pending_q || bq_bypass;
  assign head_in = bq_pending_q ? bq_rdata : bq_in;

  ia_fifo #(
    .Depth(2),
    .T    (rd_burst_t)
  ) u_head (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .clear_i    (1'b0),
    .in_valid_i (head_in_valid),
    .in_ready_o (head_in_ready),
    .in_data_i  (head_in),
    .out_valid_o(head_valid),
    .out_ready_i(head_pop),
    .out_data_o (head),
    .count_o    (head_count)
  );

  // LINE SPLIT
  assign sp_line = la_t'(sp_addr_q >> LineOffsetBits) & LaMask;
  assign sp_beats = line_beats(
      sp_addr_q[LineOffsetBits-1:0], sp_size_q, sp_burst_q, sp_len_q, sp_left_q
  );
  assign sp_last = (burst_beats_t'(sp_beats) == sp_left_q);
  assign ar_part = ar_i.user[UserDirectBit] ? ar_i.user[PartBits-1:0] :
                                             part_table_i[ar_i.user[QueueBits-1:0]];

  assign slots_full = (alloc_q[SlotBits-1:0] == free_q[SlotBits-1:0]) &&
                      (alloc_q[SlotBits] != free_q[SlotBits]);
  assign push_valid_o = sp_valid_q && !slots_full;
  assign push_slice_o = slice_of(sp_line);
  always_comb begin
    push_req_o      = '0;
    push_req_o.op   = OpRead;
    push_req_o.line = sp_line;
    push_req_o.part = sp_part_q;
    push_req_o.port = port_t'(PortId);
    push_req_o.tid  = tid_t'(alloc_q[SlotBits-1:0]);
  end

  // A WRAP container of several lines that starts inside a line ends back in
  // that line. Those last beats come from the first read of the line, so the
  // line is read once and the burst sees one version of it.
  assign ar_back_beats = back_beats(offset_t'(ar_i.addr), ar_i.size, ar_i.burst, ar_i.len);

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
      sp_part_q  <= '0;
    end else if (ar_take) begin
      sp_valid_q <= 1'b1;
      sp_addr_q  <= ar_i.addr;
      sp_left_q  <= burst_beats_t'(ar_i.len) + 1'b1 - ar_back_beats;
      sp_size_q  <= ar_i.size;
      sp_burst_q <= ar_i.burst;
      sp_len_q   <= ar_i.len;
      sp_part_q  <= ar_part;
    end else if (sp_push) begin
      sp_valid_q <= !sp_last;
      sp_addr_q  <= next_line(sp_addr_q, sp_size_q, sp_burst_q, sp_len_q);
      sp_left_q  <= sp_left_q - burst_beats_t'(sp_beats);
    end
  end

  // R STREAM SOURCE
  // An idle cursor starts the head burst at its own slot, which the splitter
  // gives the first line of that burst. A burst longer than the buffer
  // streams through it because its lines free their slots in order.
  function automatic rd_cursor_t start_cursor(slot_t slot, rd_burst_t burst);
    rd_cursor_t start;
    logic       unused_id;
    unused_id = ^burst.id;
    start.active = 1'b1;
    start.slot = slot;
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
    if (cursor.line_left == line_beats_t'(1)) begin
      next.slot      = cursor.slot + 1'b1;
      next.line_left = line_beats(next.offset, size, burst, len, next.burst_left);
    end else begin
      next.line_left = cursor.line_left - 1'b1;
    end
    if (cursor.burst_left == burst_beats_t'(1)) next.active = 1'b0;
    return next;
  endfunction

  // The burst under the cursor stays at the head of the queue until its last
  // beat is read, and the entry behind it lets the next one start at once.
  assign starting  = !cur_q.active && head_valid;
  assign cur       = starting ? start_cursor(cur_q.slot, head) : cur_q;
  assign cur_burst = head;

  // RETURN TO THE FIRST LINE
  // A burst that ends in its first line keeps every slot it reads until its
  // last beat, so the ring's next slot to free is its first line. The cursor
  // goes back there for the last beats and then on past the burst's lines.
  assign first_slot     = free_q[SlotBits-1:0];
  assign cur_back_beats = back_beats(cur_burst.offset, cur_burst.size, cur_burst.burst, cur_burst.len);
  assign cur_returns    = (cur_back_beats != '0);
  assign cur_wrap_lines = slot_t'(wrap_mask(cur_burst.len, cur_burst.size) >> LineOffsetBits) + 1'b1;

  always_comb begin
    cur_next = advance(cur, cur_burst.size, cur_burst.burst, cur_burst.len);
    if (cur_returns && (cur.line_left == line_beats_t'(1))) begin
      if (cur.burst_left == burst_beats_t'(1)) begin
        cur_next.slot = first_slot + cur_wrap_lines;
      end else if (cur_next.burst_left == cur_back_beats) begin
        cur_next.slot = first_slot;
      end
    end
  end

  // A read from the buffer keeps off the bank of the held half.
  assign src_sram = (cur_q.active || starting) && slot_present_q[cur.slot] &&
                    !(hold_valid && hold_parity == cur.slot[0] &&
                      hold_half == cur.offset[LineOffsetBits-1]);

  assign rsp_slot = slot_t'(rsp_i.tid);

  // R ISSUE
  // The buffer's read data is the R beat. The macro output holds until the
  // next read, so a read is issued only when the beat shown is taken.
  assign load_ok = !r_valid_q || r_ready_i;
  assign sram_issue = src_sram && load_ok;
  assign head_pop = sram_issue && (cur.burst_left == burst_beats_t'(1));

  // A line is refused when a due buffer read and the held half take both of
  // its banks. A read due but not issued still counts, so the ready toward
  // the slices does not depend on RREADY. A half is held only by a line
  // taken in the cycle before, and a refused line is not taken, so a parity
  // is never refused in two cycles in a row and the reads need not yield.
  always_comb begin
    for (int unsigned parity = 0; parity < RobParity; parity++) begin
      rsp_blocked_o[parity] = src_sram && (cur.slot[0] == parity[0]) && hold_valid &&
                              (hold_parity == parity[0]);
    end
  end

  assign rsp_take = rsp_valid_i && !rsp_blocked_o[rsp_slot[0]];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_q    <= '0;
      flight_q <= 1'b0;
    end else begin
      if (sram_issue) cur_q <= cur_next;
      flight_q <= sram_issue;
    end
  end

  // STORAGE
  ia_fe_rob u_rob (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .wr_valid_i      (rsp_take),
    .wr_slot_i       (rsp_slot),
    .wr_data_i       (rsp_i.data),
    .wr_poison_i     (rsp_i.poison),
    .hold_valid_o    (hold_valid),
    .hold_half_o     (hold_half),
    .hold_parity_o   (hold_parity),
    .rd_valid_i      (sram_issue),
    .rd_slot_i       (cur.slot),
    .rd_half_i       (cur.offset[LineOffsetBits-1]),
    .rd_data_o       (rob_data),
    .rd_poison_o     (rob_poison),
    .rd_corrected_o  (rob_corrected),
    .rd_uncorrected_o(rob_uncorrected)
  );

  // R BEAT
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q <= 1'b0;
      r_id_q    <= '0;
      r_last_q  <= 1'b0;
    end else if (sram_issue) begin
      r_valid_q <= 1'b1;
      r_id_q    <= cur_burst.id;
      r_last_q  <= (cur.burst_left == burst_beats_t'(1));
    end else if (r_ready_i) begin
      r_valid_q <= 1'b0;
    end
  end

  assign r_valid_o = r_valid_q;
  assign r_o.id    = r_id_q;
  assign r_o.data  = rob_data;
  assign r_o.resp  = rob_poison ? AxiRespSlvErr : AxiRespOkay;
  assign r_o.last  = r_last_q;

  // BUFFER ERRORS
  // Logged in the first cycle a beat is shown, however long R stalls.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_corrected_o   <= 1'b0;
      err_uncorrected_o <= 1'b0;
    end else begin
      err_corrected_o   <= flight_q && rob_corrected && !rob_uncorrected;
      err_uncorrected_o <= flight_q && rob_uncorrected;
    end
  end

  // A slot is freed when its last beat is read, since the read data then
  // holds through later writes of the bank. A burst that returns to its
  // first line frees all of its slots with its last beat.
  assign line_done  = sram_issue && (cur.line_left == line_beats_t'(1));
  assign keep_first = cur_returns && (cur.burst_left != burst_beats_t'(1));
  assign free_slot  = line_done && !cur_returns;
  assign free_wrap  = line_done && cur_returns && (cur.burst_left == burst_beats_t'(1));

  // SLOT STATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_present_q <= '0;
      alloc_q        <= '0;
      free_q         <= '0;
    end else begin
      if (sp_push) alloc_q <= alloc_q + 1'b1;
      // A held half is written the next cycle; until then reads keep off its bank.
      if (rsp_take) slot_present_q[rsp_slot] <= 1'b1;
      if (line_done && !(keep_first && (cur.slot == first_slot))) slot_present_q[cur.slot] <= 1'b0;
      if (free_slot) free_q <= free_q + 1'b1;
      if (free_wrap) free_q <= free_q + (SlotBits + 1)'(cur_wrap_lines);
    end
  end

  // AR attributes without effect and the port field of a response
  logic unused_fields;
  assign unused_fields = ^{ar_i.lock, ar_i.cache, ar_i.prot, ar_i.qos, rsp_i.port};

  // ASSERTIONS
  `IA_ASSERT_HANDSHAKE(RHandshake, r_valid_o, r_ready_i, r_o)
  `IA_ASSERT_HANDSHAKE(PushHandshake, push_valid_o, push_ready_i, push_req_o)
  `IA_ASSERT(ResponseToBusySlot,
             rsp_take |-> (SlotBits + 1)'(slot_t'(rsp_slot - free_q[SlotBits-1:0])) <
                          (alloc_q - free_q))
  `IA_ASSERT(ResponseToAbsentSlot, rsp_take |-> !slot_present_q[rsp_slot])
  `IA_ASSERT(ReadOfPresentSlot, sram_issue |-> slot_present_q[cur.slot])
  `IA_ASSERT(FreeInRingOrder, free_slot |-> cur.slot == free_q[SlotBits-1:0])
  `IA_ASSERT(FreeOfAllocatedSlot, free_slot |-> alloc_q != free_q)
  `IA_ASSERT(ReturnEndsInFirstLine, free_wrap |-> cur.slot == first_slot)
  `IA_ASSERT(ReturnFreesAllocatedSlots,
             free_wrap |-> (SlotBits + 1)'(cur_wrap_lines) <= (alloc_q - free_q))
  `IA_ASSERT(BurstEndsLine,
             sram_issue && cur.burst_left == burst_beats_t'(1) |-> cur.line_left == line_beats_t'(1))
  `IA_ASSERT(NoReadyInInit, !init_done_i |-> !ar_ready_o)
  `IA_ASSERT(NoReadWhileStalled, r_valid_q && !r_ready_i |-> !sram_issue)
  `IA_ASSERT(HoldOnlyAfterTake, !rsp_take |=> !hold_valid)
  `IA_ASSERT(SplitLineBeats, sp_valid_q |-> sp_beats != '0)
  `IA_ASSERT(QueueHasRoom, bq_write |-> bq_count < (ReadBurstBits + 1)'(ReadBursts))
  `IA_ASSERT(HeadHasRoom, head_in_valid |-> head_in_ready)
  `IA_ASSERT(OneMacroAccess, !(bq_read && bq_write))
  `IA_ASSERT_KNOWN(RValidKnown, r_valid_o)
  `IA_ASSERT_KNOWN(PushValidKnown, push_valid_o)
  `IA_COVER(RStalled, r_valid_q && !r_ready_i && src_sram)
  `IA_COVER(CorrectedBeat, flight_q && rob_corrected)
  `IA_COVER(QueueAtSlotLimit, bq_count == (ReadBurstBits + 1)'(ReadSlots - 1))
  `IA_COVER(ArWaitsForRead, ar_valid_i && bq_read)

endmodule
