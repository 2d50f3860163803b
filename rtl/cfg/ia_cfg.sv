// APB4 register block: tables, quotas, scrub control, error log, counters and the interrupt.
module ia_cfg
  import ia_llc_pkg::*;
#(
    parameter int unsigned PaWidth = FullPaWidth
) (
    input logic clk_i,
    input logic rst_ni,

    // APB4
    input  logic        apb_psel_i,
    input  logic        apb_penable_i,
    input  logic        apb_pwrite_i,
    input  logic [15:0] apb_paddr_i,
    input  logic [31:0] apb_pwdata_i,
    input  logic [ 3:0] apb_pstrb_i,
    input  logic [ 2:0] apb_pprot_i,
    output logic        apb_pready_o,
    output logic [31:0] apb_prdata_o,
    output logic        apb_pslverr_o,

    // slices
    input  logic        [NumSlices-1:0]                      init_done_i,
    output logic        [NumQueues-1:0][       PartBits-1:0] part_table_o,
    output logic        [NumAgents-1:0][       PartBits-1:0] agent_part_o,
    output slice_cfg_t                                       slice_cfg_o,
    output quota_t      [ NumParts-1:0]                      quota_min_o,
    output quota_t      [ NumParts-1:0]                      quota_max_o,
    input  occ_count_t  [NumSlices-1:0][       NumParts-1:0] occ_i,
    input  logic        [NumSlices-1:0]                      occ_approx_i,
    input  err_event_t  [NumSlices-1:0][SliceErrSources-1:0] err_i,
    input  slice_stat_t [NumSlices-1:0]                      stat_i,
    input  logic        [NumSlices-1:0]                      maint_done_i,

    // block-level error sources
    input err_event_t err_host_i,
    input err_event_t err_fe_i,

    output logic irq_o
);

  `include "ia_assert.svh"

  // REGISTER MAP
  // Byte offsets. The low two address bits are ignored.
  localparam logic [15:0] IdOffset = 16'h0000;
  localparam logic [15:0] VersionOffset = 16'h0004;
  localparam logic [15:0] StatusOffset = 16'h0008;
  localparam logic [15:0] CtrlOffset = 16'h0010;
  localparam logic [15:0] ErrsetClearOffset = 16'h0014;
  localparam logic [15:0] ErrStatusOffset = 16'h0100;
  localparam logic [15:0] ErrIrqEnOffset = 16'h0104;
  localparam logic [15:0] ErrCaptureOffset = 16'h0108;
  localparam logic [15:0] ErrAddrLoOffset = 16'h010C;
  localparam logic [15:0] ErrAddrHiOffset = 16'h0110;
  localparam logic [15:0] ErrCountBase = 16'h0140;  // one word per error kind
  localparam logic [15:0] AgentPartBase = 16'h0200;
  localparam logic [15:0] OccBase = 16'h0300;
  localparam logic [15:0] QuotaMinBase = 16'h0400;
  localparam logic [15:0] QuotaMaxBase = 16'h0480;
  localparam logic [15:0] MaintBase = 16'h0600;  // 512-byte window
  localparam logic [15:0] CountBase = 16'h0800;  // 256 bytes per counter kind
  localparam logic [15:0] CountClearOffset = 16'h0D00;
  localparam logic [15:0] QueuePartBase = 16'h1000;

  localparam logic [31:0] IdValue = 32'h4941_4C43;  // "IALC"
  localparam logic [31:0] VersionValue = 32'h0000_0102;  // 1.2

  // field positions
  localparam int unsigned StatusApproxBit = 8;
  localparam int unsigned CtrlIntervalLsb = 16;
  localparam int unsigned CaptureKindLsb = 0;
  localparam int unsigned CaptureSliceLsb = 4;
  localparam int unsigned CaptureSourceLsb = 6;
  localparam int unsigned CaptureSetLsb = 8;
  localparam int unsigned CaptureWayLsb = 20;
  localparam int unsigned CaptureUnitLsb = 24;
  localparam int unsigned CaptureValidBit = 31;
  localparam int unsigned AddrLoLineBits = 32 - LineOffsetBits;

  localparam logic [15:0] ScrubIntervalReset = 16'd1024;
  localparam quota_t QuotaMaxReset = quota_t'(131072);  // whole cache, so unconstrained
  localparam int unsigned SourceBits = $clog2(SliceErrSources);
  localparam int unsigned NumCounters = 5;
  localparam int unsigned CounterKindBits = $clog2(NumCounters);
  localparam int unsigned CounterBits = 48;
  localparam int unsigned OccSumBits = $bits(occ_count_t) + SliceBits;

  typedef logic [NumErrKinds-1:0] kind_mask_t;

  // Uncorrectable tag, data and buffer errors, memory write errors, orphan
  // writebacks and host protocol errors interrupt out of reset.
  localparam kind_mask_t IrqEnReset = kind_mask_t'(
      (1 << ErrTagUncorr) | (1 << ErrDataUncorr) | (1 << ErrMemWrite) | (1 << ErrOrphanWb) |
      (1 << ErrHostProto) | (1 << ErrBufUncorr));

  // APB DECODE
  logic pready_q;
  logic setup;
  logic access;
  logic write_access;
  logic capture_clear;
  kind_mask_t status_clear;
  kind_mask_t count_clear;
  quota_t quota_mask;
  logic [NumErrKinds-1:0] write_mask;
  logic [15:0] word_addr;
  logic hit_queue;
  logic hit_agent;
  logic hit_occ;
  logic hit_count;
  logic hit_quota_min;
  logic hit_quota_max;
  logic hit_counter;
  logic hit_maint;
  logic counter_high;
  logic counter_read;
  logic counter_wait_q;
  logic counter_done;
  logic [CounterBits-1:0] counter_value;
  logic [CounterBits-33:0] counter_high_q;  // high bits of the last low read
  logic counter_clear;
  logic [QueueBits-1:0] queue_index;
  logic [AgentBits-1:0] agent_index;
  logic [PartBits-1:0] occ_index;
  logic [PartBits-1:0] quota_index;
  logic [3:0] count_index;
  logic [CounterKindBits-1:0] counter_kind;
  part_t counter_part;
  logic mapped;
  logic read_only;
  logic [31:0] read_data;
  logic [31:0] maint_read_data;
  logic maint_mapped;
  logic maint_irq;
  logic [31:0] prdata_q;
  logic pslverr_q;

  // REGISTERS
  logic [NumQueues-1:0][PartBits-1:0] part_table_q;
  logic [NumAgents-1:0][PartBits-1:0] agent_part_q;
  quota_t [NumParts-1:0] quota_min_q;
  quota_t [NumParts-1:0] quota_max_q;
  logic scrub_enable_q;
  logic [15:0] scrub_interval_q;
  logic errset_clear_q;
  logic [NumErrKinds-1:1] irq_enable_q;  // kind 0 is no error

  // ERROR LOG
  kind_mask_t err_status;
  logic [NumErrKinds-1:0][15:0] err_count;
  logic capture_valid;
  err_capture_t capture;

  logic [OccSumBits-1:0] occ_sum;
  logic unused_pprot;

  // Protection attributes are accepted and ignored.
  assign unused_pprot = ^apb_pprot_i;

  // PREADY stays low in reset and for one cycle after it, so a transfer
  // that started during reset is decoded again before it completes. A
  // counter read also holds it low until the counter RAM has answered.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pready_q <= 1'b0;
    end else begin
      pready_q <= 1'b1;
    end
  end

  assign setup = apb_psel_i && (!apb_penable_i || !pready_q);
  assign access = apb_psel_i && apb_penable_i && apb_pready_o;
  assign word_addr = {apb_paddr_i[15:2], 2'b00};
  assign quota_mask = quota_t'({{8{apb_pstrb_i[2]}}, {8{apb_pstrb_i[1]}}, {8{apb_pstrb_i[0]}}});
  assign write_mask = NumErrKinds'({{8{apb_pstrb_i[1]}}, {7{apb_pstrb_i[0]}}, 1'b0});  // kinds only

  // Table windows
  assign hit_queue = (word_addr[15:10] == QueuePartBase[15:10]);
  assign hit_agent = (word_addr[15:5] == AgentPartBase[15:5]);
  assign hit_occ = (word_addr[15:7] == OccBase[15:7]);
  assign queue_index = word_addr[2+:QueueBits];
  assign agent_index = word_addr[2+:AgentBits];
  assign occ_index = word_addr[2+:PartBits];
  assign hit_quota_min = (word_addr[15:7] == QuotaMinBase[15:7]);
  assign hit_quota_max = (word_addr[15:7] == QuotaMaxBase[15:7]);
  assign hit_maint = (word_addr[15:9] == MaintBase[15:9]);
  assign quota_index = word_addr[2+:PartBits];
  assign count_index = word_addr[5:2];
  assign hit_count   = (word_addr[15:6] == ErrCountBase[15:6]) && (count_index != 4'(ErrNone)) &&
                       (count_index < 4'(NumErrKinds));

  // Counter window: kind in bits 10:8, partition in bits 7:3, high word at bit 2
  assign counter_kind = word_addr[8+:CounterKindBits];
  assign counter_part = word_addr[3+:PartBits];
  assign counter_high = word_addr[2];
  assign hit_counter  = (word_addr[15:11] == CountBase[15:11]) &&
                        (word_addr[10:8] < 3'(NumCounters));

  // OCCUPANCY SUM
  always_comb begin
    occ_sum = '0;
    for (int unsigned slice = 0; slice < NumSlices; slice++) begin
      occ_sum += OccSumBits'(occ_i[slice][occ_index]);
    end
  end

  // READ MUX
  // Read data and the error response are chosen in the setup phase and
  // registered, so the access phase drives both straight from flops.
  always_comb begin
    read_data = '0;
    mapped    = 1'b1;
    read_only = 1'b0;
    if (hit_queue) begin
      read_data[PartBits-1:0] = part_table_q[queue_index];
    end else if (hit_agent) begin
      read_data[PartBits-1:0] = agent_part_q[agent_index];
    end else if (hit_occ) begin
      read_data[OccSumBits-1:0] = occ_sum;
      read_only = 1'b1;
    end else if (hit_quota_min) begin
      read_data[QuotaBits-1:0] = quota_min_q[quota_index];
    end else if (hit_quota_max) begin
      read_data[QuotaBits-1:0] = quota_max_q[quota_index];
    end else if (hit_maint) begin
      read_data = maint_read_data;
      mapped    = maint_mapped;
    end else if (hit_counter) begin
      if (counter_high) read_data[CounterBits-33:0] = counter_high_q;
      read_only = 1'b1;
    end else if (hit_count) begin
      for (int unsigned kind = 0; kind < NumErrKinds; kind++) begin
        if (count_index == 4'(kind)) read_data[15:0] = err_count[kind];
      end
    end else begin
      case (word_addr)
        IdOffset: begin
          read_data = IdValue;
          read_only = 1'b1;
        end
        VersionOffset: begin
          read_data = VersionValue;
          read_only = 1'b1;
        end
        StatusOffset: begin
          read_data[NumSlices-1:0] = init_done_i;
          read_data[StatusApproxBit] = |occ_approx_i;
          read_only = 1'b1;
        end
        CtrlOffset: begin
          read_data[0] = scrub_enable_q;
          read_data[CtrlIntervalLsb+:16] = scrub_interval_q;
        end
        ErrsetClearOffset: begin
          read_data = '0;
        end
        ErrStatusOffset: begin
          read_data[NumErrKinds-1:0] = err_status;
        end
        ErrIrqEnOffset: begin
          read_data[NumErrKinds-1:1] = irq_enable_q;
        end
        ErrCaptureOffset: begin
          if (capture_valid) begin
            read_data[CaptureKindLsb+:4]            = capture.kind;
            read_data[CaptureSliceLsb+:SliceBits]   = capture.slice;
            read_data[CaptureSourceLsb+:SourceBits] = capture.source;
            read_data[CaptureSetLsb+:MaxSetBits]    = capture.set;
            read_data[CaptureWayLsb+:WayBits]       = capture.way;
            read_data[CaptureUnitLsb+:2]            = capture.unit;
            read_data[CaptureValidBit]              = 1'b1;
          end
        end
        ErrAddrLoOffset: begin
          if (capture_valid) begin
            read_data = {capture.line[AddrLoLineBits-1:0], {LineOffsetBits{1'b0}}};
          end
          read_only = 1'b1;
        end
        ErrAddrHiOffset: begin
          if (capture_valid) begin
            read_data[LaWidth-AddrLoLineBits-1:0] = capture.line[LaWidth-1:AddrLoLineBits];
          end
          read_only = 1'b1;
        end
        CountClearOffset: begin
          read_data = '0;
        end
        default: begin
          mapped = 1'b0;
        end
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prdata_q  <= '0;
      pslverr_q <= 1'b0;
    end else if (setup) begin
      prdata_q  <= apb_pwrite_i ? '0 : read_data;
      pslverr_q <= !mapped || (apb_pwrite_i && read_only);
    end else if (counter_done) begin
      prdata_q <= counter_value[31:0];
    end
  end

  // COUNTER READS
  // The low word of a counter is read from the counter RAM, which answers
  // one or more cycles after the setup phase. The high word is taken from
  // the same value, so two reads give one consistent 48-bit count.
  assign counter_read = setup && !apb_pwrite_i && hit_counter && !counter_high;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      counter_wait_q <= 1'b0;
      counter_high_q <= '0;
    end else begin
      if (counter_read) begin
        counter_wait_q <= 1'b1;
      end else if (counter_done) begin
        counter_wait_q <= 1'b0;
      end
      if (counter_done) counter_high_q <= counter_value[CounterBits-1:32];
    end
  end

  assign counter_clear = write_access && (word_addr == CountClearOffset) && apb_pstrb_i[0] &&
                         apb_pwdata_i[0];

  ia_cfg_counters u_counters (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .stat_i      (stat_i),
      .clear_i     (counter_clear),
      .read_valid_i(counter_read),
      .read_part_i (counter_part),
      .read_kind_i (counter_kind),
      .read_done_o (counter_done),
      .read_value_o(counter_value)
  );

  assign apb_pready_o = pready_q && !counter_wait_q;
  assign apb_prdata_o = prdata_q;
  assign apb_pslverr_o = access && pslverr_q;

  // A write that is answered with an error changes nothing.
  assign write_access = access && apb_pwrite_i && !pslverr_q;
  assign capture_clear = write_access && (word_addr == ErrCaptureOffset) && apb_pstrb_i[3] &&
                         apb_pwdata_i[CaptureValidBit];
  assign status_clear = (write_access && (word_addr == ErrStatusOffset)) ?
                        (apb_pwdata_i[NumErrKinds-1:0] & write_mask) : '0;

  always_comb begin
    count_clear = '0;
    for (int unsigned kind = 0; kind < NumErrKinds; kind++) begin
      if (write_access && hit_count && count_index == 4'(kind) && apb_pstrb_i[1:0] != '0) begin
        count_clear[kind] = 1'b1;
      end
    end
  end

  // TABLES
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned queue = 0; queue < NumQueues; queue++) begin
        part_table_q[queue] <= PartBits'(queue);
      end
      agent_part_q <= '0;
    end else if (write_access && apb_pstrb_i[0]) begin
      if (hit_queue) part_table_q[queue_index] <= apb_pwdata_i[PartBits-1:0];
      if (hit_agent) agent_part_q[agent_index] <= apb_pwdata_i[PartBits-1:0];
    end
  end

  // QUOTAS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quota_min_q <= '0;
      quota_max_q <= {NumParts{QuotaMaxReset}};
    end else if (write_access) begin
      if (hit_quota_min) begin
        quota_min_q[quota_index] <= (quota_min_q[quota_index] & ~quota_mask) |
                                    (quota_t'(apb_pwdata_i) & quota_mask);
      end
      if (hit_quota_max) begin
        quota_max_q[quota_index] <= (quota_max_q[quota_index] & ~quota_mask) |
                                    (quota_t'(apb_pwdata_i) & quota_mask);
      end
    end
  end

  // CONTROL
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_enable_q   <= 1'b1;
      scrub_interval_q <= ScrubIntervalReset;
      irq_enable_q     <= IrqEnReset[NumErrKinds-1:1];
      errset_clear_q   <= 1'b0;
    end else begin
      errset_clear_q <= write_access && (word_addr == ErrsetClearOffset) && apb_pstrb_i[0] &&
                        apb_pwdata_i[0];
      if (write_access && (word_addr == CtrlOffset)) begin
        if (apb_pstrb_i[0]) scrub_enable_q <= apb_pwdata_i[0];
        if (apb_pstrb_i[2]) scrub_interval_q[7:0] <= apb_pwdata_i[CtrlIntervalLsb+:8];
        if (apb_pstrb_i[3]) scrub_interval_q[15:8] <= apb_pwdata_i[CtrlIntervalLsb+8+:8];
      end
      if (write_access && (word_addr == ErrIrqEnOffset)) begin
        irq_enable_q <= (irq_enable_q & ~write_mask[NumErrKinds-1:1]) |
                        (apb_pwdata_i[NumErrKinds-1:1] & write_mask[NumErrKinds-1:1]);
      end
    end
  end

  assign slice_cfg_o.scrub_enable   = scrub_enable_q;
  assign slice_cfg_o.scrub_interval = scrub_interval_q;
  assign slice_cfg_o.errset_clear   = errset_clear_q;
  assign part_table_o               = part_table_q;
  assign agent_part_o               = agent_part_q;
  assign quota_min_o                = quota_min_q;
  assign quota_max_o                = quota_max_q;

  // ERROR LOG
  ia_cfg_errlog u_errlog (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .err_i          (err_i),
      .err_host_i     (err_host_i),
      .err_fe_i       (err_fe_i),
      .status_clear_i (status_clear),
      .count_clear_i  (count_clear),
      .capture_clear_i(capture_clear),
      .status_o       (err_status),
      .count_o        (err_count),
      .capture_valid_o(capture_valid),
      .capture_o      (capture)
  );

  // MAINTENANCE
  ia_cfg_maint #(
      .PaWidth(PaWidth)
  ) u_maint (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .select_i   (hit_maint),
      .index_i    (word_addr[8:2]),
      .write_i    (write_access),
      .wdata_i    (apb_pwdata_i),
      .strobe_i   (apb_pstrb_i),
      .mapped_o   (maint_mapped),
      .read_data_o(maint_read_data),
      .start_o    (slice_cfg_o.maint_start),
      .cmd_o      (slice_cfg_o.maint),
      .done_i     (maint_done_i),
      .irq_o      (maint_irq)
  );

  assign irq_o = |(err_status[NumErrKinds-1:1] & irq_enable_q) || maint_irq;

  // ASSERTIONS
  `IA_ASSERT(AccessAfterSetup, access |-> $past(setup) || $past(counter_wait_q))
  `IA_ASSERT(AccessFollowsSetup, setup |=> apb_psel_i && apb_penable_i && $stable(apb_paddr_i)
                                 && $stable(apb_pwrite_i) && $stable(apb_pwdata_i) && $stable
                                 (apb_pstrb_i))
  `IA_ASSERT(HeldWhileWaiting, counter_wait_q |-> apb_psel_i && apb_penable_i && !apb_pwrite_i)
  `IA_ASSERT_KNOWN(PselKnown, apb_psel_i)
  `IA_ASSERT(AccessKnown, apb_psel_i |-> !$isunknown({apb_penable_i, apb_pwrite_i, apb_paddr_i}))
  `IA_ASSERT(CounterAnswerWhileWaiting, counter_done |-> counter_wait_q)

  `IA_COVER(ErrorResponse, access && pslverr_q)
  `IA_COVER(CounterReadWaits, counter_wait_q && $past(counter_wait_q))
  `IA_COVER(CounterClear, counter_clear)

endmodule
