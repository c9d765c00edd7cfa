// End-of-frame descriptor merge.
// We take at most one waiting descriptor per cycle into the frame pipeline,
// lossless frames first and otherwise the oldest, with round robin between
// descriptors that arrived in the same cycle. The pick is registered and the
// port sees its ready in the next cycle, so no port input reaches a port
// output in the same cycle.
module kf_eof_merge
  import kf_tm_pkg::*;
#(
    /* verilator lint_off VARHIDDEN */
    // The port count is a parameter so reduced builds can shrink it
    parameter int NUM_PORTS = kf_tm_pkg::NUM_PORTS
    /* verilator lint_on VARHIDDEN */
) (
    input logic      i_clk,
    input logic      i_rst_n,
    input red_mode_t i_mode,
    input logic      i_fin_ready,
    input logic      i_take_ready,

    input  logic  [NUM_PORTS-1:0] i_desc_valid,
    output logic  [NUM_PORTS-1:0] o_desc_ready,
    input  desc_t [NUM_PORTS-1:0] i_desc,

    output logic  o_take_valid,
    output logic  o_take_lookup,
    output desc_t o_take_desc
);

  localparam int LINK_A = NUM_PORTS - 2;
  localparam int INDEX_W = $clog2(NUM_PORTS);
  localparam int DESC_W = $bits(desc_t);

  typedef logic [INDEX_W-1:0] index_t;
  typedef logic [NUM_PORTS-1:0][NUM_PORTS-1:0] matrix_t;

  logic    [NUM_PORTS-1:0]                grant_r;
  logic    [NUM_PORTS-1:0]                waiting_r;
  logic    [NUM_PORTS-1:0]                waiting_nxt;
  logic    [NUM_PORTS-1:0][NUM_PORTS-1:0] older_r;
  logic    [NUM_PORTS-1:0][NUM_PORTS-1:0] older_nxt;
  matrix_t                                ahead_r;
  matrix_t                                ahead_nxt;

  logic    [NUM_PORTS-1:0]                offered;
  logic    [NUM_PORTS-1:0]                arrive;
  logic    [NUM_PORTS-1:0]                lookup;
  logic    [NUM_PORTS-1:0]                eligible;
  logic    [NUM_PORTS-1:0]                lossless;
  logic    [NUM_PORTS-1:0]                eligible_lossless;
  logic    [NUM_PORTS-1:0]                grant;
  logic    [NUM_PORTS-1:0]                grant_any;
  logic    [NUM_PORTS-1:0]                grant_lossless;
  matrix_t                                beats;
  logic    [   DESC_W-1:0]                take_bits;

  // Round-robin position of port i behind the last port taken
  function automatic index_t rr_rank(input index_t port, input index_t last);
    rr_rank = (port > last) ? port - last - 1'b1 : port + index_t'(NUM_PORTS) - last - 1'b1;
  endfunction

  // Tie order after a take, [j][i] set when port j goes before port i
  function automatic matrix_t tie_order(input index_t last);
    for (int j = 0; j < NUM_PORTS; j++) begin
      for (int i = 0; i < NUM_PORTS; i++) begin
        tie_order[j][i] = rr_rank(index_t'(j), last) < rr_rank(index_t'(i), last);
      end
    end
  endfunction

  // Lookup need
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      lookup[p] = (p >= LINK_A) && (i_desc[p].drop == DROP_NONE) &&
          (((i_desc[p].red == RED_HSR) && (i_mode == MODE_HSR)) ||
           ((i_desc[p].red == RED_PRP) && (i_mode == MODE_PRP)));
      lossless[p] = i_desc[p].lossless;
    end
  end

  // Arrival order
  // A descriptor picked in the last cycle is still offered while its port sees
  // the ready, so it is masked. A descriptor that appears this cycle is
  // younger than every one already waiting. The updated matrix is used at
  // once, so a new arrival competes in its first cycle.
  always_comb begin
    offered = i_desc_valid & ~grant_r;
    arrive  = offered & ~waiting_r;
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int j = 0; j < NUM_PORTS; j++) begin
        if (i == j) begin
          older_nxt[i][j] = 1'b0;
        end else if (arrive[j]) begin
          older_nxt[i][j] = waiting_r[i];
        end else if (arrive[i]) begin
          older_nxt[i][j] = 1'b0;
        end else begin
          older_nxt[i][j] = older_r[i][j];
        end
      end
    end
  end

  // Eligibility
  always_comb begin
    eligible = offered & {NUM_PORTS{i_fin_ready && i_take_ready}};
    eligible_lossless = eligible & lossless;
  end

  // Oldest first, round robin on a tie
  // We pick among the lossless frames and among all frames side by side and
  // choose between the two picks at the end, and the tie order is kept as a
  // matrix, so only the eligibility sits in front of the pick.
  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int j = 0; j < NUM_PORTS; j++) begin
        beats[j][i] = (i != j) && !older_nxt[i][j] && (older_nxt[j][i] || ahead_r[j][i]);
      end
    end

    for (int i = 0; i < NUM_PORTS; i++) begin
      grant_any[i]      = eligible[i];
      grant_lossless[i] = eligible_lossless[i];
      for (int j = 0; j < NUM_PORTS; j++) begin
        if (eligible[j] && beats[j][i]) begin
          grant_any[i] = 1'b0;
        end
        if (eligible_lossless[j] && beats[j][i]) begin
          grant_lossless[i] = 1'b0;
        end
      end
    end
    grant = (eligible_lossless != '0) ? grant_lossless : grant_any;
  end

  // Take, muxed by the one-hot grant
  always_comb begin
    take_bits     = '0;
    o_take_lookup = 1'b0;
    for (int i = 0; i < NUM_PORTS; i++) begin
      take_bits     = take_bits | ({DESC_W{grant[i]}} & i_desc[i]);
      o_take_lookup = o_take_lookup | (grant[i] && lookup[i]);
    end
    o_take_valid = |grant;
    o_take_desc  = desc_t'(take_bits);
    waiting_nxt  = offered & ~grant;

    ahead_nxt    = ahead_r;
    for (int i = 0; i < NUM_PORTS; i++) begin
      if (grant[i]) begin
        ahead_nxt = tie_order(index_t'(i));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      grant_r   <= '0;
      waiting_r <= '0;
      older_r   <= '0;
      ahead_r   <= tie_order(index_t'(NUM_PORTS - 1));
    end else begin
      grant_r   <= grant;
      waiting_r <= waiting_nxt;
      older_r   <= older_nxt;
      ahead_r   <= ahead_nxt;
    end
  end

  assign o_desc_ready = grant_r;

`ifndef SYNTHESIS
  a_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(grant));

  a_grant_when_eligible :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (eligible != '0) |-> o_take_valid);

  a_grant_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (grant & ~offered) == '0);

  a_take_fin_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_take_valid |-> i_fin_ready);

  a_take_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_take_valid |-> i_take_ready);

  // Exactly one of two ports goes first on a tie
  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_tie_rows
    for (genvar j = i + 1; j < NUM_PORTS; j++) begin : g_tie_checks
      a_tie_order :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) ahead_r[i][j] != ahead_r[j][i]);
    end
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_checks
    a_desc_hold :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     (i_desc_valid[p] && !o_desc_ready[p]) |=> i_desc_valid[p]);

    a_desc_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     (i_desc_valid[p] && !o_desc_ready[p]) |=> $stable(
        i_desc[p]
    ));

    a_desc_source :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     i_desc_valid[p] |-> (32'(i_desc[p].src) == p));
  end
`endif

endmodule
