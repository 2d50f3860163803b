// Host coherence port: link levels, credits, inbound stores and outbound arbitration.
module ia_host_port
  import ia_llc_pkg::*;
  import ia_host_pkg::*;
#(
    parameter int unsigned PaWidth = FullPaWidth
) (
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_i,

    // LINK LEVELS
    input  logic host_link_ready_i,
    output logic host_link_ready_o,

    // INBOUND
    input  logic      hreq_valid_i,
    input  hreq_msg_t hreq_i,
    output logic      hreq_credit_o,
    input  logic      hwb_valid_i,
    input  hwb_msg_t  hwb_i,
    output logic      hwb_credit_o,
    input  logic      hrsp_valid_i,
    input  hrsp_msg_t hrsp_i,
    output logic      hrsp_credit_o,
    input  logic      hdat_valid_i,
    input  hdat_msg_t hdat_i,
    output logic      hdat_credit_o,

    // OUTBOUND
    output logic      dbi_valid_o,
    output dbi_msg_t  dbi_o,
    input  logic      dbi_credit_i,
    output logic      drsp_valid_o,
    output drsp_msg_t drsp_o,
    input  logic      drsp_credit_i,
    output logic      ddat_valid_o,
    output ddat_msg_t ddat_o,
    input  logic      ddat_credit_i,

    // SLICES
    output logic      [NumSlices-1:0] sl_hreq_valid_o,
    input  logic      [NumSlices-1:0] sl_hreq_ready_i,
    output hreq_msg_t [NumSlices-1:0] sl_hreq_o,
    output logic      [NumSlices-1:0] sl_hwb_valid_o,
    input  logic      [NumSlices-1:0] sl_hwb_ready_i,
    output hwb_msg_t  [NumSlices-1:0] sl_hwb_o,
    output logic      [NumSlices-1:0] sl_hrsp_valid_o,
    input  logic      [NumSlices-1:0] sl_hrsp_ready_i,
    output hrsp_msg_t [NumSlices-1:0] sl_hrsp_o,
    output logic      [NumSlices-1:0] sl_hdat_valid_o,  // no ready, the slice takes every beat
    output hdat_msg_t                 sl_hdat_o,
    input  logic      [NumSlices-1:0] sl_hdat_free_i,   // one data slot freed in that slice
    input  logic      [NumSlices-1:0] sl_dbi_valid_i,
    input  logic      [NumSlices-1:0] sl_dbi_more_i,    // another message follows at once
    output logic      [NumSlices-1:0] sl_dbi_ready_o,
    input  dbi_msg_t  [NumSlices-1:0] sl_dbi_i,
    input  logic      [NumSlices-1:0] sl_drsp_valid_i,
    input  logic      [NumSlices-1:0] sl_drsp_more_i,
    output logic      [NumSlices-1:0] sl_drsp_ready_o,
    input  drsp_msg_t [NumSlices-1:0] sl_drsp_i,
    input  logic      [NumSlices-1:0] sl_ddat_valid_i,
    input  logic      [NumSlices-1:0] sl_ddat_more_i,
    output logic      [NumSlices-1:0] sl_ddat_ready_o,
    input  ddat_msg_t [NumSlices-1:0] sl_ddat_i,

    // STATUS
    output logic       link_up_o,  // both levels high, one cycle later
    output err_event_t err_o
);

  `include "ia_assert.svh"

  // Line bits above PaWidth are ignored on the way in and sent as zero, so
  // no register holds them. Stores keep the slice number in place of
  // LA[1:0], which is rebuilt from it and the fold of the upper bits.
  localparam int unsigned LaBits = PaWidth - LineOffsetBits;
  localparam int unsigned UpperBits = LaBits - SliceBits;
  localparam int unsigned ReturnBits = $clog2(NumSlices + 1);
  localparam int unsigned MsgReturnBits = $clog2(2 * NumSlices + 1);

  typedef logic [LaBits-1:0] line_t;
  typedef logic [UpperBits-1:0] upper_t;

  typedef struct packed {
    agent_t   agent;
    hreq_op_e op;
    upper_t   upper;
  } hreq_entry_t;

  typedef struct packed {
    agent_t  agent;
    hwb_op_e op;
    upper_t  upper;
  } hwb_entry_t;

  typedef struct packed {
    agent_t   agent;
    hrsp_op_e op;
    upper_t   upper;
  } hrsp_entry_t;

  typedef struct packed {
    agent_t  agent;
    dbi_op_e op;
    line_t   line;
  } dbi_out_t;

  typedef struct packed {
    agent_t   agent;
    drsp_op_e op;
    line_t    line;
  } drsp_out_t;

  typedef struct packed {
    agent_t              agent;
    line_t               line;
    logic                half;
    logic                poison;
    logic [BeatBits-1:0] data;
  } beat_t;

  localparam int unsigned HreqEntryBits = $bits(hreq_entry_t);
  localparam int unsigned HwbEntryBits = $bits(hwb_entry_t);
  localparam int unsigned HrspEntryBits = $bits(hrsp_entry_t);
  localparam int unsigned DbiBits = $bits(dbi_out_t);
  localparam int unsigned DrspBits = $bits(drsp_out_t);
  localparam int unsigned BeatOutBits = $bits(beat_t);

  function automatic la_t widen(line_t line);
    return la_t'(line);
  endfunction

  function automatic la_t rebuild(upper_t upper, slice_t slice);
    la_t line;
    line      = la_t'({upper, SliceBits'(0)});
    line[1:0] = slice ^ fold_slice(line);
    return line;
  endfunction

  function automatic slice_t slice_of_line(line_t line);
    return slice_of(widen(line));
  endfunction

  // LINK LEVELS
  logic ready_q;
  logic link_up_q;
  logic link_up;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q   <= 1'b0;
      link_up_q <= 1'b0;
    end else begin
      ready_q   <= ready_q || init_done_i;
      link_up_q <= link_up;
    end
  end

  // Credit pulses from the link count from the first cycle in which both
  // levels are high, so link_up is taken before its register.
  assign link_up           = ready_q && host_link_ready_i;
  assign host_link_ready_o = ready_q;
  assign link_up_o         = link_up_q;

  // INBOUND CREDITS
  logic                             hreq_accept;
  logic                             hwb_accept;
  logic                             hrsp_accept;
  logic                             hdat_accept;
  logic [           ReturnBits-1:0] hreq_taken;
  logic [           ReturnBits-1:0] hwb_taken;
  logic [           ReturnBits-1:0] hrsp_taken;
  logic [        MsgReturnBits-1:0] hwb_freed;
  logic [        MsgReturnBits-1:0] hrsp_freed;
  logic [$clog2(HreqCredits+1)-1:0] hreq_pending;
  logic [$clog2(HreqCredits+1)-1:0] hreq_held;
  logic [ $clog2(HwbCredits+1)-1:0] hwb_pending;
  logic [ $clog2(HwbCredits+1)-1:0] hwb_held;
  logic [$clog2(HrspCredits+1)-1:0] hrsp_pending;
  logic [$clog2(HrspCredits+1)-1:0] hrsp_held;
  logic [$clog2(HdatCredits+1)-1:0] hdat_pending;
  logic [$clog2(HdatCredits+1)-1:0] hdat_held;

  ia_host_credit #(
      .Credits   (HreqCredits),
      .MaxReturns(NumSlices)
  ) u_hreq_credit (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .link_up_i(link_up),
      .arrive_i (hreq_valid_i),
      .accept_o (hreq_accept),
      .return_i (hreq_taken),
      .credit_o (hreq_credit_o),
      .pending_o(hreq_pending),
      .held_o   (hreq_held)
  );

  ia_host_credit #(
      .Credits   (HwbCredits),
      .MaxReturns(2 * NumSlices)
  ) u_hwb_credit (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .link_up_i(link_up),
      .arrive_i (hwb_valid_i),
      .accept_o (hwb_accept),
      .return_i (hwb_freed),
      .credit_o (hwb_credit_o),
      .pending_o(hwb_pending),
      .held_o   (hwb_held)
  );

  ia_host_credit #(
      .Credits   (HrspCredits),
      .MaxReturns(2 * NumSlices)
  ) u_hrsp_credit (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .link_up_i(link_up),
      .arrive_i (hrsp_valid_i),
      .accept_o (hrsp_accept),
      .return_i (hrsp_freed),
      .credit_o (hrsp_credit_o),
      .pending_o(hrsp_pending),
      .held_o   (hrsp_held)
  );

  ia_host_credit #(
      .Credits   (HdatCredits),
      .MaxReturns(1)
  ) u_hdat_credit (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .link_up_i(link_up),
      .arrive_i (hdat_valid_i),
      .accept_o (hdat_accept),
      .return_i (hdat_accept),
      .credit_o (hdat_credit_o),
      .pending_o(hdat_pending),
      .held_o   (hdat_held)
  );

  // DATA-CARRYING MESSAGES
  // A beat is stored in its slice at once, so its HDAT credit goes back on
  // arrival. The space of a DirtyEvict or a forwarding answer is its store
  // entry and its data slot, so its credit is held back from the take until
  // the slice frees a slot. Slots of one slice are then never more than the
  // HWB and HRSP credits together. Slots are freed in any order, so a free
  // returns a held HWB credit first and otherwise a held HRSP credit.
  logic [      ReturnBits-1:0] hwb_data_taken;
  logic [      ReturnBits-1:0] hrsp_data_taken;
  logic [      ReturnBits-1:0] slots_freed;
  logic [      ReturnBits-1:0] hwb_resumed;
  logic [      ReturnBits-1:0] hrsp_resumed;
  logic [ $clog2(HwbCredits+1)-1:0] hwb_deferred_q;
  logic [$clog2(HrspCredits+1)-1:0] hrsp_deferred_q;

  always_comb begin
    hwb_data_taken  = '0;
    hrsp_data_taken = '0;
    slots_freed     = '0;
    for (int unsigned s = 0; s < NumSlices; s++) begin
      hwb_data_taken += ReturnBits'(sl_hwb_valid_o[s] && sl_hwb_ready_i[s]
                                    && (sl_hwb_o[s].op == HwbDirtyEvict));
      hrsp_data_taken += ReturnBits'(sl_hrsp_valid_o[s] && sl_hrsp_ready_i[s]
                                     && (sl_hrsp_o[s].op inside {HrspRspIFwdM, HrspRspSFwdM}));
      slots_freed += ReturnBits'(sl_hdat_free_i[s]);
    end
  end

  always_comb begin
    if (32'(slots_freed) <= 32'(hwb_deferred_q)) begin
      hwb_resumed = slots_freed;
    end else begin
      hwb_resumed = ReturnBits'(hwb_deferred_q);
    end
    hrsp_resumed = slots_freed - hwb_resumed;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hwb_deferred_q  <= '0;
      hrsp_deferred_q <= '0;
    end else begin
      hwb_deferred_q  <= hwb_deferred_q + ($clog2(HwbCredits + 1))'(hwb_data_taken)
                         - ($clog2(HwbCredits + 1))'(hwb_resumed);
      hrsp_deferred_q <= hrsp_deferred_q + ($clog2(HrspCredits + 1))'(hrsp_data_taken)
                         - ($clog2(HrspCredits + 1))'(hrsp_resumed);
    end
  end

  assign hwb_freed  = MsgReturnBits'(hwb_taken) - MsgReturnBits'(hwb_data_taken)
                      + MsgReturnBits'(hwb_resumed);
  assign hrsp_freed = MsgReturnBits'(hrsp_taken) - MsgReturnBits'(hrsp_data_taken)
                      + MsgReturnBits'(hrsp_resumed);

  // INBOUND STORES
  logic        [            NumSlices-1:0][HreqEntryBits-1:0] hreq_head;
  logic        [            NumSlices-1:0][ HwbEntryBits-1:0] hwb_head;
  logic        [            NumSlices-1:0][HrspEntryBits-1:0] hrsp_head;
  logic        [$clog2(HreqCredits+1)-1:0]                    hreq_count;
  logic        [ $clog2(HwbCredits+1)-1:0]                    hwb_count;
  logic        [$clog2(HrspCredits+1)-1:0]                    hrsp_count;
  hreq_entry_t                                                hreq_entry;
  hwb_entry_t                                                 hwb_entry;
  hrsp_entry_t                                                hrsp_entry;

  assign hreq_entry = '{
          agent: hreq_i.agent,
          op: hreq_i.op,
          upper: hreq_i.line[LaBits-1:SliceBits]
      };
  assign hwb_entry = '{agent: hwb_i.agent, op: hwb_i.op, upper: hwb_i.line[LaBits-1:SliceBits]};
  assign hrsp_entry = '{
          agent: hrsp_i.agent,
          op: hrsp_i.op,
          upper: hrsp_i.line[LaBits-1:SliceBits]
      };

  ia_host_store #(
      .Depth   (HreqCredits),
      .DataBits(HreqEntryBits)
  ) u_hreq_store (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_i      (hreq_accept),
      .push_slice_i(slice_of_line(line_t'(hreq_i.line))),
      .push_data_i (hreq_entry),
      .valid_o     (sl_hreq_valid_o),
      .ready_i     (sl_hreq_ready_i),
      .data_o      (hreq_head),
      .taken_o     (hreq_taken),
      .count_o     (hreq_count)
  );

  ia_host_store #(
      .Depth   (HwbCredits),
      .DataBits(HwbEntryBits)
  ) u_hwb_store (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_i      (hwb_accept),
      .push_slice_i(slice_of_line(line_t'(hwb_i.line))),
      .push_data_i (hwb_entry),
      .valid_o     (sl_hwb_valid_o),
      .ready_i     (sl_hwb_ready_i),
      .data_o      (hwb_head),
      .taken_o     (hwb_taken),
      .count_o     (hwb_count)
  );

  ia_host_store #(
      .Depth   (HrspCredits),
      .DataBits(HrspEntryBits)
  ) u_hrsp_store (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_i      (hrsp_accept),
      .push_slice_i(slice_of_line(line_t'(hrsp_i.line))),
      .push_data_i (hrsp_entry),
      .valid_o     (sl_hrsp_valid_o),
      .ready_i     (sl_hrsp_ready_i),
      .data_o      (hrsp_head),
      .taken_o     (hrsp_taken),
      .count_o     (hrsp_count)
  );

  always_comb begin
    for (int unsigned s = 0; s < NumSlices; s++) begin
      hreq_entry_t hreq_out;
      hwb_entry_t  hwb_out;
      hrsp_entry_t hrsp_out;
      hreq_out           = hreq_entry_t'(hreq_head[s]);
      hwb_out            = hwb_entry_t'(hwb_head[s]);
      hrsp_out           = hrsp_entry_t'(hrsp_head[s]);
      sl_hreq_o[s].agent = hreq_out.agent;
      sl_hreq_o[s].op    = hreq_out.op;
      sl_hreq_o[s].line  = rebuild(hreq_out.upper, slice_t'(s));
      sl_hwb_o[s].agent  = hwb_out.agent;
      sl_hwb_o[s].op     = hwb_out.op;
      sl_hwb_o[s].line   = rebuild(hwb_out.upper, slice_t'(s));
      sl_hrsp_o[s].agent = hrsp_out.agent;
      sl_hrsp_o[s].op    = hrsp_out.op;
      sl_hrsp_o[s].line  = rebuild(hrsp_out.upper, slice_t'(s));
    end
  end

  // INBOUND DATA
  logic  [NumSlices-1:0] beat_valid_q;
  beat_t                 beat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_q <= '0;
    end else begin
      beat_valid_q <= '0;
      if (hdat_accept) beat_valid_q[slice_of_line(line_t'(hdat_i.line))] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (hdat_accept) begin
      beat_q <= '{
          agent: hdat_i.agent,
          line: line_t'(hdat_i.line),
          half: hdat_i.half,
          poison: hdat_i.poison,
          data: hdat_i.data
      };
    end
  end

  assign sl_hdat_valid_o  = beat_valid_q;
  assign sl_hdat_o.agent  = beat_q.agent;
  assign sl_hdat_o.line   = widen(beat_q.line);
  assign sl_hdat_o.half   = beat_q.half;
  assign sl_hdat_o.poison = beat_q.poison;
  assign sl_hdat_o.data   = beat_q.data;

  // OUTBOUND
  logic [  NumSlices-1:0][    DbiBits-1:0] dbi_src;
  logic [  NumSlices-1:0][   DrspBits-1:0] drsp_src;
  logic [  NumSlices-1:0][BeatOutBits-1:0] ddat_src;
  logic [    DbiBits-1:0]                  dbi_out;
  logic [   DrspBits-1:0]                  drsp_out;
  logic [BeatOutBits-1:0]                  ddat_out;
  logic                                    dbi_credit_drop;
  logic                                    drsp_credit_drop;
  logic                                    ddat_credit_drop;

  always_comb begin
    for (int unsigned s = 0; s < NumSlices; s++) begin
      dbi_src[s] = dbi_out_t'{
          agent: sl_dbi_i[s].agent,
          op: sl_dbi_i[s].op,
          line: line_t'(sl_dbi_i[s].line)
      };
      drsp_src[s] = drsp_out_t'{
          agent: sl_drsp_i[s].agent,
          op: sl_drsp_i[s].op,
          line: line_t'(sl_drsp_i[s].line)
      };
      ddat_src[s] = beat_t'{
          agent: sl_ddat_i[s].agent,
          line: line_t'(sl_ddat_i[s].line),
          half: sl_ddat_i[s].half,
          poison: sl_ddat_i[s].poison,
          data: sl_ddat_i[s].data
      };
    end
  end

  ia_host_out #(
      .DataBits(DbiBits)
  ) u_dbi_out (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .link_up_i    (link_up),
      .credit_i     (dbi_credit_i),
      .credit_drop_o(dbi_credit_drop),
      .src_valid_i  (sl_dbi_valid_i),
      .src_more_i   (sl_dbi_more_i),
      .src_ready_o  (sl_dbi_ready_o),
      .src_data_i   (dbi_src),
      .valid_o      (dbi_valid_o),
      .data_o       (dbi_out)
  );

  ia_host_out #(
      .DataBits(DrspBits)
  ) u_drsp_out (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .link_up_i    (link_up),
      .credit_i     (drsp_credit_i),
      .credit_drop_o(drsp_credit_drop),
      .src_valid_i  (sl_drsp_valid_i),
      .src_more_i   (sl_drsp_more_i),
      .src_ready_o  (sl_drsp_ready_o),
      .src_data_i   (drsp_src),
      .valid_o      (drsp_valid_o),
      .data_o       (drsp_out)
  );

  ia_host_out #(
      .DataBits(BeatOutBits)
  ) u_ddat_out (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .link_up_i    (link_up),
      .credit_i     (ddat_credit_i),
      .credit_drop_o(ddat_credit_drop),
      .src_valid_i  (sl_ddat_valid_i),
      .src_more_i   (sl_ddat_more_i),
      .src_ready_o  (sl_ddat_ready_o),
      .src_data_i   (ddat_src),
      .valid_o      (ddat_valid_o),
      .data_o       (ddat_out)
  );

  always_comb begin
    dbi_out_t  dbi_word;
    drsp_out_t drsp_word;
    beat_t     ddat_word;
    dbi_word      = dbi_out_t'(dbi_out);
    drsp_word     = drsp_out_t'(drsp_out);
    ddat_word     = beat_t'(ddat_out);
    dbi_o.agent   = dbi_word.agent;
    dbi_o.op      = dbi_word.op;
    dbi_o.line    = widen(dbi_word.line);
    drsp_o.agent  = drsp_word.agent;
    drsp_o.op     = drsp_word.op;
    drsp_o.line   = widen(drsp_word.line);
    ddat_o.agent  = ddat_word.agent;
    ddat_o.line   = widen(ddat_word.line);
    ddat_o.half   = ddat_word.half;
    ddat_o.poison = ddat_word.poison;
    ddat_o.data   = ddat_word.data;
  end

  // PROTOCOL ERRORS
  // Every dropped message, beat and credit pulse is one event. The drops of
  // one cycle go out as one batch with the line of the first dropped message
  // in the order HREQ, HWB, HRSP, HDAT, or zero when only credits dropped.
  localparam int unsigned DropKinds = 7;
  localparam int unsigned DropBits = $clog2(DropKinds + 1);

  logic                  hreq_drop;
  logic                  hwb_drop;
  logic                  hrsp_drop;
  logic                  hdat_drop;
  logic                  dbi_credit_lost;
  logic                  drsp_credit_lost;
  logic                  ddat_credit_lost;
  logic [DropKinds-1:0]  drops;
  logic [ DropBits-1:0]  drop_count;
  logic                  drop;
  line_t                 drop_line;
  logic                  err_valid_q;
  logic [ErrMoreBits-1:0] err_more_q;
  line_t                 err_line_q;

  assign hreq_drop = hreq_valid_i && !hreq_accept;
  assign hwb_drop = hwb_valid_i && !hwb_accept;
  assign hrsp_drop = hrsp_valid_i && !hrsp_accept;
  assign hdat_drop = hdat_valid_i && !hdat_accept;
  assign dbi_credit_lost = dbi_credit_i && (!link_up || dbi_credit_drop);
  assign drsp_credit_lost = drsp_credit_i && (!link_up || drsp_credit_drop);
  assign ddat_credit_lost = ddat_credit_i && (!link_up || ddat_credit_drop);
  assign drops = {
    ddat_credit_lost, drsp_credit_lost, dbi_credit_lost, hdat_drop, hrsp_drop, hwb_drop, hreq_drop
  };
  assign drop = (drops != '0);

  always_comb begin
    drop_count = '0;
    for (int unsigned i = 0; i < DropKinds; i++) begin
      drop_count += DropBits'(drops[i]);
    end
  end

  always_comb begin
    drop_line = '0;
    if (hdat_drop) drop_line = line_t'(hdat_i.line);
    if (hrsp_drop) drop_line = line_t'(hrsp_i.line);
    if (hwb_drop) drop_line = line_t'(hwb_i.line);
    if (hreq_drop) drop_line = line_t'(hreq_i.line);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q <= 1'b0;
      err_more_q  <= '0;
      err_line_q  <= '0;
    end else begin
      err_valid_q <= drop && init_done_i;
      if (drop) begin
        err_more_q <= ErrMoreBits'(drop_count - 1'b1);
        err_line_q <= drop_line;
      end
    end
  end

  always_comb begin
    err_o       = '0;
    err_o.valid = err_valid_q;
    err_o.kind  = err_valid_q ? ErrHostProto : ErrNone;
    err_o.more  = err_valid_q ? err_more_q : '0;
    err_o.line  = widen(err_line_q);
  end

  // UNUSED
  // Line bits above PaWidth are ignored by design.
  if (LaBits < LaWidth) begin : gen_ignored_bits
    logic [NumSlices+1:0][LaWidth-1:LaBits] ignored;
    logic                                   unused_upper;

    always_comb begin
      ignored[NumSlices]   = hreq_i.line[LaWidth-1:LaBits] ^ hwb_i.line[LaWidth-1:LaBits];
      ignored[NumSlices+1] = hrsp_i.line[LaWidth-1:LaBits] ^ hdat_i.line[LaWidth-1:LaBits];
      for (int unsigned s = 0; s < NumSlices; s++) begin
        ignored[s] = sl_dbi_i[s].line[LaWidth-1:LaBits] ^ sl_drsp_i[s].line[LaWidth-1:LaBits] ^
                     sl_ddat_i[s].line[LaWidth-1:LaBits];
      end
    end

    assign unused_upper = ^ignored;
  end

  // ASSERTIONS
  `IA_ASSERT_INIT(PaWidthInRange, PaWidth > LineOffsetBits + SliceBits && PaWidth <= MaxPaWidth)

  // no loss: every credit is owed, held by the link, in flight or stored
  `IA_ASSERT(
      HreqCreditsConserved,
      32'(hreq_pending) + 32'(hreq_credit_o) + 32'(hreq_held) + 32'(hreq_count) == HreqCredits)
  `IA_ASSERT(HwbCreditsConserved,
             32'(hwb_pending) + 32'(hwb_credit_o) + 32'(hwb_held) + 32'(hwb_count)
             + 32'(hwb_deferred_q) == HwbCredits)
  `IA_ASSERT(HrspCreditsConserved,
             32'(hrsp_pending) + 32'(hrsp_credit_o) + 32'(hrsp_held) + 32'(hrsp_count)
             + 32'(hrsp_deferred_q) == HrspCredits)
  `IA_ASSERT(HdatCreditsConserved,
             32'(hdat_pending) + 32'(hdat_credit_o) + 32'(hdat_held) == HdatCredits)
  `IA_ASSERT(FreeOnlyDeferred,
             32'(slots_freed) <= 32'(hwb_deferred_q) + 32'(hrsp_deferred_q))

  `IA_ASSERT(LinkLevelHolds, host_link_ready_o |=> host_link_ready_o)
  `IA_ASSERT(HdatOneSlice, $onehot0(sl_hdat_valid_o))
  `IA_ASSERT(AcceptOnlyWhenUp,
             (hreq_accept || hwb_accept || hrsp_accept || hdat_accept) |-> link_up)
  `IA_ASSERT(OutboundOnlyWhenUp, (dbi_valid_o || drsp_valid_o || ddat_valid_o) |-> $past(link_up))
  `IA_ASSERT(ErrorOnlyAfterInit, err_o.valid |-> $past(init_done_i))
  `IA_ASSERT_INIT(DropsFitBatch, DropKinds <= ErrBatchHostPort && ErrBatchHostPort <= ErrMaxBatch)
  `IA_COVER(SeveralDropsInOneCycle, err_o.valid && (err_o.more != '0))
  `IA_ASSERT_KNOWN(LinkReadyKnown, host_link_ready_o)
  `IA_ASSERT_KNOWN(LinkUpKnown, link_up_o)
  `IA_ASSERT_KNOWN(InboundCreditsKnown, {hreq_credit_o, hwb_credit_o, hrsp_credit_o, hdat_credit_o})
  `IA_ASSERT_KNOWN(OutboundValidsKnown, {dbi_valid_o, drsp_valid_o, ddat_valid_o})
  `IA_ASSERT_KNOWN(SliceValidsKnown, {sl_hreq_valid_o, sl_hwb_valid_o, sl_hrsp_valid_o,
                                      sl_hdat_valid_o})
  `IA_ASSERT_KNOWN(SliceReadiesKnown, {sl_dbi_ready_o, sl_drsp_ready_o, sl_ddat_ready_o})
  `IA_ASSERT_KNOWN(ErrorKnown, err_o)
  `IA_ASSERT(HdatBeatKnown, (sl_hdat_valid_o != '0) |-> !$isunknown(sl_hdat_o))
  `IA_ASSERT(InboundValidsKnown, !$isunknown
             ({hreq_valid_i, hwb_valid_i, hrsp_valid_i, hdat_valid_i}))
  `IA_ASSERT(OutboundCreditsKnown, !$isunknown({dbi_credit_i, drsp_credit_i, ddat_credit_i,
                                                sl_hdat_free_i}))

  for (genvar s = 0; s < NumSlices; s++) begin : gen_slice_checks
    `IA_ASSERT(HreqKnown, sl_hreq_valid_o[s] |-> !$isunknown(sl_hreq_o[s]))
    `IA_ASSERT(HwbKnown, sl_hwb_valid_o[s] |-> !$isunknown(sl_hwb_o[s]))
    `IA_ASSERT(HrspKnown, sl_hrsp_valid_o[s] |-> !$isunknown(sl_hrsp_o[s]))
    `IA_ASSERT(HreqRouted, sl_hreq_valid_o[s] |-> slice_of(sl_hreq_o[s].line) == slice_t'(s))
    `IA_ASSERT(HwbRouted, sl_hwb_valid_o[s] |-> slice_of(sl_hwb_o[s].line) == slice_t'(s))
    `IA_ASSERT(HrspRouted, sl_hrsp_valid_o[s] |-> slice_of(sl_hrsp_o[s].line) == slice_t'(s))
  end

endmodule
