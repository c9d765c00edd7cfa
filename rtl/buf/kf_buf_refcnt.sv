// Reference counts, set at finish and decremented at release
//
// Finishes and releases share one read-modify-write pipeline: take, RAM read,
// RAM output, update. A finish waits one cycle in a flop and then always
// enters, a release of a sent frame waits for a cycle without one, and a
// release of a flushed frame for a cycle without either. The update stage
// forwards the last three writes, which the RAM read could not see, so releases
// of one frame in adjacent cycles each take the count one lower and exactly one
// of them frees the frame. A frame freed by a flushed release goes to the free
// engine's flush queue, which has room of its own.
module kf_buf_refcnt
  import kf_tm_pkg::*;
#(
    /* verilator lint_off VARHIDDEN */
    // Sizes shadow the package defaults so reduced builds can set them
    parameter  int NUM_PORTS   = kf_tm_pkg::NUM_PORTS,
    /* verilator lint_on VARHIDDEN */
    parameter  int BANK_CELLS  = kf_tm_pkg::NUM_CELLS / NUM_BANKS,
    parameter  int FREE_DEPTH  = 16,
    parameter  int FLUSH_DEPTH = 4,
    localparam int FREE_CNT_W  = $clog2(FREE_DEPTH + 1),
    localparam int FLUSH_CNT_W = $clog2(FLUSH_DEPTH + 1),
    localparam int PORT_IDX_W  = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Finish from the frame pipeline
    output logic      o_fin_ready,
    input  logic      i_fin_valid,
    input  cell_t     i_fin_cell,
    input  rc_entry_t i_fin_entry,

    // Releases of sent frames from the egress ports
    input  logic  [NUM_PORTS-1:0] i_rel_valid,
    output logic  [NUM_PORTS-1:0] o_rel_ready,
    input  cell_t [NUM_PORTS-1:0] i_rel_cell,

    // Releases of flushed frames
    input  logic  [NUM_PORTS-1:0] i_flush_valid,
    output logic  [NUM_PORTS-1:0] o_flush_ready,
    input  cell_t [NUM_PORTS-1:0] i_flush_cell,

    // Frames to free, and the free engine queue levels
    input  logic      [ FREE_CNT_W-1:0] i_free_count,
    input  logic      [FLUSH_CNT_W-1:0] i_flush_count,
    output logic                        o_free_valid,
    output logic                        o_free_flush,
    output cell_t                       o_free_cell,
    output rc_entry_t                   o_free_entry
);

  localparam int BANK_IDX_W = $clog2(BANK_CELLS);
  localparam int ENTRY_W = $bits(rc_entry_t);
  localparam int HIST = 3;
  localparam int SPACE_W = FREE_CNT_W + 1;
  localparam int FLUSH_SPACE_W = FLUSH_CNT_W + 1;
  localparam logic [SPACE_W-1:0] FIN_ROOM = SPACE_W'(PIPE_LAT + 1);
  localparam logic [SPACE_W-1:0] REL_ROOM = SPACE_W'(PIPE_LAT + 2);

  typedef logic [BANK_IDX_W-1:0] idx_t;
  typedef logic [PORT_W-1:0] count_t;

  typedef struct packed {
    logic      fin;
    logic      flush;
    cell_t     cell_id;
    rc_entry_t entry;
  } op_t;

  typedef struct packed {
    cell_t     cell_id;
    rc_entry_t entry;
  } write_t;

  // Finish flop
  logic                          fin_valid_r;
  cell_t                         fin_cell_r;
  rc_entry_t                     fin_entry_r;

  // Space in the free queues after every operation in flight has pushed
  logic      [      SPACE_W-1:0] space;
  logic      [FLUSH_SPACE_W-1:0] flush_space;
  logic      [              2:0] stage_flush;
  logic                          rel_allowed;
  logic                          flush_allowed;

  // Release picks
  logic      [    NUM_PORTS-1:0] rel_grant;
  logic      [   PORT_IDX_W-1:0] rel_index;
  logic                          rel_any;
  logic                          rel_take;
  logic      [    NUM_PORTS-1:0] flush_grant;
  logic      [   PORT_IDX_W-1:0] flush_index;
  logic                          flush_any;
  logic                          flush_take;

  // Pipeline
  logic                          take_valid;
  logic                          ram_valid_r;
  logic                          out_valid_r;
  logic                          upd_valid_r;
  op_t                           take;
  op_t                           ram_r;
  op_t                           out_r;
  op_t                           upd_r;
  logic      [    NUM_BANKS-1:0] rd_en_r;
  logic      [    NUM_BANKS-1:0] rd_en_nxt;
  idx_t                          rd_addr_r;
  logic      [      ENTRY_W-1:0] ram_rdata      [NUM_BANKS];
  logic      [      ENTRY_W-1:0] cap_r          [NUM_BANKS];
  logic                          bank_cap_r;

  // Write history, youngest first. Entry 0 is the RAM write of this cycle.
  logic      [         HIST-1:0] hist_valid_r;
  logic      [         HIST-1:0] hist_valid_nxt;
  write_t    [         HIST-1:0] hist_r;
  write_t    [         HIST-1:0] hist_nxt;
  write_t                        upd_write;

  rc_entry_t                     current;
  rc_entry_t                     updated;
  logic                          freeing;
  logic                          underflow;

  // The finish enters from a flop, so the input only reaches this flop and
  // never the release pick or the RAM enables
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fin_valid_r <= 1'b0;
    end else begin
      fin_valid_r <= i_fin_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    fin_cell_r  <= i_fin_cell;
    fin_entry_r <= i_fin_entry;
  end

  // Admission of new operations. Each queue counts only the operations in
  // flight that may push into it.
  always_comb begin
    stage_flush = {
      upd_valid_r && upd_r.flush, out_valid_r && out_r.flush, ram_valid_r && ram_r.flush
    };
    space = SPACE_W'(FREE_DEPTH) - SPACE_W'(i_free_count) - SPACE_W'(fin_valid_r) -
        SPACE_W'(ram_valid_r && !ram_r.flush) - SPACE_W'(out_valid_r && !out_r.flush) -
        SPACE_W'(upd_valid_r && !upd_r.flush);
    flush_space = FLUSH_SPACE_W'(FLUSH_DEPTH) - FLUSH_SPACE_W'(i_flush_count) -
        FLUSH_SPACE_W'($countones(stage_flush));
    o_fin_ready = space >= FIN_ROOM;
    rel_allowed = !fin_valid_r && (space >= REL_ROOM);
  end

  kf_buf_rr #(
      .WIDTH(NUM_PORTS)
  ) u_rel_rr (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_req   (i_rel_valid),
      .i_first ('0),
      .i_update(rel_allowed),
      .o_grant (rel_grant),
      .o_index (rel_index),
      .o_valid (rel_any)
  );

  assign rel_take    = rel_allowed && rel_any;
  assign o_rel_ready = rel_allowed ? rel_grant : '0;

  // A flushed release takes only a cycle that no finish or sent release uses
  assign flush_allowed = !fin_valid_r && !rel_take && (flush_space != '0);

  kf_buf_rr #(
      .WIDTH(NUM_PORTS)
  ) u_flush_rr (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_req   (i_flush_valid),
      .i_first ('0),
      .i_update(flush_allowed),
      .o_grant (flush_grant),
      .o_index (flush_index),
      .o_valid (flush_any)
  );

  assign flush_take    = flush_allowed && flush_any;
  assign o_flush_ready = flush_allowed ? flush_grant : '0;

  // Take stage. A release whose read would meet the write of its cell in the
  // RAM cycle skips the RAM, since the forwarding covers that write.
  always_comb begin
    take_valid = fin_valid_r || rel_take || flush_take;
    take.fin = fin_valid_r;
    take.flush = !fin_valid_r && !rel_take;
    take.cell_id = fin_valid_r ? fin_cell_r : (rel_take ? i_rel_cell[rel_index] :
        i_flush_cell[flush_index]);
    take.entry = fin_entry_r;
    for (int b = 0; b < NUM_BANKS; b++) begin
      rd_en_nxt[b] = (rel_take || flush_take) && !fin_valid_r && (take.cell_id[0] == b[0]) &&
          !(upd_valid_r && (upd_write.cell_id == take.cell_id));
    end
  end

  // Update stage, youngest write first
  always_comb begin
    current = rc_entry_t'(cap_r[bank_cap_r]);
    for (int h = HIST - 1; h >= 0; h--) begin
      if (hist_valid_r[h] && (hist_r[h].cell_id == upd_r.cell_id)) begin
        current = hist_r[h].entry;
      end
    end
    updated   = upd_r.fin ? upd_r.entry : current;
    underflow = !upd_r.fin && (current.count == '0);
    if (!upd_r.fin) begin
      updated.count = current.count - count_t'(1);
    end
    freeing           = upd_valid_r && (updated.count == '0) && !underflow;
    upd_write.cell_id = upd_r.cell_id;
    upd_write.entry   = updated;
    hist_valid_nxt    = {hist_valid_r[HIST-2:0], upd_valid_r};
    hist_nxt[0]       = upd_write;
    for (int h = 1; h < HIST; h++) begin
      hist_nxt[h] = hist_r[h-1];
    end
  end

  assign o_free_valid = freeing;
  assign o_free_flush = upd_r.flush;
  assign o_free_cell  = upd_r.cell_id;
  assign o_free_entry = updated;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ram_valid_r  <= 1'b0;
      out_valid_r  <= 1'b0;
      upd_valid_r  <= 1'b0;
      rd_en_r      <= '0;
      hist_valid_r <= '0;
    end else begin
      ram_valid_r  <= take_valid;
      out_valid_r  <= ram_valid_r;
      upd_valid_r  <= out_valid_r;
      rd_en_r      <= rd_en_nxt;
      hist_valid_r <= hist_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    ram_r      <= take;
    out_r      <= ram_r;
    upd_r      <= out_r;
    rd_addr_r  <= take.cell_id[BANK_IDX_W:1];
    bank_cap_r <= out_r.cell_id[0];
    hist_r     <= hist_nxt;
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    // Reads are held off in reset. The enable flops power up random, and a
    // read meeting a random write of one address is undefined on the macro.
    kf_ram_1r1w #(
        .DEPTH(BANK_CELLS),
        .WIDTH(ENTRY_W)
    ) u_ram (
        .i_clk    (i_clk),
        .i_wr_en  (hist_valid_r[0] && (hist_r[0].cell_id[0] == b[0])),
        .i_wr_addr(hist_r[0].cell_id[BANK_IDX_W:1]),
        .i_wr_data(hist_r[0].entry),
        .i_rd_en  (rd_en_r[b] && i_rst_n),
        .i_rd_addr(rd_addr_r),
        .o_rd_data(ram_rdata[b])
    );

    always_ff @(posedge i_clk) begin
      cap_r[b] <= ram_rdata[b];
    end
  end

`ifndef SYNTHESIS
  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) upd_valid_r |-> !underflow);
  a_free_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(i_free_count) + int'(fin_valid_r) +
                   int'(ram_valid_r && !ram_r.flush) + int'(out_valid_r && !out_r.flush) +
                   int'(upd_valid_r && !upd_r.flush) <= FREE_DEPTH);
  a_flush_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(i_flush_count) + $countones(
      stage_flush
  ) <= FLUSH_DEPTH);
  a_flush_ready_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {o_rel_ready, o_flush_ready}
  ) && ((o_flush_ready & ~i_flush_valid) == '0));
  a_flush_after_others :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (o_flush_ready != '0) |-> (!fin_valid_r && (o_rel_ready == '0)));
  a_fin_has_cells :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fin_valid |->
                   (i_fin_entry.cells != '0));
  a_fin_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fin_valid |->
                   (int'(i_fin_entry.count) <= NUM_PORTS));
  a_rel_ready_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      o_rel_ready
  ) && ((o_rel_ready & ~i_rel_valid) == '0));
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_rel
    // A frame is released only after it was enqueued, which follows its finish
    a_fin_rel_apart :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (fin_valid_r && i_rel_valid[p]) |->
                     (i_rel_cell[p] != fin_cell_r));
    a_rel_hold :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_rel_valid[p] && !o_rel_ready[p]) |=>
                     (i_rel_valid[p] && $stable(
        i_rel_cell[p]
    )));
    a_fin_flush_apart :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (fin_valid_r && i_flush_valid[p]) |->
                     (i_flush_cell[p] != fin_cell_r));
    a_flush_hold :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_flush_valid[p] &&
                     !o_flush_ready[p]) |=> (i_flush_valid[p] && $stable(
        i_flush_cell[p]
    )));
  end
`endif

endmodule
