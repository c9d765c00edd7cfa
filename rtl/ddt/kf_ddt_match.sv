// Compare and verdict stages of the duplicate discard table. The compare
// stage (p3) takes the changes in p7 and p9 in place of the ways they cover,
// matches every way and stash entry against the key and picks the entry that
// hit. The
// verdict stage (p4) applies the change of the operation one slot older,
// which sits in p6 waiting for its commit, then picks the first hit, forms
// the result, chooses where a miss is inserted and which ways a sweep clears.
module kf_ddt_match
  import kf_tm_pkg::*;
  import kf_ddt_pkg::*;
#(
    /* verilator lint_off VARHIDDEN */
    // same name as the package constant it defaults to
    parameter  int  NUM_PORTS = kf_tm_pkg::NUM_PORTS,
    /* verilator lint_on VARHIDDEN */
    parameter  int  SETS      = DDT_SETS,
    parameter  int  STASH     = DDT_STASH,
    // entry layout of kf_ddt
    parameter  type ENTRY_T   = logic,
    localparam int  SUBTABLES = DDT_SUBTABLES,
    localparam int  WAYS      = DDT_WAYS,
    localparam int  IDX_W     = (SETS > 1) ? $clog2(SETS) : 1,
    localparam int  SUB_W     = (SUBTABLES > 1) ? $clog2(SUBTABLES) : 1,
    localparam int  WAY_W     = (WAYS > 1) ? $clog2(WAYS) : 1,
    localparam int  SLOT_W    = (STASH > 1) ? $clog2(STASH) : 1,
    localparam int  COUNT_W   = $clog2(STASH + 1)
) (
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    input  logic     [          7:0]            i_cfg_forget,
    // operation in compare and the rows it read
    input  mac_t                                i_p3_sa,
    input  seq_t                                i_p3_seq,
    input  stamp_t                              i_p3_tick,
    input  logic     [SUBTABLES-1:0][IDX_W-1:0] i_p3_idx,
    input  ENTRY_T   [SUBTABLES-1:0][ WAYS-1:0] i_p3_rows,
    // operation one slot older, in update
    input  logic                                i_p5_valid,
    input  op_kind_t                            i_p5_kind,
    input  mac_t                                i_p5_sa,
    input  seq_t                                i_p5_seq,
    input  logic     [SUBTABLES-1:0][IDX_W-1:0] i_p5_idx,
    // changes two and three slots older
    input  logic                                i_p7_valid,
    input  logic     [    IDX_W-1:0]            i_p7_row,
    input  logic     [SUBTABLES-1:0][ WAYS-1:0] i_p7_ways,
    input  ENTRY_T                              i_p7_entry,
    input  logic                                i_p9_valid,
    input  logic     [    IDX_W-1:0]            i_p9_row,
    input  logic     [SUBTABLES-1:0][ WAYS-1:0] i_p9_ways,
    input  ENTRY_T                              i_p9_entry,
    // stash
    input  ENTRY_T   [    STASH-1:0]            i_stash_entries,
    input  logic     [  COUNT_W-1:0]            i_stash_count,
    // operation in verdict
    input  logic                                i_p4_valid,
    input  op_kind_t                            i_p4_kind,
    input  logic     [NUM_PORTS-1:0]            i_p4_dest,
    // change of the operation one slot older, now in commit
    input  logic                                i_p6_valid,
    input  logic                                i_p6_keyed,
    input  logic                                i_p6_in_stash,
    input  logic                                i_p6_live,
    input  logic     [    WAY_W-1:0]            i_p6_way,
    input  logic     [    SUB_W-1:0]            i_p6_sub,
    input  logic     [   SLOT_W-1:0]            i_p6_slot,
    input  logic                                i_p6_shift,
    input  logic     [   SLOT_W-1:0]            i_p6_shift_from,
    input  logic                                i_p6_write_valid,
    input  logic     [SUBTABLES-1:0][ WAYS-1:0] i_p6_ways,
    input  ENTRY_T                              i_p6_entry,
    input  logic     [NUM_PORTS-1:0]            i_p6_kept,
    // verdict, one cycle later
    output ENTRY_T                              o_p5_base,
    output logic     [SUBTABLES-1:0][ WAYS-1:0] o_p5_clear,
    output logic                                o_p5_hit,
    output logic                                o_p5_in_stash,
    output logic     [    SUB_W-1:0]            o_p5_sub,
    output logic     [    WAY_W-1:0]            o_p5_way,
    output logic     [   SLOT_W-1:0]            o_p5_slot,
    output logic                                o_p5_own,
    output logic                                o_p5_dup,
    output logic     [NUM_PORTS-1:0]            o_p5_dest
);

  localparam int USED_W = $clog2(WAYS + 1);
  localparam int FLAT = SUBTABLES * WAYS;

  typedef logic [NUM_PORTS-1:0] mask_t;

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

  // Stage registers
  ENTRY_T p4_hit_entry_r;
  ENTRY_T p4_hit_entry_nxt;
  logic [FLAT-1:0] p4_match_r;
  logic [FLAT-1:0] p4_match_nxt;
  logic [FLAT-1:0] p4_live_r;
  logic [FLAT-1:0] p4_live_nxt;
  logic [FLAT-1:0] p4_expired_r;
  logic [FLAT-1:0] p4_expired_nxt;
  logic [STASH-1:0] p4_stash_match_r;
  logic [STASH-1:0] p4_stash_match_nxt;
  logic p4_same_key_r;
  logic p4_same_key_nxt;
  logic [SUBTABLES-1:0] p4_same_idx_r;
  logic [SUBTABLES-1:0] p4_same_idx_nxt;
  ENTRY_T p5_base_r;
  ENTRY_T p5_base_nxt;
  logic [SUBTABLES-1:0][WAYS-1:0] p5_clear_r;
  logic [SUBTABLES-1:0][WAYS-1:0] p5_clear_nxt;
  verdict_t p5_verdict_r;
  verdict_t p5_verdict_nxt;

  // Compare stage (p3): take the changes written after our read in place
  // of the ways they cover, all of them from registers, and match every way
  // and stash entry against the key. The two forwarded entries are compared
  // once each and their results picked per way, which keeps the row-wide
  // multiplexers out of the compare. The operation one slot older is still
  // forming its change, so it is applied in p4 instead.

  logic [FLAT-1:0] from_p7;
  logic [FLAT-1:0] from_p9;
  logic [FLAT-1:0] from_ram;
  logic [FLAT-1:0] ram_live;
  logic [FLAT-1:0] ram_match;
  logic p7_live;
  logic p7_match;
  logic p9_live;
  logic p9_match;

  always_comb begin
    p7_live  = is_live(i_p7_entry.valid, i_p7_entry.stamp, i_p3_tick, i_cfg_forget);
    p7_match = p7_live && (i_p7_entry.sa == i_p3_sa) && (i_p7_entry.seq == i_p3_seq);
    p9_live  = is_live(i_p9_entry.valid, i_p9_entry.stamp, i_p3_tick, i_cfg_forget);
    p9_match = p9_live && (i_p9_entry.sa == i_p3_sa) && (i_p9_entry.seq == i_p3_seq);

    // younger change first
    for (int t = 0; t < SUBTABLES; t++) begin
      for (int w = 0; w < WAYS; w++) begin
        from_p7[t*WAYS+w] = i_p7_valid && i_p7_ways[t][w] && (i_p7_row == i_p3_idx[t]);
        from_p9[t*WAYS+w] = !from_p7[t*WAYS+w] && i_p9_valid && i_p9_ways[t][w] &&
            (i_p9_row == i_p3_idx[t]);
        from_ram[t*WAYS+w] = !from_p7[t*WAYS+w] && !from_p9[t*WAYS+w];
      end
    end

    // A key has at most one live entry, so the hit entry is an AND-OR
    p4_hit_entry_nxt = '0;
    for (int t = 0; t < SUBTABLES; t++) begin
      for (int w = 0; w < WAYS; w++) begin
        ram_live[t*WAYS+w] =
            is_live(i_p3_rows[t][w].valid, i_p3_rows[t][w].stamp, i_p3_tick, i_cfg_forget);
        ram_match[t*WAYS+w] = ram_live[t*WAYS+w] && (i_p3_rows[t][w].sa == i_p3_sa) &&
            (i_p3_rows[t][w].seq == i_p3_seq);
        if (from_p7[t*WAYS+w]) begin
          p4_live_nxt[t*WAYS+w] = p7_live;
          p4_match_nxt[t*WAYS+w] = p7_match;
          p4_expired_nxt[t*WAYS+w] = i_p7_entry.valid && !p7_live;
        end else if (from_p9[t*WAYS+w]) begin
          p4_live_nxt[t*WAYS+w] = p9_live;
          p4_match_nxt[t*WAYS+w] = p9_match;
          p4_expired_nxt[t*WAYS+w] = i_p9_entry.valid && !p9_live;
        end else begin
          p4_live_nxt[t*WAYS+w] = ram_live[t*WAYS+w];
          p4_match_nxt[t*WAYS+w] = ram_match[t*WAYS+w];
          p4_expired_nxt[t*WAYS+w] = i_p3_rows[t][w].valid && !ram_live[t*WAYS+w];
        end
        if (from_ram[t*WAYS+w] && ram_match[t*WAYS+w]) begin
          p4_hit_entry_nxt = p4_hit_entry_nxt | i_p3_rows[t][w];
        end
      end
    end
    if (p7_match && (from_p7 != '0)) begin
      p4_hit_entry_nxt = p4_hit_entry_nxt | i_p7_entry;
    end
    if (p9_match && (from_p9 != '0)) begin
      p4_hit_entry_nxt = p4_hit_entry_nxt | i_p9_entry;
    end

    for (int i = 0; i < STASH; i++) begin
      p4_stash_match_nxt[i] = (i < 32'(i_stash_count)) &&
          is_live(i_stash_entries[i].valid, i_stash_entries[i].stamp, i_p3_tick, i_cfg_forget) &&
          (i_stash_entries[i].sa == i_p3_sa) && (i_stash_entries[i].seq == i_p3_seq);
    end

    p4_same_key_nxt = i_p5_valid && (i_p5_kind != OP_SWEEP) && (i_p5_sa == i_p3_sa) &&
        (i_p5_seq == i_p3_seq);
    for (int t = 0; t < SUBTABLES; t++) begin
      p4_same_idx_nxt[t] = (i_p5_idx[t] == i_p3_idx[t]);
    end
  end

  // Verdict stage (p4): apply the change of the operation in p6, pick the
  // hit, form the result, choose the insert place for a miss and the ways a
  // sweep clears.

  logic [FLAT-1:0] live_now;
  logic [FLAT-1:0] match_now;
  logic [FLAT-1:0] expired_now;
  logic [STASH-1:0] stash_match_now;
  logic [FLAT+STASH-1:0] match;
  logic older_keyed;
  logic older_same_key;
  logic [USED_W-1:0] used;
  logic [USED_W-1:0] best_used;
  logic way_found;
  ENTRY_T older_entry;
  ENTRY_T stash_hit_entry;

  always_comb begin
    older_keyed = i_p6_valid && i_p6_keyed;
    older_same_key = older_keyed && p4_same_key_r;
    older_entry = i_p6_entry;
    older_entry.sent = i_p6_entry.sent | i_p6_kept;

    // Ways the older operation covers in our rows take its entry. That entry
    // has another key unless the keys are the same, which is handled below.
    live_now = p4_live_r;
    match_now = p4_match_r;
    expired_now = p4_expired_r;
    for (int t = 0; t < SUBTABLES; t++) begin
      for (int w = 0; w < WAYS; w++) begin
        if (i_p6_write_valid && i_p6_ways[t][w] && p4_same_idx_r[t]) begin
          live_now[t*WAYS+w] = i_p6_live;
          match_now[t*WAYS+w] = 1'b0;
          expired_now[t*WAYS+w] = i_p6_entry.valid && !i_p6_live;
        end
      end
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
    if (older_same_key) begin
      match = '0;
      if (i_p6_live && i_p6_in_stash) begin
        match[FLAT+32'(i_p6_slot)] = 1'b1;
      end else if (i_p6_live) begin
        match[32'(i_p6_sub)*WAYS+32'(i_p6_way)] = 1'b1;
      end
    end

    p5_verdict_nxt = '0;
    used = '0;
    way_found = 1'b0;

    // first hit, sets before the stash
    for (int t = 0; t < SUBTABLES; t++) begin
      for (int w = 0; w < WAYS; w++) begin
        if (match[t*WAYS+w] && !p5_verdict_nxt.hit) begin
          p5_verdict_nxt.hit = 1'b1;
          p5_verdict_nxt.sub = SUB_W'(t);
          p5_verdict_nxt.way = WAY_W'(w);
        end
      end
    end
    for (int i = 0; i < STASH; i++) begin
      if (match[FLAT+i] && !p5_verdict_nxt.hit) begin
        p5_verdict_nxt.hit = 1'b1;
        p5_verdict_nxt.in_stash = 1'b1;
        p5_verdict_nxt.slot = SLOT_W'(i);
      end
    end

    // entry to update
    stash_hit_entry = i_stash_entries[p5_verdict_nxt.slot];
    if (older_same_key) begin
      p5_base_nxt = older_entry;
    end else if (p5_verdict_nxt.in_stash) begin
      p5_base_nxt = stash_hit_entry;
    end else begin
      p5_base_nxt = p4_hit_entry_r;
    end

    // result
    if (p5_verdict_nxt.hit && p5_base_nxt.own) begin
      p5_verdict_nxt.own  = 1'b1;
      p5_verdict_nxt.dest = '0;
    end else if (p5_verdict_nxt.hit) begin
      p5_verdict_nxt.dup  = 1'b1;
      p5_verdict_nxt.dest = i_p4_dest & ~p5_base_nxt.sent;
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
    p5_clear_nxt = '0;
    if (i_p4_kind == OP_SWEEP) begin
      p5_verdict_nxt = '0;
      p5_clear_nxt   = expired_now;
    end
  end

  // Registers need no reset, the valid bits of the operations guard them

  always_ff @(posedge i_clk) begin
    p4_hit_entry_r <= p4_hit_entry_nxt;
    p4_match_r <= p4_match_nxt;
    p4_live_r <= p4_live_nxt;
    p4_expired_r <= p4_expired_nxt;
    p4_stash_match_r <= p4_stash_match_nxt;
    p4_same_key_r <= p4_same_key_nxt;
    p4_same_idx_r <= p4_same_idx_nxt;
    p5_base_r <= p5_base_nxt;
    p5_clear_r <= p5_clear_nxt;
    p5_verdict_r <= p5_verdict_nxt;
  end

  // Outputs

  assign o_p5_base = p5_base_r;
  assign o_p5_clear = p5_clear_r;
  assign o_p5_hit = p5_verdict_r.hit;
  assign o_p5_in_stash = p5_verdict_r.in_stash;
  assign o_p5_sub = p5_verdict_r.sub;
  assign o_p5_way = p5_verdict_r.way;
  assign o_p5_slot = p5_verdict_r.slot;
  assign o_p5_own = p5_verdict_r.own;
  assign o_p5_dup = p5_verdict_r.dup;
  assign o_p5_dest = p5_verdict_r.dest;

`ifndef SYNTHESIS
  a_one_live_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_p4_valid && (i_p4_kind != OP_SWEEP)) |-> $onehot0(
      match
  ));
  a_one_way_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_p4_valid && (i_p4_kind != OP_SWEEP)) |-> $onehot0(
      p4_match_r
  ));
`endif

endmodule
