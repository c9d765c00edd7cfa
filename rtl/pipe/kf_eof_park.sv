// Descriptors of one edge port parked behind an own post that waits for a credit
module kf_eof_park
  import kf_tm_pkg::*;
#(
    parameter int DEPTH = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic  i_push,
    input logic  i_push_post,
    input desc_t i_push_desc,
    input logic  i_pop,

    output logic                    o_valid,
    output logic                    o_full,
    output logic                    o_head_post,
    output desc_t                   o_head_desc,
    output logic                    o_lossless,
    output logic  [NUM_CLASSES-1:0] o_classes
);

  typedef struct packed {
    logic  post;
    desc_t desc;
  } entry_t;

  logic   [DEPTH-1:0] valid_r;
  logic   [DEPTH-1:0] valid_nxt;
  entry_t [DEPTH-1:0] entry_r;
  entry_t [DEPTH-1:0] entry_nxt;
  logic   [DEPTH-1:0] shifted;

  // Shift on pop, push into the first free entry
  // The head stays in entry 0, so the merge select reads it straight from a
  // flop.
  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      if (i_pop) begin
        shifted[i]   = (i < DEPTH - 1) ? valid_r[(i+1)%DEPTH] : 1'b0;
        entry_nxt[i] = (i < DEPTH - 1) ? entry_r[(i+1)%DEPTH] : entry_r[i];
      end else begin
        shifted[i]   = valid_r[i];
        entry_nxt[i] = entry_r[i];
      end
    end

    valid_nxt = shifted;
    for (int i = 0; i < DEPTH; i++) begin
      if (i_push && !shifted[i] && ((i == 0) || shifted[(i+DEPTH-1)%DEPTH])) begin
        valid_nxt[i]      = 1'b1;
        entry_nxt[i].post = i_push_post;
        entry_nxt[i].desc = i_push_desc;
      end
    end
  end

  // Summary for the merge
  always_comb begin
    o_valid     = valid_r[0];
    o_full      = valid_r[DEPTH-1];
    o_head_post = entry_r[0].post;
    o_head_desc = entry_r[0].desc;
    o_lossless  = 1'b0;
    o_classes   = '0;
    for (int i = 0; i < DEPTH; i++) begin
      if (valid_r[i]) begin
        o_lossless = o_lossless || entry_r[i].desc.lossless;
        o_classes[entry_r[i].desc.tclass] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= valid_nxt;
    end
  end

  // Entries need no reset, the valid bits guard them
  always_ff @(posedge i_clk) begin
    entry_r <= entry_nxt;
  end

`ifndef SYNTHESIS
  a_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> (!o_full || i_pop));

  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_valid);

  // Valid entries sit together from entry 0
  for (genvar i = 1; i < DEPTH; i++) begin : g_packed
    a_valid_packed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[i] |-> valid_r[i-1]);
  end
`endif

endmodule
