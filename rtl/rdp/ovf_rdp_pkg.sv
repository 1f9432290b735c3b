// Configuration, memory formats and unit interfaces of the range-Doppler engine.
package ovf_rdp_pkg;

  // CONFIGURATION
  typedef struct packed {
    int unsigned MaxRangeFft;      // largest N, 256 to 1024, power of two
    int unsigned MaxDopplerFft;    // largest C, 64 to 256, power of two, at most MaxRangeFft
    int unsigned DescQueueDepth;
    int unsigned ComplQueueDepth;
    int unsigned AxiAddrWidth;
    int unsigned AxiIdWidth;
  } ovf_rdp_cfg_t;

  localparam ovf_rdp_cfg_t RdpDefaultCfg = '{
    MaxRangeFft:     512,
    MaxDopplerFft:   256,
    DescQueueDepth:  4,
    ComplQueueDepth: 4,
    AxiAddrWidth:    40,
    AxiIdWidth:      4
  };

  // Upper ends of the configuration ranges. Formats and internal structs are
  // sized for these so that one set of types serves every build.
  localparam int unsigned MaxFftLog      = 10;
  localparam int unsigned MaxChirpsLog   = 8;
  localparam int unsigned MaxChannels    = 256;
  localparam int unsigned MinFft         = 16;
  localparam int unsigned TileBins       = 8;      // range bins of one corner-turn tile
  localparam int unsigned MaxGuard       = 4;
  localparam int unsigned MaxTrainDoppler = 16;
  localparam int unsigned MaxTrainRange  = 8;
  localparam int unsigned MaxRingRows    = 2 * (MaxGuard + MaxTrainRange) + 2;
  localparam int unsigned AlphaFraction  = 8;      // fraction bits of the CFAR threshold factors

  localparam int unsigned AddrWidth      = 40;     // byte addresses in descriptors and segments
  localparam int unsigned SizeWidth      = 11;     // N, Ns, R: 0 to 1024
  localparam int unsigned ChirpWidth     = 9;      // C, Nc, A: 0 to 256
  localparam int unsigned LogWidth       = 4;      // log2 of an FFT size
  localparam int unsigned DopplerBinWidth = 8;     // Doppler bin index
  localparam int unsigned SegBeatWidth   = 16;     // beats of one segment
  localparam int unsigned CountWidth     = 32;
  localparam int unsigned PowerWidth     = 32;
  localparam int unsigned CoefWidth      = 16;     // window coefficient, unsigned 1.15
  localparam int unsigned TwiddleWidth   = 17;     // twiddle component, signed 2.15
  localparam int unsigned SampleBits     = 16;

  // SAMPLES
  // I in bits 15:0 and Q in bits 31:16 of a 32-bit word.
  typedef struct packed {
    logic signed [SampleBits-1:0] q;
    logic signed [SampleBits-1:0] i;
  } rdp_sample_t;

  // DESCRIPTOR
  // 64 bytes in memory, fetched by one 8-beat burst. Word w is beat w.
  localparam int unsigned DescBytes = 64;
  localparam int unsigned DescBeats = 8;

  typedef enum logic [1:0] {
    CfarCellAverage = 2'd0,
    CfarGreatestOf  = 2'd1,
    CfarSmallestOf  = 2'd2
  } rdp_cfar_mode_e;

  typedef struct packed {
    logic [AddrWidth-1:0]       adc_addr;
    logic [31:0]                chirp_stride;
    logic [31:0]                chan_stride;
    logic [AddrWidth-1:0]       range_cube_addr;
    logic [AddrWidth-1:0]       doppler_cube_addr;
    logic [AddrWidth-1:0]       power_map_addr;
    logic [AddrWidth-1:0]       det_list_addr;
    logic [SizeWidth-1:0]       n;                  // range FFT size
    logic [SizeWidth-1:0]       ns;                 // samples per chirp
    logic [ChirpWidth-1:0]      c;                  // Doppler FFT size
    logic [ChirpWidth-1:0]      nc;                 // chirps
    logic [ChirpWidth-1:0]      channels;           // A
    logic [SizeWidth-1:0]       r_bins;             // R
    logic [MaxFftLog-1:0]       range_scale;        // bit s scales radix-2 step s
    logic [MaxChirpsLog-1:0]    doppler_scale;
    logic [4:0]                 power_shift;
    logic [15:0]                capacity;           // detection records
    logic                       range_pass;
    logic                       doppler_pass;
    logic                       write_doppler_cube;
    logic                       write_power_map;
    logic                       cfar;
    logic                       doppler_test;
    logic                       range_test;
    logic                       peak_test;
    logic [1:0]                 doppler_mode;       // rdp_cfar_mode_e, 3 is malformed
    logic [1:0]                 range_mode;
    logic [2:0]                 doppler_guard;
    logic [4:0]                 doppler_train;      // cells on each side
    logic [2:0]                 range_guard;
    logic [3:0]                 range_train;
    logic [15:0]                doppler_alpha;      // unsigned 8.8
    logic [15:0]                range_alpha;
    logic [SizeWidth-1:0]       min_range;
    logic [SizeWidth-1:0]       max_range;
    logic [31:0]                tag;
  } rdp_desc_t;

  function automatic rdp_desc_t desc_decode(input logic [DescBeats-1:0][63:0] word);
    rdp_desc_t desc;
    desc.adc_addr           = word[0][39:0];
    desc.n                  = word[0][50:40];
    desc.ns                 = word[0][62:52];
    desc.chirp_stride       = word[1][31:0];
    desc.chan_stride        = word[1][63:32];
    desc.range_cube_addr    = word[2][39:0];
    desc.c                  = word[2][48:40];
    desc.nc                 = word[2][60:52];
    desc.doppler_cube_addr  = word[3][39:0];
    desc.channels           = word[3][48:40];
    desc.r_bins             = word[3][62:52];
    desc.power_map_addr     = word[4][39:0];
    desc.range_scale        = word[4][49:40];
    desc.doppler_scale      = word[4][59:52];
    desc.det_list_addr      = word[5][39:0];
    desc.capacity           = word[5][55:40];
    desc.power_shift        = word[5][60:56];
    desc.range_pass         = word[6][0];
    desc.doppler_pass       = word[6][1];
    desc.write_doppler_cube = word[6][2];
    desc.write_power_map    = word[6][3];
    desc.cfar               = word[6][4];
    desc.doppler_test       = word[6][5];
    desc.range_test         = word[6][6];
    desc.peak_test          = word[6][7];
    desc.doppler_mode       = word[6][9:8];
    desc.range_mode         = word[6][11:10];
    desc.doppler_guard      = word[6][14:12];
    desc.doppler_train      = word[6][20:16];
    desc.range_guard        = word[6][26:24];
    desc.range_train        = word[6][31:28];
    desc.doppler_alpha      = word[6][47:32];
    desc.range_alpha        = word[6][63:48];
    desc.min_range          = word[7][10:0];
    desc.max_range          = word[7][26:16];
    desc.tag                = word[7][63:32];
    return desc;
  endfunction

  // COMPLETION
  typedef enum logic [3:0] {
    StatusOk        = 4'd0,
    StatusMalformed = 4'd1,
    StatusWindow    = 4'd2,
    StatusReadError = 4'd3,
    StatusWriteError = 4'd4,
    StatusAborted   = 4'd5
  } rdp_status_e;

  typedef enum logic [1:0] {
    PhaseFetch   = 2'd0,   // fetch and check
    PhaseRange   = 2'd1,
    PhaseDoppler = 2'd2    // Doppler pass, power map, CFAR and records
  } rdp_phase_e;

  // Detail of a malformed descriptor: the first failing field in this order
  typedef enum logic [3:0] {
    FieldPasses   = 4'd1,
    FieldN        = 4'd2,
    FieldNs       = 4'd3,
    FieldC        = 4'd4,
    FieldNc       = 4'd5,
    FieldChannels = 4'd6,
    FieldRBins    = 4'd7,
    FieldAlign    = 4'd8,
    FieldDopplerWindow = 4'd9,
    FieldRangeWindow   = 4'd10,
    FieldCfarMode = 4'd11,
    FieldLimits   = 4'd12
  } rdp_field_e;

  // Detail of a window error: the buffer outside the AXI window
  typedef enum logic [3:0] {
    BufferDescriptor  = 4'd0,
    BufferAdc         = 4'd1,
    BufferRangeCube   = 4'd2,
    BufferDopplerCube = 4'd3,
    BufferPowerMap    = 4'd4,
    BufferDetections  = 4'd5,
    BufferBurst       = 4'd15  // a burst refused by the manager's own check
  } rdp_buffer_e;

  typedef struct packed {
    logic                  overflow;
    logic [1:0]            phase;       // rdp_phase_e
    logic [3:0]            detail;      // field, buffer or AXI response
    logic [3:0]            status;      // rdp_status_e
    logic [31:0]           tag;
    logic [CountWidth-1:0] detections;  // every detection, written or not
    logic [CountWidth-1:0] range_saturations;
    logic [CountWidth-1:0] doppler_saturations;
    logic [CountWidth-1:0] power_saturations;
    logic [CountWidth-1:0] cycles;      // from the descriptor fetch to the post
  } rdp_compl_t;

  localparam int unsigned ComplWords = 7;

  function automatic logic [31:0] compl_word(input rdp_compl_t entry, input int unsigned index);
    case (index)
      0:       return {15'd0, entry.overflow, 6'd0, entry.phase, entry.detail, entry.status};
      1:       return entry.tag;
      2:       return entry.detections;
      3:       return entry.range_saturations;
      4:       return entry.doppler_saturations;
      5:       return entry.power_saturations;
      default: return entry.cycles;
    endcase
  endfunction

  // DETECTION RECORD
  // 16 bytes, two beats: beat 0 holds range bin, Doppler bin, flags and power,
  // beat 1 the Doppler and the range noise estimates.
  localparam int unsigned RecordBytes = 16;
  localparam int unsigned RecordBeats = 2;

  typedef struct packed {
    logic                       range_upper_only;   // lagging range window outside the map
    logic                       range_lower_only;   // leading range window outside the map
    logic                       peak_test;
    logic                       range_test;
    logic                       doppler_test;
  } rdp_record_flags_t;

  typedef struct packed {
    logic [PowerWidth-1:0]      range_noise;
    logic [PowerWidth-1:0]      doppler_noise;
    logic [PowerWidth-1:0]      power;
    logic [7:0]                 flags;              // rdp_record_flags_t in bits 4:0
    logic [DopplerBinWidth-1:0] doppler_bin;
    logic [15:0]                range_bin;
  } rdp_record_t;

  // REGISTER MAP
  localparam int unsigned ApbAddrWidth = 12;

  localparam logic [11:0] RegId         = 12'h000;  // RO
  localparam logic [11:0] RegConfig     = 12'h004;  // RO build sizes
  localparam logic [11:0] RegCtrl       = 12'h008;  // RW bit 0 soft reset
  localparam logic [11:0] RegStatus     = 12'h00c;  // RO
  localparam logic [11:0] RegWinBaseLo  = 12'h010;  // RW while idle
  localparam logic [11:0] RegWinBaseHi  = 12'h014;
  localparam logic [11:0] RegWinLimitLo = 12'h018;
  localparam logic [11:0] RegWinLimitHi = 12'h01c;
  localparam logic [11:0] RegDescLo     = 12'h020;  // RW
  localparam logic [11:0] RegDescHi     = 12'h024;  // RW, a write pushes
  localparam logic [11:0] RegIrqStatus  = 12'h028;  // W1C
  localparam logic [11:0] RegIrqEnable  = 12'h02c;  // RW
  localparam logic [11:0] RegFrames     = 12'h030;  // RO completions posted
  localparam logic [11:0] RegRefused    = 12'h034;  // RO refused pushes
  localparam logic [11:0] RegComplBase  = 12'h040;  // RO, seven words of the head entry
  localparam logic [11:0] RegComplPop   = 12'h05c;  // WO
  localparam logic [11:0] RegCoefAddr   = 12'h060;  // RW table index and table select
  localparam logic [11:0] RegCoefData   = 12'h064;  // RW while idle, steps the index

  localparam logic [31:0] RdpIdValue = 32'h4f56_5201;

  localparam int unsigned IrqDone  = 0;
  localparam int unsigned IrqError = 1;

  typedef struct packed {
    logic [AddrWidth-1:0] base;
    logic [AddrWidth-1:0] limit;  // last byte inside the window
  } rdp_window_t;

  // UNIT INTERFACES
  typedef enum logic [1:0] {
    ReadFetch   = 2'd0,   // descriptor, to the sequencer
    ReadSamples = 2'd1,   // ADC samples of the range pass
    ReadTile    = 2'd2    // range cube tile of the Doppler pass
  } rdp_read_kind_e;

  // A read or write segment: contiguous beats that the AXI manager cuts into
  // bursts of at most 16 beats that never cross 4 KB.
  typedef struct packed {
    logic [AddrWidth-1:0]    addr;   // multiple of 8
    logic [SegBeatWidth-1:0] beats;  // 1 or more
    logic [1:0]              kind;   // rdp_read_kind_e, reads only
  } rdp_segment_t;

  typedef struct packed {
    logic [63:0] data;
    logic [1:0]  kind;               // rdp_read_kind_e
  } rdp_read_beat_t;

  // Write streams of the AXI manager
  localparam int unsigned StreamCube    = 0;   // range cube or Doppler cube
  localparam int unsigned StreamPower   = 1;
  localparam int unsigned StreamRecords = 2;
  localparam int unsigned NumStreams    = 3;

  typedef struct packed {
    logic       valid;
    logic       write;
    logic       local_refusal;       // a burst outside the window, never issued
    logic [1:0] resp;
  } rdp_bus_error_t;

  // Static settings of one pass for the feed, window, FFT and output units
  typedef struct packed {
    logic                    doppler;       // 0 range pass, 1 Doppler pass
    logic [LogWidth-1:0]     size_log;      // log2 N or log2 C
    logic [SizeWidth-1:0]    samples;       // Ns or Nc real samples a vector
    logic [MaxFftLog-1:0]    scale;         // bit s scales radix-2 step s
  } rdp_pass_cfg_t;

  // PRODUCT ROUNDING
  // Window and twiddle products carry 15 fraction bits. They are rounded
  // half up and clamped to a sample component.
  localparam int unsigned RoundWidth = 36;

  typedef logic signed [RoundWidth-1:0] rdp_wide_t;

  typedef struct packed {
    logic                         clamped;
    logic signed [SampleBits-1:0] value;
  } rdp_rounded_t;

  function automatic rdp_rounded_t round_product(input rdp_wide_t product);
    rdp_wide_t    shifted;
    rdp_rounded_t result;
    shifted = (product + rdp_wide_t'(1 << 14)) >>> 15;
    result.clamped = (shifted > rdp_wide_t'(32767)) || (shifted < rdp_wide_t'(-32768));
    if (shifted > rdp_wide_t'(32767)) begin
      result.value = 16'sh7fff;
    end else if (shifted < rdp_wide_t'(-32768)) begin
      result.value = 16'sh8000;
    end else begin
      result.value = shifted[SampleBits-1:0];
    end
    return result;
  endfunction

  function automatic logic [LogWidth-1:0] size_log2(input logic [SizeWidth-1:0] size);
    logic [LogWidth-1:0] result;
    result = '0;
    for (int unsigned b = 0; b < SizeWidth; b++) begin
      if (size[b]) result = LogWidth'(b);
    end
    return result;
  endfunction

endpackage
