// Track record port requests of the gate steps.
module ovf_gate_port
  import ovf_pkg::*;
  import ovf_gate_pkg::*;
(
  input  ovf_gate_state_e                 state_i,
  input  logic            [ClientWidth-1:0] client_i,
  input  logic              [SlotWidth-1:0] slot_i,
  input  ovf_step_e                       kind_i,
  input  logic         [ReadCountWidth-1:0] reads_issued_i,
  input  logic         [ReadCountWidth-1:0] reads_total_i,
  input  logic                            walk_i,
  input  logic               [DetWidth-1:0] cursor_i,
  input  logic                     [31:0] near_det_i,
  input  f32_t                            near_dist_i,
  // The count is not stored, reads rebuild it from the distances
  /* verilator lint_off UNUSEDSIGNAL */
  input  ovf_near_list_t                  list_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  ovf_span_t                       span_i,
  input  logic               [DetWidth-1:0] det_index_i,
  output logic                            valid_o,
  output ovf_trk_req_t                    req_o
);

  localparam logic [3:0] MaskCursor = 4'b1000;
  localparam logic [3:0] MaskNear   = 4'b0011;
  localparam logic [3:0] MaskAddr   = 4'b1000;
  localparam logic [3:0] MaskAll    = 4'b1111;
  localparam logic [3:0] MaskMatch  = 4'b1100;

  always_comb begin
    valid_o = 1'b0;
    req_o   = '{
      client:    client_i,
      slot:      slot_i,
      row:       gate_read_row(kind_i, reads_issued_i),
      write:     1'b0,
      word_mask: '0,
      wdata:     '0
    };
    case (state_i)
      GateRead: begin
        valid_o = reads_issued_i < reads_total_i;
      end
      GateWriteCursor: begin
        valid_o                 = 1'b1;
        req_o.row               = RowWindow;
        req_o.write             = 1'b1;
        req_o.word_mask         = MaskCursor;
        req_o.wdata[3*WordWidth+:WordWidth] = 32'(cursor_i);
      end
      GateWriteNear: begin
        valid_o                 = 1'b1;
        req_o.row               = RowNear;
        req_o.write             = 1'b1;
        req_o.word_mask         = walk_i ? MaskNear : MaskAll;
        req_o.wdata[0+:WordWidth]           = near_det_i;
        req_o.wdata[WordWidth+:WordWidth]   = near_dist_i;
        req_o.wdata[2*WordWidth+:WordWidth] = list_i.entry[0].distance;
        req_o.wdata[3*WordWidth+:WordWidth] = list_i.entry[1].distance;
      end
      GateWriteAddr: begin
        valid_o                 = 1'b1;
        req_o.row               = RowAddr;
        req_o.write             = 1'b1;
        req_o.word_mask         = MaskAddr;
        for (int e = 0; e < HeadEntries; e++) begin
          req_o.wdata[3*WordWidth+DetWidth*e+:DetWidth] = list_i.entry[e].addr;
        end
        req_o.wdata[3*WordWidth+MoreBit] = list_i.more;
      end
      GateWriteList: begin
        valid_o                 = 1'b1;
        req_o.row               = RowList;
        req_o.write             = 1'b1;
        req_o.word_mask         = MaskAll;
        for (int e = HeadEntries - 1; e < ListSize; e++) begin
          req_o.wdata[WordWidth*(e-HeadEntries+1)+:WordWidth] = list_i.entry[e].distance;
        end
        for (int e = HeadEntries; e < ListSize; e++) begin
          req_o.wdata[3*WordWidth+DetWidth*(e-HeadEntries)+:DetWidth] = list_i.entry[e].addr;
        end
        req_o.wdata[3*WordWidth+SpanLsb+:$bits(ovf_span_t)] = span_i;
      end
      GateWriteMatch: begin
        valid_o                 = 1'b1;
        req_o.row               = RowMatch;
        req_o.write             = 1'b1;
        req_o.word_mask         = MaskMatch;
        req_o.wdata[2*WordWidth+:WordWidth] = 32'(det_index_i);
        req_o.wdata[3*WordWidth+:WordWidth] = near_dist_i;
      end
      default: ;
    endcase
  end

endmodule
