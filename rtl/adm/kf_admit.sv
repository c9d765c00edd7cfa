// Buffer admission
//
// We charge every cell to a pool when it is allocated, and check every frame
// against the pools and the dynamic queue thresholds at its start and at its
// end. A cell grant and the cells kept by an end decision are registered and
// reach the counters one cycle later, and the checks of the next cycle add
// them in, so every decision sees every earlier one. The pause state of the
// (edge port, lossless class) pairs is kept in kf_admit_pfc.

// The size parameters shadow the package defaults so reduced builds can set them
/* verilator lint_off VARHIDDEN */
module kf_admit
  import kf_tm_pkg::*;
#(
    parameter int NUM_PORTS = kf_tm_pkg::NUM_PORTS,
    parameter int NUM_CELLS = kf_tm_pkg::NUM_CELLS
) (
    input logic i_clk,
    input logic i_rst_n,
    // Only the pool, threshold and pause settings are used
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // Start of frame
    input  logic     [NUM_PORTS-1:0] i_sof_valid,
    input  sof_req_t [NUM_PORTS-1:0] i_sof_req,
    output logic     [NUM_PORTS-1:0] o_sof_rsp_valid,
    output logic     [NUM_PORTS-1:0] o_sof_admit,

    // Cell charge, one grant per cycle to the buffer manager
    input  logic      [NUM_PORTS-1:0] i_cell_req,
    input  cell_req_t [NUM_PORTS-1:0] i_cell_req_data,
    input  logic      [NUM_PORTS-1:0] i_cell_rsp_valid,
    output logic                      o_alloc_valid,
    output alloc_t                    o_alloc,

    // End-of-frame decision, answered one cycle later
    input  logic       i_eod_valid,
    // Only the admission fields of the descriptor are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  desc_t      i_eod_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    output port_mask_t o_eod_keep,

    // Queue credit after each egress metadata read
    input logic      [NUM_PORTS-1:0] i_deq_valid,
    input deq_info_t [NUM_PORTS-1:0] i_deq_info,

    // Pool credit when a frame's cells are back on the free lists
    input logic        i_credit_valid,
    input frame_acct_t i_credit,

    // Priority flow control
    output logic [NUM_PORTS-1:0][NUM_PRIOS-1:0] o_pause_req,
    output logic [NUM_PORTS-1:0]                o_evt_pause
);
  /* verilator lint_on VARHIDDEN */

  localparam int PAIR_PORTS = (NUM_EDGE < NUM_PORTS) ? NUM_EDGE : NUM_PORTS;
  localparam int ALPHA_MAX = 6;
  localparam int THR_W = POOL_W + ALPHA_MAX;
  localparam int SUM_W = CELLS_W + 2;
  localparam port_mask_t PORT_MASK = port_mask_t'((1 << NUM_PORTS) - 1);

  typedef logic [THR_W-1:0] thr_t;

  // The threshold is kept as room * 2^ALPHA and compared against usage * 8,
  // so alpha runs from 1/8 to 8 by shifting with no rounding. 7 acts as 6.
  function automatic thr_t scale_room(input pool_cnt_t room, input logic [2:0] alpha);
    scale_room = thr_t'(room) << ((alpha > 3'(ALPHA_MAX)) ? 3'(ALPHA_MAX) : alpha);
  endfunction

  // Room in a pool whose counter still misses a charge of the last cycle
  function automatic logic has_room(input pool_cnt_t used, input pool_cnt_t size,
                                    input logic pending);
    has_room = ((POOL_W + 1)'(used) + (POOL_W + 1)'(pending)) < (POOL_W + 1)'(size);
  endfunction

  // Settings, registered on entry
  cfg_t                                          cfg_r;
  cfg_t                                          cfg_nxt;

  // Usage counters
  pool_cnt_t  [NUM_CLASSES-1:0]                  guar_used_r;
  pool_cnt_t  [NUM_CLASSES-1:0]                  guar_used_nxt;
  pool_cnt_t                                     shared_used_r;
  pool_cnt_t                                     shared_used_nxt;
  pool_cnt_t                                     head_used_r;
  pool_cnt_t                                     head_used_nxt;
  pool_cnt_t                                     total_used_r;
  pool_cnt_t                                     total_used_nxt;
  pool_cnt_t  [  NUM_PORTS-1:0][NUM_CLASSES-1:0] queue_used_r;
  pool_cnt_t  [  NUM_PORTS-1:0][NUM_CLASSES-1:0] queue_used_nxt;
  pool_cnt_t  [  NUM_PORTS-1:0][NUM_CLASSES-1:0] queue_seen;

  // Thresholds
  pool_cnt_t                                     shared_base;
  pool_cnt_t                                     free_shared;
  pool_cnt_t                                     free_shared_charged;
  thr_t                                          threshold_free_r;
  thr_t                                          threshold_free_nxt;
  thr_t                                          threshold_charged_r;
  thr_t                                          threshold_charged_nxt;
  thr_t                                          threshold;
  logic       [NUM_CLASSES-1:0][  NUM_PORTS-1:0] below;
  logic       [NUM_CLASSES-1:0]                  guar_room;
  logic                                          shared_room;
  logic                                          head_room;
  logic                                          buffer_full;

  // Start of frame
  logic       [  NUM_PORTS-1:0]                  sof_rsp_valid_r;
  logic       [  NUM_PORTS-1:0]                  sof_admit_r;
  logic       [  NUM_PORTS-1:0]                  sof_admit_nxt;

  // Cell grant
  logic       [  NUM_PORTS-1:0]                  pending_r;
  logic       [  NUM_PORTS-1:0]                  pending_nxt;
  logic       [  NUM_PORTS-1:0]                  eligible;
  logic       [  NUM_PORTS-1:0]                  eligible_after_last;
  logic       [2*NUM_PORTS-1:0]                  grant_order;
  logic       [2*NUM_PORTS-1:0]                  grant_before;
  logic       [2*NUM_PORTS-1:0]                  grant_first;
  logic       [  NUM_PORTS-1:0]                  grant_onehot;
  logic                                          grant_valid;
  port_t                                         grant_port;
  port_t                                         last_port_r;
  port_t                                         last_port_nxt;
  // The lossless flag is already folded into the request's pausing bit
  /* verilator lint_off UNUSEDSIGNAL */
  cell_req_t                                     grant_req;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                          grant_pausing;
  logic       [  NUM_PORTS-1:0]                  port_pausing;
  pool_t      [  NUM_PORTS-1:0]                  port_pool;
  pool_t                                         grant_pool;
  logic       [  NUM_PORTS-1:0][NUM_CLASSES-1:0] pair_head_room;
  logic                                          alloc_valid_r;
  alloc_t                                        alloc_r;
  alloc_t                                        alloc_nxt;

  // Charge of the last grant, not yet in the counters
  logic                                          charge_valid;
  class_t                                        charge_class_r;
  logic                                          charge_pausing_r;
  logic       [NUM_CLASSES-1:0]                  pending_guar;
  logic                                          pending_shared;
  logic                                          pending_head;

  // End of frame
  port_mask_t                                    eod_keep_r;
  port_mask_t                                    eod_keep_nxt;
  class_t                                        eod_class_r;
  cells_t                                        eod_cells_r;

  logic       [      SUM_W-1:0]                  credit_cells;

  // Settings
  // Every setting fans out to many compares, so we register the ones we read
  // and let a write reach admission one cycle later. Other fields stay zero
  // and are removed by synthesis.
  always_comb begin
    cfg_nxt             = '0;
    cfg_nxt.guar_size   = i_cfg.guar_size;
    cfg_nxt.shared_size = i_cfg.shared_size;
    cfg_nxt.head_size   = i_cfg.head_size;
    cfg_nxt.alpha       = i_cfg.alpha;
    cfg_nxt.lossless    = i_cfg.lossless;
    cfg_nxt.head_pair   = i_cfg.head_pair;
    cfg_nxt.xoff        = i_cfg.xoff;
    cfg_nxt.xon         = i_cfg.xon;
    for (int p = 0; p < PAIR_PORTS; p++) begin
      cfg_nxt.port[p].pause_en = i_cfg.port[p].pause_en;
      cfg_nxt.port[p].pfc_map  = i_cfg.port[p].pfc_map;
    end
  end

  // Charge of the last grant
  always_comb begin
    charge_valid   = alloc_valid_r && (alloc_r.pool != POOL_NONE);
    pending_shared = charge_valid && (alloc_r.pool == POOL_SHARED);
    pending_head   = charge_valid && (alloc_r.pool == POOL_HEAD);
    for (int c = 0; c < NUM_CLASSES; c++) begin
      pending_guar[c] = charge_valid && (alloc_r.pool == POOL_GUAR) && (int'(charge_class_r) == c);
    end
  end

  // The threshold for the next cycle is prepared one cycle ahead from the
  // shared usage after this cycle's credit and the last charge, with and
  // without this cycle's shared charge. That charge comes from the round robin
  // and is known late, so both are registered and the charge, by then in the
  // grant flop, picks one. A write to SHARED_SIZE or ALPHA reaches the
  // threshold one cycle later than the pool checks, and the threshold is zero
  // in the first cycle after reset, when no frame can be in flight.
  always_comb begin
    shared_base = shared_used_r + POOL_W'(pending_shared);
    if (i_credit_valid) begin
      shared_base = shared_base - POOL_W'(i_credit.split.shared);
    end

    free_shared         = '0;
    free_shared_charged = '0;
    if (cfg_r.shared_size > shared_base) begin
      free_shared = cfg_r.shared_size - shared_base;
    end
    if ((POOL_W + 1)'(cfg_r.shared_size) > (POOL_W + 1)'(shared_base) + 1'b1) begin
      free_shared_charged = cfg_r.shared_size - shared_base - 1'b1;
    end

    threshold_free_nxt    = scale_room(free_shared, cfg_r.alpha);
    threshold_charged_nxt = scale_room(free_shared_charged, cfg_r.alpha);
  end

  assign threshold = pending_shared ? threshold_charged_r : threshold_free_r;

  // Queue usage with the cells kept by the last end decision. Those cells
  // reach the queue counters one cycle late, which keeps the descriptor input
  // out of the counter adders, so every check adds them in here.
  always_comb begin
    for (int d = 0; d < NUM_PORTS; d++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        queue_seen[d][c] = queue_used_r[d][c];
        if (eod_keep_r[d] && (int'(eod_class_r) == c)) begin
          queue_seen[d][c] = queue_seen[d][c] + POOL_W'(eod_cells_r);
        end
      end
    end
  end

  // Room in the pools and queues
  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      guar_room[c] = has_room(guar_used_r[c], cfg_r.guar_size[c], pending_guar[c]);
      for (int d = 0; d < NUM_PORTS; d++) begin
        below[c][d] = ((thr_t'(queue_seen[d][c]) << 3) < threshold);
      end
    end

    shared_room = has_room(shared_used_r, cfg_r.shared_size, pending_shared);
    head_room   = has_room(head_used_r, cfg_r.head_size, pending_head);
    buffer_full = (int'(total_used_r) + int'(charge_valid)) >= NUM_CELLS;
  end

  // Start of frame
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      sof_admit_nxt[p] = i_sof_req[p].lossless || guar_room[i_sof_req[p].tclass] ||
          (|(i_sof_req[p].dest[NUM_PORTS-1:0] & below[i_sof_req[p].tclass]));
    end
  end

  // Round robin over ports with a request and nothing in flight. A port is
  // skipped in its response cycle, when its old request is still up. The
  // grant comes out one-hot, so the selects of the granted request wait for
  // no port number.
  always_comb begin
    eligible = i_cell_req & ~pending_r & ~i_cell_rsp_valid;
    for (int p = 0; p < NUM_PORTS; p++) begin
      eligible_after_last[p] = eligible[p] && (p > int'(last_port_r));
    end

    // First port after the last grant, else the first one. The OR of all
    // lower requests is built as a log-depth prefix, not as a ripple chain.
    grant_order  = {eligible, eligible_after_last};
    grant_before = grant_order << 1;
    for (int span = 1; span < 2 * NUM_PORTS; span = span * 2) begin
      grant_before = grant_before | (grant_before << span);
    end
    grant_first  = grant_order & ~grant_before;
    grant_onehot = grant_first[NUM_PORTS-1:0] | grant_first[2*NUM_PORTS-1:NUM_PORTS];
    grant_valid  = (eligible != '0);

    grant_port   = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      grant_port = grant_port | (grant_onehot[p] ? port_t'(p) : '0);
    end

    last_port_nxt = grant_valid ? grant_port : last_port_r;
    pending_nxt   = (pending_r & ~i_cell_rsp_valid) | grant_onehot;
  end

  // Pool choice. The port fixes a frame's pausing state at its first beat and
  // carries it in every request and in the descriptor, so the charge here and
  // the credit at free always agree. Ports past the edge never pause. The pair
  // headroom check needs no forwarding, because a port is never granted in two
  // cycles in a row. Every port's pool is chosen in parallel with the round
  // robin, which then only selects one.
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      port_pausing[p] = (p < PAIR_PORTS) && i_cell_req_data[p].pausing;

      if (buffer_full) begin
        port_pool[p] = POOL_NONE;
      end else if (port_pausing[p]) begin
        if (shared_room) begin
          port_pool[p] = POOL_SHARED;
        end else if (head_room && pair_head_room[p][i_cell_req_data[p].tclass]) begin
          port_pool[p] = POOL_HEAD;
        end else begin
          port_pool[p] = POOL_NONE;
        end
      end else begin
        if (guar_room[i_cell_req_data[p].tclass]) begin
          port_pool[p] = POOL_GUAR;
        end else if (shared_room) begin
          port_pool[p] = POOL_SHARED;
        end else begin
          port_pool[p] = POOL_NONE;
        end
      end
    end

    // One-hot select of the granted port
    grant_req     = '0;
    grant_pool    = pool_t'('0);
    grant_pausing = |(grant_onehot & port_pausing);
    for (int p = 0; p < NUM_PORTS; p++) begin
      grant_req  = grant_req | (i_cell_req_data[p] & {$bits(cell_req_t) {grant_onehot[p]}});
      grant_pool = pool_t'(grant_pool | (port_pool[p] & {$bits(pool_t) {grant_onehot[p]}}));
    end

    alloc_nxt.port  = grant_port;
    alloc_nxt.pool  = grant_pool;
    alloc_nxt.bank  = grant_req.bank;
    alloc_nxt.first = grant_req.first;
    alloc_nxt.prev  = grant_req.prev;
  end

  // End of frame
  always_comb begin
    eod_keep_nxt = '0;
    if (i_eod_valid) begin
      eod_keep_nxt = i_eod_desc.dest & PORT_MASK;
      if (!i_eod_desc.lossless && (i_eod_desc.split.shared != '0)) begin
        eod_keep_nxt = port_mask_t'(i_eod_desc.dest[NUM_PORTS-1:0] & below[i_eod_desc.tclass]);
      end
    end
  end

  // Counter updates
  assign credit_cells = SUM_W'(i_credit.split.guar) + SUM_W'(i_credit.split.shared) +
      SUM_W'(i_credit.split.head);

  always_comb begin
    guar_used_nxt   = guar_used_r;
    shared_used_nxt = shared_used_r;
    head_used_nxt   = head_used_r;
    total_used_nxt  = total_used_r;

    if (charge_valid) begin
      total_used_nxt = total_used_nxt + 1'b1;
      case (alloc_r.pool)
        POOL_GUAR: guar_used_nxt[charge_class_r] = guar_used_nxt[charge_class_r] + 1'b1;
        POOL_SHARED: shared_used_nxt = shared_used_nxt + 1'b1;
        default: head_used_nxt = head_used_nxt + 1'b1;
      endcase
    end

    if (i_credit_valid) begin
      guar_used_nxt[i_credit.tclass] = guar_used_nxt[i_credit.tclass] -
          POOL_W'(i_credit.split.guar);
      shared_used_nxt = shared_used_nxt - POOL_W'(i_credit.split.shared);
      head_used_nxt = head_used_nxt - POOL_W'(i_credit.split.head);
      total_used_nxt = total_used_nxt - POOL_W'(credit_cells);
    end
  end

  // Queue counters
  always_comb begin
    for (int d = 0; d < NUM_PORTS; d++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        queue_used_nxt[d][c] = queue_seen[d][c];
        if (i_deq_valid[d] && (int'(i_deq_info[d].tclass) == c)) begin
          queue_used_nxt[d][c] = queue_used_nxt[d][c] - POOL_W'(i_deq_info[d].cells);
        end
      end
    end
  end

  // Pairs and pause requests
  kf_admit_pfc #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_CELLS(NUM_CELLS)
  ) u_pfc (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_cfg         (cfg_r),
      .i_charge_valid(charge_valid && charge_pausing_r),
      .i_charge_port (alloc_r.port),
      .i_charge_class(charge_class_r),
      .i_charge_head (alloc_r.pool == POOL_HEAD),
      .i_credit_valid(i_credit_valid),
      .i_credit      (i_credit),
      .o_head_room   (pair_head_room),
      .o_pause_req   (o_pause_req),
      .o_evt_pause   (o_evt_pause)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      guar_used_r         <= '0;
      shared_used_r       <= '0;
      head_used_r         <= '0;
      total_used_r        <= '0;
      queue_used_r        <= '0;
      threshold_free_r    <= '0;
      threshold_charged_r <= '0;
      sof_rsp_valid_r     <= '0;
      sof_admit_r         <= '0;
      pending_r           <= '0;
      last_port_r         <= port_t'(NUM_PORTS - 1);
      alloc_valid_r       <= 1'b0;
      alloc_r             <= '0;
      charge_class_r      <= '0;
      charge_pausing_r    <= 1'b0;
      eod_keep_r          <= '0;
      eod_class_r         <= '0;
      eod_cells_r         <= '0;
    end else begin
      guar_used_r         <= guar_used_nxt;
      shared_used_r       <= shared_used_nxt;
      head_used_r         <= head_used_nxt;
      total_used_r        <= total_used_nxt;
      queue_used_r        <= queue_used_nxt;
      threshold_free_r    <= threshold_free_nxt;
      threshold_charged_r <= threshold_charged_nxt;
      sof_rsp_valid_r     <= i_sof_valid;
      sof_admit_r         <= sof_admit_nxt & i_sof_valid;
      pending_r           <= pending_nxt;
      last_port_r         <= last_port_nxt;
      alloc_valid_r       <= grant_valid;
      alloc_r             <= alloc_nxt;
      charge_class_r      <= grant_req.tclass;
      charge_pausing_r    <= grant_pausing;
      eod_keep_r          <= eod_keep_nxt;
      eod_class_r         <= i_eod_desc.tclass;
      eod_cells_r         <= i_eod_desc.cells;
    end
  end

  // The settings are loaded in reset too, so they match i_cfg when it ends
  always_ff @(posedge i_clk) begin
    cfg_r <= cfg_nxt;
  end

  assign o_sof_rsp_valid = sof_rsp_valid_r;
  assign o_sof_admit     = sof_admit_r;
  assign o_alloc_valid   = alloc_valid_r;
  assign o_alloc         = alloc_r;
  assign o_eod_keep      = eod_keep_r;

`ifndef SYNTHESIS
  // Cell handshake
  a_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      grant_onehot
  ) && (grant_valid == (grant_onehot != '0)));

  a_grant_not_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) grant_valid |-> !pending_r[grant_port]);

  a_rsp_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_cell_rsp_valid & ~pending_r) == '0);

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_req_check
    a_req_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_cell_req[p] && pending_r[p] && !i_cell_rsp_valid[p]) |=>
        (i_cell_req[p] && $stable(
        i_cell_req_data[p]
    )));
  end

  a_never_full_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (grant_valid && (grant_pool != POOL_NONE)) |->
      ((int'(total_used_r) + int'(charge_valid)) < NUM_CELLS));

  a_no_back_to_back :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (grant_valid && alloc_valid_r) |-> (grant_port != alloc_r.port));

  // End of frame
  a_keep_subset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_eod_keep & ~$past(
      i_eod_desc.dest
  )) == '0);

  // Counters never underflow nor pass the buffer size
  a_credit_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_credit_valid |->
      ((POOL_W'(i_credit.split.guar) <= guar_used_r[i_credit.tclass]) &&
       (POOL_W'(i_credit.split.shared) <= shared_used_r) &&
       (POOL_W'(i_credit.split.head) <= head_used_r) &&
       (int'(credit_cells) <= int'(total_used_r))));

  function automatic int pool_sum();
    pool_sum = int'(shared_used_r) + int'(head_used_r);
    for (int c = 0; c < NUM_CLASSES; c++) begin
      pool_sum += int'(guar_used_r[c]);
    end
  endfunction

  a_total_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(total_used_r) == pool_sum());

  a_total_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(total_used_r) <= NUM_CELLS);

  for (genvar d = 0; d < NUM_PORTS; d++) begin : g_queue_check
    a_deq_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_deq_valid[d] |-> (POOL_W'(i_deq_info[d].cells) <= queue_seen[d][i_deq_info[d].tclass]));

    for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class
      a_queue_bound :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        int'(queue_used_r[d][c]) <= NUM_CELLS);
    end
  end
`endif

endmodule
