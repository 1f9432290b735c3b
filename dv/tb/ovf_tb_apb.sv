// APB4 requester model of the testbench and the gate-level harness.
module ovf_tb_apb #(
    parameter type req_t = logic,
    parameter type rsp_t = logic
) (
    input  logic clk_i,
    input  logic rst_ni,
    output req_t req_o,
    input  rsp_t rsp_i
);

  localparam int unsigned ReadyTimeout = 64;  // cycles

  req_t    req_q;
  bit      busy;
  realtime idle_since;
  int      errors;
  string   last_error;

  assign req_o = req_q;

  initial begin
    req_q = '0;
    busy = 1'b0;
    idle_since = -1.0;
    errors = 0;
  end

  function automatic void note_error(string msg);
    errors++;
    last_error = msg;
    $display("[%0t] APB: %s", $time, msg);
  endfunction

  // BUS OWNERSHIP
  task automatic lock();
    while (busy) @(posedge clk_i);
    busy = 1'b1;
  endtask

  task automatic unlock();
    busy = 1'b0;
  endtask

  // ONE TRANSFER
  // Requests change on the falling edge and responses are sampled on the
  // rising edge, so the bench never races the DUT. A transfer that follows
  // another at once starts its setup phase on the falling edge that ends the
  // previous access phase, giving back-to-back transfers without idle cycles.
  // Called right after the rising edge that releases reset, the DUT samples
  // the setup phase on the first rising edge out of reset. An unknown PREADY
  // of a netlist counts as a wait state.
  task automatic transfer(input logic write, input logic [31:0] addr, input logic [31:0] wdata,
                          input logic [3:0] strb, input logic [2:0] prot, output logic [31:0] rdata,
                          output logic slverr);
    int waited;

    if ($realtime != idle_since) @(negedge clk_i);
    req_q.paddr   = addr;
    req_q.pprot   = prot;
    req_q.pwrite  = write;
    req_q.pwdata  = write ? wdata : '0;
    req_q.pstrb   = write ? strb : '0;
    req_q.psel    = 1'b1;
    req_q.penable = 1'b0;
    @(negedge clk_i);
    req_q.penable = 1'b1;

    waited = 0;
    do begin
      @(posedge clk_i);
      waited++;
    end while (rsp_i.pready !== 1'b1 && waited < ReadyTimeout && rst_ni);

    rdata  = rsp_i.prdata;
    slverr = rsp_i.pslverr;
    if (!rst_ni) begin
      note_error($sformatf("reset during access to 0x%08x", addr));
    end else if (rsp_i.pready !== 1'b1) begin
      note_error($sformatf("no PREADY within %0d cycles at 0x%08x", ReadyTimeout, addr));
    end else if ($isunknown(slverr) || (!write && $isunknown(rdata))) begin
      note_error($sformatf("unknown PRDATA or PSLVERR at 0x%08x", addr));
    end

    @(negedge clk_i);
    req_q.psel    = 1'b0;
    req_q.penable = 1'b0;
    req_q.pwrite  = 1'b0;
    req_q.pstrb   = '0;
    idle_since    = $realtime;
  endtask

  // LOCKED ACCESSES
  task automatic write(input logic [31:0] addr, input logic [31:0] data, input logic [3:0] strb,
                       input logic [2:0] prot, output logic slverr);
    logic [31:0] unused_rdata;
    lock();
    transfer(1'b1, addr, data, strb, prot, unused_rdata, slverr);
    unlock();
  endtask

  task automatic read(input logic [31:0] addr, input logic [2:0] prot, output logic [31:0] data,
                      output logic slverr);
    lock();
    transfer(1'b0, addr, '0, '0, prot, data, slverr);
    unlock();
  endtask

endmodule
