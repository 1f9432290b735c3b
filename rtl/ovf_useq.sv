// Microsequencer of the matrix engine: fetch, decode, hazard check and issue.
module ovf_useq
  import ovf_pkg::*;
#(
    parameter int unsigned RegWidth = 6,
    parameter int unsigned RowBufs  = 4,
    parameter int unsigned PcWidth  = 10
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    // Step start
    input  logic                           start_i,
    input  ovf_step_e                      kind_i,
    // Conditions
    input  logic                           cond_hit_i,        // UPDATE with a usable match
    input  logic                           batch_valid_i,
    input  logic                           batch_last_i,
    input  logic                           gate_done_i,       // seen during this step
    input  logic                           birth_ready_i,     // birth detection valid
    input  logic                           meas_busy_i,       // call issued, result not back
    input  logic                           fin_busy_i,
    input  logic           [  RowBufs-1:0] buf_busy_i,        // row read in flight
    input  logic                           trk_ready_i,
    input  logic                           meas_ready_i,
    // Issue
    output logic                           issue_o,
    output logic                           end_o,
    output logic                           trk_valid_o,
    output logic                           meas_valid_o,
    // Lane op
    output logic           [ NumLanes-1:0] lanes_o,
    output logic           [ RegWidth-1:0] ra_o,
    output logic           [ RegWidth-1:0] rb_o,
    output logic                           rel_o,
    output logic           [          2:0] a_sel_o,
    output logic           [          2:0] b_sel_o,
    output logic           [          2:0] c_sel_o,
    output logic           [          1:0] latch_word_o,
    output logic                           latch_direct_o,
    output logic                           negate_product_o,
    output logic                           negate_addend_o,
    output logic           [ RegWidth-1:0] wd_o,
    output logic                           alt_dest_o,
    output logic           [LaneWidth-1:0] alt_lane_o,
    output logic                           dist_o,
    // Broadcast bus
    output logic           [          2:0] bus_src_o,
    output logic           [          8:0] bus_idx_o,
    output logic                           bus_addr_load_o,   // instruction register loads
    output logic           [ RegWidth-1:0] bus_addr_next_o,   // its next bus register index
    output f32_t                           imm_o,
    // Side operations
    output logic                           meas_capture_o,
    output logic           [          1:0] meas_operand_o,
    output logic                           meas_forward_o,    // call takes its own capture
    output ovf_meas_func_e                 meas_func_o,
    output logic                           const_write_o,
    output logic           [          4:0] const_idx_o,
    output logic                           buf_capture_o,
    output logic                           buf_clear_o,
    output logic                           buf_load_o,        // four measurement results
    output logic           [          1:0] buf_sel_o,
    output logic           [          1:0] buf_word_o,
    output logic                           trk_write_o,
    output logic           [ RowWidth-1:0] trk_row_o,
    output logic           [          1:0] trk_buf_o,
    output logic           [          3:0] trk_mask_o,
    output logic                           batch_ack_o,
    output logic                           fin_o,
    output logic                           fin_hit_o,
    output logic                           idle_o
);

  // CONTROL CODES
  typedef enum logic [2:0] {
    CtlNext      = 3'd0,
    CtlJump      = 3'd1,
    CtlBranch    = 3'd2,  // jump when the condition holds
    CtlWaitBatch = 3'd3,  // wait for a batch, jump when the gate is done instead
    CtlWaitGate  = 3'd4,
    CtlWaitMeas  = 3'd5,
    CtlEnd       = 3'd6
  } ctl_e;

  typedef enum logic [1:0] {
    CondMiss   = 2'd0,  // UPDATE without a usable match
    CondAlways = 2'd1,
    CondLast   = 2'd2,  // wait for a batch only, jump when it is the last one
    CondGate   = 2'd3   // end once the gate unit is done
  } cond_e;

  localparam logic [2:0] BusNone = 3'd0;
  localparam logic [2:0] BusLane = 3'd1;
  localparam logic [2:0] BusMeas = 3'd4;
  localparam logic [2:0] BusBirth = 3'd5;
  localparam logic [2:0] BusBuf = 3'd7;
  localparam logic [2:0] BusCtx = 3'd3;

  localparam logic [2:0] SelRa = 3'd0;
  localparam logic [2:0] SelRb = 3'd1;
  localparam logic [2:0] SelBus = 3'd2;

  localparam logic [1:0] TrkNone = 2'd0;
  localparam logic [1:0] TrkWrite = 2'd2;

  localparam int unsigned Stages = FmaLatency;  // in flight before the bypass

  // MICRO-INSTRUCTION (field order is shared with the assembler)
  typedef struct packed {
    ctl_e                 ctl;
    cond_e                cond;
    logic [PcWidth-1:0]   target;
    logic [NumLanes-1:0]  lanes;
    logic [RegWidth-1:0]  ra;
    logic [RegWidth-1:0]  rb;
    logic                 rel;
    logic [2:0]           a_sel;
    logic [2:0]           b_sel;
    logic [2:0]           c_sel;
    logic [1:0]           latch_word;
    logic                 negate_product;
    logic                 negate_addend;
    logic [RegWidth-1:0]  wd;
    logic                 alt_dest;
    logic [LaneWidth-1:0] alt_lane;
    logic                 distance;
    logic [2:0]           bus_src;
    logic [8:0]           bus_idx;
    logic                 meas_capture;
    logic [1:0]           meas_operand;
    logic                 meas_call;
    ovf_meas_func_e       meas_func;
    logic                 const_write;
    logic [4:0]           const_idx;
    logic                 buf_capture;
    logic                 buf_clear;
    logic                 buf_load;
    logic [1:0]           buf_sel;
    logic [1:0]           buf_word;
    logic [1:0]           trk;
    logic [RowWidth-1:0]  trk_row;
    logic [1:0]           trk_buf;
    logic [3:0]           trk_mask;
    logic                 batch_ack;
    logic                 fin;
    logic                 fin_hit;
  } uinstr_t;

  localparam int unsigned UinstrWidth = $bits(uinstr_t);

  typedef struct packed {
    logic [NumLanes-1:0]  lanes;
    logic [RegWidth-1:0]  wd;
    logic                 rel;
    logic                 alt_dest;
    logic [LaneWidth-1:0] alt_lane;
    logic [RegWidth-1:0]  alt_reg;
  } inflight_t;

  logic      [    PcWidth-1:0] pc_q;
  logic      [    PcWidth-1:0] pc_next;
  logic      [    PcWidth-1:0] fetch_addr;
  logic      [    PcWidth-1:0] entry;
  logic      [UinstrWidth-1:0] rom_word;
  // Only the bus index of the fetched word is read before ir_q
  /* verilator lint_off UNUSEDSIGNAL */
  uinstr_t                     rom_instr;
  /* verilator lint_on UNUSEDSIGNAL */
  uinstr_t                     ir_q;
  logic                        ir_valid_q;
  inflight_t                   inflight_q    [Stages];
  logic                        hazard;
  logic                        wait_cond;
  logic                        stall;
  logic                        ready_all;
  logic                        taken;
  logic                        op_valid;
  logic                        pipe_empty;
  logic                        uses_ra;
  logic                        uses_rb;
  logic                        uses_bus;
  logic                        bus_from_lane;
  logic      [   NumLanes-1:0] bus_lane;

  // ROM
  ovf_ucode_rom #(
      .PcWidth(PcWidth),
      .Width  (UinstrWidth)
  ) u_rom (
      .addr_i   (fetch_addr),
      .data_o   (rom_word),
      .kind_i   (kind_i),
      .entry_o  (entry),
      .imm_idx_i(ir_q.bus_idx[3:0]),
      .imm_o    (imm_o)
  );

  // HAZARDS
  // A source collides with an instruction still in the FMA when some lane
  // reads the register that the same lane will write.
  function automatic logic overlap(input logic [RegWidth-1:0] addr, input logic addr_rel,
                                   input logic [NumLanes-1:0] readers, input inflight_t entry_in);
    logic [RegWidth-1:0] read_addr;
    logic [RegWidth-1:0] write_addr;
    logic                hit;
    hit = 1'b0;
    for (int unsigned l = 0; l < NumLanes; l++) begin
      read_addr  = addr_rel ? addr + RegWidth'(l) : addr;
      write_addr = entry_in.rel ? entry_in.wd + RegWidth'(l) : entry_in.wd;
      if (entry_in.alt_dest && entry_in.alt_lane == LaneWidth'(l)) begin
        write_addr = entry_in.alt_reg;
      end
      if (readers[l] && entry_in.lanes[l] && read_addr == write_addr) begin
        hit = 1'b1;
      end
    end
    return hit;
  endfunction

  assign op_valid = |ir_q.lanes;
  assign uses_ra = op_valid && (ir_q.a_sel == SelRa || ir_q.b_sel == SelRa || ir_q.c_sel == SelRa);
  assign uses_rb = op_valid && (ir_q.b_sel == SelRb || ir_q.a_sel == SelRb || ir_q.c_sel == SelRb);
  assign uses_bus = (op_valid && (ir_q.a_sel == SelBus || ir_q.b_sel == SelBus || ir_q.c_sel == SelBus)) ||
                    ir_q.meas_capture || ir_q.const_write || ir_q.buf_capture;
  assign bus_from_lane = uses_bus && ir_q.bus_src == BusLane;
  assign bus_lane = NumLanes'(1) << ir_q.bus_idx[8:6];

  always_comb begin
    hazard = 1'b0;
    for (int unsigned s = 0; s < Stages; s++) begin
      if (uses_ra && overlap(ir_q.ra, ir_q.rel, ir_q.lanes, inflight_q[s])) begin
        hazard = 1'b1;
      end
      if (uses_rb && overlap(ir_q.rb, 1'b0, ir_q.lanes, inflight_q[s])) begin
        hazard = 1'b1;
      end
      if (bus_from_lane && overlap(ir_q.bus_idx[RegWidth-1:0], 1'b0, bus_lane, inflight_q[s])) begin
        hazard = 1'b1;
      end
    end
    // Row buffers, calls and birth data
    if (uses_bus && ir_q.bus_src == BusBuf && buf_busy_i[ir_q.bus_idx[3:2]]) begin
      hazard = 1'b1;
    end
    if ((ir_q.buf_capture || ir_q.buf_clear || ir_q.buf_load) && buf_busy_i[ir_q.buf_sel]) begin
      hazard = 1'b1;
    end
    if (ir_q.buf_load && meas_busy_i) begin
      hazard = 1'b1;
    end
    if (ir_q.trk != TrkNone && buf_busy_i[ir_q.trk_buf]) begin
      hazard = 1'b1;
    end
    if (uses_bus && ir_q.bus_src == BusMeas && meas_busy_i) begin
      hazard = 1'b1;
    end
    // The flags word must include the last call
    if (uses_bus && ir_q.bus_src == BusCtx && ir_q.bus_idx[4] && meas_busy_i) begin
      hazard = 1'b1;
    end
    if (ir_q.meas_call && meas_busy_i) begin
      hazard = 1'b1;
    end
    if (uses_bus && ir_q.bus_src == BusBirth && !birth_ready_i) begin
      hazard = 1'b1;
    end
    if (ir_q.fin && fin_busy_i) begin
      hazard = 1'b1;
    end
  end

  always_comb begin
    pipe_empty = 1'b1;
    for (int unsigned s = 0; s < Stages; s++) begin
      if (|inflight_q[s].lanes) begin
        pipe_empty = 1'b0;
      end
    end
  end

  // WAITS AND BRANCHES
  always_comb begin
    wait_cond = 1'b0;
    taken     = 1'b0;
    unique case (ir_q.ctl)
      CtlJump:     taken = 1'b1;
      CtlBranch:   taken = (ir_q.cond == CondAlways) || (ir_q.cond == CondMiss && !cond_hit_i);
      CtlWaitBatch: begin
        if (ir_q.cond == CondLast) begin
          wait_cond = !batch_valid_i;
          taken     = batch_last_i;
        end else begin
          wait_cond = !batch_valid_i && !gate_done_i;
          taken     = !batch_valid_i;
        end
      end
      CtlWaitGate: wait_cond = !gate_done_i;
      CtlWaitMeas: wait_cond = meas_busy_i;
      CtlEnd: begin
        wait_cond = !pipe_empty || meas_busy_i || fin_busy_i || (|buf_busy_i) ||
                    (ir_q.cond == CondGate && !gate_done_i);
      end
      default:     ;
    endcase
  end

  assign stall        = !ir_valid_q || hazard || wait_cond;
  assign ready_all    = (ir_q.trk == TrkNone || trk_ready_i) && (!ir_q.meas_call || meas_ready_i);
  assign issue_o      = !stall && ready_all;
  assign end_o        = issue_o && ir_q.ctl == CtlEnd;
  assign trk_valid_o  = !stall && ir_q.trk != TrkNone;
  assign meas_valid_o = !stall && ir_q.meas_call;
  assign idle_o       = !ir_valid_q;

  // FETCH
  assign pc_next      = taken ? ir_q.target : pc_q + PcWidth'(1);
  assign fetch_addr   = start_i ? entry : pc_next;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pc_q       <= '0;
      ir_q       <= '0;
      ir_valid_q <= 1'b0;
    end else if (start_i) begin
      pc_q       <= entry;
      ir_q       <= uinstr_t'(rom_word);
      ir_valid_q <= 1'b1;
    end else if (end_o) begin
      ir_valid_q <= 1'b0;
    end else if (issue_o) begin
      pc_q <= pc_next;
      ir_q <= uinstr_t'(rom_word);
    end
  end

  // IN-FLIGHT DESTINATIONS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned s = 0; s < Stages; s++) begin
        inflight_q[s] <= '0;
      end
    end else begin
      inflight_q[0].lanes    <= issue_o ? ir_q.lanes : '0;
      inflight_q[0].wd       <= ir_q.wd;
      inflight_q[0].rel      <= ir_q.rel;
      inflight_q[0].alt_dest <= ir_q.alt_dest;
      inflight_q[0].alt_lane <= ir_q.alt_lane;
      inflight_q[0].alt_reg  <= ir_q.rb;
      for (int unsigned s = 1; s < Stages; s++) begin
        inflight_q[s] <= inflight_q[s-1];
      end
    end
  end

  // DECODED OUTPUTS
  assign lanes_o          = issue_o ? ir_q.lanes : '0;
  assign ra_o             = ir_q.ra;
  assign rb_o             = ir_q.rb;
  assign rel_o            = ir_q.rel;
  assign a_sel_o          = ir_q.a_sel;
  assign b_sel_o          = ir_q.b_sel;
  assign c_sel_o          = ir_q.c_sel;
  assign latch_word_o     = ir_q.latch_word;
  assign latch_direct_o   = ir_q.batch_ack;
  assign negate_product_o = ir_q.negate_product;
  assign negate_addend_o  = ir_q.negate_addend;
  assign wd_o             = ir_q.wd;
  assign alt_dest_o       = ir_q.alt_dest;
  assign alt_lane_o       = ir_q.alt_lane;
  assign dist_o           = issue_o && ir_q.distance;
  assign bus_src_o        = uses_bus ? ir_q.bus_src : BusNone;
  assign bus_idx_o        = ir_q.bus_idx;

  // The lanes keep their own copy of the bus register index, loaded exactly
  // when ir_q is, so their broadcast read starts at a flop of the lane.
  assign rom_instr        = uinstr_t'(rom_word);
  assign bus_addr_load_o  = start_i || (!end_o && issue_o);
  assign bus_addr_next_o  = rom_instr.bus_idx[RegWidth-1:0];
  assign meas_capture_o   = issue_o && ir_q.meas_capture;
  assign meas_operand_o   = ir_q.meas_operand;
  assign meas_forward_o   = ir_q.meas_capture && ir_q.meas_call;
  assign meas_func_o      = ir_q.meas_func;
  assign const_write_o    = issue_o && ir_q.const_write;
  assign const_idx_o      = ir_q.const_idx;
  assign buf_capture_o    = issue_o && ir_q.buf_capture;
  assign buf_clear_o      = issue_o && ir_q.buf_clear;
  assign buf_load_o       = issue_o && ir_q.buf_load;
  assign buf_sel_o        = ir_q.buf_sel;
  assign buf_word_o       = ir_q.buf_word;
  assign trk_write_o      = ir_q.trk == TrkWrite;
  assign trk_row_o        = ir_q.trk_row;
  assign trk_buf_o        = ir_q.trk_buf;
  assign trk_mask_o       = ir_q.trk_mask;
  // A wait that ends on gate_done instead of a batch acknowledges nothing
  assign batch_ack_o      = issue_o && ir_q.batch_ack && batch_valid_i;
  assign fin_o            = issue_o && ir_q.fin;
  assign fin_hit_o        = ir_q.fin_hit;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_one_handshake :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ir_valid_q |-> !(ir_q.trk != TrkNone && ir_q.meas_call));
  a_ack_needs_batch :
  assert property (@(posedge clk_i) disable iff (!rst_ni) batch_ack_o |-> batch_valid_i);
  a_start_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !ir_valid_q && pipe_empty);
  a_trk_valid_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    trk_valid_o && !trk_ready_i |=> trk_valid_o && $stable(
      ir_q
  ));
  a_meas_valid_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    meas_valid_o && !meas_ready_i |=> meas_valid_o && $stable(
      ir_q
  ));
`endif

endmodule
