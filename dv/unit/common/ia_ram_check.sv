// Random front-door and backdoor traffic on one RAM wrapper against an array model.
module ia_ram_check #(
  parameter int unsigned Depth           = 256,
  parameter int unsigned Width           = 64,
  parameter int unsigned ExpectedColumns = 0,  // macros per row group, 0 for flops
  parameter int unsigned ExpectedPadded  = 0,  // summed macro width, 0 for flops
  parameter int unsigned Cycles          = 4000
) (
  input  logic clk_i,
  output logic done_o,
  output int   errors_o,
  output int   checks_o
);

  localparam int unsigned AddrBits = (Depth > 1) ? $clog2(Depth) : 1;

  logic                ce;
  logic                we;
  logic [AddrBits-1:0] addr;
  logic [Width-1:0]    wdata;
  logic [Width-1:0]    rdata;

  logic [Width-1:0]    model[Depth];
  logic [Width-1:0]    expected;

  ia_ram #(
    .Depth(Depth),
    .Width(Width)
  ) u_ram (
    .clk_i  (clk_i),
    .ce_i   (ce),
    .we_i   (we),
    .addr_i (addr),
    .wdata_i(wdata),
    .rdata_o(rdata)
  );

  function automatic logic [Width-1:0] random_word();
    logic [Width+31:0] word;
    word = '0;
    for (int unsigned chunk = 0; chunk < Width; chunk += 32) word[chunk+:32] = $urandom();
    return Width'(word);
  endfunction

  // Half the accesses go to a few hot addresses so reads often follow writes.
  function automatic logic [AddrBits-1:0] random_addr();
    if ($urandom_range(1) == 0) return AddrBits'($urandom_range(3));
    if ($urandom_range(1) == 0) return AddrBits'(Depth - 1 - $urandom_range(3));
    return AddrBits'($urandom_range(Depth - 1));
  endfunction

  task automatic fail(string what);
    $error("ia_ram %0dx%0d: %s", Depth, Width, what);
    errors_o++;
  endtask

  task automatic compare_backdoor(int unsigned address);
    logic [Width-1:0] word;
    word = u_ram.backdoor_read(address);
    checks_o++;
    if (word !== model[address]) begin
      fail($sformatf("backdoor read of %0d gave %h, model %h", address, word, model[address]));
    end
  endtask

  initial begin
    bit read_done;
    done_o    = 1'b0;
    errors_o  = 0;
    checks_o  = 0;
    ce        = 1'b0;
    we        = 1'b0;
    addr      = '0;
    wdata     = '0;
    read_done = 1'b0;

    // tiling chosen at elaboration
    checks_o++;
    if (ExpectedColumns == 0) begin
      if (!u_ram.UseFlops) fail("expected a flop array");
    end else if (u_ram.UseFlops) begin
      fail("expected a macro array");
    end

    // fill through the backdoor, then read every word back
    for (int unsigned address = 0; address < Depth; address++) begin
      model[address] = random_word();
      u_ram.backdoor_write(address, model[address]);
    end
    for (int unsigned address = 0; address < Depth; address++) begin
      compare_backdoor(address);
    end

    @(posedge clk_i);
    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      // one random access or an idle cycle
      ce    <= ($urandom_range(3) != 0);
      we    <= ($urandom_range(1) == 0);
      addr  <= random_addr();
      wdata <= random_word();
      @(posedge clk_i);
      #1;
      if (ce && we) begin
        model[addr] = wdata;
      end else if (ce) begin
        expected  = model[addr];
        read_done = 1'b1;
      end

      // read data shows the last read and holds through writes and idles
      if (read_done) begin
        checks_o++;
        if (rdata !== expected) fail($sformatf("cycle %0d read data %h, expected %h", cycle,
                                               rdata, expected));
      end

      // occasional error injection and backdoor comparison
      if ($urandom_range(15) == 0) begin
        int unsigned address;
        int unsigned bit_index;
        address   = $urandom_range(Depth - 1);
        bit_index = $urandom_range(Width - 1);
        u_ram.backdoor_flip(address, bit_index);
        model[address][bit_index] = ~model[address][bit_index];
      end
      if ($urandom_range(7) == 0) compare_backdoor($urandom_range(Depth - 1));
    end

    ce <= 1'b0;
    @(posedge clk_i);
    for (int unsigned address = 0; address < Depth; address++) begin
      compare_backdoor(address);
    end
    $display("ia_ram %0dx%0d: %0d checks, %0d errors", Depth, Width, checks_o, errors_o);
    done_o = 1'b1;
  end

  if (ExpectedColumns != 0) begin : gen_tiling
    initial begin
      #0;
      if (u_ram.Columns != ExpectedColumns ||
          u_ram.PaddedWidth != ExpectedPadded) begin
        $error("ia_ram %0dx%0d: tiling %0d macros of %0d bits, expected %0d of %0d", Depth, Width,
               u_ram.Columns, u_ram.PaddedWidth, ExpectedColumns,
               ExpectedPadded);
        errors_o++;
      end
    end
  end

endmodule
