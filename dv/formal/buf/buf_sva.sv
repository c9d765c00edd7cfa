// Cell ownership and reference count checks, bound into the buffer manager
//
// The checker mirrors the formal harness. It keeps every cell free or held,
// and every frame in a slot of its own from its first cell to its credit,
// since a head cell can start a new frame before the old frame is credited.
/* verilator lint_off DECLFILENAME */
// The bind file is named after its unit, like the formal harness next to it
/* verilator lint_off UNUSEDSIGNAL */
// Slot numbers are ints and the saved grant keeps fields the checks skip
module kf_buf_sva
  import kf_tm_pkg::*;
#(
    /* verilator lint_off VARHIDDEN */
    parameter int NUM_PORTS = kf_tm_pkg::NUM_PORTS,
    parameter int NUM_CELLS = kf_tm_pkg::NUM_CELLS,
    /* verilator lint_on VARHIDDEN */
    // Finish to free pulse, through the finish flop and the count pipeline. A
    // release taken from its request flop frees one cycle sooner.
    parameter int COUNT_LAT = 4
) (
    input logic                        i_clk,
    input logic                        i_rst_n,
    input logic                        i_alloc_valid,
    input alloc_t                      i_alloc,
    input logic        [NUM_PORTS-1:0] o_cell_rsp_valid,
    input cell_rsp_t                   o_cell_rsp,
    input logic                        i_fin_valid,
    input cell_t                       i_fin_cell,
    input rc_entry_t                   i_fin_entry,
    input logic        [NUM_PORTS-1:0] i_rel_valid,
    input logic        [NUM_PORTS-1:0] o_rel_ready,
    input cell_t       [NUM_PORTS-1:0] i_rel_cell,
    input logic        [NUM_PORTS-1:0] i_flush_valid,
    input logic        [NUM_PORTS-1:0] o_flush_ready,
    input cell_t       [NUM_PORTS-1:0] i_flush_cell,
    input logic                        o_credit_valid,
    input frame_acct_t                 o_credit,
    input logic        [     CELL_W:0] o_free_cells,
    input logic                        free_valid,
    input cell_t                       free_cell,
    input rc_entry_t                   free_entry,
    input logic                        fe_push,
    input cell_t                       fe_push_cell
);

  localparam int NUM_SLOTS = NUM_CELLS + 1;

  typedef enum logic [1:0] {
    FRAME_BUILD  = 2'd0,
    FRAME_STORED = 2'd1,
    FRAME_PEND   = 2'd2
  } frame_state_t;

  // Cells
  logic                         held_r         [NUM_CELLS];
  int                           owner_r        [NUM_CELLS];
  int                           free_count_r;

  // Frame slots
  logic                         busy_r         [NUM_SLOTS];
  frame_state_t                 frame_r        [NUM_SLOTS];
  logic         [   PORT_W-1:0] owed_r         [NUM_SLOTS];
  cells_t                       left_r         [NUM_SLOTS];
  rc_entry_t                    entry_r        [NUM_SLOTS];

  logic                         alloc_seen_r;
  alloc_t                       alloc_r;
  logic                         push_r;
  cell_t                        push_cell_r;
  logic         [COUNT_LAT-1:0] zero_valid_r;
  cell_t        [COUNT_LAT-1:0] zero_cell_r;
  logic         [COUNT_LAT-1:0] zero_valid_nxt;
  cell_t        [COUNT_LAT-1:0] zero_cell_nxt;

  // Events of this cycle
  logic                         rsp_ok;
  cell_t                        rsp_cell;
  int                           new_slot;
  int                           fin_slot;
  logic                         rel_take;
  cell_t                        rel_cell;
  int                           rel_slot;
  int                           free_slot;
  int                           push_slot;
  int                           credit_slot;
  logic                         zero_now;
  logic                         zero_rel_now;
  cell_t                        zero_cell;

  function automatic logic in_range(input cell_t cell_id);
    in_range = 32'(cell_id) < NUM_CELLS;
  endfunction

  always_comb begin
    rsp_ok   = (o_cell_rsp_valid != '0) && o_cell_rsp.ok;
    rsp_cell = o_cell_rsp.cell_id;
    new_slot = -1;
    if (rsp_ok && alloc_r.first) begin
      for (int s = NUM_SLOTS - 1; s >= 0; s--) begin
        if (!busy_r[s]) begin
          new_slot = s;
        end
      end
    end

    fin_slot = in_range(i_fin_cell) ? owner_r[i_fin_cell] : 0;

    // Releases of sent and of flushed frames, at most one a cycle
    rel_take = 1'b0;
    rel_cell = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (i_rel_valid[p] && o_rel_ready[p]) begin
        rel_take = 1'b1;
        rel_cell = i_rel_cell[p];
      end
      if (i_flush_valid[p] && o_flush_ready[p]) begin
        rel_take = 1'b1;
        rel_cell = i_flush_cell[p];
      end
    end
    rel_slot  = in_range(rel_cell) ? owner_r[rel_cell] : 0;
    free_slot = in_range(free_cell) ? owner_r[free_cell] : 0;
    push_slot = in_range(fe_push_cell) ? owner_r[fe_push_cell] : 0;

    // Count reaching zero, a release entering one stage later than a finish
    zero_now  = 1'b0;
    zero_cell = '0;
    if (i_fin_valid && (i_fin_entry.count == '0)) begin
      zero_now  = 1'b1;
      zero_cell = i_fin_cell;
    end
    zero_valid_nxt = {zero_valid_r[COUNT_LAT-2:0], zero_now};
    zero_cell_nxt  = {zero_cell_r[COUNT_LAT-2:0], zero_cell};
    zero_rel_now   = rel_take && (owed_r[rel_slot] == PORT_W'(1));
    if (zero_rel_now) begin
      zero_valid_nxt[COUNT_LAT-3] = 1'b1;
      zero_cell_nxt[COUNT_LAT-3]  = rel_cell;
    end

    // The credited frame, searched only when a credit comes
    credit_slot = -1;
    if (o_credit_valid) begin
      for (int s = NUM_SLOTS - 1; s >= 0; s--) begin
        if (busy_r[s] && (frame_r[s] == FRAME_PEND) && (left_r[s] == '0) &&
            (entry_r[s].acct == o_credit)) begin
          credit_slot = s;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < NUM_CELLS; c++) begin
        held_r[c] <= 1'b0;
      end
      for (int s = 0; s < NUM_SLOTS; s++) begin
        busy_r[s] <= 1'b0;
      end
      free_count_r <= NUM_CELLS;
      alloc_seen_r <= 1'b0;
      push_r       <= 1'b0;
      zero_valid_r <= '0;
    end else begin
      alloc_seen_r <= i_alloc_valid;
      push_r       <= fe_push;
      zero_valid_r <= zero_valid_nxt;
      free_count_r <= free_count_r - int'(rsp_ok) + int'(fe_push);

      // Cell handed out
      if (rsp_ok && in_range(rsp_cell)) begin
        held_r[rsp_cell] <= 1'b1;
        if (alloc_r.first) begin
          if (new_slot >= 0) begin
            owner_r[rsp_cell] <= new_slot;
            busy_r[new_slot]  <= 1'b1;
            frame_r[new_slot] <= FRAME_BUILD;
          end
        end else if (in_range(alloc_r.prev)) begin
          owner_r[rsp_cell] <= owner_r[alloc_r.prev];
        end
      end

      // Finish
      if (i_fin_valid) begin
        frame_r[fin_slot] <= FRAME_STORED;
        owed_r[fin_slot]  <= i_fin_entry.count;
        left_r[fin_slot]  <= i_fin_entry.cells;
        entry_r[fin_slot] <= i_fin_entry;
      end

      // Release
      if (rel_take) begin
        owed_r[rel_slot] <= owed_r[rel_slot] - PORT_W'(1);
      end

      // Count reached zero
      if (free_valid) begin
        frame_r[free_slot] <= FRAME_PEND;
      end

      // Cell back on its free list
      if (fe_push && in_range(fe_push_cell)) begin
        held_r[fe_push_cell] <= 1'b0;
        left_r[push_slot]    <= left_r[push_slot] - cells_t'(1);
      end

      // Credit ends the frame
      if (credit_slot >= 0) begin
        busy_r[credit_slot] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    alloc_r     <= i_alloc;
    push_cell_r <= fe_push_cell;
    zero_cell_r <= zero_cell_nxt;
  end

  // Cell conservation
  a_alloc_answer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_alloc_valid |=> ((o_cell_rsp_valid == (NUM_PORTS'(1) << alloc_r.port)) &&
                                      (o_cell_rsp.ok == (alloc_r.pool != POOL_NONE))));
  a_alloc_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !i_alloc_valid |=> (o_cell_rsp_valid == '0));
  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rsp_ok |-> (in_range(
      rsp_cell
  ) && !held_r[rsp_cell] && !(push_r && (push_cell_r == rsp_cell))));
  a_push_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fe_push |-> (in_range(
      fe_push_cell
  ) && held_r[fe_push_cell] && (frame_r[push_slot] == FRAME_PEND)));
  a_free_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   int'(o_free_cells) ==
                   free_count_r - int'(alloc_seen_r && (alloc_r.pool != POOL_NONE)));

  // Reference counts
  a_zero_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(zero_valid_r[COUNT_LAT-4] && zero_rel_now));
  a_free_when_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) free_valid == zero_valid_r[COUNT_LAT-1]);
  a_free_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   free_valid |-> ((free_cell == zero_cell_r[COUNT_LAT-1]) &&
                                   (free_entry.cells == entry_r[free_slot].cells) &&
                                   (free_entry.acct == entry_r[free_slot].acct)));
  a_credit_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_credit_valid |-> (credit_slot >= 0));

  // Callers keep to their side
  a_new_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (rsp_ok && alloc_r.first) |-> (new_slot >= 0));
  a_finish_built :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fin_valid |-> (in_range(
      i_fin_cell
  ) && held_r[i_fin_cell] && (frame_r[fin_slot] == FRAME_BUILD)));
  a_one_release :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(
      {i_rel_valid & o_rel_ready, i_flush_valid & o_flush_ready}
  ) <= 1);
  a_release_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rel_take |-> (in_range(
      rel_cell
  ) && (frame_r[rel_slot] == FRAME_STORED) && (owed_r[rel_slot] != '0)));

endmodule

bind kf_buf_mgr kf_buf_sva #(
    .NUM_PORTS(NUM_PORTS),
    .NUM_CELLS(NUM_CELLS)
) u_buf_sva (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_alloc_valid   (i_alloc_valid),
    .i_alloc         (i_alloc),
    .o_cell_rsp_valid(o_cell_rsp_valid),
    .o_cell_rsp      (o_cell_rsp),
    .i_fin_valid     (i_fin_valid),
    .i_fin_cell      (i_fin_cell),
    .i_fin_entry     (i_fin_entry),
    .i_rel_valid     (rel_pend),
    .o_rel_ready     (rel_taken),
    .i_rel_cell      (rel_pend_cell),
    .i_flush_valid   (flush_pend),
    .o_flush_ready   (flush_taken),
    .i_flush_cell    (flush_pend_cell),
    .o_credit_valid  (o_credit_valid),
    .o_credit        (o_credit),
    .o_free_cells    (o_free_cells),
    .free_valid      (free_valid),
    .free_cell       (free_cell),
    .free_entry      (free_entry),
    .fe_push         (fe_push),
    .fe_push_cell    (fe_push_cell)
);
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on DECLFILENAME */
