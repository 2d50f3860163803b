// APB testbench of the configuration unit against a cycle model built from the register header.
module ia_cfg_tb
  import ia_llc_pkg::*;
#(
    parameter int unsigned PaWidth = FullPaWidth
);

  import "DPI-C" function longint ia_llc_reg(input string name);
  import "DPI-C" function longint ia_llc_reg_indexed(input string name, input int index);
  import "DPI-C" function longint ia_llc_counter_offset(input int kind, input int part,
                                                        input int high);

  localparam int unsigned WatchdogCycles = 600000;
  localparam int unsigned NumBlockSources = 2;  // host port, front end
  localparam int unsigned NumCounters = 5;
  localparam longint unsigned CounterModulus = 64'h1_0000_0000_0000;

  // DUT SIGNALS
  logic                                            clk;
  logic                                            rst_n;
  logic                                            psel;
  logic                                            penable;
  logic                                            pwrite;
  logic [15:0]                                     paddr;
  logic [31:0]                                     pwdata;
  logic [3:0]                                      pstrb;
  logic [2:0]                                      pprot;
  logic                                            pready;
  logic [31:0]                                     prdata;
  logic                                            pslverr;
  logic [NumSlices-1:0]                            init_done;
  logic [NumQueues-1:0][PartBits-1:0]              part_table;
  logic [NumAgents-1:0][PartBits-1:0]              agent_part;
  slice_cfg_t                                      slice_cfg;
  quota_t [NumParts-1:0]                           quota_min;
  quota_t [NumParts-1:0]                           quota_max;
  occ_count_t [NumSlices-1:0][NumParts-1:0]        occ;
  logic [NumSlices-1:0]                            occ_approx;
  err_event_t [NumSlices-1:0][SliceErrSources-1:0] err;
  err_event_t                                      err_host;
  err_event_t                                      err_fe;
  slice_stat_t [NumSlices-1:0]                     stat;
  logic        [NumSlices-1:0]                     maint_done;
  logic                                            irq;

  ia_cfg #(
    .PaWidth(PaWidth)
  ) u_dut (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .apb_psel_i   (psel),
    .apb_penable_i(penable),
    .apb_pwrite_i (pwrite),
    .apb_paddr_i  (paddr),
    .apb_pwdata_i (pwdata),
    .apb_pstrb_i  (pstrb),
    .apb_pprot_i  (pprot),
    .apb_pready_o (pready),
    .apb_prdata_o (prdata),
    .apb_pslverr_o(pslverr),
    .init_done_i  (init_done),
    .part_table_o (part_table),
    .agent_part_o (agent_part),
    .slice_cfg_o  (slice_cfg),
    .quota_min_o  (quota_min),
    .quota_max_o  (quota_max),
    .occ_i        (occ),
    .occ_approx_i (occ_approx),
    .err_i        (err),
    .stat_i       (stat),
    .maint_done_i (maint_done),
    .err_host_i   (err_host),
    .err_fe_i     (err_fe),
    .irq_o        (irq)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // HEADER CONSTANTS
  longint unsigned id_offset, id_value, version_offset, version_value;
  longint unsigned status_offset, status_init_mask, status_init_shift, status_approx_mask;
  longint unsigned ctrl_offset, ctrl_reset, ctrl_en_mask, ctrl_interval_mask, ctrl_interval_shift;
  longint unsigned errset_offset, errset_mask;
  longint unsigned err_status_offset, irq_en_offset, irq_en_reset, kind_mask;
  longint unsigned capture_offset, addr_lo_offset, addr_hi_offset, addr_hi_mask;
  longint unsigned cap_kind_shift, cap_slice_shift, cap_source_shift, cap_set_shift;
  longint unsigned cap_way_shift, cap_valid_mask, count_mask, cap_unit_shift;
  longint unsigned unit_slice, unit_host, unit_fe;
  longint unsigned cnt_clear_offset, cnt_clear_mask, cnt_hi_mask;
  longint unsigned cnt_lo_offset[NumCounters][NumParts];
  longint unsigned cnt_hi_offset[NumCounters][NumParts];
  longint unsigned agent_mask, occ_mask, queue_mask;
  longint unsigned quota_mask, quota_min_reset, quota_max_reset;
  longint unsigned quota_min_offset[NumParts];
  longint unsigned quota_max_offset[NumParts];
  longint unsigned kind_by_name[string];
  longint unsigned count_offset[NumErrKinds];
  longint unsigned agent_offset[NumAgents];
  longint unsigned occ_offset[NumParts];
  longint unsigned queue_offset[NumQueues];
  longint unsigned maint_ctrl_offset, maint_op_mask, maint_op_shift, maint_by_part_mask;
  longint unsigned maint_part_mask, maint_part_shift, maint_start_mask;
  longint unsigned maint_first_lo_offset, maint_first_hi_offset;
  longint unsigned maint_last_lo_offset, maint_last_hi_offset;
  longint unsigned maint_lo_mask, maint_lo_shift, maint_hi_mask;
  longint unsigned maint_status_offset, maint_busy_mask, maint_done_mask, maint_refused_mask;
  longint unsigned maint_reason_mask, maint_reason_shift;
  longint unsigned maint_irq_en_offset, maint_irq_done_mask, maint_irq_refused_mask;
  longint unsigned maint_op_clean, maint_op_inval, maint_op_clean_inv;
  longint unsigned reason_busy, reason_bad_op, reason_bad_range, reason_bad_part;

  int errors;
  int checks;

  function automatic longint unsigned header(string name);
    longint value;
    value = ia_llc_reg(name);
    if (value < 0) $fatal(1, "register header has no %s", name);
    return longint'(value);
  endfunction

  function automatic longint unsigned header_at(string name, int index);
    longint value;
    value = ia_llc_reg_indexed(name, index);
    if (value < 0) $fatal(1, "register header has no %s", name);
    return longint'(value);
  endfunction

  task automatic load_header();
    id_offset           = header("IA_LLC_ID_OFFSET");
    id_value            = header("IA_LLC_ID_VALUE");
    version_offset      = header("IA_LLC_VERSION_OFFSET");
    version_value       = header("IA_LLC_VERSION_VALUE");
    status_offset       = header("IA_LLC_STATUS_OFFSET");
    status_init_mask    = header("IA_LLC_STATUS_INIT_DONE_MASK");
    status_init_shift   = header("IA_LLC_STATUS_INIT_DONE_SHIFT");
    status_approx_mask  = header("IA_LLC_STATUS_OCC_APPROX_MASK");
    ctrl_offset         = header("IA_LLC_CTRL_OFFSET");
    ctrl_reset          = header("IA_LLC_CTRL_RESET");
    ctrl_en_mask        = header("IA_LLC_CTRL_SCRUB_EN_MASK");
    ctrl_interval_mask  = header("IA_LLC_CTRL_SCRUB_INTERVAL_MASK");
    ctrl_interval_shift = header("IA_LLC_CTRL_SCRUB_INTERVAL_SHIFT");
    errset_offset       = header("IA_LLC_ERRSET_CLEAR_OFFSET");
    errset_mask         = header("IA_LLC_ERRSET_CLEAR_MASK");
    err_status_offset   = header("IA_LLC_ERR_STATUS_OFFSET");
    irq_en_offset       = header("IA_LLC_ERR_IRQ_EN_OFFSET");
    irq_en_reset        = header("IA_LLC_ERR_IRQ_EN_RESET");
    kind_mask           = header("IA_LLC_ERR_KIND_MASK");
    capture_offset      = header("IA_LLC_ERR_CAPTURE_OFFSET");
    addr_lo_offset      = header("IA_LLC_ERR_ADDR_LO_OFFSET");
    addr_hi_offset      = header("IA_LLC_ERR_ADDR_HI_OFFSET");
    addr_hi_mask        = header("IA_LLC_ERR_ADDR_HI_MASK");
    cap_kind_shift      = header("IA_LLC_ERR_CAPTURE_KIND_SHIFT");
    cap_slice_shift     = header("IA_LLC_ERR_CAPTURE_SLICE_SHIFT");
    cap_source_shift    = header("IA_LLC_ERR_CAPTURE_SOURCE_SHIFT");
    cap_set_shift       = header("IA_LLC_ERR_CAPTURE_SET_SHIFT");
    cap_way_shift       = header("IA_LLC_ERR_CAPTURE_WAY_SHIFT");
    cap_valid_mask      = header("IA_LLC_ERR_CAPTURE_VALID_MASK");
    count_mask          = header("IA_LLC_ERR_COUNT_MASK");
    cap_unit_shift      = header("IA_LLC_ERR_CAPTURE_UNIT_SHIFT");
    unit_slice          = header("IA_LLC_ERR_UNIT_SLICE");
    unit_host           = header("IA_LLC_ERR_UNIT_HOST");
    unit_fe             = header("IA_LLC_ERR_UNIT_FE");
    cnt_clear_offset    = header("IA_LLC_CNT_CLEAR_OFFSET");
    cnt_clear_mask      = header("IA_LLC_CNT_CLEAR_MASK");
    cnt_hi_mask         = header("IA_LLC_CNT_HI_MASK");
    for (int unsigned kind = 0; kind < NumCounters; kind++) begin
      for (int unsigned part = 0; part < NumParts; part++) begin
        cnt_lo_offset[kind][part] = longint'(ia_llc_counter_offset(kind, part, 0));
        cnt_hi_offset[kind][part] = longint'(ia_llc_counter_offset(kind, part, 1));
      end
    end
    agent_mask          = header("IA_LLC_AGENT_PART_MASK");
    occ_mask            = header("IA_LLC_OCC_MASK");
    queue_mask          = header("IA_LLC_QUEUE_PART_MASK");
    quota_mask          = header("IA_LLC_QUOTA_MASK");
    quota_min_reset     = header("IA_LLC_QUOTA_MIN_RESET");
    quota_max_reset     = header("IA_LLC_QUOTA_MAX_RESET");
    count_offset[0]     = '1;  // no count for ErrNone
    for (int unsigned kind = 1; kind < NumErrKinds; kind++) begin
      count_offset[kind] = header_at("IA_LLC_ERR_COUNT_OFFSET", kind);
    end
    for (int unsigned agent = 0; agent < NumAgents; agent++) begin
      agent_offset[agent] = header_at("IA_LLC_AGENT_PART_OFFSET", agent);
    end
    for (int unsigned part = 0; part < NumParts; part++) begin
      occ_offset[part]       = header_at("IA_LLC_OCC_OFFSET", part);
      quota_min_offset[part] = header_at("IA_LLC_QUOTA_MIN_OFFSET", part);
      quota_max_offset[part] = header_at("IA_LLC_QUOTA_MAX_OFFSET", part);
    end
    for (int unsigned queue = 0; queue < NumQueues; queue++) begin
      queue_offset[queue] = header_at("IA_LLC_QUEUE_PART_OFFSET", queue);
    end

    maint_ctrl_offset      = header("IA_LLC_MAINT_CTRL_OFFSET");
    maint_op_mask          = header("IA_LLC_MAINT_CTRL_OP_MASK");
    maint_op_shift         = header("IA_LLC_MAINT_CTRL_OP_SHIFT");
    maint_by_part_mask     = header("IA_LLC_MAINT_CTRL_BY_PART_MASK");
    maint_part_mask        = header("IA_LLC_MAINT_CTRL_PART_MASK");
    maint_part_shift       = header("IA_LLC_MAINT_CTRL_PART_SHIFT");
    maint_start_mask       = header("IA_LLC_MAINT_CTRL_START_MASK");
    maint_first_lo_offset  = header("IA_LLC_MAINT_FIRST_LO_OFFSET");
    maint_first_hi_offset  = header("IA_LLC_MAINT_FIRST_HI_OFFSET");
    maint_last_lo_offset   = header("IA_LLC_MAINT_LAST_LO_OFFSET");
    maint_last_hi_offset   = header("IA_LLC_MAINT_LAST_HI_OFFSET");
    maint_lo_mask          = header("IA_LLC_MAINT_FIRST_LO_ADDR_MASK");
    maint_lo_shift         = header("IA_LLC_MAINT_FIRST_LO_ADDR_SHIFT");
    maint_hi_mask          = header("IA_LLC_MAINT_FIRST_HI_ADDR_MASK");
    maint_status_offset    = header("IA_LLC_MAINT_STATUS_OFFSET");
    maint_busy_mask        = header("IA_LLC_MAINT_STATUS_BUSY_MASK");
    maint_done_mask        = header("IA_LLC_MAINT_STATUS_DONE_MASK");
    maint_refused_mask     = header("IA_LLC_MAINT_STATUS_REFUSED_MASK");
    maint_reason_mask      = header("IA_LLC_MAINT_STATUS_REASON_MASK");
    maint_reason_shift     = header("IA_LLC_MAINT_STATUS_REASON_SHIFT");
    maint_irq_en_offset    = header("IA_LLC_MAINT_IRQ_EN_OFFSET");
    maint_irq_done_mask    = header("IA_LLC_MAINT_IRQ_EN_DONE_MASK");
    maint_irq_refused_mask = header("IA_LLC_MAINT_IRQ_EN_REFUSED_MASK");
    maint_op_clean         = header("IA_LLC_MAINT_OP_CLEAN");
    maint_op_inval         = header("IA_LLC_MAINT_OP_INVAL");
    maint_op_clean_inv     = header("IA_LLC_MAINT_OP_CLEAN_INV");
    reason_busy            = header("IA_LLC_MAINT_REASON_BUSY");
    reason_bad_op          = header("IA_LLC_MAINT_REASON_BAD_OP");
    reason_bad_range       = header("IA_LLC_MAINT_REASON_BAD_RANGE");
    reason_bad_part        = header("IA_LLC_MAINT_REASON_BAD_PART");
    checks++;
    if (header("IA_LLC_MAINT_LAST_LO_ADDR_MASK") != maint_lo_mask ||
        header("IA_LLC_MAINT_LAST_HI_ADDR_MASK") != maint_hi_mask ||
        header("IA_LLC_MAINT_LAST_LO_ADDR_SHIFT") != maint_lo_shift ||
        header("IA_LLC_MAINT_FIRST_HI_ADDR_SHIFT") != 0 ||
        header("IA_LLC_MAINT_LAST_HI_ADDR_SHIFT") != 0) begin
      $error("the FIRST and LAST address fields differ in the header");
      errors++;
    end
    checks++;
    if (header("IA_LLC_MAINT_STATUS_BUSY_SHIFT") != 0 ||
        (1 << header("IA_LLC_MAINT_STATUS_DONE_SHIFT")) != maint_done_mask ||
        (1 << header("IA_LLC_MAINT_STATUS_REFUSED_SHIFT")) != maint_refused_mask ||
        (1 << header("IA_LLC_MAINT_IRQ_EN_DONE_SHIFT")) != maint_irq_done_mask ||
        (1 << header("IA_LLC_MAINT_IRQ_EN_REFUSED_SHIFT")) != maint_irq_refused_mask ||
        (1 << header("IA_LLC_MAINT_CTRL_BY_PART_SHIFT")) != maint_by_part_mask ||
        (1 << header("IA_LLC_MAINT_CTRL_START_SHIFT")) != maint_start_mask) begin
      $error("a maintenance shift of the header does not match its mask");
      errors++;
    end

    checks++;
    if (kind_mask != (((64'd1 << NumErrKinds) - 1) & ~64'd1) ||
        header("IA_LLC_ERR_STATUS_MASK") != kind_mask || header("IA_LLC_ERR_STATUS_SHIFT") != 1 ||
        header("IA_LLC_ERR_IRQ_EN_ENABLE_MASK") != kind_mask ||
        header("IA_LLC_ERR_IRQ_EN_ENABLE_SHIFT") != 1) begin
      $error("the ERR_STATUS or ERR_IRQ_EN field of the header is not the kind mask");
      errors++;
    end

    // the header's kind numbers must be the package's
    kind_by_name["IA_LLC_ERR_TAG_CORR"]     = ErrTagCorr;
    kind_by_name["IA_LLC_ERR_TAG_UNCORR"]   = ErrTagUncorr;
    kind_by_name["IA_LLC_ERR_DATA_CORR"]    = ErrDataCorr;
    kind_by_name["IA_LLC_ERR_DATA_UNCORR"]  = ErrDataUncorr;
    kind_by_name["IA_LLC_ERR_MEM_READ"]     = ErrMemRead;
    kind_by_name["IA_LLC_ERR_MEM_WRITE"]    = ErrMemWrite;
    kind_by_name["IA_LLC_ERR_ORPHAN_WB"]    = ErrOrphanWb;
    kind_by_name["IA_LLC_ERR_HOST_PROTO"]   = ErrHostProto;
    kind_by_name["IA_LLC_ERR_ERRSET_FULL"]  = ErrErrsetFull;
    kind_by_name["IA_LLC_ERR_BUF_CORR"]     = ErrBufCorr;
    kind_by_name["IA_LLC_ERR_BUF_UNCORR"]   = ErrBufUncorr;
    kind_by_name["IA_LLC_ERR_UNIT_SLICE"]   = ErrUnitSlice;
    kind_by_name["IA_LLC_ERR_UNIT_HOST"]    = ErrUnitHost;
    kind_by_name["IA_LLC_ERR_UNIT_FE"]      = ErrUnitFe;
    kind_by_name["IA_LLC_CNT_KINDS"]        = NumCounters;
    kind_by_name["IA_LLC_CNT_BITS"]         = 48;
    kind_by_name["IA_LLC_MAINT_OP_CLEAN"]     = MaintClean;
    kind_by_name["IA_LLC_MAINT_OP_INVAL"]     = MaintInval;
    kind_by_name["IA_LLC_MAINT_OP_CLEAN_INV"] = MaintCleanInv;
    foreach (kind_by_name[name]) begin
      checks++;
      if (header(name) != kind_by_name[name]) begin
        $error("%s is %0d in the header and %0d in the package", name, header(name),
               kind_by_name[name]);
        errors++;
      end
    end
    checks++;
    if (header("IA_LLC_ERR_KINDS") != NumErrKinds || header("IA_LLC_QUEUES") != NumQueues ||
        header("IA_LLC_PARTS") != NumParts || header("IA_LLC_AGENTS") != NumAgents) begin
      $error("header sizes differ from the package");
      errors++;
    end
  endtask

  // MODEL
  logic [PartBits-1:0]  m_table      [NumQueues];
  logic [PartBits-1:0]  m_agent      [NumAgents];
  logic [31:0]          m_quota_min  [NumParts];
  logic [31:0]          m_quota_max  [NumParts];
  logic                 m_scrub_en;
  logic [15:0]          m_interval;
  logic                 m_errset_pulse;
  logic                 m_pready;  // low in reset and the first cycle after it
  logic [NumErrKinds-1:0] m_status;
  logic [NumErrKinds-1:0] m_irq_en;
  int unsigned          m_count      [NumErrKinds];
  logic                 m_cap_valid;
  err_event_t           m_cap;
  int unsigned          m_cap_slice;
  int unsigned          m_cap_source;
  int unsigned          m_cap_unit;
  // events one cycle after the port, as the log sees them
  int unsigned          m_stage_count[NumErrKinds];
  logic                 m_stage_valid;
  err_event_t           m_stage_event;
  int unsigned          m_stage_slice;
  int unsigned          m_stage_source;
  int unsigned          m_stage_unit;
  // counters: events since reset or clear, not reduced to 48 bits
  longint unsigned      m_total      [NumCounters][NumParts];
  bit                   m_lo_seen;   // a low word was read since reset
  logic [31:0]          m_lo_value;
  longint unsigned      m_lo_lower;  // bounds of the count that low read took
  longint unsigned      m_lo_upper;
  bit                   m_in_wait;   // inside the access phase of a counter read
  // maintenance registers and the running operation
  longint unsigned      m_maint_ctrl;      // OP, BY_PART and PART as they read
  la_t                  m_maint_first;
  la_t                  m_maint_last;
  bit                   m_maint_busy;
  bit                   m_maint_done;
  bit                   m_maint_refused;
  longint unsigned      m_maint_reason;
  longint unsigned      m_maint_irq_en;
  bit                   m_maint_start;     // start pulse expected after this edge
  maint_cmd_t           m_maint_cmd;
  logic [NumSlices-1:0] m_maint_reported;
  // what the maintenance phases reached
  int unsigned          cov_refusals[5];
  int unsigned          cov_starts;
  int unsigned          cov_starts_with_fields;
  int unsigned          cov_finishes;
  int unsigned          cov_finishes_spread;  // slices reported in different cycles

  task automatic model_reset();
    for (int unsigned queue = 0; queue < NumQueues; queue++) m_table[queue] = PartBits'(queue);
    for (int unsigned agent = 0; agent < NumAgents; agent++) m_agent[agent] = '0;
    for (int unsigned part = 0; part < NumParts; part++) begin
      m_quota_min[part] = 32'(quota_min_reset);
      m_quota_max[part] = 32'(quota_max_reset);
    end
    m_scrub_en     = ctrl_reset[0];
    m_interval     = 16'((ctrl_reset & ctrl_interval_mask) >> ctrl_interval_shift);
    m_errset_pulse = 1'b0;
    m_pready       = 1'b0;
    m_status       = '0;
    m_irq_en       = NumErrKinds'(irq_en_reset);
    m_cap_valid    = 1'b0;
    m_stage_valid  = 1'b0;
    m_lo_seen      = 1'b0;
    m_in_wait      = 1'b0;
    m_maint_ctrl     = 0;
    m_maint_first    = '0;
    m_maint_last     = '0;
    m_maint_busy     = 1'b0;
    m_maint_done     = 1'b0;
    m_maint_refused  = 1'b0;
    m_maint_reason   = 0;
    m_maint_irq_en   = 0;
    m_maint_start    = 1'b0;
    m_maint_reported = '0;
    for (int unsigned kind = 0; kind < NumCounters; kind++) begin
      for (int unsigned part = 0; part < NumParts; part++) m_total[kind][part] = 0;
    end
    for (int unsigned kind = 0; kind < NumErrKinds; kind++) begin
      m_count[kind]       = 0;
      m_stage_count[kind] = 0;
    end
  endtask

  // Decode from the header: mapped, read-only, and what the register reads.
  typedef struct {
    bit          mapped;
    bit          read_only;
    logic [31:0] value;
    bit          counter_low;   // value is checked against the counter model instead
    bit          counter_high;
    int unsigned counter_kind;
    int unsigned counter_part;
  } decode_t;

  function automatic decode_t model_decode(logic [15:0] address);
    decode_t result;
    logic [15:0] word;
    word             = {address[15:2], 2'b00};
    result.mapped       = 1'b1;
    result.read_only    = 1'b0;
    result.value        = '0;
    result.counter_low  = 1'b0;
    result.counter_high = 1'b0;
    result.counter_kind = 0;
    result.counter_part = 0;
    if (word == id_offset) begin
      result.read_only = 1'b1;
      result.value     = 32'(id_value);
    end else if (word == version_offset) begin
      result.read_only = 1'b1;
      result.value     = 32'(version_value);
    end else if (word == status_offset) begin
      result.read_only = 1'b1;
      result.value     = (32'(init_done) << status_init_shift) & 32'(status_init_mask);
      if (|occ_approx) result.value |= 32'(status_approx_mask);
    end else if (word == ctrl_offset) begin
      result.value = (32'(m_scrub_en) & 32'(ctrl_en_mask)) |
                     (32'(m_interval) << ctrl_interval_shift);
    end else if (word == errset_offset) begin
      result.value = '0;
    end else if (word == err_status_offset) begin
      result.value = 32'(m_status);
    end else if (word == irq_en_offset) begin
      result.value = 32'(m_irq_en);
    end else if (word == capture_offset) begin
      // fields read as zero while nothing is captured
      if (m_cap_valid) begin
        result.value = (32'(m_cap.kind) << cap_kind_shift) |
                       (32'(m_cap_slice) << cap_slice_shift) |
                       (32'(m_cap_source) << cap_source_shift) |
                       (32'(m_cap.set) << cap_set_shift) | (32'(m_cap.way) << cap_way_shift) |
                       (32'(m_cap_unit) << cap_unit_shift) | 32'(cap_valid_mask);
      end
    end else if (word == addr_lo_offset) begin
      result.read_only = 1'b1;
      result.value     = m_cap_valid ? 32'({m_cap.line, 6'b0}) : '0;
    end else if (word == addr_hi_offset) begin
      result.read_only = 1'b1;
      result.value     = m_cap_valid ? 32'(({m_cap.line, 6'b0} >> 32) & addr_hi_mask) : '0;
    end else if (word == cnt_clear_offset) begin
      result.value = '0;
    end else if (word == maint_ctrl_offset) begin
      result.value = 32'(m_maint_ctrl);
    end else if (word == maint_first_lo_offset) begin
      result.value = 32'({m_maint_first, 6'b0});
    end else if (word == maint_first_hi_offset) begin
      result.value = 32'(({m_maint_first, 6'b0} >> 32) & maint_hi_mask);
    end else if (word == maint_last_lo_offset) begin
      result.value = 32'({m_maint_last, 6'b0});
    end else if (word == maint_last_hi_offset) begin
      result.value = 32'(({m_maint_last, 6'b0} >> 32) & maint_hi_mask);
    end else if (word == maint_status_offset) begin
      result.value = 32'((m_maint_busy ? maint_busy_mask : 0) |
                         (m_maint_done ? maint_done_mask : 0) |
                         (m_maint_refused ? maint_refused_mask : 0) |
                         (m_maint_reason << maint_reason_shift));
    end else if (word == maint_irq_en_offset) begin
      result.value = 32'(m_maint_irq_en);
    end else begin
      result.mapped = 1'b0;
      for (int unsigned kind = 1; kind < NumErrKinds; kind++) begin
        if (word == count_offset[kind]) begin
          result.mapped = 1'b1;
          result.value  = m_count[kind] & count_mask;
        end
      end
      for (int unsigned agent = 0; agent < NumAgents; agent++) begin
        if (word == agent_offset[agent]) begin
          result.mapped = 1'b1;
          result.value  = 32'(m_agent[agent]) & 32'(agent_mask);
        end
      end
      for (int unsigned part = 0; part < NumParts; part++) begin
        if (word == occ_offset[part]) begin
          longint unsigned sum;
          sum = 0;
          for (int unsigned slice = 0; slice < NumSlices; slice++) sum += occ[slice][part];
          result.mapped    = 1'b1;
          result.read_only = 1'b1;
          result.value     = 32'(sum & occ_mask);
        end
      end
      for (int unsigned kind = 0; kind < NumCounters; kind++) begin
        for (int unsigned part = 0; part < NumParts; part++) begin
          if (word == cnt_lo_offset[kind][part] || word == cnt_hi_offset[kind][part]) begin
            result.mapped       = 1'b1;
            result.read_only    = 1'b1;
            result.counter_low  = (word == cnt_lo_offset[kind][part]);
            result.counter_high = (word == cnt_hi_offset[kind][part]);
            result.counter_kind = kind;
            result.counter_part = part;
          end
        end
      end
      for (int unsigned part = 0; part < NumParts; part++) begin
        if (word == quota_min_offset[part]) begin
          result.mapped = 1'b1;
          result.value  = m_quota_min[part];
        end
        if (word == quota_max_offset[part]) begin
          result.mapped = 1'b1;
          result.value  = m_quota_max[part];
        end
      end
      for (int unsigned queue = 0; queue < NumQueues; queue++) begin
        if (word == queue_offset[queue]) begin
          result.mapped = 1'b1;
          result.value  = 32'(m_table[queue]) & 32'(queue_mask);
        end
      end
    end
    return result;
  endfunction

  // Byte strobes applied to a LO address register, bits 31:6 of the address.
  function automatic la_t merge_maint_lo(la_t old_value, logic [31:0] data, logic [31:0] mask);
    logic [63:0] address;
    address       = {old_value, 6'b0};
    address[31:0] = ((address[31:0] & ~mask) | (data & mask)) & 32'(maint_lo_mask);
    return la_t'(address >> 6);
  endfunction

  function automatic la_t merge_maint_hi(la_t old_value, logic [31:0] data, logic [3:0] strobe);
    logic [63:0] address;
    address = {old_value, 6'b0};
    if (strobe[0]) address[39:32] = 8'(data & 32'(maint_hi_mask));
    return la_t'(address >> 6);
  endfunction

  // One edge of the maintenance model. The start checks and the slice
  // reports see the state before the edge.
  task automatic maint_edge(bit write_now, logic [15:0] word, logic [31:0] data,
                            logic [3:0] strobe, bit error_now);
    logic [31:0]     mask;
    bit              written;
    bit              request;
    bit              finish;
    bit              fields_written;
    longint unsigned ctrl_new;
    longint unsigned op_new;
    longint unsigned part_new;
    bit              by_part_new;
    la_t             scope_mask;
    la_t             first_scope;
    la_t             last_scope;
    longint unsigned reason;

    mask           = {{8{strobe[3]}}, {8{strobe[2]}}, {8{strobe[1]}}, {8{strobe[0]}}};
    written        = write_now && !error_now;
    scope_mask     = la_t'((64'd1 << (PaWidth - 6)) - 1);
    m_maint_start  = 1'b0;
    finish         = m_maint_busy && ((m_maint_reported | maint_done) == '1);
    ctrl_new       = m_maint_ctrl;
    request        = 1'b0;
    fields_written = 1'b0;
    if (written && word == maint_ctrl_offset) begin
      ctrl_new = ((m_maint_ctrl & ~longint'(mask)) | (data & mask)) &
                 (maint_op_mask | maint_by_part_mask | maint_part_mask);
      request        = strobe[3] && (data & maint_start_mask) != 0;
      fields_written = (ctrl_new != m_maint_ctrl);
    end
    op_new      = (ctrl_new & maint_op_mask) >> maint_op_shift;
    part_new    = (ctrl_new & maint_part_mask) >> maint_part_shift;
    by_part_new = (ctrl_new & maint_by_part_mask) != 0;
    first_scope = m_maint_first & scope_mask;
    last_scope  = m_maint_last & scope_mask;

    // checks in the order of the specification
    if (m_maint_busy) reason = reason_busy;
    else if (op_new == 0) reason = reason_bad_op;
    else if (!by_part_new && last_scope < first_scope) reason = reason_bad_range;
    else if (by_part_new && part_new >= NumParts) reason = reason_bad_part;
    else reason = 0;

    // register writes
    m_maint_ctrl = ctrl_new;
    if (written) begin
      if (word == maint_first_lo_offset) m_maint_first = merge_maint_lo(m_maint_first, data, mask);
      if (word == maint_first_hi_offset) m_maint_first = merge_maint_hi(m_maint_first, data, strobe);
      if (word == maint_last_lo_offset) m_maint_last = merge_maint_lo(m_maint_last, data, mask);
      if (word == maint_last_hi_offset) m_maint_last = merge_maint_hi(m_maint_last, data, strobe);
      if (word == maint_irq_en_offset && strobe[0]) begin
        m_maint_irq_en = data & (maint_irq_done_mask | maint_irq_refused_mask);
      end
      if (word == maint_status_offset && strobe[0]) begin
        if ((data & maint_done_mask) != 0) m_maint_done = 1'b0;
        if ((data & maint_refused_mask) != 0) m_maint_refused = 1'b0;
      end
    end

    // start or refusal
    if (request && reason != 0) begin
      m_maint_refused = 1'b1;
      m_maint_reason  = reason;
      cov_refusals[reason]++;
    end else if (request) begin
      m_maint_busy        = 1'b1;
      m_maint_start       = 1'b1;
      m_maint_reported    = '0;
      m_maint_cmd.op      = maint_op_e'(op_new);
      m_maint_cmd.by_part = by_part_new;
      m_maint_cmd.part    = part_t'(part_new);
      m_maint_cmd.first   = first_scope;
      m_maint_cmd.last    = last_scope;
      cov_starts++;
      if (fields_written) cov_starts_with_fields++;
    end

    // the last slice report ends the operation
    if (finish) begin
      cov_finishes++;
      if (m_maint_reported != '0 && maint_done != '1) cov_finishes_spread++;
      m_maint_busy     = 1'b0;
      m_maint_done     = 1'b1;
      m_maint_reported = '0;
    end else if (m_maint_busy && !m_maint_start) begin
      m_maint_reported |= maint_done;
    end
  endtask

  // One clock edge of the model: apply the write of an access phase and
  // the events staged in the previous cycle, then stage this cycle's events.
  task automatic model_edge(bit write_now, logic [15:0] address, logic [31:0] data,
                            logic [3:0] strobe, bit error_now);
    logic [15:0] word;
    logic [31:0] mask;
    word = {address[15:2], 2'b00};
    mask = {{8{strobe[3]}}, {8{strobe[2]}}, {8{strobe[1]}}, {8{strobe[0]}}};
    m_pready = 1'b1;
    maint_edge(write_now, word, data, strobe, error_now);

    m_errset_pulse = write_now && !error_now && word == errset_offset && strobe[0] &&
                     (data & errset_mask) != 0;

    if (write_now && !error_now) begin
      if (word == ctrl_offset) begin
        if (strobe[0]) m_scrub_en = data[0];
        if (strobe[2]) m_interval[7:0] = data[23:16];
        if (strobe[3]) m_interval[15:8] = data[31:24];
      end
      if (word == irq_en_offset) begin
        m_irq_en = (m_irq_en & ~NumErrKinds'(mask & kind_mask)) | NumErrKinds'(data & mask & kind_mask);
      end
      if (word == err_status_offset) m_status &= ~NumErrKinds'(data & mask & kind_mask);
      for (int unsigned kind = 1; kind < NumErrKinds; kind++) begin
        if (word == count_offset[kind] && strobe[1:0] != 0) begin
          m_count[kind] = 0;
        end
      end
      if (word == capture_offset && strobe[3] && (data & cap_valid_mask) != 0) begin
        m_cap_valid = 1'b0;
      end
      if (word == cnt_clear_offset && strobe[0] && (data & cnt_clear_mask) != 0) begin
        for (int unsigned kind = 0; kind < NumCounters; kind++) begin
          for (int unsigned part = 0; part < NumParts; part++) m_total[kind][part] = 0;
        end
      end
      for (int unsigned agent = 0; agent < NumAgents; agent++) begin
        if (word == agent_offset[agent] && strobe[0]) begin
          m_agent[agent] = PartBits'(data);
        end
      end
      for (int unsigned part = 0; part < NumParts; part++) begin
        if (word == quota_min_offset[part]) begin
          m_quota_min[part] = ((m_quota_min[part] & ~mask) | (data & mask)) & 32'(quota_mask);
        end
        if (word == quota_max_offset[part]) begin
          m_quota_max[part] = ((m_quota_max[part] & ~mask) | (data & mask)) & 32'(quota_mask);
        end
      end
      for (int unsigned queue = 0; queue < NumQueues; queue++) begin
        if (word == queue_offset[queue] && strobe[0]) begin
          m_table[queue] = PartBits'(data);
        end
      end
    end

    // staged events into the log
    for (int unsigned kind = 1; kind < NumErrKinds; kind++) begin
      if (m_stage_count[kind] != 0) begin
        m_status[kind] = 1'b1;
        m_count[kind] += m_stage_count[kind];
        if (m_count[kind] > 16'hFFFF) m_count[kind] = 16'hFFFF;
      end
    end
    if (m_stage_valid && !m_cap_valid) begin
      m_cap_valid  = 1'b1;
      m_cap        = m_stage_event;
      m_cap_slice  = m_stage_slice;
      m_cap_source = m_stage_source;
      m_cap_unit   = m_stage_unit;
    end

    // stage the events at the port, lowest slice then lowest source first
    m_stage_valid = 1'b0;
    for (int unsigned kind = 0; kind < NumErrKinds; kind++) m_stage_count[kind] = 0;
    for (int unsigned slice = 0; slice < NumSlices; slice++) begin
      for (int unsigned source = 0; source < SliceErrSources; source++) begin
        if (err[slice][source].valid) begin
          m_stage_count[err[slice][source].kind] += 1 + err[slice][source].more;
          if (!m_stage_valid) begin
            m_stage_valid  = 1'b1;
            m_stage_event  = err[slice][source];
            m_stage_slice  = slice;
            m_stage_source = source;
            m_stage_unit   = unit_slice;
          end
        end
      end
    end
    for (int unsigned block = 0; block < NumBlockSources; block++) begin
      err_event_t event_value;
      event_value = (block == 0) ? err_host : err_fe;
      if (event_value.valid) begin
        m_stage_count[event_value.kind] += 1 + event_value.more;
        if (!m_stage_valid) begin
          m_stage_valid  = 1'b1;
          m_stage_event  = event_value;
          m_stage_slice  = 0;
          m_stage_source = 0;
          m_stage_unit   = (block == 0) ? unit_host : unit_fe;
        end
      end
    end

    // counter events of this cycle
    for (int unsigned slice = 0; slice < NumSlices; slice++) begin
      if (stat[slice].hit) m_total[0][stat[slice].part]++;
      if (stat[slice].miss) m_total[1][stat[slice].part]++;
      if (stat[slice].stash_wt == WtAtMax) m_total[2][stat[slice].part]++;
      if (stat[slice].stash_wt == WtNoWay) m_total[3][stat[slice].part]++;
      if (stat[slice].quota_override) m_total[4][stat[slice].part]++;
    end
  endtask

  // SLICE WALKS
  // Each slice reports its part done once, a random number of cycles after
  // the start pulse, and never in the cycle of the pulse.
  int unsigned walk_min;
  int unsigned walk_max;
  int unsigned walk_left[NumSlices];

  task automatic drive_walks();
    for (int unsigned slice = 0; slice < NumSlices; slice++) begin
      maint_done[slice] = (walk_left[slice] == 1);
      if (walk_left[slice] != 0) walk_left[slice]--;
    end
  endtask

  task automatic start_walks();
    for (int unsigned slice = 0; slice < NumSlices; slice++) begin
      walk_left[slice] = $urandom_range(walk_max, walk_min);
    end
  endtask

  task automatic stop_walks();
    for (int unsigned slice = 0; slice < NumSlices; slice++) walk_left[slice] = 0;
    maint_done = '0;
  endtask

  // STIMULUS
  int unsigned event_percent;  // chance of an event per source and cycle
  int unsigned event_kind;     // 0 for random kinds
  logic [2:0]  event_sources;  // slices, host port, front end
  int unsigned cycle_count;

  // Kinds each source reports and its largest batch, as the specification
  // lists them: tag path, data array, memory interface, host directory, then
  // the host port and the front end.
  typedef logic [NumErrKinds-1:0] source_kinds_t;

  function automatic source_kinds_t source_kinds(int unsigned source);
    case (source)
      0: return source_kinds_t'((1 << ErrTagCorr) | (1 << ErrTagUncorr) | (1 << ErrErrsetFull));
      1: return source_kinds_t'((1 << ErrDataCorr) | (1 << ErrDataUncorr) | (1 << ErrBufCorr) |
                                (1 << ErrBufUncorr));
      2: return source_kinds_t'((1 << ErrMemRead) | (1 << ErrMemWrite) | (1 << ErrBufCorr) |
                                (1 << ErrBufUncorr));
      3: return source_kinds_t'((1 << ErrOrphanWb) | (1 << ErrHostProto));
      4: return source_kinds_t'(1 << ErrHostProto);
      default: return source_kinds_t'((1 << ErrBufCorr) | (1 << ErrBufUncorr));
    endcase
  endfunction

  function automatic int unsigned source_batch(int unsigned source);
    case (source)
      0: return ErrBatchTag;
      1: return ErrBatchData;
      2: return ErrBatchMem;
      3: return ErrBatchHost;
      4: return ErrBatchHostPort;
      default: return ErrBatchFe;
    endcase
  endfunction

  function automatic err_event_t random_event(int unsigned source);
    err_event_t    event_value;
    source_kinds_t kinds;
    kinds = source_kinds(source);
    event_value.valid = ($urandom_range(99) < event_percent);
    // most events are single, some stand for a batch of their kind
    event_value.more  = ($urandom_range(3) == 0) ?
                        ErrMoreBits'($urandom_range(source_batch(source) - 1)) : '0;
    event_value.kind  = err_kind_e'((event_kind != 0) ? event_kind :
                                    $urandom_range(NumErrKinds - 1, 1));
    while (event_kind == 0 && !kinds[event_value.kind]) begin
      event_value.kind = err_kind_e'($urandom_range(NumErrKinds - 1, 1));
    end
    // a fixed kind comes only from the sources that report it
    if (!kinds[event_value.kind]) event_value.valid = 1'b0;
    event_value.line  = la_t'({$urandom(), $urandom()});
    event_value.set   = set_t'($urandom());
    event_value.way   = way_t'($urandom());
    // an idle source may hold any payload, including kinds outside the enum
    if (!event_value.valid) begin
      event_value.kind = ($urandom_range(3) == 0) ? ErrNone :
                         err_kind_e'($urandom_range((1 << $bits(err_kind_e)) - 1));
    end
    return event_value;
  endfunction

  // Counter events. Modes: 0 none, 1 random partitions, 2 every slice on
  // one partition, 3 slices sweeping the partitions in turn, 4 a few random
  // partitions at once, 5 the adversary of largest-first flushing.
  int unsigned stat_mode;
  int unsigned stat_percent;
  int unsigned stat_part;
  part_t       stat_focus[3];
  bit          adversary_alive[NumParts];
  part_t       adversary_pick[NumSlices];
  int unsigned largest_accumulator;

  // The adversary peeks at the accumulators. It spreads events evenly over
  // the partitions not flushed since its round began, so the survivors grow
  // the most before their turn comes.
  task automatic adversary_choose();
    int unsigned alive_count;
    int unsigned order[$];
    if (u_dut.u_counters.write_due_q) adversary_alive[u_dut.u_counters.flush_part_q] = 1'b0;
    alive_count = 0;
    for (int unsigned part = 0; part < NumParts; part++) alive_count += adversary_alive[part];
    if (alive_count == 0) begin
      for (int unsigned part = 0; part < NumParts; part++) adversary_alive[part] = 1'b1;
    end
    for (int unsigned part = 0; part < NumParts; part++) begin
      if (adversary_alive[part]) order.push_back(part);
    end
    order.sort(part) with (int'(u_dut.u_counters.score[part]));
    for (int unsigned slice = 0; slice < NumSlices; slice++) begin
      adversary_pick[slice] = part_t'(order[slice%order.size()]);
    end
  endtask

  function automatic slice_stat_t random_stat(int unsigned slice);
    slice_stat_t value;
    bit          active;
    active               = ($urandom_range(99) < stat_percent);
    value.part           = part_t'($urandom());
    value.hit            = 1'b0;
    value.miss           = 1'b0;
    value.stash_wt       = WtNone;
    value.quota_override = 1'b0;
    if (stat_mode == 0 || !active) return value;
    case (stat_mode)
      2: value.part = part_t'(stat_part);
      3: value.part = part_t'(cycle_count * NumSlices + slice);
      4: value.part = stat_focus[$urandom_range(2)];
      5: value.part = adversary_pick[slice];
      default: ;
    endcase
    // modes 2 and 5 drive every kind at once to reach the worst case
    if (stat_mode == 2 || stat_mode == 5 || $urandom_range(1) == 0) value.hit = 1'b1;
    else value.miss = 1'b1;
    if (stat_mode == 2 || stat_mode == 5) begin
      value.stash_wt       = ($urandom_range(1) == 0) ? WtAtMax : WtNoWay;
      value.quota_override = 1'b1;
    end else begin
      value.stash_wt       = stash_wt_e'($urandom_range(2));
      value.quota_override = ($urandom_range(3) == 0);
    end
    return value;
  endfunction

  task automatic fail(string what);
    $error("cycle %0d: %s", cycle_count, what);
    errors++;
  endtask

  // Outputs that follow the registers every cycle.
  task automatic check_outputs();
    logic [NumErrKinds-1:0] enabled;
    bit                     maint_irq;
    checks++;
    for (int unsigned queue = 0; queue < NumQueues; queue++) begin
      if (part_table[queue] !== m_table[queue]) begin
        fail($sformatf("table entry %0d is %0d, model %0d", queue, part_table[queue],
                       m_table[queue]));
        break;
      end
    end
    for (int unsigned agent = 0; agent < NumAgents; agent++) begin
      if (agent_part[agent] !== m_agent[agent]) fail($sformatf("agent %0d partition", agent));
    end
    if (slice_cfg.scrub_enable !== m_scrub_en) fail("scrub enable");
    if (slice_cfg.scrub_interval !== m_interval) fail("scrub interval");
    if (slice_cfg.errset_clear !== m_errset_pulse) begin
      fail($sformatf("errset_clear is %b, model %b", slice_cfg.errset_clear, m_errset_pulse));
    end
    for (int unsigned part = 0; part < NumParts; part++) begin
      if (32'(quota_min[part]) !== m_quota_min[part]) begin
        fail($sformatf("quota minimum %0d is %h, model %h", part, quota_min[part],
                       m_quota_min[part]));
      end
      if (32'(quota_max[part]) !== m_quota_max[part]) begin
        fail($sformatf("quota maximum %0d is %h, model %h", part, quota_max[part],
                       m_quota_max[part]));
      end
    end
    if (!m_in_wait && pready !== m_pready) fail($sformatf("pready %b, model %b", pready, m_pready));
    if (slice_cfg.maint_start !== m_maint_start) begin
      fail($sformatf("maint_start %b, model %b", slice_cfg.maint_start, m_maint_start));
    end
    if (m_maint_busy && slice_cfg.maint !== m_maint_cmd) begin
      fail($sformatf("maintenance command %h, model %h", slice_cfg.maint, m_maint_cmd));
    end
    enabled = m_status & m_irq_en;
    maint_irq = (m_maint_done && (m_maint_irq_en & maint_irq_done_mask) != 0) ||
                (m_maint_refused && (m_maint_irq_en & maint_irq_refused_mask) != 0);
    if (irq !== ((|enabled) || maint_irq)) begin
      fail($sformatf("irq %b, model status %h enable %h, maintenance %b", irq, m_status, m_irq_en,
                     maint_irq));
    end
  endtask

  // One cycle: drive the events, let the clock rise, run the model, check.
  task automatic tick(bit write_now = 0, logic [15:0] address = '0, logic [31:0] data = '0,
                      logic [3:0] strobe = '0, bit error_now = 0);
    for (int unsigned slice = 0; slice < NumSlices; slice++) begin
      for (int unsigned source = 0; source < SliceErrSources; source++) begin
        err[slice][source] = random_event(source);
      end
    end
    if (stat_mode == 5) adversary_choose();
    for (int unsigned slice = 0; slice < NumSlices; slice++) begin
      stat[slice] = random_stat(slice);
    end
    err_host = random_event(SliceErrSources);
    err_fe   = random_event(SliceErrSources + 1);
    if (rst_n) begin
      for (int unsigned part = 0; part < NumParts; part++) begin
        if (u_dut.u_counters.score[part] > largest_accumulator) begin
          largest_accumulator = u_dut.u_counters.score[part];
        end
      end
    end
    if (!event_sources[0]) err = '0;
    if (!event_sources[1]) err_host = '0;
    if (!event_sources[2]) err_fe = '0;
    drive_walks();
    @(posedge clk);
    model_edge(write_now, address, data, strobe, error_now);
    cycle_count++;
    #1;
    check_outputs();
    if (slice_cfg.maint_start === 1'b1) start_walks();
  endtask

  // OPERATIONS
  // The test is built as a list of operations and run by one driver loop,
  // which keeps a single call site for each transfer and model task.
  typedef enum {
    DoRead,
    DoWrite,
    DoIdle,
    DoEvents,     // event rate in data, kind in address (0 for any)
    DoInputs,     // new occupancy, status and init inputs
    DoReset,      // address 1 resets in the middle of a setup phase
    DoSaturated,  // the count of kind address must have saturated in the model
    DoStats,      // counter event mode in address, rate in data
    DoPreset,     // counters of partition address set to data, bits 47:32 all ones if strobe[0]
    DoWalks,      // slice walks take address to data cycles
    DoMaintIdle   // idle until the model's operation has ended
  } op_kind_e;

  typedef struct {
    op_kind_e    kind;
    logic [15:0] address;
    logic [31:0] data;
    logic [3:0]  strobe;
  } op_t;

  op_t ops[$];

  function automatic void push(op_kind_e kind, logic [15:0] address = '0, logic [31:0] data = '0,
                               logic [3:0] strobe = '0);
    op_t op;
    op.kind    = kind;
    op.address = address;
    op.data    = data;
    op.strobe  = strobe;
    ops.push_back(op);
  endfunction

  function automatic void push_read(longint unsigned address);
    push(DoRead, 16'(address));
  endfunction

  function automatic void push_write(longint unsigned address, logic [31:0] data,
                                     logic [3:0] strobe = 4'hF);
    push(DoWrite, 16'(address), data, strobe);
  endfunction

  function automatic void push_events(int unsigned percent, int unsigned kind = 0);
    push(DoEvents, 16'(kind), percent);
  endfunction

  function automatic void push_stats(int unsigned mode, int unsigned percent);
    push(DoStats, 16'(mode), percent);
  endfunction

  function automatic void push_counter_read(int unsigned kind, int unsigned part);
    push_read(cnt_lo_offset[kind][part]);
    push_read(cnt_hi_offset[kind][part]);
  endfunction

  // APB TRANSFER
  // A counter read is checked against the bounds of the model's count: at
  // least the events before its setup phase, at most those before it ends.
  task automatic check_counter_read(decode_t expected, longint unsigned lower);
    longint unsigned upper;
    longint unsigned combined;
    upper = m_total[expected.counter_kind][expected.counter_part];
    checks++;
    if (expected.counter_low) begin
      if (((longint'(prdata) - longint'(lower)) & 64'hFFFF_FFFF) > upper - lower) begin
        fail($sformatf("counter %0d of partition %0d: low word %h outside %h to %h",
                       expected.counter_kind, expected.counter_part, prdata, lower, upper));
      end
      m_lo_seen  = 1'b1;
      m_lo_value = prdata;
      m_lo_lower = lower;
      m_lo_upper = upper;
    end else if (!m_lo_seen) begin
      if (prdata !== '0) fail($sformatf("high word %h before any low read", prdata));
    end else begin
      combined = {prdata[15:0], m_lo_value};
      if ((prdata & ~32'(cnt_hi_mask)) != 0 ||
          ((combined - m_lo_lower) % CounterModulus) > m_lo_upper - m_lo_lower) begin
        fail($sformatf("high word %h with low word %h is outside %h to %h", prdata, m_lo_value,
                       m_lo_lower, m_lo_upper));
      end
    end
  endtask

  task automatic apb_transfer(bit write, logic [15:0] address, logic [31:0] data,
                              logic [3:0] strobe);
    decode_t         expected;
    bit              expect_error;
    bit              may_wait;
    int unsigned     waits;
    longint unsigned lower;

    // setup phase
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = address;
    pwdata  = write ? data : $urandom();
    pstrb   = write ? strobe : 4'b0000;
    pprot   = 3'($urandom());
    #1;
    expected     = model_decode(address);
    expect_error = !expected.mapped || (write && expected.read_only);
    may_wait     = !write && !expect_error && expected.counter_low;
    lower        = m_total[expected.counter_kind][expected.counter_part];
    m_in_wait    = may_wait;
    tick();

    // access phase, with wait states only for the low word of a counter
    penable = 1'b1;
    #1;
    waits = 0;
    while (pready !== 1'b1 && waits < 8) begin
      tick();
      waits++;
    end
    m_in_wait = 1'b0;
    checks++;
    if (may_wait ? (waits < 1 || waits > 2) : (waits != 0)) begin
      fail($sformatf("%s of %h took %0d wait states", write ? "write" : "read", address, waits));
    end
    if (pslverr !== expect_error) begin
      fail($sformatf("%s of %h: pslverr %b, expected %b", write ? "write" : "read", address,
                     pslverr, expect_error));
    end
    if (!write && !expect_error) begin
      if (expected.counter_low || expected.counter_high) begin
        check_counter_read(expected, lower);
      end else if (prdata !== expected.value) begin
        fail($sformatf("read of %h gave %h, expected %h", address, prdata, expected.value));
      end
    end
    tick(write, address, data, strobe, expect_error);

    // back to back or idle
    psel    = 1'b0;
    penable = 1'b0;
    paddr   = 16'($urandom());
    pwrite  = 1'($urandom());
  endtask

  // Sets the counters of a partition whose row was written since the last
  // clear, with no events pending, through the RAM's backdoor.
  task automatic preset_counters(int unsigned part, longint unsigned value);
    logic [NumCounters*48-1:0] row;
    for (int unsigned kind = 0; kind < NumCounters; kind++) begin
      row[kind*48+:48]     = 48'(value + kind);
      m_total[kind][part] = (value + kind) % CounterModulus;
    end
    // both banks, so the bank that holds the row does not matter
    u_dut.u_counters.gen_column[0].u_ram.backdoor_write(part, row[0*48+:48]);
    u_dut.u_counters.gen_column[1].u_ram.backdoor_write(part, row[1*48+:48]);
    u_dut.u_counters.gen_column[2].u_ram.backdoor_write(part, row[2*48+:48]);
    u_dut.u_counters.gen_column[3].u_ram.backdoor_write(part, row[3*48+:48]);
    u_dut.u_counters.gen_column[4].u_ram.backdoor_write(part, row[4*48+:48]);
    u_dut.u_counters.gen_column[5].u_ram.backdoor_write(part, row[0*48+:48]);
    u_dut.u_counters.gen_column[6].u_ram.backdoor_write(part, row[1*48+:48]);
    u_dut.u_counters.gen_column[7].u_ram.backdoor_write(part, row[2*48+:48]);
    u_dut.u_counters.gen_column[8].u_ram.backdoor_write(part, row[3*48+:48]);
    u_dut.u_counters.gen_column[9].u_ram.backdoor_write(part, row[4*48+:48]);
  endtask

  // RESET
  task automatic apply_reset(bit in_setup);
    if (in_setup) begin
      psel    = 1'b1;
      penable = 1'b0;
      pwrite  = 1'b1;
      paddr   = 16'(ctrl_offset);
      #2;
    end
    // a real falling edge, also at time zero
    #1;
    rst_n = 1'b0;
    #1;
    stop_walks();
    model_reset();
    check_outputs();
    repeat (2) @(posedge clk);
    #2;
    rst_n   = 1'b1;
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  task automatic randomize_inputs();
    init_done  = NumSlices'($urandom());
    occ_approx = ($urandom_range(3) == 0) ? NumSlices'($urandom()) : '0;
    for (int unsigned slice = 0; slice < NumSlices; slice++) begin
      for (int unsigned part = 0; part < NumParts; part++) begin
        occ[slice][part] = ($urandom_range(7) == 0) ? 16'hFFFF : 16'($urandom());
      end
    end
  endtask

  task automatic run_ops();
    while (ops.size() != 0) begin
      op_t op;
      op = ops.pop_front();
      case (op.kind)
        DoRead, DoWrite: begin
          apb_transfer(op.kind == DoWrite, op.address, op.data, op.strobe);
          if ($urandom_range(3) == 0) tick();
        end
        DoIdle: tick();
        DoEvents: begin
          event_percent = op.data;
          event_kind    = op.address;
          event_sources = (op.strobe == '0) ? 3'b111 : op.strobe[2:0];
        end
        DoInputs: randomize_inputs();
        DoReset: apply_reset(op.address[0]);
        DoStats: begin
          stat_mode    = op.address;
          stat_percent = op.data;
          stat_part    = $urandom_range(NumParts - 1);
          for (int unsigned index = 0; index < 3; index++) stat_focus[index] = part_t'($urandom());
        end
        DoPreset: preset_counters(op.address, (op.strobe[0] ? 64'hFFFF_0000_0000 : 64'h0) | op.data);
        DoWalks: begin
          walk_min = op.address;
          walk_max = op.data;
        end
        DoMaintIdle: while (m_maint_busy) tick();
        DoSaturated: begin
          checks++;
          if (m_count[op.address] != 16'hFFFF) fail("saturation not reached");
        end
      endcase
    end
  endtask

  // TEST PHASES
  function automatic void push_all_registers();
    push_read(id_offset);
    push_read(version_offset);
    push_read(status_offset);
    push_read(ctrl_offset);
    push_read(errset_offset);
    push_read(err_status_offset);
    push_read(irq_en_offset);
    push_read(capture_offset);
    push_read(addr_lo_offset);
    push_read(addr_hi_offset);
    for (int unsigned kind = 1; kind < NumErrKinds; kind++) push_read(count_offset[kind]);
    for (int unsigned agent = 0; agent < NumAgents; agent++) push_read(agent_offset[agent]);
    for (int unsigned part = 0; part < NumParts; part++) push_read(occ_offset[part]);
    for (int unsigned part = 0; part < NumParts; part++) begin
      push_read(quota_min_offset[part]);
      push_read(quota_max_offset[part]);
    end
    for (int unsigned queue = 0; queue < NumQueues; queue++) push_read(queue_offset[queue]);
    push_read(cnt_clear_offset);
    push_all_maint();
    push_all_counters();
  endfunction

  function automatic void push_all_maint();
    push_read(maint_ctrl_offset);
    push_read(maint_first_lo_offset);
    push_read(maint_first_hi_offset);
    push_read(maint_last_lo_offset);
    push_read(maint_last_hi_offset);
    push_read(maint_status_offset);
    push_read(maint_irq_en_offset);
  endfunction

  function automatic logic [31:0] maint_ctrl(longint unsigned op, bit by_part,
                                             longint unsigned part, bit start);
    return 32'(((op << maint_op_shift) & maint_op_mask) | (by_part ? maint_by_part_mask : 0) |
               ((part << maint_part_shift) & maint_part_mask) | (start ? maint_start_mask : 0));
  endfunction

  // Sets a range from line addresses.
  function automatic void push_range(longint unsigned first, longint unsigned last);
    push_write(maint_first_lo_offset, 32'(first << 6));
    push_write(maint_first_hi_offset, 32'((first << 6) >> 32));
    push_write(maint_last_lo_offset, 32'(last << 6));
    push_write(maint_last_hi_offset, 32'((last << 6) >> 32));
  endfunction

  // Reads and writes of the maintenance window, starts among them.
  function automatic void push_maint_traffic(int unsigned count);
    for (int unsigned index = 0; index < count; index++) begin
      longint unsigned address;
      logic [31:0]     data;
      address = maint_ctrl_offset + 4 * $urandom_range(7);
      data    = $urandom();
      // ranges near each other, so both orders of FIRST and LAST occur
      if (address == maint_first_hi_offset || address == maint_last_hi_offset) begin
        data = $urandom_range(1);
      end
      if (address == maint_ctrl_offset && $urandom_range(1) == 0) data[15:13] = 3'b000;
      if ($urandom_range(2) == 0) push_read(address);
      else push_write(address, data, ($urandom_range(2) == 0) ? 4'($urandom()) : 4'hF);
      if ($urandom_range(9) == 0) push(DoIdle);
    end
  endfunction

  function automatic void push_all_counters();
    for (int unsigned kind = 0; kind < NumCounters; kind++) begin
      for (int unsigned part = 0; part < NumParts; part++) push_counter_read(kind, part);
    end
  endfunction

  // Reads and writes everywhere in the register space, mapped or not.
  function automatic void push_address_sweep(int unsigned count);
    for (int unsigned index = 0; index < count; index++) begin
      logic [15:0] address;
      case ($urandom_range(4))
        0: address = 16'($urandom());
        1: address = 16'($urandom_range(16'h0600));
        4: address = 16'(cnt_lo_offset[0][0] + $urandom_range(16'h07FF));
        2: address = 16'(queue_offset[0] - 8 + $urandom_range(16));
        default: address = 16'(queue_offset[NumQueues-2] + $urandom_range(16));
      endcase
      if ($urandom_range(1) == 0) push_write(address, $urandom(), 4'($urandom()));
      else push_read(address);
    end
  endfunction

  function automatic void push_register_traffic(int unsigned count);
    longint unsigned address;
    for (int unsigned index = 0; index < count; index++) begin
      case ($urandom_range(17))
        0: address = queue_offset[$urandom_range(NumQueues-1)];
        1: address = agent_offset[$urandom_range(NumAgents-1)];
        2: address = ctrl_offset;
        3: address = irq_en_offset;
        4: address = err_status_offset;
        5: address = capture_offset;
        6: address = count_offset[$urandom_range(NumErrKinds-1, 1)];
        7: address = errset_offset;
        8: address = occ_offset[$urandom_range(NumParts-1)];
        9: address = addr_lo_offset;
        10: address = addr_hi_offset;
        11: address = quota_min_offset[$urandom_range(NumParts-1)];
        12: address = quota_max_offset[$urandom_range(NumParts-1)];
        13, 14: address = cnt_lo_offset[$urandom_range(NumCounters-1)][$urandom_range(NumParts-1)];
        15: address = cnt_hi_offset[$urandom_range(NumCounters-1)][$urandom_range(NumParts-1)];
        16: address = maint_ctrl_offset + 4 * $urandom_range(7);
        default: address = status_offset;
      endcase
      if ($urandom_range(2) == 0) begin
        push_write(address, $urandom(), ($urandom_range(1) == 0) ? 4'hF : 4'($urandom()));
      end else begin
        push_read(address);
        // the high word of a counter, mostly right after its low word
        if (address == cnt_lo_offset[0][0] + (address & 16'h07F8) && $urandom_range(3) != 0) begin
          push_read(address + 4);
        end
      end
      if ($urandom_range(15) == 0) push(DoInputs);
      if ($urandom_range(199) == 0) push_write(cnt_clear_offset, $urandom(), 4'($urandom()));
    end
  endfunction

  initial begin
    errors        = 0;
    checks        = 0;
    cycle_count   = 0;
    event_percent = 0;
    event_kind    = 0;
    psel          = 1'b0;
    penable       = 1'b0;
    pwrite        = 1'b0;
    paddr         = '0;
    pwdata        = '0;
    pstrb         = '0;
    pprot         = '0;
    err           = '0;
    err_host      = '0;
    err_fe        = '0;
    stat          = '0;
    maint_done    = '0;
    event_sources = 3'b111;
    stat_mode     = 0;
    largest_accumulator = 0;
    stat_percent  = 0;
    rst_n         = 1'b1;  // the first operation pulls it low
    walk_min      = 2;
    walk_max      = 60;
    stop_walks();
    cov_starts             = 0;
    cov_starts_with_fields = 0;
    cov_finishes           = 0;
    cov_finishes_spread    = 0;
    for (int unsigned reason = 0; reason < 5; reason++) cov_refusals[reason] = 0;
    load_header();
    randomize_inputs();

    // reset values, read in the first cycle after reset
    push(DoReset);
    push_all_registers();

    // unmapped addresses and read-only registers
    push_address_sweep(3000);

    // every table entry written with random strobes and read back
    for (int unsigned queue = 0; queue < NumQueues; queue++) begin
      push_write(queue_offset[queue], $urandom(), 4'($urandom()));
    end
    push_all_registers();

    // every quota bound written with random strobes and read back
    for (int unsigned part = 0; part < NumParts; part++) begin
      push_write(quota_min_offset[part], $urandom(), 4'($urandom()));
      push_write(quota_max_offset[part], $urandom(), 4'($urandom()));
    end
    push_all_registers();

    // scrub-set clear pulses, including a write of zero and one without its strobe
    push_write(errset_offset, 32'h1);
    push_write(errset_offset, 32'h0);
    push_write(errset_offset, 32'h1, 4'b1110);
    push_write(errset_offset, 32'hFFFF_FFFF);

    // error traffic from several slices at once, alongside register traffic
    push_events(10);
    push_register_traffic(3000);
    push_events(60);
    push_register_traffic(1500);
    push_events(2);
    push_register_traffic(1500);

    // capture frozen across many events, then released
    push_events(30);
    repeat (50) push(DoIdle);
    push_read(capture_offset);
    push_read(addr_lo_offset);
    push_read(addr_hi_offset);
    push_write(capture_offset, 32'(cap_valid_mask));
    push_read(capture_offset);

    // every source of the kind at once until its count saturates (nine
    // sources report buffer errors)
    push_events(100, ErrBufCorr);
    repeat (7400) push(DoIdle);
    push(DoSaturated, 16'(ErrBufCorr));
    push_read(count_offset[ErrBufCorr]);
    push_write(count_offset[ErrBufCorr], '0);
    push_read(count_offset[ErrBufCorr]);
    push_events(0);
    repeat (3) push(DoIdle);
    push_all_registers();

    // interrupt enables and status clears, reserved bits written as ones
    push_write(irq_en_offset, 32'hFFFF_FFFF);
    push_read(irq_en_offset);
    push_write(irq_en_offset, 32'(kind_mask));
    push_write(err_status_offset, 32'(kind_mask), 4'b0001);
    push_write(err_status_offset, 32'(kind_mask));
    push_read(err_status_offset);
    push_write(irq_en_offset, '0);

    // capture priority with every source of the mix reporting each cycle
    for (int unsigned mix = 1; mix < 8; mix++) begin
      push(DoEvents, 16'd0, 32'd100, 4'(mix));
      repeat (4) begin
        push_write(capture_offset, 32'(cap_valid_mask), 4'b1000);
        push_read(capture_offset);
        push_read(addr_lo_offset);
        push_read(addr_hi_offset);
      end
    end
    push_events(0);
    repeat (3) push(DoIdle);
    push_write(capture_offset, 32'(cap_valid_mask));
    push_write(err_status_offset, 32'(kind_mask));

    // block-level sources alone and with the slices
    push(DoEvents, 16'd0, 32'd20, 4'b0010);
    push_register_traffic(300);
    push(DoEvents, 16'd0, 32'd20, 4'b0100);
    push_register_traffic(300);
    push(DoEvents, 16'd0, 32'd30, 4'b0110);
    push_register_traffic(300);
    push(DoEvents, 16'd0, 32'd5, 4'b0111);
    push_register_traffic(600);
    push_events(0);

    // counters from random slices and partitions, then exact once quiet
    push_stats(1, 60);
    push_register_traffic(1500);
    push_stats(0, 0);
    repeat (80) push(DoIdle);
    push_all_counters();

    // four slices on one partition every cycle, every kind at once
    push_stats(2, 100);
    push_register_traffic(800);
    push_stats(2, 100);
    repeat (2000) push(DoIdle);
    push_all_counters();

    // the adversary, alone and with counter reads taking port cycles
    push_stats(5, 100);
    repeat (3000) push(DoIdle);
    repeat (400) push_counter_read($urandom_range(NumCounters - 1), $urandom_range(NumParts - 1));
    // low words alone, which take the port every third cycle
    repeat (1500) push_read(cnt_lo_offset[$urandom_range(NumCounters - 1)][$urandom_range(NumParts - 1)]);
    push_stats(0, 0);
    repeat (80) push(DoIdle);
    push_all_counters();

    // partitions in turn, and a few partitions at once
    push_stats(3, 100);
    push_register_traffic(800);
    push_stats(4, 100);
    push_register_traffic(800);
    push_stats(0, 0);
    repeat (80) push(DoIdle);
    push_all_counters();

    // clear under traffic, then exact once quiet
    push_stats(1, 80);
    repeat (100) push(DoIdle);
    push_write(cnt_clear_offset, 32'(cnt_clear_mask));
    push_register_traffic(200);
    push_write(cnt_clear_offset, 32'(cnt_clear_mask), 4'b1110);
    push_write(cnt_clear_offset, 32'h0);
    push_write(cnt_clear_offset, 32'(cnt_clear_mask));
    repeat (10) push(DoIdle);
    push_stats(0, 0);
    repeat (80) push(DoIdle);
    push_all_counters();

    // carries across bit 32 and the wrap at 2^48, read as low and high words
    for (int unsigned pass = 0; pass < 2; pass++) begin
      push_stats(3, 100);
      repeat (40) push(DoIdle);
      push_stats(0, 0);
      repeat (80) push(DoIdle);
      for (int unsigned part = 0; part < NumParts; part++) begin
        push(DoPreset, 16'(part), 32'hFFFF_FF80 + $urandom_range(64), 4'(pass));
      end
      push_all_counters();
      push_stats(3, 100);
      repeat (6) begin
        for (int unsigned part = 0; part < NumParts; part++) push_counter_read(0, part);
        push_counter_read($urandom_range(NumCounters - 1), $urandom_range(NumParts - 1));
      end
      push_stats(0, 0);
      repeat (80) push(DoIdle);
      push_all_counters();
    end

    // maintenance fields written with random strobes and read back
    for (int unsigned pass = 0; pass < 40; pass++) begin
      push_write(maint_ctrl_offset, $urandom() & ~32'(maint_start_mask), 4'($urandom()));
      push_write(maint_first_lo_offset, $urandom(), 4'($urandom()));
      push_write(maint_first_hi_offset, $urandom(), 4'($urandom()));
      push_write(maint_last_lo_offset, $urandom(), 4'($urandom()));
      push_write(maint_last_hi_offset, $urandom(), 4'($urandom()));
      push_write(maint_irq_en_offset, $urandom(), 4'($urandom()));
      push_write(maint_status_offset, $urandom(), 4'($urandom()));
      push_all_maint();
    end
    push(DoMaintIdle);
    push_write(maint_irq_en_offset, 32'h0);
    push_write(maint_status_offset, 32'(maint_done_mask | maint_refused_mask));

    // each refusal, and the order of the checks
    push_range(64'h100, 64'h0FF);
    push_write(maint_ctrl_offset, maint_ctrl(0, 0, 0, 1));
    push_read(maint_status_offset);
    push_write(maint_ctrl_offset, maint_ctrl(0, 1, 200, 1));
    push_read(maint_status_offset);
    push_write(maint_ctrl_offset, maint_ctrl(maint_op_clean, 0, 200, 1));
    push_read(maint_status_offset);
    push_write(maint_ctrl_offset, maint_ctrl(maint_op_inval, 1, 32, 1));
    push_read(maint_status_offset);
    push_write(maint_ctrl_offset, maint_ctrl(maint_op_inval, 1, 255, 1));
    push_write(maint_status_offset, 32'(maint_refused_mask));
    push_read(maint_status_offset);

    // a start in the same write as its fields, by partition with LAST below FIRST
    push_write(maint_ctrl_offset, maint_ctrl(maint_op_clean_inv, 1, 31, 1));
    push_read(maint_status_offset);

    // second starts while busy, valid and not, then the registers change under it
    push_write(maint_ctrl_offset, maint_ctrl(maint_op_clean, 0, 0, 1));
    push_write(maint_ctrl_offset, maint_ctrl(0, 1, 99, 1));
    push_range(64'h0, 64'h1);
    push_all_maint();
    push(DoMaintIdle);
    push_all_maint();

    // ranges of one line, at the top of the address space and across the HI word
    push_range(64'h3_FFFF_FFFF, 64'h3_FFFF_FFFF);
    push_write(maint_ctrl_offset, maint_ctrl(maint_op_clean, 0, 0, 1));
    push(DoMaintIdle);
    push_range(64'h0_03FF_FFFF, 64'h0_0400_0000);
    push_write(maint_ctrl_offset, maint_ctrl(maint_op_inval, 0, 0, 1));
    push(DoMaintIdle);
    push_range(64'h0_0400_0000, 64'h0_03FF_FFFF);
    push_write(maint_ctrl_offset, maint_ctrl(maint_op_inval, 0, 0, 1));
    push_read(maint_status_offset);

    // done only after the last of four walks far apart, polled and seen on the interrupt
    push(DoWalks, 16'd20, 32'd400);
    push_write(maint_irq_en_offset, 32'(maint_irq_done_mask));
    for (int unsigned pass = 0; pass < 4; pass++) begin
      push_write(maint_ctrl_offset, maint_ctrl(maint_op_inval, 1, $urandom_range(31), 1));
      repeat (150) push_read(maint_status_offset);
      push(DoMaintIdle);
      push_read(maint_status_offset);
      push_write(maint_status_offset, 32'(maint_done_mask));
      push_read(maint_status_offset);
    end

    // every slice done in the same cycle, after the shortest walk
    push(DoWalks, 16'd2, 32'd2);
    push_write(maint_ctrl_offset, maint_ctrl(maint_op_clean, 1, 0, 1));
    repeat (3) push(DoIdle);
    push_read(maint_status_offset);

    // the refusal interrupt, its enable and its clear
    push_write(maint_irq_en_offset, 32'(maint_irq_refused_mask));
    push_write(maint_ctrl_offset, maint_ctrl(0, 0, 0, 1));
    push_write(maint_irq_en_offset, 32'h0);
    push_write(maint_irq_en_offset, 32'(maint_irq_refused_mask | maint_irq_done_mask));
    push_write(maint_status_offset, 32'(maint_refused_mask), 4'b1110);
    push_write(maint_status_offset, 32'(maint_refused_mask | maint_done_mask));

    // random maintenance traffic with long and short walks, and error events
    push(DoWalks, 16'd2, 32'd30);
    push_events(10);
    push_maint_traffic(3000);
    push(DoWalks, 16'd2, 32'd5);
    push_maint_traffic(2000);
    push_events(0);
    push(DoMaintIdle);
    push(DoWalks, 16'd2, 32'd60);

    // reset during an operation
    push_range(64'h10, 64'h20);
    push(DoWalks, 16'd100, 32'd200);
    push_write(maint_ctrl_offset, maint_ctrl(maint_op_clean, 0, 0, 1));
    repeat (20) push(DoIdle);
    push(DoReset);
    push_all_maint();
    push(DoWalks, 16'd2, 32'd60);

    // reset in the middle of traffic and of a transfer, then an access at once
    push_events(40);
    repeat (20) push(DoIdle);
    push_write(ctrl_offset, $urandom());
    push_stats(1, 50);
    push(DoReset, 16'd1);
    push_events(0);
    push_stats(0, 0);
    push_all_registers();
    push_events(20);
    push_stats(1, 30);
    push_register_traffic(1000);
    push_read(id_offset);

    run_ops();

    // the maintenance phases reached what they were written for
    checks++;
    if (cov_refusals[reason_busy] == 0 || cov_refusals[reason_bad_op] == 0 ||
        cov_refusals[reason_bad_range] == 0 || cov_refusals[reason_bad_part] == 0 ||
        cov_starts < 10 || cov_starts_with_fields == 0 || cov_finishes < 10 ||
        cov_finishes_spread == 0) begin
      fail($sformatf("maintenance: refusals %p, %0d starts (%0d with fields), %0d ends (%0d apart)",
                     cov_refusals, cov_starts, cov_starts_with_fields, cov_finishes,
                     cov_finishes_spread));
    end

    // The adversary must fill an accumulator to half its range, a case the
    // top-level traffic does not reach.
    checks++;
    if (largest_accumulator < 16) begin
      fail($sformatf("largest accumulator %0d, below half of its range", largest_accumulator));
    end

    $display("ia_cfg: %0d cycles, %0d checks, %0d errors, largest accumulator %0d", cycle_count,
             checks, errors, largest_accumulator);
    $display("ia_cfg: maintenance refusals %p, %0d starts (%0d with fields), %0d ends", cov_refusals,
             cov_starts, cov_starts_with_fields, cov_finishes);
    if (errors == 0 && checks > 10000) begin
      $display("TEST PASSED");
    end else begin
      $error("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "TEST FAILED: watchdog");
  end

endmodule
