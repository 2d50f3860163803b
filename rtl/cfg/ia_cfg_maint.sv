// Maintenance registers and the sequencer that runs one operation at a time in all four slices.
module ia_cfg_maint
  import ia_llc_pkg::*;
#(
    parameter  int unsigned PaWidth   = FullPaWidth,
    localparam int unsigned IndexBits = 7
) (
    input logic clk_i,
    input logic rst_ni,

    // register port
    input  logic                 select_i,    // address in the maintenance window
    input  logic [IndexBits-1:0] index_i,     // word within the window
    input  logic                 write_i,     // access phase of a write that is not refused
    input  logic [         31:0] wdata_i,
    input  logic [          3:0] strobe_i,
    output logic                 mapped_o,
    output logic [         31:0] read_data_o,

    // slices
    output logic                       start_o,
    output maint_cmd_t                 cmd_o,
    input  logic       [NumSlices-1:0] done_i,

    output logic irq_o
);

  `include "ia_assert.svh"

  // REGISTER MAP
  localparam logic [IndexBits-1:0] CtrlIndex = 7'd0;
  localparam logic [IndexBits-1:0] FirstLoIndex = 7'd1;
  localparam logic [IndexBits-1:0] FirstHiIndex = 7'd2;
  localparam logic [IndexBits-1:0] LastLoIndex = 7'd3;
  localparam logic [IndexBits-1:0] LastHiIndex = 7'd4;
  localparam logic [IndexBits-1:0] StatusIndex = 7'd5;
  localparam logic [IndexBits-1:0] IrqEnIndex = 7'd6;

  // field positions
  localparam int unsigned OpLsb = 0;
  localparam int unsigned ByPartBit = 4;
  localparam int unsigned PartLsb = 8;
  localparam int unsigned PartFieldBits = 8;
  localparam int unsigned StartBit = 31;
  localparam int unsigned BusyBit = 0;
  localparam int unsigned DoneBit = 1;
  localparam int unsigned RefusedBit = 2;
  localparam int unsigned ReasonLsb = 4;
  localparam int unsigned LoLineBits = 32 - LineOffsetBits;  // line bits in a LO register
  localparam int unsigned HiLineBits = LaWidth - LoLineBits;

  // Line address bits at PaWidth and above are taken as zero.
  localparam int unsigned ScopeBits = PaWidth - LineOffsetBits;
  localparam la_t ScopeMask = la_t'((64'd1 << ScopeBits) - 64'd1);

  typedef enum logic [2:0] {
    ReasonNone     = 3'd0,
    ReasonBusy     = 3'd1,
    ReasonBadOp    = 3'd2,
    ReasonBadRange = 3'd3,
    ReasonBadPart  = 3'd4
  } reason_e;

  typedef logic [PartFieldBits-1:0] part_field_t;

  // REGISTERS
  maint_op_e                   op_q;
  logic                        by_part_q;
  part_field_t                 part_q;
  la_t                         first_q;
  la_t                         last_q;
  logic                        done_q;
  logic                        refused_q;
  reason_e                     reason_q;
  logic                        irq_done_en_q;
  logic                        irq_refused_en_q;

  // SEQUENCER
  logic                        busy_q;
  logic                        start_q;
  maint_cmd_t                  cmd_q;
  logic        [NumSlices-1:0] slice_done_q;  // slices that reported since the start

  logic                        ctrl_write;
  logic                        status_write;
  logic                        start_request;
  maint_op_e                   op_new;
  logic                        by_part_new;
  part_field_t                 part_new;
  la_t                         first_scope;
  la_t                         last_scope;
  reason_e                     reason;
  logic                        accept;
  logic                        refuse;
  logic                        finish;

  // REGISTER WRITES
  assign ctrl_write    = write_i && select_i && (index_i == CtrlIndex);
  assign status_write  = write_i && select_i && (index_i == StatusIndex) && strobe_i[0];
  assign start_request = ctrl_write && strobe_i[3] && wdata_i[StartBit];

  // A start takes the fields as they stand after its own write.
  assign op_new        = (ctrl_write && strobe_i[0]) ? maint_op_e'(wdata_i[OpLsb+:2]) : op_q;
  assign by_part_new   = (ctrl_write && strobe_i[0]) ? wdata_i[ByPartBit] : by_part_q;
  assign part_new      = (ctrl_write && strobe_i[1]) ? wdata_i[PartLsb+:PartFieldBits] : part_q;

  // Bits 31:6 of a LO register, byte by byte.
  logic [LoLineBits-1:0] lo_mask;
  assign lo_mask = {{8{strobe_i[3]}}, {8{strobe_i[2]}}, {8{strobe_i[1]}}, {2{strobe_i[0]}}};

  function automatic logic [LoLineBits-1:0] merge_lo(logic [LoLineBits-1:0] old_value);
    return (old_value & ~lo_mask) | (wdata_i[31:LineOffsetBits] & lo_mask);
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_q             <= MaintNone;
      by_part_q        <= 1'b0;
      part_q           <= '0;
      first_q          <= '0;
      last_q           <= '0;
      irq_done_en_q    <= 1'b0;
      irq_refused_en_q <= 1'b0;
    end else if (write_i && select_i) begin
      case (index_i)
        CtrlIndex: begin
          op_q      <= op_new;
          by_part_q <= by_part_new;
          part_q    <= part_new;
        end
        FirstLoIndex: first_q[LoLineBits-1:0] <= merge_lo(first_q[LoLineBits-1:0]);
        FirstHiIndex: if (strobe_i[0]) first_q[LaWidth-1:LoLineBits] <= wdata_i[HiLineBits-1:0];
        LastLoIndex: last_q[LoLineBits-1:0] <= merge_lo(last_q[LoLineBits-1:0]);
        LastHiIndex: if (strobe_i[0]) last_q[LaWidth-1:LoLineBits] <= wdata_i[HiLineBits-1:0];
        IrqEnIndex: begin
          if (strobe_i[0]) begin
            irq_done_en_q    <= wdata_i[DoneBit];
            irq_refused_en_q <= wdata_i[RefusedBit];
          end
        end
        default: ;
      endcase
    end
  end

  // START CHECKS
  assign first_scope = first_q & ScopeMask;
  assign last_scope  = last_q & ScopeMask;

  always_comb begin
    if (busy_q) begin
      reason = ReasonBusy;
    end else if (op_new == MaintNone) begin
      reason = ReasonBadOp;
    end else if (!by_part_new && (last_scope < first_scope)) begin
      reason = ReasonBadRange;
    end else if (by_part_new && (part_new >= part_field_t'(NumParts))) begin
      reason = ReasonBadPart;
    end else begin
      reason = ReasonNone;
    end
  end

  assign accept = start_request && (reason == ReasonNone);
  assign refuse = start_request && (reason != ReasonNone);

  // SEQUENCE
  // The operation ends in the cycle the last slice reports, whatever the
  // order of the four reports.
  assign finish = busy_q && (&(slice_done_q | done_i));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q       <= 1'b0;
      start_q      <= 1'b0;
      cmd_q        <= '0;
      slice_done_q <= '0;
    end else begin
      start_q <= accept;
      if (accept) begin
        busy_q        <= 1'b1;
        cmd_q.op      <= op_new;
        cmd_q.by_part <= by_part_new;
        cmd_q.part    <= part_t'(part_new);
        cmd_q.first   <= first_scope;
        cmd_q.last    <= last_scope;
      end else if (finish) begin
        busy_q <= 1'b0;
      end
      if (accept || finish) begin
        slice_done_q <= '0;
      end else if (busy_q) begin
        slice_done_q <= slice_done_q | done_i;
      end
    end
  end

  // STATUS
  // A completion or a refusal wins over a clear in the same cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q    <= 1'b0;
      refused_q <= 1'b0;
      reason_q  <= ReasonNone;
    end else begin
      if (finish) begin
        done_q <= 1'b1;
      end else if (status_write && wdata_i[DoneBit]) begin
        done_q <= 1'b0;
      end
      if (refuse) begin
        refused_q <= 1'b1;
        reason_q  <= reason;
      end else if (status_write && wdata_i[RefusedBit]) begin
        refused_q <= 1'b0;
      end
    end
  end

  assign start_o = start_q;
  assign cmd_o   = cmd_q;
  assign irq_o   = (done_q && irq_done_en_q) || (refused_q && irq_refused_en_q);

  // READ DATA
  always_comb begin
    read_data_o = '0;
    mapped_o    = 1'b1;
    case (index_i)
      CtrlIndex: begin
        read_data_o[OpLsb+:2]               = op_q;
        read_data_o[ByPartBit]              = by_part_q;
        read_data_o[PartLsb+:PartFieldBits] = part_q;
      end
      FirstLoIndex: read_data_o = {first_q[LoLineBits-1:0], {LineOffsetBits{1'b0}}};
      FirstHiIndex: read_data_o[HiLineBits-1:0] = first_q[LaWidth-1:LoLineBits];
      LastLoIndex:  read_data_o = {last_q[LoLineBits-1:0], {LineOffsetBits{1'b0}}};
      LastHiIndex:  read_data_o[HiLineBits-1:0] = last_q[LaWidth-1:LoLineBits];
      StatusIndex: begin
        read_data_o[BusyBit]      = busy_q;
        read_data_o[DoneBit]      = done_q;
        read_data_o[RefusedBit]   = refused_q;
        read_data_o[ReasonLsb+:3] = reason_q;
      end
      IrqEnIndex: begin
        read_data_o[DoneBit]    = irq_done_en_q;
        read_data_o[RefusedBit] = irq_refused_en_q;
      end
      default:      mapped_o = 1'b0;
    endcase
  end

  // ASSERTIONS
  `IA_ASSERT_INIT(ScopeFits, PaWidth > LineOffsetBits && PaWidth <= MaxPaWidth)
  `IA_ASSERT(OneOperationAtATime, accept |-> !busy_q)
  `IA_ASSERT(StartPulseWhenIdle, start_o |-> busy_q && $past(!busy_q))
  `IA_ASSERT(StartPulseOneCycle, start_o |=> !start_o)
  `IA_ASSERT(CommandHeldUntilDone, busy_q && !start_o |-> $stable(cmd_o))
  `IA_ASSERT(CommandOpValid, busy_q |-> cmd_o.op != MaintNone)
  `IA_ASSERT(DoneOnlyWhileBusy, done_i != '0 |-> busy_q && !start_o)
  `IA_ASSERT(OneDonePerSlice, (done_i & slice_done_q) == '0)
  `IA_ASSERT(FinishSetsDone, finish |=> done_q && !busy_q)
  `IA_ASSERT_KNOWN(DoneKnown, done_i)

`ifndef SYNTHESIS
  // Slices that reported since the start pulse, kept apart from the
  // sequencer's own mask.
  logic [NumSlices-1:0] reported_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reported_q <= '0;
    end else if (start_o) begin
      reported_q <= '0;
    end else begin
      reported_q <= reported_q | done_i;
    end
  end

  `IA_ASSERT(DoneAfterEverySlice, $fell(busy_q) |-> $past(&(reported_q | done_i)))
`endif

  `IA_COVER(Refused, refuse)
  `IA_COVER(RefusedBusy, refuse && busy_q)
  `IA_COVER(StartWithFields, accept && ctrl_write && strobe_i[0])
  `IA_COVER(SlicesDoneApart, busy_q && done_i != '0 && !finish)
  `IA_COVER(DoneAndClearMeet, finish && status_write && wdata_i[DoneBit])

endmodule
