// APB4 register pages: global configuration, partitions and one page per client.
module ovf_apb_regs
  import ovf_pkg::*, ovf_bus_pkg::*;
#(
  parameter  ovf_cfg_t    Cfg          = OvfDefaultCfg,
  parameter  type         apb_req_t    = ovf_apb_req_t,
  parameter  type         apb_rsp_t    = ovf_apb_rsp_t,
  localparam int unsigned QuantumWidth = 16,
  localparam int unsigned WeightWidth  = 4
) (
  input  logic                               clk_i,
  // The reset also drives PREADY, so no access completes during reset
  /* verilator lint_off SYNCASYNCNET */
  input  logic                               rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  // PSTRB, PPROT[2:1] and PADDR above the decode are not used
  /* verilator lint_off UNUSEDSIGNAL */
  input  apb_req_t                           apb_req_i,
  /* verilator lint_on UNUSEDSIGNAL */
  output apb_rsp_t                           apb_rsp_o,
  output logic                               global_enable_o,
  output logic            [QuantumWidth-1:0] quantum_o,
  output logic            [ WeightWidth-1:0] weight_o         [Cfg.Clients],
  output ovf_partition_t                     stage_o          [Cfg.Clients],
  input  ovf_partition_t                     active_i         [Cfg.Clients],
  output logic                               commit_valid_o,
  output logic            [ ClientWidth-1:0] commit_client_o,
  input  logic            [ Cfg.Clients-1:0] commit_ready_i,
  input  logic            [ Cfg.Clients-1:0] guard_fault_i,
  input  logic            [ Cfg.Clients-1:0] track_fault_i,
  output logic            [ Cfg.Clients-1:0] client_enable_o,
  output logic            [ Cfg.Clients-1:0] soft_reset_o,
  input  logic            [ Cfg.Clients-1:0] soft_reset_busy_i,
  input  logic            [ Cfg.Clients-1:0] frame_busy_i,
  output logic            [ Cfg.Clients-1:0] push_valid_o,
  output ovf_desc_entry_t                    push_entry_o,
  input  logic            [ Cfg.Clients-1:0] push_ok_i,
  input  logic            [ Cfg.Clients-1:0] compl_valid_i,
  input  ovf_compl_t                         compl_head_i     [Cfg.Clients],
  output logic            [ Cfg.Clients-1:0] compl_pop_o,
  output logic            [ Cfg.Clients-1:0] irq_enable_o,
  output logic            [ Cfg.Clients-1:0] irq_clear_o,
  input  logic            [ Cfg.Clients-1:0] irq_status_i,
  input  logic            [             2:0] desc_level_i     [Cfg.Clients],
  input  logic            [             2:0] compl_level_i    [Cfg.Clients],
  input  logic            [CounterWidth-1:0] frames_i         [Cfg.Clients],
  input  logic            [CounterWidth-1:0] engine_cycles_i  [Cfg.Clients]
);

  localparam int unsigned Clients = Cfg.Clients;
  localparam int unsigned IndexWidth = (Clients > 1) ? $clog2(Clients) : 1;
  localparam int unsigned PageBits = 12;
  localparam int unsigned PartStrideBits = $clog2(RegPartStride);
  localparam int unsigned PartAreaBits = $clog2(RegActiveBase - RegStageBase);
  localparam int unsigned ComplIndexWidth = $clog2(ComplWords);

  // Reset values of the client parameters
  localparam f32_t ResetVarRange = 32'h3c23_d70a;  // 0.01
  localparam f32_t ResetVarAzimuth = 32'h38d1_b717;  // 1e-4
  localparam f32_t ResetVarDoppler = 32'h3c23_d70a;  // 0.01
  localparam f32_t ResetQ = 32'h3f80_0000;  // 1.0
  localparam f32_t ResetGamma = 32'h4180_0000;  // 16.0
  localparam f32_t ResetP0Pos = 32'h3f80_0000;  // 1.0
  localparam f32_t ResetP0Vel = 32'h41c8_0000;  // 25.0
  localparam f32_t ResetP0Acc = 32'h4080_0000;  // 4.0
  localparam f32_t ResetRMin = 32'h3f80_0000;  // 1.0
  localparam f32_t ResetRMax = 32'h4348_0000;  // 200.0
  localparam logic [3:0] ResetM = 4'd2;
  localparam logic [3:0] ResetN = 4'd3;
  localparam logic [3:0] ResetK = 4'd3;
  localparam logic [QuantumWidth-1:0] ResetQuantum = QuantumWidth'(128);
  localparam logic [WeightWidth-1:0] ResetWeight = WeightWidth'(1);

  // CTRL and status bits
  localparam int unsigned CtrlEnable = 0;
  localparam int unsigned CtrlSoftReset = 1;

  typedef logic [IndexWidth-1:0] index_t;

  // Client indices are compared with the build size first, so they are only narrowed
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic index_t narrow(logic [31:0] client);
    return index_t'(client);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic ovf_partition_t reset_partition(int unsigned client);
    ovf_partition_t part;
    part.first = SlotWidth'(client * (Cfg.Tracks / Clients));
    part.last  = SlotWidth'((client + 1) * (Cfg.Tracks / Clients) - 1);
    part.base  = '0;
    part.limit = '0;
    return part;
  endfunction

  function automatic logic [31:0] partition_word(ovf_partition_t part, logic [11:0] field);
    case (field)
      PartTrackFirst: return 32'(part.first);
      PartTrackLast:  return 32'(part.last);
      PartBaseLo:     return part.base[31:0];
      PartBaseHi:     return part.base[63:32];
      PartLimitLo:    return part.limit[31:0];
      default:        return part.limit[63:32];
    endcase
  endfunction

  // Second completion word
  typedef struct packed {
    logic        valid;
    logic [19:0] unused_high;
    logic        out_overflow;
    logic        out_write_error;
    logic        det_read_error;
    logic [3:0]  unused_low;
    ovf_status_e status;
  } compl_flags_t;

  function automatic logic [31:0] compl_word(ovf_compl_t entry, int unsigned word);
    compl_flags_t flags;
    flags                 = '0;
    flags.valid           = 1'b1;
    flags.out_overflow    = entry.out_overflow;
    flags.out_write_error = entry.out_write_error;
    flags.det_read_error  = entry.det_read_error;
    flags.status          = entry.status;
    case (word)
      0:       return entry.tag;
      1:       return flags;
      2:       return {entry.rejected, entry.records};
      3:       return {entry.births_dropped, entry.births};
      4:       return {entry.below_rmin, entry.npd_deleted};
      default: return entry.charge;
    endcase
  endfunction

  // SETUP PHASE DECODE
  // PREADY is high out of reset, so the request of every access phase was
  // already on the bus in the cycle before it, as the setup phase or as a
  // wait state under reset. The decode below works on that cycle and is
  // registered, and the access phase only combines the registered decode
  // with PSEL, PENABLE and the status inputs.
  logic          access;
  logic          write;
  logic          privileged;
  logic   [ 2:0] page;
  logic   [11:0] offset;
  logic          global_page;
  logic          client_page;
  index_t        client;
  logic   [31:0] wdata;

  assign access      = apb_req_i.psel && apb_req_i.penable;
  assign write       = apb_req_i.pwrite;
  assign privileged  = apb_req_i.pprot[0];
  assign page        = apb_req_i.paddr[ApbDecodeWidth-1:PageBits];
  assign offset      = apb_req_i.paddr[PageBits-1:0];
  assign wdata       = apb_req_i.pwdata;
  assign global_page = (page == '0);
  assign client_page = (page != '0) && (32'(page) <= Clients);
  assign client      = narrow(32'(page) - 1);

  // Global block decode of weights and partitions
  logic         weight_hit;
  index_t       weight_client;
  logic         stage_hit;
  logic         active_hit;
  index_t       part_client;
  logic  [11:0] part_field;
  logic         part_hit;

  assign weight_client = narrow(32'(offset - RegWeightBase) >> 2);
  assign weight_hit    = (offset >= RegWeightBase)
                      && (32'(offset) < 32'(RegWeightBase) + 4 * Clients)
                      && (offset[1:0] == 2'b00);

  assign part_client = narrow(32'(offset[PartAreaBits-1:PartStrideBits]));
  assign part_field  = 12'(offset[PartStrideBits-1:0]);
  assign part_hit    = (32'(offset[PartAreaBits-1:0]) < 32'(RegPartStride) * Clients)
                    && (part_field <= PartLimitHi)
                    && (offset[1:0] == 2'b00);
  assign stage_hit   = (offset[PageBits-1:PartAreaBits] == RegStageBase[PageBits-1:PartAreaBits])
                    && part_hit;
  assign active_hit  = (offset[PageBits-1:PartAreaBits] == RegActiveBase[PageBits-1:PartAreaBits])
                    && part_hit;

  // REGISTERS
  logic                              global_enable_q;
  logic           [QuantumWidth-1:0] quantum_q;
  logic           [ WeightWidth-1:0] weight_q                                         [Clients];
  logic           [     Clients-1:0] fault_q;
  ovf_partition_t                    stage_q                                          [Clients];
  logic           [     Clients-1:0] enable_q;
  logic           [     Clients-1:0] soft_reset_q;
  logic           [            31:0] desc_lo_q                                        [Clients];
  logic           [            31:0] desc_hi_q                                        [Clients];
  logic           [     Clients-1:0] irq_enable_q;
  logic           [CounterWidth-1:0] refused_q                                        [Clients];
  ovf_params_t                       params_q                                         [Clients];

  // READ MUX AND ERRORS
  // Registers that only an APB write changes, the committed partitions
  // among them, are read here one cycle early. No write completes between a
  // setup phase and its access phase, so the value is the one the access
  // phase holds. The soft reset pulse comes in the cycle after the access
  // phase of its CTRL write, which is never an access phase, and frame
  // control reports busy from the cycle after the pulse. The pulse is
  // therefore taken here, where it refuses a push and reads as CTRL[1] and
  // STATUS[1]. Status inputs and the fault bits are only selected here and
  // read in the access phase.
  typedef struct packed {
    logic                  ctrl;
    logic                  status;
    logic                  irq_status;
    logic                  engine_cycles;
    logic                  frames;
    logic [ComplWords-1:0] completion;
  } live_select_t;

  logic                              hit;  // a register occupies the offset
  logic                              read_only;
  logic                              refused;  // a write that the register turns down
  logic           [            31:0] rdata;
  logic                              fault_select;
  live_select_t                      live_select                                      [Clients];
  logic           [     Clients-1:0] push_select;
  logic           [     Clients-1:0] pop_select;
  logic           [     Clients-1:0] clear_select;
  logic           [     Clients-1:0] commit_select;
  logic                              commit_index_ok;

  assign commit_index_ok = (wdata < 32'(Clients));

  always_comb begin
    hit           = 1'b0;
    read_only     = 1'b0;
    refused       = 1'b0;
    rdata         = '0;
    fault_select  = 1'b0;
    live_select   = '{default: '0};
    push_select   = '0;
    pop_select    = '0;
    clear_select  = '0;
    commit_select = '0;

    if (global_page) begin
      hit = 1'b1;
      unique case (offset)
        RegId: begin
          read_only = 1'b1;
          rdata     = OvfIdValue;
        end
        RegSizes: begin
          read_only = 1'b1;
          rdata     = {16'b0, 8'(Cfg.Lanes), 4'b0, 4'(Clients)};
        end
        RegSizes2: begin
          read_only = 1'b1;
          rdata     = {16'(Cfg.Detections), 16'(Cfg.Tracks)};
        end
        RegEnable: begin
          rdata = 32'(global_enable_q);
        end
        RegQuantum: begin
          rdata   = 32'(quantum_q);
          refused = (wdata[QuantumWidth-1:0] == '0);
        end
        RegFault: begin
          fault_select = 1'b1;
        end
        RegCommit: begin
          refused = !commit_index_ok;
          if (commit_index_ok && privileged) begin
            commit_select[narrow(wdata)] = 1'b1;
          end
        end
        default: begin
          if (weight_hit) begin
            rdata   = 32'(weight_q[weight_client]);
            refused = (wdata[WeightWidth-1:0] == '0);
          end else if (stage_hit) begin
            rdata = partition_word(stage_q[part_client], part_field);
          end else if (active_hit) begin
            read_only = 1'b1;
            rdata     = partition_word(active_i[part_client], part_field);
          end else begin
            hit = 1'b0;
          end
        end
      endcase
    end else if (client_page) begin
      hit = 1'b1;
      unique case (offset)
        RegCtrl: begin
          rdata = {30'b0, soft_reset_q[client], enable_q[client]};
          live_select[client].ctrl = 1'b1;
        end
        RegStatus: begin
          read_only = 1'b1;
          rdata     = {30'b0, soft_reset_q[client], 1'b0};
          live_select[client].status = 1'b1;
        end
        RegDescLo: begin
          rdata = desc_lo_q[client];
        end
        RegDescHi: begin
          rdata   = desc_hi_q[client];
          refused = soft_reset_q[client];
          push_select[client] = 1'b1;
        end
        RegComplPop: begin
          pop_select[client] = 1'b1;
        end
        RegIrqStatus: begin
          live_select[client].irq_status = 1'b1;
          clear_select[client] = wdata[0];
        end
        RegIrqEnable: begin
          rdata = 32'(irq_enable_q[client]);
        end
        RegEngineCycles: begin
          read_only = 1'b1;
          live_select[client].engine_cycles = 1'b1;
        end
        RegFrames: begin
          read_only = 1'b1;
          live_select[client].frames = 1'b1;
        end
        RegRefused: begin
          read_only = 1'b1;
          rdata     = 32'(refused_q[client]);
        end
        RegVarRange:   rdata = params_q[client].var_range;
        RegVarAzimuth: rdata = params_q[client].var_azimuth;
        RegVarDoppler: rdata = params_q[client].var_doppler;
        RegQ:          rdata = params_q[client].q;
        RegGamma:      rdata = params_q[client].gamma;
        RegP0Pos:      rdata = params_q[client].p0_pos;
        RegP0Vel:      rdata = params_q[client].p0_vel;
        RegP0Acc:      rdata = params_q[client].p0_acc;
        RegRMin:       rdata = params_q[client].r_min;
        RegRMax:       rdata = params_q[client].r_max;
        RegMnk: begin
          rdata = {20'b0, params_q[client].k, params_q[client].n, params_q[client].m};
        end
        default: begin
          if (offset >= RegComplBase && offset < RegComplPop && offset[1:0] == 2'b00) begin
            read_only = 1'b1;
            live_select[client].completion[ComplIndexWidth'((offset - RegComplBase) >> 2)] = 1'b1;
          end else begin
            hit = 1'b0;
          end
        end
      endcase
    end
  end

  logic slverr;

  assign slverr = !hit
               || (write && read_only)
               || (write && global_page && !privileged)
               || (write && refused);

  // REGISTERED DECODE
  // These flops have no reset, so that a setup phase in the last cycle of
  // reset is decoded for the access phase in the first cycle after it.
  // access_q marks the access phase for the register writes, which keeps
  // PSEL and PENABLE off the enables of every register. A transfer goes on
  // after every cycle with PSEL high except the one that completes it.
  logic                   access_q;
  logic                   write_q;
  logic [           31:0] wdata_q;
  logic [           11:0] offset_q;
  logic                   global_page_q;
  logic                   client_page_q;
  index_t                 client_q;
  logic                   weight_hit_q;
  index_t                 weight_client_q;
  logic                   stage_hit_q;
  index_t                 part_client_q;
  logic [           11:0] part_field_q;
  logic                   slverr_q;
  logic [           31:0] rdata_q;
  logic                   fault_select_q;
  live_select_t           live_select_q [Clients];
  logic [    Clients-1:0] push_select_q;
  logic [    Clients-1:0] pop_select_q;
  logic [    Clients-1:0] clear_select_q;
  logic [    Clients-1:0] commit_select_q;

  always_ff @(posedge clk_i) begin
    access_q        <= apb_req_i.psel && !(access && apb_rsp_o.pready);
    write_q         <= write;
    wdata_q         <= wdata;
    offset_q        <= offset;
    global_page_q   <= global_page;
    client_page_q   <= client_page;
    client_q        <= client;
    weight_hit_q    <= weight_hit;
    weight_client_q <= weight_client;
    stage_hit_q     <= stage_hit;
    part_client_q   <= part_client;
    part_field_q    <= part_field;
    slverr_q        <= slverr;
    rdata_q         <= write ? '0 : rdata;
    fault_select_q  <= fault_select && !write;
    for (int unsigned c = 0; c < Clients; c++) begin
      live_select_q[c] <= write ? '0 : live_select[c];
    end
    push_select_q   <= write ? push_select : '0;
    pop_select_q    <= write ? pop_select : '0;
    clear_select_q  <= write ? clear_select : '0;
    commit_select_q <= write ? commit_select : '0;
  end

  // ACCESS PHASE
  logic [       31:0] live_rdata;
  logic               push_refused;
  logic               commit_refused;

  // Only one client's words are ever selected, so its queue's valid gates
  // the whole completion read.
  always_comb begin
    logic [31:0] completion;
    logic        completion_valid;

    live_rdata       = fault_select_q ? 32'(fault_q) : '0;
    completion       = '0;
    completion_valid = 1'b0;
    for (int unsigned c = 0; c < Clients; c++) begin
      if (live_select_q[c].ctrl || live_select_q[c].status) begin
        live_rdata[1] |= soft_reset_busy_i[c];
      end
      if (live_select_q[c].status) begin
        live_rdata |= {
          19'b0,
          irq_status_i[c],
          1'b0,
          compl_level_i[c],
          1'b0,
          desc_level_i[c],
          3'b0,
          frame_busy_i[c]
        };
      end
      if (live_select_q[c].irq_status) begin
        live_rdata |= 32'(irq_status_i[c]);
      end
      if (live_select_q[c].engine_cycles) begin
        live_rdata |= 32'(engine_cycles_i[c]);
      end
      if (live_select_q[c].frames) begin
        live_rdata |= 32'(frames_i[c]);
      end
      for (int unsigned word = 0; word < ComplWords; word++) begin
        if (live_select_q[c].completion[word]) begin
          completion |= compl_word(compl_head_i[c], word);
        end
      end
      completion_valid |= (live_select_q[c].completion != '0) && compl_valid_i[c];
    end
    if (completion_valid) begin
      live_rdata |= completion;
    end
  end

  assign push_refused   = |(push_select_q & ~push_ok_i) || |(push_select_q & soft_reset_busy_i);
  assign commit_refused = |(commit_select_q & ~commit_ready_i);

  logic write_ok;

  assign write_ok = access_q && write_q && !slverr_q;

  always_comb begin
    apb_rsp_o         = '0;
    // Answer nothing while in reset, then every access in its access phase
    apb_rsp_o.pready  = rst_ni;
    apb_rsp_o.pslverr = access && (slverr_q || push_refused || commit_refused);
    apb_rsp_o.prdata  = access ? (rdata_q | live_rdata) : '0;
  end

  // GLOBAL PAGE WRITES
  logic global_write;

  assign global_write = write_ok && global_page_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      global_enable_q <= 1'b0;
      quantum_q       <= ResetQuantum;
      for (int unsigned c = 0; c < Clients; c++) begin
        weight_q[c] <= ResetWeight;
        stage_q[c]  <= reset_partition(c);
      end
    end else if (global_write) begin
      if (offset_q == RegEnable) begin
        global_enable_q <= wdata_q[0];
      end
      if (offset_q == RegQuantum) begin
        quantum_q <= wdata_q[QuantumWidth-1:0];
      end
      if (weight_hit_q) begin
        weight_q[weight_client_q] <= wdata_q[WeightWidth-1:0];
      end
      if (stage_hit_q) begin
        case (part_field_q)
          PartTrackFirst: stage_q[part_client_q].first <= wdata_q[SlotWidth-1:0];
          PartTrackLast:  stage_q[part_client_q].last <= wdata_q[SlotWidth-1:0];
          PartBaseLo:     stage_q[part_client_q].base[31:0] <= wdata_q;
          PartBaseHi:     stage_q[part_client_q].base[63:32] <= wdata_q;
          PartLimitLo:    stage_q[part_client_q].limit[31:0] <= wdata_q;
          default:        stage_q[part_client_q].limit[63:32] <= wdata_q;
        endcase
      end
    end
  end

  // A fault in the cycle of a clear leaves the bit set
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_q <= '0;
    end else begin
      fault_q <= guard_fault_i | track_fault_i
               | (fault_q & ~((global_write && offset_q == RegFault) ? wdata_q[Clients-1:0] : '0));
    end
  end

  assign commit_valid_o  = access && |(commit_select_q & commit_ready_i);
  assign commit_client_o = ClientWidth'(wdata_q);

  // CLIENT PAGE WRITES
  logic [Clients-1:0] client_write;

  always_comb begin
    for (int unsigned c = 0; c < Clients; c++) begin
      client_write[c] = write_ok && client_page_q && (client_q == index_t'(c));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned c = 0; c < Clients; c++) begin
        enable_q[c] <= 1'b0;
        soft_reset_q[c] <= 1'b0;
        desc_lo_q[c] <= '0;
        desc_hi_q[c] <= '0;
        irq_enable_q[c] <= 1'b0;
        refused_q[c] <= '0;
        params_q[c] <= '{
          var_range: ResetVarRange,
          var_azimuth: ResetVarAzimuth,
          var_doppler: ResetVarDoppler,
          q: ResetQ,
          gamma: ResetGamma,
          p0_pos: ResetP0Pos,
          p0_vel: ResetP0Vel,
          p0_acc: ResetP0Acc,
          r_min: ResetRMin,
          r_max: ResetRMax,
          m: ResetM,
          n: ResetN,
          k: ResetK
        };
      end
    end else begin
      for (int unsigned c = 0; c < Clients; c++) begin
        soft_reset_q[c] <= client_write[c] && (offset_q == RegCtrl) && wdata_q[CtrlSoftReset]
                        && !soft_reset_busy_i[c] && !soft_reset_q[c];

        // DESC_HI takes the written value even when the push is refused
        if (access_q && push_select_q[c]) begin
          desc_hi_q[c] <= wdata_q;
        end
        if (access_q && push_select_q[c]
            && (slverr_q || !push_ok_i[c] || soft_reset_busy_i[c])) begin
          refused_q[c] <= refused_q[c] + 1'b1;
        end

        if (client_write[c]) begin
          case (offset_q)
            RegCtrl:       enable_q[c] <= wdata_q[CtrlEnable];
            RegDescLo:     desc_lo_q[c] <= wdata_q;
            RegIrqEnable:  irq_enable_q[c] <= wdata_q[0];
            RegVarRange:   params_q[c].var_range <= wdata_q;
            RegVarAzimuth: params_q[c].var_azimuth <= wdata_q;
            RegVarDoppler: params_q[c].var_doppler <= wdata_q;
            RegQ:          params_q[c].q <= wdata_q;
            RegGamma:      params_q[c].gamma <= wdata_q;
            RegP0Pos:      params_q[c].p0_pos <= wdata_q;
            RegP0Vel:      params_q[c].p0_vel <= wdata_q;
            RegP0Acc:      params_q[c].p0_acc <= wdata_q;
            RegRMin:       params_q[c].r_min <= wdata_q;
            RegRMax:       params_q[c].r_max <= wdata_q;
            RegMnk: begin
              params_q[c].m <= wdata_q[3:0];
              params_q[c].n <= wdata_q[7:4];
              params_q[c].k <= wdata_q[11:8];
            end
            default:       ;
          endcase
        end
      end
    end
  end

  // PUSH, POP AND INTERRUPT CLEAR
  always_comb begin
    for (int unsigned c = 0; c < Clients; c++) begin
      push_valid_o[c] = access && push_select_q[c] && !slverr_q && !soft_reset_busy_i[c];
      compl_pop_o[c] = access && pop_select_q[c];
      irq_clear_o[c] = access && clear_select_q[c];
    end
  end

  assign push_entry_o.addr   = {wdata_q, desc_lo_q[client_q]};
  assign push_entry_o.params = params_q[client_q];

  // OUTPUTS
  assign global_enable_o     = global_enable_q;
  assign quantum_o           = quantum_q;
  assign weight_o            = weight_q;
  assign stage_o             = stage_q;
  assign client_enable_o     = enable_q;
  assign soft_reset_o        = soft_reset_q;
  assign irq_enable_o        = irq_enable_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); a_ready :
  assert property (apb_rsp_o.pready);
  a_setup_before_access :
  assert property (apb_req_i.psel && !apb_req_i.penable |=> apb_req_i.psel && apb_req_i.penable);
  a_access_stable :
  assert property (apb_req_i.psel && !apb_req_i.penable |=> $stable(
    {apb_req_i.paddr, apb_req_i.pwrite, apb_req_i.pwdata, apb_req_i.pprot}
  ));
  a_push_onehot :
  assert property ($onehot0(push_valid_o));
  a_commit_privileged :
  assert property (commit_valid_o |-> privileged && commit_index_ok);
  a_soft_reset_pulse :
  assert property (soft_reset_o != '0 |=> (soft_reset_o & $past(soft_reset_o)) == '0);
  a_weights_nonzero :
  assert property (weight_q[0] != '0);
  a_quantum_nonzero :
  assert property (quantum_q != '0);
`endif

endmodule
