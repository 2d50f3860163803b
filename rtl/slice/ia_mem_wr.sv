// Memory writes of one slice: the AW register and the two reads of a line from the pool into the W queue.
module ia_mem_wr
  import ia_llc_pkg::*;
(
  input  logic clk_i,
  input  logic rst_ni,

  // write job from the tracker
  input  logic      mw_valid_i,
  output logic      mw_ready_o,
  input  trk_idx_t  mw_idx_i,
  input  la_t       mw_line_i,
  input  pool_idx_t mw_pool_i,
  input  logic      mw_strobed_i,

  // pool reader
  output logic                 rd_req_o,
  output pool_idx_t            rd_entry_o,
  output logic                 rd_half_o,
  input  logic                 rd_gnt_i,
  input  logic                 land_i,
  input  logic [BeatBits-1:0]  land_data_i,
  input  logic [BeatBytes-1:0] land_strb_i,
  input  logic                 land_poison_i,
  output logic                 free_o,       // the entry was read for the last time
  output pool_idx_t            free_idx_o,
  output la_t                  line_o,       // line of the job, for the error log

  // memory AW and W
  output logic    mem_aw_valid_o,
  input  logic    mem_aw_ready_i,
  output mem_ax_t mem_aw_o,
  output logic    mem_w_valid_o,
  input  logic    mem_w_ready_i,
  output mem_w_t  mem_w_o
);

  `include "ia_assert.svh"

  logic       aw_valid_q;
  mem_ax_t    aw_q;
  logic [1:0] mwj_steps_q;   // halves still to read
  pool_idx_t  mwj_entry_q;
  logic       mwj_strobed_q;
  la_t        mwj_line_q;
  logic [1:0] mwj_steps_left;
  logic       mwr_free;
  logic       mwr_land_last_q;
  logic       mwr_land_strobed_q;
  logic       wfifo_in_ready;
  logic [1:0] wfifo_count;
  mem_w_t     wfifo_in;
  logic       mw_take;
  logic       mwr_req;
  logic       mwr_half;

  assign mwr_half       = !mwj_steps_q[0];
  assign mwr_req        = (mwj_steps_q != '0) && ((wfifo_count + 2'(land_i)) < 2'd2);
  assign rd_req_o       = mwr_req;
  assign rd_entry_o     = mwj_entry_q;
  assign rd_half_o      = mwr_half;
  assign mwj_steps_left = mwj_steps_q &
                          ~(rd_gnt_i ? (mwj_steps_q[0] ? 2'b01 : 2'b10) : 2'b00);
  assign mwr_free       = rd_gnt_i && (mwj_steps_left == '0);
  assign mw_ready_o     = (mwj_steps_left == '0) && (!aw_valid_q || mem_aw_ready_i);
  assign mw_take        = mw_valid_i && mw_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q         <= 1'b0;
      aw_q               <= '0;
      mwj_steps_q        <= '0;
      mwj_entry_q        <= '0;
      mwj_strobed_q      <= 1'b0;
      mwj_line_q         <= '0;
      mwr_land_last_q    <= 1'b0;
      mwr_land_strobed_q <= 1'b0;
    end else begin
      mwr_land_last_q    <= mwr_half;
      mwr_land_strobed_q <= mwj_strobed_q;
      if (mw_take) begin
        aw_valid_q    <= 1'b1;
        aw_q.id       <= MemIdWidth'(mw_idx_i);
        aw_q.addr     <= {mw_line_i, LineOffsetBits'(0)};
        aw_q.len      <= 8'd1;
        aw_q.size     <= 3'd5;
        aw_q.burst    <= AxiBurstIncr;
        aw_q.cache    <= 4'b0011;
        aw_q.prot     <= 3'b000;
        mwj_steps_q   <= 2'b11;
        mwj_entry_q   <= mw_pool_i;
        mwj_strobed_q <= mw_strobed_i;
        mwj_line_q    <= mw_line_i;
      end else begin
        mwj_steps_q <= mwj_steps_left;
        if (mem_aw_ready_i) aw_valid_q <= 1'b0;
      end
    end
  end

  assign wfifo_in.data   = land_data_i;
  assign wfifo_in.strb   = mwr_land_strobed_q ? land_strb_i : '1;
  assign wfifo_in.last   = mwr_land_last_q;
  assign wfifo_in.poison = land_poison_i;

  ia_fifo #(
    .Depth(2),
    .T    (mem_w_t)
  ) u_wfifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .clear_i    (1'b0),
    .in_valid_i (land_i),
    .in_ready_o (wfifo_in_ready),
    .in_data_i  (wfifo_in),
    .out_valid_o(mem_w_valid_o),
    .out_ready_i(mem_w_ready_i),
    .out_data_o (mem_w_o),
    .count_o    (wfifo_count)
  );

  assign mem_aw_valid_o = aw_valid_q;
  assign mem_aw_o       = aw_q;

  assign free_o     = mwr_free;
  assign free_idx_o = mwj_entry_q;
  assign line_o     = mwj_line_q;

  // ASSERTIONS
  `IA_ASSERT(WriteFifoNeverFull, land_i |-> wfifo_in_ready)
  `IA_ASSERT_HANDSHAKE(MemAwHandshake, mem_aw_valid_o, mem_aw_ready_i, mem_aw_o)
  `IA_ASSERT_HANDSHAKE(MemWHandshake, mem_w_valid_o, mem_w_ready_i, mem_w_o)
  `IA_ASSERT_KNOWN(MemAwValidKnown, mem_aw_valid_o)
  `IA_ASSERT_KNOWN(MemWValidKnown, mem_w_valid_o)

endmodule
