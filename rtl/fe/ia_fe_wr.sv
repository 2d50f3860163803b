// Write side of a client port: W assembly, write-data beats, line requests and B.
module ia_fe_wr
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

  // client AW, W and B
  input  logic    aw_valid_i,
  output logic    aw_ready_o,
  input  axi_ax_t aw_i,
  input  logic    w_valid_i,
  output logic    w_ready_o,
  input  axi_w_t  w_i,
  output logic    b_valid_o,
  input  logic    b_ready_i,
  output axi_b_t  b_o,

  // write-data beats toward the crossbar
  output logic      wd_valid_o,
  input  logic      wd_ready_i,
  output slice_t    wd_slice_o,
  output wd_beat_t  wd_o,
  output wd_ctl_t   wd_ctl_o,
  input  pool_idx_t wd_entry_i,

  // line requests toward the output queues
  output logic       push_valid_o,
  input  logic       push_ready_i,
  output slice_t     push_slice_o,
  output slice_req_t push_req_o,

  // acks from the crossbar, always taken
  input logic       ack_valid_i,
  input slice_ack_t ack_i
);

  `include "ia_assert.svh"

  localparam int unsigned LaBits = PaWidth - LineOffsetBits;
  localparam la_t LaMask = la_t'((64'(1) << LaBits) - 64'(1));
  localparam int unsigned BDepth = 16;  // bursts awaiting B
  localparam int unsigned BIdxBits = $clog2(BDepth);
  localparam logic StashPort = (PortId < NumStashPorts);
  localparam int unsigned BeatOffsetBits = $clog2(BeatBytes);

  typedef logic [WriteSlotBits:0] wptr_t;  // write slot ring pointer with wrap bit

  // AW QUEUE
  typedef struct packed {
    logic [AxiIdWidth-1:0] id;
    addr_t                 addr;
    logic [7:0]            len;
    logic [2:0]            size;
    axi_burst_e            burst;
    part_t                 part;
    logic                  stash;
  } aw_entry_t;

  aw_entry_t aw_in;
  aw_entry_t aw_head;
  logic aw_head_valid;
  logic aw_pop;
  logic aw_in_ready;

  // BURST STEPPER
  logic ws_valid_q;
  addr_t ws_addr_q;
  burst_beats_t ws_left_q;
  logic [2:0] ws_size_q;
  axi_burst_e ws_burst_q;
  logic [7:0] ws_len_q;
  part_t ws_part_q;
  logic ws_stash_q;
  logic ws_return_q;  // WRAP burst that comes back to its start line
  offset_t ws_return_left_q;  // beats left when it comes back
  logic ws_first_visit_q;  // still in the first visit of its start line
  la_t ws_line;
  logic ws_half;
  logic ws_last;

  // ASSEMBLY REGISTER
  logic asm_valid_q;
  logic [BeatBits-1:0] asm_data_q;
  logic [BeatBytes-1:0] asm_strb_q;
  la_t asm_line_q;
  logic asm_half_q;
  logic asm_second_q;  // second half of its line
  logic asm_revisit_q;  // rest of the first half, merged into its pool row
  logic asm_end_q;  // holds the last beat of its burst
  logic asm_same_half_q;  // next W beat falls in this half
  logic asm_other_half_q;  // next W beat falls in the other half of this line
  slice_t asm_slice_q;
  logic asm_parkable_q;  // belongs to the first visit of a line the burst comes back to
  logic asm_park_q;  // ends that first visit
  logic asm_resume_q;  // first beat of the return
  part_t asm_part_q;
  logic asm_stash_q;

  // LINE ON ITS LANE
  la_t open_line_q;
  part_t open_part_q;
  logic open_stash_q;
  logic open_full_q;  // first half had every strobe set
  logic open_top_q;  // first half strobes run from open_low_q to the top
  logic [BeatOffsetBits-1:0] open_low_q;  // lowest strobe of the first half
  logic open_end_q;
  logic open_half_q;  // half sent first
  pool_idx_t open_entry_q;
  slice_t open_slice_q;

  // PARKED LINE
  // The open state of a line left open on its lane until the burst returns
  logic park_valid_q;
  logic park_full_q;
  logic park_top_q;
  logic [BeatOffsetBits-1:0] park_low_q;
  logic park_half_q;
  pool_idx_t park_entry_q;
  logic park_second_q;  // the return starts with the other half
  logic resume_take;
  logic await_second_q;  // first half sent, second still to come
  logic await_revisit_q;  // second half sent, first half to be finished
  logic zero_owed_q;  // untouched second half still to send

  // LINE REQUEST REGISTER
  logic wreq_valid_q;
  slice_req_t wreq_q;

  // WRITE SLOTS AND B
  wptr_t walloc_q;
  wptr_t wretire_q;
  logic [WriteSlots-1:0] wout_q;
  logic [BDepth-1:0] bq_done_q;
  logic [BDepth-1:0][AxiIdWidth-1:0] bq_id_q;
  wptr_t [BDepth-1:0] bq_end_q;
  logic [BIdxBits-1:0] bq_head_q;
  logic [BIdxBits-1:0] bq_tail_q;
  logic [BIdxBits-1:0] bq_issue_q;
  logic [BIdxBits:0] bq_count_q;

  addr_t ws_next_addr;
  logic next_same_line;
  logic merge_next;
  logic continue_next;
  logic revisit_next;
  logic asm_first;
  logic asm_last;
  logic asm_sendable;
  logic line_close;  // the beat sent ends a line
  logic wd_take;
  logic asm_sent;
  logic zero_sent;
  logic w_take;
  logic ws_load;
  logic ws_finish;
  logic slots_free;
  logic wreq_load;
  logic wreq_full;
  logic wreq_end;
  logic [BeatBytes-1:0] w_strb;
  logic [BeatOffsetBits-1:0] asm_low;
  logic asm_top;
  logic [BeatBytes-1:0] revisit_strb;
  logic b_take;
  logic [WriteSlotBits-1:0] ack_slot;
  logic bq_full;
  logic head_end_reached;

  // AW QUEUE
  assign aw_in.id = aw_i.id;
  assign aw_in.addr = aw_i.addr;
  assign aw_in.len = aw_i.len;
  assign aw_in.size = aw_i.size;
  assign aw_in.burst = aw_i.burst;
  assign aw_in.part  = aw_i.user[UserDirectBit] ? aw_i.user[PartBits-1:0] :
                                                  part_table_i[aw_i.user[QueueBits-1:0]];
  assign aw_in.stash = StashPort && aw_i.user[UserStashBit];

  // One AW waits beside the burst in the stepper; every burst is at least
  // one line of two write-data beats, so AW acceptance never limits W.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_head_valid <= 1'b0;
    end else if (aw_valid_i && aw_ready_o) begin
      aw_head_valid <= 1'b1;
    end else if (aw_pop) begin
      aw_head_valid <= 1'b0;
    end
  end

  // Payload is qualified by aw_head_valid.
  always_ff @(posedge clk_i) begin
    if (aw_valid_i && aw_ready_o) aw_head <= aw_in;
  end

  assign aw_in_ready = !aw_head_valid;

  assign aw_ready_o = aw_in_ready && init_done_i;

  // BURST STEPPER
  assign ws_line = la_t'(ws_addr_q >> LineOffsetBits) & LaMask;
  assign ws_half = ws_addr_q[LineOffsetBits-1];
  assign ws_last = (ws_left_q == burst_beats_t'(1));
  assign ws_finish = w_take && ws_last;
  assign bq_full = (bq_count_q == BDepth[BIdxBits:0]);
  assign ws_load = aw_head_valid && (!ws_valid_q || ws_finish) && !bq_full;
  assign aw_pop = ws_load;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ws_valid_q <= 1'b0;
      ws_addr_q  <= '0;
      ws_left_q  <= '0;
      ws_size_q  <= '0;
      ws_burst_q <= AxiBurstIncr;
      ws_len_q   <= '0;
      ws_part_q  <= '0;
      ws_stash_q <= 1'b0;
      ws_return_q      <= 1'b0;
      ws_return_left_q <= '0;
      ws_first_visit_q <= 1'b0;
    end else if (ws_load) begin
      ws_valid_q <= 1'b1;
      ws_addr_q  <= aw_head.addr;
      ws_left_q  <= burst_beats_t'(aw_head.len) + 1'b1;
      ws_size_q  <= aw_head.size;
      ws_burst_q <= aw_head.burst;
      ws_len_q   <= aw_head.len;
      ws_part_q  <= aw_head.part;
      ws_stash_q <= aw_head.stash;
      ws_return_left_q <= aw_head.addr[LineOffsetBits-1:0] >> legal_size(aw_head.size);
      ws_return_q <= (aw_head.burst == AxiBurstWrap) &&
                     (wrap_mask(aw_head.len, aw_head.size) >= addr_t'(LineBytes)) &&
                     ((aw_head.addr[LineOffsetBits-1:0] >> legal_size(aw_head.size)) != '0);
      ws_first_visit_q <= 1'b1;
    end else if (w_take) begin
      ws_valid_q <= !ws_last;
      ws_addr_q  <= next_beat(ws_addr_q, ws_size_q, ws_burst_q, ws_len_q);
      ws_left_q  <= ws_left_q - 1'b1;
      if (!next_same_line) ws_first_visit_q <= 1'b0;
    end
  end

  // ASSEMBLY
  // Each half of a line goes out as one beat. A wrap container of one line
  // that starts inside a half comes back to that half after the other one, so
  // the other half goes out as a middle beat and the rest of the first half
  // follows as a third and last beat, which the pool merges into the row it
  // already holds. A container of several lines that starts inside a line
  // comes back to that line at its end. The line is parked on its lane after
  // its first visit, its open state is kept aside while the other lines pass,
  // and the return finishes it as above, so it is still one line access.
  // Where the next W beat lands is known when this one is taken, so the
  // offer toward the crossbar comes from registers alone.
  assign ws_next_addr = next_beat(ws_addr_q, ws_size_q, ws_burst_q, ws_len_q);
  assign next_same_line = !ws_last && (ws_burst_q != AxiBurstFixed) &&
                          ((ws_next_addr >> LineOffsetBits) == (ws_addr_q >> LineOffsetBits));

  assign merge_next = asm_valid_q && asm_same_half_q;
  assign continue_next = asm_valid_q && !asm_second_q && asm_other_half_q;
  assign revisit_next = asm_valid_q && asm_second_q && asm_other_half_q;
  assign asm_first = !asm_second_q && !asm_revisit_q;
  assign asm_last = ((asm_second_q && !revisit_next) || asm_revisit_q) && !asm_park_q;
  assign resume_take = w_take && ws_return_q && (ws_left_q == burst_beats_t'(ws_return_left_q));
  assign asm_sendable = asm_valid_q && !merge_next;

  // lowest strobe of the assembled half and whether every strobe above it is set
  always_comb begin
    asm_low = '0;
    for (int unsigned byte_index = BeatBytes; byte_index > 0; byte_index--) begin
      if (asm_strb_q[byte_index-1]) asm_low = BeatOffsetBits'(byte_index - 1);
    end
  end

  assign asm_top = (asm_strb_q != '0) && (asm_strb_q == ({BeatBytes{1'b1}} << asm_low));
  assign revisit_strb = ~({BeatBytes{1'b1}} << open_low_q);

  assign slots_free = (walloc_q[WriteSlotBits-1:0] != wretire_q[WriteSlotBits-1:0]) ||
                      (walloc_q[WriteSlotBits] == wretire_q[WriteSlotBits]);
  assign ack_slot = ack_i.tid[WriteSlotBits-1:0];

  // The untouched half of a closed line goes before anything of the next line.
  // A last beat waits for an empty request register, which only fills on a
  // last beat, so an offered beat never drops.
  assign line_close = zero_owed_q || asm_last;
  always_comb begin
    wd_o       = '0;
    wd_valid_o = 1'b0;
    wd_slice_o = open_slice_q;
    if (zero_owed_q) begin
      wd_valid_o = !wreq_valid_q && slots_free;
      wd_o.half  = !open_half_q;
      wd_o.last  = 1'b1;
    end else if (asm_sendable) begin
      wd_valid_o = !asm_last || (!wreq_valid_q && slots_free);
      wd_slice_o = asm_slice_q;
      wd_o.data  = asm_data_q;
      wd_o.strb  = asm_strb_q;
      wd_o.half  = asm_half_q;
      wd_o.last  = asm_last;
    end
  end

  always_comb begin
    wd_ctl_o = '0;
    if (!zero_owed_q) begin
      wd_ctl_o.open     = asm_first;
      wd_ctl_o.parkable = asm_first && asm_parkable_q;
      wd_ctl_o.park     = asm_park_q;
      wd_ctl_o.resume   = asm_resume_q;
    end
  end

  assign wd_take = wd_valid_o && wd_ready_i;
  assign asm_sent = wd_take && !zero_owed_q;
  assign zero_sent = wd_take && zero_owed_q;

  assign w_take = w_valid_i && w_ready_o;
  assign w_ready_o = init_done_i && ws_valid_q && (!asm_valid_q || merge_next || asm_sent);
  assign w_strb = w_i.strb & lane_mask(ws_addr_q[4:0], ws_size_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      asm_valid_q     <= 1'b0;
      asm_line_q      <= '0;
      asm_half_q      <= 1'b0;
      asm_second_q    <= 1'b0;
      asm_revisit_q   <= 1'b0;
      asm_end_q       <= 1'b0;
      asm_same_half_q  <= 1'b0;
      asm_other_half_q <= 1'b0;
      asm_slice_q     <= '0;
      asm_part_q      <= '0;
      asm_stash_q     <= 1'b0;
      asm_strb_q      <= '0;
      await_second_q  <= 1'b0;
      await_revisit_q <= 1'b0;
      zero_owed_q     <= 1'b0;
      open_line_q     <= '0;
      open_part_q     <= '0;
      open_stash_q    <= 1'b0;
      open_full_q     <= 1'b0;
      open_top_q      <= 1'b0;
      open_low_q      <= '0;
      open_end_q      <= 1'b0;
      open_half_q     <= 1'b0;
      open_entry_q    <= '0;
      open_slice_q    <= '0;
      asm_parkable_q  <= 1'b0;
      asm_park_q      <= 1'b0;
      asm_resume_q    <= 1'b0;
      park_valid_q    <= 1'b0;
      park_full_q     <= 1'b0;
      park_top_q      <= 1'b0;
      park_low_q      <= '0;
      park_half_q     <= 1'b0;
      park_entry_q    <= '0;
      park_second_q   <= 1'b0;
    end else begin
      // first beat of a line has left
      if (asm_sent && asm_first) begin
        open_line_q  <= asm_line_q;
        open_part_q  <= asm_part_q;
        open_stash_q <= asm_stash_q;
        open_full_q  <= (asm_strb_q == '1);
        open_top_q   <= asm_top;
        open_low_q   <= asm_low;
        open_end_q   <= asm_end_q;
        open_half_q  <= asm_half_q;
        open_entry_q <= wd_entry_i;
        open_slice_q <= asm_slice_q;
        if (continue_next) begin
          await_second_q <= 1'b1;
        end else if (!asm_park_q) begin
          zero_owed_q <= 1'b1;
        end
      end
      if (zero_sent) zero_owed_q <= 1'b0;

      // line parked after its first half or after its middle beat
      if (asm_sent && asm_park_q) begin
        park_valid_q  <= 1'b1;
        park_second_q <= asm_first;
        if (asm_first) begin
          park_full_q  <= (asm_strb_q == '1);
          park_top_q   <= asm_top;
          park_low_q   <= asm_low;
          park_half_q  <= asm_half_q;
          park_entry_q <= wd_entry_i;
        end else begin
          park_full_q  <= open_top_q && (asm_strb_q == '1);
          park_top_q   <= open_top_q;
          park_low_q   <= open_low_q;
          park_half_q  <= open_half_q;
          park_entry_q <= open_entry_q;
        end
      end

      // the burst is back on its parked line
      if (resume_take) begin
        park_valid_q <= 1'b0;
        open_line_q  <= ws_line;
        open_part_q  <= ws_part_q;
        open_stash_q <= ws_stash_q;
        open_full_q  <= park_full_q;
        open_top_q   <= park_top_q;
        open_low_q   <= park_low_q;
        open_half_q  <= park_half_q;
        open_entry_q <= park_entry_q;
        open_slice_q <= slice_of(ws_line);
      end

      // second half left as a middle beat
      if (asm_sent && asm_second_q && revisit_next) begin
        open_full_q     <= open_top_q && (asm_strb_q == '1);
        await_revisit_q <= 1'b1;
      end

      if (asm_sent && !w_take) asm_valid_q <= 1'b0;

      if (w_take) begin
        asm_valid_q      <= 1'b1;
        asm_end_q        <= ws_last;
        asm_same_half_q  <= next_same_line &&
                            (ws_next_addr[LineOffsetBits-1] == ws_addr_q[LineOffsetBits-1]);
        asm_other_half_q <= next_same_line &&
                            (ws_next_addr[LineOffsetBits-1] != ws_addr_q[LineOffsetBits-1]);
        asm_parkable_q   <= ws_return_q && ws_first_visit_q;
        asm_park_q       <= ws_return_q && ws_first_visit_q && !next_same_line;
        if (merge_next) begin
          asm_strb_q <= asm_strb_q | w_strb;
        end else begin
          asm_strb_q      <= w_strb;
          asm_line_q      <= ws_line;
          asm_slice_q     <= slice_of(ws_line);
          asm_half_q      <= ws_half;
          asm_part_q      <= ws_part_q;
          asm_stash_q     <= ws_stash_q;
          asm_resume_q    <= resume_take;
          asm_second_q    <= await_second_q || (asm_sent && asm_first && continue_next) ||
                             (resume_take && park_second_q);
          asm_revisit_q   <= await_revisit_q || (asm_sent && asm_second_q && revisit_next) ||
                             (resume_take && !park_second_q);
          await_second_q  <= 1'b0;
          await_revisit_q <= 1'b0;
        end
      end
    end
  end

  // Data needs no reset; the strobes qualify it.
  always_ff @(posedge clk_i) begin
    if (w_take) begin
      for (int unsigned byte_index = 0; byte_index < BeatBytes; byte_index++) begin
        if (w_strb[byte_index]) begin
          asm_data_q[byte_index*8+:8] <= w_i.data[byte_index*8+:8];
        end else if (!merge_next) begin
          asm_data_q[byte_index*8+:8] <= '0;
        end
      end
    end
  end

  // LINE REQUEST
  assign wreq_load = wd_take && line_close;
  assign wreq_full = !zero_owed_q && open_full_q &&
                     (asm_strb_q == (asm_revisit_q ? revisit_strb : {BeatBytes{1'b1}}));
  assign wreq_end = zero_owed_q ? open_end_q : asm_end_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wreq_valid_q <= 1'b0;
      wreq_q       <= '0;
    end else begin
      if (push_ready_i) wreq_valid_q <= 1'b0;
      if (wreq_load) begin
        wreq_valid_q <= 1'b1;
        wreq_q.op    <= (open_stash_q && wreq_full) ? OpStash : OpWrite;
        wreq_q.full  <= wreq_full;
        wreq_q.line  <= open_line_q;
        wreq_q.part  <= open_part_q;
        wreq_q.port  <= port_t'(PortId);
        wreq_q.tid   <= tid_t'(walloc_q[WriteSlotBits-1:0]);
        wreq_q.pool  <= open_entry_q;
      end
    end
  end

  assign push_valid_o = wreq_valid_q;
  assign push_slice_o = slice_of(wreq_q.line);
  assign push_req_o = wreq_q;

  // WRITE SLOTS
  // Lines take slots in order, so the slots of one burst are contiguous and
  // the retire pointer stops at the end of the oldest burst until its B leaves.
  assign head_end_reached = (bq_count_q != '0) && bq_done_q[bq_head_q] &&
                            (wretire_q == bq_end_q[bq_head_q]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walloc_q  <= '0;
      wretire_q <= '0;
      wout_q    <= '0;
    end else begin
      if (wreq_load) begin
        wout_q[walloc_q[WriteSlotBits-1:0]] <= 1'b1;
        walloc_q                      <= walloc_q + 1'b1;
      end
      if (ack_valid_i) wout_q[ack_slot] <= 1'b0;
      if (wretire_q != walloc_q && !wout_q[wretire_q[WriteSlotBits-1:0]] && !head_end_reached) begin
        wretire_q <= wretire_q + 1'b1;
      end
    end
  end

  // B QUEUE
  assign b_valid_o = head_end_reached;
  assign b_o.id    = bq_id_q[bq_head_q];
  assign b_o.resp  = AxiRespOkay;
  assign b_take    = b_valid_o && b_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bq_done_q  <= '0;
      bq_id_q    <= '0;
      bq_end_q   <= '0;
      bq_head_q  <= '0;
      bq_tail_q  <= '0;
      bq_issue_q <= '0;
      bq_count_q <= '0;
    end else begin
      if (ws_load) begin
        bq_done_q[bq_tail_q] <= 1'b0;
        bq_id_q[bq_tail_q]   <= aw_head.id;
        bq_tail_q            <= bq_tail_q + 1'b1;
      end
      if (wreq_load && wreq_end) begin
        bq_done_q[bq_issue_q] <= 1'b1;
        bq_end_q[bq_issue_q]  <= walloc_q + 1'b1;
        bq_issue_q            <= bq_issue_q + 1'b1;
      end
      if (b_take) bq_head_q <= bq_head_q + 1'b1;
      bq_count_q <= bq_count_q + (BIdxBits + 1)'(ws_load) - (BIdxBits + 1)'(b_take);
    end
  end

  // AW attributes without effect and the port field of an ack
  logic unused_fields;
  assign unused_fields = ^{aw_i.lock, aw_i.cache, aw_i.prot, aw_i.qos, ack_i.port};

  // ASSERTIONS
  `IA_ASSERT_HANDSHAKE(BHandshake, b_valid_o, b_ready_i, b_o)
  `IA_ASSERT_HANDSHAKE(WdHandshake, wd_valid_o, wd_ready_i, {wd_slice_o, wd_o})
  `IA_ASSERT_HANDSHAKE(PushHandshake, push_valid_o, push_ready_i, push_req_o)
  `IA_ASSERT(WLastMatchesLen, w_take |-> w_i.last == ws_last)
  `IA_ASSERT(AckOfOutstandingSlot, ack_valid_i |-> wout_q[ack_slot])
  `IA_ASSERT(AckTagInRange, ack_valid_i |-> ack_i.tid < tid_t'(WriteSlots))
  `IA_ASSERT(
      SecondHalfOfOpenLine,
      w_take && await_second_q && !merge_next |-> ws_line == open_line_q && ws_half != open_half_q)
  `IA_ASSERT(SameEntryOnSecondBeat, wd_take && line_close |-> wd_entry_i == open_entry_q)
  `IA_ASSERT(NoReadyInInit, !init_done_i |-> !aw_ready_o && !w_ready_o)
  `IA_ASSERT(BQueueBounded, bq_count_q <= BDepth[BIdxBits:0])
  `IA_ASSERT(AwPopOfValid, aw_pop |-> aw_head_valid)
  `IA_ASSERT_KNOWN(WdValidKnown, wd_valid_o)
  `IA_ASSERT_KNOWN(BValidKnown, b_valid_o)
  `IA_ASSERT(
      RevisitOfOpenLine,
      w_take && await_revisit_q && !merge_next |-> ws_line == open_line_q && ws_half == open_half_q)
  `IA_ASSERT(RevisitEndsBurst, asm_valid_q && asm_revisit_q |-> !continue_next)
  `IA_ASSERT(RevisitOnlyInWrap, revisit_next |-> ws_burst_q == AxiBurstWrap)
  `IA_ASSERT(ResumeOfParkedLine, resume_take |-> park_valid_q && !merge_next && !zero_owed_q)
  `IA_ASSERT(ParkedLineIsOpen, asm_sent && asm_park_q |-> !park_valid_q && !continue_next)
  `IA_ASSERT(ParkEndsFirstVisit, asm_valid_q && asm_park_q |-> !merge_next)
  `IA_ASSERT(NoParkAcrossBursts, ws_load && !resume_take |-> !park_valid_q)
  `IA_COVER(LineParked, asm_sent && asm_park_q)
  `IA_COVER(ParkedAfterMiddleBeat, asm_sent && asm_park_q && asm_second_q)
  `IA_COVER(ResumeOnOtherHalf, resume_take && park_second_q)
  `IA_ASSERT(MergeMatchesStepper,
             merge_next |-> ws_valid_q && ws_line == asm_line_q && ws_half == asm_half_q)
  `IA_ASSERT(OfferSliceOfLine, wd_valid_o |-> wd_slice_o == slice_of(zero_owed_q ? open_line_q :
                                                                                 asm_line_q))
  `IA_ASSERT(OneAwaitAtATime, !(await_second_q && await_revisit_q))
  `IA_COVER(SecondHalfMerged, asm_sent && asm_second_q)
  `IA_COVER(MiddleBeatSent, asm_sent && asm_second_q && revisit_next)
  `IA_COVER(RevisitSent, asm_sent && asm_revisit_q)
  `IA_COVER(ZeroHalfSent, zero_sent)
  `IA_COVER(StashLine, wreq_load && open_stash_q && wreq_full)

endmodule
