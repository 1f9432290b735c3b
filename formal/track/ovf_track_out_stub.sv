// Output record buffer reduced to its answer at a record begin, for the track proof.
module ovf_track_out
  import ovf_pkg::*;
#(
  parameter  ovf_cfg_t    Cfg        = OvfDefaultCfg,
  localparam int unsigned ClientBits = (Cfg.Clients > 1) ? $clog2(Cfg.Clients) : 1
) (
  input  logic                          clk_i,
  input  logic                          rst_ni,
  input  ovf_frame_ctx_t                frame_ctx_i     [Cfg.Clients],
  input  logic        [Cfg.Clients-1:0] start_i,
  input  logic        [Cfg.Clients-1:0] clear_i,
  input  logic        [Cfg.Clients-1:0] reserve_i,
  input  logic                          rec_begin_i,
  input  logic         [ClientBits-1:0] rec_client_i,
  output logic                          rec_write_o,
  input  logic                          row_valid_i,
  input  logic [$clog2(OutputRows)-1:0] row_index_i,
  input  logic      [TrackRowWidth-1:0] row_data_i,
  input  logic                          rec_end_i,
  output logic        [Cfg.Clients-1:0] room_o,
  output logic        [Cfg.Clients-1:0] idle_o,
  output logic        [Cfg.Clients-1:0] error_o,
  output logic                   [15:0] records_o       [Cfg.Clients],
  output logic        [Cfg.Clients-1:0] overflow_o,
  output logic        [Cfg.Clients-1:0] wr_req_valid_o,
  output ovf_wr_req_t                   wr_req_o        [Cfg.Clients],
  input  logic        [Cfg.Clients-1:0] wr_req_ready_i,
  output logic        [Cfg.Clients-1:0] wr_beat_valid_o,
  output ovf_wr_beat_t                  wr_beat_o       [Cfg.Clients],
  input  logic        [Cfg.Clients-1:0] wr_beat_ready_i,
  input  logic        [Cfg.Clients-1:0] wr_resp_valid_i,
  input  logic                          wr_resp_error_i
);

  // The buffer never drives the track port. Whether a record place is free
  // at a record begin is a free input of the harness.
  assign rec_write_o     = ovf_track_mgr_fv.rec_write_i;
  assign room_o          = '0;
  assign idle_o          = '0;
  assign error_o         = '0;
  assign records_o       = '{default: '0};
  assign overflow_o      = '0;
  assign wr_req_valid_o  = '0;
  assign wr_req_o        = '{default: '0};
  assign wr_beat_valid_o = '0;
  assign wr_beat_o       = '{default: '0};

endmodule
