// Lowest stored detection without a holder, computed at once, for proofs at four detections.
module ovf_gate_birth
  import ovf_pkg::*;
#(
  parameter ovf_cfg_t Cfg = OvfDefaultCfg
) (
  input  logic                      clk_i,
  input  logic                      rst_ni,
  input  logic [Cfg.Detections-1:0] held_i,
  input  logic [ DetCountWidth-1:0] stored_i,
  output logic                      valid_o,
  output logic [      DetWidth-1:0] next_o
);

  always_comb begin
    valid_o = 1'b0;
    next_o  = '0;
    for (int d = Cfg.Detections - 1; d >= 0; d--) begin
      if (!held_i[d] && DetCountWidth'(d) < stored_i) begin
        valid_o = 1'b1;
        next_o  = DetWidth'(d);
      end
    end
  end

endmodule
