// Shared configuration, formats and unit interfaces of Overfall-EKF.
package ovf_pkg;

  import ovf_bus_pkg::*;

  // CONFIGURATION
  typedef struct packed {
    int unsigned Clients;          // 1 to 4
    int unsigned Tracks;           // track slots, 64 to 512
    int unsigned Detections;       // per frame and per client buffer, 256 to 1024
    int unsigned Lanes;            // FMA lanes, fixed at 8
    int unsigned DescQueueDepth;   // per client
    int unsigned ComplQueueDepth;  // per client
    int unsigned AxiAddrWidth;
    int unsigned AxiIdWidth;
  } ovf_cfg_t;

  localparam ovf_cfg_t OvfDefaultCfg = '{
    Clients:         4,
    Tracks:          512,
    Detections:      1024,
    Lanes:           8,
    DescQueueDepth:  4,
    ComplQueueDepth: 4,
    AxiAddrWidth:    40,
    AxiIdWidth:      4
  };

  // Upper ends of the configuration ranges. Internal structs are sized for
  // these so that one set of types serves every build.
  localparam int unsigned MaxClients    = 4;
  localparam int unsigned MaxTracks     = 512;
  localparam int unsigned MaxDetections = 1024;
  localparam int unsigned NumLanes      = 8;

  localparam int unsigned ClientWidth   = 2;
  localparam int unsigned SlotWidth     = 9;
  localparam int unsigned DetWidth      = 10;   // buffer address or list index
  localparam int unsigned DetCountWidth = 11;   // 0 to 1024
  localparam int unsigned LaneWidth     = 3;
  localparam int unsigned AddrWidth     = 64;   // internal byte addresses
  localparam int unsigned StepCycleWidth = 16;
  localparam int unsigned ProposalWidth = 7;    // 0 to 64 proposals of an ASSOC step
  localparam int unsigned CounterWidth  = 32;

  localparam int unsigned FencesPerClient = MaxDetections / 32;
  localparam int unsigned FenceStride     = 32;
  localparam int unsigned MarkStride      = 2;    // detections per range mark
  localparam int unsigned MarksPerFence   = FenceStride / MarkStride;
  localparam int unsigned FenceIndexWidth = $clog2(FencesPerClient);

  // FLOATING POINT
  localparam int unsigned FmaLatency = 4;

  typedef logic [31:0] f32_t;

  typedef struct packed {
    logic invalid;
    logic overflow;
    logic underflow;
    logic inexact;
  } fp_flags_t;

  localparam f32_t F32CanonicalNan = 32'h7fc0_0000;
  localparam f32_t F32PosZero      = 32'h0000_0000;
  localparam f32_t F32One          = 32'h3f80_0000;

  // AXI MANAGER LIMITS
  localparam int unsigned AxiMaxOutstanding = 4;    // per client, reads and writes each

  // REGISTER MAP
  // Global page at 0x0000, client c at ClientPageBase * (c + 1).
  localparam int unsigned ApbDecodeWidth = 15;
  localparam logic [14:0] ClientPageBase = 15'h1000;

  localparam logic [11:0] RegId          = 12'h000;  // RO identity
  localparam logic [11:0] RegSizes       = 12'h004;  // RO clients, lanes
  localparam logic [11:0] RegSizes2      = 12'h008;  // RO tracks, detections
  localparam logic [11:0] RegEnable      = 12'h00c;  // RW global enable
  localparam logic [11:0] RegQuantum     = 12'h010;  // RW scheduler quantum
  localparam logic [11:0] RegFault       = 12'h014;  // W1C partition fault per client
  localparam logic [11:0] RegCommit      = 12'h018;  // WO partition commit, data = client
  localparam logic [11:0] RegWeightBase  = 12'h020;  // RW weight of client c at +4c
  localparam logic [11:0] RegStageBase   = 12'h100;  // RW staging, client c at +0x20c
  localparam logic [11:0] RegActiveBase  = 12'h200;  // RO committed, client c at +0x20c
  localparam logic [11:0] RegPartStride  = 12'h020;

  // Offsets inside one staging or committed block
  localparam logic [11:0] PartTrackFirst = 12'h000;
  localparam logic [11:0] PartTrackLast  = 12'h004;
  localparam logic [11:0] PartBaseLo     = 12'h008;
  localparam logic [11:0] PartBaseHi     = 12'h00c;
  localparam logic [11:0] PartLimitLo    = 12'h010;
  localparam logic [11:0] PartLimitHi    = 12'h014;

  localparam logic [11:0] RegCtrl        = 12'h000;  // RW enable, soft reset
  localparam logic [11:0] RegStatus      = 12'h004;  // RO
  localparam logic [11:0] RegDescLo      = 12'h008;  // RW
  localparam logic [11:0] RegDescHi      = 12'h00c;  // RW, a write pushes
  localparam logic [11:0] RegComplBase   = 12'h010;  // RO, six words of the head entry
  localparam logic [11:0] RegComplPop    = 12'h028;  // WO
  localparam logic [11:0] RegIrqStatus   = 12'h02c;  // W1C
  localparam logic [11:0] RegIrqEnable   = 12'h030;  // RW
  localparam logic [11:0] RegEngineCycles = 12'h034; // RO
  localparam logic [11:0] RegFrames      = 12'h038;  // RO completed frames
  localparam logic [11:0] RegRefused     = 12'h03c;  // RO refused pushes
  localparam logic [11:0] RegVarRange    = 12'h040;
  localparam logic [11:0] RegVarAzimuth  = 12'h044;
  localparam logic [11:0] RegVarDoppler  = 12'h048;
  localparam logic [11:0] RegQ           = 12'h04c;
  localparam logic [11:0] RegGamma       = 12'h050;
  localparam logic [11:0] RegP0Pos       = 12'h054;
  localparam logic [11:0] RegP0Vel       = 12'h058;
  localparam logic [11:0] RegP0Acc       = 12'h05c;
  localparam logic [11:0] RegRMin        = 12'h060;
  localparam logic [11:0] RegRMax        = 12'h064;
  localparam logic [11:0] RegMnk         = 12'h068;

  localparam logic [31:0] OvfIdValue = 32'h4f56_4601;

  // CLIENT PARAMETERS (copied into the descriptor queue entry at push)
  typedef struct packed {
    f32_t       var_range;
    f32_t       var_azimuth;
    f32_t       var_doppler;
    f32_t       q;
    f32_t       gamma;
    f32_t       p0_pos;
    f32_t       p0_vel;
    f32_t       p0_acc;
    f32_t       r_min;
    f32_t       r_max;
    logic [3:0] m;
    logic [3:0] n;
    logic [3:0] k;
  } ovf_params_t;

  localparam int unsigned MaxHistory = 8;

  typedef struct packed {
    logic [AddrWidth-1:0] addr;
    ovf_params_t          params;
  } ovf_desc_entry_t;

  // DESCRIPTOR (64 bytes, 8 beats, word w at byte 4w)
  localparam logic [31:0] DescMagic     = 32'h4f56_0001;
  localparam int unsigned DescBytes     = 64;
  localparam int unsigned DescBeats     = DescBytes / AxiBeatBytes;
  localparam int unsigned DetBytes      = 16;
  localparam int unsigned RecordBytes   = 128;
  localparam int unsigned RecordBeats   = RecordBytes / AxiBeatBytes;

  typedef enum logic [3:0] {
    DescWordMagic    = 4'd0,
    DescWordTag      = 4'd1,
    DescWordDetLo    = 4'd2,
    DescWordDetHi    = 4'd3,
    DescWordDetCount = 4'd4,
    DescWordOutCap   = 4'd5,
    DescWordOutLo    = 4'd6,
    DescWordOutHi    = 4'd7,
    DescWordDt       = 4'd8,
    DescWordCos      = 4'd9,
    DescWordSin      = 4'd10,
    DescWordTx       = 4'd11,
    DescWordTy       = 4'd12,
    DescWordEx       = 4'd13,
    DescWordEy       = 4'd14,
    DescWordBudget   = 4'd15
  } ovf_desc_word_e;

  typedef struct packed {
    logic [31:0]          tag;
    logic [AddrWidth-1:0] det_addr;
    logic [DetCountWidth-1:0] det_count;
    logic [SlotWidth:0]   out_capacity;  // records, at most Tracks
    logic [AddrWidth-1:0] out_addr;
    f32_t                 dt;
    f32_t                 cos_psi;
    f32_t                 sin_psi;
    f32_t                 tx;
    f32_t                 ty;
    f32_t                 ex;
    f32_t                 ey;
    logic [31:0]          budget;        // engine cycles, 0 for none
  } ovf_desc_t;

  // Everything a step of one frame may read: the checked descriptor and the
  // parameter snapshot. frame_ctl holds it stable while the frame has steps.
  typedef struct packed {
    ovf_desc_t   desc;
    ovf_params_t params;
  } ovf_frame_ctx_t;

  // Detection buffers of a client. A frame is known by the buffer it loads
  // into, from its LOAD to the end of its BIRTH pass.
  localparam int unsigned DetBuffers = 2;

  typedef logic [$clog2(DetBuffers)-1:0] ovf_buffer_t;
  typedef logic [DetBuffers-1:0]         ovf_buffer_mask_t;

  // COMPLETION ENTRY (six words at RegComplBase)
  typedef enum logic [3:0] {
    StatusOk         = 4'd0,
    StatusAborted    = 4'd1,
    StatusDescError  = 4'd2,   // address, read error or bad field
    StatusParamError = 4'd3,
    StatusBudget     = 4'd4,
    StatusPartFault  = 4'd5
  } ovf_status_e;

  typedef struct packed {
    logic [31:0]  tag;
    ovf_status_e  status;
    logic         det_read_error;
    logic         out_write_error;
    logic         out_overflow;
    logic [15:0]  records;          // full count, also past the capacity
    logic [15:0]  rejected;
    logic [15:0]  births_dropped;
    logic [15:0]  npd_deleted;
    logic [15:0]  below_rmin;
    logic [15:0]  births;
    logic [31:0]  charge;           // engine cycles charged to the frame
  } ovf_compl_t;

  localparam int unsigned ComplWords = 6;

  // TRACK RECORD (16 rows of four words per slot)
  localparam int unsigned TrackRowWidth = 128;
  localparam int unsigned RowsPerSlot   = 16;
  localparam int unsigned RowWidth      = 4;
  localparam int unsigned OutputRows    = 8;   // rows 0 to 7 form the output record

  typedef enum logic [5:0] {
    RecId        = 6'd0,
    RecStatus    = 6'd1,
    RecMatchDet  = 6'd2,   // list index of the matched detection
    RecMatchDist = 6'd3,   // its squared distance
    RecState     = 6'd4,   // px vx ax py vy ay at 4 to 9
    RecCov       = 6'd10,  // upper covariance by rows at 10 to 30
    RecReserved  = 6'd31,
    RecRHat      = 6'd32,
    RecAzHat     = 6'd33,
    RecVrHat     = 6'd34,
    RecInvR      = 6'd35,
    RecJac       = 6'd36,  // dr/dpx dr/dpy da/dpx da/dpy dv/dpx dv/dpy at 36 to 41
    RecL21       = 6'd42,
    RecL31       = 6'd43,
    RecL32       = 6'd44,
    RecInvL11    = 6'd45,
    RecInvL22    = 6'd46,
    RecInvL33    = 6'd47,
    RecWinLo     = 6'd48,  // r_hat - w
    RecWinHi     = 6'd49,  // r_hat + w
    RecFlags     = 6'd50,  // bit 0 not positive definite, bit 1 below r_min
    RecCursor    = 6'd51,  // next buffer address of the window scan
    RecBoundDist = 6'd52,  // last key of a truncated list, kept for its rescan
    RecListState = 6'd53,  // key address, list length and flags between GATE steps
    RecM21       = 6'd56,  // off-diagonal terms of the inverse factor, read by GATE
    RecM31       = 6'd57,
    RecM32       = 6'd58
  } ovf_rec_word_e;

  typedef enum logic [1:0] {
    TrackFree      = 2'd0,
    TrackTentative = 2'd1,
    TrackConfirmed = 2'd2
  } ovf_track_state_e;

  typedef struct packed {
    logic [7:0]       age;        // frames since birth, saturating
    logic [7:0]       misses;     // consecutive
    logic [7:0]       history;    // bit 0 is the latest frame
    logic [5:0]       reserved;
    ovf_track_state_e state;
  } ovf_track_status_t;

  localparam logic [31:0] NoDetection = 32'hffff_ffff;

  // ENGINE STEPS
  typedef enum logic [2:0] {
    StepSetup   = 3'd0,
    StepPredict = 3'd1,
    StepGate    = 3'd2,
    StepAssoc   = 3'd3,
    StepUpdate  = 3'd4,
    StepBirth   = 3'd5
  } ovf_step_e;

  typedef struct packed {
    ovf_step_e              kind;
    logic [ClientWidth-1:0] client;
    logic [SlotWidth-1:0]   slot;     // the track, or the free slot of a birth
    logic [DetWidth-1:0]    det;      // BIRTH: buffer address of the detection
    logic                   first;    // GATE: first step of a window scan
    logic                   rescan;   // GATE: scan above the last key of a truncated list
    logic                   matched;  // UPDATE: the track holds a pair
    logic                   npd;      // UPDATE: flagged by its PREDICT
    logic                   below_rmin;
  } ovf_step_req_t;

  typedef struct packed {
    logic [StepCycleWidth-1:0] cycles;
    logic                      npd;         // PREDICT: innovation covariance not positive definite
    logic                      below_rmin;  // PREDICT: predicted range below r_min
    logic                      gate_more;   // GATE: window continues in another step
    logic                      assoc_more;  // ASSOC: free tracks are left
    logic                      rescan;      // ASSOC: a truncated list ran out
    logic [SlotWidth-1:0]      rescan_slot;
    logic [ProposalWidth-1:0]  proposals;   // ASSOC: proposals made in the step
    logic                      deleted;     // UPDATE: the track was deleted
  } ovf_step_rsp_t;

  // Gate unit to engine at the end of its share of a GATE, ASSOC, UPDATE or
  // BIRTH step
  typedef struct packed {
    logic                 more;        // GATE: window continues, ASSOC: free tracks left
    logic                 rescan;      // ASSOC
    logic [SlotWidth-1:0] slot;        // ASSOC: track whose list ran out
    logic [ProposalWidth-1:0] proposals;   // ASSOC
    logic [31:0]          det_index;   // UPDATE: list index of the match, BIRTH: of the detection
    f32_t                 distance;    // UPDATE: squared distance of the match
  } ovf_gate_rsp_t;

  // Detection as held in the buffer
  typedef struct packed {
    f32_t                range;
    f32_t                azimuth;
    f32_t                doppler;
    logic [DetWidth-1:0] index;   // position in the frame's list
  } ovf_det_t;

  // TRACK RECORD PORT
  typedef struct packed {
    logic [ClientWidth-1:0] client;
    logic [SlotWidth-1:0]   slot;
    logic [RowWidth-1:0]    row;
    logic                   write;
    logic [3:0]             word_mask;
    logic [TrackRowWidth-1:0] wdata;
  } ovf_trk_req_t;

  localparam int unsigned TrackReadLatency = 2;  // accept to rdata

  // Finish phase of UPDATE and BIRTH, run by the track manager
  typedef struct packed {
    logic [ClientWidth-1:0] client;
    logic [SlotWidth-1:0]   slot;
    logic                   birth;
    logic                   hit;
    logic                   npd;
    logic                   below_rmin;
    logic [31:0]            det_index;   // list index (birth or match)
    f32_t                   distance;    // squared distance of the match
  } ovf_finish_req_t;

  typedef struct packed {
    logic deleted;
    logic record;       // a record was queued for output
  } ovf_finish_rsp_t;

  // MEASUREMENT UNIT
  typedef enum logic [2:0] {
    MeasModel  = 3'd0,
    MeasRsqrt  = 3'd1,
    MeasRecip  = 3'd2,
    MeasSqrt   = 3'd3,
    MeasSincos = 3'd4
  } ovf_meas_func_e;

  localparam int unsigned MeasOperands = 4;
  localparam int unsigned MeasResults  = 10;

  // MODEL results in this order
  typedef enum logic [3:0] {
    MeasOutRange   = 4'd0,   // also the single result of RSQRT, RECIP, SQRT
    MeasOutAzimuth = 4'd1,
    MeasOutDoppler = 4'd2,
    MeasOutInvR    = 4'd3,
    MeasOutJac0    = 4'd4,   // dr/dpx = dv/dvx
    MeasOutJac1    = 4'd5,   // dr/dpy = dv/dvy
    MeasOutJac2    = 4'd6,   // da/dpx
    MeasOutJac3    = 4'd7,   // da/dpy
    MeasOutJac4    = 4'd8,   // dv/dpx
    MeasOutJac5    = 4'd9    // dv/dpy
  } ovf_meas_out_e;
  // SINCOS returns cos in word 0 and sin in word 1.

  typedef struct packed {
    ovf_meas_func_e         func;
    logic [ClientWidth-1:0] client;
    f32_t [MeasOperands-1:0] operand;  // MODEL: px py vx vy in 0 to 3
  } ovf_meas_req_t;

  typedef struct packed {
    f32_t [MeasResults-1:0] result;
    logic                   flag;    // MODEL: below r_min, RSQRT: operand not positive finite
  } ovf_meas_rsp_t;

  localparam int unsigned MaxRsqrtLatency  = 16;
  localparam int unsigned MaxRecipLatency  = 16;
  localparam int unsigned MaxModelLatency  = 48;
  localparam int unsigned MaxSincosLatency = 40;

  // Per-client values the measurement unit reads beside each call
  typedef struct packed {
    f32_t ex;
    f32_t ey;
    f32_t r_min;
  } ovf_meas_ctx_t;

  // Residual pipeline, gate unit to measurement unit to lane latches
  typedef struct packed {
    f32_t [2:0]           z;        // range, azimuth, radial velocity of the detection
    f32_t [2:0]           h;        // predicted measurement
    logic [LaneWidth-1:0] lane;
    logic                 all_lanes;
  } ovf_residual_req_t;

  typedef struct packed {
    f32_t [2:0]           y;        // z - h, azimuth wrapped into [-pi, pi)
    logic [LaneWidth-1:0] lane;
    logic                 all_lanes;
  } ovf_residual_t;

  localparam int unsigned ResidualLatency = 6;

  // AXI CLIENT PORTS (inside the block, one per client)
  typedef struct packed {
    logic [AddrWidth-1:0] addr;
    logic [4:0]           beats;    // 1 to 16; the manager splits at 4 KB
  } ovf_rd_req_t;

  typedef struct packed {
    logic [63:0] data;
    logic        error;     // SLVERR or DECERR, or refused by the guard
    logic        last;      // last beat of the request
  } ovf_rd_beat_t;

  typedef struct packed {
    logic [AddrWidth-1:0] addr;
    logic [4:0]           beats;    // 1 to 16, never crossing 4 KB
  } ovf_wr_req_t;

  typedef struct packed {
    logic [63:0] data;
    logic        last;
  } ovf_wr_beat_t;

  // PARTITIONS
  typedef struct packed {
    logic [SlotWidth-1:0] first;
    logic [SlotWidth-1:0] last;
    logic [AddrWidth-1:0] base;
    logic [AddrWidth-1:0] limit;   // inclusive
  } ovf_partition_t;

endpackage
