// Port B read-out lane of the data array: macro, raw output register held until taken, correction.
module ia_data_bout
  import ia_llc_pkg::*;
  import ia_slice_pkg::*;
#(
  parameter int unsigned KeyBits = 12  // line key, {upper set bits, bank, way}
) (
  input  logic clk_i,
  input  logic rst_ni,

  // read issued to a bank this cycle
  input  logic               issue_i,
  input  logic [KeyBits-1:0] issue_key_i,
  input  dat_tag_t           issue_tag_i,
  output logic               slot_free_o,  // a read may issue this cycle

  input  dat_line_code_t [NumBanks-1:0] bank_rdata_i,

  output logic        rsp_valid_o,
  input  logic        rsp_ready_i,
  output dat_rd_rsp_t rsp_o,

  // the held line on its first cycle, for the error log
  output logic                    new_o,
  output logic [KeyBits-1:0]      key_o,
  output logic [BeatsPerLine-1:0] corr_o,
  output logic [BeatsPerLine-1:0] uncorr_o
);

  `include "ia_assert.svh"

  typedef logic [BankBits-1:0] bank_t;

  // The bank sits above the way in the key.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic bank_t bank_of_key(logic [KeyBits-1:0] key);
    return key[WayBits+:BankBits];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // MACRO STAGE
  logic               lb1_valid_q;
  logic [KeyBits-1:0] lb1_key_q;
  dat_tag_t           lb1_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lb1_valid_q <= 1'b0;
    end else begin
      lb1_valid_q <= issue_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_i) begin
      lb1_key_q <= issue_key_i;
      lb1_tag_q <= issue_tag_i;
    end
  end

  // OUTPUT REGISTER
  // The raw row is registered ahead of the decoders, which keeps the macro
  // output off the error hold register. The register also holds the
  // response until it is taken.
  logic               rsp_valid_q;
  logic               lb2_new_q;  // first cycle of the held response
  dat_line_code_t     lb2_raw_q;
  logic [KeyBits-1:0] lb2_key_q;
  dat_tag_t           lb2_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
      lb2_new_q   <= 1'b0;
    end else begin
      lb2_new_q <= lb1_valid_q;
      if (lb1_valid_q) begin
        rsp_valid_q <= 1'b1;
      end else if (rsp_ready_i) begin
        rsp_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (lb1_valid_q) begin
      lb2_raw_q <= bank_rdata_i[bank_of_key(lb1_key_q)];
      lb2_key_q <= lb1_key_q;
      lb2_tag_q <= lb1_tag_q;
    end
  end

  assign slot_free_o = !lb1_valid_q && (!rsp_valid_q || rsp_ready_i);

  // CORRECTION
  logic [LineBits-1:0]     lb2_data;
  logic [BeatsPerLine-1:0] lb2_poison;

  for (genvar beat = 0; beat < BeatsPerLine; beat++) begin : gen_dec
    ia_data_beat_dec u_dec (
      .data_i  (lb2_raw_q[beat].data),
      .check_i (lb2_raw_q[beat].check),
      .poison_i(lb2_raw_q[beat].poison),
      .data_o  (lb2_data[beat*BeatBits+:BeatBits]),
      .poison_o(lb2_poison[beat]),
      .corr_o  (corr_o[beat]),
      .uncorr_o(uncorr_o[beat])
    );
  end

  assign rsp_valid_o   = rsp_valid_q;
  assign rsp_o.tag     = lb2_tag_q;
  assign rsp_o.data    = lb2_data;
  assign rsp_o.poison  = lb2_poison;
  assign new_o         = lb2_new_q;
  assign key_o         = lb2_key_q;

  // ASSERTIONS
  `IA_ASSERT(IssueOnFreeSlot, issue_i |-> slot_free_o)
  `IA_ASSERT(LaneBLandsFree, lb1_valid_q |-> !rsp_valid_q || rsp_ready_i)
  `IA_ASSERT_KNOWN(ReadyKnown, rsp_ready_i)
  `IA_ASSERT_HANDSHAKE(RspHandshake, rsp_valid_o, rsp_ready_i, rsp_o)

endmodule
