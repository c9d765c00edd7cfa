// Pause accounting of the (edge port, lossless class) pairs
//
// Each pair counts the cells of its pausing frames that are in the buffer and
// the headroom cells among them. A pair enters XOFF above the XOFF level or
// with any headroom cell, and leaves it below the XON level with no headroom
// cell. The pause request of a port is the OR of the wire priorities mapped
// from its lossless classes in XOFF, taken from one pair state in which
// charges and credits of a cycle arrive together.

// The size parameters shadow the package defaults so reduced builds can set them
/* verilator lint_off VARHIDDEN */
module kf_admit_pfc
  import kf_tm_pkg::*;
#(
    parameter int NUM_PORTS = kf_tm_pkg::NUM_PORTS,
    parameter int NUM_CELLS = kf_tm_pkg::NUM_CELLS
) (
    input logic i_clk,
    input logic i_rst_n,
    // Only the pool, pause and class settings are used
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // Cell charged to a pausing frame
    input logic   i_charge_valid,
    input port_t  i_charge_port,
    input class_t i_charge_class,
    input logic   i_charge_head,

    // Frame freed
    input logic        i_credit_valid,
    input frame_acct_t i_credit,

    // Pair below its headroom cap
    output logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] o_head_room,

    output logic [NUM_PORTS-1:0][NUM_PRIOS-1:0] o_pause_req,
    output logic [NUM_PORTS-1:0]                o_evt_pause
);
  /* verilator lint_on VARHIDDEN */

  localparam int PAIR_PORTS = (NUM_EDGE < NUM_PORTS) ? NUM_EDGE : NUM_PORTS;
  localparam int SUM_W = CELLS_W + 2;

  typedef logic signed [SUM_W-1:0] step_t;

  pool_cnt_t [PAIR_PORTS-1:0][NUM_CLASSES-1:0] pair_used_r;
  pool_cnt_t [PAIR_PORTS-1:0][NUM_CLASSES-1:0] pair_used_nxt;
  pool_cnt_t [PAIR_PORTS-1:0][NUM_CLASSES-1:0] pair_head_r;
  pool_cnt_t [PAIR_PORTS-1:0][NUM_CLASSES-1:0] pair_head_nxt;
  logic      [PAIR_PORTS-1:0][NUM_CLASSES-1:0] xoff_r;
  logic      [PAIR_PORTS-1:0][NUM_CLASSES-1:0] xoff_nxt;
  logic      [ NUM_PORTS-1:0][  NUM_PRIOS-1:0] pause_req_r;
  logic      [ NUM_PORTS-1:0][  NUM_PRIOS-1:0] pause_req_nxt;
  logic      [ NUM_PORTS-1:0]                  evt_pause_r;
  logic      [ NUM_PORTS-1:0]                  evt_pause_nxt;

  logic      [     SUM_W-1:0]                  credit_cells;
  step_t     [PAIR_PORTS-1:0][NUM_CLASSES-1:0] used_step;
  step_t     [PAIR_PORTS-1:0][NUM_CLASSES-1:0] head_step;

  // Pair of the charge in flight
  logic      [PAIR_PORTS-1:0][NUM_CLASSES-1:0] charged;
  pool_cnt_t                                   xon_less;

  // Pair levels with that charge
  logic      [PAIR_PORTS-1:0][NUM_CLASSES-1:0] pair_over;
  logic      [PAIR_PORTS-1:0][NUM_CLASSES-1:0] pair_low;
  logic      [PAIR_PORTS-1:0][NUM_CLASSES-1:0] pair_held;

  assign credit_cells = SUM_W'(i_credit.split.guar) + SUM_W'(i_credit.split.shared) +
      SUM_W'(i_credit.split.head);

  // Pair counters, one signed step each
  always_comb begin
    for (int p = 0; p < PAIR_PORTS; p++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        used_step[p][c] = '0;
        head_step[p][c] = '0;

        if (charged[p][c]) begin
          used_step[p][c] = SUM_W'(1);
          head_step[p][c] = SUM_W'(i_charge_head);
        end

        if (i_credit_valid && i_credit.pausing && (int'(i_credit.src) == p) &&
            (int'(i_credit.tclass) == c)) begin
          used_step[p][c] = used_step[p][c] - credit_cells;
          head_step[p][c] = head_step[p][c] - SUM_W'(i_credit.split.head);
        end

        pair_used_nxt[p][c] = pair_used_r[p][c] + POOL_W'(used_step[p][c]);
        pair_head_nxt[p][c] = pair_head_r[p][c] + POOL_W'(head_step[p][c]);
      end
    end
  end

  // Headroom cap
  always_comb begin
    o_head_room = '0;
    for (int p = 0; p < PAIR_PORTS; p++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        o_head_room[p][c] = (pair_head_r[p][c] < i_cfg.head_pair);
      end
    end
  end

  // A charge reaches the pair counters one cycle later than a credit of the
  // same cycle, so the XOFF state adds the charge in flight. Without it a pair
  // leaving XOFF by a credit could drop the request for one cycle before
  // another pair on the same wire priority enters by a charge.
  always_comb begin
    for (int p = 0; p < PAIR_PORTS; p++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        charged[p][c] = i_charge_valid && (int'(i_charge_port) == p) && (int'(i_charge_class) == c);
      end
    end
  end

  // XOFF state per pair. Every pair compares its own count, and the charge in
  // flight only selects the equal case, so no count passes a mux of all the
  // pairs before its compare. A charged count reaches XON when it is one
  // below it (xon_less wraps for an XON of zero, which no count is below).
  assign xon_less = i_cfg.xon - 1'b1;

  always_comb begin
    for (int p = 0; p < PAIR_PORTS; p++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        pair_over[p][c] = (pair_used_r[p][c] > i_cfg.xoff) ||
            (charged[p][c] && (pair_used_r[p][c] == i_cfg.xoff));
        pair_low[p][c]  = (pair_used_r[p][c] < i_cfg.xon) &&
            !(charged[p][c] && (pair_used_r[p][c] == xon_less));
        pair_held[p][c] = (pair_head_r[p][c] != '0) || (charged[p][c] && i_charge_head);
        if (xoff_r[p][c]) begin
          xoff_nxt[p][c] = !(pair_low[p][c] && !pair_held[p][c]);
        end else begin
          xoff_nxt[p][c] = i_cfg.lossless[c] && (pair_over[p][c] || pair_held[p][c]);
        end
      end
    end
  end

  // Requests toward the MACs
  always_comb begin
    pause_req_nxt = '0;
    evt_pause_nxt = '0;
    for (int p = 0; p < PAIR_PORTS; p++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (xoff_nxt[p][c] && i_cfg.lossless[c] && i_cfg.port[p].pause_en) begin
          pause_req_nxt[p] = pause_req_nxt[p] | i_cfg.port[p].pfc_map[c];
        end
      end
      evt_pause_nxt[p] = |(xoff_nxt[p] & ~xoff_r[p]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pair_used_r <= '0;
      pair_head_r <= '0;
      xoff_r      <= '0;
      pause_req_r <= '0;
      evt_pause_r <= '0;
    end else begin
      pair_used_r <= pair_used_nxt;
      pair_head_r <= pair_head_nxt;
      xoff_r      <= xoff_nxt;
      pause_req_r <= pause_req_nxt;
      evt_pause_r <= evt_pause_nxt;
    end
  end

  assign o_pause_req = pause_req_r;
  assign o_evt_pause = evt_pause_r;

`ifndef SYNTHESIS
  // Only edge ports charge pairs
  a_charge_edge :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_charge_valid |-> (int'(i_charge_port) < PAIR_PORTS));

  a_credit_edge :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_credit_valid && i_credit.pausing) |-> (int'(i_credit.src) < PAIR_PORTS));

  for (genvar p = 0; p < PAIR_PORTS; p++) begin : g_pair_check
    for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class
      a_pair_credit :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (i_credit_valid && i_credit.pausing && (int'(i_credit.src) == p) &&
         (int'(i_credit.tclass) == c)) |->
          ((int'(credit_cells) <= int'(pair_used_r[p][c])) &&
           (POOL_W'(i_credit.split.head) <= pair_head_r[p][c])));

      a_pair_bound :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (int'(pair_used_r[p][c]) <= NUM_CELLS) && (pair_head_r[p][c] <= pair_used_r[p][c]));

      a_xoff_lossless :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (xoff_nxt[p][c] && !xoff_r[p][c]) |-> i_cfg.lossless[c]);
    end
  end

  // Interlinks never pause
  a_no_link_pause :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_pause_req >> (PAIR_PORTS * NUM_PRIOS)) == '0);
`endif

endmodule
