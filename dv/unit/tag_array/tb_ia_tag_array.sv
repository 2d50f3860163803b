// Testbench of the tag array: initialization, forwarding, write buffer and error injection.
module tb_ia_tag_array;

  import ia_llc_pkg::*;

  parameter int unsigned SetsPerSlice = 256;
  parameter int unsigned RandomCycles = 20000;

  localparam int unsigned SetBits = $clog2(SetsPerSlice);
  localparam int unsigned RowsPerBank = SetsPerSlice / NumBanks;
  localparam int unsigned WatchdogCycles = 200000;

  logic               clk;
  logic               rst_n;
  logic               init_done;
  logic               rd_valid;
  set_t               rd_set;
  logic               rd_stall;
  tag_code_row_t      rd_row;
  tag_row_t           rd_fixed;
  logic [NumWays-1:0] rd_corr;
  logic [NumWays-1:0] rd_uncorr;
  logic               wr_valid;
  set_t               wr_set;
  tag_row_t           wr_row;

  ia_tag_array #(
    .SetsPerSlice(SetsPerSlice)
  ) dut (
    .clk_i      (clk),
    .rst_ni     (rst_n),
    .init_done_o(init_done),
    .rd_valid_i (rd_valid),
    .rd_set_i   (rd_set),
    .rd_stall_o (rd_stall),
    .rd_row_o   (rd_row),
    .rd_fixed_o (rd_fixed),
    .rd_corr_o  (rd_corr),
    .rd_uncorr_o(rd_uncorr),
    .wr_valid_i (wr_valid),
    .wr_set_i   (wr_set),
    .wr_row_i   (wr_row)
  );

  // REFERENCE CHECK BITS
  // The encoder alone (tested on its own) gives the expected check bits of
  // the model row of the read in flight; its input is set when the read is
  // driven and has settled by the time the result is checked.
  tag_row_t                             ref_row;
  logic [NumWays-1:0][TagCheckBits-1:0] ref_check;

  for (genvar way = 0; way < NumWays; way++) begin : gen_ref_enc
    ia_secded_enc #(
      .DataBits (TagEntryBits),
      .CheckBits(TagCheckBits)
    ) u_enc (
      .data_i (ref_row[way]),
      .check_o(ref_check[way])
    );
  end

  // CLOCK AND WATCHDOG
  longint unsigned cycle;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) $fatal(1, "TEST FAILED: watchdog at cycle %0d", cycle);
  end

  // RANDOM NUMBERS
  int unsigned rng_state;

  function automatic int unsigned next_random();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic tag_entry_t random_entry();
    tag_entry_t entry;
    entry = tag_entry_t'({next_random(), next_random()});
    return entry;
  endfunction

  function automatic tag_row_t random_row();
    tag_row_t row;
    for (int unsigned way = 0; way < NumWays; way++) row[way] = random_entry();
    return row;
  endfunction

  // MODEL AND SCOREBOARD
  tag_row_t model[SetsPerSlice];
  int       errors;
  int       reads_checked;
  int       stall_cycles;

  // expected result of the read of the previous cycle
  logic               pending_valid;
  tag_row_t           pending_row;
  logic [NumWays-1:0] pending_corr;
  logic [NumWays-1:0] pending_uncorr;
  logic               pending_raw_check;  // raw row must equal the encoded model

  task automatic fail(string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
  endtask

  // Called just after a falling edge: checks the read of the cycle before.
  task automatic check_pending();
    if (!pending_valid) return;
    reads_checked++;
    if (rd_fixed !== pending_row) begin
      fail($sformatf("corrected row %h, expected %h", rd_fixed, pending_row));
    end
    if (rd_corr !== pending_corr || rd_uncorr !== pending_uncorr) begin
      fail($sformatf("flags corr %h uncorr %h, expected %h %h", rd_corr, rd_uncorr,
                     pending_corr, pending_uncorr));
    end
    if (pending_raw_check) begin
      for (int unsigned way = 0; way < NumWays; way++) begin
        if (rd_row[way].entry !== pending_row[way] || rd_row[way].check !== ref_check[way]) begin
          fail($sformatf("raw word %0d is %h, expected entry %h check %h", way, rd_row[way],
                         pending_row[way], ref_check[way]));
        end
      end
    end
  endtask

  // Drives one cycle: a read (if asked and allowed) and a write, then waits
  // for the next falling edge and checks the read.
  task automatic step(input logic do_read, input int unsigned read_set, input logic do_write,
                      input int unsigned write_set, input tag_row_t write_row,
                      input logic [NumWays-1:0] expect_corr = '0,
                      input logic [NumWays-1:0] expect_uncorr = '0,
                      input logic raw_check = 1'b1);
    rd_valid = do_read;
    rd_set   = set_t'(read_set);
    wr_valid = do_write;
    wr_set   = set_t'(write_set);
    wr_row   = write_row;
    if (do_write) model[write_set] = write_row;
    pending_valid     = do_read;
    pending_row       = model[read_set];
    pending_corr      = expect_corr;
    pending_uncorr    = expect_uncorr;
    pending_raw_check = raw_check;
    if (do_read) ref_row = model[read_set];
    if (rd_stall) stall_cycles++;
    @(negedge clk);
    check_pending();
  endtask

  task automatic idle(int unsigned cycles);
    for (int unsigned count = 0; count < cycles; count++) begin
      step(1'b0, 0, 1'b0, 0, '0);
    end
  endtask

  // BACKDOOR
  task automatic flip_bit(int unsigned set, int unsigned way, int unsigned bit_in_word);
    int unsigned bank;
    int unsigned row;
    int unsigned bit_index;
    bank      = set % NumBanks;
    row       = set / NumBanks;
    bit_index = way * TagWordBits + bit_in_word;
    case (bank)
      0: dut.gen_bank[0].u_ram.backdoor_flip(row, bit_index);
      1: dut.gen_bank[1].u_ram.backdoor_flip(row, bit_index);
      2: dut.gen_bank[2].u_ram.backdoor_flip(row, bit_index);
      3: dut.gen_bank[3].u_ram.backdoor_flip(row, bit_index);
      4: dut.gen_bank[4].u_ram.backdoor_flip(row, bit_index);
      5: dut.gen_bank[5].u_ram.backdoor_flip(row, bit_index);
      6: dut.gen_bank[6].u_ram.backdoor_flip(row, bit_index);
      default: dut.gen_bank[7].u_ram.backdoor_flip(row, bit_index);
    endcase
  endtask

  function automatic logic [TagRowBits-1:0] peek_row(int unsigned bank, int unsigned row);
    case (bank)
      0: return dut.gen_bank[0].u_ram.backdoor_read(row);
      1: return dut.gen_bank[1].u_ram.backdoor_read(row);
      2: return dut.gen_bank[2].u_ram.backdoor_read(row);
      3: return dut.gen_bank[3].u_ram.backdoor_read(row);
      4: return dut.gen_bank[4].u_ram.backdoor_read(row);
      5: return dut.gen_bank[5].u_ram.backdoor_read(row);
      6: return dut.gen_bank[6].u_ram.backdoor_read(row);
      default: return dut.gen_bank[7].u_ram.backdoor_read(row);
    endcase
  endfunction

  // TESTS
  task automatic test_init();
    int unsigned init_cycles;
    tag_code_row_t stored;

    rd_valid = 1'b0;
    wr_valid = 1'b0;
    rd_set   = '0;
    wr_set   = '0;
    wr_row   = '0;
    rst_n    = 1'b0;
    repeat (3) @(negedge clk);
    if (init_done !== 1'b0) fail("init_done high in reset");
    rst_n = 1'b1;
    init_cycles = 0;
    do begin
      if (rd_stall !== 1'b0) fail("stall during initialization");
      @(negedge clk);
      init_cycles++;
    end while (init_done !== 1'b1 && init_cycles <= 2 * RowsPerBank);
    if (init_cycles != RowsPerBank) begin
      fail($sformatf("initialization took %0d cycles, expected %0d", init_cycles, RowsPerBank));
    end
    $display("initialization: %0d cycles", init_cycles);

    // every stored row is the all-zero row with its check bits
    ref_row = '0;
    @(negedge clk);
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      for (int unsigned row = 0; row < RowsPerBank; row++) begin
        stored = peek_row(bank, row);
        for (int unsigned way = 0; way < NumWays; way++) begin
          if (stored[way].entry !== '0 || stored[way].check !== ref_check[way]) begin
            fail($sformatf("bank %0d row %0d way %0d stored %h after init", bank, row, way,
                           stored[way]));
          end
        end
      end
    end
    if (ref_check[0] !== '0) $display("note: the all-zero entry has check bits %h", ref_check[0]);

    // every row reads back invalid with a zero syndrome; the first cycle
    // after initialization also writes the last set
    for (int unsigned set = 0; set < SetsPerSlice; set++) model[set] = '0;
    step(1'b1, 0, 1'b1, SetsPerSlice - 1, random_row());
    for (int unsigned set = 1; set < SetsPerSlice; set++) begin
      step(1'b1, set, 1'b0, 0, '0);
    end
    idle(1);
  endtask

  // Reset lands in the middle of a cycle with a read and a write driven and
  // the buffer in use; initialization then starts over.
  task automatic test_reset_in_traffic();
    for (int unsigned trial = 0; trial < 3; trial++) begin
      for (int unsigned count = 0; count < 200 + 37 * trial; count++) begin
        step(!rd_stall, NumBanks * (next_random() % 4) + 2, 1'b1,
             NumBanks * (next_random() % 4) + 2, random_row());
      end
      rd_valid = !rd_stall;
      wr_valid = 1'b1;
      @(posedge clk);
      #2;
      rst_n = 1'b0;
      pending_valid = 1'b0;
      @(negedge clk);
      if (init_done !== 1'b0 || rd_stall !== 1'b0) fail("init_done or stall high in reset");
      test_init();
    end
  endtask

  task automatic test_forwarding();
    tag_row_t row_a;
    tag_row_t row_b;
    int unsigned set;
    int unsigned other;

    // same-cycle write to the read set
    set   = 5;
    row_a = random_row();
    step(1'b1, set, 1'b1, set, row_a);
    idle(2);

    // write meets a read of another set in its bank, then read from the buffer
    set   = 3;
    other = 3 + NumBanks;
    row_a = random_row();
    step(1'b1, other, 1'b1, set, row_a);
    step(1'b1, set, 1'b0, 0, '0);
    // overwrite a buffered row, read it in the same cycle
    row_b = random_row();
    step(1'b1, other, 1'b1, set, random_row());
    step(1'b1, set, 1'b1, set, row_b);
    step(1'b1, set, 1'b0, 0, '0);
    idle(4);
    step(1'b1, set, 1'b0, 0, '0);
  endtask

  task automatic test_random(int unsigned cycles, int unsigned set_pool);
    int unsigned read_set;
    int unsigned write_set;
    logic do_read;
    logic do_write;
    for (int unsigned count = 0; count < cycles; count++) begin
      do_read   = (next_random() % 8 != 0) && !rd_stall;
      do_write  = (next_random() % 4 != 0);
      read_set  = next_random() % set_pool;
      write_set = next_random() % set_pool;
      if (set_pool < SetsPerSlice) begin
        read_set  = (read_set * 37) % SetsPerSlice;
        write_set = (write_set * 37) % SetsPerSlice;
      end
      step(do_read, read_set, do_write, write_set, random_row());
    end
    idle(8);
  endtask

  // A read of one bank every cycle and a write to other sets of that bank
  // every cycle fill the buffer; the stall must let it drain.
  task automatic test_stall();
    int unsigned stalls_before;
    int unsigned read_set;
    stalls_before = stall_cycles;
    for (int unsigned count = 0; count < 400; count++) begin
      read_set = NumBanks * (next_random() % RowsPerBank) + 6;
      step(!rd_stall, read_set, 1'b1, NumBanks * (next_random() % RowsPerBank) + 6,
           random_row());
    end
    idle(8);
    for (int unsigned row = 0; row < RowsPerBank; row++) begin
      step(1'b1, NumBanks * row + 6, 1'b0, 0, '0);
    end
    if (stall_cycles == stalls_before) fail("stall never asserted under a read every cycle");
    $display("stall test: %0d stall cycles in 400", stall_cycles - stalls_before);
  endtask

  task automatic test_errors();
    tag_row_t            row;
    logic [NumWays-1:0]  flag;
    int unsigned         set;
    int unsigned         way;
    int unsigned         first_bit;
    int unsigned         second_bit;

    for (int unsigned trial = 0; trial < 64; trial++) begin
      set = next_random() % SetsPerSlice;
      way = next_random() % NumWays;
      row = random_row();
      step(1'b0, 0, 1'b1, set, row);
      idle(6);
      flag = '0;
      flag[way] = 1'b1;

      // single-bit error, entry or check bit
      first_bit = next_random() % TagWordBits;
      flip_bit(set, way, first_bit);
      step(1'b1, set, 1'b0, 0, '0, flag, '0, 1'b0);
      if (rd_row[way] === {ref_check[way], row[way]}) fail("raw row does not show the flip");

      // a same-cycle rewrite is forwarded without the stored error flags
      step(1'b1, set, 1'b1, set, row);
      idle(6);
      flip_bit(set, way, first_bit);

      // second bit in the same word: uncorrectable
      second_bit = (first_bit + 1 + next_random() % (TagWordBits - 1)) % TagWordBits;
      flip_bit(set, way, second_bit);
      rd_valid = 1'b1;
      rd_set   = set_t'(set);
      wr_valid = 1'b0;
      pending_valid = 1'b0;
      @(negedge clk);
      reads_checked++;
      if (rd_uncorr !== flag || rd_corr !== '0) begin
        fail($sformatf("double error flags corr %h uncorr %h, expected uncorr %h", rd_corr,
                       rd_uncorr, flag));
      end
      for (int unsigned other = 0; other < NumWays; other++) begin
        if (other != way && rd_fixed[other] !== row[other]) fail("clean way changed");
      end

      // a same-cycle rewrite is forwarded without the stored error flags
      step(1'b1, set, 1'b1, set, row);
      idle(6);
      step(1'b1, set, 1'b0, 0, '0);
    end
  endtask

  // MAIN
  initial begin
    int unsigned seed;
    errors        = 0;
    reads_checked = 0;
    stall_cycles  = 0;
    pending_valid = 1'b0;
    cycle         = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state = (seed == 0) ? 32'h1234_5678 : seed;
    rst_n = 1'b0;
    @(negedge clk);

    test_init();
    test_forwarding();
    test_random(RandomCycles / 2, 24);
    test_random(RandomCycles / 2, SetsPerSlice);
    test_reset_in_traffic();
    test_stall();
    test_errors();

    $display("reads checked: %0d, errors: %0d", reads_checked, errors);
    if (errors == 0 && reads_checked > RandomCycles / 2) begin
      $display("TEST PASSED");
    end else begin
      $error("TEST FAILED");
    end
    $finish;
  end

endmodule
