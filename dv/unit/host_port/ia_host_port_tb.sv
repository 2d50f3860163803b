// Testbench of the host port with a credited link model and four behavioural slices.
module ia_host_port_tb;

  import ia_llc_pkg::*;
  import ia_host_pkg::*;

  parameter int unsigned PaWidth = ReducedPaWidth;
  parameter int unsigned Epochs = 9;

  localparam longint WatchdogCycles = 400_000;
  localparam int DrainLimit = 20_000;
  localparam int StallLimit = 5_000;
  localparam int OfferLimit = 2;  // cycles from arrival to the offer of a slice's oldest
  localparam int HdatLatency = 1;  // cycles from a beat on the link to its slice
  localparam int ErrLatency = 1;  // cycles from a dropped message to its event
  localparam int MaxOutCredits = 63;
  localparam int KeptLineBits = PaWidth - 6;

  localparam int NumIn = 4;  // HREQ, HWB, HRSP, HDAT
  localparam int NumOut = 3;  // DBI, DRSP, DDAT
  localparam int Hdat = 3;
  localparam int Dbi = 0;
  localparam int Drsp = 1;
  localparam int Ddat = 2;

  localparam int InCredits[NumIn] = '{HreqCredits, HwbCredits, HrspCredits, HdatCredits};
  localparam string InName[NumIn] = '{"HREQ", "HWB", "HRSP", "HDAT"};
  localparam string OutName[NumOut] = '{"DBI", "DRSP", "DDAT"};

  typedef struct {
    logic [2:0]   agent;
    logic [2:0]   op;
    logic [33:0]  line;
    logic         half;
    logic         poison;
    logic [255:0] data;
    longint       cycle;
  } rec_t;

  // DESIGN SIGNALS
  logic                       clk;
  logic                       rst_n;
  logic                       init_done;
  logic                       link_level;
  logic                       block_level;

  logic                       hreq_valid;
  hreq_msg_t                  hreq;
  logic                       hreq_credit;
  logic                       hwb_valid;
  hwb_msg_t                   hwb;
  logic                       hwb_credit;
  logic                       hrsp_valid;
  hrsp_msg_t                  hrsp;
  logic                       hrsp_credit;
  logic                       hdat_valid;
  hdat_msg_t                  hdat;
  logic                       hdat_credit;
  logic                       dbi_valid;
  dbi_msg_t                   dbi;
  logic                       dbi_credit;
  logic                       drsp_valid;
  drsp_msg_t                  drsp;
  logic                       drsp_credit;
  logic                       ddat_valid;
  ddat_msg_t                  ddat;
  logic                       ddat_credit;

  logic       [NumSlices-1:0] sl_hreq_valid;
  logic       [NumSlices-1:0] sl_hreq_ready;
  hreq_msg_t  [NumSlices-1:0] sl_hreq;
  logic       [NumSlices-1:0] sl_hwb_valid;
  logic       [NumSlices-1:0] sl_hwb_ready;
  hwb_msg_t   [NumSlices-1:0] sl_hwb;
  logic       [NumSlices-1:0] sl_hrsp_valid;
  logic       [NumSlices-1:0] sl_hrsp_ready;
  hrsp_msg_t  [NumSlices-1:0] sl_hrsp;
  logic       [NumSlices-1:0] sl_hdat_valid;
  hdat_msg_t                  sl_hdat;
  logic       [NumSlices-1:0] sl_hdat_free;
  logic       [NumSlices-1:0] sl_dbi_valid;
  logic       [NumSlices-1:0] sl_dbi_more;
  logic       [NumSlices-1:0] sl_dbi_ready;
  dbi_msg_t   [NumSlices-1:0] sl_dbi;
  logic       [NumSlices-1:0] sl_drsp_valid;
  logic       [NumSlices-1:0] sl_drsp_more;
  logic       [NumSlices-1:0] sl_drsp_ready;
  drsp_msg_t  [NumSlices-1:0] sl_drsp;
  logic       [NumSlices-1:0] sl_ddat_valid;
  logic       [NumSlices-1:0] sl_ddat_more;
  logic       [NumSlices-1:0] sl_ddat_ready;
  ddat_msg_t  [NumSlices-1:0] sl_ddat;
  logic                       link_up;
  err_event_t                 err;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  ia_host_port #(
      .PaWidth(PaWidth)
  ) u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .init_done_i      (init_done),
      .host_link_ready_i(link_level),
      .host_link_ready_o(block_level),
      .hreq_valid_i     (hreq_valid),
      .hreq_i           (hreq),
      .hreq_credit_o    (hreq_credit),
      .hwb_valid_i      (hwb_valid),
      .hwb_i            (hwb),
      .hwb_credit_o     (hwb_credit),
      .hrsp_valid_i     (hrsp_valid),
      .hrsp_i           (hrsp),
      .hrsp_credit_o    (hrsp_credit),
      .hdat_valid_i     (hdat_valid),
      .hdat_i           (hdat),
      .hdat_credit_o    (hdat_credit),
      .dbi_valid_o      (dbi_valid),
      .dbi_o            (dbi),
      .dbi_credit_i     (dbi_credit),
      .drsp_valid_o     (drsp_valid),
      .drsp_o           (drsp),
      .drsp_credit_i    (drsp_credit),
      .ddat_valid_o     (ddat_valid),
      .ddat_o           (ddat),
      .ddat_credit_i    (ddat_credit),
      .sl_hreq_valid_o  (sl_hreq_valid),
      .sl_hreq_ready_i  (sl_hreq_ready),
      .sl_hreq_o        (sl_hreq),
      .sl_hwb_valid_o   (sl_hwb_valid),
      .sl_hwb_ready_i   (sl_hwb_ready),
      .sl_hwb_o         (sl_hwb),
      .sl_hrsp_valid_o  (sl_hrsp_valid),
      .sl_hrsp_ready_i  (sl_hrsp_ready),
      .sl_hrsp_o        (sl_hrsp),
      .sl_hdat_valid_o  (sl_hdat_valid),
      .sl_hdat_o        (sl_hdat),
      .sl_hdat_free_i   (sl_hdat_free),
      .sl_dbi_valid_i   (sl_dbi_valid),
      .sl_dbi_more_i    (sl_dbi_more),
      .sl_dbi_ready_o   (sl_dbi_ready),
      .sl_dbi_i         (sl_dbi),
      .sl_drsp_valid_i  (sl_drsp_valid),
      .sl_drsp_more_i   (sl_drsp_more),
      .sl_drsp_ready_o  (sl_drsp_ready),
      .sl_drsp_i        (sl_drsp),
      .sl_ddat_valid_i  (sl_ddat_valid),
      .sl_ddat_more_i   (sl_ddat_more),
      .sl_ddat_ready_o  (sl_ddat_ready),
      .sl_ddat_i        (sl_ddat),
      .link_up_o        (link_up),
      .err_o            (err)
  );

  // MODEL STATE
  longint cycle;
  int errors;

  // link, inbound side
  int link_credits[NumIn];  // credits the link holds
  int in_block[NumIn];  // sent with a credit, space not yet freed
  int deferred[NumIn];  // data-carrying messages taken, their credit held for a slot
  logic send_valid[NumIn];
  rec_t send_rec[NumIn];
  logic send_legal[NumIn];

  // link, outbound side
  int block_credits[NumOut];  // granted by the link and not yet used
  logic grant[NumOut];
  logic grant_beyond[NumOut];  // a pulse past the 63 the block may hold
  logic offered_before[NumOut];  // a slice presented on the channel last cycle
  // A message waited at the end of last cycle: presented and not taken, or promised behind a take.
  logic waiting_before[NumOut];
  logic fresh_credit[NumOut];  // last cycle's pulse gave the block its only credit
  logic up_before;

  // expectations
  rec_t exp_in[3][NumSlices][$];
  rec_t exp_beats[$];
  rec_t exp_out[NumOut][NumSlices][$];
  logic exp_err_valid[ErrLatency+1];
  int exp_err_count[ErrLatency+1];  // events of the report
  logic [33:0] exp_err_line[ErrLatency+1];
  longint drops_logged;  // drops the specification has the block log
  longint events_seen;  // events the reports carried

  // slices
  int slots_owed[NumSlices];  // data-carrying messages taken whose slot is not yet freed
  rec_t src[NumOut][NumSlices][$];
  logic presenting[NumOut][NumSlices];
  logic more[NumOut][NumSlices];  // next message promised for the cycle after a take
  logic promised[NumOut][NumSlices];
  int open_go[logic [36:0]];  // agent and line of a GO: 1 made, 2 sent, 3 half 0 sent
  bit half0_open[NumSlices];
  bit prev_up;

  // one-slice stream
  localparam int StreamLength = 48;
  bit     stream_on;
  int     stream_slice;
  longint stream_first[NumOut];
  longint stream_last[NumOut];
  int     stream_count[NumOut];

  // phase settings
  int send_pct;
  int ready_pct[3][NumSlices];
  int free_pct;
  int grant_pct[NumOut];
  int present_pct;
  int more_pct;
  int gen_pct;
  bit traffic_on;
  bit inject_on;

  // link bring-up of the epoch
  int link_mode;  // 0 before, 1 with, 2 after the block's level
  int link_delay;
  int init_delay;
  longint epoch_start;
  longint block_rise;
  longint link_rise;
  bit both_seen;
  bit first_cycle_done;
  bit first_credit_seen[NumIn];
  bit first_use_done[NumIn];
  bit first_cycle_inject;
  longint last_progress;

  // COVERAGE
  typedef enum int {
    CovLinkBefore,
    CovLinkWith,
    CovLinkAfter,
    CovFirstCycleMsg,
    CovFirstCreditUse,
    CovMsgLevelLowLogged,
    CovMsgBeforeInit,
    CovCreditLevelLow,
    CovOverrun,
    CovUpperBits,
    CovResetMidTraffic,
    CovHreqStoreFull,
    CovHwbStoreFull,
    CovHrspStoreFull,
    CovHdatAllCredits,
    CovHwbCreditHeld,
    CovHrspCreditResumed,
    CovSliceBypass,
    CovAllSlicesTake,
    CovMultiFree,
    CovDdatInterleave,
    CovDbiStarved,
    CovOutCreditsHigh,
    CovCreditBeyondLimit,
    CovDrain,
    CovSeveralDrops,
    CovAllSevenDrops,
    CovInboundAndCreditDrops,
    CovMoreTaken,
    CovSentAfterCredit,
    NumCov
  } cov_e;

  int cov[NumCov];
  localparam string CovName[NumCov] = '{
      "link_level_before_block",
      "link_level_with_block",
      "link_level_after_block",
      "message_in_first_cycle_both_high",
      "message_in_first_cycle_of_a_credit",
      "message_while_level_low_logged",
      "message_before_init_silent",
      "credit_pulse_while_level_low",
      "overrun_without_credit",
      "line_with_upper_bits_routed",
      "reset_in_mid_traffic",
      "hreq_store_full",
      "hwb_store_full",
      "hrsp_store_full",
      "hdat_all_credits_used",
      "hwb_credit_held_for_its_slot",
      "hrsp_credit_returned_by_a_slot_free",
      "slice_passes_older_message_of_other_slice",
      "four_slices_take_in_one_cycle",
      "several_hdat_frees_in_one_cycle",
      "ddat_beats_of_two_slices_interleaved",
      "dbi_without_credits_while_drsp_or_ddat_send",
      "outbound_credits_above_48",
      "credit_pulse_beyond_63_dropped",
      "drained_with_all_credits_back",
      "several_drops_logged_in_one_cycle",
      "seven_drops_logged_in_one_cycle",
      "message_and_credit_dropped_in_one_cycle",
      "slice_taken_with_its_next_promised",
      "message_in_the_cycle_after_its_credit"
  };

  function automatic void fail(string what);
    errors++;
    if (errors <= 20) $error("cycle %0d: %s", cycle, what);
  endfunction

  // SPECIFICATION FUNCTIONS
  function automatic logic [33:0] kept(logic [33:0] line);
    logic [33:0] mask;
    mask = (34'(1) << KeptLineBits) - 34'(1);
    return line & mask;
  endfunction

  // LA[1:0] XOR the sixteen two-bit groups of LA[33:2], upper bits taken as zero
  function automatic int slice_for(logic [33:0] line);
    logic [33:0] la;
    logic [ 1:0] s;
    la = kept(line);
    s  = la[1:0];
    for (int g = 1; g <= 16; g++) s ^= la[2*g+:2];
    return int'(s);
  endfunction

  function automatic logic [33:0] random_line(bit upper);
    logic [33:0] line;
    line = {$urandom(), $urandom()};
    if (!upper) line = kept(line);
    return line;
  endfunction

  // a line of slice s, the ignored upper bits random
  function automatic logic [33:0] line_of_slice(int s, bit upper);
    logic [33:0] line;
    line = random_line(upper);
    line[1:0] = line[1:0] ^ 2'(slice_for(line)) ^ 2'(s);
    return line;
  endfunction

  function automatic logic [255:0] random_data();
    logic [255:0] data;
    for (int w = 0; w < 8; w++) data[32*w+:32] = $urandom();
    return data;
  endfunction

  function automatic bit chance(int pct);
    return $urandom_range(99) < pct;
  endfunction

  function automatic string show(rec_t r);
    return $sformatf(
        "agent %0d op %0d line %h half %0d poison %0d data %h...",
        r.agent,
        r.op,
        r.line,
        r.half,
        r.poison,
        r.data[31:0]
    );
  endfunction

  function automatic bit same_msg(rec_t a, rec_t b, bit with_data);
    if (a.agent !== b.agent || a.line !== b.line) return 0;
    if (!with_data) return a.op === b.op;
    return a.half === b.half && a.poison === b.poison && a.data === b.data;
  endfunction

  // INBOUND GENERATION
  function automatic rec_t new_inbound(int c);
    rec_t r;
    r.agent  = 3'($urandom());
    r.line   = random_line(KeptLineBits < 34 && chance(30));
    r.half   = 1'($urandom());
    r.poison = chance(10);
    r.data   = random_data();
    case (c)
      0: r.op = 3'($urandom_range(1));
      1: r.op = 3'($urandom_range(1));
      2: r.op = 3'($urandom_range(4));
      default: r.op = '0;
    endcase
    return r;
  endfunction

  // OUTBOUND GENERATION
  function automatic void generate_outbound(int s);
    rec_t r;
    if (src[Dbi][s].size() < 4 && chance(gen_pct)) begin
      r.agent = 3'($urandom());
      r.op    = 3'($urandom_range(1));
      r.line  = line_of_slice(s, KeptLineBits < 34 && chance(20));
      r.half  = 1'b0;
      r.poison = 1'b0;
      r.data  = '0;
      src[Dbi][s].push_back(r);
    end
    if (src[Drsp][s].size() < 4 && chance(gen_pct)) begin
      r.agent  = 3'($urandom());
      r.op     = 3'($urandom_range(2));
      r.half   = 1'b0;
      r.poison = 1'b0;
      r.data   = '0;
      // one GO per agent and line until its data is through
      do begin
        r.line = line_of_slice(s, 0);
      end while (open_go.exists(
          {r.agent, r.line}
      ));
      if (r.op != 3'(DrspWbCmp)) open_go[{r.agent, r.line}] = 1;
      src[Drsp][s].push_back(r);
    end
  endfunction

  // PHASES
  // A phase in which every slice stalls is followed by one in which every slice is ready, so the stores that filled
  // are offered to all four slices at once.
  int last_style = 1;

  task automatic new_phase();
    int style;
    style    = (last_style == 0) ? 1 : $urandom_range(5);
    last_style = style;
    send_pct = (style == 0) ? 95 : $urandom_range(20, 90);
    free_pct = $urandom_range(5, 80);
    present_pct = $urandom_range(30, 100);
    more_pct = $urandom_range(0, 100);
    gen_pct  = $urandom_range(10, 90);
    for (int c = 0; c < 3; c++) begin
      for (int s = 0; s < NumSlices; s++) begin
        case (style)
          0:       ready_pct[c][s] = 0;  // every slice stalls
          1:       ready_pct[c][s] = 100;  // every slice ready
          2:       ready_pct[c][s] = (s == c) ? 0 : 100;  // one slice stalls
          default: ready_pct[c][s] = $urandom_range(0, 100);
        endcase
      end
    end
    for (int c = 0; c < NumOut; c++) grant_pct[c] = $urandom_range(5, 100);
    if (style == 3) grant_pct[Dbi] = 0;  // DBI starved
    if (style == 4) begin  // credits pile up at the block
      for (int c = 0; c < NumOut; c++) grant_pct[c] = 100;
      present_pct = 10;
      gen_pct = 5;
    end
  endtask

  task automatic drain_phase();
    send_pct = 0;
    free_pct = 100;
    present_pct = 100;
    more_pct = 100;
    gen_pct = 0;
    for (int c = 0; c < 3; c++) for (int s = 0; s < NumSlices; s++) ready_pct[c][s] = 100;
    for (int c = 0; c < NumOut; c++) grant_pct[c] = 100;
  endtask

  // MODEL RESET
  task automatic clear_model();
    for (int c = 0; c < NumIn; c++) begin
      link_credits[c] = 0;
      in_block[c] = 0;
      deferred[c] = 0;
      first_credit_seen[c] = 0;
      first_use_done[c] = 0;
    end
    for (int c = 0; c < NumOut; c++) begin
      block_credits[c] = 0;
      waiting_before[c] = 0;
      fresh_credit[c] = 0;
    end
    up_before = 0;
    for (int c = 0; c < 3; c++) for (int s = 0; s < NumSlices; s++) exp_in[c][s].delete();
    exp_beats.delete();
    for (int c = 0; c < NumOut; c++) begin
      for (int s = 0; s < NumSlices; s++) begin
        exp_out[c][s].delete();
        src[c][s].delete();
        presenting[c][s] = 0;
        more[c][s] = 0;
        promised[c][s] = 0;
      end
    end
    // a report still on its way is lost with the reset
    for (int i = 0; i < ErrLatency; i++) begin
      if (exp_err_valid[i]) drops_logged -= exp_err_count[i];
    end
    for (int i = 0; i <= ErrLatency; i++) begin
      exp_err_valid[i] = 0;
      exp_err_count[i] = 0;
      exp_err_line[i]  = '0;
    end
    for (int s = 0; s < NumSlices; s++) begin
      slots_owed[s] = 0;
      half0_open[s] = 0;
    end
    open_go.delete();
    prev_up = 0;
    both_seen = 0;
    first_cycle_done = 0;
    block_rise = -1;
    link_rise = -1;
  endtask

  // DRIVE
  // Everything is driven after the falling edge from the state the model
  // holds after the last rising edge.
  function automatic bit levels_high();
    return block_level === 1'b1 && link_level === 1'b1;
  endfunction

  task automatic drive_levels();
    longint age;
    age = cycle - epoch_start;
    if (!init_done && age >= init_delay) init_done = 1'b1;
    case (link_mode)
      0: if (age >= init_delay - link_delay) link_level = 1'b1;
      1: if (block_level === 1'b1) link_level = 1'b1;
      default: if (block_rise >= 0 && cycle >= block_rise + link_delay) link_level = 1'b1;
    endcase
  endtask

  task automatic drive_link();
    bit up;
    bit burst;  // every channel and every credit at once while a level is low
    up = levels_high();
    burst = inject_on && !up && chance(init_done ? 20 : 3);
    for (int c = 0; c < NumIn; c++) begin
      send_valid[c] = 0;
      send_legal[c] = 0;
      if (up && link_credits[c] > 0 && (chance(
              send_pct
          ) || (first_credit_seen[c] && !first_use_done[c]))) begin
        send_valid[c] = 1;
        send_legal[c] = 1;
      end else if (burst || (inject_on && !up && chance(10))) begin
        send_valid[c] = 1;
      end else if (inject_on && up && link_credits[c] == 0 && chance(1)) begin
        send_valid[c] = 1;
      end
      if (up && !first_cycle_done && first_cycle_inject && c == 0) begin
        send_valid[c] = 1;
        send_legal[c] = 0;
      end
      if (send_valid[c]) send_rec[c] = new_inbound(c);
    end

    hreq_valid = send_valid[0];
    hreq = '{
        agent: send_rec[0].agent,
        op: hreq_op_e'(send_rec[0].op[0]),
        line: send_rec[0].line
    };
    hwb_valid = send_valid[1];
    hwb = '{agent: send_rec[1].agent, op: hwb_op_e'(send_rec[1].op[0]), line: send_rec[1].line};
    hrsp_valid = send_valid[2];
    hrsp = '{agent: send_rec[2].agent, op: hrsp_op_e'(send_rec[2].op), line: send_rec[2].line};
    hdat_valid = send_valid[Hdat];
    hdat = '{
        agent: send_rec[Hdat].agent,
        line: send_rec[Hdat].line,
        half: send_rec[Hdat].half,
        poison: send_rec[Hdat].poison,
        data: send_rec[Hdat].data
    };

    for (int c = 0; c < NumOut; c++) begin
      grant[c] = 0;
      grant_beyond[c] = 0;
      if (up && block_credits[c] < MaxOutCredits && chance(grant_pct[c])) begin
        grant[c] = 1;
      end else if (burst || (inject_on && !up && chance(10))) begin
        grant[c] = 1;
      end else if (inject_on && up && block_credits[c] == MaxOutCredits && !offered_before[c] &&
                   chance(
              20
          )) begin
        // With nothing taken last cycle the block holds exactly what the link counts.
        grant[c] = 1;
        grant_beyond[c] = 1;
      end
    end
    dbi_credit  = grant[Dbi];
    drsp_credit = grant[Drsp];
    ddat_credit = grant[Ddat];
  endtask

  task automatic drive_slices();
    for (int s = 0; s < NumSlices; s++) begin
      sl_hreq_ready[s] = chance(ready_pct[0][s]);
      sl_hwb_ready[s]  = chance(ready_pct[1][s]);
      sl_hrsp_ready[s] = chance(ready_pct[2][s]);
      sl_hdat_free[s]  = slots_owed[s] > 0 && chance(free_pct);
      if (traffic_on) generate_outbound(s);
      for (int c = 0; c < NumOut; c++) begin
        if (src[c][s].size() == 0) presenting[c][s] = 0;
        else if (promised[c][s]) presenting[c][s] = 1;
        else if (!presenting[c][s]) presenting[c][s] = chance(present_pct);
        promised[c][s] = 0;
        more[c][s] = presenting[c][s] && src[c][s].size() >= 2 && chance(more_pct);
      end
      sl_dbi_valid[s] = presenting[Dbi][s];
      sl_drsp_valid[s] = presenting[Drsp][s];
      sl_ddat_valid[s] = presenting[Ddat][s];
      sl_dbi_more[s] = more[Dbi][s];
      sl_drsp_more[s] = more[Drsp][s];
      sl_ddat_more[s] = more[Ddat][s];
      sl_dbi[s] = '0;
      sl_drsp[s] = '0;
      sl_ddat[s] = '0;
      if (presenting[Dbi][s]) begin
        sl_dbi[s] = '{
            agent: src[Dbi][s][0].agent,
            op: dbi_op_e'(src[Dbi][s][0].op[0]),
            line: src[Dbi][s][0].line
        };
      end
      if (presenting[Drsp][s]) begin
        sl_drsp[s] = '{
            agent: src[Drsp][s][0].agent,
            op: drsp_op_e'(src[Drsp][s][0].op[1:0]),
            line: src[Drsp][s][0].line
        };
      end
      if (presenting[Ddat][s]) begin
        sl_ddat[s] = '{
            agent: src[Ddat][s][0].agent,
            line: src[Ddat][s][0].line,
            half: src[Ddat][s][0].half,
            poison: src[Ddat][s][0].poison,
            data: src[Ddat][s][0].data
        };
      end
    end
  endtask

  // SAMPLE AND CHECK
  function automatic rec_t from_slice(int c, int s);
    rec_t r;
    r = '{default: '0};
    case (c)
      0: begin
        r.agent = sl_hreq[s].agent;
        r.op = 3'(sl_hreq[s].op);
        r.line = sl_hreq[s].line;
      end
      1: begin
        r.agent = sl_hwb[s].agent;
        r.op = 3'(sl_hwb[s].op);
        r.line = sl_hwb[s].line;
      end
      default: begin
        r.agent = sl_hrsp[s].agent;
        r.op = 3'(sl_hrsp[s].op);
        r.line = sl_hrsp[s].line;
      end
    endcase
    return r;
  endfunction

  // Each dropped message, beat and credit pulse is one event. The drops of
  // a cycle come as one report naming the first dropped message in the order
  // HREQ, HWB, HRSP, HDAT, or line zero when only credit pulses dropped.
  function automatic void check_errors(bit [NumIn-1:0] dropped, int credits_dropped);
    int count;
    count = credits_dropped;
    for (int c = 0; c < NumIn; c++) count += int'(dropped[c]);
    exp_err_valid[ErrLatency] = init_done && count != 0;
    exp_err_count[ErrLatency] = count;
    exp_err_line[ErrLatency]  = '0;
    for (int c = NumIn - 1; c >= 0; c--) begin
      if (dropped[c]) exp_err_line[ErrLatency] = kept(send_rec[c].line);
    end
    if (init_done && count != 0) begin
      drops_logged += count;
      if (count > 1) cov[CovSeveralDrops]++;
      if (count == NumIn + NumOut) cov[CovAllSevenDrops]++;
      if (dropped != '0 && credits_dropped != 0) cov[CovInboundAndCreditDrops]++;
    end

    // report seen now, expected from ErrLatency cycles ago
    if (err.valid !== exp_err_valid[0]) begin
      fail($sformatf("error event %b, expected %b", err.valid, exp_err_valid[0]));
    end else if (err.valid) begin
      events_seen += int'(err.more) + 1;
      if (err.kind !== ErrHostProto) fail($sformatf("error kind %0d", err.kind));
      if (int'(err.more) + 1 != exp_err_count[0]) begin
        fail($sformatf("error report of %0d events, expected %0d", int'(err.more) + 1,
                       exp_err_count[0]));
      end
      if (err.line !== la_t'(exp_err_line[0])) begin
        fail($sformatf("error line %h, expected %h", err.line, exp_err_line[0]));
      end
    end
    for (int i = 0; i < ErrLatency; i++) begin
      exp_err_valid[i] = exp_err_valid[i+1];
      exp_err_count[i] = exp_err_count[i+1];
      exp_err_line[i]  = exp_err_line[i+1];
    end
  endfunction

  task automatic sample ();
    bit                up;
    bit   [ NumIn-1:0] dropped;
    int                credits_dropped;
    logic [ NumIn-1:0] credit;
    logic [NumOut-1:0] out_valid;
    int                takes;
    int                frees;
    int                out_slice      [NumOut];
    int                deferred_before[NumIn];

    up = levels_high();
    deferred_before = deferred;
    credit = {hdat_credit, hrsp_credit, hwb_credit, hreq_credit};
    out_valid = {ddat_valid, drsp_valid, dbi_valid};

    // levels
    if (block_level === 1'b1 && block_rise < 0) block_rise = cycle;
    if (link_level === 1'b1 && link_rise < 0) link_rise = cycle;
    if (block_level === 1'b1 && !init_done) fail("block level high before init_done");
    if (up && !both_seen) begin
      both_seen = 1;
      $display("cycle %0d: block level rose at %0d, link level at %0d", cycle, block_rise,
               link_rise);
      if (link_rise < block_rise) cov[CovLinkBefore]++;
      else if (link_rise == block_rise) cov[CovLinkWith]++;
      else cov[CovLinkAfter]++;
    end
    if (link_up !== prev_up) fail($sformatf("link_up_o %b, levels were %b", link_up, prev_up));
    prev_up = up;

    // inbound arrivals
    dropped = '0;
    for (int c = 0; c < NumIn; c++) begin
      if (!send_valid[c]) continue;
      if (!send_legal[c]) begin
        dropped[c] = 1;
        if (!up && init_done) cov[CovMsgLevelLowLogged]++;
        if (!up && !init_done) cov[CovMsgBeforeInit]++;
        if (up && !first_cycle_done && first_cycle_inject && c == 0) cov[CovFirstCycleMsg]++;
        else if (up) cov[CovOverrun]++;
        continue;
      end
      link_credits[c]--;
      // a beat's space is its slot, which its message already holds
      if (c != Hdat) in_block[c]++;
      else if (link_credits[c] == 0) cov[CovHdatAllCredits]++;
      send_rec[c].cycle = cycle;
      if (first_credit_seen[c] && !first_use_done[c]) cov[CovFirstCreditUse]++;
      first_use_done[c] = 1;
      if (send_rec[c].line !== kept(send_rec[c].line)) cov[CovUpperBits]++;
      if (c == Hdat) begin
        exp_beats.push_back(send_rec[c]);
      end else begin
        rec_t r;
        r = send_rec[c];
        r.line = kept(r.line);
        exp_in[c][slice_for(r.line)].push_back(r);
      end
    end
    if (up) first_cycle_done = 1;

    // slices take messages
    for (int c = 0; c < 3; c++) begin
      logic [NumSlices-1:0] valid;
      logic [NumSlices-1:0] ready;
      case (c)
        0: begin
          valid = sl_hreq_valid;
          ready = sl_hreq_ready;
        end
        1: begin
          valid = sl_hwb_valid;
          ready = sl_hwb_ready;
        end
        default: begin
          valid = sl_hrsp_valid;
          ready = sl_hrsp_ready;
        end
      endcase
      if (in_block[c] == InCredits[c]) cov[CovHreqStoreFull+c]++;
      takes = 0;
      for (int s = 0; s < NumSlices; s++) begin
        if (valid[s] !== 1'b1) begin
          if (valid[s] !== 1'b0) fail($sformatf("%s valid of slice %0d unknown", InName[c], s));
          if (exp_in[c][s].size() != 0 && exp_in[c][s][0].cycle + OfferLimit <= cycle) begin
            fail($sformatf(
                 "%s message for slice %0d not offered: %s", InName[c], s, show(exp_in[c][s][0])));
          end
          continue;
        end
        if (exp_in[c][s].size() == 0) begin
          fail($sformatf(
               "%s offered to slice %0d with nothing sent: %s", InName[c], s, show(from_slice(c, s))
               ));
          continue;
        end
        if (!same_msg(from_slice(c, s), exp_in[c][s][0], 0)) begin
          fail($sformatf(
               "%s to slice %0d: %s, expected %s",
               InName[c],
               s,
               show(
                   from_slice(c, s)
               ),
               show(
                   exp_in[c][s][0]
               )
               ));
        end
        if (ready[s]) begin
          // an older message of another slice still waits
          for (int o = 0; o < NumSlices; o++) begin
            if (o != s && exp_in[c][o].size() != 0 && exp_in[c][o][0].cycle < exp_in[c][s][0].cycle)
              cov[CovSliceBypass]++;
          end
          if ((c == 1 && exp_in[c][s][0].op == 3'(HwbDirtyEvict))
              || (c == 2 && exp_in[c][s][0].op inside {3'(HrspRspIFwdM), 3'(HrspRspSFwdM)})) begin
            deferred[c]++;
            slots_owed[s]++;
            if (c == 1) cov[CovHwbCreditHeld]++;
          end else begin
            in_block[c]--;
          end
          void'(exp_in[c][s].pop_front());
          takes++;
          last_progress = cycle;
        end
      end
      if (takes == NumSlices) cov[CovAllSlicesTake]++;
    end

    // data beats
    begin
      logic [NumSlices-1:0] expect_valid;
      rec_t beat;
      expect_valid = '0;
      if (exp_beats.size() != 0 && exp_beats[0].cycle + HdatLatency == cycle) begin
        beat = exp_beats.pop_front();
        expect_valid[slice_for(beat.line)] = 1'b1;
      end
      if (sl_hdat_valid !== expect_valid) begin
        fail($sformatf("HDAT valid %b, expected %b", sl_hdat_valid, expect_valid));
      end else if (expect_valid != '0) begin
        rec_t seen;
        seen = '{default: '0};
        seen.agent = sl_hdat.agent;
        seen.line = sl_hdat.line;
        seen.half = sl_hdat.half;
        seen.poison = sl_hdat.poison;
        seen.data = sl_hdat.data;
        beat.line = kept(beat.line);
        if (!same_msg(seen, beat, 1))
          fail($sformatf("HDAT beat %s, expected %s", show(seen), show(beat)));
        last_progress = cycle;
      end
      if (exp_beats.size() != 0 && exp_beats[0].cycle + HdatLatency < cycle) begin
        fail("HDAT beat lost");
        void'(exp_beats.pop_front());
      end
      // a freed slot returns a held HWB credit first, counted before this cycle's takes
      frees = 0;
      for (int s = 0; s < NumSlices; s++) begin
        if (sl_hdat_free[s]) begin
          slots_owed[s]--;
          frees++;
        end
      end
      if (frees > 1) cov[CovMultiFree]++;
      if (frees > deferred_before[1] + deferred_before[2]) fail("slot freed with no message held");
      for (int f = 0; f < frees; f++) begin
        int c;
        c = (deferred_before[1] > 0) ? 1 : 2;
        if (c == 2) cov[CovHrspCreditResumed]++;
        deferred_before[c]--;
        deferred[c]--;
        in_block[c]--;
      end
    end

    // credits from the block
    for (int c = 0; c < NumIn; c++) begin
      if (credit[c] !== 1'b1) begin
        if (credit[c] !== 1'b0) fail($sformatf("%s credit unknown", InName[c]));
        continue;
      end
      if (!up) begin
        fail($sformatf("%s credit pulse while a level is low", InName[c]));
        continue;
      end
      link_credits[c]++;
      if (!first_credit_seen[c]) first_credit_seen[c] = 1;
      if (link_credits[c] + in_block[c] > InCredits[c]) begin
        fail($sformatf(
             "%s credits beyond %0d: link holds %0d, %0d unfreed",
             InName[c],
             InCredits[c],
             link_credits[c],
             in_block[c]
             ));
      end
    end

    // outbound handshakes with the slices
    for (int c = 0; c < NumOut; c++) begin
      logic [NumSlices-1:0] ready;
      case (c)
        Dbi: ready = sl_dbi_ready;
        Drsp: ready = sl_drsp_ready;
        default: ready = sl_ddat_ready;
      endcase
      for (int s = 0; s < NumSlices; s++) begin
        if (ready[s] === 1'b1 && presenting[c][s]) begin
          rec_t r;
          r = src[c][s].pop_front();
          presenting[c][s] = 0;
          promised[c][s] = more[c][s];
          if (more[c][s]) cov[CovMoreTaken]++;
          r.cycle = cycle;
          exp_out[c][s].push_back(r);
          if (c == Drsp && r.op != 3'(DrspWbCmp)) begin
            rec_t b;
            b = r;
            for (int h = 0; h < 2; h++) begin
              b.half   = 1'(h);
              b.poison = chance(10);
              b.data   = random_data();
              src[Ddat][s].push_back(b);
            end
          end
        end else if (ready[s] !== 1'b0 && !(ready[s] === 1'b1)) begin
          fail($sformatf("%s ready of slice %0d unknown", OutName[c], s));
        end
      end
    end

    // outbound messages on the link
    for (int c = 0; c < NumOut; c++) begin
      rec_t seen;
      int   s;
      out_slice[c] = -1;
      // A message that waits only for a credit leaves in the cycle after the
      // credit arrives, and a credit held leaves no message waiting.
      if (up_before && up && waiting_before[c] && block_credits[c] > 0 && out_valid[c] !== 1'b1) begin
        fail($sformatf("%s message waits while the block holds %0d credits", OutName[c],
                       block_credits[c]));
      end
      if (out_valid[c] === 1'b1 && fresh_credit[c]) cov[CovSentAfterCredit]++;
      if (out_valid[c] !== 1'b1) begin
        if (out_valid[c] !== 1'b0) fail($sformatf("%s valid unknown", OutName[c]));
        continue;
      end
      if (!up) fail($sformatf("%s sent while a level is low", OutName[c]));
      if (block_credits[c] <= 0) fail($sformatf("%s sent without a credit", OutName[c]));
      block_credits[c]--;
      seen = '{default: '0};
      case (c)
        Dbi: begin
          seen.agent = dbi.agent;
          seen.op = 3'(dbi.op);
          seen.line = dbi.line;
        end
        Drsp: begin
          seen.agent = drsp.agent;
          seen.op = 3'(drsp.op);
          seen.line = drsp.line;
        end
        default: begin
          seen.agent  = ddat.agent;
          seen.line   = ddat.line;
          seen.half   = ddat.half;
          seen.poison = ddat.poison;
          seen.data   = ddat.data;
        end
      endcase
      s = slice_for(seen.line);
      out_slice[c] = s;
      if (stream_on && s == stream_slice) begin
        if (stream_count[c] == 0) stream_first[c] = cycle;
        stream_last[c] = cycle;
        stream_count[c]++;
      end
      if (exp_out[c][s].size() == 0) begin
        fail($sformatf("%s with nothing from slice %0d: %s", OutName[c], s, show(seen)));
        continue;
      end
      begin
        rec_t want;
        want = exp_out[c][s].pop_front();
        want.line = kept(want.line);
        if (!same_msg(seen, want, c == Ddat)) begin
          fail($sformatf("%s from slice %0d: %s, expected %s", OutName[c], s, show(seen), show(want)
               ));
        end
      end
      last_progress = cycle;
      // host agent view: a GO before its beats, half 0 first
      if (c == Drsp && seen.op != 3'(DrspWbCmp)) begin
        if (open_go.exists({seen.agent, seen.line}) && open_go[{seen.agent, seen.line}] != 1) begin
          fail("second GO for one agent and line");
        end
        open_go[{seen.agent, seen.line}] = 2;
      end
      if (c == Ddat) begin
        logic [36:0] key;
        key = {seen.agent, seen.line};
        if (!open_go.exists(key) || open_go[key] == 1) begin
          fail($sformatf("DDAT beat before its GO: %s", show(seen)));
        end else if (open_go[key] == 2) begin
          if (seen.half !== 1'b0) fail($sformatf("DDAT half 1 before half 0: %s", show(seen)));
          open_go[key] = 3;
        end else begin
          if (seen.half !== 1'b1) fail($sformatf("DDAT half 0 twice: %s", show(seen)));
          open_go.delete(key);
        end
        for (int o = 0; o < NumSlices; o++) if (o != s && half0_open[o]) cov[CovDdatInterleave]++;
        half0_open[s] = (seen.half == 1'b0);
      end
    end
    for (int c = 0; c < NumOut; c++) begin
      fresh_credit[c] = 0;
      if (grant[c] && up && !grant_beyond[c]) begin
        fresh_credit[c] = (block_credits[c] == 0);
        block_credits[c]++;
        if (block_credits[c] > 48) cov[CovOutCreditsHigh]++;
      end
      waiting_before[c] = 0;
      for (int s = 0; s < NumSlices; s++) begin
        if (presenting[c][s] || promised[c][s]) waiting_before[c] = 1;
      end
    end
    up_before = up;
    offered_before[Dbi]  = sl_dbi_valid != '0;
    offered_before[Drsp] = sl_drsp_valid != '0;
    offered_before[Ddat] = sl_ddat_valid != '0;
    if (sl_dbi_valid != '0 && block_credits[Dbi] == 0 && (drsp_valid === 1'b1 || ddat_valid === 1'b1)) begin
      cov[CovDbiStarved]++;
    end

    // protocol errors
    credits_dropped = 0;
    for (int c = 0; c < NumOut; c++) begin
      if (grant[c] && !up) begin
        credits_dropped++;
        if (init_done) cov[CovCreditLevelLow]++;
      end
      if (grant_beyond[c]) begin
        credits_dropped++;
        cov[CovCreditBeyondLimit]++;
      end
    end
    check_errors(dropped, credits_dropped);
  endtask

  // ONE-SLICE STREAM
  // One slice queues a long run on every outbound channel and promises each
  // next message. With credits to spare the link takes one message a cycle
  // from it on each channel, the beats of each GO behind the GOs.
  task automatic stream_phase();
    rec_t r;
    bit   busy;
    drain_phase();
    stream_slice = $urandom_range(NumSlices - 1);
    for (int c = 0; c < NumOut; c++) stream_count[c] = 0;
    for (int n = 0; n < StreamLength; n++) begin
      r = '{default: '0};
      r.agent = 3'($urandom());
      r.op    = 3'($urandom_range(1));
      r.line  = line_of_slice(stream_slice, 0);
      src[Dbi][stream_slice].push_back(r);
      r.op = 3'($urandom_range(1));
      do begin
        r.line = line_of_slice(stream_slice, 0);
      end while (open_go.exists(
          {r.agent, r.line}
      ));
      open_go[{r.agent, r.line}] = 1;
      src[Drsp][stream_slice].push_back(r);
    end
    stream_on = 1;
    busy = 1;
    for (int n = 0; n < 20 * StreamLength && busy; n++) begin
      @(negedge clk);
      drive_levels();
      drive_link();
      drive_slices();
      @(posedge clk);
      sample ();
      cycle++;
      busy = 0;
      for (int c = 0; c < NumOut; c++) begin
        if (src[c][stream_slice].size() != 0 || exp_out[c][stream_slice].size() != 0) busy = 1;
      end
    end
    stream_on = 0;
    for (int c = 0; c < NumOut; c++) begin
      int want;
      want = (c == Ddat) ? 2 * StreamLength : StreamLength;
      $display("stream from slice %0d on %s: %0d messages in %0d cycles", stream_slice, OutName[c],
               stream_count[c], stream_last[c] - stream_first[c] + 1);
      if (stream_count[c] != want) begin
        fail($sformatf("%s stream: %0d messages, %0d queued", OutName[c], stream_count[c], want));
      end else if (stream_last[c] - stream_first[c] + 1 != want) begin
        fail($sformatf("%s stream of %0d messages took %0d cycles, one a cycle expected", OutName[c],
                       want, stream_last[c] - stream_first[c] + 1));
      end
    end
  endtask

  // STIMULUS
  initial begin
    errors = 0;
    cycle  = 0;
    stream_on = 0;
    drops_logged = 0;
    events_seen = 0;
    foreach (cov[i]) cov[i] = 0;
    rst_n = 1'b0;
    init_done = 1'b0;
    link_level = 1'b0;
    traffic_on = 0;
    inject_on = 0;
    clear_model();
    for (int c = 0; c < NumIn; c++) send_valid[c] = 0;
    for (int c = 0; c < NumOut; c++) begin
      grant[c] = 0;
      grant_beyond[c] = 0;
      offered_before[c] = 0;
    end
    hreq_valid = 0;
    hwb_valid = 0;
    hrsp_valid = 0;
    hdat_valid = 0;
    hreq = '0;
    hwb = '0;
    hrsp = '0;
    hdat = '0;
    dbi_credit = 0;
    drsp_credit = 0;
    ddat_credit = 0;
    sl_hreq_ready = '0;
    sl_hwb_ready = '0;
    sl_hrsp_ready = '0;
    sl_hdat_free = '0;
    sl_dbi_valid = '0;
    sl_dbi_more = '0;
    sl_drsp_more = '0;
    sl_ddat_more = '0;
    sl_drsp_valid = '0;
    sl_ddat_valid = '0;
    sl_dbi = '0;
    sl_drsp = '0;
    sl_ddat = '0;
    repeat (3) @(posedge clk);

    for (int epoch = 0; epoch < Epochs; epoch++) begin
      int length;
      bit last;
      last = (epoch == Epochs - 1);

      // bring-up of this epoch
      @(negedge clk);
      rst_n = 1'b1;
      epoch_start = cycle;
      link_mode = epoch % 3;
      init_delay = $urandom_range(8, 60);
      if (link_mode == 0) link_delay = $urandom_range(1, init_delay);
      else link_delay = chance(50) ? $urandom_range(1, 3) : $urandom_range(10, 60);
      first_cycle_inject = (epoch % 2 == 0);
      traffic_on = 1;
      inject_on = 1;
      new_phase();
      length = $urandom_range(2500, 5000);
      last_progress = cycle;

      for (int n = 0; n < length || last; n++) begin
        if (n != 0) @(negedge clk);
        if (n % 250 == 0 && n != 0 && !last) new_phase();
        if (last && n == length) begin
          traffic_on = 0;
          inject_on  = 0;
          drain_phase();
        end
        drive_levels();
        drive_link();
        drive_slices();
        @(posedge clk);
        sample ();
        cycle++;
        if (cycle > WatchdogCycles) begin
          fail("cycle watchdog");
          break;
        end
        if (cycle - last_progress > StallLimit) begin
          fail("no progress");
          break;
        end
        if (last && n > length) begin
          bit quiet;
          quiet = 1;
          for (int c = 0; c < 3; c++)
          for (int s = 0; s < NumSlices; s++) begin
            if (exp_in[c][s].size() != 0) quiet = 0;
          end
          for (int c = 0; c < NumOut; c++)
          for (int s = 0; s < NumSlices; s++) begin
            if (exp_out[c][s].size() != 0 || src[c][s].size() != 0) quiet = 0;
          end
          if (exp_beats.size() != 0 || in_block[Hdat] != 0) quiet = 0;
          for (int c = 0; c < NumIn; c++) if (link_credits[c] != InCredits[c]) quiet = 0;
          if (quiet) begin
            cov[CovDrain]++;
            break;
          end
          if (n > length + DrainLimit) begin
            fail("drain did not finish");
            for (int c = 0; c < NumIn; c++) begin
              $display("%s: link holds %0d credits, %0d in the block", InName[c], link_credits[c],
                       in_block[c]);
            end
            break;
          end
        end
      end

      if (!last) begin
        // reset in mid-traffic, link model reset with the block
        int busy;
        busy = 0;
        for (int c = 0; c < 3; c++) busy += in_block[c];
        for (int c = 0; c < NumOut; c++)
        for (int s = 0; s < NumSlices; s++) busy += src[c][s].size();
        if (busy != 0) cov[CovResetMidTraffic]++;
        @(negedge clk);
        rst_n = 1'b0;
        init_done = 1'b0;
        link_level = 1'b0;
        traffic_on = 0;
        inject_on = 0;
        clear_model();
        for (int c = 0; c < NumIn; c++) send_valid[c] = 0;
        for (int c = 0; c < NumOut; c++) begin
          grant[c] = 0;
          grant_beyond[c] = 0;
          offered_before[c] = 0;
        end
        hreq_valid = 0;
        hwb_valid = 0;
        hrsp_valid = 0;
        hdat_valid = 0;
        dbi_credit = 0;
        drsp_credit = 0;
        ddat_credit = 0;
        sl_dbi_valid = '0;
        sl_dbi_more = '0;
        sl_drsp_more = '0;
        sl_ddat_more = '0;
        sl_drsp_valid = '0;
        sl_ddat_valid = '0;
        sl_hdat_free = '0;
        repeat ($urandom_range(
            1, 4
        )) begin
          #1;
          if ({block_level, hreq_credit, hwb_credit, hrsp_credit, hdat_credit, dbi_valid,
               drsp_valid, ddat_valid, sl_hreq_valid, sl_hwb_valid, sl_hrsp_valid, sl_hdat_valid,
               sl_dbi_ready, sl_drsp_ready, sl_ddat_ready, link_up, err.valid} !== '0) begin
            fail("an output is not low in reset");
          end
          @(posedge clk);
          cycle++;
          @(negedge clk);
        end
      end
    end

    if (errors == 0) stream_phase();

    // REPORT
    // The last report may still be on its way when the run ends.
    $display("drops logged %0d, events reported %0d", drops_logged, events_seen);
    if (events_seen + longint'(exp_err_count[0] * int'(exp_err_valid[0])) != drops_logged) begin
      fail($sformatf("%0d events reported for %0d drops", events_seen, drops_logged));
    end
    for (int i = 0; i < NumCov; i++) begin
      bit needed;
      needed = !(i == CovUpperBits && KeptLineBits == 34);
      $display("COVER %0s %0d%0s", CovName[i], cov[i], needed ? "" : " (not applicable)");
      if (needed && cov[i] == 0) fail($sformatf("case %s never hit", CovName[i]));
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
