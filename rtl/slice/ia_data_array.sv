// Data lines of one slice in eight single-port banks, SECDED per 64 bits, poison per beat.
module ia_data_array
  import ia_llc_pkg::*;
  import ia_slice_pkg::*;
#(
  parameter int unsigned SetsPerSlice = 2048
) (
  input  logic         clk_i,
  input  logic         rst_ni,
  input  logic         a_valid_i,
  input  logic         a_hint_i,  // a read of a_req_i's line may come this cycle
  output logic         a_ready_o,
  input  dat_rd_req_t  a_req_i,
  output logic         a_rsp_valid_o,
  output dat_rd_rsp_t  a_rsp_o,
  input  logic         b_valid_i,
  output logic         b_ready_o,
  input  dat_rd_req_t  b_req_i,
  output logic         b_rsp_valid_o,
  input  logic         b_rsp_ready_i,
  output dat_rd_rsp_t  b_rsp_o,
  input  logic         w_valid_i,
  output logic         w_ready_o,
  input  dat_wr_req_t  w_req_i,
  output logic         w_done_o,
  output dat_wr_done_t w_done_info_o,
  output err_event_t   err_o
);

  `include "ia_assert.svh"

  localparam int unsigned SetBits = $clog2(SetsPerSlice);
  localparam int unsigned LinesPerBank = SetsPerSlice * NumWays / NumBanks;
  localparam int unsigned LineIdxBits = $clog2(LinesPerBank);
  localparam int unsigned WriteEntries = 2;

  typedef logic [BankBits-1:0] bank_t;
  typedef logic [LineIdxBits-1:0] line_idx_t;
  typedef logic [$clog2(WriteEntries)-1:0] write_idx_t;

  // A line is named by its set and way; the bank is set[2:0].
  typedef struct packed {
    logic [SetBits-BankBits-1:0] upper;
    bank_t                       bank;
    way_t                        way;
  } line_key_t;

  // LANE STATE
  // Lane A carries port A reads and merge reads: macro, raw register, correct.
  logic       la1_valid_q;
  logic       la1_merge_q;
  line_key_t  la1_key_q;
  dat_tag_t   la1_tag_q;
  write_idx_t la1_widx_q;
  logic       la2_valid_q;
  logic       la2_merge_q;
  line_key_t  la2_key_q;
  dat_tag_t   la2_tag_q;
  write_idx_t la2_widx_q;
  dat_line_code_t la2_raw_q;

  // SCHEDULER
  logic                    merge_write;
  logic                    lane_a_issue;
  logic                    lane_a_read;
  line_key_t               lane_a_key;
  dat_tag_t                lane_a_tag;
  logic                    merge_read;
  logic                    b_go;
  line_key_t               b_head_key;
  dat_tag_t                b_head_tag;
  logic                    b_lane_free;
  logic                    w_accept;
  write_idx_t              w_alloc_idx;
  logic [WriteEntries-1:0] w_valid_vec;
  logic [WriteEntries-1:0] w_leaving;
  logic [WriteEntries-1:0] staged_q;
  logic                    full_write;
  write_idx_t              write_idx;
  line_key_t               write_key;

  assign merge_write = la2_valid_q && la2_merge_q;

  ia_data_sched #(
    .SetsPerSlice(SetsPerSlice),
    .WriteEntries(WriteEntries),
    .KeyBits     ($bits(line_key_t))
  ) u_sched (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .a_valid_i     (a_valid_i),
    .a_hint_i      (a_hint_i),
    .a_ready_o     (a_ready_o),
    .a_req_i       (a_req_i),
    .b_valid_i     (b_valid_i),
    .b_ready_o     (b_ready_o),
    .b_req_i       (b_req_i),
    .w_valid_i     (w_valid_i),
    .w_ready_o     (w_ready_o),
    .w_req_i       (w_req_i),
    .lane_a_issue_o(lane_a_issue),
    .lane_a_read_o (lane_a_read),
    .lane_a_key_o  (lane_a_key),
    .lane_a_tag_o  (lane_a_tag),
    .merge_read_o  (merge_read),
    .merge_write_i (merge_write),
    .merge_idx_i   (la2_widx_q),
    .merge_key_i   (la2_key_q),
    .b_issue_o     (b_go),
    .b_key_o       (b_head_key),
    .b_tag_o       (b_head_tag),
    .b_slot_free_i (b_lane_free),
    .w_accept_o    (w_accept),
    .w_alloc_idx_o (w_alloc_idx),
    .w_valid_o     (w_valid_vec),
    .w_leaving_o   (w_leaving),
    .staged_i      (staged_q),
    .full_write_o  (full_write),
    .write_idx_o   (write_idx),
    .write_key_o   (write_key)
  );

  // WRITE DATA
  // A full write takes the corrected line of its entry. The merged line of a
  // partial write is coded in its third cycle.
  dat_line_code_t          encoded_line;
  logic                    used_corr;
  logic                    used_uncorr;
  logic [LineBits-1:0]     la2_data;
  logic [BeatsPerLine-1:0] la2_poison;

  ia_data_wbuf #(
    .Entries(WriteEntries)
  ) u_wbuf (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .accept_i       (w_accept),
    .accept_idx_i   (w_alloc_idx),
    .data_i         (w_req_i.data),
    .strb_i         (w_req_i.strb),
    .poison_i       (w_req_i.poison),
    .valid_i        (w_valid_vec),
    .leaving_i      (w_leaving),
    .staged_o       (staged_q),
    .write_i        (full_write || merge_read),
    .write_idx_i    (write_idx),
    .merge_i        (merge_write),
    .merge_idx_i    (la2_widx_q),
    .stored_data_i  (la2_data),
    .stored_poison_i(la2_poison),
    .line_o         (encoded_line),
    .corr_o         (used_corr),
    .uncorr_o       (used_uncorr)
  );

  // BANKS
  dat_line_code_t [NumBanks-1:0] bank_rdata;
  logic [NumBanks-1:0] bank_a_sel;
  logic [NumBanks-1:0] bank_b_sel;
  logic [NumBanks-1:0] bank_w_sel;

  for (genvar bank = 0; bank < NumBanks; bank++) begin : gen_bank
    logic      ram_ce;
    logic      ram_we;
    line_idx_t ram_addr;

    assign bank_a_sel[bank] = lane_a_issue && lane_a_key.bank == bank_t'(bank);
    assign bank_b_sel[bank] = b_go && b_head_key.bank == bank_t'(bank);
    assign bank_w_sel[bank] = (full_write || merge_write) && write_key.bank == bank_t'(bank);
    assign ram_ce           = bank_a_sel[bank] || bank_b_sel[bank] || bank_w_sel[bank];
    assign ram_we           = bank_w_sel[bank];
    assign ram_addr         = bank_w_sel[bank] ? {write_key.upper, write_key.way} :
                              bank_a_sel[bank] ? {lane_a_key.upper, lane_a_key.way} :
                              {b_head_key.upper, b_head_key.way};

    // Error injection in simulation goes through this instance's backdoor
    // tasks, as gen_bank[bank].u_ram.backdoor_flip(line, bit), where line is
    // {set[SetBits-1:3], way} and bit indexes the dat_beat_code_t pair (beat 1 on top).
    ia_ram #(
      .Depth(LinesPerBank),
      .Width(LineCodeBits)
    ) u_ram (
      .clk_i  (clk_i),
      .ce_i   (ram_ce),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(encoded_line),
      .rdata_o(bank_rdata[bank])
    );

    `IA_ASSERT(OneAccessPerBank, $onehot0({bank_a_sel[bank], bank_b_sel[bank], bank_w_sel[bank]}))
  end

  // LANE A
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      la1_valid_q <= 1'b0;
      la2_valid_q <= 1'b0;
      la1_merge_q <= 1'b0;
      la2_merge_q <= 1'b0;
    end else begin
      la1_valid_q <= lane_a_read || merge_read;
      la1_merge_q <= merge_read;
      la2_valid_q <= la1_valid_q;
      la2_merge_q <= la1_merge_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (lane_a_issue) begin
      la1_key_q  <= lane_a_key;
      la1_tag_q  <= lane_a_tag;
      la1_widx_q <= write_idx;
    end
    if (la1_valid_q) begin
      la2_key_q  <= la1_key_q;
      la2_tag_q  <= la1_tag_q;
      la2_widx_q <= la1_widx_q;
      la2_raw_q  <= bank_rdata[la1_key_q.bank];
    end
  end

  logic [BeatsPerLine-1:0] la2_corr;
  logic [BeatsPerLine-1:0] la2_uncorr;

  for (genvar beat = 0; beat < BeatsPerLine; beat++) begin : gen_lane_a_dec
    ia_data_beat_dec u_dec (
      .data_i  (la2_raw_q[beat].data),
      .check_i (la2_raw_q[beat].check),
      .poison_i(la2_raw_q[beat].poison),
      .data_o  (la2_data[beat*BeatBits+:BeatBits]),
      .poison_o(la2_poison[beat]),
      .corr_o  (la2_corr[beat]),
      .uncorr_o(la2_uncorr[beat])
    );
  end

  // PORT A RESPONSE
  // The corrected line leaves in the cycle after the raw register, and the
  // receiver registers it.
  assign a_rsp_valid_o  = la2_valid_q && !la2_merge_q;
  assign a_rsp_o.tag    = la2_tag_q;
  assign a_rsp_o.data   = la2_data;
  assign a_rsp_o.poison = la2_poison;

  // LANE B
  logic                    lb2_new;
  line_key_t               lb2_key;
  logic [BeatsPerLine-1:0] lb2_corr;
  logic [BeatsPerLine-1:0] lb2_uncorr;

  ia_data_bout #(
    .KeyBits($bits(line_key_t))
  ) u_bout (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .issue_i     (b_go),
    .issue_key_i (b_head_key),
    .issue_tag_i (b_head_tag),
    .slot_free_o (b_lane_free),
    .bank_rdata_i(bank_rdata),
    .rsp_valid_o (b_rsp_valid_o),
    .rsp_ready_i (b_rsp_ready_i),
    .rsp_o       (b_rsp_o),
    .new_o       (lb2_new),
    .key_o       (lb2_key),
    .corr_o      (lb2_corr),
    .uncorr_o    (lb2_uncorr)
  );

  // WRITE DONE
  logic         w_done_q;
  dat_wr_done_t w_done_info_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_done_q      <= 1'b0;
      w_done_info_q <= '0;
    end else begin
      w_done_q <= full_write || merge_write;
      if (full_write || merge_write) begin
        w_done_info_q.set <= set_t'({write_key.upper, write_key.bank});
        w_done_info_q.way <= write_key.way;
      end
    end
  end

  assign w_done_o      = w_done_q;
  assign w_done_info_o = w_done_info_q;

  // ERROR EVENTS
  // Each read of a stored line with a bit error is one data event, and each
  // use of a write entry's RAM with one is a buffer event. The three can
  // meet in a cycle, so they are gathered by kind.
  localparam int unsigned ErrInputs = 3;

  err_event_t [ErrInputs-1:0] err_new;
  logic                       unused_busy;

  always_comb begin
    err_new = '0;

    err_new[0].valid = la2_valid_q && (la2_corr != '0 || la2_uncorr != '0);
    err_new[0].kind  = (la2_uncorr != '0) ? ErrDataUncorr : ErrDataCorr;
    err_new[0].set   = set_t'({la2_key_q.upper, la2_key_q.bank});
    err_new[0].way   = la2_key_q.way;

    err_new[1].valid = lb2_new && (lb2_corr != '0 || lb2_uncorr != '0);
    err_new[1].kind  = (lb2_uncorr != '0) ? ErrDataUncorr : ErrDataCorr;
    err_new[1].set   = set_t'({lb2_key.upper, lb2_key.bank});
    err_new[1].way   = lb2_key.way;

    err_new[2].valid = (full_write || merge_write) && (used_corr || used_uncorr);
    err_new[2].kind  = used_uncorr ? ErrBufUncorr : ErrBufCorr;
    err_new[2].set   = set_t'({write_key.upper, write_key.bank});
    err_new[2].way   = write_key.way;
  end

  ia_err_gather #(
    .Inputs   (ErrInputs),
    .Kinds    (4),
    .KindCodes({ErrBufUncorr, ErrBufCorr, ErrDataUncorr, ErrDataCorr}),
    .MaxBatch (ErrBatchData),
    .PendBits (5),
    .HasLine  (1'b0),
    .HasPlace (1'b1)
  ) u_err_gather (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .ev_i  (err_new),
    .busy_o(unused_busy),
    .err_o (err_o)
  );

  // ASSERTIONS
  `IA_ASSERT_INIT(SetsPerSliceSupported, SetsPerSlice >= 2 * NumBanks &&
                                         (1 << SetBits) == SetsPerSlice)
  `IA_ASSERT_KNOWN(AValidKnown, a_valid_i)
  `IA_ASSERT_KNOWN(BValidKnown, b_valid_i)
  `IA_ASSERT_KNOWN(WValidKnown, w_valid_i)
  `IA_ASSERT_HANDSHAKE(AHandshake, a_valid_i, a_ready_o, a_req_i)
  `IA_ASSERT_HANDSHAKE(BHandshake, b_valid_i, b_ready_o, b_req_i)
  `IA_ASSERT_HANDSHAKE(WHandshake, w_valid_i, w_ready_o, w_req_i)
  `IA_ASSERT(AResponseKnown, a_rsp_valid_o |-> !$isunknown(a_rsp_o.tag))

endmodule
