// AXI read order of ia_fe_rd: bursts leave whole and in AR order, each line of a burst once and in turn.
module ia_fe_rd_props
  import ia_llc_pkg::*;
  import ia_fe_pkg::*;
#(
  parameter int unsigned RefBursts = 128  // more bursts than the port can hold
) (
  input logic    clk_i,
  input logic    rst_ni,
  input logic    init_done_i,
  input logic    ar_valid_i,
  input axi_ax_t ar_i,
  input logic    push_ready_i,
  input logic    rsp_valid_i,
  input tid_t    rsp_tid_i,
  input logic    r_ready_i,
  input logic    track_first_i,  // follows the line pushed now as the first tracked line
  input logic    track_second_i  // and as the second, pushed after the first
);

  localparam int unsigned RefBits = $clog2(RefBursts);

  logic       ar_ready;
  logic       r_valid;
  axi_r_t     r;
  logic       push_valid;
  slice_t     push_slice;
  slice_req_t push_req;
  slice_rsp_t rsp;
  logic [RobParity-1:0] rsp_blocked;
  logic       err_corrected;
  logic       err_uncorrected;

  // TRACKED LINES
  // Two line requests are followed, the first pushed before the second. The
  // answer to each carries a mark in bit 1 or 2 of both halves, and every
  // answer carries its half in bit 0. The rest of the data is zero because
  // no control decision reads it.
  logic [ReadSlots-1:0] open_q;  // line requested, answer not yet taken
  logic [1:0]           chosen_q;
  logic [1:0]           answered_q;
  tid_t [1:0]           tid_q;
  logic [1:0][7:0]      burst_of_q;  // reference burst number of each
  logic [1:0]           mark;

  always_comb begin
    for (int unsigned line = 0; line < 2; line++) begin
      mark[line] = chosen_q[line] && !answered_q[line] && (rsp_tid_i == tid_q[line]);
    end
    rsp                           = '0;
    rsp.tid                       = rsp_tid_i;
    rsp.data[2:0]                 = {mark, 1'b0};
    rsp.data[BeatBits+2:BeatBits] = {mark, 1'b1};
  end

  ia_fe_rd u_dut (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .init_done_i      (init_done_i),
    .part_table_i     ('0),
    .ar_valid_i       (ar_valid_i),
    .ar_ready_o       (ar_ready),
    .ar_i             (ar_i),
    .r_valid_o        (r_valid),
    .r_ready_i        (r_ready_i),
    .r_o              (r),
    .push_valid_o     (push_valid),
    .push_ready_i     (push_ready_i),
    .push_slice_o     (push_slice),
    .push_req_o       (push_req),
    .rsp_valid_i      (rsp_valid_i),
    .rsp_i            (rsp),
    .rsp_blocked_o    (rsp_blocked),
    .err_corrected_o  (err_corrected),
    .err_uncorrected_o(err_uncorrected)
  );

  // REFERENCE BURSTS
  // Bursts in AR order, with the position of the next beat of the oldest.
  logic [AxiIdWidth-1:0]                ref_id_q [RefBursts];
  logic [7:0]                           ref_len_q[RefBursts];
  offset_t                              ref_offset_q[RefBursts];
  logic [2:0]                           ref_size_q[RefBursts];
  axi_burst_e                           ref_burst_q[RefBursts];
  logic [RefBits:0]                     ref_wr_q;
  logic [RefBits:0]                     ref_split_q;
  logic [RefBits:0]                     ref_rd_q;
  logic [1:0]                           seen_q;        // a beat of the line has been sent
  logic [1:0]                           left_q;        // and then a beat of another line
  logic [8:0]                           beat_q;        // beats sent of the head burst
  offset_t                              offset_q;      // address in its line of the next beat

  logic [RefBits-1:0] head;
  logic               first_beat;
  offset_t            offset;
  logic [1:0]         beat_mark;
  logic [1:0]         own_burst;
  logic               restart;

  assign head       = RefBits'(ref_rd_q);
  assign first_beat = (beat_q == '0);
  assign offset     = first_beat ? ref_offset_q[head] : offset_q;
  assign beat_mark  = r.data[2:1];

  always_comb begin
    for (int unsigned line = 0; line < 2; line++) begin
      own_burst[line] = chosen_q[line] && (burst_of_q[line] == 8'(ref_rd_q));
    end
  end

  logic ar_take;
  logic push;
  logic push_last;
  logic rsp_take;
  logic r_fire;

  // Once the second line's burst has ended, two new lines can be followed.
  assign restart   = r_fire && r.last && own_burst[1];
  assign ar_take   = ar_valid_i && ar_ready;
  assign push      = push_valid && push_ready_i;
  assign push_last = push && u_dut.sp_last;
  assign rsp_take  = rsp_valid_i && !rsp_blocked[rsp_tid_i[0]];
  assign r_fire    = r_valid && r_ready_i;

  // Table entries are read only between their write and their retirement.
  always_ff @(posedge clk_i) begin
    if (rst_ni && ar_take) begin
      ref_id_q[RefBits'(ref_wr_q)]  <= ar_i.id;
      ref_len_q[RefBits'(ref_wr_q)] <= ar_i.len;
      ref_offset_q[RefBits'(ref_wr_q)] <= offset_t'(ar_i.addr);
      ref_size_q[RefBits'(ref_wr_q)]   <= ar_i.size;
      ref_burst_q[RefBits'(ref_wr_q)]  <= ar_i.burst;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_wr_q     <= '0;
      ref_split_q  <= '0;
      ref_rd_q     <= '0;
      chosen_q     <= '0;
      answered_q   <= '0;
      tid_q        <= '0;
      burst_of_q   <= '0;
      seen_q       <= '0;
      left_q       <= '0;
      beat_q       <= '0;
      offset_q     <= '0;
      open_q       <= '0;
    end else begin
      if (ar_take) ref_wr_q <= ref_wr_q + 1'b1;
      if (push) open_q[push_req.tid] <= 1'b1;
      if (restart) begin
        chosen_q   <= '0;
        answered_q <= '0;
        seen_q     <= '0;
        left_q     <= '0;
      end else if (push && track_first_i && !chosen_q[0]) begin
        chosen_q[0]   <= 1'b1;
        tid_q[0]      <= push_req.tid;
        burst_of_q[0] <= 8'(ref_split_q);
      end
      if (push && track_second_i && chosen_q[0] && !chosen_q[1] && !restart) begin
        chosen_q[1]   <= 1'b1;
        tid_q[1]      <= push_req.tid;
        burst_of_q[1] <= 8'(ref_split_q);
      end
      if (push_last) ref_split_q <= ref_split_q + 1'b1;
      if (rsp_take) open_q[rsp_tid_i] <= 1'b0;
      if (rsp_take && !restart) answered_q <= answered_q | mark;
      if (r_fire && !restart) begin
        seen_q <= seen_q | beat_mark;
        left_q <= left_q | (seen_q & ~beat_mark);
      end
      if (r_fire) begin
        offset_q     <= offset_t'(next_beat(addr_t'(offset), ref_size_q[head], ref_burst_q[head],
                                            ref_len_q[head]));
        if (r.last) begin
          beat_q   <= '0;
          ref_rd_q <= ref_rd_q + 1'b1;
        end else begin
          beat_q <= beat_q + 1'b1;
        end
      end
    end
  end

  // PROPERTIES
  // Every beat belongs to the oldest open burst and has its ID, LAST only on
  // beat len+1, and comes from the half of its line that its address gives.
  // The beats of a tracked line are sent together, in its own burst, after
  // those of the first line if it is the second, and before its burst ends.
  logic       beat_in_order;
  logic       line_in_order;
  logic       r_held;
  logic       ref_room;

  assign beat_in_order = !r_fire ||
                         ((ref_rd_q != ref_wr_q) && (r.id == ref_id_q[head]) &&
                          (r.last == (beat_q == {1'b0, ref_len_q[head]})) &&
                          (r.data[0] == offset[LineOffsetBits-1]));

  // A WRAP burst reads each line once and returns to its first line for its
  // last beats, so only a WRAP burst may come back to a line it has left.
  logic       wrap_head;

  assign wrap_head = (ref_burst_q[head] == AxiBurstWrap);

  assign line_in_order = !r_fire ||
                         (((beat_mark & ~own_burst) == '0) && (wrap_head || ((beat_mark & left_q) == '0)) &&
                          (wrap_head || !(beat_mark[0] && seen_q[1])) && !(beat_mark[1] && !seen_q[0] && chosen_q[0]) &&
                          (!r.last || ((own_burst & ~(seen_q | beat_mark)) == '0)));

  // An R beat that is not taken stays with the same ID, data and LAST.
  logic   r_wait_q;
  axi_r_t r_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_wait_q <= 1'b0;
      r_q      <= '0;
    end else begin
      r_wait_q <= r_valid && !r_ready_i;
      r_q      <= r;
    end
  end

  assign r_held   = !r_wait_q || (r_valid && (r == r_q));
  assign ref_room = ((ref_wr_q - ref_rd_q) < (RefBits + 1)'(RefBursts));

`ifdef FORMAL
  logic init_q = 1'b1;
  always_ff @(posedge clk_i) init_q <= 1'b0;
  always_comb if (init_q) assume (!rst_ni);

  // INTERFACE CONTRACT
  // The block's initialization ends once. AR follows AXI4 and the legal
  // bursts of the specification, and the crossbar answers each line request
  // once, in any order, offering a refused answer again later.
  logic   init_done_q;
  logic   ar_wait_q;
  axi_ax_t ar_q;

  always_ff @(posedge clk_i) begin
    init_done_q <= init_done_i;
    ar_wait_q   <= rst_ni && ar_valid_i && !ar_ready;
    ar_q        <= ar_i;
  end

  always_comb begin
    if (!init_q && rst_ni) begin
      assume (!init_done_q || init_done_i);
      assume (!ar_wait_q || (ar_valid_i && (ar_i == ar_q)));
      assume (ar_i.burst != 2'b11);
      assume (ar_i.size <= 3'(MaxSize));
      if (ar_i.burst == AxiBurstWrap) begin
        assume (ar_i.len inside {8'd1, 8'd3, 8'd7, 8'd15});
        assume ((ar_i.addr & size_mask(ar_i.size)) == '0);
      end
      if (ar_i.burst == AxiBurstFixed) assume (ar_i.len <= 8'd15);
      assume (!rsp_valid_i || open_q[rsp_tid_i]);
    end
  end

  always_comb begin
    if (rst_ni && !init_q) begin
      assert (beat_in_order);
      assert (line_in_order);
      assert (r_held);
      assert (ref_room);
      cover (r_fire && first_beat && (ref_rd_q == '0));
      cover (u_dut.bq_write);
      cover (r_fire && r.last && !first_beat);
      cover (r_fire && beat_mark[1] && (burst_of_q[0] == burst_of_q[1]));
      cover (r_fire && beat_mark[1] && (burst_of_q[0] != burst_of_q[1]));
    end
  end
`else
  BeatInOrder : assert property (@(posedge clk_i) disable iff (!rst_ni) beat_in_order);
  LineInOrder : assert property (@(posedge clk_i) disable iff (!rst_ni) line_in_order);
  RHeld : assert property (@(posedge clk_i) disable iff (!rst_ni) r_held);
  RefRoom : assert property (@(posedge clk_i) disable iff (!rst_ni) ref_room);
  SecondLineSent : cover property (@(posedge clk_i) disable iff (!rst_ni) r_fire && beat_mark[1]);
`endif

endmodule
