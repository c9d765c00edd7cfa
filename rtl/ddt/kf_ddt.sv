// Duplicate discard table. Every operation (lookup, own post or aging sweep)
// hashes its key into one set per sub-table, reads those sets, compares them
// and the stash against the key, and after the commit writes back only the
// entry it hit or filled, or the ways a sweep found expired, through the RAM
// write mask. Operations issue every second cycle so the single-port RAMs
// alternate read and write. Changes still in flight are forwarded per way
// from registers into the compare, and the change of the operation one slot
// older into the verdict.
module kf_ddt
  import kf_tm_pkg::*;
  import kf_ddt_pkg::*;
#(
    /* verilator lint_off VARHIDDEN */
    // same name as the package constant it defaults to
    parameter int NUM_PORTS = kf_tm_pkg::NUM_PORTS,
    /* verilator lint_on VARHIDDEN */
    parameter int SETS = DDT_SETS,
    parameter int STASH = DDT_STASH
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    // configuration
    input  red_mode_t                 i_lkp_mode,
    input  logic      [         23:0] i_cfg_tick,
    input  logic      [          7:0] i_cfg_forget,
    output logic                      o_tick,
    output logic                      o_init_done,
    // lookup
    input  logic                      i_lkp_valid,
    output logic                      o_lkp_ready,
    input  mac_t                      i_lkp_sa,
    input  seq_t                      i_lkp_seq,
    input  logic                      i_lkp_link,
    input  logic      [NUM_PORTS-1:0] i_lkp_dest,
    // result
    output logic                      o_res_valid,
    output logic      [NUM_PORTS-1:0] o_res_dest,
    output logic                      o_res_dup,
    output logic                      o_res_own,
    // commit
    input  logic                      i_cmt_valid,
    input  logic      [NUM_PORTS-1:0] i_cmt_kept,
    // own-frame post
    input  logic                      i_own_valid,
    output logic                      o_own_ready,
    input  mac_t                      i_own_sa,
    input  seq_t                      i_own_seq,
    output logic                      o_own_credit,
    // statistics
    output logic                      o_evt_overflow,
    output logic      [          5:0] o_stash_used
);

  localparam int SUBTABLES = DDT_SUBTABLES;
  localparam int WAYS = DDT_WAYS;
  localparam int IDX_W = (SETS > 1) ? $clog2(SETS) : 1;
  localparam int SUB_W = (SUBTABLES > 1) ? $clog2(SUBTABLES) : 1;
  localparam int WAY_W = (WAYS > 1) ? $clog2(WAYS) : 1;
  localparam int SLOT_W = (STASH > 1) ? $clog2(STASH) : 1;
  localparam int COUNT_W = $clog2(STASH + 1);
  localparam int LINK_A = 0;
  localparam int LINK_B = 1;

  typedef logic [IDX_W-1:0] idx_t;
  typedef logic [NUM_PORTS-1:0] mask_t;
  typedef logic [SUBTABLES-1:0][WAYS-1:0] ways_t;

  // The only declaration of the entry, kf_ddt_match takes it as a parameter
  typedef struct packed {
    logic valid;
    logic own;
    logic [1:0] arrived;
    mask_t sent;
    stamp_t stamp;
    mac_t sa;
    seq_t seq;
  } entry_t;

  localparam int ENTRY_W = $bits(entry_t);

  typedef entry_t [WAYS-1:0] row_t;
  typedef row_t [SUBTABLES-1:0] rows_t;

  localparam int ROW_W = $bits(row_t);

  typedef struct packed {
    logic valid;
    op_kind_t kind;
    red_mode_t mode;
    mac_t sa;
    seq_t seq;
    logic link;
    mask_t dest;
    stamp_t tick;
    idx_t [SUBTABLES-1:0] idx;
  } op_t;

  // Compare outcome, also the place a miss is inserted
  typedef struct packed {
    logic hit;
    logic in_stash;
    logic [SUB_W-1:0] sub;
    logic [WAY_W-1:0] way;
    logic [SLOT_W-1:0] slot;
    logic own;
    logic dup;
    mask_t dest;
  } verdict_t;

  // One change on its way to the RAM: one entry, or the ways a sweep clears
  typedef struct packed {
    logic   valid;
    idx_t   row;
    ways_t  ways;
    entry_t entry;
  } write_t;

  // What an operation changed, for the next one to apply
  typedef struct packed {
    logic valid;
    logic lookup;
    logic keyed;
    logic in_stash;
    logic removed;
    logic live_for_next;
    logic [SUB_W-1:0] sub;
    logic [WAY_W-1:0] way;
    logic [SLOT_W-1:0] slot;
    logic shift;
    logic [SLOT_W-1:0] shift_from;
    mask_t dest;
  } change_t;

  // Forget time, registered on entry and loaded in reset too. It feeds the
  // expiry compares of every entry read and of the stash in one cycle.
  logic [7:0] forget_r;

  always_ff @(posedge i_clk) begin
    forget_r <= i_cfg_forget;
  end

  // Issue

  op_t  issue_op;
  logic init_active;
  idx_t init_row;

  kf_ddt_issue #(
      .NUM_PORTS(NUM_PORTS),
      .SETS     (SETS)
  ) u_issue (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_cfg_tick   (i_cfg_tick),
      .o_tick       (o_tick),
      .o_init_active(init_active),
      .o_init_row   (init_row),
      .o_init_done  (o_init_done),
      .i_lkp_valid  (i_lkp_valid),
      .o_lkp_ready  (o_lkp_ready),
      .i_lkp_mode   (i_lkp_mode),
      .i_lkp_sa     (i_lkp_sa),
      .i_lkp_seq    (i_lkp_seq),
      .i_lkp_link   (i_lkp_link),
      .i_lkp_dest   (i_lkp_dest),
      .i_own_valid  (i_own_valid),
      .o_own_ready  (o_own_ready),
      .i_own_sa     (i_own_sa),
      .i_own_seq    (i_own_seq),
      .o_own_credit (o_own_credit),
      .o_op_valid   (issue_op.valid),
      .o_op_kind    (issue_op.kind),
      .o_op_mode    (issue_op.mode),
      .o_op_sa      (issue_op.sa),
      .o_op_seq     (issue_op.seq),
      .o_op_link    (issue_op.link),
      .o_op_dest    (issue_op.dest),
      .o_op_tick    (issue_op.tick),
      .o_op_idx     (issue_op.idx)
  );

  // Pipeline registers

  op_t p1_r;
  op_t p2_r;
  op_t p3_r;
  op_t p4_r;
  op_t p5_r;
  rows_t p3_rows_r;
  entry_t p5_base;
  ways_t p5_clear;
  verdict_t p5_verdict_r;
  change_t p6_change_r;
  change_t p6_change_nxt;
  write_t p6_write_r;
  write_t p6_write_nxt;
  write_t p7_write_r;
  write_t p7_write_nxt;
  write_t p8_write_r;
  write_t p9_write_r;
  rows_t ram_rdata;

  // RAM port registers
  logic [SUBTABLES-1:0] ram_en_r;
  logic [SUBTABLES-1:0] ram_en_nxt;
  logic [SUBTABLES-1:0] ram_we_r;
  logic [SUBTABLES-1:0] ram_we_nxt;
  idx_t [SUBTABLES-1:0] ram_addr_r;
  idx_t [SUBTABLES-1:0] ram_addr_nxt;

  // The p8 entry goes to every way, and the mask picks the ways it changes
  for (genvar t = 0; t < SUBTABLES; t++) begin : g_ram
    row_t ram_wdata;
    row_t ram_wmask;

    for (genvar w = 0; w < WAYS; w++) begin : g_way
      assign ram_wdata[w] = p8_write_r.entry;
      assign ram_wmask[w] = {ENTRY_W{p8_write_r.ways[t][w]}};
    end

    kf_ram_1p #(
        .DEPTH(SETS),
        .WIDTH(ROW_W)
    ) u_ram (
        .i_clk  (i_clk),
        .i_en   (ram_en_r[t]),
        .i_we   (ram_we_r[t]),
        .i_addr (ram_addr_r[t]),
        .i_wdata(ram_wdata),
        .i_wmask(ram_wmask),
        .o_rdata(ram_rdata[t])
    );
  end

  // Stash

  logic stash_update;
  logic stash_remove;
  logic stash_append;
  logic stash_pop;
  logic [SLOT_W-1:0] stash_slot;
  entry_t stash_data;
  logic stash_merge;
  entry_t stash_merge_bits;
  logic [STASH-1:0][ENTRY_W-1:0] stash_entries;
  logic [COUNT_W-1:0] stash_count;
  entry_t [STASH-1:0] stash_view;

  kf_ddt_stash #(
      .WIDTH(ENTRY_W),
      .DEPTH(STASH)
  ) u_stash (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_update    (stash_update),
      .i_remove    (stash_remove),
      .i_append    (stash_append),
      .i_pop       (stash_pop),
      .i_slot      (stash_slot),
      .i_data      (stash_data),
      .i_merge     (stash_merge),
      .i_merge_slot(p6_change_r.slot),
      .i_merge_bits(stash_merge_bits),
      .o_entries   (stash_entries),
      .o_count     (stash_count)
  );

  assign stash_view = stash_entries;

  // Commit of the operation one slot older, in p6 while we are in p4. Its
  // kept mask only adds sent bits, so it reaches the verdict through a few
  // gates and never decides a hit or a place.

  mask_t commit_kept;

  always_comb begin
    commit_kept = (p6_change_r.valid && p6_change_r.lookup && i_cmt_valid) ?
        (i_cmt_kept & p6_change_r.dest) : '0;

    p7_write_nxt = p6_write_r;
    p7_write_nxt.entry.sent = p6_write_r.entry.sent | commit_kept;

    stash_merge = p6_change_r.valid && p6_change_r.lookup && p6_change_r.in_stash &&
        !p6_change_r.removed;
    stash_merge_bits = '0;
    stash_merge_bits.sent = commit_kept;
  end

  // Compare (p3) and verdict (p4)

  kf_ddt_match #(
      .NUM_PORTS(NUM_PORTS),
      .SETS     (SETS),
      .STASH    (STASH),
      .ENTRY_T  (entry_t)
  ) u_match (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_cfg_forget    (forget_r),
      .i_p3_sa         (p3_r.sa),
      .i_p3_seq        (p3_r.seq),
      .i_p3_tick       (p3_r.tick),
      .i_p3_idx        (p3_r.idx),
      .i_p3_rows       (p3_rows_r),
      .i_p5_valid      (p5_r.valid),
      .i_p5_kind       (p5_r.kind),
      .i_p5_sa         (p5_r.sa),
      .i_p5_seq        (p5_r.seq),
      .i_p5_idx        (p5_r.idx),
      .i_p7_valid      (p7_write_r.valid),
      .i_p7_row        (p7_write_r.row),
      .i_p7_ways       (p7_write_r.ways),
      .i_p7_entry      (p7_write_r.entry),
      .i_p9_valid      (p9_write_r.valid),
      .i_p9_row        (p9_write_r.row),
      .i_p9_ways       (p9_write_r.ways),
      .i_p9_entry      (p9_write_r.entry),
      .i_stash_entries (stash_view),
      .i_stash_count   (stash_count),
      .i_p4_valid      (p4_r.valid),
      .i_p4_kind       (p4_r.kind),
      .i_p4_dest       (p4_r.dest),
      .i_p6_valid      (p6_change_r.valid),
      .i_p6_keyed      (p6_change_r.keyed),
      .i_p6_in_stash   (p6_change_r.in_stash),
      .i_p6_live       (p6_change_r.live_for_next),
      .i_p6_way        (p6_change_r.way),
      .i_p6_sub        (p6_change_r.sub),
      .i_p6_slot       (p6_change_r.slot),
      .i_p6_shift      (p6_change_r.shift),
      .i_p6_shift_from (p6_change_r.shift_from),
      .i_p6_write_valid(p6_write_r.valid),
      .i_p6_ways       (p6_write_r.ways),
      .i_p6_entry      (p6_write_r.entry),
      .i_p6_kept       (commit_kept),
      .o_p5_base       (p5_base),
      .o_p5_clear      (p5_clear),
      .o_p5_hit        (p5_verdict_r.hit),
      .o_p5_in_stash   (p5_verdict_r.in_stash),
      .o_p5_sub        (p5_verdict_r.sub),
      .o_p5_way        (p5_verdict_r.way),
      .o_p5_slot       (p5_verdict_r.slot),
      .o_p5_own        (p5_verdict_r.own),
      .o_p5_dup        (p5_verdict_r.dup),
      .o_p5_dest       (p5_verdict_r.dest)
  );

  // Update stage (p5): the result is out and the new entry or the sweep's
  // cleared ways are formed without the kept mask, which is merged one cycle
  // later in p6.

  entry_t updated;
  logic   remove;
  logic   overflow;
  logic   stash_full;
  logic   head_live;

  always_comb begin
    stash_full = (32'(stash_count) == STASH);
    head_live = is_live(stash_view[0].valid, stash_view[0].stamp, p5_r.tick, forget_r);

    // entry after this operation
    updated = p5_base;
    if (p5_verdict_r.hit) begin
      if (p5_r.kind == OP_OWN) begin
        updated.own = 1'b1;
      end else begin
        updated.arrived[p5_r.link] = 1'b1;
      end
    end else begin
      updated.valid = 1'b1;
      updated.stamp = p5_r.tick;
      updated.sa = p5_r.sa;
      updated.seq = p5_r.seq;
      if (p5_r.kind == OP_OWN) begin
        updated.own = 1'b1;
        updated.sent = '1;
        updated.arrived = 2'b00;
      end else begin
        updated.own = 1'b0;
        updated.sent = '0;
        updated.arrived = p5_r.link ? 2'b10 : 2'b01;
      end
    end
    remove = (p5_r.kind == OP_LOOKUP) && (p5_r.mode == MODE_PRP) && !updated.own &&
        updated.arrived[LINK_A] && updated.arrived[LINK_B];
    if (remove) begin
      updated.valid = 1'b0;
    end

    // One entry, or the expired ways of a sweep. A stash operation covers
    // no way but still carries its entry, which the next operation with the
    // same key takes in its verdict.
    p6_write_nxt = '0;
    if (p5_r.kind == OP_SWEEP) begin
      p6_write_nxt.valid = p5_r.valid && (p5_clear != '0);
      p6_write_nxt.row   = p5_r.idx[0];
      p6_write_nxt.ways  = p5_clear;
    end else begin
      p6_write_nxt.entry = updated;
      if (p5_r.valid && !p5_verdict_r.in_stash) begin
        p6_write_nxt.valid = 1'b1;
        p6_write_nxt.row = p5_r.idx[p5_verdict_r.sub];
        p6_write_nxt.ways[p5_verdict_r.sub][p5_verdict_r.way] = 1'b1;
      end
    end

    // stash command
    stash_update = 1'b0;
    stash_remove = 1'b0;
    stash_append = 1'b0;
    stash_pop = 1'b0;
    stash_slot = p5_verdict_r.slot;
    stash_data = updated;
    if (p5_r.valid && (p5_r.kind == OP_SWEEP)) begin
      stash_pop = (stash_count != '0) && !head_live;
    end else if (p5_r.valid && p5_verdict_r.in_stash) begin
      if (!p5_verdict_r.hit) begin
        stash_append = 1'b1;
      end else if (remove) begin
        stash_remove = 1'b1;
      end else begin
        stash_update = 1'b1;
      end
    end
    overflow = stash_append && stash_full && head_live;

    // what the next operation has to apply in its p4
    p6_change_nxt = '0;
    p6_change_nxt.valid = p5_r.valid;
    p6_change_nxt.lookup = (p5_r.kind == OP_LOOKUP);
    p6_change_nxt.keyed = (p5_r.kind != OP_SWEEP);
    p6_change_nxt.in_stash = p5_verdict_r.in_stash;
    p6_change_nxt.removed = remove;
    p6_change_nxt.live_for_next = (p5_r.kind != OP_SWEEP) &&
        is_live(updated.valid, updated.stamp, p3_r.tick, forget_r);
    p6_change_nxt.sub = p5_verdict_r.sub;
    p6_change_nxt.way = p5_verdict_r.way;
    p6_change_nxt.slot = p5_verdict_r.slot;
    if (stash_append) begin
      p6_change_nxt.slot = stash_full ? SLOT_W'(STASH - 1) : SLOT_W'(stash_count);
    end
    p6_change_nxt.shift = stash_pop || stash_remove || (stash_append && stash_full);
    p6_change_nxt.shift_from = stash_remove ? p5_verdict_r.slot : '0;
    p6_change_nxt.dest = p5_verdict_r.dest;
  end

  // RAM port, read in p1 and write in p8, which never meet because
  // operations issue on even cycles only
  always_comb begin
    for (int t = 0; t < SUBTABLES; t++) begin
      ram_we_nxt[t] = init_active || (p7_write_r.valid && (p7_write_r.ways[t] != '0));
      ram_en_nxt[t] = ram_we_nxt[t] || issue_op.valid;
      if (init_active) begin
        ram_addr_nxt[t] = init_row;
      end else if (ram_we_nxt[t]) begin
        ram_addr_nxt[t] = p7_write_r.row;
      end else begin
        ram_addr_nxt[t] = issue_op.idx[t];
      end
    end
  end

  // Registers

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p1_r.valid <= 1'b0;
      p2_r.valid <= 1'b0;
      p3_r.valid <= 1'b0;
      p4_r.valid <= 1'b0;
      p5_r.valid <= 1'b0;
      p6_change_r.valid <= 1'b0;
      p6_write_r.valid <= 1'b0;
      p7_write_r.valid <= 1'b0;
      p8_write_r.valid <= 1'b0;
      p9_write_r.valid <= 1'b0;
      ram_en_r <= '0;
      ram_we_r <= '0;
      o_evt_overflow <= 1'b0;
    end else begin
      p1_r.valid <= issue_op.valid;
      p2_r.valid <= p1_r.valid;
      p3_r.valid <= p2_r.valid;
      p4_r.valid <= p3_r.valid;
      p5_r.valid <= p4_r.valid;
      p6_change_r.valid <= p6_change_nxt.valid;
      p6_write_r.valid <= p6_write_nxt.valid;
      p7_write_r.valid <= p7_write_nxt.valid;
      p8_write_r.valid <= p7_write_r.valid;
      p9_write_r.valid <= p8_write_r.valid;
      ram_en_r <= ram_en_nxt;
      ram_we_r <= ram_we_nxt;
      o_evt_overflow <= overflow;
    end
  end

  // Datapath registers need no reset, the valid bits guard them. The init
  // sweep writes zero rows through the p8 change with every way set.
  always_ff @(posedge i_clk) begin
    p1_r.kind <= issue_op.kind;
    p1_r.mode <= issue_op.mode;
    p1_r.sa <= issue_op.sa;
    p1_r.seq <= issue_op.seq;
    p1_r.link <= issue_op.link;
    p1_r.dest <= issue_op.dest;
    p1_r.tick <= issue_op.tick;
    p1_r.idx <= issue_op.idx;
    {p2_r.kind, p2_r.mode, p2_r.sa, p2_r.seq, p2_r.link, p2_r.dest, p2_r.tick, p2_r.idx} <= {
      p1_r.kind, p1_r.mode, p1_r.sa, p1_r.seq, p1_r.link, p1_r.dest, p1_r.tick, p1_r.idx
    };
    {p3_r.kind, p3_r.mode, p3_r.sa, p3_r.seq, p3_r.link, p3_r.dest, p3_r.tick, p3_r.idx} <= {
      p2_r.kind, p2_r.mode, p2_r.sa, p2_r.seq, p2_r.link, p2_r.dest, p2_r.tick, p2_r.idx
    };
    {p4_r.kind, p4_r.mode, p4_r.sa, p4_r.seq, p4_r.link, p4_r.dest, p4_r.tick, p4_r.idx} <= {
      p3_r.kind, p3_r.mode, p3_r.sa, p3_r.seq, p3_r.link, p3_r.dest, p3_r.tick, p3_r.idx
    };
    {p5_r.kind, p5_r.mode, p5_r.sa, p5_r.seq, p5_r.link, p5_r.dest, p5_r.tick, p5_r.idx} <= {
      p4_r.kind, p4_r.mode, p4_r.sa, p4_r.seq, p4_r.link, p4_r.dest, p4_r.tick, p4_r.idx
    };
    p3_rows_r <= ram_rdata;
    {p6_change_r.lookup, p6_change_r.keyed, p6_change_r.in_stash, p6_change_r.removed,
     p6_change_r.live_for_next, p6_change_r.sub, p6_change_r.way, p6_change_r.slot,
     p6_change_r.shift, p6_change_r.shift_from, p6_change_r.dest} <= {
      p6_change_nxt.lookup,
      p6_change_nxt.keyed,
      p6_change_nxt.in_stash,
      p6_change_nxt.removed,
      p6_change_nxt.live_for_next,
      p6_change_nxt.sub,
      p6_change_nxt.way,
      p6_change_nxt.slot,
      p6_change_nxt.shift,
      p6_change_nxt.shift_from,
      p6_change_nxt.dest
    };
    {p6_write_r.row, p6_write_r.ways, p6_write_r.entry} <= {
      p6_write_nxt.row, p6_write_nxt.ways, p6_write_nxt.entry
    };
    {p7_write_r.row, p7_write_r.ways, p7_write_r.entry} <= {
      p7_write_nxt.row, p7_write_nxt.ways, p7_write_nxt.entry
    };
    p8_write_r.row <= p7_write_r.row;
    p8_write_r.ways <= init_active ? '1 : p7_write_r.ways;
    p8_write_r.entry <= init_active ? '0 : p7_write_r.entry;
    {p9_write_r.row, p9_write_r.ways, p9_write_r.entry} <= {
      p8_write_r.row, p8_write_r.ways, p8_write_r.entry
    };
    ram_addr_r <= ram_addr_nxt;
  end

  // Outputs

  assign o_res_valid = p5_r.valid && (p5_r.kind == OP_LOOKUP);
  assign o_res_dest = p5_verdict_r.dest;
  assign o_res_dup = p5_verdict_r.dup;
  assign o_res_own = p5_verdict_r.own;
  assign o_stash_used = 6'(stash_count);

`ifndef SYNTHESIS
  logic unused_ok;
  // p5 keeps the whole op for simplicity, some fields are not read there
  assign unused_ok = ^p5_r.dest;

  a_commit_follows_result :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_res_valid |=> i_cmt_valid);
  a_commit_has_result :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cmt_valid |-> (p6_change_r.valid && p6_change_r.lookup));
  a_kept_subset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cmt_valid |-> ((i_cmt_kept & ~p6_change_r.dest) == '0));
  a_read_write_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(p1_r.valid && p8_write_r.valid));
  a_entry_write_one_way :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (p6_write_r.valid && p6_change_r.keyed) |-> $onehot(
      p6_write_r.ways
  ));
  a_own_result_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_res_valid && o_res_own |-> (o_res_dest == '0) && !o_res_dup);
  a_forget_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_init_done |-> i_cfg_forget <= 8'd253);
`endif

endmodule
