// Bus types shared by the Overfall blocks.
package ovf_bus_pkg;

  // APB4 DEFAULT TYPES
  typedef struct packed {
    logic [31:0] paddr;
    logic [2:0]  pprot;
    logic        psel;
    logic        penable;
    logic        pwrite;
    logic [31:0] pwdata;
    logic [3:0]  pstrb;
  } ovf_apb_req_t;

  typedef struct packed {
    logic [31:0] prdata;
    logic        pready;
    logic        pslverr;
  } ovf_apb_rsp_t;

  // AXI4 DEFAULT TYPES (64-bit data, 40-bit address, 4-bit ID)
  localparam int unsigned AxiDataWidth = 64;
  localparam int unsigned AxiStrbWidth = AxiDataWidth / 8;
  localparam int unsigned AxiBeatBytes = AxiDataWidth / 8;
  localparam int unsigned AxiMaxBurstBeats = 16;
  localparam int unsigned AxiBoundaryBytes = 4096;

  localparam logic [1:0] AxiBurstIncr = 2'b01;
  localparam logic [2:0] AxiSize64    = 3'd3;
  localparam logic [1:0] AxiRespOkay   = 2'b00;
  localparam logic [1:0] AxiRespExokay = 2'b01;
  localparam logic [1:0] AxiRespSlverr = 2'b10;
  localparam logic [1:0] AxiRespDecerr = 2'b11;

  typedef struct packed {
    logic [3:0]  id;
    logic [39:0] addr;
    logic [7:0]  len;
    logic [2:0]  size;
    logic [1:0]  burst;
    logic        lock;
    logic [3:0]  cache;
    logic [2:0]  prot;
    logic [3:0]  qos;
  } ovf_axi_ax_t;

  typedef struct packed {
    logic [63:0] data;
    logic [7:0]  strb;
    logic        last;
  } ovf_axi_w_t;

  typedef struct packed {
    logic [3:0] id;
    logic [1:0] resp;
  } ovf_axi_b_t;

  typedef struct packed {
    logic [3:0]  id;
    logic [63:0] data;
    logic [1:0]  resp;
    logic        last;
  } ovf_axi_r_t;

  typedef struct packed {
    ovf_axi_ax_t aw;
    logic        aw_valid;
    ovf_axi_w_t  w;
    logic        w_valid;
    logic        b_ready;
    ovf_axi_ax_t ar;
    logic        ar_valid;
    logic        r_ready;
  } ovf_axi_req_t;

  typedef struct packed {
    logic       aw_ready;
    logic       w_ready;
    ovf_axi_b_t b;
    logic       b_valid;
    logic       ar_ready;
    ovf_axi_r_t r;
    logic       r_valid;
  } ovf_axi_rsp_t;

endpackage
