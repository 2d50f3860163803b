// Host coherence port, held closed until the directory engine is built.
module ia_host_port
  import ia_llc_pkg::*;
  import ia_host_pkg::*;
(
  input  logic       clk_i,
  input  logic       rst_ni,
  input  logic       init_done_i,

  // LINK LEVELS
  input  logic       host_link_ready_i,
  output logic       host_link_ready_o,

  // INBOUND
  input  logic       hreq_valid_i,
  input  hreq_msg_t  hreq_i,
  output logic       hreq_credit_o,
  input  logic       hwb_valid_i,
  input  hwb_msg_t   hwb_i,
  output logic       hwb_credit_o,
  input  logic       hrsp_valid_i,
  input  hrsp_msg_t  hrsp_i,
  output logic       hrsp_credit_o,
  input  logic       hdat_valid_i,
  input  hdat_msg_t  hdat_i,
  output logic       hdat_credit_o,

  // OUTBOUND
  output logic       dbi_valid_o,
  output dbi_msg_t   dbi_o,
  input  logic       dbi_credit_i,
  output logic       drsp_valid_o,
  output drsp_msg_t  drsp_o,
  input  logic       drsp_credit_i,
  output logic       ddat_valid_o,
  output ddat_msg_t  ddat_o,
  input  logic       ddat_credit_i,

  // ERRORS
  output err_event_t err_o
);

  `include "ia_assert.svh"

  // The port keeps its link level low, so a conforming link sends nothing
  // and returns no credits. Anything that arrives anyway is logged.
  assign host_link_ready_o = 1'b0;
  assign hreq_credit_o     = 1'b0;
  assign hwb_credit_o      = 1'b0;
  assign hrsp_credit_o     = 1'b0;
  assign hdat_credit_o     = 1'b0;
  assign dbi_valid_o       = 1'b0;
  assign dbi_o             = '0;
  assign drsp_valid_o      = 1'b0;
  assign drsp_o            = '0;
  assign ddat_valid_o      = 1'b0;
  assign ddat_o            = '0;

  // PROTOCOL ERRORS
  logic       unexpected;
  la_t        unexpected_line;
  err_event_t err_q;

  assign unexpected = hreq_valid_i || hwb_valid_i || hrsp_valid_i || hdat_valid_i ||
                      dbi_credit_i || drsp_credit_i || ddat_credit_i;

  always_comb begin
    unexpected_line = '0;
    if (hdat_valid_i) unexpected_line = hdat_i.line;
    if (hrsp_valid_i) unexpected_line = hrsp_i.line;
    if (hwb_valid_i) unexpected_line = hwb_i.line;
    if (hreq_valid_i) unexpected_line = hreq_i.line;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q <= '0;
    end else begin
      err_q.valid <= unexpected && init_done_i;
      err_q.kind  <= unexpected ? ErrHostProto : ErrNone;
      err_q.line  <= unexpected_line;
      err_q.set   <= '0;
      err_q.way   <= '0;
    end
  end

  assign err_o = err_q;

  logic unused_inputs;
  assign unused_inputs = ^{host_link_ready_i, hreq_i.agent, hreq_i.op, hwb_i.agent, hwb_i.op,
                           hrsp_i.agent, hrsp_i.op, hdat_i.agent, hdat_i.half, hdat_i.poison,
                           hdat_i.data};

  `IA_ASSERT(LinkLevelLow, !host_link_ready_o)

endmodule
