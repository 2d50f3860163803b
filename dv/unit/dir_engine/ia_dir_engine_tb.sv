// Unit testbench of the host directory engine against a line model written from the host rules, with eight rule-abiding host agents.
module ia_dir_engine_tb;
  import ia_llc_pkg::*;
  import ia_host_pkg::*;
  import ia_dir_pkg::*;

  localparam int NumLines   = 3;
  localparam int Agents     = NumAgents;
  localparam int DrainSteps = 20000;

  // pass kinds of the model, numbered apart from the RTL enum
  localparam int KReq   = 0;
  localparam int KWb    = 1;
  localparam int KRsp   = 2;
  localparam int KRead  = 3;
  localparam int KWrite = 4;
  localparam int KEvict = 5;

  // model lock kinds
  localparam int LkNone   = 0;
  localparam int LkGrant  = 1;
  localparam int LkSnoop  = 2;
  localparam int LkVictim = 3;

  // model data destinations
  localparam int DstNone   = 0;
  localparam int DstLine   = 1;
  localparam int DstVictim = 2;
  localparam int DstMemory = 3;
  localparam int DstDrop   = 4;

  logic     clk;
  logic     rst_n;
  logic     valid;
  dir_in_t  in;
  dir_out_t out;

  ia_dir_engine dut (
    .clk_i  (clk),
    .rst_ni (rst_n),
    .valid_i(valid),
    .in_i   (in),
    .out_o  (out)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int errors;
  int steps;
  int seed;

  // ===========================================================================
  // MODEL
  // ===========================================================================
  // The line as the host rules describe it: residency, the directory, the
  // client lock and what the block holds for the host.
  typedef struct {
    bit         res;
    bit [7:0]   sh;
    bit         own;
    bit         dty;
    bit         clock;
    int         lk;
    int         gnt;      // granted agent, or the requester of a snoop
    bit         req;      // the snoop belongs to a host request and stays until its grant
    bit [7:0]   waiting;  // agents whose back-invalidate is unanswered
    bit         inv;      // those back-invalidates are BISnpInv
    bit [7:0]   vsh;
    bit         vown;
    bit         vdty;
  } mline_t;

  typedef struct {
    bit       done;
    bit       retry;
    bit       alloc;
    bit [7:0] snoop;
    bit       snoop_inv;
    int       go;  // 0 none, 1 GO_S, 2 GO_E
    bit       wbcmp;
    int       err;
    int       dest;
    bit       vwb;
  } meff_t;

  function automatic bit [7:0] bit_of(int agent);
    return 8'(1) << agent;
  endfunction

  function automatic meff_t model_step(ref mline_t l, input int kind, input int agent,
                                       input int op, input bit can_alloc, input bit ready);
    meff_t e;
    bit    busy;
    bit    vict;
    bit [7:0] dsh;
    bit       down;
    bit       mine;
    e    = '{default: 0};
    busy = (l.lk != LkNone) || l.clock;
    vict = (l.lk == LkVictim);
    case (kind)
      KReq: begin
        // a line in use waits; a miss allocates first; snoops go before the grant
        mine = (l.lk == LkSnoop) && l.req && (l.gnt == agent);
        if ((busy && !mine) || (mine && (l.waiting != 0 || l.clock))) begin
          e.retry = 1;
        end else if (mine && !l.res) begin
          e.retry = 1;
          l.lk    = LkNone;
          l.req   = 0;
        end else if (!l.res) begin
          e.retry = 1;
          e.alloc = can_alloc;
        end else if (op == 0) begin
          if (l.own && ((l.sh & ~bit_of(agent)) != 0)) begin
            e.snoop     = l.sh & ~bit_of(agent);
            e.snoop_inv = 0;
            e.retry     = 1;
            l.lk        = LkSnoop;
            l.req       = 1;
            l.gnt       = agent;
            l.waiting   = e.snoop;
            l.inv       = 0;
          end else begin
            e.go  = 1;
            e.done = 1;
            l.sh  = l.sh | bit_of(agent);
            l.own = 0;
            l.lk  = LkGrant;
            l.req = 0;
            l.gnt = agent;
          end
        end else begin
          if ((l.sh & ~bit_of(agent)) != 0) begin
            e.snoop     = l.sh & ~bit_of(agent);
            e.snoop_inv = 1;
            e.retry     = 1;
            l.lk        = LkSnoop;
            l.req       = 1;
            l.gnt       = agent;
            l.waiting   = e.snoop;
            l.inv       = 1;
          end else begin
            e.go   = 2;
            e.done = 1;
            l.sh   = bit_of(agent);
            l.own  = 1;
            l.lk   = LkGrant;
            l.req  = 0;
            l.gnt  = agent;
          end
        end
      end

      KWb: begin
        if (op == 0 && (!ready || l.clock)) begin
          e.retry = 1;
        end else if (!vict && !l.res && l.clock) begin
          e.retry = 1;
        end else if (!vict && !l.res) begin
          e.done  = 1;
          e.wbcmp = 1;
          e.err   = 7;
          e.dest  = (op == 0) ? DstMemory : DstNone;
        end else begin
          dsh  = vict ? l.vsh : l.sh;
          down = vict ? l.vown : l.own;
          e.done  = 1;
          e.wbcmp = 1;
          if (!dsh[agent] || (op == 0 && !down)) begin
            e.err  = 8;
            e.dest = (op == 0) ? DstDrop : DstNone;
          end else if (vict) begin
            l.vsh[agent] = 0;
            l.vown       = 0;
            if (op == 0) begin
              l.vdty = 1;
              e.dest = DstVictim;
            end
          end else begin
            l.sh[agent] = 0;
            l.own       = 0;
            if (op == 0) begin
              l.dty  = 1;
              e.dest = DstLine;
            end
          end
        end
      end

      KRsp: begin
        if ((op == 2 || op == 3) && (!ready || l.clock)) begin
          e.retry = 1;
        end else if (op == 4) begin
          e.done = 1;
          if (l.lk == LkGrant && l.gnt == agent) l.lk = LkNone;
          else e.err = 8;
        end else if (!((l.lk == LkSnoop || vict) && l.waiting[agent])
                     || (l.inv && (op == 1 || op == 3))) begin
          e.done = 1;
          e.err  = 8;
          e.dest = (op == 2 || op == 3) ? DstDrop : DstNone;
        end else begin
          e.done = 1;
          l.waiting[agent] = 0;
          if (vict) begin
            if (op == 0 || op == 2) l.vsh[agent] = 0;
            l.vown = 0;
            if (op == 2 || op == 3) begin
              l.vdty = 1;
              e.dest = DstVictim;
            end
          end else if (l.res) begin
            if (op == 0 || op == 2) l.sh[agent] = 0;
            l.own = 0;
            if (op == 2 || op == 3) begin
              l.dty  = 1;
              e.dest = DstLine;
            end
          end else if (op == 2 || op == 3) begin
            // a line lost to a tag error: its forwarded data goes to memory
            e.dest = DstMemory;
          end
          if (l.waiting == 0 && !l.req) begin
            e.vwb = vict && l.vdty;
            l.lk  = LkNone;
          end
        end
      end

      KRead: begin
        if (busy) begin
          e.retry = 1;
        end else if (l.res && l.own && l.sh != 0) begin
          e.snoop     = l.sh;
          e.snoop_inv = 0;
          e.retry     = 1;
          l.lk        = LkSnoop;
          l.req       = 0;
          l.waiting   = l.sh;
          l.inv       = 0;
        end else begin
          e.done = 1;
        end
      end

      KWrite: begin
        if (busy) begin
          e.retry = 1;
        end else if (l.res && l.sh != 0) begin
          e.snoop     = l.sh;
          e.snoop_inv = 1;
          e.retry     = 1;
          l.lk        = LkSnoop;
          l.req       = 0;
          l.waiting   = l.sh;
          l.inv       = 1;
        end else begin
          e.done = 1;
        end
      end

      KEvict: begin
        if (busy) begin
          e.retry = 1;
        end else begin
          e.done = 1;
          if (l.res && l.sh != 0) begin
            e.snoop     = l.sh;
            e.snoop_inv = 1;
            l.lk        = LkVictim;
            l.req       = 0;
            l.waiting   = l.sh;
            l.inv       = 1;
            l.vsh       = l.sh;
            l.vown      = l.own;
            l.vdty      = l.dty;
          end
          l.res = 0;
          l.sh  = 0;
          l.own = 0;
          l.dty = 0;
        end
      end

      default: ;
    endcase
    return e;
  endfunction

  // ===========================================================================
  // SLICE STATE KEPT FROM THE ENGINE OUTPUTS
  // ===========================================================================
  typedef struct {
    bit         res;
    bit [7:0]   sh;
    bit         own;
    bit         dty;
    bit         clock;
    dir_hold_t  hold;
  } sline_t;

  sline_t sl[NumLines];
  mline_t ml[NumLines];

  // data values: slice line, held victim, memory and the last value written
  int ldata[NumLines];
  int vdata[NumLines];
  int mem[NumLines];
  int gold[NumLines];
  int next_value;

  function automatic dir_pass_e pass_of(int kind);
    case (kind)
      KReq:    return DirHostReq;
      KWb:     return DirHostWb;
      KRsp:    return DirHostRsp;
      KRead:   return DirClientRd;
      KWrite:  return DirClientWr;
      default: return DirEvict;
    endcase
  endfunction

  function automatic int dest_of(dir_data_e d);
    case (d)
      DataToLine:   return DstLine;
      DataToVictim: return DstVictim;
      DataToMemory: return DstMemory;
      DataDrop:     return DstDrop;
      default:      return DstNone;
    endcase
  endfunction

  // One pass through the engine, checked against the model. The slice state
  // then takes the engine's outputs and the model state the model's.
  task automatic pass(input int line, input int kind, input int agent, input int op,
                      input bit can_alloc, input bit ready, output dir_out_t o);
    meff_t   e;
    dir_in_t d;
    d             = '0;
    d.pass        = pass_of(kind);
    d.agent       = agent_t'(agent);
    d.op          = 3'(op);
    d.resident    = sl[line].res;
    d.sharers     = sl[line].sh;
    d.owner       = sl[line].own;
    d.dirty       = sl[line].dty;
    d.client_lock = sl[line].clock;
    d.hold        = sl[line].hold;
    d.can_alloc   = can_alloc;
    d.data_ready  = ready;
    valid <= 1'b1;
    in    <= d;
    @(negedge clk);
    o = out;
    e = model_step(ml[line], kind, agent, op, can_alloc, ready);
    compare(line, kind, agent, op, o, e);

    if (o.dir_write) begin
      sl[line].sh  = o.sharers;
      sl[line].own = o.owner;
    end
    if (o.set_dirty) sl[line].dty = 1'b1;
    if (o.hold_write) sl[line].hold = o.hold;
    if (kind == KEvict && o.done) begin
      sl[line].res = 1'b0;
      sl[line].sh  = '0;
      sl[line].own = 1'b0;
      sl[line].dty = 1'b0;
    end
    @(posedge clk);
    valid <= 1'b0;
    steps++;
  endtask

  task automatic fail(input string what);
    errors++;
    if (errors < 20) $error("step %0d: %s", steps, what);
  endtask

  task automatic compare(input int line, input int kind, input int agent, input int op,
                         input dir_out_t o, input meff_t e);
    string ctx;
    ctx = $sformatf("line %0d kind %0d agent %0d op %0d", line, kind, agent, op);
    if (o.done != e.done || o.retry != e.retry || o.alloc != e.alloc)
      fail($sformatf("%s: done/retry/alloc %0b%0b%0b, model %0b%0b%0b", ctx, o.done, o.retry,
                     o.alloc, e.done, e.retry, e.alloc));
    if ((o.dbi_valid ? o.dbi_agents : 8'h0) != e.snoop)
      fail($sformatf("%s: back-invalidates to %b, model %b", ctx, o.dbi_agents, e.snoop));
    if (o.dbi_valid && ((o.dbi_op == DbiSnpInv) != e.snoop_inv))
      fail($sformatf("%s: back-invalidate kind differs", ctx));
    if ((o.go_valid ? ((o.go_op == DrspGoE) ? 2 : 1) : 0) != e.go)
      fail($sformatf("%s: GO %0d, model %0d", ctx, o.go_valid ? int'(o.go_op) : 3, e.go));
    if (o.wbcmp != e.wbcmp) fail($sformatf("%s: WbCmp %0b, model %0b", ctx, o.wbcmp, e.wbcmp));
    if (int'(o.err) != e.err) fail($sformatf("%s: error %0d, model %0d", ctx, o.err, e.err));
    if (dest_of(o.data) != e.dest)
      fail($sformatf("%s: data to %0d, model %0d", ctx, dest_of(o.data), e.dest));
    if (o.victim_wb != e.vwb) fail($sformatf("%s: victim write-back %0b, model %0b", ctx,
                                             o.victim_wb, e.vwb));
  endtask

  // the slice state and the model state must describe the same line
  task automatic compare_state(input int line);
    sline_t s;
    mline_t m;
    s = sl[line];
    m = ml[line];
    if (s.res != m.res || s.sh != m.sh || s.own != m.own || s.dty != m.dty)
      fail($sformatf("line %0d: directory res %0b sh %b own %0b dirty %0b, model %0b %b %0b %0b",
                     line, s.res, s.sh, s.own, s.dty, m.res, m.sh, m.own, m.dty));
    if (int'(s.hold.lock) != m.lk)
      fail($sformatf("line %0d: lock %0d, model %0d", line, s.hold.lock, m.lk));
    if (m.lk == LkGrant && int'(s.hold.grant_agent) != m.gnt)
      fail($sformatf("line %0d: grant agent differs", line));
    if (m.lk == LkSnoop && (s.hold.for_request != m.req || (m.req && int'(s.hold.grant_agent) != m.gnt)))
      fail($sformatf("line %0d: snoop of request %0b agent %0d, model %0b %0d", line,
                     s.hold.for_request, s.hold.grant_agent, m.req, m.gnt));
    if ((m.lk == LkSnoop || m.lk == LkVictim)
        && (s.hold.bi_out != m.waiting || ((s.hold.bi_op == DbiSnpInv) != m.inv)))
      fail($sformatf("line %0d: outstanding %b, model %b", line, s.hold.bi_out, m.waiting));
    if (m.lk == LkVictim
        && (s.hold.sharers != m.vsh || s.hold.owner != m.vown || s.hold.victim_dirty != m.vdty))
      fail($sformatf("line %0d: victim directory %b %0b %0b, model %b %0b %0b", line,
                     s.hold.sharers, s.hold.owner, s.hold.victim_dirty, m.vsh, m.vown, m.vdty));
  endtask

  // external updates go to both states
  task automatic set_line(input int line, input bit res, input bit [7:0] sh, input bit own,
                          input bit dty, input bit clock);
    sl[line].res   = res;
    sl[line].sh    = sh;
    sl[line].own   = own;
    sl[line].dty   = dty;
    sl[line].clock = clock;
    ml[line].res   = res;
    ml[line].sh    = sh;
    ml[line].own   = own;
    ml[line].dty   = dty;
    ml[line].clock = clock;
  endtask

  task automatic reset_lines();
    for (int l = 0; l < NumLines; l++) begin
      sl[l]      = '{default: '0};
      sl[l].hold = '0;
      ml[l]      = '{default: 0};
      ldata[l]   = 0;
      vdata[l]   = 0;
      mem[l]     = 0;
      gold[l]    = 0;
    end
    next_value = 1;
  endtask

  // ===========================================================================
  // HOST AGENTS
  // ===========================================================================
  localparam int AI = 0;
  localparam int AS = 1;
  localparam int AE = 2;
  localparam int AM = 3;

  typedef struct {
    int st;
    int val;
    bit req_out;
    bit go_seen;   // GO and data received, GOAck not yet sent
    bit wb_out;
    bit bi_held;   // back-invalidate waiting for WbCmp
    bit bi_inv;
  } agent_line_t;

  agent_line_t ag[Agents][NumLines];
  int          bi_count[Agents][NumLines];

  // inbound messages waiting for their pass
  typedef struct {
    int kind;
    int agent;
    int op;
    int line;
    int val;
    int ready_at;
  } inmsg_t;

  // outbound messages on their way to an agent
  typedef struct {
    int what;  // 0 GO_S, 1 GO_E, 2 WbCmp, 3 BISnpInv, 4 BISnpData
    int agent;
    int line;
    int val;
  } outmsg_t;

  // outcomes seen in the random run
  int n_go;
  int n_snoop;
  int n_line_data;
  int n_victim_data;
  int n_victim_wb;
  int n_alloc;
  int n_held;

  inmsg_t  inq[$];
  outmsg_t outq[$];
  int      fill_at[NumLines];  // step at which a pending fill lands, 0 when none

  function automatic bit rnd(int percent);
    return ($urandom_range(99) < percent);
  endfunction

  function automatic bit has_go_in_flight(int agent, int line);
    foreach (outq[i]) begin
      if (outq[i].agent == agent && outq[i].line == line && outq[i].what <= 1) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic send_in(input int kind, input int agent, input int op, input int line,
                         input int val, input bit data);
    inmsg_t m;
    m.kind     = kind;
    m.agent    = agent;
    m.op       = op;
    m.line     = line;
    m.val      = val;
    m.ready_at = data ? steps + $urandom_range(6) : 0;
    inq.push_back(m);
  endtask

  // An agent answers a back-invalidate at once unless its own writeback is out.
  task automatic answer_bi(input int a, input int l, input bit inv);
    int op;
    if (inv) begin
      op = (ag[a][l].st == AM) ? 2 : 0;
      send_in(KRsp, a, op, l, ag[a][l].val, op == 2);
      ag[a][l].st = AI;
    end else begin
      case (ag[a][l].st)
        AM: begin
          op = rnd(50) ? 3 : 2;
          ag[a][l].st = (op == 3) ? AS : AI;
        end
        AS, AE: begin
          op = rnd(50) ? 1 : 0;
          ag[a][l].st = (op == 1) ? AS : AI;
        end
        default: op = 0;
      endcase
      send_in(KRsp, a, op, l, ag[a][l].val, op == 2 || op == 3);
    end
  endtask

  task automatic deliver(input int idx);
    outmsg_t m;
    m = outq[idx];
    outq.delete(idx);
    case (m.what)
      0, 1: begin
        if (!ag[m.agent][m.line].req_out) fail($sformatf("GO to agent %0d line %0d with no request",
                                                         m.agent, m.line));
        if (m.val != gold[m.line])
          fail($sformatf("GO data %0d for line %0d, last written %0d", m.val, m.line,
                         gold[m.line]));
        ag[m.agent][m.line].req_out = 1'b0;
        ag[m.agent][m.line].go_seen = 1'b1;
        ag[m.agent][m.line].st      = (m.what == 1) ? AE : AS;
        ag[m.agent][m.line].val     = m.val;
      end
      2: begin
        if (!ag[m.agent][m.line].wb_out) fail($sformatf("WbCmp to agent %0d line %0d with no writeback",
                                                        m.agent, m.line));
        ag[m.agent][m.line].wb_out = 1'b0;
        if (ag[m.agent][m.line].bi_held) begin
          ag[m.agent][m.line].bi_held = 1'b0;
          answer_bi(m.agent, m.line, ag[m.agent][m.line].bi_inv);
        end
      end
      default: begin
        if (ag[m.agent][m.line].wb_out) begin
          ag[m.agent][m.line].bi_held = 1'b1;
          ag[m.agent][m.line].bi_inv  = (m.what == 3);
        end else begin
          answer_bi(m.agent, m.line, m.what == 3);
        end
      end
    endcase
  endtask

  // agent actions that do not wait for the block
  task automatic agent_action(input bit may_request);
    int a;
    int l;
    a = $urandom_range(Agents - 1);
    l = $urandom_range(NumLines - 1);
    if (ag[a][l].go_seen && rnd(60)) begin
      ag[a][l].go_seen = 1'b0;
      send_in(KRsp, a, 4, l, 0, 1'b0);
    end else if (ag[a][l].req_out || ag[a][l].wb_out) begin
      return;
    end else if (ag[a][l].st == AI || ag[a][l].st == AS) begin
      if (may_request && rnd(70)) begin
        ag[a][l].req_out = 1'b1;
        send_in(KReq, a, (ag[a][l].st == AS || rnd(50)) ? 1 : 0, l, 0, 1'b0);
      end else if (ag[a][l].st == AS && rnd(40)) begin
        if (rnd(50)) begin
          ag[a][l].st = AI;
        end else begin
          ag[a][l].st     = AI;
          ag[a][l].wb_out = 1'b1;
          send_in(KWb, a, 1, l, 0, 1'b0);
        end
      end
    end else if (ag[a][l].st == AE || ag[a][l].st == AM) begin
      if (rnd(40)) begin
        ag[a][l].st  = AM;
        ag[a][l].val = next_value;
        gold[l]      = next_value;
        next_value++;
      end else if (rnd(50)) begin
        ag[a][l].wb_out = 1'b1;
        send_in(KWb, a, (ag[a][l].st == AM) ? 0 : 1, l, ag[a][l].val, ag[a][l].st == AM);
        ag[a][l].st = AI;
      end else if (ag[a][l].st == AE) begin
        ag[a][l].st = AI;
      end
    end
  endtask

  // ===========================================================================
  // EFFECTS OF A PASS ON DATA AND AGENTS
  // ===========================================================================
  task automatic apply(input int line, input int kind, input int agent, input int val,
                       input dir_out_t o);
    outmsg_t m;
    if (o.dbi_valid) begin
      for (int a = 0; a < Agents; a++) begin
        if (o.dbi_agents[a]) begin
          bi_count[a][line]++;
          if (bi_count[a][line] > 1) fail($sformatf("second back-invalidate to agent %0d line %0d",
                                                    a, line));
          m.what  = (o.dbi_op == DbiSnpInv) ? 3 : 4;
          m.agent = a;
          m.line  = line;
          m.val   = 0;
          outq.push_back(m);
        end
      end
    end
    if (o.go_valid) n_go++;
    if (o.dbi_valid) n_snoop++;
    if (o.data == DataToLine) n_line_data++;
    if (o.data == DataToVictim) n_victim_data++;
    if (o.victim_wb) n_victim_wb++;
    if (o.alloc) n_alloc++;
    if (o.hold.lock == LockVictim && o.hold_write && kind == KEvict) n_held++;
    case (o.data)
      DataToLine:   ldata[line] = val;
      DataToVictim: vdata[line] = val;
      DataToMemory: mem[line] = val;
      default: ;
    endcase
    if (o.victim_wb) mem[line] = vdata[line];
    if (o.go_valid) begin
      m.what  = (o.go_op == DrspGoE) ? 1 : 0;
      m.agent = agent;
      m.line  = line;
      m.val   = ldata[line];
      outq.push_back(m);
    end
    if (o.wbcmp) begin
      m.what  = 2;
      m.agent = agent;
      m.line  = line;
      m.val   = 0;
      outq.push_back(m);
    end
  endtask

  // ===========================================================================
  // INVARIANTS
  // ===========================================================================
  task automatic check_invariants();
    int       writers;
    int       readers;
    bit [7:0] dsh;
    bit       down;
    for (int l = 0; l < NumLines; l++) begin
      compare_state(l);
      writers = 0;
      readers = 0;
      dsh  = sl[l].res ? sl[l].sh : ((sl[l].hold.lock == LockVictim) ? sl[l].hold.sharers : '0);
      down = sl[l].res ? sl[l].own : ((sl[l].hold.lock == LockVictim) && sl[l].hold.owner);
      for (int a = 0; a < Agents; a++) begin
        if (ag[a][l].st == AE || ag[a][l].st == AM) begin
          writers++;
          if (!down || dsh != bit_of(a))
            fail($sformatf("line %0d: agent %0d holds it exclusive, directory %b owner %0b", l,
                           a, dsh, down));
        end
        if (ag[a][l].st == AS) readers++;
        if ((ag[a][l].st != AI || has_go_in_flight(a, l)) && !dsh[a])
          fail($sformatf("line %0d: agent %0d holds a copy the directory lacks (%b)", l, a, dsh));
      end
      if (writers > 1 || (writers == 1 && readers > 0))
        fail($sformatf("line %0d: %0d writers and %0d readers", l, writers, readers));
    end
  endtask

  // ===========================================================================
  // RANDOM TRAFFIC
  // ===========================================================================
  // Responses carry the back-invalidate count down once they are taken.
  task automatic run_inbound(input int idx);
    inmsg_t   m;
    dir_out_t o;
    bit       ready;
    bit       was_outstanding;
    bit       was_victim;
    m     = inq[idx];
    was_victim = (sl[m.line].hold.lock == LockVictim);
    ready = (m.ready_at <= steps);
    was_outstanding = ((sl[m.line].hold.lock == LockSnoop) || (sl[m.line].hold.lock == LockVictim))
                      && sl[m.line].hold.bi_out[m.agent];
    pass(m.line, m.kind, m.agent, m.op, !sl[m.line].clock && rnd(80), ready, o);
    if (o.alloc) begin
      set_line(m.line, 1'b0, '0, 1'b0, 1'b0, 1'b1);
      fill_at[m.line] = steps + 1 + $urandom_range(8);
    end
    if (o.err != ErrNone) fail($sformatf("error %0d on conforming traffic, line %0d agent %0d",
                                         o.err, m.line, m.agent));
    if (was_victim && o.release_hold && !o.victim_wb && mem[m.line] != vdata[m.line])
      fail($sformatf("clean victim of line %0d dropped while memory differs", m.line));
    if (o.done) begin
      if (m.kind == KRsp && m.op != 4 && o.err == ErrNone && was_outstanding)
        bi_count[m.agent][m.line]--;
      apply(m.line, m.kind, m.agent, m.val, o);
      inq.delete(idx);
    end else begin
      apply(m.line, m.kind, m.agent, m.val, o);
    end
  endtask

  task automatic client_action();
    int       l;
    dir_out_t o;
    l = $urandom_range(NumLines - 1);
    if (fill_at[l] != 0) return;
    if (!sl[l].res) begin
      if (sl[l].hold.lock != LockNone || sl[l].clock) return;
      if (rnd(30)) begin
        // client miss that allocates
        set_line(l, 1'b0, '0, 1'b0, 1'b0, 1'b1);
        fill_at[l] = steps + 1 + $urandom_range(8);
      end else if (rnd(50)) begin
        if (mem[l] != gold[l]) fail($sformatf("read of line %0d from memory got %0d, last written %0d",
                                              l, mem[l], gold[l]));
      end else begin
        mem[l]  = next_value;
        gold[l] = next_value;
        next_value++;
      end
      steps++;
      @(posedge clk);
      return;
    end
    case ($urandom_range(2))
      0: begin
        pass(l, KRead, 0, 0, 1'b0, 1'b0, o);
        apply(l, KRead, 0, 0, o);
        if (o.done && ldata[l] != gold[l])
          fail($sformatf("client read of line %0d got %0d, last written %0d", l, ldata[l],
                         gold[l]));
      end
      1: begin
        pass(l, KWrite, 0, 0, 1'b0, 1'b0, o);
        apply(l, KWrite, 0, 0, o);
        if (o.done) begin
          ldata[l] = next_value;
          gold[l]  = next_value;
          next_value++;
          sl[l].dty = 1'b1;
          ml[l].dty = 1'b1;
        end
      end
      default: begin
        bit was_dirty;
        if (sl[l].hold.lock != LockNone || sl[l].clock || !sl[l].res) return;
        was_dirty = sl[l].dty;
        if (sl[l].sh == '0) begin
          // a victim that no agent holds leaves without an engine pass, as in the slice
          meff_t e;
          e = model_step(ml[l], KEvict, 0, 0, 1'b0, 1'b0);
          if (!e.done || e.snoop != '0) fail($sformatf("model keeps unshared victim %0d", l));
          o         = '0;
          o.done    = 1'b1;
          sl[l].res = 1'b0;
          sl[l].own = 1'b0;
          sl[l].dty = 1'b0;
          steps++;
        end else begin
          pass(l, KEvict, 0, 0, 1'b0, 1'b0, o);
          apply(l, KEvict, 0, 0, o);
        end
        if (o.done) begin
          if (sl[l].hold.lock == LockVictim) begin
            vdata[l] = ldata[l];
          end else if (was_dirty) begin
            mem[l] = ldata[l];
          end else if (mem[l] != ldata[l]) begin
            fail($sformatf("clean line %0d evicted while memory differs", l));
          end
        end
      end
    endcase
  endtask

  task automatic land_fills();
    for (int l = 0; l < NumLines; l++) begin
      if (fill_at[l] != 0 && fill_at[l] <= steps) begin
        fill_at[l] = 0;
        set_line(l, 1'b1, '0, 1'b0, 1'b0, 1'b0);
        ldata[l] = mem[l];
      end
    end
  endtask

  task automatic random_run(input int count, input bit traffic);
    int limit;
    limit = steps + count;
    while (steps < limit) begin
      land_fills();
      if (outq.size() != 0 && rnd(45)) begin
        deliver($urandom_range(outq.size() - 1));
        steps++;
        @(posedge clk);
      end else if (inq.size() != 0 && rnd(60)) begin
        run_inbound($urandom_range(inq.size() - 1));
      end else if (traffic && rnd(30)) begin
        client_action();
      end else begin
        agent_action(traffic);
        steps++;
        @(posedge clk);
      end
      check_invariants();
      if (!traffic && inq.size() == 0 && outq.size() == 0 && quiet()) break;
    end
  endtask

  function automatic bit quiet();
    for (int l = 0; l < NumLines; l++) begin
      if (sl[l].hold.lock != LockNone || fill_at[l] != 0) return 1'b0;
      for (int a = 0; a < Agents; a++) begin
        if (ag[a][l].req_out || ag[a][l].wb_out || ag[a][l].go_seen) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // ===========================================================================
  // DIRECTED CASES
  // ===========================================================================
  task automatic expect_that(input bit cond, input string what);
    if (!cond) fail(what);
  endtask

  task automatic clear_all();
    reset_lines();
    inq.delete();
    outq.delete();
    for (int l = 0; l < NumLines; l++) begin
      fill_at[l] = 0;
      for (int a = 0; a < Agents; a++) begin
        ag[a][l]       = '{default: 0};
        bi_count[a][l] = 0;
      end
    end
  endtask

  task automatic directed();
    dir_out_t o;

    // RdShared by the recorded owner: no snoop, owner flag dropped
    clear_all();
    set_line(0, 1'b1, 8'b0000_0100, 1'b1, 1'b0, 1'b0);
    pass(0, KReq, 2, 0, 1'b1, 1'b0, o);
    expect_that(o.go_valid && o.go_op == DrspGoS && !o.dbi_valid && !o.owner,
                "RdShared by the owner is granted GO_S without a snoop");

    // RdOwn with other sharers: the requester itself is never snooped
    clear_all();
    set_line(0, 1'b1, 8'b0001_0110, 1'b0, 1'b0, 1'b0);
    pass(0, KReq, 1, 1, 1'b1, 1'b0, o);
    expect_that(o.dbi_valid && o.dbi_agents == 8'b0001_0100 && o.dbi_op == DbiSnpInv,
                "RdOwn snoops the other sharers only");

    // RdShared on an owned line downgrades the owner with BISnpData
    clear_all();
    set_line(0, 1'b1, 8'b1000_0000, 1'b1, 1'b0, 1'b0);
    pass(0, KReq, 0, 0, 1'b1, 1'b0, o);
    expect_that(o.dbi_valid && o.dbi_agents == 8'b1000_0000 && o.dbi_op == DbiSnpData,
                "RdShared downgrades the owner");
    // RspS to BISnpData keeps the sharer without the owner flag
    pass(0, KRsp, 7, 1, 1'b0, 1'b0, o);
    expect_that(o.done && !o.release_hold && o.sharers == 8'b1000_0000 && !o.owner,
                "RspS keeps the sharer without the owner flag");
    expect_that(o.hold_write && o.hold.lock == LockSnoop && o.hold.for_request && o.hold.bi_out == '0,
                "the answered snoop of a request keeps the line for the request");
    // the line stays locked for the requester against clients and other agents
    pass(0, KWrite, 0, 0, 1'b0, 1'b0, o);
    expect_that(o.retry && !o.dbi_valid, "a client write waits behind the answered snoop");
    pass(0, KReq, 3, 1, 1'b1, 1'b0, o);
    expect_that(o.retry && !o.dbi_valid, "another agent's request waits behind the answered snoop");
    pass(0, KReq, 0, 0, 1'b1, 1'b0, o);
    expect_that(o.done && o.go_valid && o.go_op == DrspGoS && o.hold.lock == LockGrant,
                "the requester is granted in the first pass after the answers");

    // RspS to BISnpInv is a protocol error and is dropped
    clear_all();
    set_line(0, 1'b1, 8'b0000_0010, 1'b0, 1'b0, 1'b0);
    pass(0, KWrite, 0, 0, 1'b0, 1'b0, o);
    pass(0, KRsp, 1, 1, 1'b0, 1'b0, o);
    expect_that(o.done && o.err == ErrHostProto && !o.hold_write,
                "RspS to BISnpInv is logged and dropped");
    pass(0, KRsp, 1, 3, 1'b0, 1'b1, o);
    expect_that(o.err == ErrHostProto && o.data == DataDrop, "RspSFwdM data to BISnpInv is dropped");
    pass(0, KRsp, 1, 0, 1'b0, 1'b0, o);
    expect_that(o.done && o.release_hold && o.err == ErrNone, "RspI answers BISnpInv");

    // GOAck with no grant pending
    clear_all();
    set_line(0, 1'b1, '0, 1'b0, 1'b0, 1'b0);
    pass(0, KRsp, 3, 4, 1'b0, 1'b0, o);
    expect_that(o.done && o.err == ErrHostProto, "GOAck with no grant pending is logged");

    // orphan writeback: data to memory, WbCmp and ErrOrphanWb
    clear_all();
    pass(1, KWb, 5, 0, 1'b0, 1'b1, o);
    expect_that(o.done && o.wbcmp && o.data == DataToMemory && o.err == ErrOrphanWb,
                "orphan DirtyEvict is written to memory and answered");

    // DirtyEvict from a sharer that is not the owner
    clear_all();
    set_line(0, 1'b1, 8'b0000_0011, 1'b0, 1'b0, 1'b0);
    pass(0, KWb, 0, 0, 1'b0, 1'b1, o);
    expect_that(o.wbcmp && o.data == DataDrop && o.err == ErrHostProto && !o.dir_write,
                "DirtyEvict from a non-owner is answered and its data dropped");

    // A DirtyEvict waits for its two beats
    clear_all();
    set_line(0, 1'b1, 8'b0000_0001, 1'b1, 1'b0, 1'b0);
    pass(0, KWb, 0, 0, 1'b0, 1'b0, o);
    expect_that(o.retry && !o.wbcmp, "DirtyEvict waits for its data");

    // Host writeback one pass behind the miss that evicts its line. While
    // the eviction is not yet set up the line reads as neither resident nor
    // held but locked, and the writeback waits; it is then absorbed by the
    // held victim and its data reaches memory after the last answer.
    clear_all();
    set_line(0, 1'b1, 8'b0000_0010, 1'b1, 1'b0, 1'b0);
    ag[1][0].st  = AM;
    ag[1][0].val = 41;
    gold[0]      = 41;
    sl[0].clock  = 1'b1;
    ml[0].clock  = 1'b1;
    sl[0].res    = 1'b0;
    ml[0].res    = 1'b0;
    pass(0, KWb, 1, 0, 1'b0, 1'b1, o);
    expect_that(o.retry && !o.wbcmp && o.err == ErrNone,
                "writeback behind an unfinished eviction waits");
    set_line(0, 1'b1, 8'b0000_0010, 1'b1, 1'b0, 1'b0);
    pass(0, KEvict, 0, 0, 1'b0, 1'b0, o);
    apply(0, KEvict, 0, 0, o);
    expect_that(o.done && o.hold.lock == LockVictim && o.dbi_agents == 8'b0000_0010,
                "eviction of a host-held line holds the victim");
    pass(0, KWb, 1, 0, 1'b0, 1'b1, o);
    apply(0, KWb, 1, 41, o);
    expect_that(o.wbcmp && o.data == DataToVictim && o.err == ErrNone,
                "writeback behind the eviction is absorbed by the victim");
    pass(0, KRsp, 1, 0, 1'b0, 1'b0, o);
    apply(0, KRsp, 1, 0, o);
    expect_that(o.release_hold && o.victim_wb && mem[0] == 41,
                "the victim goes to memory with the writeback's data");

    // A snooped line lost to a tag error: the forwarded data goes to memory
    clear_all();
    set_line(0, 1'b1, 8'b0000_1000, 1'b1, 1'b0, 1'b0);
    pass(0, KRead, 0, 0, 1'b0, 1'b0, o);
    expect_that(o.dbi_valid && o.dbi_agents == 8'b0000_1000, "client read snoops the owner");
    set_line(0, 1'b0, '0, 1'b0, 1'b0, 1'b0);
    pass(0, KRsp, 3, 2, 1'b0, 1'b1, o);
    expect_that(o.done && o.release_hold && o.data == DataToMemory && !o.dir_write,
                "forwarded data of a lost line goes to memory");

    // A granted line is locked until GOAck. Its hold marks its way busy, so the
    // slice never offers it to the eviction engine.
    clear_all();
    set_line(0, 1'b1, '0, 1'b0, 1'b1, 1'b0);
    pass(0, KReq, 0, 0, 1'b1, 1'b0, o);
    expect_that(o.go_valid, "RdShared on a free line is granted");
    pass(0, KRsp, 0, 4, 1'b0, 1'b0, o);
    expect_that(o.release_hold, "GOAck releases the grant");

    // a host request on a line with no way left waits and never bypasses
    clear_all();
    pass(2, KReq, 3, 0, 1'b0, 1'b0, o);
    expect_that(o.retry && !o.alloc && !o.go_valid, "host miss without a way waits");
    pass(2, KReq, 3, 0, 1'b1, 1'b0, o);
    expect_that(o.retry && o.alloc, "host miss allocates when a way is free");
  endtask

  // ===========================================================================
  // MAIN
  // ===========================================================================
  int total;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!$value$plusargs("steps=%d", total)) total = 200000;
    errors = 0;
    steps  = 0;
    valid  = 1'b0;
    in     = '0;
    rst_n  = 1'b0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    @(posedge clk);

    directed();
    $display("directed cases done, %0d errors", errors);

    clear_all();
    n_go          = 0;
    n_snoop       = 0;
    n_line_data   = 0;
    n_victim_data = 0;
    n_victim_wb   = 0;
    n_alloc       = 0;
    n_held        = 0;
    random_run(total, 1'b1);
    random_run(DrainSteps, 1'b0);
    if (!quiet() || inq.size() != 0 || outq.size() != 0)
      fail($sformatf("not quiescent after draining: %0d inbound, %0d outbound", inq.size(),
                     outq.size()));
    for (int l = 0; l < NumLines; l++) begin
      for (int a = 0; a < Agents; a++) begin
        if (bi_count[a][l] != 0) fail($sformatf("agent %0d line %0d: back-invalidate unanswered", a, l));
      end
    end

    $display("%0d steps, %0d values written", steps, next_value - 1);
    $display("GO %0d, snoops %0d, data into line %0d, into victim %0d, victim writebacks %0d",
             n_go, n_snoop, n_line_data, n_victim_data, n_victim_wb);
    $display("host allocations %0d, victims held %0d", n_alloc, n_held);
    if (n_go == 0 || n_snoop == 0 || n_line_data == 0 || n_victim_data == 0 || n_victim_wb == 0
        || n_alloc == 0 || n_held == 0)
      fail("an outcome of the random run was never reached");
    if (errors != 0) begin
      $error("TEST FAILED with %0d errors", errors);
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
