// End-of-frame descriptor merge.
// We take at most one waiting descriptor per cycle into the frame pipeline,
// lossless frames first and otherwise the oldest, with round robin between
// descriptors that arrived in the same cycle. A port sees its ready from a
// flop, in the cycle after the pick, or for a frame that looks up the table,
// in the cycle after the table took the lookup. Until then the port holds the
// descriptor, so a lossless pick can take the place of a best-effort frame
// that is still waiting for the table. A frame that will post an own entry
// is not picked while the pipeline holds no credit for the table's own post
// FIFO, and it keeps its age while it waits.
module kf_eof_merge
  import kf_tm_pkg::*;
#(
    /* verilator lint_off VARHIDDEN */
    // The port count is a parameter so reduced builds can shrink it
    parameter int NUM_PORTS = kf_tm_pkg::NUM_PORTS
    /* verilator lint_on VARHIDDEN */
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_fin_ready,
    input logic i_take_ready,
    input logic i_take_ready_lossless,
    input logic i_post_credit,

    // Ports whose lookup waits in the take register, and those it leaves
    input logic [NUM_PORTS-1:0] i_held,
    input logic [NUM_PORTS-1:0] i_release,

    input  logic  [NUM_PORTS-1:0] i_desc_valid,
    output logic  [NUM_PORTS-1:0] o_desc_ready,
    input  desc_t [NUM_PORTS-1:0] i_desc,

    output logic  o_take_valid,
    output logic  o_take_lookup,
    output logic  o_take_post,
    output desc_t o_take_desc
);

  localparam int LINK_A = NUM_PORTS - 2;
  localparam int LINK_B = NUM_PORTS - 1;
  localparam logic [NUM_PORTS-1:0] LINK_MASK = (NUM_PORTS)'((1 << LINK_A) | (1 << LINK_B));
  localparam int INDEX_W = $clog2(NUM_PORTS);
  localparam int DESC_W = $bits(desc_t);

  typedef logic [INDEX_W-1:0] index_t;
  typedef logic [NUM_PORTS-1:0][NUM_PORTS-1:0] matrix_t;

  logic    [NUM_PORTS-1:0]                ready_r;
  logic    [NUM_PORTS-1:0]                ready_nxt;
  logic    [NUM_PORTS-1:0]                waiting_r;
  logic    [NUM_PORTS-1:0]                waiting_nxt;
  logic    [NUM_PORTS-1:0][NUM_PORTS-1:0] older_r;
  logic    [NUM_PORTS-1:0][NUM_PORTS-1:0] older_nxt;
  matrix_t                                ahead_r;
  matrix_t                                ahead_nxt;

  logic    [NUM_PORTS-1:0]                offered;
  logic    [NUM_PORTS-1:0]                post;
  logic    [NUM_PORTS-1:0]                eligible;
  logic    [NUM_PORTS-1:0]                arrive;
  logic    [NUM_PORTS-1:0]                lookup;
  logic    [NUM_PORTS-1:0]                lossless;
  logic    [NUM_PORTS-1:0]                eligible_lossless;
  logic                                   any_lossless;
  logic                                   take_allowed;
  logic    [NUM_PORTS-1:0]                choice;
  logic    [NUM_PORTS-1:0]                choice_any;
  logic    [NUM_PORTS-1:0]                choice_lossless;
  logic    [NUM_PORTS-1:0]                grant;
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

  // Lookup need, in the frame's own mode
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      lookup[p] = (p >= LINK_A) && (i_desc[p].drop == DROP_NONE) &&
          (((i_desc[p].red == RED_HSR) && (i_desc[p].mode == MODE_HSR)) ||
           ((i_desc[p].red == RED_PRP) && (i_desc[p].mode == MODE_PRP)));
      post[p] = (p < LINK_A) && (i_desc[p].drop == DROP_NONE) && (i_desc[p].mode == MODE_HSR) &&
          ((i_desc[p].dest & LINK_MASK) != '0);
      lossless[p] = i_desc[p].lossless;
    end
  end

  // Arrival order
  // A descriptor is still offered while its port sees the ready, and while
  // its lookup waits in the take register, so it is masked then. A
  // descriptor that appears this cycle is younger than every one already
  // waiting. The updated matrix is used at once, so a new arrival competes in
  // its first cycle.
  always_comb begin
    offered  = i_desc_valid & ~ready_r & ~i_held;
    eligible = offered & ~(post &{NUM_PORTS{!i_post_credit}});
    arrive   = offered & ~waiting_r;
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

  // Oldest first, round robin on a tie
  // We pick among the lossless frames and among all frames side by side and
  // choose between the two picks at the end, and the tie order is kept as a
  // matrix. The readies of the buffer manager and the take register apply to
  // every port alike, so they only gate the chosen pick and never reach the
  // descriptor select.
  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int j = 0; j < NUM_PORTS; j++) begin
        beats[j][i] = (i != j) && !older_nxt[i][j] && (older_nxt[j][i] || ahead_r[j][i]);
      end
    end

    eligible_lossless = eligible & lossless;
    for (int i = 0; i < NUM_PORTS; i++) begin
      choice_any[i]      = eligible[i];
      choice_lossless[i] = eligible_lossless[i];
      for (int j = 0; j < NUM_PORTS; j++) begin
        if (eligible[j] && beats[j][i]) begin
          choice_any[i] = 1'b0;
        end
        if (eligible_lossless[j] && beats[j][i]) begin
          choice_lossless[i] = 1'b0;
        end
      end
    end
    any_lossless = (eligible_lossless != '0);
    choice       = any_lossless ? choice_lossless : choice_any;
    take_allowed = i_fin_ready && (any_lossless ? i_take_ready_lossless : i_take_ready);
    grant        = choice & {NUM_PORTS{take_allowed}};
  end

  // Take, muxed by the one-hot choice
  always_comb begin
    take_bits     = '0;
    o_take_lookup = 1'b0;
    o_take_post   = 1'b0;
    for (int i = 0; i < NUM_PORTS; i++) begin
      take_bits     = take_bits | ({DESC_W{choice[i]}} & i_desc[i]);
      o_take_lookup = o_take_lookup | (choice[i] && lookup[i]);
      o_take_post   = o_take_post | (choice[i] && post[i]);
    end
    o_take_valid = (eligible != '0) && take_allowed;
    o_take_desc  = desc_t'(take_bits);
    waiting_nxt  = offered & ~grant;
    ready_nxt    = (grant & ~lookup) | i_release;

    ahead_nxt    = ahead_r;
    for (int i = 0; i < NUM_PORTS; i++) begin
      if (grant[i]) begin
        ahead_nxt = tie_order(index_t'(i));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r   <= '0;
      waiting_r <= '0;
      older_r   <= '0;
      ahead_r   <= tie_order(index_t'(NUM_PORTS - 1));
    end else begin
      ready_r   <= ready_nxt;
      waiting_r <= waiting_nxt;
      older_r   <= older_nxt;
      ahead_r   <= ahead_nxt;
    end
  end

  assign o_desc_ready = ready_r;

`ifndef SYNTHESIS
  a_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(grant));

  a_grant_when_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   ((eligible != '0) && i_fin_ready && i_take_ready) |-> o_take_valid);

  a_grant_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (grant & ~eligible) == '0);

  a_post_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (o_take_valid && o_take_post) |-> i_post_credit);

  a_take_fin_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_take_valid |-> i_fin_ready);

  // Only a lossless pick may take the place of a waiting lookup
  a_take_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_take_valid |-> (i_take_ready || (i_take_ready_lossless && o_take_desc.lossless)));

  a_lossless_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (o_take_valid && !o_take_desc.lossless) |-> ((eligible & lossless) == '0));

  a_release_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_release & ~i_held) == '0);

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
