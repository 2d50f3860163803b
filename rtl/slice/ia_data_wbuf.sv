// Data of the data array's write entries: one RAM per entry, correction on the way out and the merge.
module ia_data_wbuf
  import ia_llc_pkg::*;
  import ia_slice_pkg::*;
#(
  parameter  int unsigned Entries  = 2,
  localparam int unsigned IdxBits  = $clog2(Entries)
) (
  input  logic clk_i,
  input  logic rst_ni,

  // accepted write
  input  logic                    accept_i,
  input  logic [IdxBits-1:0]      accept_idx_i,
  input  logic [LineBits-1:0]     data_i,
  input  logic [LineBytes-1:0]    strb_i,
  input  logic [BeatsPerLine-1:0] poison_i,

  // entry state kept by the scheduler
  input  logic [Entries-1:0] valid_i,
  input  logic [Entries-1:0] leaving_i,
  output logic [Entries-1:0] staged_o,  // line read back and held on the RAM output

  // line written to the banks: an entry's line, or its merge with the stored line
  input  logic                    write_i,
  input  logic [IdxBits-1:0]      write_idx_i,
  input  logic                    merge_i,
  input  logic [IdxBits-1:0]      merge_idx_i,
  input  logic [LineBits-1:0]     stored_data_i,    // corrected stored line of the merge
  input  logic [BeatsPerLine-1:0] stored_poison_i,
  output dat_line_code_t          line_o,
  output logic                    corr_o,           // the entry written has a bit error
  output logic                    uncorr_o
);

  `include "ia_assert.svh"

  // The RAM row holds the coded line with its strobes on top.
  localparam int unsigned RowBits = LineCodeBits + LineBytes;
  // Each entry has a RAM of its own, so a load never waits for an accept. It
  // is given eight rows so that the wrapper maps it to macros rather than
  // flops, and only row 0 is used.
  localparam int unsigned RamDepth = 8;

  typedef struct packed {
    logic [LineBytes-1:0] strb;
    dat_line_code_t       line;
  } row_t;

  // INPUT CODING
  row_t in_row;

  for (genvar beat = 0; beat < BeatsPerLine; beat++) begin : gen_in_enc
    assign in_row.line[beat].data   = data_i[beat*BeatBits+:BeatBits];
    assign in_row.line[beat].poison = poison_i[beat];

    ia_data_beat_enc u_enc (
      .data_i  (data_i[beat*BeatBits+:BeatBits]),
      .poison_i(poison_i[beat]),
      .check_o (in_row.line[beat].check)
    );
  end

  assign in_row.strb = strb_i;

  // ENTRY RAMS
  // An accepted line is coded and written in its cycle, and read back in the
  // next one. An error in the write data is corrected, or poisons its beat,
  // on the way to the bank, and is logged as a buffer error.
  row_t [Entries-1:0]                        staged_row;
  logic [Entries-1:0]                        staged_q;
  logic [Entries-1:0]                        load_go;
  logic [Entries-1:0][LineBits-1:0]          staged_data;
  logic [Entries-1:0][BeatsPerLine-1:0]      staged_poison;
  dat_line_code_t [Entries-1:0]              staged_line;  // corrected and coded again
  logic [Entries-1:0][BeatsPerLine-1:0]      staged_corr;
  logic [Entries-1:0][BeatsPerLine-1:0]      staged_uncorr;

  for (genvar entry = 0; entry < Entries; entry++) begin : gen_write_ram
    logic accept_here;

    assign accept_here    = accept_i && (accept_idx_i == IdxBits'(entry));
    assign load_go[entry] = valid_i[entry] && !staged_q[entry];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        staged_q[entry] <= 1'b0;
      end else if (load_go[entry]) begin
        staged_q[entry] <= 1'b1;
      end else if (leaving_i[entry]) begin
        staged_q[entry] <= 1'b0;
      end
    end

    // Error injection in simulation goes through this instance's backdoor
    // tasks, as u_wbuf.gen_write_ram[entry].u_ram.backdoor_flip(0, bit), where
    // bit indexes the dat_beat_code_t pair as in the banks.
    ia_ram #(
      .Depth(RamDepth),
      .Width(RowBits)
    ) u_ram (
      .clk_i  (clk_i),
      .ce_i   (accept_here || load_go[entry]),
      .we_i   (accept_here),
      .addr_i ('0),
      .wdata_i(in_row),
      .rdata_o(staged_row[entry])
    );

    for (genvar beat = 0; beat < BeatsPerLine; beat++) begin : gen_dec
      ia_data_beat_dec u_dec (
        .data_i  (staged_row[entry].line[beat].data),
        .check_i (staged_row[entry].line[beat].check),
        .poison_i(staged_row[entry].line[beat].poison),
        .data_o  (staged_data[entry][beat*BeatBits+:BeatBits]),
        .poison_o(staged_poison[entry][beat]),
        .corr_o  (staged_corr[entry][beat]),
        .uncorr_o(staged_uncorr[entry][beat])
      );

      assign staged_line[entry][beat].data   = staged_data[entry][beat*BeatBits+:BeatBits];
      assign staged_line[entry][beat].poison = staged_poison[entry][beat];

      ia_data_beat_enc u_enc (
        .data_i  (staged_data[entry][beat*BeatBits+:BeatBits]),
        .poison_i(staged_poison[entry][beat]),
        .check_o (staged_line[entry][beat].check)
      );
    end

    `IA_ASSERT(LoadNeverWithAccept, !(accept_here && load_go[entry]))
    `IA_ASSERT(StagedEntryValid, staged_q[entry] |-> valid_i[entry])
  end

  assign staged_o = staged_q;

  // MERGE
  // Bytes without a strobe come from the corrected stored line. A beat that
  // the write covers completely takes the write's poison alone.
  logic [LineBits-1:0]     merge_new_data;
  logic [LineBytes-1:0]    merge_strb;
  logic [BeatsPerLine-1:0] merge_new_poison;
  logic [LineBits-1:0]     merged_data;
  logic [BeatsPerLine-1:0] merged_poison;
  dat_line_code_t          merged_line;

  assign merge_new_data   = staged_data[merge_idx_i];
  assign merge_strb       = staged_row[merge_idx_i].strb;
  assign merge_new_poison = staged_poison[merge_idx_i];

  always_comb begin
    for (int unsigned byte_index = 0; byte_index < LineBytes; byte_index++) begin
      merged_data[byte_index*8+:8] = merge_strb[byte_index] ?
                                     merge_new_data[byte_index*8+:8] :
                                     stored_data_i[byte_index*8+:8];
    end
    for (int unsigned beat = 0; beat < BeatsPerLine; beat++) begin
      merged_poison[beat] = merge_new_poison[beat] ||
                            (stored_poison_i[beat] && merge_strb[beat*BeatBytes+:BeatBytes] != '1);
    end
  end

  for (genvar beat = 0; beat < BeatsPerLine; beat++) begin : gen_merge_enc
    assign merged_line[beat].data   = merged_data[beat*BeatBits+:BeatBits];
    assign merged_line[beat].poison = merged_poison[beat];

    ia_data_beat_enc u_enc (
      .data_i  (merged_data[beat*BeatBits+:BeatBits]),
      .poison_i(merged_poison[beat]),
      .check_o (merged_line[beat].check)
    );
  end

  // LINE TO THE BANKS
  logic [IdxBits-1:0] used_idx;

  assign line_o   = merge_i ? merged_line : staged_line[write_idx_i];
  assign used_idx = merge_i ? merge_idx_i : write_idx_i;
  assign corr_o   = staged_corr[used_idx] != '0;
  assign uncorr_o = staged_uncorr[used_idx] != '0;

  // ASSERTIONS
  `IA_ASSERT(WriteOfStagedEntry, write_i |-> staged_q[write_idx_i])
  `IA_ASSERT(MergeOfStagedEntry, merge_i |-> staged_q[merge_idx_i])

endmodule
