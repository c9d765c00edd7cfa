// Free engine, walks freed chains back onto the bank free lists
//
// Frames to free wait in a FIFO, and frames freed by a flush in a second one.
// Up to NUM_WALKS of them are walked at once, so the engine can return one cell
// per cycle although each link read takes LINK_LAT cycles. Every step of a walk,
// the last cell included, passes the same LINK_LAT stages, so at most one cell
// reaches the free lists per cycle. The pool credit follows the last cell of a
// frame.
module kf_buf_free_eng
  import kf_tm_pkg::*;
#(
    parameter  int FREE_DEPTH  = 16,
    parameter  int FLUSH_DEPTH = 4,
    parameter  int NUM_WALKS   = 4,
    parameter  int FLUSH_WALKS = 2,
    parameter  int LINK_LAT    = 3,
    localparam int FREE_CNT_W  = $clog2(FREE_DEPTH + 1),
    localparam int FLUSH_CNT_W = $clog2(FLUSH_DEPTH + 1),
    localparam int WALK_W      = (NUM_WALKS > 1) ? $clog2(NUM_WALKS) : 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Frames whose count reached zero, by a flushed release or otherwise
    input  logic                        i_free_valid,
    input  logic                        i_free_flush,
    input  cell_t                       i_free_cell,
    input  rc_entry_t                   i_free_entry,
    output logic      [ FREE_CNT_W-1:0] o_free_count,
    output logic      [FLUSH_CNT_W-1:0] o_flush_count,

    // Link reads
    output logic  o_link_req,
    output cell_t o_link_cell,
    input  logic  i_link_gnt,
    input  logic  i_link_rsp,
    input  cell_t i_link_data,

    // Cells back to the free lists
    output logic  o_push,
    output cell_t o_push_cell,

    output logic        o_credit_valid,
    output frame_acct_t o_credit
);

  typedef struct packed {
    cell_t     cell_id;
    rc_entry_t entry;
  } frame_t;

  typedef struct packed {
    logic              last;
    logic [WALK_W-1:0] walk;
  } step_t;

  // Frame FIFOs
  frame_t                      queue_head;
  logic                        queue_empty;
  logic                        queue_full;
  logic                        queue_pop;
  frame_t                      flush_head;
  logic                        flush_empty;
  logic                        flush_full;
  logic                        flush_pop;
  frame_t                      load_frame;
  logic                        flush_walk_room;

  // Walks
  logic        [NUM_WALKS-1:0] busy_r;
  logic        [NUM_WALKS-1:0] busy_nxt;
  logic        [NUM_WALKS-1:0] wait_r;
  logic        [NUM_WALKS-1:0] wait_nxt;
  logic        [NUM_WALKS-1:0] flush_r;
  logic        [NUM_WALKS-1:0] flush_nxt;
  cell_t       [NUM_WALKS-1:0] cur_r;
  cell_t       [NUM_WALKS-1:0] cur_nxt;
  cells_t      [NUM_WALKS-1:0] left_r;
  cells_t      [NUM_WALKS-1:0] left_nxt;
  frame_acct_t [NUM_WALKS-1:0] acct_r;
  frame_acct_t [NUM_WALKS-1:0] acct_nxt;
  logic        [   WALK_W-1:0] load_walk;
  logic                        load_any;

  // Step issue
  logic        [NUM_WALKS-1:0] ready;
  logic        [NUM_WALKS-1:0] rr_grant;
  logic        [   WALK_W-1:0] rr_index;
  logic                        rr_valid;
  logic                        hold_r;
  logic                        hold_nxt;
  logic        [   WALK_W-1:0] hold_walk_r;
  logic        [   WALK_W-1:0] hold_walk_nxt;
  logic        [NUM_WALKS-1:0] hold_mask_r;
  logic        [NUM_WALKS-1:0] hold_mask_nxt;
  logic        [   WALK_W-1:0] pick;
  logic        [NUM_WALKS-1:0] pick_mask;
  logic                        pick_valid;
  logic                        pick_link;
  logic                        issue;

  // Step pipe, matched to the link read latency
  logic        [ LINK_LAT-1:0] step_valid_r;
  logic        [ LINK_LAT-1:0] step_valid_nxt;
  step_t       [ LINK_LAT-1:0] step_r;
  step_t       [ LINK_LAT-1:0] step_nxt;
  logic                        done_valid;
  step_t                       done;

  logic                        credit_valid_r;
  logic                        credit_valid_nxt;
  frame_acct_t                 credit_r;
  frame_acct_t                 credit_nxt;

  kf_fifo #(
      .WIDTH($bits(frame_t)),
      .DEPTH(FREE_DEPTH)
  ) u_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_free_valid && !i_free_flush),
      .i_data ({i_free_cell, i_free_entry}),
      .i_pop  (queue_pop),
      .o_data (queue_head),
      .o_empty(queue_empty),
      .o_full (queue_full),
      .o_count(o_free_count)
  );

  kf_fifo #(
      .WIDTH($bits(frame_t)),
      .DEPTH(FLUSH_DEPTH)
  ) u_flush_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_free_valid && i_free_flush),
      .i_data ({i_free_cell, i_free_entry}),
      .i_pop  (flush_pop),
      .o_data (flush_head),
      .o_empty(flush_empty),
      .o_full (flush_full),
      .o_count(o_flush_count)
  );

  // Load a queue head into the lowest idle walk. Flushed frames go only when
  // no other frame waits, and into at most FLUSH_WALKS walks, so their long
  // chains never hold every walk while sent frames wait.
  always_comb begin
    load_walk = '0;
    load_any  = 1'b0;
    for (int w = NUM_WALKS - 1; w >= 0; w--) begin
      if (!busy_r[w]) begin
        load_walk = WALK_W'(w);
        load_any  = 1'b1;
      end
    end
    flush_walk_room = $countones(busy_r & flush_r) < FLUSH_WALKS;
    queue_pop = load_any && !queue_empty;
    flush_pop = load_any && queue_empty && !flush_empty && flush_walk_room;
    load_frame = queue_pop ? queue_head : flush_head;
  end

  // Pick a step. A link read that was not granted is held until it is. The
  // round robin moves on at a fresh pick, granted or not, because a link read
  // is rarely granted in the cycle of its pick, and a walk of one cell would
  // otherwise wait for every chain walked beside it. Walks of sent frames step
  // ahead of flushed walks, which take only the cycles they leave, so a flush
  // holds a sent chain back by at most the flushed link read in progress.
  assign ready = busy_r & ~wait_r;

  kf_buf_rr #(
      .WIDTH(NUM_WALKS)
  ) u_step_rr (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_req   (ready),
      .i_first (~flush_r),
      .i_update(!hold_r),
      .o_grant (rr_grant),
      .o_index (rr_index),
      .o_valid (rr_valid)
  );

  always_comb begin
    pick          = hold_r ? hold_walk_r : rr_index;
    pick_mask     = hold_r ? hold_mask_r : rr_grant;
    pick_valid    = hold_r || rr_valid;
    pick_link     = pick_valid && (left_r[pick] > cells_t'(1));
    issue         = pick_valid && (!pick_link || i_link_gnt);
    hold_nxt      = pick_link && !i_link_gnt;
    hold_walk_nxt = pick;
    hold_mask_nxt = pick_mask;
  end

  assign o_link_req  = pick_link;
  assign o_link_cell = cur_r[pick];

  always_comb begin
    step_valid_nxt   = {step_valid_r[LINK_LAT-2:0], issue};
    step_nxt[0].last = !pick_link;
    step_nxt[0].walk = pick;
    for (int s = 1; s < LINK_LAT; s++) begin
      step_nxt[s] = step_r[s-1];
    end
    done_valid = step_valid_r[LINK_LAT-1];
    done       = step_r[LINK_LAT-1];
  end

  // Walk state
  always_comb begin
    busy_nxt         = busy_r;
    wait_nxt         = wait_r;
    flush_nxt        = flush_r;
    cur_nxt          = cur_r;
    left_nxt         = left_r;
    acct_nxt         = acct_r;
    credit_valid_nxt = 1'b0;
    credit_nxt       = credit_r;

    if (queue_pop || flush_pop) begin
      busy_nxt[load_walk]  = 1'b1;
      wait_nxt[load_walk]  = 1'b0;
      flush_nxt[load_walk] = flush_pop;
      cur_nxt[load_walk]   = load_frame.cell_id;
      left_nxt[load_walk]  = load_frame.entry.cells;
      acct_nxt[load_walk]  = load_frame.entry.acct;
    end

    if (issue) begin
      wait_nxt = wait_nxt | pick_mask;
    end

    if (done_valid) begin
      wait_nxt[done.walk] = 1'b0;
      if (done.last) begin
        busy_nxt[done.walk] = 1'b0;
        credit_valid_nxt    = 1'b1;
        credit_nxt          = acct_r[done.walk];
      end else begin
        cur_nxt[done.walk]  = i_link_data;
        left_nxt[done.walk] = left_r[done.walk] - cells_t'(1);
      end
    end
  end

  assign o_push      = done_valid;
  assign o_push_cell = cur_r[done.walk];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r         <= '0;
      wait_r         <= '0;
      flush_r        <= '0;
      hold_r         <= 1'b0;
      credit_valid_r <= 1'b0;
      step_valid_r   <= '0;
    end else begin
      busy_r         <= busy_nxt;
      wait_r         <= wait_nxt;
      flush_r        <= flush_nxt;
      hold_r         <= hold_nxt;
      credit_valid_r <= credit_valid_nxt;
      step_valid_r   <= step_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    cur_r       <= cur_nxt;
    left_r      <= left_nxt;
    acct_r      <= acct_nxt;
    hold_walk_r <= hold_walk_nxt;
    hold_mask_r <= hold_mask_nxt;
    credit_r    <= credit_nxt;
    step_r      <= step_nxt;
  end

  assign o_credit_valid = credit_valid_r;
  assign o_credit       = credit_r;

`ifndef SYNTHESIS
  a_queue_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (i_free_valid && !i_free_flush) |-> !queue_full);
  a_flush_queue_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (i_free_valid && i_free_flush) |-> !flush_full);
  a_flush_walks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(
      busy_r & flush_r
  ) <= FLUSH_WALKS);
  a_free_has_cells :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_free_valid |->
                   (i_free_entry.cells != '0));
  a_link_answer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (done_valid && !done.last) |->
                   i_link_rsp);
  a_link_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_link_req && !i_link_gnt) |=>
                   (o_link_req && $stable(
      o_link_cell
  )));
  a_step_walk_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) done_valid |-> (busy_r[done.walk] &&
                   wait_r[done.walk]));
  a_load_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (queue_pop || flush_pop) |->
                   !(done_valid && (done.walk == load_walk)));
`endif

endmodule
