// Feed of the range-Doppler chain: ADC beat unpacking and the range cube corner turn.
module ovf_rdp_tile
  import ovf_rdp_pkg::*;
#(
  parameter ovf_rdp_cfg_t Cfg = RdpDefaultCfg
) (
  input  logic           clk_i,
  // Assertions disable on the reset, which is not a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  input  logic           rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  input  rdp_pass_cfg_t  pass_i,
  input  logic           start_i,
  input  logic           clear_i,
  input  logic           rd_beat_valid_i,
  input  rdp_read_beat_t rd_beat_i,
  output logic           rd_beat_ready_o,
  output logic           sample_valid_o,
  output rdp_sample_t    sample_o,
  input  logic           sample_ready_i,
  output logic           idle_o
);

  localparam int unsigned BeatWidth = 64;
  localparam int unsigned BeatsPerChirp = TileBins / 2;
  localparam int unsigned TileWords = Cfg.MaxDopplerFft * BeatsPerChirp;
  localparam int unsigned WordWidth = $clog2(TileWords);
  localparam int unsigned ChirpIndexWidth = $clog2(Cfg.MaxDopplerFft);
  localparam int unsigned BinWidth = $clog2(TileBins);
  localparam int unsigned ReadLatency = 2;  // macro read, then the wrapper's output flops
  localparam int unsigned OutDepth = ReadLatency + 2;
  localparam int unsigned OutLevelWidth = $clog2(OutDepth + 1);
  localparam int unsigned BeatDepth = 2;
  localparam int unsigned BeatLevelWidth = $clog2(BeatDepth + 1);

  typedef logic [BeatWidth-1:0] beat_t;
  typedef logic [WordWidth-1:0] word_t;
  typedef logic [ChirpIndexWidth-1:0] chirp_t;

  logic unused_pass;

  assign unused_pass = ^{pass_i.size_log, pass_i.scale};

  // READ BEATS BY KIND
  // Descriptor beats belong to the sequencer, which always takes them
  logic fetch_beat;
  logic beat_valid;
  logic beat_ready;

  assign fetch_beat      = rd_beat_i.kind == ReadFetch;
  assign beat_valid      = rd_beat_valid_i && !fetch_beat;
  assign rd_beat_ready_o = fetch_beat || beat_ready;

  // PASS SETTINGS
  // The settings are static from before start_i, so registered copies serve
  // the pass and keep the configuration inputs off the datapath.
  logic                   doppler_q;
  logic   [SizeWidth-1:0] last_sample_q;
  word_t                  last_word_q;
  chirp_t                 last_chirp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      doppler_q     <= 1'b0;
      last_sample_q <= '0;
      last_word_q   <= '0;
      last_chirp_q  <= '0;
    end else begin
      doppler_q     <= pass_i.doppler;
      last_sample_q <= pass_i.samples - 1'b1;
      last_word_q   <= word_t'({pass_i.samples, 2'b00} - 1'b1);
      last_chirp_q  <= chirp_t'(pass_i.samples - 1'b1);
    end
  end

  // RANGE PASS BEATS
  logic                       beat_push;
  logic                       beat_pop;
  logic                       beat_full;
  logic                       beat_empty;
  logic  [BeatLevelWidth-1:0] unused_beat_level;
  beat_t                      beat_head;

  assign beat_push = !clear_i && !doppler_q && beat_valid && !beat_full;

  ovf_fifo #(
    .T    (beat_t),
    .Depth(BeatDepth)
  ) u_beats (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .flush_i(clear_i),
    .push_i (beat_push),
    .data_i (rd_beat_i.data),
    .pop_i  (beat_pop),
    .data_o (beat_head),
    .full_o (beat_full),
    .empty_o(beat_empty),
    .level_o(unused_beat_level)
  );

  // RANGE PASS UNPACKING
  // The low half leaves first. The last sample of a chirp frees its beat, so
  // the upper half of an odd chirp's last beat is dropped.
  logic        [SizeWidth-1:0] sample_index_q;
  logic                        range_take;
  logic                        range_last;
  rdp_sample_t                 range_sample;

  assign range_take   = !clear_i && !doppler_q && !beat_empty && sample_ready_i;
  assign range_last   = sample_index_q == last_sample_q;
  assign beat_pop     = range_take && (sample_index_q[0] || range_last);
  assign range_sample = sample_index_q[0] ? beat_head[63:32] : beat_head[31:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sample_index_q <= '0;
    end else if (clear_i || start_i) begin
      sample_index_q <= '0;
    end else if (range_take) begin
      sample_index_q <= range_last ? '0 : sample_index_q + 1'b1;
    end
  end

  // TILE BUFFER STATE
  logic   [         1:0] tile_full_q;  // holds a whole tile not yet read out
  logic                  write_buffer_q;
  logic                  read_buffer_q;
  logic                  tile_write;
  logic                  write_last;
  logic                  read_issue;
  logic                  read_last;
  word_t                 write_word_q;
  chirp_t                read_chirp_q;
  logic   [BinWidth-1:0] read_bin_q;

  assign tile_write      = !clear_i && doppler_q && beat_valid && !tile_full_q[write_buffer_q];
  assign write_last      = write_word_q == last_word_q;
  assign read_last       = read_chirp_q == last_chirp_q && read_bin_q == BinWidth'(TileBins - 1);

  assign beat_ready      = !clear_i && (doppler_q ? !tile_full_q[write_buffer_q] : !beat_full);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tile_full_q    <= '0;
      write_buffer_q <= 1'b0;
      read_buffer_q  <= 1'b0;
      write_word_q   <= '0;
      read_chirp_q   <= '0;
      read_bin_q     <= '0;
    end else if (clear_i || start_i) begin
      tile_full_q    <= '0;
      write_buffer_q <= 1'b0;
      read_buffer_q  <= 1'b0;
      write_word_q   <= '0;
      read_chirp_q   <= '0;
      read_bin_q     <= '0;
    end else begin
      if (tile_write) begin
        write_word_q <= write_last ? '0 : write_word_q + 1'b1;
        if (write_last) begin
          tile_full_q[write_buffer_q] <= 1'b1;
          write_buffer_q              <= !write_buffer_q;
        end
      end
      // The read of the last word frees the buffer. A write in the next
      // cycle reaches the macro output only after the output flops took it.
      if (read_issue) begin
        if (read_chirp_q == last_chirp_q) begin
          read_chirp_q <= '0;
          read_bin_q   <= read_bin_q + 1'b1;
        end else begin
          read_chirp_q <= read_chirp_q + 1'b1;
        end
        if (read_last) begin
          tile_full_q[read_buffer_q] <= 1'b0;
          read_buffer_q              <= !read_buffer_q;
        end
      end
    end
  end

  // READ PIPELINE
  // A read issues only when the output queue has a place for it and for
  // every read already in flight, so the fixed-latency RAM path never stalls.
  logic        [  ReadLatency-1:0] read_valid_q;
  logic        [  ReadLatency-1:0] read_half_q;
  logic        [  ReadLatency-1:0] read_source_q;
  logic                            out_push;
  logic                            out_pop;
  logic                            out_full;
  logic                            out_empty;
  logic        [OutLevelWidth-1:0] out_level;
  logic        [OutLevelWidth-1:0] out_claimed;
  rdp_sample_t                     out_data;
  rdp_sample_t                     out_head;
  word_t                           read_word;

  assign out_claimed = out_level + OutLevelWidth'(read_valid_q[0]) + OutLevelWidth'(read_valid_q[1]);
  assign read_issue  = !clear_i && doppler_q && tile_full_q[read_buffer_q]
                    && out_claimed < OutLevelWidth'(OutDepth);
  assign read_word = {read_chirp_q, read_bin_q[BinWidth-1:1]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= '0;
    end else if (clear_i) begin
      read_valid_q <= '0;
    end else begin
      read_valid_q <= {read_valid_q[0], read_issue};
    end
  end

  always_ff @(posedge clk_i) begin
    read_half_q   <= {read_half_q[0], read_bin_q[0]};
    read_source_q <= {read_source_q[0], read_buffer_q};
  end

  // TILE BUFFERS
  logic  [1:0] buffer_write;
  logic  [1:0] buffer_read;
  beat_t       buffer_data  [2];

  for (genvar b = 0; b < 2; b++) begin : g_buffer
    assign buffer_write[b] = tile_write && write_buffer_q == 1'(b);
    assign buffer_read[b]  = read_issue && read_buffer_q == 1'(b);

    ovf_sram_1p #(
      .Depth (TileWords),
      .Width (BeatWidth),
      .OutReg(1'b1)
    ) u_ram (
      .clk_i  (clk_i),
      .req_i  (buffer_write[b] || buffer_read[b]),
      .we_i   (buffer_write[b]),
      .addr_i (buffer_write[b] ? write_word_q : read_word),
      .wdata_i(rd_beat_i.data),
      .wmask_i('1),
      .rdata_o(buffer_data[b])
    );
  end

  // OUTPUT QUEUE
  beat_t read_beat;

  assign read_beat = buffer_data[read_source_q[1]];
  assign out_data  = read_half_q[1] ? read_beat[63:32] : read_beat[31:0];
  assign out_push  = read_valid_q[1];
  assign out_pop   = !clear_i && doppler_q && !out_empty && sample_ready_i;

  ovf_fifo #(
    .T    (rdp_sample_t),
    .Depth(OutDepth)
  ) u_out (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .flush_i(clear_i),
    .push_i (out_push),
    .data_i (out_data),
    .pop_i  (out_pop),
    .data_o (out_head),
    .full_o (out_full),
    .empty_o(out_empty),
    .level_o(out_level)
  );

  assign sample_valid_o = !clear_i && (doppler_q ? !out_empty : !beat_empty);
  assign sample_o = doppler_q ? out_head : range_sample;

  assign idle_o = beat_empty && out_empty && read_valid_q == '0 && tile_full_q == '0
               && write_word_q == '0 && sample_index_q == '0;

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // Handshakes
  logic beat_waiting;
  logic sample_waiting;

  assign beat_waiting   = rd_beat_valid_i && !rd_beat_ready_o && !clear_i;
  assign sample_waiting = sample_valid_o && !sample_ready_i && !clear_i;

  a_beat_held :
  assert property (beat_waiting |=> clear_i || rd_beat_valid_i && $stable(rd_beat_i));
  a_sample_held :
  assert property (sample_waiting |=> clear_i || sample_valid_o && $stable(sample_o));
  a_fetch_taken :
  assert property (rd_beat_valid_i && fetch_beat |-> rd_beat_ready_o);
  a_beat_kind :
  assert property (beat_valid |->
                   rd_beat_i.kind == (doppler_q ? 2'(ReadTile) : 2'(ReadSamples)));
  a_pass_static :
  assert property (!idle_o |-> $stable(pass_i));
  a_start_idle :
  assert property (start_i && !clear_i |-> idle_o);

  // Counters in range
  a_samples_range :
  assert property (!idle_o |-> pass_i.samples != '0
                   && (!doppler_q || pass_i.samples <= SizeWidth'(Cfg.MaxDopplerFft)));
  a_sample_index :
  assert property (sample_index_q != '0 |-> sample_index_q < pass_i.samples);
  a_write_word :
  assert property (write_word_q != '0 |-> write_word_q <= last_word_q);
  a_read_chirp :
  assert property (read_chirp_q != '0 |-> read_chirp_q <= last_chirp_q);

  // Buffers
  a_read_full :
  assert property (read_issue |-> tile_full_q[read_buffer_q]);
  a_no_overwrite :
  assert property (tile_write |-> !tile_full_q[write_buffer_q]);

  // Reads of each buffer since its last fill
  logic [          1:0] filled_q;
  logic [WordWidth+1:0] reads_q    [2];
  logic [WordWidth+1:0] tile_reads;

  assign tile_reads = {1'b0, last_word_q, 1'b0} + (WordWidth + 2)'(2);

  for (genvar b = 0; b < 2; b++) begin : g_read_count
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        filled_q[b] <= 1'b0;
        reads_q[b]  <= '0;
      end else if (clear_i || start_i) begin
        filled_q[b] <= 1'b0;
        reads_q[b]  <= '0;
      end else if (buffer_write[b] && write_last) begin
        filled_q[b] <= 1'b1;
        reads_q[b]  <= '0;
      end else if (buffer_read[b]) begin
        reads_q[b] <= reads_q[b] + 1'b1;
      end
    end

    a_read_out_before_refill :
    assert property (buffer_write[b] && write_word_q == '0 && filled_q[b] |->
                     reads_q[b] == tile_reads);
  end
  a_one_access :
  assert property (!(buffer_write[0] && buffer_read[0]) && !(buffer_write[1] && buffer_read[1]));
  a_out_room :
  assert property (out_push |-> !out_full);
  a_out_claimed :
  assert property (out_claimed <= OutLevelWidth'(OutDepth));
`endif

endmodule
