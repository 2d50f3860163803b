// Single-port RAM: flops for small arrays, otherwise tiled onto the ASAP7 fakeram macros.
module ia_ram #(
    parameter int unsigned Depth = 256,
    parameter int unsigned Width = 64,
    parameter bit          Macro = 1'b0,  // a macro even where flops would be smaller
    localparam int unsigned AddrBits = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                clk_i,
    input  logic                ce_i,
    input  logic                we_i,
    input  logic [AddrBits-1:0] addr_i,
    input  logic [   Width-1:0] wdata_i,
    output logic [   Width-1:0] rdata_o
);

  `include "ia_assert.svh"

  // MACRO CATALOGUE
  // Kinds are grouped by depth. The first kind of a family is its widest.
  localparam int unsigned KindNone = 15;
  localparam int unsigned KindFlops = 14;
  localparam int unsigned MaxCover = 4;  // macros covering the remainder width

  typedef enum int unsigned {
    FamilyFlops = 0,
    Family64    = 1,
    Family128   = 2,
    Family256   = 3
  } family_e;

  function automatic int unsigned kind_width(int unsigned kind);
    case (kind)
      0: return 256;  // fakeram7_256x256
      1: return 128;  // fakeram_256x128
      2: return 64;  // fakeram_256x64
      3: return 34;  // fakeram7_256x34
      4: return 32;  // fakeram7_256x32
      5: return 256;  // fakeram7_64x256
      6: return 28;  // fakeram7_64x28
      7: return 25;  // fakeram7_64x25
      8: return 22;  // fakeram_64x22
      9: return 21;  // fakeram7_64x21
      10: return 20;  // fakeram_64x20
      11: return 64;  // fakeram7_128x64
      default: return 0;
    endcase
  endfunction

  function automatic int unsigned family_first(family_e family);
    case (family)
      Family64:  return 5;
      Family128: return 11;
      default:   return 0;
    endcase
  endfunction

  function automatic int unsigned family_kinds(family_e family);
    case (family)
      Family64:  return 6;
      Family128: return 1;
      default:   return 5;
    endcase
  endfunction

  function automatic int unsigned family_depth(family_e family);
    case (family)
      Family64:  return 64;
      Family128: return 128;
      default:   return 256;
    endcase
  endfunction

  // TILING
  // The width is covered by as many of the family's widest macro as fit, and
  // the remainder by up to four macros of the family, choosing the least
  // wasted bits and then the fewest macros.
  function automatic logic [MaxCover-1:0][3:0] remainder_cover(family_e family,
                                                               int unsigned remainder);
    logic [MaxCover-1:0][3:0] best;
    int unsigned best_total;
    int unsigned best_count;
    int unsigned first;
    int unsigned kinds;
    int unsigned total;
    int unsigned count;
    int unsigned pick[MaxCover];

    best       = {MaxCover{4'(KindNone)}};
    best_total = '1;
    best_count = '1;
    first      = family_first(family);
    kinds      = family_kinds(family);
    if (remainder == 0) return best;

    // Index kinds stands for an unused slot, and slots never decrease in index.
    for (int unsigned pick0 = 0; pick0 < kinds; pick0++) begin
      for (int unsigned pick1 = pick0; pick1 <= kinds; pick1++) begin
        for (int unsigned pick2 = pick1; pick2 <= kinds; pick2++) begin
          for (int unsigned pick3 = pick2; pick3 <= kinds; pick3++) begin
            pick  = '{pick0, pick1, pick2, pick3};
            total = 0;
            count = 0;
            for (int unsigned slot = 0; slot < MaxCover; slot++) begin
              if (pick[slot] < kinds) begin
                total += kind_width(first + pick[slot]);
                count++;
              end
            end
            if (total >= remainder &&
                (total < best_total || (total == best_total && count < best_count))) begin
              best_total = total;
              best_count = count;
              for (int unsigned column = 0; column < MaxCover; column++) begin
                best[column] = (pick[column] < kinds) ? 4'(first + pick[column]) : 4'(KindNone);
              end
            end
          end
        end
      end
    end
    return best;
  endfunction

  function automatic int unsigned column_count(family_e family, int unsigned width);
    logic [MaxCover-1:0][3:0] chosen;
    int unsigned count;
    int unsigned widest;
    widest = kind_width(family_first(family));
    chosen = remainder_cover(family, width % widest);
    count  = width / widest;
    for (int unsigned column = 0; column < MaxCover; column++) begin
      if (chosen[column] != 4'(KindNone)) count++;
    end
    return count;
  endfunction

  function automatic int unsigned column_kind(family_e family, int unsigned width,
                                              int unsigned column);
    logic [MaxCover-1:0][3:0] chosen;
    int unsigned widest;
    widest = kind_width(family_first(family));
    chosen = remainder_cover(family, width % widest);
    if (column < width / widest) return family_first(family);
    return int'(chosen[column-width/widest]);
  endfunction

  function automatic int unsigned column_offset(family_e family, int unsigned width,
                                                int unsigned column);
    int unsigned offset;
    offset = 0;
    for (int unsigned previous = 0; previous < column; previous++) begin
      offset += kind_width(column_kind(family, width, previous));
    end
    return offset;
  endfunction

  function automatic family_e choose_family(int unsigned depth, int unsigned width);
    if (depth * width <= 4096 && !Macro) return FamilyFlops;
    if (depth <= 64) return Family64;
    if (depth <= 128) return Family128;
    return Family256;
  endfunction

  localparam family_e Family = choose_family(Depth, Width);
  localparam bit UseFlops = (Family == FamilyFlops);
  localparam int unsigned MacroDepth = UseFlops ? Depth : family_depth(Family);
  localparam int unsigned MacroAddrBits = UseFlops ? AddrBits : $clog2(MacroDepth);
  localparam int unsigned RowGroups = (Depth + MacroDepth - 1) / MacroDepth;
  localparam int unsigned RowBits = (RowGroups > 1) ? $clog2(RowGroups) : 1;
  localparam int unsigned Columns = UseFlops ? 1 : column_count(Family, Width);
  localparam int unsigned NumMacros = RowGroups * Columns;
  localparam int unsigned PaddedWidth = UseFlops ? Width : column_offset(Family, Width, Columns);

  `IA_ASSERT_INIT(DepthNonZero, Depth >= 1)
  `IA_ASSERT_INIT(WidthNonZero, Width >= 1)
  `IA_ASSERT_INIT(RowBitsMatch, RowGroups == 1 || RowBits == AddrBits - MacroAddrBits)

  logic [MacroAddrBits-1:0]                  macro_addr;
  logic [      RowBits-1:0]                  row;
  logic [  PaddedWidth-1:0]                  padded_wdata;
  logic [    RowGroups-1:0][PaddedWidth-1:0] row_rdata;

  assign macro_addr   = MacroAddrBits'(addr_i);
  assign padded_wdata = PaddedWidth'(wdata_i);

  // ROW GROUPS
  if (RowGroups > 1) begin : gen_read_mux
    logic [RowBits-1:0] read_row_q;

    assign row = addr_i[AddrBits-1:MacroAddrBits];

    // The select moves only on a read so the output holds like one macro.
    always_ff @(posedge clk_i) begin
      if (ce_i && !we_i) read_row_q <= row;
    end

    assign rdata_o = Width'(row_rdata[read_row_q]);
  end else begin : gen_read_direct
    assign row     = '0;
    assign rdata_o = Width'(row_rdata[0]);
  end

  // ARRAY
  for (genvar index = 0; index < NumMacros; index++) begin : gen_macro
    localparam int unsigned Row = index / Columns;
    localparam int unsigned Column = index % Columns;
    localparam int unsigned Kind = UseFlops ? KindFlops : column_kind(Family, Width, Column);
    localparam int unsigned MacroWidth = UseFlops ? Width : kind_width(Kind);
    localparam int unsigned Offset = UseFlops ? 0 : column_offset(Family, Width, Column);

    logic                  macro_ce;
    logic [MacroWidth-1:0] macro_wdata;
    logic [MacroWidth-1:0] macro_rdata;

    assign macro_ce    = ce_i && (row == RowBits'(Row));
    assign macro_wdata = padded_wdata[Offset+:MacroWidth];
    assign row_rdata[Row][Offset+:MacroWidth] = macro_rdata;

    case (Kind)
      KindFlops: begin : gen_ram
        // The block carries a macro's instance and array names so that the
        // error-injection path is the same for every kind.
        if (1) begin : u_macro
          logic [MacroWidth-1:0] mem     [Depth];
          logic [MacroWidth-1:0] rdata_q;

          // A plain always block, because error injection writes the array.
          always @(posedge clk_i) begin
            if (macro_ce) begin
              if (we_i) begin
                mem[macro_addr] <= macro_wdata;
              end else begin
                rdata_q <= mem[macro_addr];
              end
            end
          end

          assign macro_rdata = rdata_q;
        end
      end
      0: begin : gen_ram
        fakeram7_256x256 u_macro (
            .clk    (clk_i),
            .ce_in  (macro_ce),
            .we_in  (we_i),
            .addr_in(macro_addr),
            .wd_in  (macro_wdata),
            .rd_out (macro_rdata)
        );
      end
      1: begin : gen_ram
        fakeram_256x128 u_macro (
            .clk    (clk_i),
            .ce_in  (macro_ce),
            .we_in  (we_i),
            .addr_in(macro_addr),
            .wd_in  (macro_wdata),
            .rd_out (macro_rdata)
        );
      end
      2: begin : gen_ram
        fakeram_256x64 u_macro (
            .clk    (clk_i),
            .ce_in  (macro_ce),
            .we_in  (we_i),
            .addr_in(macro_addr),
            .wd_in  (macro_wdata),
            .rd_out (macro_rdata)
        );
      end
      3: begin : gen_ram
        fakeram7_256x34 u_macro (
            .clk    (clk_i),
            .ce_in  (macro_ce),
            .we_in  (we_i),
            .addr_in(macro_addr),
            .wd_in  (macro_wdata),
            .rd_out (macro_rdata)
        );
      end
      4: begin : gen_ram
        fakeram7_256x32 u_macro (
            .clk    (clk_i),
            .ce_in  (macro_ce),
            .we_in  (we_i),
            .addr_in(macro_addr),
            .wd_in  (macro_wdata),
            .rd_out (macro_rdata)
        );
      end
      5: begin : gen_ram
        fakeram7_64x256 u_macro (
            .clk    (clk_i),
            .ce_in  (macro_ce),
            .we_in  (we_i),
            .addr_in(macro_addr),
            .wd_in  (macro_wdata),
            .rd_out (macro_rdata)
        );
      end
      6: begin : gen_ram
        fakeram7_64x28 u_macro (
            .clk    (clk_i),
            .ce_in  (macro_ce),
            .we_in  (we_i),
            .addr_in(macro_addr),
            .wd_in  (macro_wdata),
            .rd_out (macro_rdata)
        );
      end
      7: begin : gen_ram
        fakeram7_64x25 u_macro (
            .clk    (clk_i),
            .ce_in  (macro_ce),
            .we_in  (we_i),
            .addr_in(macro_addr),
            .wd_in  (macro_wdata),
            .rd_out (macro_rdata)
        );
      end
      8: begin : gen_ram
        fakeram_64x22 u_macro (
            .clk    (clk_i),
            .ce_in  (macro_ce),
            .we_in  (we_i),
            .addr_in(macro_addr),
            .wd_in  (macro_wdata),
            .rd_out (macro_rdata)
        );
      end
      9: begin : gen_ram
        fakeram7_64x21 u_macro (
            .clk    (clk_i),
            .ce_in  (macro_ce),
            .we_in  (we_i),
            .addr_in(macro_addr),
            .wd_in  (macro_wdata),
            .rd_out (macro_rdata)
        );
      end
      10: begin : gen_ram
        fakeram_64x20 u_macro (
            .clk    (clk_i),
            .ce_in  (macro_ce),
            .we_in  (we_i),
            .addr_in(macro_addr),
            .wd_in  (macro_wdata),
            .rd_out (macro_rdata)
        );
      end
      default:
      begin : gen_ram
        fakeram7_128x64 u_macro (
            .clk    (clk_i),
            .ce_in  (macro_ce),
            .we_in  (we_i),
            .addr_in(macro_addr),
            .wd_in  (macro_wdata),
            .rd_out (macro_rdata)
        );
      end
    endcase

`ifndef SYNTHESIS
    // BACKDOOR CHAIN
    // A generate index must be constant, so each macro calls its predecessor
    // and the last one answers for the whole word. Each macro uses only its
    // own slice of the word.
    /* verilator lint_off UNUSEDSIGNAL */
    function automatic bit own_row(int unsigned addr);
      return addr / MacroDepth == Row;
    endfunction

    if (index == 0) begin : gen_chain
      function automatic logic [PaddedWidth-1:0] read_word(int unsigned addr);
        logic [PaddedWidth-1:0] word;
        word = '0;
        if (own_row(addr)) begin
          word[Offset+:MacroWidth] = gen_macro[index].gen_ram.u_macro.mem[addr%MacroDepth];
        end
        return word;
      endfunction

      task automatic write_word(int unsigned addr, logic [PaddedWidth-1:0] word);
        if (own_row(addr)) begin
          gen_macro[index].gen_ram.u_macro.mem[addr%MacroDepth] = word[Offset+:MacroWidth];
        end
      endtask
    end else begin : gen_chain
      function automatic logic [PaddedWidth-1:0] read_word(int unsigned addr);
        logic [PaddedWidth-1:0] word;
        word = gen_macro[index-1].gen_chain.read_word(addr);
        if (own_row(addr)) begin
          word[Offset+:MacroWidth] = gen_macro[index].gen_ram.u_macro.mem[addr%MacroDepth];
        end
        return word;
      endfunction

      task automatic write_word(int unsigned addr, logic [PaddedWidth-1:0] word);
        gen_macro[index-1].gen_chain.write_word(addr, word);
        if (own_row(addr)) begin
          gen_macro[index].gen_ram.u_macro.mem[addr%MacroDepth] = word[Offset+:MacroWidth];
        end
      endtask
    end
    /* verilator lint_on UNUSEDSIGNAL */
`endif
  end

  // ERROR INJECTION
`ifndef SYNTHESIS
  function automatic bit backdoor_in_range(int unsigned addr, int unsigned bit_index);
    if (addr < Depth && bit_index < Width) return 1'b1;
    $error("%m: backdoor access to word %0d bit %0d is outside %0d x %0d", addr, bit_index, Depth,
           Width);
    return 1'b0;
  endfunction

  // The padding above Width is not part of the word.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [Width-1:0] backdoor_read(int unsigned addr);
    logic [PaddedWidth-1:0] word;
    if (!backdoor_in_range(addr, 0)) return 'x;
    word = gen_macro[NumMacros-1].gen_chain.read_word(addr);
    return Width'(word);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  task automatic backdoor_write(int unsigned addr, logic [Width-1:0] value);
    if (backdoor_in_range(addr, 0)) begin
      gen_macro[NumMacros-1].gen_chain.write_word(addr, PaddedWidth'(value));
    end
  endtask

  task automatic backdoor_flip(int unsigned addr, int unsigned bit_index);
    logic [Width-1:0] word;
    if (backdoor_in_range(addr, bit_index)) begin
      word = backdoor_read(addr);
      word[bit_index] = ~word[bit_index];
      backdoor_write(addr, word);
    end
  endtask
`endif

  `IA_ASSERT(AddrInRange, ce_i |-> (int'(addr_i) < Depth), clk_i, 1'b1)
  `IA_ASSERT(AccessKnown, ce_i |-> !$isunknown({we_i, addr_i}), clk_i, 1'b1)

endmodule
