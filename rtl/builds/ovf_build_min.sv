// Smallest build of Overfall-EKF: one client, 64 tracks, 256 detections.
module ovf_build_min
  import ovf_pkg::*, ovf_bus_pkg::*;
(
  input  logic         clk_i,
  input  logic         rst_ni,
  input  ovf_apb_req_t apb_req_i,
  output ovf_apb_rsp_t apb_rsp_o,
  output ovf_axi_req_t axi_req_o,
  input  ovf_axi_rsp_t axi_rsp_i,
  output logic [0:0]   irq_o
);

  localparam ovf_cfg_t MinCfg = '{
    Clients:         1,
    Tracks:          64,
    Detections:      256,
    Lanes:           8,
    DescQueueDepth:  4,
    ComplQueueDepth: 4,
    AxiAddrWidth:    40,
    AxiIdWidth:      4
  };

  ovf_top #(
    .Cfg (MinCfg)
  ) u_top (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .apb_req_i (apb_req_i),
    .apb_rsp_o (apb_rsp_o),
    .axi_req_o (axi_req_o),
    .axi_rsp_i (axi_rsp_i),
    .irq_o     (irq_o)
  );

endmodule
