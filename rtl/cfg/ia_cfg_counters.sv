// Per-partition event counters: narrow accumulators in flops, 48-bit totals in a RAM macro.
module ia_cfg_counters
  import ia_llc_pkg::*;
#(
    localparam int unsigned NumCounters = 5,
    localparam int unsigned CounterBits = 48,
    localparam int unsigned KindBits = $clog2(NumCounters)
) (
    input logic clk_i,
    input logic rst_ni,

    input slice_stat_t [NumSlices-1:0] stat_i,
    input logic                        clear_i, // every counter of every partition

    // register reads
    input  logic                    read_valid_i,
    input  part_t                   read_part_i,   // held until read_done_o
    input  logic  [   KindBits-1:0] read_kind_i,
    output logic                    read_done_o,
    output logic  [CounterBits-1:0] read_value_o
);

  `include "ia_assert.svh"

  // Counter kinds, in the order of the fields of a RAM row.
  localparam int unsigned CountHit = 0;
  localparam int unsigned CountMiss = 1;
  localparam int unsigned CountWtAtMax = 2;
  localparam int unsigned CountWtNoWay = 3;
  localparam int unsigned CountOverride = 4;

  // The largest accumulator is flushed first. A register read takes one port
  // cycle and reads come at least three cycles apart, so a flush is made at
  // least every third cycle, and an accumulator then stays below 50 at four
  // events per cycle.
  localparam int unsigned AccBits = 6;
  localparam int unsigned EventBits = $clog2(NumSlices + 1);
  localparam int unsigned RowBits = NumCounters * CounterBits;

  typedef logic [AccBits-1:0] acc_t;
  typedef logic [CounterBits-1:0] count_t;

  // ACCUMULATORS
  acc_t [NumParts-1:0][NumCounters-1:0] acc_q;
  acc_t [NumParts-1:0][NumCounters-1:0] acc_d;
  logic [NumParts-1:0][NumCounters-1:0][EventBits-1:0] events;
  logic [NumParts-1:0] stale_q;  // row reads as zero after a clear
  logic [NumParts-1:0] stale_d;

  // FLUSH CHOICE
  acc_t [NumParts-1:0] score;
  acc_t best_score;
  part_t best_part;

  // PORT
  logic ram_ce;
  logic ram_we;
  part_t ram_addr;
  logic [RowBits-1:0] ram_wdata;
  logic [RowBits-1:0] ram_rdata;
  logic flush_read;
  logic apb_read;
  logic write_due_q;  // flush row read last cycle
  part_t flush_part_q;
  logic apb_due_q;  // register row read last cycle
  logic pending_q;  // register read waiting for the port
  logic pending_d;
  logic request;
  count_t [NumCounters-1:0] flush_total;

  // EVENTS
  always_comb begin
    events = '0;
    for (int unsigned slice = 0; slice < NumSlices; slice++) begin
      for (int unsigned part = 0; part < NumParts; part++) begin
        if (stat_i[slice].part == part_t'(part)) begin
          events[part][CountHit] += EventBits'(stat_i[slice].hit);
          events[part][CountMiss] += EventBits'(stat_i[slice].miss);
          events[part][CountWtAtMax] += EventBits'(stat_i[slice].stash_wt == WtAtMax);
          events[part][CountWtNoWay] += EventBits'(stat_i[slice].stash_wt == WtNoWay);
          events[part][CountOverride] += EventBits'(stat_i[slice].quota_override);
        end
      end
    end
  end

  // FLUSH CHOICE
  // The partition whose largest accumulator is largest is flushed next, the
  // lowest number on a tie. The comparison runs as a tree.
  always_comb begin
    for (int unsigned part = 0; part < NumParts; part++) begin
      score[part] = acc_q[part][0];
      for (int unsigned kind = 1; kind < NumCounters; kind++) begin
        if (acc_q[part][kind] > score[part]) score[part] = acc_q[part][kind];
      end
    end
  end

  ia_cfg_argmax #(
      .Width(AccBits),
      .Count(NumParts)
  ) u_argmax (
      .value_i(score),
      .index_o(best_part),
      .max_o  (best_score)
  );

  // PORT SCHEDULE
  // A flush reads its row and writes it back in the next cycle. A register
  // read takes the first cycle with no write.
  assign request = read_valid_i || pending_q;

  always_comb begin
    flush_read = 1'b0;
    apb_read   = 1'b0;
    if (!write_due_q) begin
      if (request) begin
        apb_read = 1'b1;
      end else if (best_score != '0) begin
        flush_read = 1'b1;
      end
    end
  end

  assign pending_d = request && !apb_read;

  always_comb begin
    for (int unsigned kind = 0; kind < NumCounters; kind++) begin
      flush_total[kind] = (stale_q[flush_part_q] ? '0 : ram_rdata[kind*CounterBits+:CounterBits]) +
                          count_t'(acc_q[flush_part_q][kind]);
    end
  end

  assign ram_ce    = write_due_q || flush_read || apb_read;
  assign ram_we    = write_due_q;
  assign ram_addr  = write_due_q ? flush_part_q : (apb_read ? read_part_i : best_part);
  assign ram_wdata = flush_total;

  ia_ram #(
      .Depth(NumParts),
      .Width(RowBits)
  ) u_ram (
      .clk_i  (clk_i),
      .ce_i   (ram_ce),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_due_q <= 1'b0;
      apb_due_q   <= 1'b0;
      pending_q   <= 1'b0;
    end else begin
      write_due_q <= flush_read;
      apb_due_q   <= apb_read;
      pending_q   <= pending_d;
    end
  end

  // The row number is qualified by write_due_q and needs no reset.
  always_ff @(posedge clk_i) begin
    if (flush_read) flush_part_q <= best_part;
  end

  // ACCUMULATORS
  // A flush empties its partition in the cycle it writes the row, so the
  // events of that cycle start the new count. A clear empties every partition
  // and marks every row as zero until its next write.
  always_comb begin
    acc_d   = acc_q;
    stale_d = stale_q;
    for (int unsigned part = 0; part < NumParts; part++) begin
      for (int unsigned kind = 0; kind < NumCounters; kind++) begin
        if (clear_i || (write_due_q && flush_part_q == part_t'(part))) begin
          acc_d[part][kind] = acc_t'(events[part][kind]);
        end else begin
          acc_d[part][kind] = acc_q[part][kind] + acc_t'(events[part][kind]);
        end
      end
    end
    if (write_due_q) stale_d[flush_part_q] = 1'b0;
    if (clear_i) stale_d = '1;
  end

  // Every row starts as zero, so the macro needs no initialization.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_q   <= '0;
      stale_q <= '1;
    end else begin
      acc_q   <= acc_d;
      stale_q <= stale_d;
    end
  end

  // REGISTER READ
  always_comb begin
    read_value_o = '0;
    for (int unsigned kind = 0; kind < NumCounters; kind++) begin
      if (read_kind_i == KindBits'(kind)) begin
        read_value_o = (stale_q[read_part_i] ? '0 : ram_rdata[kind*CounterBits+:CounterBits]) +
                       count_t'(acc_q[read_part_i][kind]);
      end
    end
  end

  assign read_done_o = apb_due_q;

  // ASSERTIONS
  `IA_ASSERT(OneReadAtATime, read_valid_i |-> !pending_q && !apb_due_q)
  `IA_ASSERT(ReadKindInRange, read_valid_i |-> int'(read_kind_i) < NumCounters)
  `IA_ASSERT(ReadHeld, (read_valid_i || pending_q) |=> $stable(read_part_i) && $stable(read_kind_i))
  `IA_ASSERT(WriteFollowsFlush, flush_read |=> write_due_q && !flush_read && !apb_read)
  `IA_ASSERT(ReadWaitsOneCycle, pending_q |-> apb_read)

  for (genvar slice = 0; slice < NumSlices; slice++) begin : gen_stat_check
    `IA_ASSERT(HitOrMiss, !(stat_i[slice].hit && stat_i[slice].miss))
    `IA_ASSERT(StashReasonLegal, stat_i[slice].stash_wt != stash_wt_e'(2'd3))
  end

  // An accumulator that wrapped would lose events.
  for (genvar part = 0; part < NumParts; part++) begin : gen_acc_check
    for (genvar kind = 0; kind < NumCounters; kind++) begin : gen_kind
      `IA_ASSERT(AccumulatorNoWrap,
                 (AccBits + 1)'(acc_q[part][kind]) + (AccBits + 1)'(events[part][kind]) <
                 (AccBits + 1)'(1 << AccBits))
    end
  end

  `IA_COVER(ReadWaits, pending_q)
  `IA_COVER(ReadAfterFlushOfItsRow, apb_read && $past(write_due_q) && $past(flush_part_q)
            == read_part_i)
  `IA_COVER(AccumulatorHalfFull, best_score >= acc_t'(1 << (AccBits - 1)))
  `IA_COVER(ClearDuringFlush, clear_i && write_due_q)

endmodule
