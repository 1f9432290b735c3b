// Largest range-Doppler build: range FFT up to 1024 points, Doppler FFT up to 256.
module ovf_rdp_build_large
  import ovf_rdp_pkg::*, ovf_bus_pkg::*;
(
  input  logic         clk_i,
  input  logic         rst_ni,
  input  ovf_apb_req_t apb_req_i,
  output ovf_apb_rsp_t apb_rsp_o,
  output ovf_axi_req_t axi_req_o,
  input  ovf_axi_rsp_t axi_rsp_i,
  output logic         irq_o
);

  localparam ovf_rdp_cfg_t BuildCfg = '{
    MaxRangeFft:     1024,
    MaxDopplerFft:   256,
    DescQueueDepth:  4,
    ComplQueueDepth: 4,
    AxiAddrWidth:    40,
    AxiIdWidth:      4
  };

  ovf_rdp_top #(
    .Cfg (BuildCfg)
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
