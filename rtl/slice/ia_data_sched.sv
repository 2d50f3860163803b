// Request queues, write entries and bank arbitration of the data array.
module ia_data_sched
  import ia_llc_pkg::*;
  import ia_slice_pkg::*;
#(
  parameter int unsigned SetsPerSlice = 2048,
  parameter int unsigned WriteEntries = 2,
  parameter int unsigned KeyBits      = 15  // line key, {upper set bits, bank, way}
) (
  input  logic clk_i,
  input  logic rst_ni,

  // requests
  input  logic        a_valid_i,
  input  logic        a_hint_i,  // a read of a_req_i's line may come this cycle
  output logic        a_ready_o,
  input  dat_rd_req_t a_req_i,
  input  logic        b_valid_i,
  output logic        b_ready_o,
  input  dat_rd_req_t b_req_i,
  input  logic        w_valid_i,
  output logic        w_ready_o,
  input  dat_wr_req_t w_req_i,

  // lane A issue
  output logic                            lane_a_issue_o,
  output logic                            lane_a_read_o,  // a port A read, not a merge read
  output logic [KeyBits-1:0]              lane_a_key_o,
  output dat_tag_t                        lane_a_tag_o,
  output logic                            merge_read_o,
  input  logic                            merge_write_i,  // merged line written this cycle
  input  logic [$clog2(WriteEntries)-1:0] merge_idx_i,
  input  logic [KeyBits-1:0]              merge_key_i,

  // lane B issue
  output logic               b_issue_o,
  output logic [KeyBits-1:0] b_key_o,
  output dat_tag_t           b_tag_o,
  input  logic               b_slot_free_i,

  // write entries and bank writes
  output logic                            w_accept_o,
  output logic [$clog2(WriteEntries)-1:0] w_alloc_idx_o,
  output logic [WriteEntries-1:0]         w_valid_o,
  output logic [WriteEntries-1:0]         w_leaving_o,
  input  logic [WriteEntries-1:0]         staged_i,  // entry RAM read, only such an entry issues
  output logic                            full_write_o,
  output logic [$clog2(WriteEntries)-1:0] write_idx_o,
  output logic [KeyBits-1:0]              write_key_o
);

  `include "ia_assert.svh"

  localparam int unsigned SetBits = $clog2(SetsPerSlice);
  localparam int unsigned AQueueDepth = 4;
  localparam int unsigned BQueueDepth = 2;
  localparam int unsigned WaitBits = 3;
  localparam int unsigned WriteWaitLimit = 4;  // cycles a queued write yields to reads
  localparam int unsigned BWaitLimit = 4;  // cycles a queued port B read yields to port A

  typedef logic [BankBits-1:0] bank_t;
  typedef logic [WaitBits-1:0] wait_t;
  typedef logic [WriteEntries-1:0] write_mask_t;
  typedef logic [AQueueDepth-1:0] a_mask_t;
  typedef logic [BQueueDepth-1:0] b_mask_t;
  typedef logic [$clog2(AQueueDepth)-1:0] a_ptr_t;
  typedef logic [$clog2(BQueueDepth)-1:0] b_ptr_t;
  typedef logic [$clog2(WriteEntries)-1:0] write_idx_t;

  // A line is named by its set and way; the bank is set[2:0].
  typedef struct packed {
    logic [SetBits-BankBits-1:0] upper;
    bank_t                       bank;
    way_t                        way;
  } line_key_t;

  function automatic write_idx_t other_entry(write_idx_t entry);
    return ~entry;
  endfunction

  line_key_t a_new_key;
  line_key_t b_new_key;
  line_key_t w_new_key;

  assign a_new_key = '{upper: a_req_i.set[SetBits-1:BankBits], bank: a_req_i.set[BankBits-1:0],
                       way: a_req_i.way};
  assign b_new_key = '{upper: b_req_i.set[SetBits-1:BankBits], bank: b_req_i.set[BankBits-1:0],
                       way: b_req_i.way};
  assign w_new_key = '{upper: w_req_i.set[SetBits-1:BankBits], bank: w_req_i.set[BankBits-1:0],
                       way: w_req_i.way};

  // Set bits above SetBits are unused in the reduced build, and the write
  // data goes straight to the write entries.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_req_bits;
  assign unused_req_bits = ^{a_req_i.set, b_req_i.set, w_req_i.set, w_req_i.data, w_req_i.poison};
  /* verilator lint_on UNUSEDSIGNAL */

  logic a_ready_q;
  logic b_ready_q;
  logic w_ready_q;
  logic a_accept;
  logic b_accept;
  logic w_accept;

  assign a_ready_o = a_ready_q;
  assign b_ready_o = b_ready_q;
  assign w_ready_o = w_ready_q;
  assign a_accept  = a_valid_i && a_ready_q;
  assign b_accept  = b_valid_i && b_ready_q;
  assign w_accept  = w_valid_i && w_ready_q;

  // QUEUE STATE
  // Port A and port B reads wait in small in-order queues. Each read keeps a
  // mask of the queued writes of its line that were accepted before it.
  logic        a_slot_valid_q[AQueueDepth];
  line_key_t   a_key_q       [AQueueDepth];
  dat_tag_t    a_tag_q       [AQueueDepth];
  write_mask_t a_wait_q      [AQueueDepth];
  a_ptr_t      a_rptr_q;
  a_ptr_t      a_wptr_q;

  logic        b_slot_valid_q[BQueueDepth];
  line_key_t   b_key_q       [BQueueDepth];
  dat_tag_t    b_tag_q       [BQueueDepth];
  write_mask_t b_wait_q      [BQueueDepth];
  b_ptr_t      b_rptr_q;
  b_ptr_t      b_wptr_q;
  wait_t       b_age_q;

  // Writes wait in two line-wide entries. Each keeps a mask of the queued
  // reads of its line that were accepted before it.
  // The coded data of each entry and its strobes are in a RAM.
  logic                    w_valid_q [WriteEntries];
  logic                    w_busy_q  [WriteEntries];  // merge read issued
  line_key_t               w_key_q   [WriteEntries];
  logic                    w_full_q  [WriteEntries];
  wait_t                   w_age_q   [WriteEntries];
  a_mask_t                 w_wait_a_q[WriteEntries];
  b_mask_t                 w_wait_b_q[WriteEntries];
  write_idx_t              w_oldest_q;

  // LANE A MERGE
  // The merged line of a partial write is written from lane A's second stage.
  logic       merge_write;
  bank_t      merge_bank;
  line_key_t  merge_key;
  write_idx_t merge_idx;

  assign merge_write = merge_write_i;
  assign merge_key   = merge_key_i;
  assign merge_bank  = merge_key.bank;
  assign merge_idx   = merge_idx_i;

  // SCHEDULING INPUTS
  a_ptr_t    a_head;
  b_ptr_t    b_head;
  logic      a_head_valid;
  logic      b_head_valid;
  line_key_t a_head_key;
  line_key_t b_head_key;

  assign a_head       = a_rptr_q;
  assign b_head       = b_rptr_q;
  assign a_head_valid = a_slot_valid_q[a_head];
  assign b_head_valid = b_slot_valid_q[b_head];
  assign a_head_key   = a_key_q[a_head];
  assign b_head_key   = b_key_q[b_head];

  // Queued writes of the line of each new read.
  write_mask_t a_new_wait;
  write_mask_t b_new_wait;

  always_comb begin
    for (int unsigned entry = 0; entry < WriteEntries; entry++) begin
      a_new_wait[entry] = w_valid_q[entry] && w_key_q[entry] == a_new_key;
      b_new_wait[entry] = w_valid_q[entry] && w_key_q[entry] == b_new_key;
    end
  end

  // WRITE ELIGIBILITY
  // A write goes when every older read and older write of its line has gone.
  // A full write waits while a merge write goes in its third cycle, because
  // the banks take one write per cycle.
  logic [WriteEntries-1:0] w_ready_to_go;
  logic [WriteEntries-1:0] w_expired;

  always_comb begin
    for (int unsigned entry = 0; entry < WriteEntries; entry++) begin
      write_idx_t other;
      logic       older_same_line;
      other           = other_entry(write_idx_t'(entry));
      older_same_line = w_valid_q[other] && w_oldest_q == other &&
                        w_key_q[other] == w_key_q[entry];
      w_ready_to_go[entry] = w_valid_q[entry] && !w_busy_q[entry] &&
                             staged_i[entry] &&
                             w_wait_a_q[entry] == '0 && w_wait_b_q[entry] == '0 &&
                             !older_same_line &&
                             !(merge_write && merge_bank == w_key_q[entry].bank) &&
                             !(merge_write && w_full_q[entry]);
      w_expired[entry] = (w_age_q[entry] >= wait_t'(WriteWaitLimit));
    end
  end

  function automatic logic pick_second(logic first_ok, logic second_ok, write_idx_t oldest);
    if (first_ok && second_ok) return oldest == write_idx_t'(1);
    return second_ok;
  endfunction

  // BANK ARBITRATION
  // Order: an expired write, an expired port B read, port A (queue head or
  // the new request), port B, then a write that fits in what is left.
  // A new request reads its bank on the hint, which comes from registers,
  // and the late valid only decides whether lane A keeps the line. The bank
  // choice and the macro pins therefore never wait for the pipeline's
  // decision. A read without the hint waits in the queue.
  logic        exp_write_any;
  write_idx_t  exp_write_idx;
  logic        exp_write_merge;
  logic [NumBanks-1:0] bank_taken_write;

  logic        b_slot_free;
  logic        b_ok;
  logic        b_expired;
  logic        b_go_expired;

  logic        a_cand;
  line_key_t   a_cand_key;
  dat_tag_t    a_cand_tag;
  logic        a_go;
  logic        a_fast;

  logic        b_go;

  logic [WriteEntries-1:0] late_write_ok;
  logic        late_write_any;
  write_idx_t  late_write_idx;

  logic        write_go;
  write_idx_t  write_idx;
  logic        full_write;
  logic        merge_read;

  always_comb begin
    logic [WriteEntries-1:0] expired_ok;
    logic [NumBanks-1:0]     taken;

    // expired write
    for (int unsigned entry = 0; entry < WriteEntries; entry++) begin
      expired_ok[entry] = w_ready_to_go[entry] && w_expired[entry];
    end
    exp_write_any    = (expired_ok != '0);
    exp_write_idx    = write_idx_t'(pick_second(expired_ok[0], expired_ok[1], w_oldest_q));
    exp_write_merge  = !w_full_q[exp_write_idx];
    bank_taken_write = '0;
    if (exp_write_any) bank_taken_write[w_key_q[exp_write_idx].bank] = 1'b1;
    taken = bank_taken_write;
    if (merge_write) taken[merge_bank] = 1'b1;

    // expired port B read
    b_slot_free  = b_slot_free_i;
    b_ok         = b_head_valid && b_wait_q[b_head] == '0 && b_slot_free;
    b_expired    = (b_age_q >= wait_t'(BWaitLimit));
    b_go_expired = b_ok && b_expired && !taken[b_head_key.bank];
    if (b_go_expired) taken[b_head_key.bank] = 1'b1;

    // port A
    if (a_head_valid) begin
      a_cand     = (a_wait_q[a_head] == '0);
      a_cand_key = a_head_key;
      a_cand_tag = a_tag_q[a_head];
    end else begin
      a_cand     = a_hint_i && a_ready_q && (a_new_wait == '0);
      a_cand_key = a_new_key;
      a_cand_tag = a_req_i.tag;
    end
    a_go   = a_cand && !(exp_write_any && exp_write_merge) && !taken[a_cand_key.bank];
    a_fast = a_go && !a_head_valid;
    if (a_go) taken[a_cand_key.bank] = 1'b1;

    // port B
    b_go = b_go_expired || (b_ok && !b_expired && !taken[b_head_key.bank]);
    if (b_go) taken[b_head_key.bank] = 1'b1;

    // write in the remaining slots
    // The entry is chosen among the ready ones before the reads take their
    // banks, so the write data mux and key never wait for the read requests.
    // When the chosen entry's bank is taken, the other entry waits as well.
    for (int unsigned entry = 0; entry < WriteEntries; entry++) begin
      late_write_ok[entry] = w_ready_to_go[entry] && !taken[w_key_q[entry].bank] &&
                             (w_full_q[entry] || !a_go);
    end
    late_write_idx = write_idx_t'(pick_second(w_ready_to_go[0], w_ready_to_go[1], w_oldest_q));
    late_write_any = !exp_write_any && late_write_ok[late_write_idx];

    write_go   = exp_write_any || late_write_any;
    write_idx  = exp_write_any ? exp_write_idx : late_write_idx;
    full_write = write_go && w_full_q[write_idx];
    merge_read = write_go && !w_full_q[write_idx];
  end

  // ENTRIES LEAVING
  write_mask_t w_leaving;
  a_mask_t     a_pop_mask;
  b_mask_t     b_pop_mask;
  logic        a_pop;
  logic        a_push;
  logic        a_read;
  logic        b_pop;

  assign a_pop  = a_go && a_head_valid;
  assign a_push = a_accept && !a_fast;
  assign a_read = a_pop || (a_fast && a_valid_i);
  assign b_pop  = b_go;

  always_comb begin
    w_leaving = '0;
    if (full_write) w_leaving[write_idx] = 1'b1;
    if (merge_write) w_leaving[merge_idx] = 1'b1;
    a_pop_mask = '0;
    if (a_pop) a_pop_mask[a_head] = 1'b1;
    b_pop_mask = '0;
    if (b_pop) b_pop_mask[b_head] = 1'b1;
  end

  // PORT A QUEUE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_rptr_q <= '0;
      a_wptr_q <= '0;
      for (int unsigned slot = 0; slot < AQueueDepth; slot++) begin
        a_slot_valid_q[slot] <= 1'b0;
        a_wait_q[slot]       <= '0;
      end
    end else begin
      for (int unsigned slot = 0; slot < AQueueDepth; slot++) begin
        a_wait_q[slot] <= a_wait_q[slot] & ~w_leaving;
      end
      if (a_pop) begin
        a_slot_valid_q[a_head] <= 1'b0;
        a_rptr_q               <= a_rptr_q + 1'b1;
      end
      if (a_push) begin
        a_slot_valid_q[a_wptr_q] <= 1'b1;
        a_wait_q[a_wptr_q]       <= a_new_wait & ~w_leaving;
        a_wptr_q                 <= a_wptr_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (a_push) begin
      a_key_q[a_wptr_q] <= a_new_key;
      a_tag_q[a_wptr_q] <= a_req_i.tag;
    end
  end

  // PORT B QUEUE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_rptr_q <= '0;
      b_wptr_q <= '0;
      b_age_q  <= '0;
      for (int unsigned slot = 0; slot < BQueueDepth; slot++) begin
        b_slot_valid_q[slot] <= 1'b0;
        b_wait_q[slot]       <= '0;
      end
    end else begin
      for (int unsigned slot = 0; slot < BQueueDepth; slot++) begin
        b_wait_q[slot] <= b_wait_q[slot] & ~w_leaving;
      end
      if (b_pop) begin
        b_slot_valid_q[b_head] <= 1'b0;
        b_rptr_q               <= b_rptr_q + 1'b1;
      end
      if (b_accept) begin
        b_slot_valid_q[b_wptr_q] <= 1'b1;
        b_wait_q[b_wptr_q]       <= b_new_wait & ~w_leaving;
        b_wptr_q                 <= b_wptr_q + 1'b1;
      end
      if (b_pop || !b_head_valid) begin
        b_age_q <= '0;
      end else if (b_age_q != '1) begin
        b_age_q <= b_age_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (b_accept) begin
      b_key_q[b_wptr_q] <= b_new_key;
      b_tag_q[b_wptr_q] <= b_req_i.tag;
    end
  end

  // WRITE ENTRIES
  // A new write waits for the queued reads of its line, including one pushed
  // in the same cycle, because same-cycle requests are ordered A, B, W.
  write_idx_t w_alloc_idx;
  a_mask_t    w_new_wait_a;
  b_mask_t    w_new_wait_b;

  always_comb begin
    w_alloc_idx = w_valid_q[0] ? write_idx_t'(1) : write_idx_t'(0);
    for (int unsigned slot = 0; slot < AQueueDepth; slot++) begin
      w_new_wait_a[slot] = a_slot_valid_q[slot] && !a_pop_mask[slot] &&
                           a_key_q[slot] == w_new_key;
    end
    if (a_push && a_new_key == w_new_key) w_new_wait_a[a_wptr_q] = 1'b1;
    for (int unsigned slot = 0; slot < BQueueDepth; slot++) begin
      w_new_wait_b[slot] = b_slot_valid_q[slot] && !b_pop_mask[slot] &&
                           b_key_q[slot] == w_new_key;
    end
    if (b_accept && b_new_key == w_new_key) w_new_wait_b[b_wptr_q] = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_oldest_q <= '0;
      for (int unsigned entry = 0; entry < WriteEntries; entry++) begin
        w_valid_q[entry]  <= 1'b0;
        w_busy_q[entry]   <= 1'b0;
        w_age_q[entry]    <= '0;
        w_wait_a_q[entry] <= '0;
        w_wait_b_q[entry] <= '0;
        w_full_q[entry]   <= 1'b0;
        w_key_q[entry]    <= '0;
      end
    end else begin
      for (int unsigned entry = 0; entry < WriteEntries; entry++) begin
        w_wait_a_q[entry] <= w_wait_a_q[entry] & ~a_pop_mask;
        w_wait_b_q[entry] <= w_wait_b_q[entry] & ~b_pop_mask;
        if (w_valid_q[entry] && w_age_q[entry] != '1) w_age_q[entry] <= w_age_q[entry] + 1'b1;
        if (merge_read && write_idx == write_idx_t'(entry)) w_busy_q[entry] <= 1'b1;
        if (w_leaving[entry]) begin
          w_valid_q[entry] <= 1'b0;
          w_busy_q[entry]  <= 1'b0;
        end
      end
      if (w_accept) begin
        w_valid_q[w_alloc_idx]  <= 1'b1;
        w_busy_q[w_alloc_idx]   <= 1'b0;
        w_age_q[w_alloc_idx]    <= '0;
        w_wait_a_q[w_alloc_idx] <= w_new_wait_a;
        w_wait_b_q[w_alloc_idx] <= w_new_wait_b;
        w_full_q[w_alloc_idx]   <= (w_req_i.strb == '1);
        w_key_q[w_alloc_idx]    <= w_new_key;
      end
      if (w_accept) begin
        w_oldest_q <= (w_valid_q[other_entry(w_alloc_idx)] &&
                       !w_leaving[other_entry(w_alloc_idx)]) ?
                      other_entry(w_alloc_idx) : w_alloc_idx;
      end else if (w_leaving[w_oldest_q]) begin
        w_oldest_q <= other_entry(w_oldest_q);
      end
    end
  end

  logic [WriteEntries-1:0] w_valid_vec;

  always_comb begin
    for (int unsigned entry = 0; entry < WriteEntries; entry++) w_valid_vec[entry] = w_valid_q[entry];
  end

  // READY
  // Each ready is registered and leaves room for one more request.
  logic [$clog2(AQueueDepth+1)-1:0]  a_count_d;
  logic [$clog2(BQueueDepth+1)-1:0]  b_count_d;
  logic [$clog2(WriteEntries+1)-1:0] w_count_d;

  always_comb begin
    a_count_d = '0;
    b_count_d = '0;
    w_count_d = '0;
    for (int unsigned slot = 0; slot < AQueueDepth; slot++) begin
      a_count_d += ($bits(a_count_d))'(a_slot_valid_q[slot] && !a_pop_mask[slot]);
    end
    a_count_d += ($bits(a_count_d))'(a_push);
    for (int unsigned slot = 0; slot < BQueueDepth; slot++) begin
      b_count_d += ($bits(b_count_d))'(b_slot_valid_q[slot] && !b_pop_mask[slot]);
    end
    b_count_d += ($bits(b_count_d))'(b_accept);
    for (int unsigned entry = 0; entry < WriteEntries; entry++) begin
      w_count_d += ($bits(w_count_d))'(w_valid_q[entry] && !w_leaving[entry]);
    end
    w_count_d += ($bits(w_count_d))'(w_accept);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_ready_q <= 1'b0;
      b_ready_q <= 1'b0;
      w_ready_q <= 1'b0;
    end else begin
      a_ready_q <= (a_count_d < ($bits(a_count_d))'(AQueueDepth));
      b_ready_q <= (b_count_d < ($bits(b_count_d))'(BQueueDepth));
      w_ready_q <= (w_count_d < ($bits(w_count_d))'(WriteEntries));
    end
  end

  // BANK REQUESTS
  line_key_t write_key;
  logic      lane_a_issue;
  line_key_t lane_a_key;

  assign write_key    = merge_write ? merge_key : w_key_q[write_idx];
  assign lane_a_issue = a_go || merge_read;
  assign lane_a_key   = a_go ? a_cand_key : w_key_q[write_idx];

  assign lane_a_issue_o = lane_a_issue;
  assign lane_a_read_o  = a_read;
  assign lane_a_key_o   = lane_a_key;
  assign lane_a_tag_o   = a_cand_tag;
  assign merge_read_o   = merge_read;
  assign b_issue_o      = b_go;
  assign b_key_o        = b_head_key;
  assign b_tag_o        = b_tag_q[b_head];
  assign w_accept_o     = w_accept;
  assign w_alloc_idx_o  = w_alloc_idx;
  assign w_valid_o      = w_valid_vec;
  assign w_leaving_o    = w_leaving;
  assign full_write_o   = full_write;
  assign write_idx_o    = write_idx;
  assign write_key_o    = write_key;

  // ASSERTIONS
  `IA_ASSERT_INIT(TwoWriteEntries, WriteEntries == 2)
  `IA_ASSERT_INIT(KeyWidth, KeyBits == $bits(line_key_t))

  `IA_ASSERT(AQueueNoOverflow, a_push |-> !a_slot_valid_q[a_wptr_q])
  `IA_ASSERT(BQueueNoOverflow, b_accept |-> !b_slot_valid_q[b_wptr_q])
  `IA_ASSERT(WriteNoOverflow, w_accept |-> !w_valid_q[w_alloc_idx])
  `IA_ASSERT(OneWritePerCycle, !(full_write && merge_write))
  `IA_ASSERT(MergeEntryBusy, merge_write |-> w_valid_q[merge_idx] && w_busy_q[merge_idx])
  `IA_COVER(FastPathRead, a_fast && a_valid_i)
  `IA_COVER(HintWithoutRead, a_fast && !a_valid_i)
  `IA_COVER(ReadWithoutHint, a_accept && !a_hint_i)
  `IA_COVER(ExpiredWrite, exp_write_any)
  `IA_COVER(ExpiredBRead, b_go_expired)
  `IA_COVER(MergeWrite, merge_write)
  `IA_COVER(ReadWaitsForWrite, a_push && a_new_wait != '0)
  `IA_COVER(WriteWaitsForRead, w_accept && (w_new_wait_a != '0 || w_new_wait_b != '0))
  `IA_COVER(HitReadAndWriteTogether, a_go && full_write)
  `IA_COVER(LoadBesideAccept, (w_valid_vec & ~staged_i) != '0 && w_accept)

endmodule
