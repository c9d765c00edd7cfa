// Configuration registers of one port
//
// The access side decodes the offset, checks a write for refused values and
// returns the read data, all within the first access cycle. The write side
// takes a strobe, offset and merged data that kf_regs registered in that cycle,
// so no decode sits between the APB inputs and the configuration flops.
module kf_regs_port
  import kf_tm_pkg::*;
#(
    parameter int PORT = 0
) (
    input logic i_clk,
    input logic i_rst_n,

    // Access at a byte offset inside the port block
    input  logic [ 5:0] i_offset,
    input  logic [31:0] i_wdata,
    input  logic [ 3:0] i_strb,
    output logic        o_hit,
    output logic        o_refuse,
    output logic [31:0] o_rdata,

    // Write decoded in the previous cycle
    input logic        i_write,
    input logic [ 5:0] i_write_offset,
    input logic [31:0] i_write_data,

    input logic [NUM_PRIOS-1:0] i_pause_req,

    output port_cfg_t o_cfg
);

  // Register offsets
  localparam logic [5:0] OFFSET_CTRL = 6'h00;
  localparam logic [5:0] OFFSET_FWD_MASK = 6'h04;
  localparam logic [5:0] OFFSET_DEFAULT = 6'h08;
  localparam logic [5:0] OFFSET_PFC_MAP_LO = 6'h0C;
  localparam logic [5:0] OFFSET_PFC_MAP_HI = 6'h10;
  localparam logic [5:0] OFFSET_QUANTUM01 = 6'h14;
  localparam logic [5:0] OFFSET_QUANTUM23 = 6'h18;
  localparam logic [5:0] OFFSET_QUANTUM45 = 6'h1C;
  localparam logic [5:0] OFFSET_QUANTUM67 = 6'h20;
  localparam logic [5:0] OFFSET_RED_ID = 6'h24;
  localparam logic [5:0] OFFSET_PAUSE_REQ = 6'h28;

  // Reset values
  localparam logic [15:0] QUANTUM_RESET = 16'd1536;
  localparam logic [11:0] VID_RESET = 12'd1;
  localparam logic [3:0] RED_ID_RESET = (PORT == NUM_PORTS - 2) ? 4'hA :
      (PORT == NUM_PORTS - 1) ? 4'hB : 4'h0;

  // Below this quantum the round robin can need more than two turns after a
  // 1,536-byte frame, and a port falls behind the line when all ten ports
  // take a frame in the same cycle.
  localparam logic [15:0] QUANTUM_MIN = 16'd1024;

  port_cfg_t                         cfg_r;
  port_cfg_t                         cfg_nxt;
  logic      [           31:0]       current;
  logic      [           31:0]       byte_mask;
  logic                              pause_merged;
  logic      [            1:0]       vlan_merged;
  logic      [            3:0]       quantum_low;
  logic      [NUM_CLASSES-1:0][15:0] quantum_merged;

  function automatic port_cfg_t reset_value();
    reset_value           = '0;
    reset_value.rx_en     = 1'b1;
    reset_value.tx_en     = 1'b1;
    reset_value.trust     = 1'b1;
    reset_value.vlan_mode = VLAN_KEEP;
    reset_value.fwd_mask  = '1;
    reset_value.def_vid   = VID_RESET;
    reset_value.red_id    = RED_ID_RESET;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      reset_value.pfc_map[c] = NUM_PRIOS'(1) << c;
      reset_value.quantum[c] = QUANTUM_RESET;
    end
  endfunction

  // Read and decode
  always_comb begin
    o_hit   = 1'b1;
    current = '0;
    case (i_offset)
      OFFSET_CTRL: begin
        current[0]   = cfg_r.rx_en;
        current[1]   = cfg_r.tx_en;
        current[2]   = cfg_r.trust;
        current[3]   = cfg_r.pause_en;
        current[5:4] = cfg_r.vlan_mode;
        current[6]   = cfg_r.pcp_remark;
      end
      OFFSET_FWD_MASK: current[NUM_PORTS-1:0] = cfg_r.fwd_mask;
      OFFSET_DEFAULT: begin
        current[11:0]  = cfg_r.def_vid;
        current[14:12] = cfg_r.def_prio;
      end
      OFFSET_PFC_MAP_LO: current = cfg_r.pfc_map[3:0];
      OFFSET_PFC_MAP_HI: current = cfg_r.pfc_map[7:4];
      OFFSET_QUANTUM01: current = cfg_r.quantum[1:0];
      OFFSET_QUANTUM23: current = cfg_r.quantum[3:2];
      OFFSET_QUANTUM45: current = cfg_r.quantum[5:4];
      OFFSET_QUANTUM67: current = cfg_r.quantum[7:6];
      OFFSET_RED_ID: current[3:0] = cfg_r.red_id;
      OFFSET_PAUSE_REQ: current[NUM_PRIOS-1:0] = i_pause_req;
      default: o_hit = 1'b0;
    endcase
  end

  assign o_rdata = current;

  // Byte enables
  always_comb begin
    for (int b = 0; b < 4; b++) begin
      byte_mask[8*b+:8] = {8{i_strb[b]}};
    end
  end

  // Refused values. Interlinks never pause, VLAN mode 3 is undefined, and a
  // quantum below QUANTUM_MIN would cost line rate. Every check merges the
  // write data into its own register, so only the final select waits for the
  // offset decode.
  always_comb begin
    pause_merged = i_strb[0] ? i_wdata[3] : cfg_r.pause_en;
    vlan_merged  = i_strb[0] ? i_wdata[5:4] : cfg_r.vlan_mode;
    for (int q = 0; q < NUM_CLASSES / 2; q++) begin
      quantum_merged[2*q] = (cfg_r.quantum[2*q] & ~byte_mask[15:0]) |
          (i_wdata[15:0] & byte_mask[15:0]);
      quantum_merged[2*q+1] = (cfg_r.quantum[2*q+1] & ~byte_mask[31:16]) |
          (i_wdata[31:16] & byte_mask[31:16]);
      quantum_low[q] = (quantum_merged[2*q] < QUANTUM_MIN) || (quantum_merged[2*q+1] < QUANTUM_MIN);
    end

    o_refuse = 1'b0;
    case (i_offset)
      OFFSET_CTRL: o_refuse = (pause_merged && (PORT >= NUM_EDGE)) || (vlan_merged == 2'd3);
      OFFSET_QUANTUM01: o_refuse = quantum_low[0];
      OFFSET_QUANTUM23: o_refuse = quantum_low[1];
      OFFSET_QUANTUM45: o_refuse = quantum_low[2];
      OFFSET_QUANTUM67: o_refuse = quantum_low[3];
      default: ;
    endcase
  end

  // Write
  always_comb begin
    cfg_nxt = cfg_r;
    if (i_write) begin
      case (i_write_offset)
        OFFSET_CTRL: begin
          cfg_nxt.rx_en      = i_write_data[0];
          cfg_nxt.tx_en      = i_write_data[1];
          cfg_nxt.trust      = i_write_data[2];
          cfg_nxt.pause_en   = i_write_data[3];
          cfg_nxt.vlan_mode  = vlan_mode_t'(i_write_data[5:4]);
          cfg_nxt.pcp_remark = i_write_data[6];
        end
        OFFSET_FWD_MASK: cfg_nxt.fwd_mask = i_write_data[NUM_PORTS-1:0];
        OFFSET_DEFAULT: begin
          cfg_nxt.def_vid  = i_write_data[11:0];
          cfg_nxt.def_prio = i_write_data[14:12];
        end
        OFFSET_PFC_MAP_LO: cfg_nxt.pfc_map[3:0] = i_write_data;
        OFFSET_PFC_MAP_HI: cfg_nxt.pfc_map[7:4] = i_write_data;
        OFFSET_QUANTUM01: cfg_nxt.quantum[1:0] = i_write_data;
        OFFSET_QUANTUM23: cfg_nxt.quantum[3:2] = i_write_data;
        OFFSET_QUANTUM45: cfg_nxt.quantum[5:4] = i_write_data;
        OFFSET_QUANTUM67: cfg_nxt.quantum[7:6] = i_write_data;
        OFFSET_RED_ID: cfg_nxt.red_id = i_write_data[3:0];
        default: ;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_r <= reset_value();
    end else begin
      cfg_r <= cfg_nxt;
    end
  end

  assign o_cfg = cfg_r;

`ifndef SYNTHESIS
  if (PORT >= NUM_EDGE) begin : g_link
    a_link_no_pause :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !cfg_r.pause_en);
  end

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_quantum_check
    a_quantum_legal :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) cfg_r.quantum[c] >= QUANTUM_MIN);
  end

  a_vlan_mode_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cfg_r.vlan_mode != 2'd3);
`endif

endmodule
