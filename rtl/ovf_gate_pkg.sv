// Binary32 compares, candidate list formats and step states of the gate unit.
package ovf_gate_pkg;
  import ovf_pkg::*;

  localparam f32_t F32PosInf = 32'h7f80_0000;
  localparam f32_t F32Pi     = 32'h4049_0fdb;

  // CANDIDATE LISTS
  localparam int unsigned ListSize        = 32;
  localparam int unsigned ListPosWidth    = $clog2(ListSize);
  localparam int unsigned ListCountWidth  = $clog2(ListSize + 1);
  localparam int unsigned WordEntries     = 4;   // entries per list store word
  localparam int unsigned WordPosWidth    = $clog2(WordEntries);
  localparam int unsigned ListWords       = ListSize / WordEntries;
  localparam int unsigned ListWordWidth   = $clog2(ListWords);
  localparam int unsigned MaxProposals    = 64;  // per ASSOC step

  // Detection buffer reads, macro data registered once
  localparam int unsigned DetReadLatency  = 2;

  // Key of a pair, ordered by distance and then buffer address
  typedef struct packed {
    f32_t                distance;
    logic [DetWidth-1:0] addr;
  } ovf_key_t;

  // A stored entry knows whether it ends its list
  typedef struct packed {
    ovf_key_t key;
    logic     last;
    logic     truncated;   // on the last entry: passing pairs fell off the list
  } ovf_entry_t;

  typedef ovf_entry_t [WordEntries-1:0] ovf_list_word_t;

  // Holder of a detection in the association store
  typedef struct packed {
    logic [SlotWidth-1:0]    slot;
    f32_t                    distance;
    logic [ListPosWidth-1:0] pos;         // its place in the holder's list
    logic                    last;
    logic                    truncated;
  } ovf_holder_t;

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

  function automatic logic key_lt(ovf_key_t a, ovf_key_t b);
    return f32_lt(a.distance, b.distance)
        || (!f32_lt(b.distance, a.distance) && a.addr < b.addr);
  endfunction

  // Holder order, by distance and then slot
  function automatic logic holder_lt(f32_t a_distance, logic [SlotWidth-1:0] a_slot,
                                     f32_t b_distance, logic [SlotWidth-1:0] b_slot);
    return f32_lt(a_distance, b_distance)
        || (!f32_lt(b_distance, a_distance) && a_slot < b_slot);
  endfunction

  // GATE, UPDATE AND BIRTH STEP SEQUENCE
  typedef enum logic [4:0] {
    GateIdle,
    GateRead,
    GateLoad,
    GateBound,
    GateBoundWait,
    GateBoundTake,
    GateScan,
    GateStore,
    GateEntryRead,
    GateEntryWait,
    GateEntryTake,
    GateDetWait,
    GateResidual,
    GateResWait,
    GateBatch,
    GateMatch,
    GateDone
  } ovf_gate_state_e;

  // Scratch rows read and written by the steps
  localparam int unsigned WordWidth      = 32;
  localparam int unsigned ReadCountWidth = 2;
  localparam logic [RowWidth-1:0] RowPredict = RowWidth'(RecRHat / 4);
  localparam logic [RowWidth-1:0] RowWindow  = RowWidth'(RecWinLo / 4);
  localparam logic [RowWidth-1:0] RowList    = RowWidth'(RecBoundDist / 4);

  // List state word: key address, length and flags
  localparam int unsigned StateCountLsb = DetWidth;
  localparam int unsigned StateBoundBit = DetWidth + ListCountWidth;
  localparam int unsigned StateTruncBit = StateBoundBit + 1;

  // Row of each read of a step, in issue order
  function automatic logic [RowWidth-1:0] gate_read_row(logic [ReadCountWidth-1:0] index);
    logic [RowWidth-1:0] row;
    case (index)
      ReadCountWidth'(0): row = RowPredict;
      ReadCountWidth'(1): row = RowWindow;
      default:            row = RowList;
    endcase
    return row;
  endfunction

endpackage
