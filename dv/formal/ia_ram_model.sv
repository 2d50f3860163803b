// Behavioural single-port RAM with the read timing of ia_ram, standing in for its macro tiling in proofs.
module ia_ram #(
    parameter int unsigned Depth = 256,
    parameter int unsigned Width = 64,
    parameter bit          Macro = 1'b0,
    localparam int unsigned AddrBits = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                clk_i,
    input  logic                ce_i,
    input  logic                we_i,
    input  logic [AddrBits-1:0] addr_i,
    input  logic [   Width-1:0] wdata_i,
    output logic [   Width-1:0] rdata_o
);

  // A word wider than 64 bits is line data, of which the proofs follow only
  // the low three bits, so only those are stored and the rest reads as zero.
  localparam int unsigned Kept = (Width > 64) ? 3 : Width;

  logic [Kept-1:0] mem[Depth];
  logic [Kept-1:0] rdata_q;
  logic            unused_inputs;

  assign unused_inputs = Macro ^ (^wdata_i);

  // Read data changes only on a read and holds through writes and idle cycles.
  always_ff @(posedge clk_i) begin
    if (ce_i) begin
      if (we_i) begin
        mem[addr_i] <= wdata_i[Kept-1:0];
      end else begin
        rdata_q <= mem[addr_i];
      end
    end
  end

  assign rdata_o = Width'(rdata_q);

endmodule
