// Request flops in front of a buffer manager arbiter
//
// Each requester's valid and request go straight into flops, and the arbiter
// picks among the flops. Ready is the pick delayed by one cycle, so a request
// shown in cycle t can be picked in t + 1 and sees its ready in t + 2. The
// requester holds its request until ready, so the flop reloads the same value
// while it waits. Only the bits set in RISE may change while it waits, and
// only from 0 to 1.
module kf_buf_req #(
    parameter int NUM_REQ = 4,
    parameter int WIDTH = 8,
    parameter logic [WIDTH-1:0] RISE = '0
) (
    input logic i_clk,
    input logic i_rst_n,

    // Requesters
    input  logic [NUM_REQ-1:0]            i_valid,
    output logic [NUM_REQ-1:0]            o_ready,
    input  logic [NUM_REQ-1:0][WIDTH-1:0] i_req,

    // Arbiter
    output logic [NUM_REQ-1:0]            o_valid,
    output logic [NUM_REQ-1:0][WIDTH-1:0] o_req,
    input  logic [NUM_REQ-1:0]            i_taken
);

  logic [NUM_REQ-1:0]            valid_r;
  logic [NUM_REQ-1:0]            valid_nxt;
  logic [NUM_REQ-1:0]            ready_r;
  logic [NUM_REQ-1:0][WIDTH-1:0] req_r;

  // A picked request is still shown in the cycle of its pick and in the cycle
  // of its ready. It must not be loaded again in either, or it would be
  // picked twice.
  assign valid_nxt = i_valid & ~ready_r & ~i_taken;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      ready_r <= '0;
    end else begin
      valid_r <= valid_nxt;
      ready_r <= i_taken;
    end
  end

  // Request flops, qualified by valid_r
  always_ff @(posedge i_clk) begin
    req_r <= i_req;
  end

  assign o_valid = valid_r;
  assign o_req   = req_r;
  assign o_ready = ready_r;

`ifndef SYNTHESIS
  a_taken_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_taken & ~valid_r) == '0);
  a_ready_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_ready & ~i_valid) == '0);
  for (genvar r = 0; r < NUM_REQ; r++) begin : g_request
    a_hold :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_valid[r] && !o_ready[r]) |=>
                     (i_valid[r] && ((($past(
        i_req[r]
    ) ^ i_req[r]) & ~RISE) == '0) && (($past(
        i_req[r]
    ) & ~i_req[r]) == '0)));
    // The flop shows what the requester still holds, or a bit that has risen since
    a_flop_current :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid[r] |->
                     (i_valid[r] && (((o_req[r] ^ i_req[r]) & ~RISE) == '0) &&
                      ((o_req[r] & ~i_req[r]) == '0)));
    a_ready_after_pick :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_taken[r] |=> (o_ready[r] &&
                     !o_valid[r]));
  end
`endif

endmodule
