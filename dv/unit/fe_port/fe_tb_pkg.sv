// Shared state of the front-end testbench: line memory, poison map and per-port settings.
package fe_tb_pkg;

  import ia_llc_pkg::*;

  localparam int unsigned TbPaWidth = ReducedPaWidth;
  localparam int unsigned TbLaBits = TbPaWidth - LineOffsetBits;

  typedef logic [LineBits-1:0] line_t;

  // Line memory as the slices see it. Lines never written hold a pattern
  // derived from the line address.
  line_t slice_mem[la_t];

  // Expected partition and stash setting of each port in the current phase.
  part_t expected_part[NumPorts];
  bit    stash_on[NumPorts];
  int    poison_salt;        // poisoned halves are picked by hash of line, half and salt
  int    poison_per_mille;

  // Slice model timing; fixed mode answers exactly five cycles after acceptance.
  bit    fixed_timing;
  int    rsp_delay_min;
  int    rsp_delay_max;
  int    req_ready_pct;
  int    wd_ready_pct;
  int    rsp_order_random;

  // Client settings, loaded by each client when phase changes
  int    phase;
  int    cfg_reads[NumPorts];
  int    cfg_writes[NumPorts];
  int    cfg_kind[NumPorts];
  int    cfg_ids[NumPorts];
  int    cfg_max_len[NumPorts];
  int    cfg_r_ready_pct[NumPorts];
  int    cfg_b_ready_pct[NumPorts];
  int    cfg_issue_pct[NumPorts];
  logic [AxiUserWidth-1:0] cfg_user[NumPorts];
  bit    client_idle[NumPorts];

  // Reorder-buffer error injection. A double error is armed for one line and
  // half of port 0 while a single read of it is in flight.
  int    rob_single_pct;
  bit    rob_double_armed;
  la_t   rob_double_line;
  int    rob_double_half;
  int    rob_singles;
  int    rob_doubles;
  la_t   slot_line[NumPorts][ia_fe_pkg::ReadSlots];

  // Counters shared by the models
  int    errors;
  int    stash_lines;
  int    write_lines;
  int    read_lines;
  int    poisoned_halves;
  int    revisit_beats;  // beats merged into a half their line had already written
  int    revisit_full;   // full line accesses among the lines with a merged beat
  int    split_wraps;    // WRAP bursts of several lines that come back to their first line

  // Lines of the write requests of each slot, oldest first. A slot can be
  // used again before the B of its burst, so the client takes the oldest
  // line of each slot when it checks the burst at B.
  la_t   wslot_lines[NumPorts][1 << TidBits][$];

  function automatic line_t initial_line(la_t line);
    line_t value;
    logic [31:0] seed;
    seed = 32'(line) * 32'h9e3779b1 ^ 32'h5bd1e995;
    for (int unsigned word = 0; word < LineBits / 32; word++) begin
      seed = seed ^ (seed << 13);
      seed = seed ^ (seed >> 17);
      seed = seed ^ (seed << 5);
      value[word*32+:32] = seed ^ 32'(word) ^ 32'(line >> 20);
    end
    return value;
  endfunction

  function automatic line_t read_line(la_t line);
    if (slice_mem.exists(line)) return slice_mem[line];
    return initial_line(line);
  endfunction

  function automatic bit half_poisoned(la_t line, int half);
    logic [31:0] mix;
    if (poison_per_mille == 0) return 1'b0;
    mix = 32'(line) * 32'h85ebca6b ^ 32'(half) * 32'hc2b2ae35 ^ 32'(poison_salt);
    mix = mix ^ (mix >> 15);
    mix = mix * 32'h27d4eb2d;
    mix = mix ^ (mix >> 13);
    return (mix % 1000) < 32'(poison_per_mille);
  endfunction

  // Slice of a line, written out from the address map: the low two bits of
  // the line address XOR every other two-bit group above them.
  function automatic int unsigned expected_slice(la_t line);
    logic [1:0] fold;
    fold = line[1:0];
    for (int unsigned group = 1; group < LaWidth / 2; group++) begin
      fold = fold ^ line[2*group+:2];
    end
    return int'(fold);
  endfunction

  function automatic void tb_error(string message);
    errors++;
    if (errors < 20) $error("%s", message);
  endfunction

endpackage
