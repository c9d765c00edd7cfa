// Egress scheduler of one port.
// Lossless classes are served by strict priority, highest class first. The
// best-effort classes share what is left by deficit weighted round robin with
// byte quanta. The pointer makes at most one full turn per cycle: it stops at
// the first class it would serve and applies the steps of every class it
// passes, so a pick costs one cycle plus one per turn that only adds quanta.
// A pick waits until the length of the previous frame has come back, so the
// deficits are current.
module kf_sched
  import kf_tm_pkg::*;
#(
    parameter int PORT = 0
) (
    input logic i_clk,
    input logic i_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only this port's quanta and pause map and the lossless mask are used
    input cfg_t i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    input  logic   [NUM_CLASSES-1:0] i_nonempty,
    input  logic   [  NUM_PRIOS-1:0] i_pause_state,
    input  logic                     i_deq_ready,
    input  logic                     i_egr_ready,
    output logic                     o_deq_valid,
    output class_t                   o_deq_class,
    // Lossless flag of the last pick's class, from the cycle after the pick
    output logic                     o_pick_lossless,

    // Length of each dequeued frame, after its metadata read
    input logic      i_info_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // The cell count of the report is for admission only
    input deq_info_t i_info
    /* verilator lint_on UNUSEDSIGNAL */
);

  // A deficit lies between minus one frame and one quantum
  localparam int DEFICIT_W = 18;

  typedef logic signed [DEFICIT_W-1:0] deficit_t;

  deficit_t [NUM_CLASSES-1:0] deficit_r;
  deficit_t [NUM_CLASSES-1:0] deficit_nxt;
  class_t                     rr_r;
  class_t                     rr_nxt;
  logic                       info_wait_r;
  logic                       info_wait_nxt;
  logic                       pick_rr_r;
  logic                       pick_rr_nxt;
  class_t                     pick_class_r;
  class_t                     pick_class_nxt;
  logic                       pick_lossless_r;
  logic                       pick_lossless_nxt;

  logic     [NUM_CLASSES-1:0] paused;
  logic     [NUM_CLASSES-1:0] lossless;
  logic     [NUM_CLASSES-1:0] strict_ready;
  logic     [NUM_CLASSES-1:0] rr_ready;
  logic                       can_pick;
  logic                       strict_pick;
  class_t                     strict_class;
  logic                       rr_pick;
  logic     [NUM_CLASSES-1:0] rr_credit;
  logic     [NUM_CLASSES-1:0] rr_passed;
  logic                       rr_found;
  class_t                     rr_class;
  class_t                     rr_distance;
  class_t                     rr_stop;

  // Eligibility
  always_comb begin
    lossless = i_cfg.lossless;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      paused[c] = ((i_pause_state & i_cfg.port[PORT].pfc_map[c]) != '0);
    end
    strict_ready = i_nonempty & ~paused & lossless;
    rr_ready     = i_nonempty & ~paused & ~lossless;
    can_pick     = i_egr_ready && i_deq_ready && !info_wait_r;
  end

  // Strict priority
  always_comb begin
    strict_class = '0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (strict_ready[c]) begin
        strict_class = class_t'(c);
      end
    end
    strict_pick = can_pick && (strict_ready != '0);
  end

  // Deficit round robin
  // The classes are visited from the pointer downward. The first eligible
  // class with a positive deficit is served. Every class visited before it
  // takes its step: an eligible class adds its quantum, an empty one clears
  // its deficit. Without such a class the turn ends back at the pointer.
  always_comb begin
    rr_credit = '0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      rr_credit[c] = rr_ready[c] && (deficit_r[c] > 0);
    end

    rr_found = 1'b0;
    rr_class = rr_r;
    rr_stop  = '0;
    for (int k = 0; k < NUM_CLASSES; k++) begin
      if (!rr_found && rr_credit[rr_r-class_t'(k)]) begin
        rr_found = 1'b1;
        rr_class = rr_r - class_t'(k);
        rr_stop  = class_t'(k);
      end
    end

    for (int c = 0; c < NUM_CLASSES; c++) begin
      rr_distance  = rr_r - class_t'(c);
      rr_passed[c] = !rr_found || (rr_distance < rr_stop);
    end
  end

  always_comb begin
    deficit_nxt = deficit_r;
    rr_nxt      = rr_r;
    rr_pick     = 1'b0;

    if (can_pick && !strict_pick && (rr_ready != '0)) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (rr_passed[c]) begin
          if (rr_ready[c]) begin
            deficit_nxt[c] = deficit_r[c] + $signed({2'b00, i_cfg.port[PORT].quantum[c]});
          end else if (!lossless[c] && !i_nonempty[c]) begin
            deficit_nxt[c] = '0;
          end
        end
      end
      if (rr_found) begin
        rr_pick = 1'b1;
        rr_nxt  = rr_class;
      end
    end

    // Charge the frame picked by the round, once its length is known
    if (i_info_valid && info_wait_r && pick_rr_r) begin
      deficit_nxt[pick_class_r] = deficit_r[pick_class_r] -
          $signed({{(DEFICIT_W - LEN_W) {1'b0}}, i_info.len});
    end
  end

  // Pick
  always_comb begin
    o_deq_valid    = strict_pick || rr_pick;
    o_deq_class    = strict_pick ? strict_class : rr_class;
    info_wait_nxt  = o_deq_valid || (info_wait_r && !i_info_valid);
    pick_rr_nxt    = o_deq_valid ? rr_pick : pick_rr_r;
    pick_class_nxt = o_deq_valid ? o_deq_class : pick_class_r;
    pick_lossless_nxt = o_deq_valid ? strict_pick : pick_lossless_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      deficit_r       <= '0;
      rr_r            <= class_t'(NUM_CLASSES - 1);
      info_wait_r     <= 1'b0;
      pick_rr_r       <= 1'b0;
      pick_class_r    <= '0;
      pick_lossless_r <= 1'b0;
    end else begin
      deficit_r       <= deficit_nxt;
      rr_r            <= rr_nxt;
      info_wait_r     <= info_wait_nxt;
      pick_rr_r       <= pick_rr_nxt;
      pick_class_r    <= pick_class_nxt;
      pick_lossless_r <= pick_lossless_nxt;
    end
  end

  assign o_pick_lossless = pick_lossless_r;

`ifndef SYNTHESIS
  a_pick_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_deq_valid |-> (i_deq_ready && i_egr_ready));

  a_pick_eligible :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_deq_valid |-> (i_nonempty[o_deq_class] && !paused[o_deq_class]));

  a_best_effort_behind_lossless :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (o_deq_valid && !lossless[o_deq_class]) |-> (strict_ready == '0));

  a_round_serves_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   rr_pick |-> (deficit_r[o_deq_class] > 0));

  a_one_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_deq_valid |-> !info_wait_r);

  a_info_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_info_valid |-> info_wait_r);

  a_info_class :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (i_info_valid && info_wait_r) |-> (i_info.tclass == pick_class_r));

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class_checks
    a_deficit_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     (deficit_r[c] > -(1 <<< LEN_W)) && (deficit_r[c] <= 65535));
  end
`endif

endmodule
