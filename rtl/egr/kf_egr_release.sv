// Egress releases. A sent frame is released when the response to its last
// word has arrived, through a FIFO whose slots the reader reserves when it
// reads that word, so a release never waits for room here. A frame that the
// reader flushed goes to a small FIFO of its own and on to the buffer
// manager's flush channel, so it never holds the pending slot or a sent
// release.
module kf_egr_release
  import kf_tm_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Reads that reserve a release slot, and the pending frame they belong to
    input  logic  i_last_read,
    input  logic  i_early1_read,
    input  logic  i_pend_to_act,
    input  logic  i_two_words,
    input  cell_t i_pend_cell,
    output logic  o_rel_room,

    // Word responses with the tags of their reads
    input logic  i_rd_rsp,
    input logic  i_rsp_last,
    input logic  i_rsp_early1,
    input cell_t i_rsp_head,

    // Frame flushed from the pending slot
    input  logic  i_flush_push,
    input  cell_t i_flush_cell,
    output logic  o_flush_room,

    // Release of a sent frame
    output logic  o_rel_valid,
    input  logic  i_rel_ready,
    output cell_t o_rel_cell,

    // Release of a flushed frame
    output logic  o_flush_rel_valid,
    input  logic  i_flush_rel_ready,
    output cell_t o_flush_rel_cell
);

  // Releases queue behind long chains in the free engine, which leave one
  // every 33 cycles. The last word of a frame is read only with room for its
  // release, so with nine ports ending long frames together a MAC at the full
  // AXI rate, one 60-byte frame every 21 cycles, fills about seven entries.
  localparam int REL_FIFO_DEPTH = 12;
  localparam int REL_COUNT_W = $clog2(REL_FIFO_DEPTH + 1);
  // The reader takes a frame with TX_EN clear only with room here, so a full
  // FIFO only slows the flush down
  localparam int FLUSH_FIFO_DEPTH = 2;
  localparam int FLUSH_COUNT_W = $clog2(FLUSH_FIFO_DEPTH + 1);

  logic  [  REL_COUNT_W-1:0] last_pending_r;
  logic  [  REL_COUNT_W-1:0] last_pending_nxt;
  logic                      early1_open_r;
  logic                      early1_open_nxt;
  logic                      early1_rsp_r;
  logic                      early1_rsp_nxt;
  logic                      early1_last_r;
  logic                      early1_last_nxt;
  logic                      early1_rsp_now;
  logic                      early1_resolve;
  logic                      early1_push_now;
  logic                      early1_push_rsp;
  logic                      early1_unreserve;
  logic                      rel_valid_r;
  logic                      rel_valid_nxt;
  cell_t                     rel_cell_r;
  cell_t                     rel_cell_nxt;
  logic                      flush_rel_valid_r;
  logic                      flush_rel_valid_nxt;
  cell_t                     flush_rel_cell_r;
  cell_t                     flush_rel_cell_nxt;

  logic                      rel_push;
  cell_t                     rel_push_cell;
  logic                      rel_pop;
  cell_t                     rel_fifo_cell;
  logic                      rel_empty;
  logic                      rel_full;
  logic  [  REL_COUNT_W-1:0] rel_count;
  logic                      flush_pop;
  cell_t                     flush_fifo_cell;
  logic                      flush_empty;
  logic                      flush_full;
  logic  [FLUSH_COUNT_W-1:0] flush_count;

  // Sent releases
  // An early word 1 holds a release slot from its ready until the metadata
  // shows whether the frame has more words. A two-word frame is released with
  // the response of word 1, or at once when that response came first.
  always_comb begin
    early1_rsp_now = i_rd_rsp && i_rsp_early1;
    early1_resolve = i_pend_to_act && (early1_open_r || i_early1_read);
    early1_push_now = early1_resolve && i_two_words && early1_rsp_r;
    early1_push_rsp = early1_rsp_now && ((early1_resolve && i_two_words) || early1_last_r);
    early1_unreserve = early1_resolve && !i_two_words;
    early1_open_nxt = (early1_open_r || i_early1_read) && !i_pend_to_act;
    early1_rsp_nxt = (early1_rsp_r || (early1_rsp_now && early1_open_r)) && !i_pend_to_act;
    early1_last_nxt = (early1_last_r && !early1_rsp_now)
        || (early1_resolve && i_two_words && !early1_rsp_r && !early1_rsp_now);

    rel_push = (i_rd_rsp && i_rsp_last) || early1_push_rsp || early1_push_now;
    rel_push_cell = early1_push_now ? i_pend_cell : i_rsp_head;
    last_pending_nxt = last_pending_r + REL_COUNT_W'(i_last_read)
        + REL_COUNT_W'(i_early1_read) - REL_COUNT_W'(rel_push) - REL_COUNT_W'(early1_unreserve);
    o_rel_room = (int'(rel_count) + int'(last_pending_r)) < REL_FIFO_DEPTH;

    rel_valid_nxt = rel_valid_r;
    rel_cell_nxt = rel_cell_r;
    rel_pop = 1'b0;
    if (!rel_valid_r || i_rel_ready) begin
      rel_valid_nxt = 1'b0;
      if (!rel_empty) begin
        rel_valid_nxt = 1'b1;
        rel_cell_nxt  = rel_fifo_cell;
        rel_pop       = 1'b1;
      end
    end
  end

  kf_fifo #(
      .WIDTH(CELL_W),
      .DEPTH(REL_FIFO_DEPTH)
  ) u_rel_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (rel_push),
      .i_data (rel_push_cell),
      .i_pop  (rel_pop),
      .o_data (rel_fifo_cell),
      .o_empty(rel_empty),
      .o_full (rel_full),
      .o_count(rel_count)
  );

  // Flushed releases
  // The room counts a push of this cycle, because the reader's next take
  // follows from it
  always_comb begin
    o_flush_room = (int'(flush_count) + int'(i_flush_push)) < FLUSH_FIFO_DEPTH;

    flush_rel_valid_nxt = flush_rel_valid_r;
    flush_rel_cell_nxt = flush_rel_cell_r;
    flush_pop = 1'b0;
    if (!flush_rel_valid_r || i_flush_rel_ready) begin
      flush_rel_valid_nxt = 1'b0;
      if (!flush_empty) begin
        flush_rel_valid_nxt = 1'b1;
        flush_rel_cell_nxt  = flush_fifo_cell;
        flush_pop           = 1'b1;
      end
    end
  end

  kf_fifo #(
      .WIDTH(CELL_W),
      .DEPTH(FLUSH_FIFO_DEPTH)
  ) u_flush_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_flush_push),
      .i_data (i_flush_cell),
      .i_pop  (flush_pop),
      .o_data (flush_fifo_cell),
      .o_empty(flush_empty),
      .o_full (flush_full),
      .o_count(flush_count)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_pending_r    <= '0;
      early1_open_r     <= 1'b0;
      early1_rsp_r      <= 1'b0;
      early1_last_r     <= 1'b0;
      rel_valid_r       <= 1'b0;
      rel_cell_r        <= '0;
      flush_rel_valid_r <= 1'b0;
      flush_rel_cell_r  <= '0;
    end else begin
      last_pending_r    <= last_pending_nxt;
      early1_open_r     <= early1_open_nxt;
      early1_rsp_r      <= early1_rsp_nxt;
      early1_last_r     <= early1_last_nxt;
      rel_valid_r       <= rel_valid_nxt;
      rel_cell_r        <= rel_cell_nxt;
      flush_rel_valid_r <= flush_rel_valid_nxt;
      flush_rel_cell_r  <= flush_rel_cell_nxt;
    end
  end

  assign o_rel_valid       = rel_valid_r;
  assign o_rel_cell        = rel_cell_r;
  assign o_flush_rel_valid = flush_rel_valid_r;
  assign o_flush_rel_cell  = flush_rel_cell_r;

`ifndef SYNTHESIS
  a_rel_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_rel_valid && !i_rel_ready) |=> (o_rel_valid && $stable(
      o_rel_cell
  )));
  a_flush_rel_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_flush_rel_valid && !i_flush_rel_ready) |=> (o_flush_rel_valid && $stable(
      o_flush_rel_cell
  )));

  // Room for every reserved release
  a_rel_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rel_push |-> (!rel_full || rel_pop));
  a_last_pending_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (int'(rel_count) + int'(last_pending_r)) <= REL_FIFO_DEPTH);
  a_reserve_with_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_last_read || i_early1_read) |-> o_rel_room);
  a_flush_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_flush_push |-> !flush_full);

  // A sent release follows the response to the frame's last word
  a_release_after_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rel_push |-> ((i_rd_rsp && (i_rsp_last || i_rsp_early1)) || early1_push_now));
  a_release_one_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {i_rd_rsp && i_rsp_last, early1_push_rsp, early1_push_now}
  ));
  a_early1_resolved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(early1_open_r && early1_last_r));
`endif

endmodule
