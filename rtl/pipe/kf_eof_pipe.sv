module kf_eof_pipe
  import kf_tm_pkg::*;
#(
    /* verilator lint_off VARHIDDEN */
    // The port count is a parameter so reduced builds can shrink it
    parameter int NUM_PORTS = kf_tm_pkg::NUM_PORTS
    /* verilator lint_on VARHIDDEN */
) (
    input logic i_clk,
    input logic i_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the hold-off is used here, every frame brings its own mode
    input cfg_t i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic i_tick,

    // Descriptors from the ingress ports
    input  logic  [NUM_PORTS-1:0] i_desc_valid,
    output logic  [NUM_PORTS-1:0] o_desc_ready,
    input  desc_t [NUM_PORTS-1:0] i_desc,
    input  logic  [NUM_PORTS-1:0] i_lossless_wait,

    // Duplicate discard table
    output logic       o_lkp_valid,
    input  logic       i_lkp_ready,
    output red_mode_t  o_lkp_mode,
    output mac_t       o_lkp_sa,
    output seq_t       o_lkp_seq,
    output logic       o_lkp_link,
    output port_mask_t o_lkp_dest,
    input  logic       i_res_valid,
    input  port_mask_t i_res_dest,
    input  logic       i_res_dup,
    input  logic       i_res_own,
    output logic       o_cmt_valid,
    output port_mask_t o_cmt_kept,
    output logic       o_own_valid,
    input  logic       i_own_ready,
    output mac_t       o_own_sa,
    output seq_t       o_own_seq,
    input  logic       i_own_credit,

    // Admission end-of-frame decision
    output logic       o_eod_valid,
    output desc_t      o_eod_desc,
    input  port_mask_t i_eod_keep,

    // Buffer manager
    input  logic      i_fin_ready,
    output logic      o_meta_wr_valid,
    output cell_t     o_meta_wr_cell,
    output meta_t     o_meta_wr,
    output logic      o_fin_valid,
    output cell_t     o_fin_cell,
    output rc_entry_t o_fin_entry,

    // Queue manager
    output logic o_enq_valid,
    output enq_t o_enq,

    // Statistics
    output rx_evt_t    o_rx_evt,
    output port_mask_t o_evt_dest_drop,
    output logic       o_evt_dup,
    output logic       o_evt_own,
    output seq_t       o_node_seq
);

  localparam int LINK_A = NUM_PORTS - 2;
  localparam int LINK_B = NUM_PORTS - 1;
  localparam int RES_STAGE = DDT_LKP_LAT - 1;
  localparam port_t LINK_A_PORT = port_t'(LINK_A);
  localparam port_t LINK_B_PORT = port_t'(LINK_B);
  localparam port_mask_t LINK_MASK = port_mask_t'((1 << LINK_A) | (1 << LINK_B));
  localparam int CREDIT_W = $clog2(DDT_OWN_DEPTH + 1);

  typedef logic [CREDIT_W-1:0] credit_t;

  // Descriptor on its way to the table result
  typedef struct packed {
    logic  lookup;
    logic  post;
    desc_t desc;
  } stage_t;

  // Descriptor waiting for the admission answer
  typedef struct packed {
    logic       lookup;
    logic       post;
    logic       eod;
    logic       dup;
    logic       own;
    port_mask_t removed;
    desc_t      desc;
  } decide_t;

  logic                         pick_valid;
  logic                         pick_lookup;
  logic                         pick_post;
  logic                         pick_urgent;
  desc_t                        pick_desc;
  logic                         take_valid_r;
  logic                         take_valid_nxt;
  stage_t                       take_r;
  stage_t                       take_nxt;
  logic                         take_ready;
  logic                         take_ready_lossless;
  logic                         take_leave;
  logic                         take_wait;
  port_mask_t                   take_held;
  port_mask_t                   take_release;

  logic       [DDT_LKP_LAT-1:0] stage_valid_r;
  logic       [DDT_LKP_LAT-1:0] stage_valid_nxt;
  stage_t     [DDT_LKP_LAT-1:0] stage_r;
  stage_t     [DDT_LKP_LAT-1:0] stage_nxt;
  logic                         decide_valid_r;
  logic                         decide_valid_nxt;
  decide_t                      decide_r;
  decide_t                      decide_nxt;
  logic       [           15:0] holdoff_count_r;
  logic       [           15:0] holdoff_count_nxt;
  logic                         holdoff_started_r;
  logic                         holdoff_active_r;
  seq_t                         node_seq_r;
  seq_t                         node_seq_nxt;

  logic                         result_valid;
  stage_t                       result;
  logic       [           15:0] holdoff_left;
  logic                         holdoff_active;
  logic                         held_off;
  port_mask_t                   keep;
  logic                         kept;
  logic                         to_link;
  logic                         edge_to_link;
  logic                         takes_seq;
  logic                         node_seq_source;
  drop_t                        final_drop;
  logic       [     PORT_W-1:0] keep_count;
  rx_evt_t                      rx_evt_nxt;
  rx_evt_t                      rx_evt_r;
  port_mask_t                   dest_drop_nxt;
  port_mask_t                   dest_drop_r;
  logic                         own_post_nxt;
  logic                         own_post_r;
  mac_t                         own_sa_r;
  seq_t                         own_seq_r;
  credit_t                      credit_r;
  credit_t                      credit_nxt;
  logic                         credit_ok_r;
  logic                         credit_ok_nxt;
  logic                         credit_take;
  logic                         credit_back;

  // Merge
  kf_eof_merge #(
      .NUM_PORTS(NUM_PORTS)
  ) u_merge (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_fin_ready          (i_fin_ready),
      .i_take_ready         (take_ready),
      .i_take_ready_lossless(take_ready_lossless),
      .i_post_credit        (credit_ok_r),
      .i_held               (take_held),
      .i_release            (take_release),
      .i_desc_valid         (i_desc_valid),
      .o_desc_ready         (o_desc_ready),
      .i_desc               (i_desc),
      .i_lossless_wait      (i_lossless_wait),
      .o_take_valid         (pick_valid),
      .o_take_lookup        (pick_lookup),
      .o_take_post          (pick_post),
      .o_take_urgent        (pick_urgent),
      .o_take_desc          (pick_desc)
  );

  // Take register
  // A lookup waits here for the table, which takes it only while ready, so
  // the valid is the one output gated by an input. Every other pick leaves in
  // the next cycle. The port of a waiting lookup still holds its descriptor,
  // so a lossless pick may overwrite a best-effort one, which then competes
  // in the merge again.
  always_comb begin
    take_wait           = take_valid_r && take_r.lookup;
    take_leave          = take_valid_r && (!take_r.lookup || i_lkp_ready);
    take_ready          = !take_valid_r || take_leave;
    take_ready_lossless = take_ready || !take_r.desc.lossless;
    take_valid_nxt      = pick_valid || (take_valid_r && !take_leave);
    take_nxt            = take_r;
    if (pick_valid) begin
      take_nxt.lookup = pick_lookup;
      take_nxt.post   = pick_post;
      take_nxt.desc   = pick_desc;
    end

    take_held = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      take_held[p] = take_wait && (int'(take_r.desc.src) == p);
    end
    take_release = take_held & {NUM_PORTS{i_lkp_ready}};
  end

  // Table lookup
  always_comb begin
    o_lkp_valid = take_valid_r && take_r.lookup && i_lkp_ready;
    o_lkp_mode  = take_r.desc.mode;
    o_lkp_sa    = take_r.desc.sa;
    o_lkp_seq   = take_r.desc.red_seq;
    o_lkp_link  = (take_r.desc.src == LINK_B_PORT);
    o_lkp_dest  = take_r.desc.dest;
  end

  // Delay line to the table result
  always_comb begin
    stage_valid_nxt[0] = take_leave;
    stage_nxt[0]       = take_r;
    for (int s = 1; s < DDT_LKP_LAT; s++) begin
      stage_valid_nxt[s] = stage_valid_r[s-1];
      stage_nxt[s]       = stage_r[s-1];
    end
  end

  // Hold-off after reset
  // A HOLDOFF write restarts the wait in the cycle the new value is seen. The
  // frames see the hold-off state one cycle later, from a flop, and only a
  // frame in PRP or HSR mode is held off.
  always_comb begin
    if (i_cfg.holdoff_load || !holdoff_started_r) begin
      holdoff_left = i_cfg.holdoff;
    end else begin
      holdoff_left = holdoff_count_r;
    end
    holdoff_active    = (holdoff_left != '0);
    holdoff_count_nxt = holdoff_left;
    if (i_tick && (holdoff_left != '0)) begin
      holdoff_count_nxt = holdoff_left - 1'b1;
    end
  end

  // Table result and hold-off, end decision request
  always_comb begin
    result_valid       = stage_valid_r[RES_STAGE];
    result             = stage_r[RES_STAGE];
    decide_valid_nxt   = result_valid;
    held_off           = holdoff_active_r && (result.desc.mode != MODE_OFF);
    decide_nxt.lookup  = result.lookup;
    decide_nxt.post    = result.post;
    decide_nxt.dup     = 1'b0;
    decide_nxt.own     = 1'b0;
    decide_nxt.removed = '0;
    decide_nxt.desc    = result.desc;

    if (result.lookup) begin
      if (i_res_own) begin
        decide_nxt.own       = 1'b1;
        decide_nxt.desc.dest = '0;
        decide_nxt.desc.drop = DROP_OWN;
      end else begin
        decide_nxt.desc.dest = i_res_dest;
        if (i_res_dest == '0) begin
          decide_nxt.dup       = i_res_dup;
          decide_nxt.desc.drop = i_res_dup ? DROP_DUP : DROP_NODEST;
        end
      end
    end else if ((result.desc.drop == DROP_NONE) && (result.desc.src < LINK_A_PORT) &&
                 held_off) begin
      decide_nxt.removed   = result.desc.dest & LINK_MASK;
      decide_nxt.desc.dest = result.desc.dest & ~LINK_MASK;
      if (decide_nxt.desc.dest == '0) begin
        decide_nxt.desc.drop = DROP_HOLDOFF;
      end
    end

    decide_nxt.eod = result_valid && (decide_nxt.desc.drop == DROP_NONE);
    o_eod_valid    = decide_nxt.eod;
    o_eod_desc     = decide_nxt.desc;
  end

  // Admission answer
  always_comb begin
    keep = (decide_valid_r && decide_r.eod) ? i_eod_keep : '0;
    kept = (keep != '0);
    to_link = ((keep & LINK_MASK) != '0);
    final_drop = (decide_r.eod && !kept) ? DROP_ADMIT : decide_r.desc.drop;
    edge_to_link  = to_link && (decide_r.desc.src < LINK_A_PORT) &&
        ((decide_r.desc.mode == MODE_PRP) || (decide_r.desc.mode == MODE_HSR));
    node_seq_source = (decide_r.desc.src < LINK_A_PORT) && (decide_r.desc.red == RED_NONE) &&
        ((decide_r.desc.mode == MODE_PRP) || (decide_r.desc.mode == MODE_HSR));
    takes_seq = node_seq_source && to_link;
    node_seq_nxt = node_seq_r + seq_t'(takes_seq);
    keep_count = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      keep_count = keep_count + PORT_W'(keep[p]);
    end
  end

  // Table commit and own-frame post
  // The post leaves from a flop, and the table takes it in that cycle. Every
  // frame that may post holds a credit from its pick on, so the own post
  // FIFO always has room. A frame that does not post after all (admission
  // or hold-off kept it off the interlinks) returns its credit here.
  always_comb begin
    o_cmt_valid  = decide_valid_r && decide_r.lookup;
    o_cmt_kept   = keep;
    own_post_nxt = decide_valid_r && edge_to_link && (decide_r.desc.mode == MODE_HSR);
    o_own_valid  = own_post_r;
    o_own_sa     = own_sa_r;
    o_own_seq    = own_seq_r;
  end

  // Own post credits
  // The credit flag is a flop so the merge select sees no adder. It also
  // waits for the table ready, which stays low through the init sweep.
  always_comb begin
    credit_take = pick_valid && pick_post;
    credit_back = decide_valid_r && decide_r.post && !own_post_nxt;
    credit_nxt    = credit_r - credit_t'(credit_take) + credit_t'(credit_back) +
        credit_t'(i_own_credit);
    credit_ok_nxt = (credit_nxt != '0) && i_own_ready;
  end

  // Queues, metadata and reference count
  // Only an interlink reads the sequence number, so its select leaves out
  // whether the frame is kept for one and stays off the admission answer.
  always_comb begin
    o_enq_valid              = decide_valid_r && kept;
    o_enq.head               = decide_r.desc.head;
    o_enq.tclass             = decide_r.desc.tclass;
    o_enq.mask               = keep;

    o_meta_wr_valid          = decide_valid_r && kept;
    o_meta_wr_cell           = decide_r.desc.head;
    o_meta_wr.len            = decide_r.desc.len;
    o_meta_wr.prio           = decide_r.desc.prio;
    o_meta_wr.tclass         = decide_r.desc.tclass;
    o_meta_wr.lossless       = decide_r.desc.lossless;
    o_meta_wr.vlan           = decide_r.desc.vlan;
    o_meta_wr.red            = decide_r.desc.red;
    o_meta_wr.from_edge      = (decide_r.desc.src < LINK_A_PORT);
    o_meta_wr.seq            = node_seq_source ? node_seq_r : decide_r.desc.red_seq;
    o_meta_wr.mode           = decide_r.desc.mode;

    o_fin_valid              = decide_valid_r && (decide_r.desc.cells != '0);
    o_fin_cell               = decide_r.desc.head;
    o_fin_entry.cells        = decide_r.desc.cells;
    o_fin_entry.count        = keep_count;
    o_fin_entry.acct.split   = decide_r.desc.split;
    o_fin_entry.acct.tclass  = decide_r.desc.tclass;
    o_fin_entry.acct.src     = decide_r.desc.src;
    o_fin_entry.acct.pausing = decide_r.desc.pausing;
  end

  // Statistics
  // The events that depend on the admission answer wait a cycle in flops.
  always_comb begin
    rx_evt_nxt.valid = decide_valid_r;
    rx_evt_nxt.port = decide_r.desc.src;
    rx_evt_nxt.len = decide_r.desc.len;
    rx_evt_nxt.drop = final_drop;
    rx_evt_nxt.tclass = decide_r.desc.tclass;
    dest_drop_nxt = '0;
    if (decide_valid_r) begin
      dest_drop_nxt = decide_r.removed;
      if (decide_r.eod) begin
        dest_drop_nxt = dest_drop_nxt | (decide_r.desc.dest & ~keep);
      end
    end
    o_evt_dup  = decide_valid_r && decide_r.dup;
    o_evt_own  = decide_valid_r && decide_r.own;
    o_node_seq = node_seq_r;
  end

  assign o_rx_evt        = rx_evt_r;
  assign o_evt_dest_drop = dest_drop_r;

  // Control state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      take_valid_r      <= 1'b0;
      stage_valid_r     <= '0;
      decide_valid_r    <= 1'b0;
      holdoff_count_r   <= '0;
      holdoff_started_r <= 1'b0;
      holdoff_active_r  <= 1'b0;
      node_seq_r        <= '0;
      own_post_r        <= 1'b0;
      credit_r          <= credit_t'(DDT_OWN_DEPTH);
      credit_ok_r       <= 1'b0;
      rx_evt_r          <= '0;
      dest_drop_r       <= '0;
    end else begin
      take_valid_r      <= take_valid_nxt;
      stage_valid_r     <= stage_valid_nxt;
      decide_valid_r    <= decide_valid_nxt;
      holdoff_count_r   <= holdoff_count_nxt;
      holdoff_started_r <= 1'b1;
      holdoff_active_r  <= holdoff_active;
      node_seq_r        <= node_seq_nxt;
      own_post_r        <= own_post_nxt || (own_post_r && !i_own_ready);
      credit_r          <= credit_nxt;
      credit_ok_r       <= credit_ok_nxt;
      rx_evt_r          <= rx_evt_nxt;
      dest_drop_r       <= dest_drop_nxt;
    end
  end

  // Descriptor fields need no reset, the valid bits guard them
  always_ff @(posedge i_clk) begin
    take_r   <= take_nxt;
    stage_r  <= stage_nxt;
    decide_r <= decide_nxt;
    if (own_post_nxt) begin
      own_sa_r  <= decide_r.desc.sa;
      own_seq_r <= takes_seq ? node_seq_r : decide_r.desc.red_seq;
    end
  end

`ifndef SYNTHESIS
  // Only a frame in PRP or HSR mode looks up the table
  a_lookup_mode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_lkp_valid |-> ((o_lkp_mode == MODE_PRP) || (o_lkp_mode == MODE_HSR)));

  a_result_timing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_res_valid == (result_valid && result.lookup));

  a_own_no_dest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (i_res_valid && i_res_own) |-> (i_res_dest == '0));

  a_result_subset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_res_valid |-> ((i_res_dest & ~result.desc.dest) == '0));

  a_result_not_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (i_res_valid && !i_res_own && !i_res_dup) |-> (i_res_dest != '0));

  a_keep_subset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (decide_valid_r && decide_r.eod) |-> ((i_eod_keep & ~decide_r.desc.dest) == '0));

  a_stored_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (pick_valid && (pick_desc.drop == DROP_NONE)) |->
                   ((pick_desc.cells != '0) && (pick_desc.dest != '0)));

  a_take_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (take_valid_r && !take_leave && !pick_valid) |=>
                   (take_valid_r && (take_r == $past(
      take_r
  ))));

  // Only an urgent pick overwrites a waiting lookup, and only a best-effort one
  a_take_overwrite :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (take_valid_r && !take_leave && pick_valid) |->
                   (take_wait && !take_r.desc.lossless && pick_urgent));

  a_kept_stored :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_enq_valid |-> o_fin_valid);

  // Own posts
  int posts_in_flight;

  always_comb begin
    posts_in_flight = int'(take_valid_r && take_r.post) + int'(decide_valid_r && decide_r.post) +
        int'(own_post_r);
    for (int s = 0; s < DDT_LKP_LAT; s++) begin
      posts_in_flight = posts_in_flight + int'(stage_valid_r[s] && stage_r[s].post);
    end
  end

  a_post_claimed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) own_post_nxt |-> decide_r.post);

  a_post_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_own_valid |-> i_own_ready);

  a_post_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (own_post_r && !i_own_ready) |-> !own_post_nxt);

  // A post holder is never a lookup, so it never waits in the take register
  a_post_no_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take_wait |-> !take_r.post);

  a_credit_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (32'(credit_r) + posts_in_flight) <= DDT_OWN_DEPTH);
`endif

endmodule
