// Frame sequencer of the range-Doppler engine: fetch, check, passes, errors and completions.
module ovf_rdp_seq
  import ovf_rdp_pkg::*;
#(
  parameter ovf_rdp_cfg_t Cfg = RdpDefaultCfg
) (
  input  logic                            clk_i,
  // Assertions disable on the reset, which is not a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  input  logic                            rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  // Host
  input  rdp_window_t                     window_i,
  input  logic                            soft_reset_i,
  output logic                            resetting_o,
  output logic                            busy_o,
  // Queues
  input  logic                            desc_valid_i,
  input  logic           [ AddrWidth-1:0] desc_addr_i,
  output logic                            desc_pop_o,
  output logic                            post_o,
  output rdp_compl_t                      post_data_o,
  // AXI manager
  output logic                            rd_seg_valid_o,
  output rdp_segment_t                    rd_seg_o,
  input  logic                            rd_seg_ready_i,
  input  logic                            rd_beat_valid_i,
  input  rdp_read_beat_t                  rd_beat_i,
  output logic                            cube_seg_valid_o,
  output rdp_segment_t                    cube_seg_o,
  input  logic                            cube_seg_ready_i,
  output logic                            power_seg_valid_o,
  output rdp_segment_t                    power_seg_o,
  input  logic                            power_seg_ready_i,
  output logic                            stop_o,
  input  rdp_bus_error_t                  error_i,
  input  logic                            rd_idle_i,
  input  logic                            wr_idle_i,
  // Datapath
  output logic                            clear_o,
  output logic                            start_o,
  output logic                            cfar_start_o,
  output rdp_pass_cfg_t                   pass_o,
  output rdp_desc_t                       desc_o,
  output logic                            drain_o,
  input  logic                            fft_in_valid_i,
  input  logic                            fft_in_ready_i,
  input  logic                            fft_out_valid_i,
  input  logic                            fft_out_ready_i,
  input  logic                            tile_idle_i,
  input  logic                            fft_idle_i,
  input  logic                            integ_idle_i,
  input  logic                            records_done_i,
  input  logic           [CountWidth-1:0] detections_i,
  input  logic                            overflow_i,
  input  logic           [           1:0] window_sat_i,
  input  logic           [           4:0] fft_sat_i,
  input  logic                            power_sat_i
);

  localparam int unsigned VectorWidth = SizeWidth + ChirpWidth;
  localparam int unsigned SettleCycles = 4;  // idle flags must hold this long
  localparam int unsigned SettleWidth = $clog2(SettleCycles);
  localparam int unsigned BeatIndexWidth = $clog2(DescBeats);
  localparam logic [CountWidth-1:0] CountMax = '1;

  typedef logic [AddrWidth-1:0] addr_t;
  typedef logic [VectorWidth-1:0] vector_t;
  typedef logic [DescBeats-1:0][63:0] desc_words_t;

  typedef enum logic [3:0] {
    SeqIdle         = 4'd0,
    SeqDescWindow   = 4'd1,
    SeqFetch        = 4'd2,
    SeqFetchWait    = 4'd3,
    SeqDecode       = 4'd4,
    SeqCheck        = 4'd5,
    SeqRangeStart   = 4'd6,
    SeqRange        = 4'd7,
    SeqDopplerStart = 4'd8,
    SeqDoppler      = 4'd9,
    SeqStop         = 4'd10,
    SeqClear        = 4'd11,
    SeqPost         = 4'd12,
    SeqResetPop     = 4'd13,
    SeqResetPost    = 4'd14
  } seq_state_e;

  seq_state_e                         state_q;
  seq_state_e                         state_d;

  // FRAME STATE
  logic                               resetting_q;
  logic                               frame_q;  // popped and not yet posted
  addr_t                              desc_addr_q;
  desc_words_t                        words_q;
  logic          [BeatIndexWidth-1:0] beat_index_q;
  rdp_desc_t                          desc_q;
  logic                               fetched_q;
  logic                               ended_q;
  rdp_status_e                        end_status_q;
  logic          [               3:0] end_detail_q;
  rdp_phase_e                         phase_q;
  rdp_pass_cfg_t                      pass_q;
  logic          [   SettleWidth-1:0] settle_q;
  logic                               check_start_q;
  logic          [      LogWidth-1:0] n_log_q;
  logic          [      LogWidth-1:0] c_log_q;

  // Check results
  logic                               check_done;
  rdp_status_e                        check_status;
  logic          [               3:0] check_detail;
  vector_t                            chirp_vectors;
  vector_t                            bin_vectors;

  // Walkers
  logic                               rd_walk_start;
  logic                               cube_walk_start;
  logic                               power_walk_start;
  logic                               rd_walk_valid;
  rdp_segment_t                       rd_walk_seg;
  logic                               rd_walk_busy;
  logic                               cube_walk_busy;
  logic                               power_walk_busy;

  // Decisions
  logic                               abort;
  logic                               bus_error;
  logic                               fetch_valid;
  logic                               fetch_last;
  logic                               in_pass;
  logic                               out_done;
  logic                               in_done;
  logic                               pass_quiet;
  logic                               stop_quiet;
  logic                               settled;
  logic                               desc_outside;
  rdp_status_e                        error_status;
  logic          [               3:0] error_detail;

  assign abort      = resetting_q || soft_reset_i;
  assign bus_error  = error_i.valid;
  assign fetch_last = fetch_valid && beat_index_q == BeatIndexWidth'(DescBeats - 1);
  assign in_pass    = state_q inside {SeqRange, SeqDoppler};

  // Descriptor beats
  assign fetch_valid = rd_beat_valid_i && rd_beat_i.kind == ReadFetch;

  // DESCRIPTOR WINDOW
  logic [AddrWidth:0] desc_last;

  assign desc_last    = {1'b0, desc_addr_q} + (AddrWidth + 1)'(DescBytes - 1);
  assign desc_outside = desc_addr_q < window_i.base || desc_last > {1'b0, window_i.limit};

  // BUS ERRORS
  // A refused descriptor fetch keeps the descriptor's own detail
  always_comb begin
    if (error_i.local_refusal) begin
      error_status = StatusWindow;
      error_detail = (phase_q == PhaseFetch) ? 4'(BufferDescriptor) : 4'(BufferBurst);
    end else if (error_i.write) begin
      error_status = StatusWriteError;
      error_detail = {2'b00, error_i.resp};
    end else begin
      error_status = StatusReadError;
      error_detail = {2'b00, error_i.resp};
    end
  end

  // SETTLING
  // The unit idle flags are registered at different depths, so an end is
  // taken only after its condition has held for SettleCycles cycles.
  assign pass_quiet = !rd_walk_busy && !cube_walk_busy && !power_walk_busy && out_done
                   && rd_idle_i && wr_idle_i && tile_idle_i && fft_idle_i && integ_idle_i
                   && (!(pass_q.doppler && desc_q.cfar) || records_done_i);
  assign stop_quiet = rd_idle_i && wr_idle_i;
  assign settled = settle_q == SettleWidth'(SettleCycles - 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settle_q <= '0;
    end else if (state_d != state_q) begin
      settle_q <= '0;
    end else if ((in_pass && pass_quiet) || (state_q == SeqStop && stop_quiet)) begin
      if (!settled) settle_q <= settle_q + 1'b1;
    end else begin
      settle_q <= '0;
    end
  end

  // STATE MACHINE
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      SeqIdle: begin
        if (abort) state_d = SeqStop;
        else if (desc_valid_i) state_d = SeqDescWindow;
      end
      SeqDescWindow: begin
        if (abort) state_d = SeqStop;
        else if (desc_outside) state_d = SeqPost;
        else state_d = SeqFetch;
      end
      SeqFetch: begin
        if (rd_seg_ready_i) state_d = SeqFetchWait;
      end
      SeqFetchWait: begin
        if (abort || bus_error) state_d = SeqStop;
        else if (fetch_last) state_d = SeqDecode;
      end
      SeqDecode: begin
        state_d = abort ? SeqStop : SeqCheck;
      end
      SeqCheck: begin
        if (abort) state_d = SeqStop;
        else if (check_done && check_status != StatusOk) state_d = SeqPost;
        else if (check_done && desc_q.range_pass) state_d = SeqRangeStart;
        else if (check_done) state_d = SeqDopplerStart;
      end
      SeqRangeStart: begin
        state_d = SeqRange;
      end
      SeqRange: begin
        if (abort || bus_error) state_d = SeqStop;
        else if (settled && pass_quiet) begin
          state_d = desc_q.doppler_pass ? SeqDopplerStart : SeqPost;
        end
      end
      SeqDopplerStart: begin
        state_d = SeqDoppler;
      end
      SeqDoppler: begin
        if (abort || bus_error) state_d = SeqStop;
        else if (settled && pass_quiet) state_d = SeqPost;
      end
      SeqStop: begin
        if (settled && stop_quiet) state_d = SeqClear;
      end
      SeqClear: begin
        state_d = frame_q ? SeqPost : SeqResetPop;
      end
      SeqPost: begin
        state_d = abort ? SeqResetPop : SeqIdle;
      end
      SeqResetPop: begin
        state_d = desc_valid_i ? SeqResetPost : SeqIdle;
      end
      SeqResetPost: begin
        state_d = SeqResetPop;
      end
      default: state_d = SeqIdle;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= SeqIdle;
    end else begin
      state_q <= state_d;
    end
  end

  // FRAME REGISTERS
  // Write flags count only with the Doppler pass
  rdp_desc_t decoded;

  always_comb begin
    decoded                    = desc_decode(words_q);
    decoded.write_doppler_cube = decoded.write_doppler_cube && decoded.doppler_pass;
    decoded.write_power_map    = decoded.write_power_map && decoded.doppler_pass;
  end

  logic pop_frame;
  logic enter_range;
  logic enter_doppler;

  assign pop_frame     = state_q == SeqIdle && state_d == SeqDescWindow;
  assign enter_range   = state_d == SeqRangeStart && state_q != SeqRangeStart;
  assign enter_doppler = state_d == SeqDopplerStart && state_q != SeqDopplerStart;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resetting_q   <= 1'b0;
      frame_q       <= 1'b0;
      desc_addr_q   <= '0;
      words_q       <= '0;
      beat_index_q  <= '0;
      desc_q        <= '0;
      fetched_q     <= 1'b0;
      ended_q       <= 1'b0;
      end_status_q  <= StatusOk;
      end_detail_q  <= '0;
      phase_q       <= PhaseFetch;
      pass_q        <= '0;
      check_start_q <= 1'b0;
      n_log_q       <= '0;
      c_log_q       <= '0;
    end else begin
      check_start_q <= state_q == SeqDecode && state_d == SeqCheck;

      // soft reset
      if (soft_reset_i) begin
        resetting_q <= 1'b1;
      end else if (state_q == SeqResetPop && !desc_valid_i) begin
        resetting_q <= 1'b0;
      end

      // pop and fetch
      if (pop_frame) begin
        frame_q      <= 1'b1;
        desc_addr_q  <= desc_addr_i;
        beat_index_q <= '0;
        fetched_q    <= 1'b0;
        ended_q      <= 1'b0;
        end_status_q <= StatusOk;
        end_detail_q <= '0;
        phase_q      <= PhaseFetch;
      end
      if (state_q == SeqFetchWait && fetch_valid) begin
        words_q[beat_index_q] <= rd_beat_i.data;
        beat_index_q          <= beat_index_q + 1'b1;
      end

      if (state_q == SeqDecode) begin
        desc_q    <= decoded;
        fetched_q <= 1'b1;
      end
      if (check_start_q) begin
        n_log_q <= size_log2(desc_q.n);
        c_log_q <= size_log2(SizeWidth'(desc_q.c));
      end

      // passes
      if (enter_range) begin
        phase_q <= PhaseRange;
        pass_q <= '{
            doppler: 1'b0,
            size_log: n_log_q,
            samples: desc_q.ns,
            scale: desc_q.range_scale
        };
      end
      if (enter_doppler) begin
        phase_q <= PhaseDoppler;
        pass_q <= '{
            doppler: 1'b1,
            size_log: c_log_q,
            samples: SizeWidth'(desc_q.nc),
            scale: MaxFftLog'(desc_q.doppler_scale)
        };
      end

      // first end of the frame
      if (frame_q && !ended_q && state_q != SeqPost) begin
        if (state_q == SeqDescWindow && !abort && desc_outside) begin
          ended_q      <= 1'b1;
          end_status_q <= StatusWindow;
          end_detail_q <= 4'(BufferDescriptor);
        end else if (state_q == SeqCheck && !abort && check_done && check_status != StatusOk) begin
          ended_q      <= 1'b1;
          end_status_q <= check_status;
          end_detail_q <= check_detail;
        end else if (abort) begin
          ended_q      <= 1'b1;
          end_status_q <= StatusAborted;
          end_detail_q <= '0;
        end else if (bus_error) begin
          ended_q      <= 1'b1;
          end_status_q <= error_status;
          end_detail_q <= error_detail;
        end
      end

      if (state_q == SeqPost) begin
        frame_q <= 1'b0;
      end
    end
  end

  assign resetting_o = resetting_q;
  assign busy_o      = frame_q;
  assign desc_pop_o  = pop_frame || (state_q == SeqResetPop && desc_valid_i);
  assign stop_o      = state_q inside {SeqStop, SeqClear} || resetting_q || bus_error;
  assign clear_o     = state_q == SeqClear;

  // DESCRIPTOR CHECK
  ovf_rdp_check #(
    .Cfg(Cfg)
  ) u_check (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .start_i        (check_start_q),
    .desc_i         (desc_q),
    .window_i       (window_i),
    .done_o         (check_done),
    .status_o       (check_status),
    .detail_o       (check_detail),
    .chirp_vectors_o(chirp_vectors),
    .bin_vectors_o  (bin_vectors)
  );

  // SEGMENT WALKS
  // Range pass: chirps of channel 0, then channel 1, and so on. Doppler pass:
  // tiles of eight range bins, channels, then chirps or bins.
  logic                     doppler;
  addr_t                    four_n;
  addr_t                    four_c;
  addr_t                    four_cn;
  addr_t                    four_ca;
  addr_t                    tile_cube_step;
  addr_t                    tile_map_step;
  logic  [  ChirpWidth-1:0] tiles;
  logic  [  ChirpWidth-1:0] nc;
  logic  [  ChirpWidth-1:0] channels;
  logic  [SegBeatWidth-1:0] adc_beats;

  assign doppler = pass_q.doppler;
  assign four_n = addr_t'(1) << (2 + n_log_q);
  assign four_c = addr_t'(1) << (2 + c_log_q);
  assign four_cn = addr_t'(1) << (2 + n_log_q + c_log_q);
  assign four_ca = addr_t'(desc_q.channels) << (2 + c_log_q);
  assign tile_cube_step = addr_t'(desc_q.channels) << (5 + c_log_q);
  assign tile_map_step = addr_t'(1) << (5 + c_log_q);
  assign tiles = ChirpWidth'(desc_q.r_bins >> 3);
  assign nc = desc_q.nc;
  assign channels = desc_q.channels;
  assign adc_beats = (SegBeatWidth'(desc_q.ns) + 1'b1) >> 1;

  assign rd_walk_start = state_q inside {SeqRangeStart, SeqDopplerStart};
  assign cube_walk_start  = state_q == SeqRangeStart
                         || (state_q == SeqDopplerStart && desc_q.write_doppler_cube);
  assign power_walk_start = state_q == SeqDopplerStart && desc_q.write_power_map;

  ovf_rdp_addr u_rd_walk (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .clear_i       (clear_o),
    .start_i       (rd_walk_start),
    .stop_i        (stop_o),
    .base_i        (doppler ? desc_q.range_cube_addr : desc_q.adc_addr),
    .inner_step_i  (doppler ? four_n : addr_t'(desc_q.chirp_stride)),
    .middle_step_i (doppler ? four_cn : addr_t'(desc_q.chan_stride)),
    .outer_step_i  (addr_t'(TileBins * 4)),
    .inner_count_i (nc),
    .middle_count_i(channels),
    .outer_count_i (doppler ? tiles : ChirpWidth'(1)),
    .beats_i       (doppler ? SegBeatWidth'(TileBins / 2) : adc_beats),
    .kind_i        (doppler ? ReadTile : ReadSamples),
    .seg_valid_o   (rd_walk_valid),
    .seg_o         (rd_walk_seg),
    .seg_ready_i   (rd_seg_ready_i && !(state_q == SeqFetch)),
    .busy_o        (rd_walk_busy)
  );

  ovf_rdp_addr u_cube_walk (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .clear_i       (clear_o),
    .start_i       (cube_walk_start),
    .stop_i        (stop_o),
    .base_i        (doppler ? desc_q.doppler_cube_addr : desc_q.range_cube_addr),
    .inner_step_i  (doppler ? four_ca : four_n),
    .middle_step_i (doppler ? four_c : four_cn),
    .outer_step_i  (tile_cube_step),
    .inner_count_i (doppler ? ChirpWidth'(TileBins) : nc),
    .middle_count_i(channels),
    .outer_count_i (doppler ? tiles : ChirpWidth'(1)),
    .beats_i       (doppler ? SegBeatWidth'(desc_q.c >> 1) : SegBeatWidth'(desc_q.n >> 1)),
    .kind_i        (ReadSamples),
    .seg_valid_o   (cube_seg_valid_o),
    .seg_o         (cube_seg_o),
    .seg_ready_i   (cube_seg_ready_i),
    .busy_o        (cube_walk_busy)
  );

  ovf_rdp_addr u_power_walk (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .clear_i       (clear_o),
    .start_i       (power_walk_start),
    .stop_i        (stop_o),
    .base_i        (desc_q.power_map_addr),
    .inner_step_i  (tile_map_step),
    .middle_step_i ('0),
    .outer_step_i  ('0),
    .inner_count_i (tiles),
    .middle_count_i(ChirpWidth'(1)),
    .outer_count_i (ChirpWidth'(1)),
    .beats_i       (SegBeatWidth'(desc_q.c) << 2),
    .kind_i        (ReadSamples),
    .seg_valid_o   (power_seg_valid_o),
    .seg_o         (power_seg_o),
    .seg_ready_i   (power_seg_ready_i),
    .busy_o        (power_walk_busy)
  );

  // READ PORT
  // The fetch and the pass reads never overlap
  assign rd_seg_valid_o = (state_q == SeqFetch) || rd_walk_valid;
  assign rd_seg_o = (state_q == SeqFetch) ?
      '{addr: desc_addr_q, beats: SegBeatWidth'(DescBeats), kind: ReadFetch}
      : rd_walk_seg;

  // DATAPATH CONTROL
  // Vectors are counted into and out of the FFT. The last input of a pass
  // raises drain, and the last output ends the datapath part of the pass.
  logic    [MaxFftLog-1:0] size_mask_q;
  logic    [MaxFftLog-1:0] in_sample_q;
  logic    [MaxFftLog-1:0] out_sample_q;
  vector_t                 in_vector_q;
  vector_t                 out_vector_q;
  vector_t                 vectors_q;
  logic                    drain_q;
  logic                    fft_in_fire;
  logic                    fft_out_fire;

  assign fft_in_fire  = fft_in_valid_i && fft_in_ready_i;
  assign fft_out_fire = fft_out_valid_i && fft_out_ready_i;

  assign in_done  = in_vector_q == vectors_q;
  assign out_done = out_vector_q == vectors_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      size_mask_q  <= '0;
      in_sample_q  <= '0;
      out_sample_q <= '0;
      in_vector_q  <= '0;
      out_vector_q <= '0;
      vectors_q    <= '0;
    end else if (enter_range || enter_doppler) begin
      size_mask_q  <= MaxFftLog'((1 << (enter_doppler ? c_log_q : n_log_q)) - 1);
      in_sample_q  <= '0;
      out_sample_q <= '0;
      in_vector_q  <= '0;
      out_vector_q <= '0;
      vectors_q    <= enter_doppler ? bin_vectors : chirp_vectors;
    end else begin
      if (fft_in_fire && !in_done) begin
        in_sample_q <= in_sample_q + 1'b1;
        if (in_sample_q == size_mask_q) begin
          in_sample_q <= '0;
          in_vector_q <= in_vector_q + 1'b1;
        end
      end
      if (fft_out_fire && !out_done) begin
        out_sample_q <= out_sample_q + 1'b1;
        if (out_sample_q == size_mask_q) begin
          out_sample_q <= '0;
          out_vector_q <= out_vector_q + 1'b1;
        end
      end
    end
  end

  assign start_o      = rd_walk_start;
  assign cfar_start_o = state_q == SeqDopplerStart && desc_q.cfar;
  assign pass_o       = pass_q;
  assign desc_o       = desc_q;
  assign drain_o      = drain_q;

  // Drain comes a cycle after the last input, from a flop, as it steers the
  // advance of every FFT stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_q <= 1'b0;
    end else begin
      drain_q <= in_pass && in_done && !(enter_range || enter_doppler);
    end
  end

  // COUNTERS
  // Window and FFT saturations go to the running pass. Counts freeze at the
  // first end of a frame, before the wind-down of an error or an abort, and
  // every count stops at its largest value.
  function automatic logic [CountWidth-1:0] add_sat(input logic [CountWidth-1:0] count,
                                                    input logic [5:0] increment);
    logic [CountWidth:0] sum;
    sum = {1'b0, count} + (CountWidth + 1)'(increment);
    return sum[CountWidth] ? CountMax : sum[CountWidth-1:0];
  endfunction

  logic [           5:0] sat_q;  // window and FFT clamps of one cycle
  logic                  sat_doppler_q;
  logic                  power_sat_q;
  logic [CountWidth-1:0] range_sat_count_q;
  logic [CountWidth-1:0] doppler_sat_count_q;
  logic [CountWidth-1:0] power_sat_count_q;
  logic [CountWidth-1:0] cycles_q;
  logic [CountWidth-1:0] detections_q;
  logic                  overflow_q;
  logic                  records_live_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sat_q               <= '0;
      sat_doppler_q       <= 1'b0;
      power_sat_q         <= 1'b0;
      range_sat_count_q   <= '0;
      doppler_sat_count_q <= '0;
      power_sat_count_q   <= '0;
      cycles_q            <= '0;
      detections_q        <= '0;
      overflow_q          <= 1'b0;
      records_live_q      <= 1'b0;
    end else if (pop_frame) begin
      sat_q               <= '0;
      power_sat_q         <= 1'b0;
      range_sat_count_q   <= '0;
      doppler_sat_count_q <= '0;
      power_sat_count_q   <= '0;
      cycles_q            <= '0;
      detections_q        <= '0;
      overflow_q          <= 1'b0;
      records_live_q      <= 1'b0;
    end else begin
      sat_q         <= 6'(window_sat_i) + 6'(fft_sat_i);
      sat_doppler_q <= pass_q.doppler;
      power_sat_q   <= power_sat_i;
      if (frame_q) begin
        cycles_q <= add_sat(cycles_q, 6'd1);
      end
      if (frame_q && !ended_q) begin
        if (sat_doppler_q) doppler_sat_count_q <= add_sat(doppler_sat_count_q, sat_q);
        else range_sat_count_q <= add_sat(range_sat_count_q, sat_q);
        power_sat_count_q <= add_sat(power_sat_count_q, 6'(power_sat_q));
      end

      if (cfar_start_o) begin
        records_live_q <= 1'b1;
      end else if (clear_o || state_q == SeqPost) begin
        records_live_q <= 1'b0;
      end
      if (records_live_q && !ended_q) begin
        detections_q <= detections_i;
        overflow_q   <= overflow_i;
      end
    end
  end

  // COMPLETION
  always_comb begin
    post_data_o = '0;
    if (state_q == SeqPost) begin
      post_data_o.status              = ended_q ? end_status_q : StatusOk;
      post_data_o.detail              = ended_q ? end_detail_q : '0;
      post_data_o.phase               = phase_q;
      post_data_o.overflow            = overflow_q;
      post_data_o.tag                 = fetched_q ? desc_q.tag : '0;
      post_data_o.detections          = detections_q;
      post_data_o.range_saturations   = range_sat_count_q;
      post_data_o.doppler_saturations = doppler_sat_count_q;
      post_data_o.power_saturations   = power_sat_count_q;
      post_data_o.cycles              = cycles_q;
    end else begin
      post_data_o.status = StatusAborted;
      post_data_o.phase  = PhaseFetch;
    end
  end

  assign post_o = state_q inside {SeqPost, SeqResetPost};

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  logic reserved_q;  // a completion entry is held for a popped frame
  logic stop_past_q;
  logic rd_held_q;
  logic cube_held_q;
  logic power_held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserved_q   <= 1'b0;
      stop_past_q  <= 1'b0;
      rd_held_q    <= 1'b0;
      cube_held_q  <= 1'b0;
      power_held_q <= 1'b0;
    end else begin
      if (desc_pop_o) reserved_q <= 1'b1;
      else if (post_o) reserved_q <= 1'b0;
      stop_past_q  <= stop_o;
      rd_held_q    <= rd_seg_valid_o && !rd_seg_ready_i && !clear_o;
      cube_held_q  <= cube_seg_valid_o && !cube_seg_ready_i && !clear_o;
      power_held_q <= power_seg_valid_o && !power_seg_ready_i && !clear_o;
    end
  end

  a_state_legal :
  assert property (state_q inside {SeqIdle, SeqDescWindow, SeqFetch, SeqFetchWait, SeqDecode,
                                   SeqCheck, SeqRangeStart, SeqRange, SeqDopplerStart,
                                   SeqDoppler, SeqStop, SeqClear, SeqPost, SeqResetPop,
                                   SeqResetPost});
  a_post_reserved :
  assert property (post_o |-> reserved_q && !desc_pop_o);
  a_pop_free :
  assert property (desc_pop_o |-> desc_valid_i && !reserved_q);
  a_post_idle :
  assert property (post_o |-> rd_idle_i && wr_idle_i);
  a_clear_idle :
  assert property (clear_o |-> rd_idle_i && wr_idle_i);
  a_no_read_offer_stopped :
  assert property (rd_seg_valid_o && !rd_held_q |-> !stop_past_q);
  a_no_cube_offer_stopped :
  assert property (cube_seg_valid_o && !cube_held_q |-> !stop_past_q);
  a_no_power_offer_stopped :
  assert property (power_seg_valid_o && !power_held_q |-> !stop_past_q);
  a_fetch_alone :
  assert property (state_q == SeqFetch |-> !rd_walk_valid);
  a_read_held :
  assert property (rd_seg_valid_o && !rd_seg_ready_i && !clear_o |=> rd_seg_valid_o && $stable(
      rd_seg_o
  ));
  a_doppler_after_writes :
  assert property (state_q == SeqDopplerStart |-> wr_idle_i && rd_idle_i);
  a_fetch_beats_expected :
  assert property (fetch_valid |-> state_q == SeqFetchWait || state_q == SeqStop);
  a_ok_only_complete :
  assert property (post_o && post_data_o.status == StatusOk |-> in_done && out_done);
  a_no_extra_output :
  assert property (in_pass && out_done |-> !fft_out_fire);
`endif

endmodule
