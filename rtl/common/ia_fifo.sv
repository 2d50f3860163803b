// Synchronous FIFO in flops with valid/ready on both sides.
module ia_fifo #(
  parameter int unsigned Depth = 4,
  parameter type         T     = logic [7:0],
  localparam int unsigned CountBits = $clog2(Depth + 1)
) (
  input  logic                 clk_i,
  input  logic                 rst_ni,
  input  logic                 clear_i,
  input  logic                 in_valid_i,
  output logic                 in_ready_o,
  input  T                     in_data_i,
  output logic                 out_valid_o,
  input  logic                 out_ready_i,
  output T                     out_data_o,
  output logic [CountBits-1:0] count_o
);

  `include "ia_assert.svh"

  localparam int unsigned PtrBits = (Depth > 1) ? $clog2(Depth) : 1;

  T                     storage_q[Depth];
  logic [PtrBits-1:0]   read_ptr_q;
  logic [PtrBits-1:0]   write_ptr_q;
  logic [CountBits-1:0] count_q;
  logic                 push;
  logic                 pop;

  assign in_ready_o  = (count_q != CountBits'(Depth));
  assign out_valid_o = (count_q != '0);
  assign out_data_o  = storage_q[read_ptr_q];
  assign count_o     = count_q;
  assign push        = in_valid_i && in_ready_o;
  assign pop         = out_valid_o && out_ready_i;

  function automatic logic [PtrBits-1:0] next_ptr(logic [PtrBits-1:0] ptr);
    return (ptr == PtrBits'(Depth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // POINTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_ptr_q  <= '0;
      write_ptr_q <= '0;
      count_q     <= '0;
    end else if (clear_i) begin
      read_ptr_q  <= '0;
      write_ptr_q <= '0;
      count_q     <= '0;
    end else begin
      if (push) write_ptr_q <= next_ptr(write_ptr_q);
      if (pop) read_ptr_q <= next_ptr(read_ptr_q);
      count_q <= count_q + CountBits'(push) - CountBits'(pop);
    end
  end

  // STORAGE
  // Payload needs no reset; the count qualifies every read.
  always_ff @(posedge clk_i) begin
    if (push) storage_q[write_ptr_q] <= in_data_i;
  end

  `IA_ASSERT_INIT(DepthNonZero, Depth >= 1)
  `IA_ASSERT(NoOverflow, in_valid_i |-> in_ready_o || !push)
  `IA_ASSERT(CountInRange, count_q <= CountBits'(Depth))
  `IA_ASSERT(NoUnderflow, pop |-> count_q != '0)

endmodule
