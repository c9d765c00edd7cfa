// Compare and verdict stages of the duplicate discard table. The compare
// stage (p3) replaces the rows an operation read with the rows written since,
// taken from the p7 and p9 registers, and matches every way and stash entry
// against the key. The verdict stage (p4) applies the change of the operation
// one slot older, which sits in p6 waiting for its commit, then picks the
// first hit, forms the result and chooses where a miss is inserted.
module kf_ddt_match
  import kf_tm_pkg::*;
  import kf_ddt_pkg::*;
#(
    /* verilator lint_off VARHIDDEN */
    // same name as the package constant it defaults to
    parameter  int NUM_PORTS = kf_tm_pkg::NUM_PORTS,
    /* verilator lint_on VARHIDDEN */
    parameter  int SETS      = DDT_SETS,
    parameter  int STASH     = DDT_STASH,
    localparam int SUBTABLES = DDT_SUBTABLES,
    localparam int WAYS      = DDT_WAYS,
    localparam int IDX_W     = (SETS > 1) ? $clog2(SETS) : 1,
    localparam int SUB_W     = (SUBTABLES > 1) ? $clog2(SUBTABLES) : 1,
    localparam int WAY_W     = (WAYS > 1) ? $clog2(WAYS) : 1,
    localparam int SLOT_W    = (STASH > 1) ? $clog2(STASH) : 1,
    localparam int COUNT_W   = $clog2(STASH + 1),
    localparam int ENTRY_W   = 4 + NUM_PORTS + STAMP_W + MAC_W + SEQ_W
) (
    input  logic                                               i_clk,
    input  logic                                               i_rst_n,
    input  logic     [          7:0]                           i_cfg_forget,
    // operation in compare and the rows it read
    input  mac_t                                               i_p3_sa,
    input  seq_t                                               i_p3_seq,
    input  stamp_t                                             i_p3_tick,
    input  logic     [SUBTABLES-1:0][  IDX_W-1:0]              i_p3_idx,
    input  logic     [SUBTABLES-1:0][   WAYS-1:0][ENTRY_W-1:0] i_p3_rows,
    // operation one slot older, in update
    input  logic                                               i_p5_valid,
    input  op_kind_t                                           i_p5_kind,
    input  mac_t                                               i_p5_sa,
    input  seq_t                                               i_p5_seq,
    input  logic     [SUBTABLES-1:0][  IDX_W-1:0]              i_p5_idx,
    // row writes two and three slots older
    input  logic                                               i_p7_valid,
    input  logic     [SUBTABLES-1:0]                           i_p7_enable,
    input  logic     [SUBTABLES-1:0][  IDX_W-1:0]              i_p7_idx,
    input  logic     [SUBTABLES-1:0][   WAYS-1:0][ENTRY_W-1:0] i_p7_rows,
    input  logic                                               i_p9_valid,
    input  logic     [SUBTABLES-1:0]                           i_p9_enable,
    input  logic     [SUBTABLES-1:0][  IDX_W-1:0]              i_p9_idx,
    input  logic     [SUBTABLES-1:0][   WAYS-1:0][ENTRY_W-1:0] i_p9_rows,
    // stash
    input  logic     [    STASH-1:0][ENTRY_W-1:0]              i_stash_entries,
    input  logic     [  COUNT_W-1:0]                           i_stash_count,
    // operation in verdict
    input  logic                                               i_p4_valid,
    input  op_kind_t                                           i_p4_kind,
    input  logic     [NUM_PORTS-1:0]                           i_p4_dest,
    // change of the operation one slot older, now in commit
    input  logic                                               i_p6_valid,
    input  logic                                               i_p6_keyed,
    input  logic                                               i_p6_in_stash,
    input  logic                                               i_p6_live,
    input  logic     [    SUB_W-1:0]                           i_p6_sub,
    input  logic     [    WAY_W-1:0]                           i_p6_way,
    input  logic     [   SLOT_W-1:0]                           i_p6_slot,
    input  logic                                               i_p6_shift,
    input  logic     [   SLOT_W-1:0]                           i_p6_shift_from,
    input  logic                                               i_p6_own,
    input  logic     [NUM_PORTS-1:0]                           i_p6_sent,
    input  logic     [NUM_PORTS-1:0]                           i_p6_kept,
    input  logic                                               i_p6_write_valid,
    input  logic     [SUBTABLES-1:0]                           i_p6_write_enable,
    input  logic     [SUBTABLES-1:0][   WAYS-1:0][ENTRY_W-1:0] i_p6_rows,
    // verdict, one cycle later
    output logic     [SUBTABLES-1:0][   WAYS-1:0][ENTRY_W-1:0] o_p5_rows,
    output logic                                               o_p5_hit,
    output logic                                               o_p5_in_stash,
    output logic     [    SUB_W-1:0]                           o_p5_sub,
    output logic     [    WAY_W-1:0]                           o_p5_way,
    output logic     [   SLOT_W-1:0]                           o_p5_slot,
    output logic                                               o_p5_own,
    output logic                                               o_p5_dup,
    output logic     [NUM_PORTS-1:0]                           o_p5_dest
);

  localparam int USED_W = $clog2(WAYS + 1);

  typedef logic [NUM_PORTS-1:0] mask_t;

  // Must match the entry layout in kf_ddt, whose rows pass through here
  typedef struct packed {
    logic valid;
    logic own;
    logic [1:0] arrived;
    mask_t sent;
    stamp_t stamp;
    mac_t sa;
    seq_t seq;
  } entry_t;

  typedef entry_t [WAYS-1:0] row_t;
  typedef row_t [SUBTABLES-1:0] rows_t;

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

  rows_t p3_rows;
  rows_t p7_rows;
  rows_t p9_rows;
  rows_t p6_rows;
  entry_t [STASH-1:0] stash_view;

  assign p3_rows = i_p3_rows;
  assign p7_rows = i_p7_rows;
  assign p9_rows = i_p9_rows;
  assign p6_rows = i_p6_rows;
  assign stash_view = i_stash_entries;

  // Stage registers
  rows_t p4_rows_r;
  rows_t p4_rows_nxt;
  logic [SUBTABLES*WAYS-1:0] p4_match_r;
  logic [SUBTABLES*WAYS-1:0] p4_match_nxt;
  logic [SUBTABLES*WAYS-1:0] p4_live_r;
  logic [SUBTABLES*WAYS-1:0] p4_live_nxt;
  logic [STASH-1:0] p4_stash_match_r;
  logic [STASH-1:0] p4_stash_match_nxt;
  logic p4_same_key_r;
  logic p4_same_key_nxt;
  logic [SUBTABLES-1:0] p4_same_idx_r;
  logic [SUBTABLES-1:0] p4_same_idx_nxt;
  rows_t p5_rows_r;
  rows_t p5_rows_nxt;
  verdict_t p5_verdict_r;
  verdict_t p5_verdict_nxt;

  // Compare stage (p3): forward the rows written after our read, all of
  // them from registers, and match every way and stash entry against the key.
  // The operation one slot older is still forming its entry, so it is
  // applied in p4 instead.

  rows_t rows_fwd;

  always_comb begin
    // younger write last
    rows_fwd = p3_rows;
    for (int t = 0; t < SUBTABLES; t++) begin
      if (i_p9_valid && i_p9_enable[t] && (i_p9_idx[t] == i_p3_idx[t])) begin
        rows_fwd[t] = p9_rows[t];
      end
      if (i_p7_valid && i_p7_enable[t] && (i_p7_idx[t] == i_p3_idx[t])) begin
        rows_fwd[t] = p7_rows[t];
      end
    end
    p4_rows_nxt = rows_fwd;

    for (int t = 0; t < SUBTABLES; t++) begin
      for (int w = 0; w < WAYS; w++) begin
        p4_live_nxt[t*WAYS+w] =
            is_live(rows_fwd[t][w].valid, rows_fwd[t][w].stamp, i_p3_tick, i_cfg_forget);
        p4_match_nxt[t*WAYS+w] = p4_live_nxt[t*WAYS+w] && (rows_fwd[t][w].sa == i_p3_sa) &&
            (rows_fwd[t][w].seq == i_p3_seq);
      end
    end
    for (int i = 0; i < STASH; i++) begin
      p4_stash_match_nxt[i] = (i < 32'(i_stash_count)) &&
          is_live(stash_view[i].valid, stash_view[i].stamp, i_p3_tick, i_cfg_forget) &&
          (stash_view[i].sa == i_p3_sa) && (stash_view[i].seq == i_p3_seq);
    end

    p4_same_key_nxt = i_p5_valid && (i_p5_kind != OP_SWEEP) && (i_p5_sa == i_p3_sa) &&
        (i_p5_seq == i_p3_seq);
    for (int t = 0; t < SUBTABLES; t++) begin
      p4_same_idx_nxt[t] = (i_p5_idx[t] == i_p3_idx[t]);
    end
  end

  // Verdict stage (p4): apply the change of the operation in p6, pick the
  // hit, form the result and choose the insert place for a miss.

  logic [SUBTABLES*WAYS-1:0] live_now;
  logic [SUBTABLES*WAYS-1:0] match_now;
  logic [STASH-1:0] stash_match_now;
  logic [SUBTABLES*WAYS+STASH-1:0] match;
  logic [SUBTABLES-1:0] row_taken;
  logic older_keyed;
  logic older_live;
  logic [USED_W-1:0] used;
  logic [USED_W-1:0] best_used;
  logic way_found;
  logic hit_own;
  mask_t hit_sent;

  always_comb begin
    older_keyed = i_p6_valid && i_p6_keyed;
    older_live  = i_p6_live;

    // rows the older operation writes replace ours
    p5_rows_nxt = p4_rows_r;
    for (int t = 0; t < SUBTABLES; t++) begin
      row_taken[t] = i_p6_write_valid && i_p6_write_enable[t] && p4_same_idx_r[t];
      if (row_taken[t]) begin
        p5_rows_nxt[t] = p6_rows[t];
      end
    end

    // Only the way that operation wrote can change liveness. A sweep clears
    // ways that are already dead.
    live_now  = p4_live_r;
    match_now = p4_match_r;
    if (older_keyed && !i_p6_in_stash && row_taken[i_p6_sub]) begin
      live_now[32'(i_p6_sub)*WAYS+32'(i_p6_way)] = older_live;
    end

    // stash entries above a removed one moved down by one
    stash_match_now = p4_stash_match_r;
    if (i_p6_valid && i_p6_shift) begin
      for (int i = 0; i < STASH; i++) begin
        if (i >= 32'(i_p6_shift_from)) begin
          stash_match_now[i] = (i < STASH - 1) ? p4_stash_match_r[(i+1)%STASH] : 1'b0;
        end
      end
    end

    // The same key as the older operation can only meet the entry it left
    match = {stash_match_now, match_now};
    if (older_keyed && p4_same_key_r) begin
      match = '0;
      if (older_live && i_p6_in_stash) begin
        match[SUBTABLES*WAYS+32'(i_p6_slot)] = 1'b1;
      end else if (older_live) begin
        match[32'(i_p6_sub)*WAYS+32'(i_p6_way)] = 1'b1;
      end
    end

    p5_verdict_nxt = '0;
    hit_own = 1'b0;
    hit_sent = '0;
    used = '0;
    way_found = 1'b0;

    // first hit, sets before the stash
    for (int t = 0; t < SUBTABLES; t++) begin
      for (int w = 0; w < WAYS; w++) begin
        if (match[t*WAYS+w] && !p5_verdict_nxt.hit) begin
          p5_verdict_nxt.hit = 1'b1;
          p5_verdict_nxt.sub = SUB_W'(t);
          p5_verdict_nxt.way = WAY_W'(w);
          hit_own = p4_rows_r[t][w].own;
          hit_sent = p4_rows_r[t][w].sent;
        end
      end
    end
    for (int i = 0; i < STASH; i++) begin
      if (match[SUBTABLES*WAYS+i] && !p5_verdict_nxt.hit) begin
        p5_verdict_nxt.hit = 1'b1;
        p5_verdict_nxt.in_stash = 1'b1;
        p5_verdict_nxt.slot = SLOT_W'(i);
        hit_own = stash_view[i].own;
        hit_sent = stash_view[i].sent;
      end
    end
    if (older_keyed && p4_same_key_r) begin
      hit_own  = i_p6_own;
      hit_sent = i_p6_sent | i_p6_kept;
    end

    // result
    if (p5_verdict_nxt.hit && hit_own) begin
      p5_verdict_nxt.own  = 1'b1;
      p5_verdict_nxt.dest = '0;
    end else if (p5_verdict_nxt.hit) begin
      p5_verdict_nxt.dup  = 1'b1;
      p5_verdict_nxt.dest = i_p4_dest & ~hit_sent;
    end else begin
      p5_verdict_nxt.dest = i_p4_dest;
    end

    // emptiest candidate set, lowest sub-table on a tie, else the stash
    best_used = USED_W'(WAYS);
    if (!p5_verdict_nxt.hit) begin
      p5_verdict_nxt.in_stash = 1'b1;
      for (int t = 0; t < SUBTABLES; t++) begin
        used = '0;
        for (int w = 0; w < WAYS; w++) begin
          used = used + USED_W'(live_now[t*WAYS+w]);
        end
        if (used < best_used) begin
          best_used = used;
          p5_verdict_nxt.in_stash = 1'b0;
          p5_verdict_nxt.sub = SUB_W'(t);
          way_found = 1'b0;
          for (int w = 0; w < WAYS; w++) begin
            if (!way_found && !live_now[t*WAYS+w]) begin
              way_found = 1'b1;
              p5_verdict_nxt.way = WAY_W'(w);
            end
          end
        end
      end
    end

    // the sweep clears expired ways in all four rows
    if (i_p4_kind == OP_SWEEP) begin
      p5_verdict_nxt = '0;
      for (int t = 0; t < SUBTABLES; t++) begin
        for (int w = 0; w < WAYS; w++) begin
          if (!live_now[t*WAYS+w]) begin
            p5_rows_nxt[t][w].valid = 1'b0;
          end
        end
      end
    end
  end

  // Registers need no reset, the valid bits of the operations guard them

  always_ff @(posedge i_clk) begin
    p4_rows_r <= p4_rows_nxt;
    p4_match_r <= p4_match_nxt;
    p4_live_r <= p4_live_nxt;
    p4_stash_match_r <= p4_stash_match_nxt;
    p4_same_key_r <= p4_same_key_nxt;
    p4_same_idx_r <= p4_same_idx_nxt;
    p5_rows_r <= p5_rows_nxt;
    p5_verdict_r <= p5_verdict_nxt;
  end

  // Outputs

  assign o_p5_rows = p5_rows_r;
  assign o_p5_hit = p5_verdict_r.hit;
  assign o_p5_in_stash = p5_verdict_r.in_stash;
  assign o_p5_sub = p5_verdict_r.sub;
  assign o_p5_way = p5_verdict_r.way;
  assign o_p5_slot = p5_verdict_r.slot;
  assign o_p5_own = p5_verdict_r.own;
  assign o_p5_dup = p5_verdict_r.dup;
  assign o_p5_dest = p5_verdict_r.dest;

`ifndef SYNTHESIS
  initial begin
    assert ($bits(entry_t) == ENTRY_W)
    else $fatal(1, "kf_ddt_match: entry width differs from ENTRY_W");
  end

  a_one_live_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_p4_valid && (i_p4_kind != OP_SWEEP)) |-> $onehot0(
      match
  ));
`endif

endmodule
