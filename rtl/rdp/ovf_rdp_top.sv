// Range-Doppler engine, top level.
module ovf_rdp_top
  import ovf_rdp_pkg::*, ovf_bus_pkg::*;
#(
  parameter ovf_rdp_cfg_t Cfg       = RdpDefaultCfg,
  parameter type          apb_req_t = ovf_apb_req_t,
  parameter type          apb_rsp_t = ovf_apb_rsp_t,
  parameter type          axi_req_t = ovf_axi_req_t,
  parameter type          axi_rsp_t = ovf_axi_rsp_t
) (
  input  logic     clk_i,
  // Assertions disable on the reset, which is not a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  input  logic     rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  input  apb_req_t apb_req_i,
  output apb_rsp_t apb_rsp_o,
  output axi_req_t axi_req_o,
  input  axi_rsp_t axi_rsp_i,
  output logic     irq_o
);

  localparam int unsigned LevelWidth = 4;

  // HOST AND QUEUES
  logic                            queue_busy;
  logic                            seq_busy;
  logic                            resetting;
  logic                            soft_reset;
  rdp_window_t                     window;
  logic                            push;
  logic           [ AddrWidth-1:0] push_addr;
  logic                            push_ready;
  logic                            desc_valid;
  logic           [ AddrWidth-1:0] desc_addr;
  logic                            desc_pop;
  logic                            post;
  rdp_compl_t                      post_data;
  logic                            compl_valid;
  rdp_compl_t                      compl_head;
  logic                            compl_pop;
  logic           [LevelWidth-1:0] desc_level;
  logic           [LevelWidth-1:0] compl_level;
  logic                            coef_wr;
  logic                            coef_rd;
  logic                            coef_doppler;
  logic           [ MaxFftLog-1:0] coef_wr_index;
  logic           [ MaxFftLog-1:0] coef_rd_index;
  logic           [ CoefWidth-1:0] coef_wdata;
  logic           [ CoefWidth-1:0] coef_rdata;

  // AXI MANAGER PORTS
  logic                            rd_seg_valid;
  rdp_segment_t                    rd_seg;
  logic                            rd_seg_ready;
  logic                            rd_beat_valid;
  rdp_read_beat_t                  rd_beat;
  logic                            rd_beat_ready;
  logic           [NumStreams-1:0] wr_seg_valid;
  rdp_segment_t                    wr_seg          [NumStreams];
  logic           [NumStreams-1:0] wr_seg_ready;
  logic           [NumStreams-1:0] wr_beat_valid;
  logic           [          63:0] wr_beat         [NumStreams];
  logic           [NumStreams-1:0] wr_beat_ready;
  logic                            stop;
  rdp_bus_error_t                  bus_error;
  logic                            rd_idle;
  logic                            wr_idle;

  // DATAPATH
  logic                            clear;
  logic                            start;
  logic                            cfar_start;
  rdp_pass_cfg_t                   pass;
  rdp_desc_t                       desc;
  logic                            drain;
  logic                            sample_valid;
  rdp_sample_t                     sample;
  logic                            sample_ready;
  logic                            win_valid;
  rdp_sample_t                     win;
  logic                            win_ready;
  logic                            fft_valid;
  rdp_sample_t                     fft_out;
  logic                            fft_ready;
  logic                            fft_idle;
  logic                            integ_idle;
  logic                            tile_idle;
  logic                            cfar_valid;
  logic           [PowerWidth-1:0] cfar_value;
  logic                            cfar_ready;
  logic                            rec_valid;
  rdp_record_t                     rec;
  logic                            rec_ready;
  logic                            cfar_done;
  logic                            records_done;
  logic           [CountWidth-1:0] detections;
  logic                            overflow;
  logic           [           1:0] window_sat;
  logic           [           4:0] fft_sat;
  logic                            power_sat;

  // REGISTERS
  ovf_rdp_regs #(
    .Cfg      (Cfg),
    .apb_req_t(apb_req_t),
    .apb_rsp_t(apb_rsp_t)
  ) u_regs (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .apb_req_i     (apb_req_i),
    .apb_rsp_o     (apb_rsp_o),
    .queue_busy_i  (queue_busy),
    .seq_busy_i    (seq_busy),
    .resetting_i   (resetting),
    .soft_reset_o  (soft_reset),
    .window_o      (window),
    .push_o        (push),
    .push_addr_o   (push_addr),
    .push_ready_i  (push_ready),
    .compl_valid_i (compl_valid),
    .compl_head_i  (compl_head),
    .compl_pop_o   (compl_pop),
    .post_i        (post),
    .post_status_i (post_data.status),
    .desc_level_i  (desc_level),
    .compl_level_i (compl_level),
    .coef_wr_o      (coef_wr),
    .coef_rd_o      (coef_rd),
    .coef_doppler_o (coef_doppler),
    .coef_wr_index_o(coef_wr_index),
    .coef_rd_index_o(coef_rd_index),
    .coef_wdata_o   (coef_wdata),
    .coef_rdata_i   (coef_rdata),
    .irq_o         (irq_o)
  );

  // QUEUES
  ovf_rdp_queue #(
    .Cfg(Cfg)
  ) u_queue (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .push_i       (push),
    .push_addr_i  (push_addr),
    .push_ready_o (push_ready),
    .desc_valid_o (desc_valid),
    .desc_addr_o  (desc_addr),
    .desc_pop_i   (desc_pop),
    .post_i       (post),
    .post_data_i  (post_data),
    .compl_valid_o(compl_valid),
    .compl_head_o (compl_head),
    .compl_pop_i  (compl_pop),
    .desc_level_o (desc_level),
    .compl_level_o(compl_level),
    .busy_o       (queue_busy)
  );

  // SEQUENCER
  ovf_rdp_seq #(
    .Cfg(Cfg)
  ) u_seq (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .window_i         (window),
    .soft_reset_i     (soft_reset),
    .resetting_o      (resetting),
    .busy_o           (seq_busy),
    .desc_valid_i     (desc_valid),
    .desc_addr_i      (desc_addr),
    .desc_pop_o       (desc_pop),
    .post_o           (post),
    .post_data_o      (post_data),
    .rd_seg_valid_o   (rd_seg_valid),
    .rd_seg_o         (rd_seg),
    .rd_seg_ready_i   (rd_seg_ready),
    .rd_beat_valid_i  (rd_beat_valid),
    .rd_beat_i        (rd_beat),
    .cube_seg_valid_o (wr_seg_valid[StreamCube]),
    .cube_seg_o       (wr_seg[StreamCube]),
    .cube_seg_ready_i (wr_seg_ready[StreamCube]),
    .power_seg_valid_o(wr_seg_valid[StreamPower]),
    .power_seg_o      (wr_seg[StreamPower]),
    .power_seg_ready_i(wr_seg_ready[StreamPower]),
    .stop_o           (stop),
    .error_i          (bus_error),
    .rd_idle_i        (rd_idle),
    .wr_idle_i        (wr_idle),
    .clear_o          (clear),
    .start_o          (start),
    .cfar_start_o     (cfar_start),
    .pass_o           (pass),
    .desc_o           (desc),
    .drain_o          (drain),
    .fft_in_valid_i   (win_valid),
    .fft_in_ready_i   (win_ready),
    .fft_out_valid_i  (fft_valid),
    .fft_out_ready_i  (fft_ready),
    .tile_idle_i      (tile_idle),
    .fft_idle_i       (fft_idle),
    .integ_idle_i     (integ_idle),
    .records_done_i   (records_done),
    .detections_i     (detections),
    .overflow_i       (overflow),
    .window_sat_i     (window_sat),
    .fft_sat_i        (fft_sat),
    .power_sat_i      (power_sat)
  );

  // AXI MANAGER
  ovf_rdp_axi #(
    .Cfg      (Cfg),
    .axi_req_t(axi_req_t),
    .axi_rsp_t(axi_rsp_t)
  ) u_axi (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .axi_req_o      (axi_req_o),
    .axi_rsp_i      (axi_rsp_i),
    .window_i       (window),
    .rd_seg_valid_i (rd_seg_valid),
    .rd_seg_i       (rd_seg),
    .rd_seg_ready_o (rd_seg_ready),
    .rd_beat_valid_o(rd_beat_valid),
    .rd_beat_o      (rd_beat),
    .rd_beat_ready_i(rd_beat_ready),
    .wr_seg_valid_i (wr_seg_valid),
    .wr_seg_i       (wr_seg),
    .wr_seg_ready_o (wr_seg_ready),
    .wr_beat_valid_i(wr_beat_valid),
    .wr_beat_i      (wr_beat),
    .wr_beat_ready_o(wr_beat_ready),
    .stop_i         (stop),
    .error_o        (bus_error),
    .rd_idle_o      (rd_idle),
    .wr_idle_o      (wr_idle),
    .clear_i        (clear)
  );

  // FEED
  ovf_rdp_tile #(
    .Cfg(Cfg)
  ) u_tile (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .pass_i         (pass),
    .start_i        (start),
    .clear_i        (clear),
    .rd_beat_valid_i(rd_beat_valid),
    .rd_beat_i      (rd_beat),
    .rd_beat_ready_o(rd_beat_ready),
    .sample_valid_o (sample_valid),
    .sample_o       (sample),
    .sample_ready_i (sample_ready),
    .idle_o         (tile_idle)
  );

  // WINDOW
  // The host port of the registers serves both table ports
  ovf_rdp_window #(
    .Cfg(Cfg)
  ) u_window (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .pass_i         (pass),
    .start_i        (start),
    .clear_i        (clear),
    .sample_valid_i (sample_valid),
    .sample_i       (sample),
    .sample_ready_o (sample_ready),
    .win_valid_o    (win_valid),
    .win_o          (win),
    .win_ready_i    (win_ready),
    .coef_wr_i      (coef_wr),
    .coef_rd_i      (coef_rd),
    .coef_doppler_i (coef_doppler),
    .coef_wr_index_i(coef_wr_index),
    .coef_rd_index_i(coef_rd_index),
    .coef_wdata_i   (coef_wdata),
    .coef_rdata_o   (coef_rdata),
    .sat_o          (window_sat)
  );

  // FFT
  ovf_rdp_fft #(
    .Cfg(Cfg)
  ) u_fft (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .size_log_i (pass.size_log),
    .scale_i    (pass.scale),
    .clear_i    (clear),
    .in_valid_i (win_valid),
    .in_i       (win),
    .in_ready_o (win_ready),
    .out_valid_o(fft_valid),
    .out_o      (fft_out),
    .out_ready_i(fft_ready),
    .drain_i    (drain),
    .idle_o     (fft_idle),
    .sat_o      (fft_sat)
  );

  // OUTPUT STAGE AND INTEGRATION
  ovf_rdp_integ #(
    .Cfg(Cfg)
  ) u_integ (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .pass_i        (pass),
    .desc_i        (desc),
    .start_i       (start),
    .clear_i       (clear),
    .sample_valid_i(fft_valid),
    .sample_i      (fft_out),
    .sample_ready_o(fft_ready),
    .cube_valid_o  (wr_beat_valid[StreamCube]),
    .cube_beat_o   (wr_beat[StreamCube]),
    .cube_ready_i  (wr_beat_ready[StreamCube]),
    .power_valid_o (wr_beat_valid[StreamPower]),
    .power_beat_o  (wr_beat[StreamPower]),
    .power_ready_i (wr_beat_ready[StreamPower]),
    .cfar_valid_o  (cfar_valid),
    .cfar_value_o  (cfar_value),
    .cfar_ready_i  (cfar_ready),
    .sat_o         (power_sat),
    .idle_o        (integ_idle)
  );

  // CFAR
  ovf_rdp_cfar #(
    .Cfg(Cfg)
  ) u_cfar (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .desc_i       (desc),
    .start_i      (cfar_start),
    .clear_i      (clear),
    .value_valid_i(cfar_valid),
    .value_i      (cfar_value),
    .value_ready_o(cfar_ready),
    .rec_valid_o  (rec_valid),
    .rec_o        (rec),
    .rec_ready_i  (rec_ready),
    .done_o       (cfar_done)
  );

  // DETECTION RECORDS
  ovf_rdp_records #(
    .Cfg(Cfg)
  ) u_records (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .desc_i         (desc),
    .start_i        (cfar_start),
    .clear_i        (clear),
    .cfar_done_i    (cfar_done),
    .rec_valid_i    (rec_valid),
    .rec_i          (rec),
    .rec_ready_o    (rec_ready),
    .wr_seg_valid_o (wr_seg_valid[StreamRecords]),
    .wr_seg_o       (wr_seg[StreamRecords]),
    .wr_seg_ready_i (wr_seg_ready[StreamRecords]),
    .wr_beat_valid_o(wr_beat_valid[StreamRecords]),
    .wr_beat_o      (wr_beat[StreamRecords]),
    .wr_beat_ready_i(wr_beat_ready[StreamRecords]),
    .count_o        (detections),
    .overflow_o     (overflow),
    .done_o         (records_done)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  a_no_push_resetting :
  assert property (resetting |-> !push);
`endif

endmodule
