// Binary32 compares and association store types of the gate unit.
package ovf_gate_pkg;
  import ovf_pkg::*;

  localparam f32_t F32PosInf = 32'h7f80_0000;
  localparam f32_t F32Pi     = 32'h4049_0fdb;

  // Best pair of a detection in one association round
  typedef struct packed {
    f32_t                  distance;
    logic [SlotWidth-1:0]  slot;
    logic [RoundWidth-1:0] round;
  } ovf_best_t;

  // Nearest passing candidates of a track, kept in its scratch between rounds
  localparam int unsigned ListSize       = 5;
  localparam int unsigned ListCountWidth = $clog2(ListSize + 1);

  typedef struct packed {
    f32_t                distance;
    logic [DetWidth-1:0] addr;
  } ovf_near_t;

  typedef struct packed {
    ovf_near_t [ListSize-1:0] entry;   // entry 0 is the nearest
    logic [ListCountWidth-1:0] count;
    logic                      more;    // passing candidates fell off the end
  } ovf_near_list_t;

  // Blocks of FenceStride buffer entries that hold the window
  localparam int unsigned BlockWidth = $clog2(FencesPerClient);

  typedef struct packed {
    logic                  valid;
    logic [BlockWidth-1:0] last;
    logic [BlockWidth-1:0] first;
  } ovf_span_t;

  // Unused entries hold +inf, which no passing distance reaches
  function automatic ovf_near_list_t near_list_empty();
    ovf_near_list_t list;
    list = '0;
    for (int e = 0; e < ListSize; e++) begin
      list.entry[e].distance = F32PosInf;
    end
    return list;
  endfunction

  // Only the distances decide the count
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [ListCountWidth-1:0] near_list_count(ovf_near_list_t list);
    logic [ListCountWidth-1:0] count;
    count = '0;
    for (int e = 0; e < ListSize; e++) begin
      if (list.entry[e].distance != F32PosInf) begin
        count = ListCountWidth'(e + 1);
      end
    end
    return count;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Only some bits of the operand decide these two tests
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic f32_is_nan(f32_t value);
    return (value[30:23] == 8'hff) && (value[22:0] != '0);
  endfunction

  function automatic logic f32_is_finite(f32_t value);
    return value[30:23] != 8'hff;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Operands must not be NaN. Zeros of either sign compare equal.
  function automatic logic f32_lt(f32_t a, f32_t b);
    logic result;
    if ((a[30:0] == '0) && (b[30:0] == '0)) begin
      result = 1'b0;
    end else if (a[31] != b[31]) begin
      result = a[31];
    end else if (!a[31]) begin
      result = a[30:0] < b[30:0];
    end else begin
      result = a[30:0] > b[30:0];
    end
    return result;
  endfunction

  function automatic logic f32_le(f32_t a, f32_t b);
    return !f32_lt(b, a);
  endfunction

  // Order of the near list, by distance and then buffer address
  function automatic logic near_lt(ovf_near_t a, ovf_near_t b);
    return f32_lt(a.distance, b.distance)
        || (!f32_lt(b.distance, a.distance) && a.addr < b.addr);
  endfunction

  // GATE STEP SEQUENCE
  typedef enum logic [4:0] {
    GateIdle,
    GateRead,
    GateListCheck,
    GateReportRead,
    GateReportCheck,
    GateReportWrite,
    GateBound,
    GateStart,
    GateScan,
    GateWriteCursor,
    GateWriteNear,
    GateWriteAddr,
    GateWriteList,
    GateDetRead,
    GateDetWait,
    GateWriteMatch,
    GateResidual,
    GateResWait,
    GateBatch,
    GateDone
  } ovf_gate_state_e;

  // Scratch rows read and written by the steps
  localparam int unsigned WordWidth      = 32;
  localparam int unsigned ReadCountWidth = 3;
  localparam logic [RowWidth-1:0] RowMatch   = RowWidth'(RecMatchDet / 4);
  localparam logic [RowWidth-1:0] RowPredict = RowWidth'(RecRHat / 4);
  localparam logic [RowWidth-1:0] RowWindow  = RowWidth'(RecWinLo / 4);
  localparam logic [RowWidth-1:0] RowNear    = RowWidth'(RecNearDet / 4);
  localparam logic [RowWidth-1:0] RowAddr    = RowWidth'(RecListAddr / 4);
  localparam logic [RowWidth-1:0] RowList    = RowWidth'(RecListFar / 4);

  // Near list layout in the free scratch words, which fixes the list at five
  // entries. Distances 0 and 1 sit beside the nearest in row 13, addresses 0
  // to 2 and the overflow flag in word 59, distances 2 to 4 in words 60 to 62,
  // addresses 3 and 4 and the window blocks in word 63.
  localparam int unsigned HeadEntries = 3;
  localparam int unsigned MoreBit     = HeadEntries * DetWidth;
  localparam int unsigned SpanLsb     = (ListSize - HeadEntries) * DetWidth;

  // Row of each read of a step, in issue order
  function automatic logic [RowWidth-1:0] gate_read_row(ovf_step_e kind,
                                                        logic [ReadCountWidth-1:0] index);
    logic [RowWidth-1:0] row;
    if (kind == StepPick) begin
      row = RowNear;
    end else if (index == '0) begin
      row = RowPredict;
    end else if (kind == StepUpdate) begin
      row = RowNear;
    end else begin
      case (index)
        ReadCountWidth'(1): row = RowWindow;
        ReadCountWidth'(2): row = RowNear;
        ReadCountWidth'(3): row = RowAddr;
        default:            row = RowList;
      endcase
    end
    return row;
  endfunction

endpackage
