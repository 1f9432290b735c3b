// Output stage of the range-Doppler chain: cube packing and power integration over the channels.
module ovf_rdp_integ
  import ovf_rdp_pkg::*;
#(
  parameter ovf_rdp_cfg_t Cfg = RdpDefaultCfg
) (
  input  logic                           clk_i,
  // Assertions disable on the reset, which is not a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  input  logic                           rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  input  rdp_pass_cfg_t                  pass_i,
  input  rdp_desc_t                      desc_i,
  input  logic                           start_i,
  input  logic                           clear_i,
  input  logic                           sample_valid_i,
  input  rdp_sample_t                    sample_i,
  output logic                           sample_ready_o,
  output logic                           cube_valid_o,
  output logic          [          63:0] cube_beat_o,
  input  logic                           cube_ready_i,
  output logic                           power_valid_o,
  output logic          [          63:0] power_beat_o,
  input  logic                           power_ready_i,
  output logic                           cfar_valid_o,
  output logic          [PowerWidth-1:0] cfar_value_o,
  input  logic                           cfar_ready_i,
  output logic                           sat_o,
  output logic                           idle_o
);

  localparam int unsigned BeatWidth = 64;
  localparam int unsigned BinWidth = $clog2(Cfg.MaxDopplerFft);
  localparam int unsigned RowWidth = $clog2(TileBins);
  localparam int unsigned SetDepth = TileBins * Cfg.MaxDopplerFft;
  localparam int unsigned SetAddrWidth = RowWidth + BinWidth;
  localparam int unsigned ChannelWidth = $clog2(MaxChannels);
  localparam int unsigned SquareWidth = 2 * SampleBits;
  localparam int unsigned ShiftWidth = 5;  // power_shift of the descriptor
  localparam int unsigned CubeDepth = 2;
  localparam int unsigned CubeLevelWidth = $clog2(CubeDepth + 1);
  localparam int unsigned QueueDepth = 4;  // drain read latency plus two
  localparam int unsigned QueueLevelWidth = $clog2(QueueDepth + 1);

  typedef logic [BeatWidth-1:0] beat_t;
  typedef logic [PowerWidth-1:0] power_t;
  typedef logic [SquareWidth-1:0] square_t;
  typedef logic signed [SquareWidth-1:0] product_t;
  typedef logic [SetAddrWidth-1:0] set_addr_t;

  logic unused_desc;
  logic unused_pass;

  assign unused_desc = ^desc_i;
  assign unused_pass = ^{pass_i.samples, pass_i.scale};

  // PASS SETTINGS
  // The settings are static from before start_i, so registered copies serve
  // the pass and keep the configuration inputs off the datapath.
  logic                  doppler_q;
  logic                  cube_enable_q;
  logic                  map_enable_q;
  logic                  cfar_enable_q;
  logic                  drain_enable_q;
  logic [ShiftWidth-1:0] power_shift_q;
  logic [ MaxFftLog-1:0] last_bin_q;
  logic [ChirpWidth-1:0] last_channel_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      doppler_q      <= 1'b0;
      cube_enable_q  <= 1'b0;
      map_enable_q   <= 1'b0;
      cfar_enable_q  <= 1'b0;
      drain_enable_q <= 1'b0;
      power_shift_q  <= '0;
      last_bin_q     <= '0;
      last_channel_q <= '0;
    end else begin
      doppler_q      <= pass_i.doppler;
      cube_enable_q  <= !pass_i.doppler || desc_i.write_doppler_cube;
      map_enable_q   <= desc_i.write_power_map;
      cfar_enable_q  <= desc_i.cfar;
      drain_enable_q <= desc_i.write_power_map || desc_i.cfar;
      power_shift_q  <= desc_i.power_shift;
      last_bin_q     <= ~({MaxFftLog{1'b1}} << pass_i.size_log);
      last_channel_q <= desc_i.channels - 1'b1;
    end
  end

  // VECTOR POSITION
  logic [   MaxFftLog-1:0] bin_q;
  logic [    RowWidth-1:0] row_q;
  logic [ChannelWidth-1:0] channel_q;
  logic                    set_q;  // set that integrates the current tile
  logic                    vector_last;
  logic                    row_last;
  logic                    channel_last;
  logic                    tile_last;
  logic                    take;
  logic                    cube_full;
  logic [             1:0] draining_q;  // handed over and not yet read out

  assign vector_last    = bin_q == last_bin_q;
  assign row_last       = row_q == RowWidth'(TileBins - 1);
  assign channel_last   = {1'b0, channel_q} == last_channel_q;
  assign tile_last      = vector_last && row_last && channel_last;

  // Only a set that is still draining holds the input back
  assign sample_ready_o = !clear_i && !cube_full && !(doppler_q && draining_q[set_q]);
  assign take           = sample_valid_i && sample_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bin_q     <= '0;
      row_q     <= '0;
      channel_q <= '0;
      set_q     <= 1'b0;
    end else if (clear_i || start_i) begin
      bin_q     <= '0;
      row_q     <= '0;
      channel_q <= '0;
      set_q     <= 1'b0;
    end else if (take) begin
      if (!vector_last) begin
        bin_q <= bin_q + 1'b1;
      end else begin
        bin_q <= '0;
        if (doppler_q) begin
          row_q <= row_q + 1'b1;
          if (row_last) begin
            channel_q <= channel_last ? '0 : channel_q + 1'b1;
            if (channel_last) begin
              set_q <= !set_q;
            end
          end
        end
      end
    end
  end

  // CUBE PACKING
  rdp_sample_t                      cube_low_q;
  logic                             cube_push;
  logic                             cube_empty;
  logic        [CubeLevelWidth-1:0] unused_cube_level;

  always_ff @(posedge clk_i) begin
    if (take && !bin_q[0]) begin
      cube_low_q <= sample_i;
    end
  end

  assign cube_push = take && bin_q[0] && cube_enable_q;

  ovf_fifo #(
    .T    (beat_t),
    .Depth(CubeDepth)
  ) u_cube (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .flush_i(clear_i),
    .push_i (cube_push),
    .data_i ({sample_i, cube_low_q}),
    .pop_i  (cube_ready_i && !cube_empty),
    .data_o (cube_beat_o),
    .full_o (cube_full),
    .empty_o(cube_empty),
    .level_o(unused_cube_level)
  );

  assign cube_valid_o = !clear_i && !cube_empty;

  // POWER PIPELINE
  // Stage 1 reads the accumulator, stage 2 squares, stage 3 shifts and sums,
  // stage 4 writes. A bin comes back only with the next channel, eight vectors
  // later, so no read meets a pending write.
  logic valid1_q;
  logic valid2_q;
  logic valid3_q;
  logic valid4_q;
  rdp_sample_t sample1_q;
  set_addr_t addr1_q;
  set_addr_t addr2_q;
  set_addr_t addr3_q;
  set_addr_t addr4_q;
  logic set1_q;
  logic set2_q;
  logic set3_q;
  logic set4_q;
  logic first1_q;  // channel 0 writes without reading
  logic first2_q;
  logic first3_q;
  logic last1_q;
  square_t square_i_q;
  square_t square_q_q;
  power_t power3_q;
  power_t result4_q;
  logic sat4_q;

  product_t square_i;
  product_t square_q;
  power_t accumulated;
  logic [PowerWidth:0] sum;
  logic handover;
  power_t set_rdata[2];  // registered behind each macro, ahead of the depth mux

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid1_q <= 1'b0;
      valid2_q <= 1'b0;
      valid3_q <= 1'b0;
      valid4_q <= 1'b0;
    end else if (clear_i) begin
      valid1_q <= 1'b0;
      valid2_q <= 1'b0;
      valid3_q <= 1'b0;
      valid4_q <= 1'b0;
    end else begin
      valid1_q <= take && doppler_q;
      valid2_q <= valid1_q;
      valid3_q <= valid2_q;
      valid4_q <= valid3_q;
    end
  end

  assign square_i    = sample1_q.i * sample1_q.i;
  assign square_q    = sample1_q.q * sample1_q.q;
  assign accumulated = set_rdata[set3_q];
  assign sum         = {1'b0, accumulated} + {1'b0, power3_q};

  always_ff @(posedge clk_i) begin
    sample1_q  <= sample_i;
    addr1_q    <= {row_q, bin_q[BinWidth-1:0]};
    set1_q     <= set_q;
    first1_q   <= channel_q == '0;
    last1_q    <= tile_last;

    square_i_q <= square_t'(square_i);
    square_q_q <= square_t'(square_q);
    addr2_q    <= addr1_q;
    set2_q     <= set1_q;
    first2_q   <= first1_q;

    power3_q   <= (square_i_q + square_q_q) >> power_shift_q;
    addr3_q    <= addr2_q;
    set3_q     <= set2_q;
    first3_q   <= first2_q;

    result4_q  <= first3_q ? power3_q : (sum[PowerWidth] ? '1 : sum[PowerWidth-1:0]);
    sat4_q     <= !first3_q && sum[PowerWidth];
    addr4_q    <= addr3_q;
    set4_q     <= set3_q;
  end

  assign sat_o    = valid4_q && sat4_q;
  assign handover = valid1_q && last1_q && drain_enable_q;

  // DRAIN
  // A read issues only when every enabled queue has a place for it and for
  // the reads in flight, so both outputs advance together with up to four
  // values of slack each.
  logic                            drain_set_q;
  logic      [       RowWidth-1:0] drain_row_q;
  logic      [       BinWidth-1:0] drain_bin_q;
  logic                            drain_issue;
  logic                            drain_last_bin;
  logic                            drain_last;
  logic                            drain_room;
  logic      [                1:0] drain_valid_q;
  logic      [                1:0] drain_source_q;
  logic      [                1:0] drain_odd_q;
  set_addr_t                       drain_addr;
  power_t                          drain_value;
  power_t                          pair_q;
  logic                            pair_held_q;
  logic                            power_push;
  logic                            power_full;
  logic                            power_empty;
  logic      [QueueLevelWidth-1:0] power_level;
  logic      [QueueLevelWidth-1:0] power_claimed;
  logic                            cfar_push;
  logic                            cfar_full;
  logic                            cfar_empty;
  logic      [QueueLevelWidth-1:0] cfar_level;
  logic      [QueueLevelWidth-1:0] cfar_claimed;
  logic      [QueueLevelWidth-1:0] in_flight;
  logic                            power_room;
  logic                            cfar_room;

  assign drain_addr     = {drain_row_q, drain_bin_q};
  assign drain_last_bin = drain_bin_q == last_bin_q[BinWidth-1:0];
  assign drain_last     = drain_last_bin && drain_row_q == RowWidth'(TileBins - 1);
  assign in_flight      = QueueLevelWidth'(drain_valid_q[0]) + QueueLevelWidth'(drain_valid_q[1]);
  assign power_claimed  = power_level + in_flight + QueueLevelWidth'(pair_held_q);
  assign cfar_claimed   = cfar_level + in_flight;
  assign power_room     = !map_enable_q || power_claimed < QueueLevelWidth'(QueueDepth);
  assign cfar_room      = !cfar_enable_q || cfar_claimed < QueueLevelWidth'(QueueDepth);
  assign drain_room     = power_room && cfar_room;
  assign drain_issue    = !clear_i && draining_q[drain_set_q] && drain_room;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      draining_q  <= '0;
      drain_set_q <= 1'b0;
      drain_row_q <= '0;
      drain_bin_q <= '0;
    end else if (clear_i || start_i) begin
      draining_q  <= '0;
      drain_set_q <= 1'b0;
      drain_row_q <= '0;
      drain_bin_q <= '0;
    end else begin
      if (handover) begin
        draining_q[set1_q] <= 1'b1;
      end
      if (drain_issue) begin
        drain_bin_q <= drain_last_bin ? '0 : drain_bin_q + 1'b1;
        if (drain_last_bin) begin
          drain_row_q <= drain_row_q + 1'b1;
        end
        // The last read frees the set. The first write of the next tile
        // follows four cycles after its first sample, well after this read.
        if (drain_last) begin
          draining_q[drain_set_q] <= 1'b0;
          drain_set_q             <= !drain_set_q;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_valid_q <= '0;
      pair_held_q   <= 1'b0;
    end else if (clear_i) begin
      drain_valid_q <= '0;
      pair_held_q   <= 1'b0;
    end else begin
      drain_valid_q <= {drain_valid_q[0], drain_issue};
      if (drain_valid_q[1] && map_enable_q) begin
        pair_held_q <= !drain_odd_q[1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    drain_source_q <= {drain_source_q[0], drain_set_q};
    drain_odd_q    <= {drain_odd_q[0], drain_bin_q[0]};
    if (drain_valid_q[1] && !drain_odd_q[1]) begin
      pair_q <= drain_value;
    end
  end

  assign drain_value = set_rdata[drain_source_q[1]];

  // ROW SETS
  logic      [1:0] set_write;
  logic      [1:0] rmw_read;
  logic      [1:0] drain_read;
  set_addr_t       set_read_addr[2];

  for (genvar s = 0; s < 2; s++) begin : g_set
    assign set_write[s]     = valid4_q && set4_q == 1'(s);
    assign rmw_read[s]      = valid1_q && !first1_q && set1_q == 1'(s);
    assign drain_read[s]    = drain_issue && drain_set_q == 1'(s);
    assign set_read_addr[s] = rmw_read[s] ? addr1_q : drain_addr;

    ovf_sram_2p #(
      .Depth (SetDepth),
      .Width (PowerWidth),
      .OutReg(1'b1)
    ) u_ram (
      .clk_i    (clk_i),
      .wr_en_i  (set_write[s]),
      .wr_addr_i(addr4_q),
      .wr_data_i(result4_q),
      .wr_mask_i('1),
      .rd_en_i  (rmw_read[s] || drain_read[s]),
      .rd_addr_i(set_read_addr[s]),
      .rd_data_o(set_rdata[s])
    );
  end

  // POWER MAP AND CFAR QUEUES
  assign power_push = drain_valid_q[1] && map_enable_q && drain_odd_q[1];
  assign cfar_push  = drain_valid_q[1] && cfar_enable_q;

  ovf_fifo #(
    .T    (beat_t),
    .Depth(QueueDepth)
  ) u_power (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .flush_i(clear_i),
    .push_i (power_push),
    .data_i ({drain_value, pair_q}),
    .pop_i  (power_ready_i && !power_empty),
    .data_o (power_beat_o),
    .full_o (power_full),
    .empty_o(power_empty),
    .level_o(power_level)
  );

  ovf_fifo #(
    .T    (power_t),
    .Depth(QueueDepth)
  ) u_cfar (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .flush_i(clear_i),
    .push_i (cfar_push),
    .data_i (drain_value),
    .pop_i  (cfar_ready_i && !cfar_empty),
    .data_o (cfar_value_o),
    .full_o (cfar_full),
    .empty_o(cfar_empty),
    .level_o(cfar_level)
  );

  assign power_valid_o = !clear_i && !power_empty;
  assign cfar_valid_o = !clear_i && !cfar_empty;

  assign idle_o = cube_empty && power_empty && cfar_empty && !pair_held_q
               && !valid1_q && !valid2_q && !valid3_q && !valid4_q
               && drain_valid_q == '0 && draining_q == '0
               && bin_q == '0 && row_q == '0 && channel_q == '0;

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // Handshakes
  logic sample_waiting;
  logic cube_waiting;
  logic power_waiting;
  logic cfar_waiting;

  assign sample_waiting = sample_valid_i && !sample_ready_o && !clear_i;
  assign cube_waiting   = cube_valid_o && !cube_ready_i && !clear_i;
  assign power_waiting  = power_valid_o && !power_ready_i && !clear_i;
  assign cfar_waiting   = cfar_valid_o && !cfar_ready_i && !clear_i;

  // Settings of the Doppler pass
  logic [ChirpWidth+7:0] desc_used;

  assign desc_used = {
    desc_i.channels,
    desc_i.power_shift,
    desc_i.write_doppler_cube,
    desc_i.write_power_map,
    desc_i.cfar
  };

  a_sample_held :
  assert property (sample_waiting |=> clear_i || sample_valid_i && $stable(sample_i));
  a_cube_held :
  assert property (cube_waiting |=> clear_i || cube_valid_o && $stable(cube_beat_o));
  a_power_held :
  assert property (power_waiting |=> clear_i || power_valid_o && $stable(power_beat_o));
  a_cfar_held :
  assert property (cfar_waiting |=> clear_i || cfar_valid_o && $stable(cfar_value_o));
  a_pass_static :
  assert property (!idle_o |-> $stable(pass_i));
  a_desc_static :
  assert property (doppler_q && !idle_o |-> $stable(desc_used));
  a_start_idle :
  assert property (start_i && !clear_i |-> idle_o);

  // Counters in range
  a_bin_range :
  assert property (bin_q <= last_bin_q);
  a_channel_range :
  assert property (doppler_q && !idle_o |-> desc_i.channels != '0
                   && {1'b0, channel_q} < desc_i.channels);
  a_doppler_size :
  assert property (doppler_q && !idle_o |-> pass_i.size_log <= LogWidth'($clog2(
      Cfg.MaxDopplerFft
  )));
  a_drain_range :
  assert property (drain_bin_q <= last_bin_q[BinWidth-1:0]);

  // Queues
  a_cube_room :
  assert property (cube_push |-> !cube_full);
  a_power_room :
  assert property (power_push |-> !power_full);
  a_cfar_room :
  assert property (cfar_push |-> !cfar_full);
  a_power_only_doppler :
  assert property (valid1_q || sat_o || drain_issue |-> doppler_q);

  // Sets
  a_handover_free :
  assert property (handover |-> !draining_q[set1_q]);
  a_take_free :
  assert property (take && doppler_q |-> !draining_q[set_q]);
  // Drain reads of each set since its handover
  logic [           1:0] handed_q;
  logic [SetAddrWidth:0] drained_q  [2];
  logic [SetAddrWidth:0] set_values;
  logic                  tile_first;

  assign set_values = ((SetAddrWidth + 1)'(last_bin_q[BinWidth-1:0]) + 1'b1) << RowWidth;
  assign tile_first = take && doppler_q && bin_q == '0 && row_q == '0 && channel_q == '0;

  for (genvar s = 0; s < 2; s++) begin : g_set_check
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        handed_q[s]  <= 1'b0;
        drained_q[s] <= '0;
      end else if (clear_i || start_i) begin
        handed_q[s]  <= 1'b0;
        drained_q[s] <= '0;
      end else if (handover && set1_q == 1'(s)) begin
        handed_q[s]  <= 1'b1;
        drained_q[s] <= '0;
      end else if (drain_read[s]) begin
        drained_q[s] <= drained_q[s] + 1'b1;
      end
    end

    a_drained_before_reuse :
    assert property (tile_first && set_q == 1'(s) && handed_q[s] |-> drained_q[s] == set_values);
    a_one_reader :
    assert property (!(rmw_read[s] && drain_read[s]));
    // A read never meets a write still in the pipeline
    a_no_hazard :
    assert property (rmw_read[s] || drain_read[s] |->
                     !(valid2_q && set2_q == 1'(s) && addr2_q == set_read_addr[s])
                     && !(valid3_q && set3_q == 1'(s) && addr3_q == set_read_addr[s])
                     && !(valid4_q && set4_q == 1'(s) && addr4_q == set_read_addr[s]));
    // A late write of a handed-over tile lands ahead of the drain
    a_drain_ahead :
    assert property (set_write[s] && draining_q[s] && drain_set_q == 1'(s) |->
                     addr4_q >= drain_addr);
  end
`endif

endmodule
