// Per-partition event counters: narrow accumulators in flops, 48-bit totals in two RAM banks.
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

  // A row lives in either bank, so a flush can read one bank while the row
  // of the previous flush is written to the other. A flush is made in every
  // cycle that no register read takes, and low-word reads come at least
  // three cycles apart, so the largest accumulator is flushed at least twice
  // in every three cycles and stays below 28 at four events per cycle.
  localparam int unsigned AccBits = 5;
  localparam int unsigned RowBanks = 2;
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
  logic [NumParts-1:0] home_q;  // bank that holds the row

  // FLUSH CHOICE
  acc_t [NumParts-1:0] score;
  acc_t [NumParts-1:0] offered;  // scores with the row being written left out
  acc_t best_score;
  logic flush_wanted;
  part_t best_part;

  // PORTS
  logic flush_read;
  logic apb_read;
  logic any_read;
  part_t read_part;
  logic read_bank;
  logic write_bank;
  logic collide;
  logic write_due_q;  // flush row read last cycle
  part_t flush_part_q;
  logic read_bank_q;  // bank read last cycle
  logic apb_due_q;  // register row read last cycle
  logic pending_q;  // register read waiting one cycle
  logic request;
  logic [RowBanks-1:0] bank_ce;
  logic [RowBanks-1:0] bank_we;
  part_t [RowBanks-1:0] bank_addr;
  logic [RowBanks-1:0][RowBits-1:0] bank_rdata;
  logic [RowBits-1:0] row_rdata;
  logic [RowBits-1:0] flush_row;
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
  // lowest number on a tie. The row being written back is left out, because
  // its accumulators empty only at the end of the cycle.
  always_comb begin
    for (int unsigned part = 0; part < NumParts; part++) begin
      score[part] = acc_q[part][0];
      for (int unsigned kind = 1; kind < NumCounters; kind++) begin
        if (acc_q[part][kind] > score[part]) score[part] = acc_q[part][kind];
      end
      offered[part] = (write_due_q && flush_part_q == part_t'(part)) ? '0 : score[part];
    end
  end

  ia_cfg_argmax #(
      .Width(AccBits),
      .Count(NumParts)
  ) u_argmax (
      .value_i(offered),
      .index_o(best_part),
      .max_o  (best_score)
  );

  // Any partition worth a flush, without waiting for the tree.
  always_comb begin
    flush_wanted = 1'b0;
    for (int unsigned part = 0; part < NumParts; part++) begin
      if (offered[part] != '0) flush_wanted = 1'b1;
    end
  end

  // PORT SCHEDULE
  // A register read takes the read port in its first cycle, unless its row
  // is being written back, and then in the next. Otherwise a flush reads.
  // A write goes to the bank that is not read in its cycle.
  assign request = read_valid_i || pending_q;
  assign collide = write_due_q && (read_part_i == flush_part_q);
  assign apb_read = request && !collide;
  assign flush_read = !apb_read && flush_wanted;
  assign any_read = apb_read || flush_read;
  assign read_part = apb_read ? read_part_i : best_part;
  assign read_bank = home_q[read_part];
  assign write_bank = any_read ? !read_bank : home_q[flush_part_q];

  for (genvar bank = 0; bank < RowBanks; bank++) begin : gen_bank_port
    assign bank_we[bank]   = write_due_q && (write_bank == 1'(bank));
    assign bank_ce[bank]   = bank_we[bank] || (any_read && read_bank == 1'(bank));
    assign bank_addr[bank] = bank_we[bank] ? flush_part_q : read_part;
  end

  // ROW BANKS
  // Each count has macros of its own, which fit 48 bits more closely than
  // one macro for the whole row.
  for (genvar column = 0; column < RowBanks * NumCounters; column++) begin : gen_column
    localparam int unsigned Bank = column / NumCounters;
    localparam int unsigned Kind = column % NumCounters;

    ia_ram #(
        .Depth(NumParts),
        .Width(CounterBits),
        .Macro(1'b1)
    ) u_ram (
        .clk_i  (clk_i),
        .ce_i   (bank_ce[Bank]),
        .we_i   (bank_we[Bank]),
        .addr_i (bank_addr[Bank]),
        .wdata_i(flush_row[Kind*CounterBits+:CounterBits]),
        .rdata_o(bank_rdata[Bank][Kind*CounterBits+:CounterBits])
    );


  end

  assign row_rdata = bank_rdata[read_bank_q];

  always_comb begin
    for (int unsigned kind = 0; kind < NumCounters; kind++) begin
      flush_total[kind] = (stale_q[flush_part_q] ? '0 : row_rdata[kind*CounterBits+:CounterBits]) +
                          count_t'(acc_q[flush_part_q][kind]);
    end
  end

  assign flush_row = flush_total;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_due_q <= 1'b0;
      apb_due_q   <= 1'b0;
      pending_q   <= 1'b0;
      home_q      <= '0;
    end else begin
      write_due_q <= flush_read;
      apb_due_q   <= apb_read;
      pending_q   <= request && !apb_read;
      if (write_due_q) home_q[flush_part_q] <= write_bank;
    end
  end

  // The row number and bank are qualified by write_due_q and apb_due_q and
  // need no reset.
  always_ff @(posedge clk_i) begin
    if (flush_read) flush_part_q <= best_part;
    if (any_read) read_bank_q <= read_bank;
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

  // Every row starts as zero, so the macros need no initialization.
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
        read_value_o = (stale_q[read_part_i] ? '0 : row_rdata[kind*CounterBits+:CounterBits]) +
                       count_t'(acc_q[read_part_i][kind]);
      end
    end
  end

  assign read_done_o = apb_due_q;



  // ASSERTIONS
  `IA_ASSERT(OneReadAtATime, read_valid_i |-> !pending_q && !apb_due_q)
  `IA_ASSERT(ReadKindInRange, read_valid_i |-> int'(read_kind_i) < NumCounters)
  `IA_ASSERT(ReadHeld, (read_valid_i || pending_q) |=> $stable(read_part_i) && $stable(read_kind_i))
  `IA_ASSERT(WriteFollowsFlush, flush_read |=> write_due_q)
  `IA_ASSERT(ReadWaitsOneCycle, pending_q |-> apb_read)
  `IA_ASSERT(FlushOfNonEmpty, flush_read |-> best_score != '0)
  `IA_ASSERT(ReadAndWriteApart, write_due_q && any_read |-> write_bank != read_bank)
  `IA_ASSERT(NoReadOfRowBeingWritten, write_due_q && any_read |-> read_part != flush_part_q)
  `IA_ASSERT_KNOWN(BankKnown, bank_ce)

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
  `IA_COVER(ReadBesideWrite, apb_read && write_due_q)
  `IA_COVER(FlushBesideWrite, flush_read && write_due_q)
  `IA_COVER(RowChangesBank, write_due_q && write_bank != home_q[flush_part_q])
  `IA_COVER(AccumulatorHalfFull, best_score >= acc_t'(1 << (AccBits - 1)))
  `IA_COVER(ClearDuringFlush, clear_i && write_due_q)

endmodule
