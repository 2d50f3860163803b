// Behavioural slice for the front-end testbench: pool entries, write data, random-order answers.
module fe_slice_model
  import ia_llc_pkg::*;
  import fe_tb_pkg::*;
#(
  parameter int unsigned SliceId = 0
) (
  input  logic                      clk_i,
  input  logic                      rst_ni,
  input  logic                      req_valid_i,
  output logic                      req_ready_o,
  input  slice_req_t                req_i,
  input  logic      [WdLanes-1:0]   wd_valid_i,
  output logic      [WdLanes-1:0]   wd_ready_o,
  input  wd_beat_t  [WdLanes-1:0]   wd_i,
  output pool_idx_t [WdLanes-1:0]   wd_entry_o,
  output logic                      rsp_valid_o,
  input  logic                      rsp_ready_i,
  output slice_rsp_t                rsp_o,
  output logic                      ack_valid_o,
  input  logic                      ack_ready_i,
  output slice_ack_t                ack_o
);

  localparam int unsigned SlotBitsTb = $clog2(ia_fe_pkg::ReadSlots);

  typedef struct {
    longint     due;
    slice_rsp_t rsp;
  } rsp_item_t;

  // A write reaches the memory when its ack leaves, so a B sent before the
  // ack lets a later read see old data.
  typedef struct {
    longint               due;
    slice_ack_t           ack;
    la_t                  line;
    logic [LineBits-1:0]  data;
  } ack_item_t;

  // POOL
  logic [LineBits-1:0]  pool_data[PoolEntries];
  logic [LineBytes-1:0] pool_strb[PoolEntries];
  bit                   pool_done[PoolEntries];
  bit                   pool_merged[PoolEntries];
  pool_idx_t            free_list[$];

  bit                   lane_open[WdLanes];
  bit                   lane1_waiting;
  pool_idx_t            lane_entry[WdLanes];
  logic [1:0]           lane_seen[WdLanes];  // halves the open line has written

  rsp_item_t            rsp_list[$];
  ack_item_t            ack_list[$];
  bit                   read_busy[NumPorts][ia_fe_pkg::ReadSlots];
  bit                   write_busy[NumPorts][1 << TidBits];
  longint               cycle;

  initial begin
    for (int unsigned entry = 0; entry < PoolClientCap; entry++) begin
      free_list.push_back(pool_idx_t'(entry * 2 + (entry % 3 == 0 ? 1 : 0)));
    end
    note_free_head();
  end

  // The entry a lane shows is the one it holds, or the one its next first beat takes.
  // Lane 1 takes the second free entry when lane 0 opens a line in the same cycle.
  logic lane0_opening;
  assign lane0_opening = !lane_open[0] && wd_valid_i[0] && wd_ready_o[0];

  pool_idx_t free_head[2];  // first two free entries, kept beside the list for the logic above

  function automatic void note_free_head();
    free_head[0] = (free_list.size() > 0) ? free_list[0] : '0;
    free_head[1] = (free_list.size() > 1) ? free_list[1] : '0;
  endfunction

  always_comb begin
    wd_entry_o[0] = lane_open[0] ? lane_entry[0] : free_head[0];
    if (lane_open[1]) wd_entry_o[1] = lane_entry[1];
    else wd_entry_o[1] = free_head[int'(lane0_opening)];
  end

  // Any answer whose delay is over may go next, which reorders them.
  function automatic int pick_rsp();
    int due[$];
    for (int index = 0; index < rsp_list.size(); index++) begin
      if (rsp_list[index].due <= cycle) due.push_back(index);
    end
    if (due.size() == 0) return -1;
    if (rsp_order_random != 0) return due[$urandom_range(due.size() - 1)];
    return due[0];
  endfunction

  // Acks of one line leave in the order their requests came.
  function automatic int pick_ack();
    int due[$];
    bit line_seen[la_t];
    for (int index = 0; index < ack_list.size(); index++) begin
      if (ack_list[index].due <= cycle && !line_seen.exists(ack_list[index].line)) begin
        due.push_back(index);
      end
      line_seen[ack_list[index].line] = 1'b1;
    end
    if (due.size() == 0) return -1;
    if (rsp_order_random != 0) return due[$urandom_range(due.size() - 1)];
    return due[0];
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_ready_o <= 1'b0;
      wd_ready_o  <= '0;
      rsp_valid_o <= 1'b0;
      ack_valid_o <= 1'b0;
      cycle       <= 0;
      // writes not yet acked are lost with the reset
      rsp_list.delete();
      ack_list.delete();
      free_list.delete();
      for (int unsigned entry = 0; entry < PoolClientCap; entry++) begin
        free_list.push_back(pool_idx_t'(entry * 2 + (entry % 3 == 0 ? 1 : 0)));
      end
      note_free_head();
      for (int lane = 0; lane < WdLanes; lane++) lane_open[lane] = 1'b0;
      for (int port = 0; port < NumPorts; port++) begin
        for (int slot = 0; slot < ia_fe_pkg::ReadSlots; slot++) read_busy[port][slot] = 1'b0;
        for (int slot = 0; slot < (1 << TidBits); slot++) begin
          write_busy[port][slot] = 1'b0;
          if (SliceId == 0) wslot_lines[port][slot].delete();
        end
      end
    end else begin
      cycle <= cycle + 1;

      // REQUESTS
      if (req_valid_i && req_ready_o) accept_request(req_i);

      // WRITE DATA
      // A new line takes lane 1 only while lane 0 is held or offered. An
      // offer that waits keeps its lane when lane 0 frees up meanwhile.
      if (wd_valid_i[1] && !lane_open[1] && !lane1_waiting && !lane_open[0] && !wd_valid_i[0]) begin
        tb_error($sformatf("slice %0d: new line on lane 1 while lane 0 is free", SliceId));
      end
      lane1_waiting = wd_valid_i[1] && !wd_ready_o[1] && !lane_open[1];
      for (int lane = 0; lane < WdLanes; lane++) begin
        if (wd_valid_i[lane] && wd_ready_o[lane]) accept_beat(lane, wd_i[lane]);
      end

      // ANSWERS
      if (rsp_valid_o && rsp_ready_i) begin
        rsp_valid_o <= 1'b0;
      end
      if (ack_valid_o && ack_ready_i) begin
        ack_valid_o <= 1'b0;
      end
      if (!rsp_valid_o || rsp_ready_i) begin
        int chosen;
        chosen = pick_rsp();
        if (chosen >= 0) begin
          rsp_o <= rsp_list[chosen].rsp;
          rsp_valid_o <= 1'b1;
          rsp_list.delete(chosen);
        end
      end
      if (!ack_valid_o || ack_ready_i) begin
        int chosen;
        chosen = pick_ack();
        if (chosen >= 0) begin
          ack_o <= ack_list[chosen].ack;
          slice_mem[ack_list[chosen].line] = ack_list[chosen].data;
          ack_valid_o <= 1'b1;
          write_busy[ack_list[chosen].ack.port][ack_list[chosen].ack.tid] = 1'b0;
          ack_list.delete(chosen);
        end
      end

      note_free_head();

      // READY CHOICE FOR THE NEXT CYCLE
      // Ready never looks at valid; a lane without an open line also needs a free entry.
      req_ready_o <= fixed_timing || ($urandom_range(99) < req_ready_pct);
      wd_ready_o[0] <= (lane_open[0] || free_list.size() > 0) &&
                       (fixed_timing || $urandom_range(99) < wd_ready_pct);
      wd_ready_o[1] <= (lane_open[1] || free_list.size() > (lane_open[0] ? 0 : 1)) &&
                       (fixed_timing || $urandom_range(99) < wd_ready_pct);
    end
  end

  // newest value of a line, counting writes whose ack has not left
  function automatic line_t pending_line(la_t line);
    line_t value;
    value = read_line(line);
    foreach (ack_list[index]) begin
      if (ack_list[index].line == line) value = ack_list[index].data;
    end
    return value;
  endfunction

  task automatic accept_beat(int lane, wd_beat_t beat);
    pool_idx_t entry;
    if (!lane_open[lane]) begin
      if (beat.last) tb_error($sformatf("slice %0d lane %0d: first beat has last set", SliceId, lane));
      if (free_list.size() == 0) begin
        tb_error($sformatf("slice %0d lane %0d: beat taken with no free entry", SliceId, lane));
        return;
      end
      // A beat on lane 1 takes the second free entry when lane 0 takes one in the same cycle.
      entry = free_list[0];
      free_list.delete(0);
      lane_open[lane]  = 1'b1;
      lane_entry[lane] = entry;
      lane_seen[lane]  = 2'b00;
      pool_strb[entry] = '0;
      pool_done[entry] = 1'b0;
      pool_merged[entry] = 1'b0;
    end else begin
      entry = lane_entry[lane];
    end

    // A beat for a half the line has written already finishes a wrap that
    // came back to its first half: it follows the other half, closes the line
    // and adds bytes the first visit left alone.
    if (lane_seen[lane][beat.half]) begin
      logic [BeatBytes-1:0] held;
      held = pool_strb[entry][beat.half*BeatBytes+:BeatBytes];
      if (lane_seen[lane] != 2'b11) begin
        tb_error($sformatf("slice %0d lane %0d: half %0d written twice before the other half",
                           SliceId, lane, beat.half));
      end
      if (!beat.last) begin
        tb_error($sformatf("slice %0d lane %0d: revisit of half %0d lacks last", SliceId, lane,
                           beat.half));
      end
      if ((held & beat.strb) != '0) begin
        tb_error($sformatf("slice %0d lane %0d: revisit of half %0d rewrites bytes %h", SliceId,
                           lane, beat.half, held & beat.strb));
      end
      for (int byte_index = 0; byte_index < BeatBytes; byte_index++) begin
        if (beat.strb[byte_index]) begin
          pool_data[entry][(beat.half*BeatBytes+byte_index)*8+:8] = beat.data[byte_index*8+:8];
        end
      end
      pool_strb[entry][beat.half*BeatBytes+:BeatBytes] = held | beat.strb;
      pool_merged[entry] = 1'b1;
      revisit_beats++;
    end else begin
      lane_seen[lane][beat.half] = 1'b1;
      pool_data[entry][beat.half*BeatBits+:BeatBits] = beat.data;
      pool_strb[entry][beat.half*BeatBytes+:BeatBytes] = beat.strb;
    end

    if (beat.last) begin
      if (lane_seen[lane] != 2'b11) begin
        tb_error($sformatf("slice %0d lane %0d: line closed with one half", SliceId, lane));
      end
      lane_open[lane]  = 1'b0;
      pool_done[entry] = 1'b1;
    end
  endtask

  task automatic accept_request(slice_req_t req);
    int unsigned delay;
    if (expected_slice(req.line) != SliceId) begin
      tb_error($sformatf("slice %0d got line %h of slice %0d", SliceId, req.line,
                         expected_slice(req.line)));
    end
    if ((req.line >> TbLaBits) != 0) tb_error($sformatf("line %h above the address width", req.line));
    if (req.part != expected_part[req.port]) begin
      tb_error($sformatf("port %0d line %h partition %0d, expected %0d", req.port, req.line,
                         req.part, expected_part[req.port]));
    end
    delay = fixed_timing ? 4 : $urandom_range(rsp_delay_max, rsp_delay_min);
    case (req.op)
      OpRead: begin
        rsp_item_t item;
        if (int'(req.tid) >= ia_fe_pkg::ReadSlots || read_busy[req.port][req.tid[SlotBitsTb-1:0]]) begin
          tb_error($sformatf("port %0d read slot %0d reused or out of range", req.port, req.tid));
        end
        read_busy[req.port][req.tid[SlotBitsTb-1:0]] = 1'b1;
        slot_line[req.port][req.tid[SlotBitsTb-1:0]] = req.line;
        item.due         = cycle + longint'(delay);
        item.rsp.port    = req.port;
        item.rsp.tid     = req.tid;
        item.rsp.data    = read_line(req.line);
        item.rsp.poison  = {half_poisoned(req.line, 1), half_poisoned(req.line, 0)};
        rsp_list.push_back(item);
        read_lines++;
      end
      OpWrite, OpStash: begin
        ack_item_t       item;
        logic [LineBits-1:0] line;
        logic [LineBytes-1:0] strb;
        if (write_busy[req.port][req.tid]) begin
          tb_error($sformatf("port %0d write slot %0d reused", req.port, req.tid));
        end
        write_busy[req.port][req.tid] = 1'b1;
        wslot_lines[req.port][req.tid].push_back(req.line);
        if (!pool_done[req.pool]) begin
          tb_error($sformatf("slice %0d write of line %h names entry %0d without both beats",
                             SliceId, req.line, req.pool));
        end
        line = pending_line(req.line);
        strb = pool_strb[req.pool];
        for (int byte_index = 0; byte_index < LineBytes; byte_index++) begin
          if (strb[byte_index]) line[byte_index*8+:8] = pool_data[req.pool][byte_index*8+:8];
        end
        if (req.full != (strb == '1)) begin
          tb_error($sformatf("line %h full flag %0d with strobes %h", req.line, req.full, strb));
        end
        if ((req.op == OpStash) != (int'(req.port) < NumStashPorts && stash_on[req.port] && req.full)) begin
          tb_error($sformatf("port %0d line %h op %s, stash setting %0d full %0d", req.port,
                             req.line, req.op.name(), stash_on[req.port], req.full));
        end
        if (req.op == OpStash) stash_lines++;
        if (pool_merged[req.pool] && req.full) revisit_full++;
        write_lines++;
        pool_done[req.pool] = 1'b0;
        free_list.push_back(req.pool);
        item.due      = cycle + longint'(delay);
        item.ack.port = req.port;
        item.ack.tid  = req.tid;
        item.line     = req.line;
        item.data     = line;
        ack_list.push_back(item);
      end
      default: tb_error($sformatf("slice %0d: unknown op %0d", SliceId, req.op));
    endcase
  endtask

  // A read slot is free again once its line has been handed over.
  always @(posedge clk_i) begin
    if (rst_ni && rsp_valid_o && rsp_ready_i) begin
      read_busy[rsp_o.port][rsp_o.tid[SlotBitsTb-1:0]] = 1'b0;
    end
  end

endmodule
