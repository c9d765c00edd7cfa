// Kaifeng-TM top level
// The size parameters shadow the package defaults so reduced builds can set them
/* verilator lint_off VARHIDDEN */
module kf_tm_top
  import kf_tm_pkg::*;
#(
    parameter int NUM_PORTS = kf_tm_pkg::NUM_PORTS,
    parameter int NUM_CELLS = kf_tm_pkg::NUM_CELLS
) (
    input logic i_clk,
    input logic i_rst_n,

    // Ingress streams
    input  logic [NUM_PORTS-1:0]                 i_rx_tvalid,
    output logic [NUM_PORTS-1:0]                 o_rx_tready,
    input  logic [NUM_PORTS-1:0][ BEAT_BITS-1:0] i_rx_tdata,
    input  logic [NUM_PORTS-1:0][BEAT_BYTES-1:0] i_rx_tkeep,
    input  logic [NUM_PORTS-1:0]                 i_rx_tlast,
    input  logic [NUM_PORTS-1:0][           1:0] i_rx_tuser,
    input  logic [NUM_PORTS-1:0][ NUM_PORTS-1:0] i_rx_tdest,

    // Egress streams
    output logic [NUM_PORTS-1:0]                 o_tx_tvalid,
    input  logic [NUM_PORTS-1:0]                 i_tx_tready,
    output logic [NUM_PORTS-1:0][ BEAT_BITS-1:0] o_tx_tdata,
    output logic [NUM_PORTS-1:0][BEAT_BYTES-1:0] o_tx_tkeep,
    output logic [NUM_PORTS-1:0]                 o_tx_tlast,
    output logic [NUM_PORTS-1:0]                 o_tx_tuser,

    // Priority flow control
    output logic [NUM_PORTS-1:0][NUM_PRIOS-1:0] o_pause_req,
    input  logic [NUM_PORTS-1:0][NUM_PRIOS-1:0] i_pause_state,

    // APB4
    input  logic                  i_psel,
    input  logic                  i_penable,
    input  logic                  i_pwrite,
    input  logic [APB_ADDR_W-1:0] i_paddr,
    input  logic [          31:0] i_pwdata,
    input  logic [           3:0] i_pstrb,
    input  logic [           2:0] i_pprot,
    output logic                  o_pready,
    output logic [          31:0] o_prdata,
    output logic                  o_pslverr,

    output logic o_irq
);

  cfg_t                                          cfg;

  // Ingress to admission and buffer
  logic        [ NUM_PORTS-1:0]                  sof_valid;
  sof_req_t    [ NUM_PORTS-1:0]                  sof_req;
  logic        [ NUM_PORTS-1:0]                  sof_rsp_valid;
  logic        [ NUM_PORTS-1:0]                  sof_admit;
  logic        [ NUM_PORTS-1:0]                  cell_req;
  cell_req_t   [ NUM_PORTS-1:0]                  cell_req_data;
  logic        [ NUM_PORTS-1:0]                  cell_rsp_valid;
  cell_rsp_t                                     cell_rsp;
  logic                                          alloc_valid;
  alloc_t                                        alloc;
  logic        [ NUM_PORTS-1:0]                  wr_valid;
  logic        [ NUM_PORTS-1:0]                  wr_ready;
  wr_req_t     [ NUM_PORTS-1:0]                  wr_req;
  logic        [ NUM_PORTS-1:0]                  desc_valid;
  logic        [ NUM_PORTS-1:0]                  desc_ready;
  desc_t       [ NUM_PORTS-1:0]                  desc;
  logic        [ NUM_PORTS-1:0]                  lossless_wait;

  // Frame pipeline
  logic                                          lkp_valid;
  logic                                          lkp_ready;
  red_mode_t                                     lkp_mode;
  mac_t                                          lkp_sa;
  seq_t                                          lkp_seq;
  logic                                          lkp_link;
  port_mask_t                                    lkp_dest;
  logic                                          res_valid;
  port_mask_t                                    res_dest;
  logic                                          res_dup;
  logic                                          res_own;
  logic                                          cmt_valid;
  port_mask_t                                    cmt_kept;
  logic                                          own_valid;
  logic                                          own_ready;
  logic                                          own_credit;
  mac_t                                          own_sa;
  seq_t                                          own_seq;
  logic                                          ddt_tick;
  logic                                          init_done;
  logic                                          eod_valid;
  desc_t                                         eod_desc;
  port_mask_t                                    eod_keep;
  logic                                          fin_ready;
  logic                                          meta_wr_valid;
  cell_t                                         meta_wr_cell;
  meta_t                                         meta_wr;
  logic                                          fin_valid;
  cell_t                                         fin_cell;
  rc_entry_t                                     fin_entry;
  logic                                          enq_valid;
  enq_t                                          enq;

  // Egress side
  logic        [ NUM_PORTS-1:0]                  deq_ready;
  logic        [ NUM_PORTS-1:0]                  deq_valid;
  class_t      [ NUM_PORTS-1:0]                  deq_class;
  logic        [ NUM_PORTS-1:0]                  deq_rsp_valid;
  cell_t       [ NUM_PORTS-1:0]                  deq_cell;
  logic        [ NUM_PORTS-1:0][NUM_CLASSES-1:0] nonempty;
  logic        [ NUM_PORTS-1:0]                  egr_ready;
  logic        [ NUM_PORTS-1:0]                  pick_lossless;
  logic        [ NUM_PORTS-1:0]                  meta_rd_valid;
  logic        [ NUM_PORTS-1:0]                  meta_rd_ready;
  cell_t       [ NUM_PORTS-1:0]                  meta_rd_cell;
  logic        [ NUM_PORTS-1:0]                  meta_rd_lossless;
  logic        [ NUM_PORTS-1:0]                  meta_rd_rsp;
  meta_t                                         meta_rd_data;
  logic        [ NUM_PORTS-1:0]                  link_rd_valid;
  logic        [ NUM_PORTS-1:0]                  link_rd_ready;
  cell_t       [ NUM_PORTS-1:0]                  link_rd_cell;
  logic        [ NUM_PORTS-1:0]                  link_rd_lossless;
  logic        [ NUM_PORTS-1:0]                  link_rd_rsp;
  cell_t                                         link_rd_data;
  logic        [ NUM_PORTS-1:0]                  rd_valid;
  logic        [ NUM_PORTS-1:0]                  rd_ready;
  rd_req_t     [ NUM_PORTS-1:0]                  rd_req;
  logic        [ NUM_PORTS-1:0]                  rd_urgent;
  logic        [ NUM_PORTS-1:0]                  rd_rsp;
  logic        [ WORD_BITS-1:0]                  rd_data;
  logic        [ NUM_PORTS-1:0]                  rel_valid;
  logic        [ NUM_PORTS-1:0]                  rel_ready;
  cell_t       [ NUM_PORTS-1:0]                  rel_cell;
  logic        [ NUM_PORTS-1:0]                  flush_rel_valid;
  logic        [ NUM_PORTS-1:0]                  flush_rel_ready;
  cell_t       [ NUM_PORTS-1:0]                  flush_rel_cell;
  logic        [ NUM_PORTS-1:0]                  info_valid;
  deq_info_t   [ NUM_PORTS-1:0]                  info;
  logic                                          credit_valid;
  frame_acct_t                                   credit;
  logic        [      CELL_W:0]                  free_cells;

  // Statistics
  rx_evt_t                                       rx_evt;
  port_mask_t                                    evt_dest_drop;
  logic                                          evt_dup;
  logic                                          evt_own;
  logic                                          evt_overflow;
  logic                                          evt_drop;
  logic        [ NUM_PORTS-1:0]                  evt_pause;
  tx_evt_t     [ NUM_PORTS-1:0]                  tx_evt;
  logic        [           5:0]                  stash_used;
  seq_t                                          node_seq;
  logic                                          stats_rd;
  logic                                          stats_clr;
  logic        [APB_ADDR_W-1:0]                  stats_addr;
  logic                                          stats_hit;
  logic        [    STAT_W-1:0]                  stats_rdata;

  // Registers
  kf_regs #(
      .NUM_PORTS(NUM_PORTS)
  ) u_regs (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_psel        (i_psel),
      .i_penable     (i_penable),
      .i_pwrite      (i_pwrite),
      .i_paddr       (i_paddr),
      .i_pwdata      (i_pwdata),
      .i_pstrb       (i_pstrb),
      .i_pprot       (i_pprot),
      .o_pready      (o_pready),
      .o_prdata      (o_prdata),
      .o_pslverr     (o_pslverr),
      .o_cfg         (cfg),
      .i_init_done   (init_done),
      .i_node_seq    (node_seq),
      .i_stash_used  (stash_used),
      .i_free_cells  (free_cells),
      .i_pause_req   (o_pause_req),
      .o_stats_rd    (stats_rd),
      .o_stats_clr   (stats_clr),
      .o_stats_addr  (stats_addr),
      .i_stats_hit   (stats_hit),
      .i_stats_rdata (stats_rdata),
      .i_evt_overflow(evt_overflow),
      .i_evt_drop    (evt_drop),
      .i_evt_pause   (|evt_pause),
      .o_irq         (o_irq)
  );

  kf_stats #(
      .NUM_PORTS(NUM_PORTS)
  ) u_stats (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_rx_evt       (rx_evt),
      .i_evt_dest_drop(evt_dest_drop),
      .i_evt_dup      (evt_dup),
      .i_evt_own      (evt_own),
      .i_evt_overflow (evt_overflow),
      .i_tx_evt       (tx_evt),
      .i_evt_pause    (evt_pause),
      .o_evt_drop     (evt_drop),
      .i_rd           (stats_rd),
      .i_clr          (stats_clr),
      .i_addr         (stats_addr),
      .o_hit          (stats_hit),
      .o_rdata        (stats_rdata)
  );

  // Ingress ports
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_ing
    kf_ing_port #(
        .PORT     (p),
        .NUM_PORTS(NUM_PORTS)
    ) u_ing_port (
        .i_clk           (i_clk),
        .i_rst_n         (i_rst_n),
        .i_cfg           (cfg),
        .i_init_done     (init_done),
        .i_tvalid        (i_rx_tvalid[p]),
        .o_tready        (o_rx_tready[p]),
        .i_tdata         (i_rx_tdata[p]),
        .i_tkeep         (i_rx_tkeep[p]),
        .i_tlast         (i_rx_tlast[p]),
        .i_tuser         (i_rx_tuser[p]),
        .i_tdest         (i_rx_tdest[p]),
        .o_sof_valid     (sof_valid[p]),
        .o_sof_req       (sof_req[p]),
        .i_sof_rsp_valid (sof_rsp_valid[p]),
        .i_sof_admit     (sof_admit[p]),
        .o_cell_req      (cell_req[p]),
        .o_cell_req_data (cell_req_data[p]),
        .i_cell_rsp_valid(cell_rsp_valid[p]),
        .i_cell_rsp      (cell_rsp),
        .o_wr_valid      (wr_valid[p]),
        .i_wr_ready      (wr_ready[p]),
        .o_wr_req        (wr_req[p]),
        .o_desc_valid    (desc_valid[p]),
        .i_desc_ready    (desc_ready[p]),
        .o_desc          (desc[p]),
        .o_lossless_wait (lossless_wait[p])
    );
  end

  // Admission
  kf_admit #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_CELLS(NUM_CELLS)
  ) u_admit (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_cfg           (cfg),
      .i_sof_valid     (sof_valid),
      .i_sof_req       (sof_req),
      .o_sof_rsp_valid (sof_rsp_valid),
      .o_sof_admit     (sof_admit),
      .i_cell_req      (cell_req),
      .i_cell_req_data (cell_req_data),
      .i_cell_rsp_valid(cell_rsp_valid),
      .o_alloc_valid   (alloc_valid),
      .o_alloc         (alloc),
      .i_eod_valid     (eod_valid),
      .i_eod_desc      (eod_desc),
      .o_eod_keep      (eod_keep),
      .i_deq_valid     (info_valid),
      .i_deq_info      (info),
      .i_credit_valid  (credit_valid),
      .i_credit        (credit),
      .o_pause_req     (o_pause_req),
      .o_evt_pause     (evt_pause)
  );

  // Frame pipeline and duplicate discard
  kf_eof_pipe #(
      .NUM_PORTS(NUM_PORTS)
  ) u_eof_pipe (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_cfg          (cfg),
      .i_tick         (ddt_tick),
      .i_desc_valid   (desc_valid),
      .o_desc_ready   (desc_ready),
      .i_desc         (desc),
      .i_lossless_wait(lossless_wait),
      .o_lkp_valid    (lkp_valid),
      .i_lkp_ready    (lkp_ready),
      .o_lkp_mode     (lkp_mode),
      .o_lkp_sa       (lkp_sa),
      .o_lkp_seq      (lkp_seq),
      .o_lkp_link     (lkp_link),
      .o_lkp_dest     (lkp_dest),
      .i_res_valid    (res_valid),
      .i_res_dest     (res_dest),
      .i_res_dup      (res_dup),
      .i_res_own      (res_own),
      .o_cmt_valid    (cmt_valid),
      .o_cmt_kept     (cmt_kept),
      .o_own_valid    (own_valid),
      .i_own_ready    (own_ready),
      .o_own_sa       (own_sa),
      .o_own_seq      (own_seq),
      .i_own_credit   (own_credit),
      .o_eod_valid    (eod_valid),
      .o_eod_desc     (eod_desc),
      .i_eod_keep     (eod_keep),
      .i_fin_ready    (fin_ready),
      .o_meta_wr_valid(meta_wr_valid),
      .o_meta_wr_cell (meta_wr_cell),
      .o_meta_wr      (meta_wr),
      .o_fin_valid    (fin_valid),
      .o_fin_cell     (fin_cell),
      .o_fin_entry    (fin_entry),
      .o_enq_valid    (enq_valid),
      .o_enq          (enq),
      .o_rx_evt       (rx_evt),
      .o_evt_dest_drop(evt_dest_drop),
      .o_evt_dup      (evt_dup),
      .o_evt_own      (evt_own),
      .o_node_seq     (node_seq)
  );

  kf_ddt #(
      .NUM_PORTS(NUM_PORTS)
  ) u_ddt (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_lkp_mode    (lkp_mode),
      .i_cfg_tick    (cfg.ddt_tick),
      .i_cfg_forget  (cfg.ddt_forget),
      .o_tick        (ddt_tick),
      .o_init_done   (init_done),
      .i_lkp_valid   (lkp_valid),
      .o_lkp_ready   (lkp_ready),
      .i_lkp_sa      (lkp_sa),
      .i_lkp_seq     (lkp_seq),
      .i_lkp_link    (lkp_link),
      .i_lkp_dest    (lkp_dest),
      .o_res_valid   (res_valid),
      .o_res_dest    (res_dest),
      .o_res_dup     (res_dup),
      .o_res_own     (res_own),
      .i_cmt_valid   (cmt_valid),
      .i_cmt_kept    (cmt_kept),
      .i_own_valid   (own_valid),
      .o_own_ready   (own_ready),
      .i_own_sa      (own_sa),
      .i_own_seq     (own_seq),
      .o_own_credit  (own_credit),
      .o_evt_overflow(evt_overflow),
      .o_stash_used  (stash_used)
  );

  // Buffer manager
  kf_buf_mgr #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_CELLS(NUM_CELLS)
  ) u_buf_mgr (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_alloc_valid     (alloc_valid),
      .i_alloc           (alloc),
      .o_cell_rsp_valid  (cell_rsp_valid),
      .o_cell_rsp        (cell_rsp),
      .i_wr_valid        (wr_valid),
      .o_wr_ready        (wr_ready),
      .i_wr_req          (wr_req),
      .o_fin_ready       (fin_ready),
      .i_meta_wr_valid   (meta_wr_valid),
      .i_meta_wr_cell    (meta_wr_cell),
      .i_meta_wr         (meta_wr),
      .i_fin_valid       (fin_valid),
      .i_fin_cell        (fin_cell),
      .i_fin_entry       (fin_entry),
      .i_meta_rd_valid   (meta_rd_valid),
      .o_meta_rd_ready   (meta_rd_ready),
      .i_meta_rd_cell    (meta_rd_cell),
      .i_meta_rd_lossless(meta_rd_lossless),
      .o_meta_rd_rsp     (meta_rd_rsp),
      .o_meta_rd_data    (meta_rd_data),
      .i_link_rd_valid   (link_rd_valid),
      .o_link_rd_ready   (link_rd_ready),
      .i_link_rd_cell    (link_rd_cell),
      .i_link_rd_lossless(link_rd_lossless),
      .o_link_rd_rsp     (link_rd_rsp),
      .o_link_rd_data    (link_rd_data),
      .i_rd_valid        (rd_valid),
      .o_rd_ready        (rd_ready),
      .i_rd_req          (rd_req),
      .i_rd_urgent       (rd_urgent),
      .o_rd_rsp          (rd_rsp),
      .o_rd_data         (rd_data),
      .i_rel_valid       (rel_valid),
      .o_rel_ready       (rel_ready),
      .i_rel_cell        (rel_cell),
      .i_flush_rel_valid (flush_rel_valid),
      .o_flush_rel_ready (flush_rel_ready),
      .i_flush_rel_cell  (flush_rel_cell),
      .o_credit_valid    (credit_valid),
      .o_credit          (credit),
      .o_free_cells      (free_cells)
  );

  // Queues
  kf_queue_mgr #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_CELLS(NUM_CELLS)
  ) u_queue_mgr (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_enq_valid    (enq_valid),
      .i_enq          (enq),
      .o_deq_ready    (deq_ready),
      .i_deq_valid    (deq_valid),
      .i_deq_class    (deq_class),
      .o_deq_rsp_valid(deq_rsp_valid),
      .o_deq_cell     (deq_cell),
      .o_nonempty     (nonempty)
  );

  // Schedulers and egress ports
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_egr
    kf_sched #(
        .PORT(p)
    ) u_sched (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_cfg          (cfg),
        .i_nonempty     (nonempty[p]),
        .i_pause_state  (i_pause_state[p]),
        .i_deq_ready    (deq_ready[p]),
        .i_egr_ready    (egr_ready[p]),
        .o_deq_valid    (deq_valid[p]),
        .o_deq_class    (deq_class[p]),
        .o_pick_lossless(pick_lossless[p]),
        .i_info_valid   (info_valid[p]),
        .i_info         (info[p])
    );

    kf_egr_port #(
        .PORT     (p),
        .NUM_PORTS(NUM_PORTS)
    ) u_egr_port (
        .i_clk             (i_clk),
        .i_rst_n           (i_rst_n),
        .i_cfg             (cfg),
        .o_ready           (egr_ready[p]),
        .i_head_valid      (deq_rsp_valid[p]),
        .i_head_cell       (deq_cell[p]),
        .i_head_lossless   (pick_lossless[p]),
        .o_meta_rd_valid   (meta_rd_valid[p]),
        .i_meta_rd_ready   (meta_rd_ready[p]),
        .o_meta_rd_cell    (meta_rd_cell[p]),
        .o_meta_rd_lossless(meta_rd_lossless[p]),
        .i_meta_rd_rsp     (meta_rd_rsp[p]),
        .i_meta_rd_data    (meta_rd_data),
        .o_link_rd_valid   (link_rd_valid[p]),
        .i_link_rd_ready   (link_rd_ready[p]),
        .o_link_rd_cell    (link_rd_cell[p]),
        .o_link_rd_lossless(link_rd_lossless[p]),
        .i_link_rd_rsp     (link_rd_rsp[p]),
        .i_link_rd_data    (link_rd_data),
        .o_rd_valid        (rd_valid[p]),
        .i_rd_ready        (rd_ready[p]),
        .o_rd_req          (rd_req[p]),
        .o_rd_urgent       (rd_urgent[p]),
        .i_rd_rsp          (rd_rsp[p]),
        .i_rd_data         (rd_data),
        .o_rel_valid       (rel_valid[p]),
        .i_rel_ready       (rel_ready[p]),
        .o_rel_cell        (rel_cell[p]),
        .o_flush_rel_valid (flush_rel_valid[p]),
        .i_flush_rel_ready (flush_rel_ready[p]),
        .o_flush_rel_cell  (flush_rel_cell[p]),
        .o_info_valid      (info_valid[p]),
        .o_info            (info[p]),
        .o_tvalid          (o_tx_tvalid[p]),
        .i_tready          (i_tx_tready[p]),
        .o_tdata           (o_tx_tdata[p]),
        .o_tkeep           (o_tx_tkeep[p]),
        .o_tlast           (o_tx_tlast[p]),
        .o_tuser           (o_tx_tuser[p]),
        .o_tx_evt          (tx_evt[p])
    );
  end

`ifndef SYNTHESIS
  // Port checks
  a_reset_quiet :
  assert property (@(posedge i_clk) !i_rst_n |-> ((o_rx_tready == '0) && (o_tx_tvalid == '0) && !o_pready));

  a_link_no_pause :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_pause_req[NUM_PORTS-1:NUM_EDGE] == '0));

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_check
    a_tx_hold :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_tx_tvalid[p] && !i_tx_tready[p]) |=>
        (o_tx_tvalid[p] && $stable(
        o_tx_tdata[p]
    ) && $stable(
        o_tx_tkeep[p]
    ) && $stable(
        o_tx_tlast[p]
    ) && $stable(
        o_tx_tuser[p]
    )));

    // Admission registers PAUSE_EN and then the request, so the request
    // drops in the second cycle after PAUSE_EN clears
    if (p < NUM_EDGE) begin : g_edge
      a_pause_enabled :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) (!cfg.port[p].pause_en && !$past(
          cfg.port[p].pause_en
      ) && !$past(
          cfg.port[p].pause_en, 2
      )) |-> (o_pause_req[p] == '0));
    end
  end

  // Pause request against the XOFF state of the pairs. A cell counts toward
  // its pair from its pool choice, so the check adds the charge that is still
  // on its way to the pair counters. It keeps its own XOFF state, after the
  // events of the cycle before, and the settings as admission registers them.
  localparam int CHECK_PAIR_PORTS = (NUM_EDGE < NUM_PORTS) ? NUM_EDGE : NUM_PORTS;

  // Only the pause settings are used
  /* verilator lint_off UNUSEDSIGNAL */
  cfg_t                                         check_cfg_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [CHECK_PAIR_PORTS-1:0][NUM_CLASSES-1:0] check_xoff;
  logic [CHECK_PAIR_PORTS-1:0][NUM_CLASSES-1:0] check_xoff_r;
  logic [CHECK_PAIR_PORTS-1:0][  NUM_PRIOS-1:0] check_hold;

  always_comb begin
    check_hold = '0;
    for (int p = 0; p < CHECK_PAIR_PORTS; p++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        int used;
        int head;
        used = int'(u_admit.u_pfc.pair_used_r[p][c]);
        head = int'(u_admit.u_pfc.pair_head_r[p][c]);
        if (u_admit.u_pfc.i_charge_valid && (int'(u_admit.u_pfc.i_charge_port) == p) &&
            (int'(u_admit.u_pfc.i_charge_class) == c)) begin
          used += 1;
          head += int'(u_admit.u_pfc.i_charge_head);
        end
        if (check_xoff_r[p][c]) begin
          check_xoff[p][c] = (used >= int'(check_cfg_r.xon)) || (head != 0);
        end else begin
          check_xoff[p][c] = check_cfg_r.lossless[c] &&
              ((used > int'(check_cfg_r.xoff)) || (head != 0));
        end
        if (check_xoff[p][c] && check_cfg_r.lossless[c] && check_cfg_r.port[p].pause_en) begin
          check_hold[p] |= check_cfg_r.port[p].pfc_map[c];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    check_cfg_r <= cfg;
    if (!i_rst_n) begin
      check_xoff_r <= '0;
    end else begin
      check_xoff_r <= check_xoff;
    end
  end

  for (genvar p = 0; p < CHECK_PAIR_PORTS; p++) begin : g_pause_hold
    for (genvar q = 0; q < NUM_PRIOS; q++) begin : g_prio
      a_pause_held :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (o_pause_req[p][q] && check_hold[p][q]) |=> o_pause_req[p][q]);
    end
  end
`endif

endmodule
