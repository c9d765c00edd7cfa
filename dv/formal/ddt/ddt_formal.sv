// Formal harness: one frame, two copies, exactly one delivered
module ddt_formal
  import kf_tm_pkg::*;
(
    input logic             i_clk,
    // free inputs, any value in any cycle
    input logic             i_lkp_valid,
    input mac_t             i_lkp_sa,
    input seq_t             i_lkp_seq,
    input logic             i_lkp_link,
    input port_mask_t       i_lkp_dest,
    input logic             i_keep_all,
    input port_mask_t       i_kept,
    input logic             i_own_valid,
    input mac_t             i_own_sa,
    input seq_t             i_own_seq,
    input mac_t             i_watch_sa,
    input seq_t             i_watch_seq,
    input logic             i_watch_hsr,
    input logic       [7:0] i_watch_forget
);

  localparam int SETS = 2;
  localparam int STASH = 2;
  localparam port_mask_t EDGE = port_mask_t'((1 << NUM_EDGE) - 1);

  // Reset in the first cycle, then the free constants are latched
  logic started = 1'b0;
  logic rst_n;
  mac_t watch_sa;
  seq_t watch_seq;
  red_mode_t mode;
  logic [7:0] forget;

  always_ff @(posedge i_clk) begin
    started <= 1'b1;
    if (!started) begin
      watch_sa <= i_watch_sa;
      watch_seq <= i_watch_seq;
      mode <= i_watch_hsr ? MODE_HSR : MODE_PRP;
      forget <= i_watch_forget;
    end
  end

  assign rst_n = started;

  // DUT, one tick per cycle

  logic lkp_ready;
  logic res_valid;
  port_mask_t res_dest;
  logic res_dup;
  logic res_own;
  logic cmt_valid;
  port_mask_t cmt_kept;
  logic own_ready;
  logic overflow;
  logic tick;
  logic init_done;
  logic [5:0] stash_used;

  kf_ddt #(
      .NUM_PORTS(NUM_PORTS),
      .SETS     (SETS),
      .STASH    (STASH)
  ) dut (
      .i_clk         (i_clk),
      .i_rst_n       (rst_n),
      .i_lkp_mode    (mode),
      .i_cfg_tick    (24'd1),
      .i_cfg_forget  (forget),
      .o_tick        (tick),
      .o_init_done   (init_done),
      .i_lkp_valid   (i_lkp_valid),
      .o_lkp_ready   (lkp_ready),
      .i_lkp_sa      (i_lkp_sa),
      .i_lkp_seq     (i_lkp_seq),
      .i_lkp_link    (i_lkp_link),
      .i_lkp_dest    (i_lkp_dest),
      .o_res_valid   (res_valid),
      .o_res_dest    (res_dest),
      .o_res_dup     (res_dup),
      .o_res_own     (res_own),
      .i_cmt_valid   (cmt_valid),
      .i_cmt_kept    (cmt_kept),
      .i_own_valid   (i_own_valid),
      .o_own_ready   (own_ready),
      .o_own_credit  (),
      .i_own_sa      (i_own_sa),
      .i_own_seq     (i_own_seq),
      .o_evt_overflow(overflow),
      .o_stash_used  (stash_used)
  );

  // Frame pipeline side: one commit a cycle after each result
  logic res_valid_r = 1'b0;
  port_mask_t res_dest_r;
  logic watched_res_r;

  always_ff @(posedge i_clk) begin
    res_valid_r <= rst_n && res_valid;
    res_dest_r  <= res_dest;
  end

  logic [1:0] seen;
  logic [1:0] passed;
  logic [7:0] since_first;
  logic [DDT_LKP_LAT:0] watched_flight = '0;
  logic accept;
  logic accept_watched;

  assign accept = i_lkp_valid && lkp_ready;
  assign accept_watched = accept && (i_lkp_sa == watch_sa) && (i_lkp_seq == watch_seq);

  always_ff @(posedge i_clk) begin
    watched_flight <= {watched_flight[DDT_LKP_LAT-1:0], rst_n && accept_watched};
    if (!rst_n || seen == 2'd0) begin
      since_first <= '0;
    end else if (since_first != 8'hFF) begin
      since_first <= since_first + 1'b1;
    end
  end

  logic [1:0] watched_results = '0;

  always_ff @(posedge i_clk) begin
    if (rst_n && watched_res_r && res_valid_r && watched_results != 2'd3) begin
      watched_results <= watched_results + 1'b1;
    end
  end

  assign watched_res_r = watched_flight[DDT_LKP_LAT];
  assign cmt_valid = res_valid_r;
  assign cmt_kept = watched_res_r ? (i_keep_all ? res_dest_r : '0) : (i_kept & res_dest_r);

  kf_ddt_once_check #(
      .NUM_PORTS(NUM_PORTS)
  ) u_once (
      .i_clk      (i_clk),
      .i_rst_n    (rst_n),
      .i_enable   (1'b1),
      .i_sa       (watch_sa),
      .i_seq      (watch_seq),
      .i_lkp_valid(i_lkp_valid),
      .i_lkp_ready(lkp_ready),
      .i_lkp_sa   (i_lkp_sa),
      .i_lkp_seq  (i_lkp_seq),
      .i_lkp_link (i_lkp_link),
      .i_cmt_valid(cmt_valid),
      .i_cmt_kept (cmt_kept),
      .o_seen     (seen),
      .o_passed   (passed)
  );

  // Environment. The watched frame has two copies, one per interlink, inside
  // the forget time; admission keeps all of a watched copy or, for the first
  // one only, nothing. Other traffic uses other keys.
  logic first_link;

  always_ff @(posedge i_clk) begin
    if (accept_watched && seen == 2'd0) begin
      first_link <= i_lkp_link;
    end
  end

  always @* begin
    if (rst_n) begin
      assume (forget >= 8'd1 && forget <= 8'd4);
      assume (!i_lkp_valid || lkp_ready);
      assume (!i_own_valid || !((i_own_sa == watch_sa) && (i_own_seq == watch_seq)));
      if (accept_watched) begin
        assume (seen < 2'd2);
        assume ((i_lkp_dest & EDGE) == EDGE);
        assume (seen == 2'd0 || (i_lkp_link != first_link && since_first < {1'b0, forget[6:0]}));
      end
      assume (!overflow);
      assume (!(watched_res_r && (watched_results == 2'd1)) || i_keep_all);
    end
  end

  // The frame is delivered once, and the table keeps its handshakes
  always @(posedge i_clk) begin
    if (rst_n) begin
      p_ready_needs_init : assert (!lkp_ready || init_done);
      p_own_result_empty : assert (!(res_valid && res_own) || (res_dest == '0));
    end
  end

endmodule
