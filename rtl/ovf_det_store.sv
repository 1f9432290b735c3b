// Two detection buffers of one client with load checks, range fences and range marks.
module ovf_det_store
  import ovf_pkg::*;
  import ovf_gate_pkg::*;
#(
  parameter ovf_cfg_t    Cfg         = OvfDefaultCfg,
  parameter int unsigned ReadLatency = 1
) (
  input  logic                     clk_i,
  // Assertions disable on the reset, which is not a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  input  logic                     rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  input  ovf_buffer_mask_t         clear_i,
  input  f32_t                     r_min_i,             // limits of the loading frame
  input  f32_t                     r_max_i,
  input  logic                     load_start_i,
  input  ovf_buffer_t              load_buffer_i,
  input  logic                     load_beat_valid_i,
  input  ovf_buffer_t              load_beat_buffer_i,  // tag of the beat and of an error
  input  logic [             63:0] load_beat_i,
  input  logic                     load_error_i,
  output logic                     load_done_o,
  output logic [DetCountWidth-1:0] rejected_o,          // of the buffer being loaded
  input  ovf_buffer_t              run_buffer_i,
  output logic [DetCountWidth-1:0] stored_o,
  output f32_t                     fences_o             [FencesPerClient],
  input  logic                     mark_rd_en_i,
  input  logic [FenceIndexWidth-1:0] mark_block_i,
  output f32_t                     marks_o              [MarksPerFence],
  input  logic                     rd_en_i,
  input  logic [     DetWidth-1:0] rd_addr_i,
  output ovf_det_t                 rd_data_o
);

  localparam int unsigned Detections     = Cfg.Detections;
  localparam int unsigned AddrBits       = $clog2(Detections);
  localparam int unsigned Fences         = (Detections + FenceStride - 1) / FenceStride;
  localparam int unsigned FenceBits      = $clog2(FenceStride);
  localparam int unsigned FenceIndexBits = $clog2(FencesPerClient);
  localparam int unsigned DetBits        = $bits(ovf_det_t);
  localparam int unsigned MarkBits       = $clog2(MarkStride);
  localparam int unsigned MarkRowBits    = (Fences > 1) ? $clog2(Fences) : 1;
  localparam int unsigned MarkRowWidth   = MarksPerFence * $bits(f32_t);

  // PER BUFFER
  logic [DetCountWidth-1:0] stored_q   [DetBuffers];
  logic [DetCountWidth-1:0] rejected_q [DetBuffers];
  logic                     error_q    [DetBuffers];  // list rejected, later beats ignored
  f32_t                     fences_q   [DetBuffers][FencesPerClient];

  // LOAD IN PROGRESS
  ovf_buffer_t              load_buffer_q;
  logic                     second_beat_q;  // beat 1 of a detection is next
  logic [     DetWidth-1:0] index_q;        // list index of the next detection
  f32_t                     last_range_q;
  f32_t                     range_q;
  f32_t                     azimuth_q;
  logic                     first_ok_q;     // beat 0 passed its checks

  logic                     write_q;
  ovf_buffer_t              write_buffer_q;
  logic [     AddrBits-1:0] write_addr_q;
  ovf_det_t                 write_data_q;

  // BEAT 0 CHECKS
  f32_t                     beat_range;
  f32_t                     beat_azimuth;
  f32_t                     beat_doppler;
  logic [DetCountWidth-1:0] beat_stored;
  logic                     beat_open;
  logic                     range_ok;
  logic                     azimuth_ok;
  logic                     order_ok;
  logic                     first_ok;
  logic                     accept;
  logic                     full;

  assign beat_range   = load_beat_i[31:0];
  assign beat_azimuth = load_beat_i[63:32];
  assign beat_doppler = load_beat_i[31:0];
  assign beat_stored  = stored_q[load_beat_buffer_i];
  assign beat_open    = load_beat_valid_i && !error_q[load_beat_buffer_i];

  assign range_ok = f32_is_finite(beat_range) && !f32_is_nan(r_min_i) && !f32_is_nan(r_max_i)
                  && f32_le(r_min_i, beat_range) && f32_le(beat_range, r_max_i);
  assign azimuth_ok = f32_is_finite(beat_azimuth) && (beat_azimuth[30:0] <= F32Pi[30:0]);
  assign order_ok = (beat_stored == '0) || f32_le(last_range_q, beat_range);
  assign first_ok = range_ok && azimuth_ok && order_ok;

  // BEAT 1 DECISION
  assign full   = beat_stored >= DetCountWidth'(Detections);
  assign accept = first_ok_q && f32_is_finite(beat_doppler) && !full;

  // SHARED LOAD STATE
  // One list loads at a time, so the beat pairing and the order check are
  // shared by the two buffers and restart with each load.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_buffer_q  <= '0;
      second_beat_q  <= 1'b0;
      index_q        <= '0;
      last_range_q   <= '0;
      range_q        <= '0;
      azimuth_q      <= '0;
      first_ok_q     <= 1'b0;
      write_q        <= 1'b0;
      write_buffer_q <= '0;
      write_addr_q   <= '0;
      write_data_q   <= '0;
    end else begin
      write_q <= 1'b0;

      if (load_start_i) begin
        load_buffer_q <= load_buffer_i;
        second_beat_q <= 1'b0;
        index_q       <= '0;
      end else if (clear_i[load_buffer_q]) begin
        second_beat_q <= 1'b0;
      end else if (beat_open) begin
        second_beat_q <= !second_beat_q;
        if (!second_beat_q) begin
          range_q    <= beat_range;
          azimuth_q  <= beat_azimuth;
          first_ok_q <= first_ok;
        end else begin
          index_q <= index_q + 1'b1;
          if (accept) begin
            write_q        <= 1'b1;
            write_buffer_q <= load_beat_buffer_i;
            write_addr_q   <= AddrBits'(beat_stored);
            write_data_q   <= '{
              range:   range_q,
              azimuth: azimuth_q,
              doppler: beat_doppler,
              index:   index_q
            };
            last_range_q   <= range_q;
          end
        end
      end
    end
  end

  // BUFFER STATE
  for (genvar b = 0; b < DetBuffers; b++) begin : g_state
    logic beat_here;
    logic open;

    assign beat_here = load_beat_buffer_i == ovf_buffer_t'(b);
    assign open      = load_start_i && load_buffer_i == ovf_buffer_t'(b);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        stored_q[b]   <= '0;
        rejected_q[b] <= '0;
        error_q[b]    <= 1'b0;
        for (int f = 0; f < FencesPerClient; f++) begin
          fences_q[b][f] <= F32PosInf;
        end
      end else if (clear_i[b] || open) begin
        stored_q[b]   <= '0;
        rejected_q[b] <= '0;
        error_q[b]    <= 1'b0;
        for (int f = 0; f < FencesPerClient; f++) begin
          fences_q[b][f] <= F32PosInf;
        end
      end else if (load_error_i && beat_here) begin
        // The whole list counts as rejected, so nothing of it stays visible
        error_q[b]  <= 1'b1;
        stored_q[b] <= '0;
        for (int f = 0; f < FencesPerClient; f++) begin
          fences_q[b][f] <= F32PosInf;
        end
      end else if (beat_open && beat_here && second_beat_q) begin
        if (accept) begin
          stored_q[b] <= stored_q[b] + 1'b1;
          if (stored_q[b][FenceBits-1:0] == '0) begin
            fences_q[b][stored_q[b][FenceBits+:FenceIndexBits]] <= range_q;
          end
        end else begin
          rejected_q[b] <= rejected_q[b] + 1'b1;
        end
      end
    end
  end

  assign rejected_o = rejected_q[load_buffer_q];

  // RUN BUFFER COPY
  // The count and fences of the run buffer leave from registers to keep
  // run_buffer_i off the output paths. They lag a change of the run buffer
  // or of its contents by one cycle, which no reader sees, because a frame
  // reads its list only well after its promotion and its load.
  logic [DetCountWidth-1:0] run_stored_q;
  f32_t                     run_fences_q [FencesPerClient];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_stored_q <= '0;
      run_fences_q <= '{default: F32PosInf};
    end else begin
      run_stored_q <= stored_q[run_buffer_i];
      run_fences_q <= fences_q[run_buffer_i];
    end
  end

  assign stored_o = run_stored_q;
  assign fences_o = run_fences_q;

  // RANGE MARKS
  // Row k of a buffer holds the range of the last detection of every group of
  // MarkStride in the block that starts at fence k. Rows are not cleared, so
  // the reader ignores marks at or past the stored count.
  //
  // Where a buffer's rows would need macros, both buffers share one RAM and
  // the buffer picks the top row bit. A GATE mark read always takes the port
  // and the load's mark write waits in a register for a free cycle, so the
  // marks and the cycle they are read in are those of a RAM per buffer and no
  // scan starts elsewhere. Reads come once per GATE step and writes at most
  // one in 4 cycles, so the register never holds two writes. Builds whose
  // rows stay in flops keep a RAM per buffer behind the same register.
  localparam bit          MarkShared   = Fences * MarkRowWidth > ovf_sram_pkg::FlopBits;
  localparam int unsigned MarkRams     = MarkShared ? 1 : DetBuffers;
  localparam int unsigned MarkDepth    = MarkShared ? DetBuffers << MarkRowBits : Fences;
  localparam int unsigned MarkAddrBits = $clog2(MarkDepth);
  localparam int unsigned MarkSlotBits = $clog2(MarksPerFence);

  logic [MarkRowWidth-1:0] mark_rdata [MarkRams];
  logic                    mark_write_new;
  logic                    mark_write;
  logic [MarkRowWidth-1:0] mark_wmask;
  logic [MarkAddrBits-1:0] mark_read_addr;
  logic [MarkAddrBits-1:0] mark_write_addr;
  logic [MarkRowWidth-1:0] mark_row;
  logic                    mark_read_q;
  f32_t                    marks_q [MarksPerFence];

  // Held write
  logic                    held_q;
  ovf_buffer_t             held_buffer_q;
  logic [ MarkRowBits-1:0] held_row_q;
  logic [MarkSlotBits-1:0] held_slot_q;
  f32_t                    held_range_q;

  assign mark_write_new = write_q && write_addr_q[MarkBits-1:0] == '1;
  assign mark_write     = held_q && !mark_rd_en_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q        <= 1'b0;
      held_buffer_q <= '0;
      held_row_q    <= '0;
      held_slot_q   <= '0;
      held_range_q  <= '0;
    end else if (mark_write_new) begin
      held_q        <= 1'b1;
      held_buffer_q <= write_buffer_q;
      held_row_q    <= MarkRowBits'(write_addr_q >> FenceBits);
      held_slot_q   <= write_addr_q[FenceBits-1:MarkBits];
      held_range_q  <= write_data_q.range;
    end else if (mark_write) begin
      held_q <= 1'b0;
    end
  end

  assign load_done_o = !load_beat_valid_i && !write_q && !held_q;

  always_comb begin
    for (int m = 0; m < MarksPerFence; m++) begin
      mark_wmask[m*$bits(f32_t)+:$bits(f32_t)] = {$bits(f32_t){32'(held_slot_q) == m}};
    end
  end

  if (MarkShared) begin : g_mark_shared
    assign mark_read_addr  = {run_buffer_i, MarkRowBits'(mark_block_i)};
    assign mark_write_addr = {held_buffer_q, held_row_q};
    assign mark_row        = mark_rdata[0];
  end else begin : g_mark_split
    ovf_buffer_t buffer_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        buffer_q <= '0;
      end else if (mark_rd_en_i) begin
        buffer_q <= run_buffer_i;
      end
    end

    assign mark_read_addr  = MarkAddrBits'(mark_block_i);
    assign mark_write_addr = MarkAddrBits'(held_row_q);
    assign mark_row        = mark_rdata[buffer_q];
  end

  for (genvar r = 0; r < MarkRams; r++) begin : g_marks
    logic write;
    logic read;

    assign write = mark_write && (MarkShared || held_buffer_q == ovf_buffer_t'(r));
    assign read  = mark_rd_en_i && (MarkShared || run_buffer_i == ovf_buffer_t'(r));

    ovf_sram_1p #(
      .Depth (MarkDepth),
      .Width (MarkRowWidth)
    ) u_marks (
      .clk_i   (clk_i),
      .req_i   (write || read),
      .we_i    (write),
      .addr_i  (read ? mark_read_addr : mark_write_addr),
      .wdata_i ({MarksPerFence{held_range_q}}),
      .wmask_i (mark_wmask),
      .rdata_o (mark_rdata[r])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mark_read_q <= 1'b0;
      marks_q     <= '{default: F32PosInf};
    end else begin
      mark_read_q <= mark_rd_en_i;
      if (mark_read_q) begin
        for (int m = 0; m < MarksPerFence; m++) begin
          marks_q[m] <= mark_row[m*$bits(f32_t)+:$bits(f32_t)];
        end
      end
    end
  end

  assign marks_o = marks_q;

  // BUFFERS
  // The loading frame writes one buffer while the running frame reads the
  // other, so each macro sees a write or a read, never both.
  logic [DetBits-1:0] ram_rdata [DetBuffers];
  ovf_buffer_t        read_buffer_q;

  for (genvar b = 0; b < DetBuffers; b++) begin : g_buffer
    logic                write;
    logic                read;
    logic [AddrBits-1:0] addr;

    assign write = write_q && write_buffer_q == ovf_buffer_t'(b);
    assign read  = rd_en_i && run_buffer_i == ovf_buffer_t'(b);
    assign addr  = write ? write_addr_q : AddrBits'(rd_addr_i);

    ovf_sram_1p #(
      .Depth (Detections),
      .Width (DetBits)
    ) u_buffer (
      .clk_i   (clk_i),
      .req_i   (write || read),
      .we_i    (write),
      .addr_i  (addr),
      .wdata_i (write_data_q),
      .wmask_i ('1),
      .rdata_o (ram_rdata[b])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_buffer_q <= '0;
    end else if (rd_en_i) begin
      read_buffer_q <= run_buffer_i;
    end
  end

  // READ DATA
  // The macros put out data late in the cycle, so a latency of two registers
  // it before the gate unit sees it.
  if (ReadLatency == 2) begin : g_read_flop
    logic     read_q;
    ovf_det_t rd_data_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_q <= 1'b0;
      end else begin
        read_q <= rd_en_i;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rd_data_q <= '0;
      end else if (read_q) begin
        rd_data_q <= ovf_det_t'(ram_rdata[read_buffer_q]);
      end
    end

    assign rd_data_o = rd_data_q;
  end else begin : g_read_direct
    assign rd_data_o = ovf_det_t'(ram_rdata[read_buffer_q]);
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  if (ReadLatency != 1 && ReadLatency != 2) begin : g_latency_check
    $error("ReadLatency must be 1 or 2");
  end

  a_no_write_under_reader: assert property (write_q |-> !(rd_en_i && run_buffer_i == write_buffer_q));
  a_no_mark_write_under_reader: assert property (
    write_q |-> !(mark_rd_en_i && run_buffer_i == write_buffer_q));
  a_held_mark_written: assert property (mark_write_new |-> !(held_q && mark_rd_en_i));
  a_no_held_mark_under_reader: assert property (
    held_q |-> !(mark_rd_en_i && run_buffer_i == held_buffer_q));
  a_mark_block_in_range: assert property (mark_rd_en_i |-> 32'(mark_block_i) < Fences);
  a_beat_in_load_buffer: assert property (load_beat_valid_i |-> load_beat_buffer_i == load_buffer_q);
  a_error_in_load_buffer: assert property (load_error_i |-> load_beat_buffer_i == load_buffer_q);
  a_no_load_under_reader: assert property (load_start_i |-> !(rd_en_i && run_buffer_i == load_buffer_i));
  if (Detections < (1 << DetWidth)) begin : g_read_range
    a_read_in_range: assert property (rd_en_i |-> rd_addr_i < DetWidth'(Detections));
  end
  for (genvar b = 0; b < DetBuffers; b++) begin : g_buffer_checks
    a_stored_bound: assert property (stored_q[b] <= DetCountWidth'(Detections));
    if (Fences < FencesPerClient) begin : g_unused_fences
      a_unused_fences: assert property (fences_q[b][Fences] == F32PosInf);
    end
  end
  a_fences_sorted: assert property (
    !error_q[load_buffer_q] && stored_q[load_buffer_q] != '0
    |-> f32_le(fences_q[load_buffer_q][0], last_range_q));
  a_beat_known: assert property (load_beat_valid_i |-> !$isunknown(load_beat_i));

  // Run buffer copy against the live values
  logic run_copy_current;

  always_comb begin
    run_copy_current = run_stored_q == stored_q[run_buffer_i];
    for (int f = 0; f < FencesPerClient; f++) begin
      run_copy_current &= run_fences_q[f] == fences_q[run_buffer_i][f];
    end
  end

  a_read_sees_run_copy: assert property (rd_en_i || mark_rd_en_i |-> run_copy_current);
`endif

endmodule
