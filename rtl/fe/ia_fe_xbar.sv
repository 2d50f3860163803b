// Crossbars between the client ports and the slices for requests, write data, responses and acks.
module ia_fe_xbar
  import ia_llc_pkg::*;
  import ia_fe_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // port side
  input  logic       [NumPorts-1:0][NumSlices-1:0] voq_valid_i,
  output logic       [NumPorts-1:0][NumSlices-1:0] voq_pop_o,
  input  slice_req_t [NumPorts-1:0][NumSlices-1:0] voq_req_i,
  input  logic       [NumPorts-1:0]                wd_valid_i,
  output logic       [NumPorts-1:0]                wd_ready_o,
  input  slice_t     [NumPorts-1:0]                wd_slice_i,
  input  wd_beat_t   [NumPorts-1:0]                wd_i,
  input  wd_ctl_t    [NumPorts-1:0]                wd_ctl_i,
  output pool_idx_t  [NumPorts-1:0]                wd_entry_o,
  output logic       [NumPorts-1:0]                rsp_valid_o,
  output slice_rsp_t [NumPorts-1:0]                rsp_o,
  input  logic       [NumPorts-1:0][RobParity-1:0] rsp_blocked_i,
  output logic       [NumPorts-1:0]                ack_valid_o,
  output slice_ack_t [NumPorts-1:0]                ack_o,

  // slice side
  output logic       [NumSlices-1:0]              sl_req_valid_o,
  input  logic       [NumSlices-1:0]              sl_req_ready_i,
  output slice_req_t [NumSlices-1:0]              sl_req_o,
  output logic       [NumSlices-1:0][WdLanes-1:0] sl_wd_valid_o,
  input  logic       [NumSlices-1:0][WdLanes-1:0] sl_wd_ready_i,
  output wd_beat_t   [NumSlices-1:0][WdLanes-1:0] sl_wd_o,
  input  pool_idx_t  [NumSlices-1:0][WdLanes-1:0] sl_wd_entry_i,
  input  logic       [NumSlices-1:0]              sl_rsp_valid_i,
  output logic       [NumSlices-1:0]              sl_rsp_ready_o,
  input  slice_rsp_t [NumSlices-1:0]              sl_rsp_i,
  input  logic       [NumSlices-1:0]              sl_ack_valid_i,
  output logic       [NumSlices-1:0]              sl_ack_ready_o,
  input  slice_ack_t [NumSlices-1:0]              sl_ack_i
);

  `include "ia_assert.svh"

  typedef logic [NumSlices-1:0] slice_vec_t;

  // Round-robin pick among slices; mask marks the slices after the last winner.
  function automatic slice_vec_t rr_pick(slice_vec_t req, slice_vec_t mask);
    slice_vec_t masked;
    masked = req & mask;
    if (masked != '0) return masked & ~(masked - 1'b1);
    return req & ~(req - 1'b1);
  endfunction

  // Whether slice would win if it were requesting, whatever its own valid.
  function automatic logic rr_wins(slice_vec_t req, slice_vec_t mask, int unsigned slice);
    slice_vec_t pick;
    pick = rr_pick(req | (slice_vec_t'(1) << slice), mask);
    return pick[slice];
  endfunction

  function automatic slice_vec_t rr_next_mask(slice_vec_t grant);
    if (grant[NumSlices-1]) return '1;
    return ~((grant << 1) - 1'b1) & ~grant;
  endfunction

  // REQUEST CROSSBAR
  for (genvar slice = 0; slice < NumSlices; slice++) begin : gen_req
    logic       [NumPorts-1:0] req;
    logic       [NumPorts-1:0] grant;
    port_t                     grant_idx;
    logic                      any;
    logic                      load;
    logic                      valid_q;
    slice_req_t                req_q;

    for (genvar port = 0; port < NumPorts; port++) begin : gen_port
      assign req[port]              = voq_valid_i[port][slice];
      assign voq_pop_o[port][slice] = load && grant[port];
    end

    assign load = !valid_q || sl_req_ready_i[slice];

    ia_rr_arb #(
      .N(NumPorts)
    ) u_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (req),
      .take_i     (load),
      .grant_o    (grant),
      .grant_idx_o(grant_idx),
      .valid_o    (any)
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q <= 1'b0;
        req_q   <= '0;
      end else if (load) begin
        valid_q <= any;
        if (any) req_q <= voq_req_i[grant_idx][slice];
      end
    end

    assign sl_req_valid_o[slice] = valid_q;
    assign sl_req_o[slice]       = req_q;

    `IA_ASSERT_HANDSHAKE(SliceReqHandshake, sl_req_valid_o[slice], sl_req_ready_i[slice],
                         sl_req_o[slice])
  end

  // WRITE-DATA LANES
  // A lane stays with one port from the first beat of a line to its last.
  // A first beat offered to the slice stays offered until it is taken, so the
  // lane keeps the port it granted. Lane 1 takes a new line only when lane 0
  // is held, offered or granted this cycle. A parked lane keeps its line while
  // its port writes other lines, which may take the other lane of the slice.
  // A slice holds one parked lane at most, so a line that will be parked
  // waits for a slice without one, and the other lane always frees up.
  logic [NumSlices-1:0][WdLanes-1:0][NumPorts-1:0] lane_grant;
  logic [NumSlices-1:0][WdLanes-1:0]               lane_take;

  for (genvar slice = 0; slice < NumSlices; slice++) begin : gen_wd
    logic  [ WdLanes-1:0]               busy_q;
    logic  [ WdLanes-1:0]               offer_q;
    logic  [ WdLanes-1:0]               parked_q;
    logic  [ WdLanes-1:0]               parkable_q;  // its line is or will be parked
    logic  [ WdLanes-1:0]               reserved;
    logic  [NumPorts-1:0]               parkable;
    logic                               first_parkable;
    port_t [ WdLanes-1:0]               owner_q;
    logic  [ WdLanes-1:0]               owned;
    logic  [ WdLanes-1:0]               lane_match;
    logic  [NumPorts-1:0]               offers;
    logic  [NumPorts-1:0]               want_new;
    logic  [ WdLanes-1:0][NumPorts-1:0] arb_req;
    logic  [ WdLanes-1:0][NumPorts-1:0] arb_grant;
    port_t [ WdLanes-1:0]               arb_idx;
    logic  [ WdLanes-1:0]               arb_any;
    port_t [ WdLanes-1:0]               lane_port;
    logic  [ WdLanes-1:0]               lane_valid;

    assign owned = busy_q | offer_q;

    // lane 1 needs only its own grant index
    logic [NumPorts-1:0] unused_grant;
    assign unused_grant = arb_grant[1];

    for (genvar port = 0; port < NumPorts; port++) begin : gen_port
      logic here;
      assign here = wd_valid_i[port] && (wd_slice_i[port] == slice_t'(slice));
      assign offers[port] = (offer_q[0] && owner_q[0] == port_t'(port)) ||
                            (offer_q[1] && owner_q[1] == port_t'(port));
      assign parkable[port] = wd_ctl_i[port].parkable;
      assign want_new[port] = here && wd_ctl_i[port].open && !offers[port] &&
                              !(parkable[port] && reserved != '0);
    end

    // A lane is reserved for parking from the offer of its line's first beat.
    for (genvar lane = 0; lane < WdLanes; lane++) begin : gen_reserved
      assign reserved[lane] = parkable_q[lane] ||
                              (offer_q[lane] && wd_ctl_i[owner_q[lane]].parkable);
    end

    assign arb_req[0] = owned[0] ? '0 : want_new;
    assign first_parkable = arb_any[0] && ((arb_grant[0] & parkable) != '0);
    assign arb_req[1] = (owned[1] || !(owned[0] || arb_any[0])) ? '0 :
                        (want_new & ~arb_grant[0] & ~(first_parkable ? parkable : '0));

    for (genvar lane = 0; lane < WdLanes; lane++) begin : gen_lane
      ia_rr_arb #(
        .N(NumPorts)
      ) u_arb (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .req_i      (arb_req[lane]),
        .take_i     (!owned[lane]),
        .grant_o    (arb_grant[lane]),
        .grant_idx_o(arb_idx[lane]),
        .valid_o    (arb_any[lane])
      );

      // the owner's beat is for this lane
      assign lane_match[lane] = parked_q[lane] ? wd_ctl_i[owner_q[lane]].resume :
                                offer_q[lane]  ? wd_ctl_i[owner_q[lane]].open :
                                                 !wd_ctl_i[owner_q[lane]].open &&
                                                 !wd_ctl_i[owner_q[lane]].resume;

      assign lane_port[lane] = owned[lane] ? owner_q[lane] : arb_idx[lane];
      assign lane_valid[lane] = owned[lane] ?
                                (wd_valid_i[owner_q[lane]] &&
                                 wd_slice_i[owner_q[lane]] == slice_t'(slice) &&
                                 lane_match[lane]) :
                                arb_any[lane];

      assign sl_wd_valid_o[slice][lane] = lane_valid[lane];
      assign sl_wd_o[slice][lane] = wd_i[lane_port[lane]];
      assign lane_take[slice][lane] = lane_valid[lane] && sl_wd_ready_i[slice][lane];

      for (genvar port = 0; port < NumPorts; port++) begin : gen_grant
        assign lane_grant[slice][lane][port] = lane_valid[lane] &&
                                               (lane_port[lane] == port_t'(port));
      end

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          busy_q[lane]   <= 1'b0;
          offer_q[lane]  <= 1'b0;
          parked_q[lane] <= 1'b0;
          parkable_q[lane] <= 1'b0;
          owner_q[lane]  <= '0;
        end else begin
          if (lane_take[slice][lane]) begin
            busy_q[lane]   <= !wd_i[lane_port[lane]].last;
            offer_q[lane]  <= 1'b0;
            parked_q[lane] <= wd_ctl_i[lane_port[lane]].park;
            if (wd_ctl_i[lane_port[lane]].open) begin
              parkable_q[lane] <= wd_ctl_i[lane_port[lane]].parkable;
            end
            if (wd_i[lane_port[lane]].last) parkable_q[lane] <= 1'b0;
          end else if (lane_valid[lane] && !busy_q[lane]) begin
            offer_q[lane] <= 1'b1;
          end
          if (lane_valid[lane]) owner_q[lane] <= lane_port[lane];
        end
      end

      `IA_ASSERT_HANDSHAKE(LaneHandshake, sl_wd_valid_o[slice][lane], sl_wd_ready_i[slice][lane],
                           sl_wd_o[slice][lane])
      `IA_ASSERT(FirstBeatOnFreeLane,
                 lane_take[slice][lane] && !busy_q[lane] |-> !wd_i[lane_port[lane]].last)
      `IA_ASSERT(OfferStaysValid, offer_q[lane] |-> lane_valid[lane])
      `IA_ASSERT(ParkedLaneBusy, parked_q[lane] |-> busy_q[lane])
      `IA_ASSERT(ParkNotLast, lane_take[slice][lane] && wd_ctl_i[lane_port[lane]].park |->
                              !wd_i[lane_port[lane]].last)
    end

    `IA_ASSERT(LanesDistinctOwners,
               owned[0] && owned[1] && owner_q[0] == owner_q[1] |-> parked_q[0] != parked_q[1])
    `IA_ASSERT(OneParkedLane, $onehot0(parked_q))
    `IA_ASSERT(OneReservedLane, $onehot0(reserved))
    `IA_ASSERT(ParkedLaneReserved, (parked_q & ~parkable_q) == '0)
    `IA_COVER(LaneParked, parked_q != '0)
    `IA_COVER(OwnerOnBothLanes, owned[0] && owned[1] && owner_q[0] == owner_q[1])
    `IA_COVER(BothLanesMove, lane_take[slice][0] && lane_take[slice][1])
  end

  always_comb begin
    wd_ready_o = '0;
    wd_entry_o = '0;
    for (int unsigned slice = 0; slice < NumSlices; slice++) begin
      for (int unsigned lane = 0; lane < WdLanes; lane++) begin
        for (int unsigned port = 0; port < NumPorts; port++) begin
          if (lane_grant[slice][lane][port]) begin
            wd_ready_o[port] = sl_wd_ready_i[slice][lane];
            wd_entry_o[port] = sl_wd_entry_i[slice][lane];
          end
        end
      end
    end
  end

  // RESPONSE AND ACK CROSSBARS
  // The ready toward a slice is worked out as if that slice were requesting,
  // so it never depends on its own valid.
  slice_vec_t [NumPorts-1:0] rsp_mask_q;
  slice_vec_t [NumPorts-1:0] ack_mask_q;
  slice_vec_t [NumPorts-1:0] rsp_req;
  slice_vec_t [NumPorts-1:0] ack_req;
  slice_vec_t [NumPorts-1:0] rsp_grant;
  slice_vec_t [NumPorts-1:0] ack_grant;
  logic       [NumPorts-1:0] rsp_take;

  always_comb begin
    for (int unsigned port = 0; port < NumPorts; port++) begin
      for (int unsigned slice = 0; slice < NumSlices; slice++) begin
        rsp_req[port][slice] = sl_rsp_valid_i[slice] && (sl_rsp_i[slice].port == port_t'(port));
        ack_req[port][slice] = sl_ack_valid_i[slice] && (sl_ack_i[slice].port == port_t'(port));
      end
      rsp_grant[port] = rr_pick(rsp_req[port], rsp_mask_q[port]);
      ack_grant[port] = rr_pick(ack_req[port], ack_mask_q[port]);
    end
  end

  always_comb begin
    for (int unsigned port = 0; port < NumPorts; port++) begin
      rsp_valid_o[port] = (rsp_req[port] != '0);
      ack_valid_o[port] = (ack_req[port] != '0);
      rsp_o[port]       = '0;
      ack_o[port]       = '0;
      for (int unsigned slice = 0; slice < NumSlices; slice++) begin
        if (rsp_grant[port][slice]) rsp_o[port] = sl_rsp_i[slice];
        if (ack_grant[port][slice]) ack_o[port] = sl_ack_i[slice];
      end
      rsp_take[port] = rsp_valid_o[port] && !rsp_blocked_i[port][rsp_o[port].tid[0]];
    end
  end

  for (genvar slice = 0; slice < NumSlices; slice++) begin : gen_ready
    port_t rsp_port;
    port_t ack_port;

    assign rsp_port = sl_rsp_i[slice].port;
    assign ack_port = sl_ack_i[slice].port;

    assign sl_rsp_ready_o[slice] = rr_wins(
        rsp_req[rsp_port], rsp_mask_q[rsp_port], slice
    ) && !rsp_blocked_i[rsp_port][sl_rsp_i[slice].tid[0]];
    assign sl_ack_ready_o[slice] = rr_wins(ack_req[ack_port], ack_mask_q[ack_port], slice);

    `IA_ASSERT(RspTakeReachesPort,
               sl_rsp_valid_i[slice] && sl_rsp_ready_o[slice] |->
                                   rsp_take[rsp_port] && rsp_grant[rsp_port][slice])
    `IA_ASSERT(AckTakeReachesPort,
               sl_ack_valid_i[slice] && sl_ack_ready_o[slice] |->
                                   ack_valid_o[ack_port] && ack_grant[ack_port][slice])
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_mask_q <= '{default: '1};
      ack_mask_q <= '{default: '1};
    end else begin
      for (int unsigned port = 0; port < NumPorts; port++) begin
        if (rsp_take[port]) rsp_mask_q[port] <= rr_next_mask(rsp_grant[port]);
        if (ack_valid_o[port]) ack_mask_q[port] <= rr_next_mask(ack_grant[port]);
      end
    end
  end

  for (genvar port = 0; port < NumPorts; port++) begin : gen_port_check
    `IA_ASSERT(RspTakeHasReady,
               rsp_take[port] |-> (sl_rsp_valid_i & sl_rsp_ready_o & rsp_grant[port]) != '0)
  end

  for (genvar slice = 0; slice < NumSlices; slice++) begin : gen_check
    `IA_ASSERT_HANDSHAKE(RspHandshake, sl_rsp_valid_i[slice], sl_rsp_ready_o[slice],
                         sl_rsp_i[slice])
    `IA_ASSERT_HANDSHAKE(AckHandshake, sl_ack_valid_i[slice], sl_ack_ready_o[slice],
                         sl_ack_i[slice])
  end

endmodule
