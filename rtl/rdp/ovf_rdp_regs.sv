// APB register page of the range-Doppler engine with its window coefficient port and interrupt.
module ovf_rdp_regs
  import ovf_rdp_pkg::*;
  import ovf_bus_pkg::*;
#(
  parameter ovf_rdp_cfg_t Cfg        = RdpDefaultCfg,
  parameter type          apb_req_t  = ovf_apb_req_t,
  parameter type          apb_rsp_t  = ovf_apb_rsp_t,
  localparam int unsigned LevelWidth = 4,
  localparam int unsigned IndexWidth = MaxFftLog
) (
  input  logic                  clk_i,
  // The reset also drives PREADY, so no access completes during reset
  /* verilator lint_off SYNCASYNCNET */
  input  logic                  rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  // PPROT, PSTRB and the address bits above the page are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  input  apb_req_t              apb_req_i,
  /* verilator lint_on UNUSEDSIGNAL */
  output apb_rsp_t              apb_rsp_o,
  input  logic                  queue_busy_i,
  input  logic                  seq_busy_i,
  input  logic                  resetting_i,
  output logic                  soft_reset_o,
  output rdp_window_t           window_o,
  output logic                  push_o,
  output logic [AddrWidth-1:0]  push_addr_o,
  input  logic                  push_ready_i,
  input  logic                  compl_valid_i,
  input  rdp_compl_t            compl_head_i,
  output logic                  compl_pop_o,
  input  logic                  post_i,
  input  logic [           3:0] post_status_i,
  input  logic [LevelWidth-1:0] desc_level_i,
  input  logic [LevelWidth-1:0] compl_level_i,
  output logic                  coef_wr_o,
  output logic                  coef_rd_o,
  output logic                  coef_doppler_o,
  output logic [IndexWidth-1:0] coef_wr_index_o,
  output logic [IndexWidth-1:0] coef_rd_index_o,
  output logic [ CoefWidth-1:0] coef_wdata_o,
  input  logic [ CoefWidth-1:0] coef_rdata_i,  // the cycle after coef_rd_o
  output logic                  irq_o
);

  localparam int unsigned HighBits = AddrWidth - 32;
  localparam logic [31:0] ConfigValue = {
    16'd0,
    4'(Cfg.ComplQueueDepth),
    4'(Cfg.DescQueueDepth),
    4'($clog2(Cfg.MaxDopplerFft)),
    4'($clog2(Cfg.MaxRangeFft))
  };

  // ACCESS DECODE
  logic                    access;
  logic                    write;
  logic [ApbAddrWidth-1:0] offset;
  logic                    known;
  logic                    read_only;
  logic                    refused;
  logic                    slverr;
  logic [            31:0] rdata;
  logic [            31:0] wdata;

  assign access = apb_req_i.psel && apb_req_i.penable;
  assign write  = apb_req_i.pwrite;
  assign offset = apb_req_i.paddr[ApbAddrWidth-1:0];
  assign wdata  = apb_req_i.pwdata;

  // ENGINE STATE
  logic busy;

  assign busy = queue_busy_i || seq_busy_i;

  // REGISTERS
  logic [         31:0] win_base_lo_q;
  logic [ HighBits-1:0] win_base_hi_q;
  logic [         31:0] win_limit_lo_q;
  logic [ HighBits-1:0] win_limit_hi_q;
  logic [         31:0] desc_lo_q;
  logic [ HighBits-1:0] desc_hi_q;
  logic [          1:0] irq_status_q;
  logic [          1:0] irq_enable_q;
  logic [         31:0] frames_q;
  logic [         31:0] refused_q;
  logic [IndexWidth-1:0] coef_index_q;
  logic                  coef_doppler_q;
  logic [ CoefWidth-1:0] coef_data_q;   // coefficient at the index, read ahead

  // COEFFICIENT PORT
  // A COEF_DATA read answers from a register, so the coefficient at the next
  // index is read ahead in the cycle that moves the index. The table data
  // comes a cycle later and the register takes it at the end of that cycle,
  // in time for the next access, which comes at least two cycles later. Both
  // coefficient registers refuse writes while a frame runs, as the passes
  // own the table's read port, so the index and the register stay valid.
  logic coef_access;
  logic coef_blocked;

  assign coef_blocked = busy;
  assign coef_access  = access && (offset == RegCoefData) && !coef_blocked;

  always_comb begin
    known     = 1'b1;
    read_only = 1'b0;
    refused   = 1'b0;
    rdata     = '0;
    case (offset)
      RegId: begin
        rdata     = RdpIdValue;
        read_only = 1'b1;
      end
      RegConfig: begin
        rdata     = ConfigValue;
        read_only = 1'b1;
      end
      RegCtrl:      rdata = {31'd0, resetting_i};
      RegStatus: begin
        rdata     = {16'd0, compl_level_i, desc_level_i, 6'd0, resetting_i, busy};
        read_only = 1'b1;
      end
      RegWinBaseLo: begin
        rdata   = win_base_lo_q;
        refused = write && busy;
      end
      RegWinBaseHi: begin
        rdata   = 32'(win_base_hi_q);
        refused = write && busy;
      end
      RegWinLimitLo: begin
        rdata   = win_limit_lo_q;
        refused = write && busy;
      end
      RegWinLimitHi: begin
        rdata   = 32'(win_limit_hi_q);
        refused = write && busy;
      end
      RegDescLo:    rdata = desc_lo_q;
      RegDescHi: begin
        rdata   = 32'(desc_hi_q);
        refused = write && (!push_ready_i || resetting_i || desc_lo_q[5:0] != '0);
      end
      RegIrqStatus: rdata = 32'(irq_status_q);
      RegIrqEnable: rdata = 32'(irq_enable_q);
      RegFrames: begin
        rdata     = frames_q;
        read_only = 1'b1;
      end
      RegRefused: begin
        rdata     = refused_q;
        read_only = 1'b1;
      end
      RegComplPop:  refused = write && !compl_valid_i;
      RegCoefAddr: begin
        rdata   = {15'd0, coef_doppler_q, 6'd0, coef_index_q};
        refused = write && busy;
      end
      RegCoefData: begin
        rdata   = 32'(coef_data_q);
        refused = coef_blocked;
      end
      default: begin
        if (offset >= RegComplBase && offset < RegComplPop && offset[1:0] == 2'd0) begin
          rdata     = compl_valid_i ? compl_word(compl_head_i, 32'(offset - RegComplBase) >> 2) : '0;
          read_only = 1'b1;
        end else begin
          known = 1'b0;
        end
      end
    endcase
  end

  assign slverr = !known || (write && read_only) || refused;

  always_comb begin
    // Answer nothing while in reset, then every access in its access phase
    apb_rsp_o         = '0;
    apb_rsp_o.pready  = rst_ni;
    apb_rsp_o.pslverr = access && slverr;
    apb_rsp_o.prdata  = (access && !write && !slverr) ? rdata : '0;
  end

  // WRITES
  logic write_ok;
  logic push_refused;

  assign write_ok     = access && write && !slverr;
  assign push_refused = access && write && (offset == RegDescHi) && refused;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      win_base_lo_q  <= '0;
      win_base_hi_q  <= '0;
      win_limit_lo_q <= '0;
      win_limit_hi_q <= '0;
      desc_lo_q      <= '0;
      desc_hi_q      <= '0;
      irq_enable_q   <= '0;
    end else if (write_ok) begin
      case (offset)
        RegWinBaseLo:  win_base_lo_q <= wdata;
        RegWinBaseHi:  win_base_hi_q <= wdata[HighBits-1:0];
        RegWinLimitLo: win_limit_lo_q <= wdata;
        RegWinLimitHi: win_limit_hi_q <= wdata[HighBits-1:0];
        RegDescLo:     desc_lo_q <= wdata;
        RegDescHi:     desc_hi_q <= wdata[HighBits-1:0];
        RegIrqEnable:  irq_enable_q <= wdata[1:0];
        default:       ;
      endcase
    end
  end

  assign window_o.base  = {win_base_hi_q, win_base_lo_q};
  assign window_o.limit = {win_limit_hi_q, win_limit_lo_q};

  // The pushed address is taken from the write data, as DESC_HI is written
  // in the same cycle
  assign push_o      = write_ok && (offset == RegDescHi);
  assign push_addr_o = {wdata[HighBits-1:0], desc_lo_q};
  assign compl_pop_o = write_ok && (offset == RegComplPop);

  assign soft_reset_o = write_ok && (offset == RegCtrl) && wdata[0] && !resetting_i;

  // INTERRUPT AND COUNTERS
  logic [1:0] irq_post;
  logic       post_error;

  assign post_error         = post_status_i != 4'(StatusOk);
  assign irq_post[IrqDone]  = post_i && !post_error;
  assign irq_post[IrqError] = post_i && post_error;

  // A post in the cycle of a clear leaves its bit set
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
    end else if (write_ok && offset == RegIrqStatus) begin
      irq_status_q <= (irq_status_q & ~wdata[1:0]) | irq_post;
    end else begin
      irq_status_q <= irq_status_q | irq_post;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frames_q  <= '0;
      refused_q <= '0;
    end else begin
      if (post_i) frames_q <= frames_q + 1'b1;
      if (push_refused) refused_q <= refused_q + 1'b1;
    end
  end

  assign irq_o = |(irq_status_q & irq_enable_q);

  // COEFFICIENT INDEX
  logic                  coef_addr_write;
  logic [IndexWidth-1:0] coef_next_index;
  logic                  coef_primed_q;
  logic                  coef_capture_q;

  assign coef_addr_write = write_ok && offset == RegCoefAddr;
  assign coef_next_index = coef_addr_write ? wdata[IndexWidth-1:0] : coef_index_q + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      coef_index_q   <= '0;
      coef_doppler_q <= 1'b0;
    end else if (coef_addr_write) begin
      coef_index_q   <= wdata[IndexWidth-1:0];
      coef_doppler_q <= wdata[16];
    end else if (coef_access) begin
      coef_index_q <= coef_next_index;
    end
  end

  // The write takes the current index and the read ahead the next one. The
  // first read ahead follows the reset.
  assign coef_wr_o       = coef_access && write;
  assign coef_rd_o       = coef_addr_write || coef_access || !coef_primed_q;
  assign coef_doppler_o  = coef_addr_write ? wdata[16] : coef_doppler_q;
  assign coef_wr_index_o = coef_index_q;
  assign coef_rd_index_o = coef_primed_q ? coef_next_index : coef_index_q;
  assign coef_wdata_o    = wdata[CoefWidth-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      coef_primed_q  <= 1'b0;
      coef_capture_q <= 1'b0;
      coef_data_q    <= '0;
    end else begin
      coef_primed_q  <= 1'b1;
      coef_capture_q <= coef_rd_o;
      if (coef_capture_q) coef_data_q <= coef_rdata_i;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  a_ready :
  assert property (apb_rsp_o.pready);
  a_setup_before_access :
  assert property (apb_req_i.psel && !apb_req_i.penable |=> apb_req_i.psel && apb_req_i.penable);
  a_access_stable :
  assert property (apb_req_i.psel && !apb_req_i.penable |=> $stable(apb_req_i.paddr) && $stable(
      apb_req_i.pwrite) && $stable(apb_req_i.pwdata));
  a_push_accepted :
  assert property (push_o |-> push_ready_i && !resetting_i && push_addr_o[5:0] == '0);
  a_pop_nonempty :
  assert property (compl_pop_o |-> compl_valid_i);
  a_coef_idle :
  assert property (coef_wr_o || coef_rd_o |-> !busy);
  a_post_while_busy :
  assert property (post_i |-> busy);
  a_window_stable :
  assert property (busy && $past(busy) |-> $stable(window_o));
`endif

endmodule
