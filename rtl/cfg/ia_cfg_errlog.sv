// Error log: status bits, saturating counts and the first-error capture.
module ia_cfg_errlog
  import ia_llc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // sources
    input err_event_t [NumSlices-1:0][SliceErrSources-1:0] err_i,
    input err_event_t                                      err_host_i,
    input err_event_t                                      err_fe_i,

    // register writes
    input logic [NumErrKinds-1:0] status_clear_i,
    input logic [NumErrKinds-1:0] count_clear_i,
    input logic                   capture_clear_i,

    // register state
    output logic         [NumErrKinds-1:0]       status_o,
    output logic         [NumErrKinds-1:0][15:0] count_o,
    output logic                                 capture_valid_o,
    output err_capture_t                         capture_o
);

  `include "ia_assert.svh"

  localparam int unsigned SourceBits = $clog2(SliceErrSources);
  localparam int unsigned NumBlockSources = 2;

  typedef logic [NumErrKinds-1:0] kind_mask_t;

  // KINDS AND BATCHES OF EACH SOURCE
  // A source reports only its own kinds, in batches no larger than its own
  // limit, so each kind's count of a cycle has a known bound.
  localparam kind_mask_t TagKinds = kind_mask_t'((1 << ErrTagCorr) | (1 << ErrTagUncorr) |
                                                 (1 << ErrErrsetFull));
  localparam kind_mask_t DataKinds = kind_mask_t'((1 << ErrDataCorr) | (1 << ErrDataUncorr) |
                                                  (1 << ErrBufCorr) | (1 << ErrBufUncorr));
  localparam kind_mask_t MemKinds = kind_mask_t'((1 << ErrMemRead) | (1 << ErrMemWrite) |
                                                 (1 << ErrBufCorr) | (1 << ErrBufUncorr));
  localparam kind_mask_t HostDirKinds = kind_mask_t'((1 << ErrOrphanWb) | (1 << ErrHostProto));
  localparam kind_mask_t HostPortKinds = kind_mask_t'(1 << ErrHostProto);
  localparam kind_mask_t FeKinds = kind_mask_t'((1 << ErrBufCorr) | (1 << ErrBufUncorr));

  function automatic kind_mask_t slice_kinds(int unsigned source);
    case (source)
      0:       return TagKinds;
      1:       return DataKinds;
      2:       return MemKinds;
      default: return HostDirKinds;
    endcase
  endfunction

  function automatic int unsigned slice_batch(int unsigned source);
    case (source)
      0:       return ErrBatchTag;
      1:       return ErrBatchData;
      2:       return ErrBatchMem;
      default: return ErrBatchHost;
    endcase
  endfunction

  function automatic kind_mask_t block_kinds(int unsigned block);
    return (block == 0) ? HostPortKinds : FeKinds;
  endfunction

  function automatic int unsigned block_batch(int unsigned block);
    return (block == 0) ? ErrBatchHostPort : ErrBatchFe;
  endfunction

  // most events of one kind in a cycle
  function automatic int unsigned kind_max(int unsigned kind);
    int unsigned total;
    total = 0;
    for (int unsigned source = 0; source < SliceErrSources; source++) begin
      if (((slice_kinds(source) >> kind) & kind_mask_t'(1)) != '0) begin
        total += NumSlices * slice_batch(source);
      end
    end
    for (int unsigned block = 0; block < NumBlockSources; block++) begin
      if (((block_kinds(block) >> kind) & kind_mask_t'(1)) != '0) total += block_batch(block);
    end
    return total;
  endfunction

  function automatic int unsigned all_kinds_max();
    int unsigned most;
    most = 0;
    for (int unsigned kind = 0; kind < NumErrKinds; kind++) begin
      if (kind_max(kind) > most) most = kind_max(kind);
    end
    return most;
  endfunction

  localparam int unsigned EventCountBits = $clog2(all_kinds_max() + 1);

  typedef logic [EventCountBits-1:0] event_count_t;

  // events of one report that its source may send
  function automatic event_count_t batch_size(logic [ErrMoreBits-1:0] more, int unsigned batch);
    return (event_count_t'(more) & event_count_t'(batch - 1)) + 1'b1;
  endfunction

  // EVENT STAGE
  event_count_t [  NumErrKinds-1:0] kind_events;
  event_count_t [  NumErrKinds-1:0] kind_events_q;
  logic                             first_valid;
  logic                             first_valid_q;
  err_capture_t                     first_event;
  err_capture_t                     first_event_q;
  err_event_t   [NumBlockSources-1:0] block_err;
  err_unit_e    [NumBlockSources-1:0] block_unit;

  // LOG
  kind_mask_t                       err_status_q;
  kind_mask_t                       err_status_d;
  logic         [  NumErrKinds-1:0][15:0] err_count_q;
  logic         [  NumErrKinds-1:0][15:0] err_count_d;
  logic                             capture_valid_q;
  logic                             capture_valid_d;
  err_capture_t                     capture_q;
  err_capture_t                     capture_d;

  // Block sources rank after every slice source, the host port first.
  assign block_err[0]  = err_host_i;
  assign block_err[1]  = err_fe_i;
  assign block_unit[0] = ErrUnitHost;
  assign block_unit[1] = ErrUnitFe;

  // EVENT STAGE
  // Every event of the cycle is counted, a batch as all of its events. The
  // capture takes the lowest slice, then the lowest source, then the host
  // port and the front end. A kind that its source does not report is
  // dropped.
  always_comb begin
    kind_events = '0;
    first_valid = 1'b0;
    first_event = '0;
    for (int signed block = NumBlockSources - 1; block >= 0; block--) begin
      if (block_err[block].valid) begin
        for (int unsigned kind = 1; kind < NumErrKinds; kind++) begin
          if (block_kinds(block)[kind] && (block_err[block].kind == err_kind_e'(kind))) begin
            kind_events[kind] += batch_size(block_err[block].more, block_batch(block));
            first_valid      = 1'b1;
            first_event      = '0;
            first_event.kind = block_err[block].kind;
            first_event.unit = block_unit[block];
            first_event.line = block_err[block].line;
            first_event.set  = block_err[block].set;
            first_event.way  = block_err[block].way;
          end
        end
      end
    end
    for (int signed slice = NumSlices - 1; slice >= 0; slice--) begin
      for (int signed source = SliceErrSources - 1; source >= 0; source--) begin
        if (err_i[slice][source].valid) begin
          for (int unsigned kind = 1; kind < NumErrKinds; kind++) begin
            if (slice_kinds(source)[kind] && (err_i[slice][source].kind == err_kind_e'(kind))) begin
              kind_events[kind] += batch_size(err_i[slice][source].more, slice_batch(source));
              first_valid        = 1'b1;
              first_event.kind   = err_i[slice][source].kind;
              first_event.unit   = ErrUnitSlice;
              first_event.slice  = SliceBits'(slice);
              first_event.source = SourceBits'(source);
              first_event.line   = err_i[slice][source].line;
              first_event.set    = err_i[slice][source].set;
              first_event.way    = err_i[slice][source].way;
            end
          end
        end
      end
    end
  end

  // Each kind's count is held in as few bits as its bound needs.
  for (genvar kind = 0; kind < NumErrKinds; kind++) begin : gen_stage
    localparam int unsigned Width = (kind_max(kind) == 0) ? 1 : $clog2(kind_max(kind) + 1);

    logic [Width-1:0] events_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        events_q <= '0;
      end else begin
        events_q <= Width'(kind_events[kind]);
      end
    end

    assign kind_events_q[kind] = event_count_t'(events_q);

    `IA_ASSERT(StageCountFits, kind_events[kind] <= event_count_t'(kind_max(kind)))
  end

  // Every counted event adds at least one to its kind, so a captured event
  // is staged exactly when some count is.
  assign first_valid_q = (kind_events_q != '0);

  // The staged event needs no reset because first_valid_q qualifies it.
  always_ff @(posedge clk_i) begin
    if (first_valid) first_event_q <= first_event;
  end

  // LOG
  // A new event wins over a clear of the same cycle: its status bit stays
  // set, its count restarts from the events of that cycle, and it is captured.
  always_comb begin
    err_status_d    = err_status_q & ~status_clear_i;
    err_count_d     = err_count_q;
    capture_valid_d = capture_valid_q && !capture_clear_i;
    capture_d       = capture_q;

    for (int unsigned kind = 0; kind < NumErrKinds; kind++) begin
      if (count_clear_i[kind]) err_count_d[kind] = '0;
    end

    for (int unsigned kind = 0; kind < NumErrKinds; kind++) begin
      if (kind_events_q[kind] != '0) begin
        err_status_d[kind] = 1'b1;
        if (17'(err_count_d[kind]) + 17'(kind_events_q[kind]) > 17'hFFFF) begin
          err_count_d[kind] = '1;
        end else begin
          err_count_d[kind] = err_count_d[kind] + 16'(kind_events_q[kind]);
        end
      end
    end

    if (first_valid_q && !capture_valid_d) begin
      capture_valid_d = 1'b1;
      capture_d       = first_event_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_status_q    <= '0;
      err_count_q     <= '0;
      capture_valid_q <= 1'b0;
    end else begin
      err_status_q    <= err_status_d;
      err_count_q     <= err_count_d;
      capture_valid_q <= capture_valid_d;
    end
  end

  // Captured fields read as zero without the valid bit, so they need no reset.
  always_ff @(posedge clk_i) begin
    capture_q <= capture_d;
  end

  assign status_o        = err_status_q;
  assign count_o         = err_count_q;
  assign capture_valid_o = capture_valid_q;
  assign capture_o       = capture_q;

  // ASSERTIONS
  `IA_ASSERT(CaptureHeld, capture_valid_q && !capture_clear_i |=> capture_valid_q)
  `IA_ASSERT(CaptureFrozen, capture_valid_q && !capture_clear_i |=> $stable(capture_q))

  `IA_COVER(CaptureClearMeetsEvent, capture_clear_i && first_valid_q)
  `IA_COVER(StatusClearMeetsEvent, status_clear_i != '0 && kind_events_q != '0)
  `IA_COVER(HostCaptured, capture_valid_q && capture_q.unit == ErrUnitHost)
  `IA_COVER(FrontEndCaptured, capture_valid_q && capture_q.unit == ErrUnitFe)

  for (genvar kind = 1; kind < NumErrKinds; kind++) begin : gen_kind_cover
    `IA_COVER(SeveralInOneCycle, kind_events_q[kind] > EventCountBits'(1))
  end

`ifndef SYNTHESIS
  logic any_saturated;

  always_comb begin
    any_saturated = 1'b0;
    for (int unsigned kind = 0; kind < NumErrKinds; kind++) begin
      if (err_count_q[kind] == '1) any_saturated = 1'b1;
    end
  end

  `IA_COVER(CountSaturated, any_saturated)
`endif

  for (genvar slice = 0; slice < NumSlices; slice++) begin : gen_event_check
    for (genvar source = 0; source < SliceErrSources; source++) begin : gen_source
      `IA_ASSERT(EventKindOfSource,
                 err_i[slice][source].valid |->
                 int'(err_i[slice][source].kind) < NumErrKinds &&
                 slice_kinds(source)[err_i[slice][source].kind])
      `IA_ASSERT(BatchOfSource,
                 err_i[slice][source].valid |-> int'(err_i[slice][source].more) < slice_batch(source))
    end
  end

  for (genvar block = 0; block < NumBlockSources; block++) begin : gen_block_check
    `IA_ASSERT(EventKindOfSource,
               block_err[block].valid |->
               int'(block_err[block].kind) < NumErrKinds && block_kinds(block)[block_err[block].kind])
    `IA_ASSERT(BatchOfSource, block_err[block].valid |-> int'(block_err[block].more) < block_batch(block))
  end

endmodule
