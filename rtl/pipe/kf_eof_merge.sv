// End-of-frame descriptor merge.
// We take at most one waiting descriptor per cycle into the frame pipeline,
// lossless frames first and otherwise the oldest, with round robin between
// descriptors that arrived in the same cycle. A port sees its ready from a
// flop, in the cycle after the pick, or for a frame that looks up the table,
// in the cycle after the table took the lookup. Until then the port holds the
// descriptor, so a lossless pick can take the place of a best-effort frame
// that is still waiting for the table. An edge frame that will post an own
// entry and finds no credit for the table's own post FIFO is parked with its
// age, and so are the later frames of its port, which frees the port for the
// next descriptor. A lossless frame that goes to no interlink passes the
// parked frames when none is lossless or of its class, and any other
// lossless frame behind them, also one the ingress port still holds, promotes
// the oldest frame of its port. The tiers are lossless frames that spend no
// credit, lossless frames that spend one, promoted frames, and the rest by
// age, where a promoted frame that spends no credit drops to the last tier
// after each pick that put one ahead of the age order.
module kf_eof_merge
  import kf_tm_pkg::*;
#(
    /* verilator lint_off VARHIDDEN */
    // The port count is a parameter so reduced builds can shrink it
    parameter int NUM_PORTS  = kf_tm_pkg::NUM_PORTS,
    /* verilator lint_on VARHIDDEN */
    parameter int PARK_DEPTH = 4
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
    input  logic  [NUM_PORTS-1:0] i_lossless_wait,

    output logic  o_take_valid,
    output logic  o_take_lookup,
    output logic  o_take_post,
    output logic  o_take_urgent,
    output desc_t o_take_desc
);

  localparam int LINK_A = NUM_PORTS - 2;
  localparam int LINK_B = NUM_PORTS - 1;
  localparam logic [NUM_PORTS-1:0] LINK_MASK = (NUM_PORTS)'((1 << LINK_A) | (1 << LINK_B));
  localparam int INDEX_W = $clog2(NUM_PORTS);
  localparam int DESC_W = $bits(desc_t);

  typedef logic [INDEX_W-1:0] index_t;
  typedef logic [NUM_PORTS-1:0][NUM_PORTS-1:0] matrix_t;
  typedef logic [NUM_CLASSES-1:0] class_mask_t;

  logic        [NUM_PORTS-1:0]                ready_r;
  logic        [NUM_PORTS-1:0]                ready_nxt;
  logic        [NUM_PORTS-1:0]                waiting_r;
  logic        [NUM_PORTS-1:0]                waiting_nxt;
  logic        [NUM_PORTS-1:0][NUM_PORTS-1:0] older_r;
  logic        [NUM_PORTS-1:0][NUM_PORTS-1:0] older_nxt;
  matrix_t                                    ahead_r;
  matrix_t                                    ahead_nxt;

  logic        [NUM_PORTS-1:0]                offered;
  logic        [NUM_PORTS-1:0]                post;
  logic        [NUM_PORTS-1:0]                eligible;
  logic        [NUM_PORTS-1:0]                arrive;
  logic        [NUM_PORTS-1:0]                lookup;
  logic        [NUM_PORTS-1:0]                lossless;
  logic        [NUM_PORTS-1:0]                urgent;
  logic        [NUM_PORTS-1:0]                own_lossless;
  logic        [NUM_PORTS-1:0]                spends;
  logic        [NUM_PORTS-1:0]                eligible_lossless;
  logic        [NUM_PORTS-1:0]                eligible_quick;
  logic        [NUM_PORTS-1:0]                eligible_promoted;
  logic        [NUM_PORTS-1:0]                present;
  logic        [NUM_PORTS-1:0]                behind;
  logic        [NUM_PORTS-1:0]                passes;
  logic        [NUM_PORTS-1:0]                from_park;
  logic        [NUM_PORTS-1:0]                push;
  logic        [NUM_PORTS-1:0]                pop;
  logic        [NUM_PORTS-1:0]                parked;
  logic        [NUM_PORTS-1:0]                park_full;
  logic        [NUM_PORTS-1:0]                park_lossless;
  logic        [NUM_PORTS-1:0]                park_head_post;
  desc_t       [NUM_PORTS-1:0]                park_head;
  class_mask_t [NUM_PORTS-1:0]                park_classes;
  desc_t       [NUM_PORTS-1:0]                candidate;
  logic                                       any_lossless;
  logic                                       any_quick;
  logic                                       any_promoted;
  logic                                       yield_r;
  logic                                       yield_nxt;
  logic                                       take_allowed;
  logic        [NUM_PORTS-1:0]                choice;
  logic        [NUM_PORTS-1:0]                choice_any;
  logic        [NUM_PORTS-1:0]                choice_lossless;
  logic        [NUM_PORTS-1:0]                choice_quick;
  logic        [NUM_PORTS-1:0]                choice_promoted;
  logic        [NUM_PORTS-1:0]                grant;
  matrix_t                                    beats;
  logic        [   DESC_W-1:0]                take_bits;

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

  // Parks of the edge ports
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_parks
    if (p < LINK_A) begin : g_edge
      kf_eof_park #(
          .DEPTH(PARK_DEPTH)
      ) u_park (
          .i_clk      (i_clk),
          .i_rst_n    (i_rst_n),
          .i_push     (push[p]),
          .i_push_post(post[p]),
          .i_push_desc(i_desc[p]),
          .i_pop      (pop[p]),
          .o_valid    (parked[p]),
          .o_full     (park_full[p]),
          .o_head_post(park_head_post[p]),
          .o_head_desc(park_head[p]),
          .o_lossless (park_lossless[p]),
          .o_classes  (park_classes[p])
      );
    end else begin : g_link
      assign parked[p]         = 1'b0;
      assign park_full[p]      = 1'b0;
      assign park_head_post[p] = 1'b0;
      assign park_head[p]      = '0;
      assign park_lossless[p]  = 1'b0;
      assign park_classes[p]   = '0;
    end
  end

  // Candidate of each port
  // A port offers its park head, or its descriptor when nothing is parked or
  // when the descriptor may pass the parked frames. A passing frame goes to
  // no interlink, so it neither posts nor takes a sequence number, and the
  // numbers of one port stay in arrival order. A park head or descriptor with
  // a lossless frame behind it, parked, presented or still in the ingress
  // port, is promoted. The interlinks have no park, so their flag promotes
  // the presented frame.
  always_comb begin
    offered = i_desc_valid & ~ready_r & ~i_held;
    behind  = i_lossless_wait;
    for (int p = 0; p < NUM_PORTS; p++) begin
      passes[p] = parked[p] && offered[p] && lossless[p] && !park_lossless[p] &&
          ((i_desc[p].dest & LINK_MASK) == '0) && !park_classes[p][i_desc[p].tclass];
      from_park[p] = parked[p] && !passes[p];
      if (from_park[p]) begin
        eligible[p] = !park_head_post[p] || i_post_credit;
        urgent[p] = park_lossless[p] || (offered[p] && lossless[p]) || behind[p];
        own_lossless[p] = park_head[p].lossless;
        spends[p] = park_head_post[p];
        candidate[p] = park_head[p];
      end else begin
        eligible[p] = offered[p] && !(post[p] && !i_post_credit);
        urgent[p] = lossless[p] || behind[p];
        own_lossless[p] = lossless[p];
        spends[p] = post[p];
        candidate[p] = i_desc[p];
      end
      push[p] = (p < LINK_A) && offered[p] && !park_full[p] && !passes[p] &&
          (parked[p] || (post[p] && !i_post_credit));
    end
    present = parked | (i_desc_valid & ~ready_r);
  end

  // Arrival order
  // A port's age is the age of its oldest frame, parked or offered. A
  // descriptor is still offered while its port sees the ready, so it is
  // masked then. A frame whose lookup waits in the take register keeps its
  // age, so that it comes back as old as it was when a lossless pick takes
  // its place. A frame that becomes its port's oldest this cycle is younger
  // than every one already waiting. The updated matrix is used at once, so a
  // new arrival competes in its first cycle.
  always_comb begin
    arrive = present & ~waiting_r;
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
  // We pick in each tier side by side and choose at the end, and the tie
  // order is kept as a matrix. A lossless frame that spends a credit goes
  // after the quick ones and keeps its credit for the next cycle, so it never
  // adds a cycle to a lossless frame bound for an idle port. Promoted frames
  // come next, so a lossless frame that spends a credit is never held back
  // by the park heads of other ports. A promoted frame that spends no credit
  // is limited only by the pick rate, so after one of them is picked the
  // next ones compete by age until a pick by age has been made. Older frames
  // of other ports then lose at most every second pick to them. Only a pick
  // that is lossless itself may take the place of a waiting lookup. The
  // readies of the buffer manager and the take register apply to every port
  // alike, so they only gate the chosen pick and never reach the descriptor
  // select.
  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int j = 0; j < NUM_PORTS; j++) begin
        beats[j][i] = (i != j) && !older_nxt[i][j] && (older_nxt[j][i] || ahead_r[j][i]);
      end
    end

    eligible_lossless = eligible & own_lossless;
    eligible_quick    = eligible_lossless & ~spends;
    eligible_promoted = eligible & urgent & (spends | {NUM_PORTS{!yield_r}});
    for (int i = 0; i < NUM_PORTS; i++) begin
      choice_any[i]      = eligible[i];
      choice_promoted[i] = eligible_promoted[i];
      choice_lossless[i] = eligible_lossless[i];
      choice_quick[i]    = eligible_quick[i];
      for (int j = 0; j < NUM_PORTS; j++) begin
        if (eligible[j] && beats[j][i]) begin
          choice_any[i] = 1'b0;
        end
        if (eligible_promoted[j] && beats[j][i]) begin
          choice_promoted[i] = 1'b0;
        end
        if (eligible_lossless[j] && beats[j][i]) begin
          choice_lossless[i] = 1'b0;
        end
        if (eligible_quick[j] && beats[j][i]) begin
          choice_quick[i] = 1'b0;
        end
      end
    end
    any_lossless = (eligible_lossless != '0);
    any_quick    = (eligible_quick != '0);
    any_promoted = (eligible_promoted != '0);
    if (any_quick) begin
      choice = choice_quick;
    end else if (any_lossless) begin
      choice = choice_lossless;
    end else if (any_promoted) begin
      choice = choice_promoted;
    end else begin
      choice = choice_any;
    end
    take_allowed = i_fin_ready && (any_lossless ? i_take_ready_lossless : i_take_ready);
    grant        = choice & {NUM_PORTS{take_allowed}};

    // Promoted picks ahead of the age order
    yield_nxt    = yield_r;
    if (take_allowed && (eligible != '0) && !any_lossless) begin
      if (!any_promoted) begin
        yield_nxt = 1'b0;
      end else if ((choice_promoted & ~spends) != '0) begin
        yield_nxt = 1'b1;
      end
    end
  end

  // Take, muxed by the one-hot choice
  always_comb begin
    take_bits     = '0;
    o_take_lookup = 1'b0;
    o_take_post   = 1'b0;
    for (int i = 0; i < NUM_PORTS; i++) begin
      take_bits     = take_bits | ({DESC_W{choice[i]}} & candidate[i]);
      o_take_lookup = o_take_lookup | (choice[i] && !from_park[i] && lookup[i]);
      o_take_post   = o_take_post | (choice[i] && (from_park[i] ? park_head_post[i] : post[i]));
    end
    o_take_valid  = (eligible != '0) && take_allowed;
    o_take_urgent = any_lossless;
    o_take_desc   = desc_t'(take_bits);
    pop           = grant & from_park;
    waiting_nxt   = present & ~(grant & ~passes & ~(lookup & ~from_park));
    ready_nxt     = (grant & ~from_park & ~lookup) | i_release | push;

    ahead_nxt     = ahead_r;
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
      yield_r   <= 1'b0;
    end else begin
      ready_r   <= ready_nxt;
      waiting_r <= waiting_nxt;
      older_r   <= older_nxt;
      ahead_r   <= ahead_nxt;
      yield_r   <= yield_nxt;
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
                   o_take_valid |-> (i_take_ready || (i_take_ready_lossless && o_take_urgent)));

  a_lossless_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (o_take_valid && !o_take_urgent) |-> ((eligible & own_lossless) == '0));

  // A lossless pick that spends a credit never goes ahead of a lossless
  // frame that spends none, and a promoted pick never goes ahead of either
  a_quick_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (o_take_valid && (o_take_post || !o_take_desc.lossless)) |->
                   ((eligible & own_lossless & ~spends) == '0));

  a_lossless_urgent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_take_valid |-> (o_take_desc.lossless == o_take_urgent));

  a_park_edge :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (push & LINK_MASK) == '0);

  // A best-effort frame picked ahead of an older one comes from a port with
  // a lossless frame parked, presented or in the ingress port behind it
  a_promoted_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (o_take_valid && !o_take_desc.lossless && (choice != choice_any)) |->
                   ((grant & (park_lossless | (offered & lossless) | behind)) != '0));

  // Between two picks by age, at most one best-effort frame that spends no
  // credit goes ahead of an older frame
  logic out_of_age;
  logic out_of_age_r;

  assign out_of_age = o_take_valid && !o_take_desc.lossless && !o_take_post &&
      (choice != choice_any);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_of_age_r <= 1'b0;
    end else if (o_take_valid) begin
      out_of_age_r <= out_of_age || (out_of_age_r && (choice != choice_any));
    end
  end

  a_promoted_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_of_age |-> !out_of_age_r);

  // A frame that passes the park is lossless and goes to no interlink
  a_pass_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (o_take_valid && ((grant & parked & ~from_park) != '0)) |->
                   (o_take_desc.lossless && ((o_take_desc.dest & LINK_MASK) == '0)));

  // Order of each edge port
  // Every descriptor a port hands over gets the next tag of that port, and a
  // parked frame keeps its tag in a queue beside the park. Picks of one port
  // must rise in tag within a class and among the frames bound for an
  // interlink, and no pick may pass a parked lossless frame.
  int unsigned handed_r         [NUM_PORTS];
  int unsigned park_tag         [NUM_PORTS] [          $];
  logic        park_tag_lossless[NUM_PORTS] [          $];
  int unsigned class_next_r     [NUM_PORTS] [NUM_CLASSES];
  int unsigned link_next_r      [NUM_PORTS];
  int unsigned lossless_tag     [NUM_PORTS];
  logic        pick_edge;
  index_t      pick_port;
  int unsigned pick_tag;

  always_comb begin
    pick_edge = 1'b0;
    pick_port = '0;
    pick_tag  = 0;
    for (int p = 0; p < LINK_A; p++) begin
      lossless_tag[p] = '1;
      for (int k = park_tag[p].size() - 1; k >= 0; k--) begin
        if (park_tag_lossless[p][k]) begin
          lossless_tag[p] = park_tag[p][k];
        end
      end
      if (grant[p]) begin
        pick_edge = 1'b1;
        pick_port = index_t'(p);
        pick_tag  = (from_park[p] && (park_tag[p].size() != 0)) ? park_tag[p][0] : handed_r[p];
      end
    end
  end

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        handed_r[p]    <= 0;
        link_next_r[p] <= 0;
        park_tag[p].delete();
        park_tag_lossless[p].delete();
        for (int c = 0; c < NUM_CLASSES; c++) begin
          class_next_r[p][c] <= 0;
        end
      end
    end else begin
      for (int p = 0; p < LINK_A; p++) begin
        if (pop[p]) begin
          void'(park_tag[p].pop_front());
          void'(park_tag_lossless[p].pop_front());
        end
        if (push[p]) begin
          park_tag[p].push_back(handed_r[p]);
          park_tag_lossless[p].push_back(lossless[p]);
        end
        if (ready_r[p] && i_desc_valid[p]) begin
          handed_r[p] <= handed_r[p] + 1;
        end
      end
      if (pick_edge) begin
        class_next_r[pick_port][o_take_desc.tclass] <= pick_tag + 1;
        if ((o_take_desc.dest & LINK_MASK) != '0) begin
          link_next_r[pick_port] <= pick_tag + 1;
        end
      end
    end
  end

  a_park_tags :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (pick_edge && from_park[pick_port]) |-> (park_tag[pick_port].size() != 0));

  a_class_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   pick_edge |-> (pick_tag >= class_next_r[pick_port][o_take_desc.tclass]));

  a_link_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (pick_edge && ((o_take_desc.dest & LINK_MASK) != '0)) |->
                   (pick_tag >= link_next_r[pick_port]));

  a_lossless_not_passed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   pick_edge |-> (pick_tag <= lossless_tag[pick_port]));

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
