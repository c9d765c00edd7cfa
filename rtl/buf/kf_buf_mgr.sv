// Buffer manager
//
// Holds the cell banks with their word arbiter, the two bank free lists, the
// link and metadata tables, the reference counts and the free engine. Cells
// are handed out one cycle after the admission grant and linked behind the
// previous cell of the frame. A cell's word 0 lies in the bank of its free
// list and its later words alternate banks. Word, metadata, link and release
// requests wait in request flops, their arbiters pick among the flops, urgent
// word reads first and lossless reads next, and every ready comes from a
// flop. The release that brings a frame's count to zero queues it for the
// free engine, which returns its chain and then credits the pools. Releases
// of flushed frames have a channel and a free queue of their own, and they
// are taken only where they hold up no other release.
module kf_buf_mgr
  import kf_tm_pkg::*;
#(
    /* verilator lint_off VARHIDDEN */
    // Sizes shadow the package defaults so reduced builds can set them
    parameter int NUM_PORTS = kf_tm_pkg::NUM_PORTS,
    parameter int NUM_CELLS = kf_tm_pkg::NUM_CELLS
    /* verilator lint_on VARHIDDEN */
) (
    input logic i_clk,
    input logic i_rst_n,

    // Allocation granted by admission, answered to the port one cycle later
    input  logic                      i_alloc_valid,
    input  alloc_t                    i_alloc,
    output logic      [NUM_PORTS-1:0] o_cell_rsp_valid,
    output cell_rsp_t                 o_cell_rsp,

    // Word writes from the ingress ports
    input  logic    [NUM_PORTS-1:0] i_wr_valid,
    output logic    [NUM_PORTS-1:0] o_wr_ready,
    input  wr_req_t [NUM_PORTS-1:0] i_wr_req,

    // Metadata write and frame finish from the frame pipeline
    output logic      o_fin_ready,
    input  logic      i_meta_wr_valid,
    input  cell_t     i_meta_wr_cell,
    input  meta_t     i_meta_wr,
    input  logic      i_fin_valid,
    input  cell_t     i_fin_cell,
    input  rc_entry_t i_fin_entry,

    // Metadata reads from the egress ports
    input  logic  [NUM_PORTS-1:0] i_meta_rd_valid,
    output logic  [NUM_PORTS-1:0] o_meta_rd_ready,
    input  cell_t [NUM_PORTS-1:0] i_meta_rd_cell,
    input  logic  [NUM_PORTS-1:0] i_meta_rd_lossless,
    output logic  [NUM_PORTS-1:0] o_meta_rd_rsp,
    output meta_t                 o_meta_rd_data,

    // Link reads from the egress ports
    input  logic  [NUM_PORTS-1:0] i_link_rd_valid,
    output logic  [NUM_PORTS-1:0] o_link_rd_ready,
    input  cell_t [NUM_PORTS-1:0] i_link_rd_cell,
    input  logic  [NUM_PORTS-1:0] i_link_rd_lossless,
    output logic  [NUM_PORTS-1:0] o_link_rd_rsp,
    output cell_t                 o_link_rd_data,

    // Word reads from the egress ports, one read may serve several ports
    input  logic    [NUM_PORTS-1:0] i_rd_valid,
    output logic    [NUM_PORTS-1:0] o_rd_ready,
    input  rd_req_t [NUM_PORTS-1:0] i_rd_req,
    // May rise while a read waits, never falls before its ready
    input  logic    [NUM_PORTS-1:0] i_rd_urgent,
    output logic    [NUM_PORTS-1:0] o_rd_rsp,
    output logic    [WORD_BITS-1:0] o_rd_data,

    // Frame releases from the egress ports
    input  logic  [NUM_PORTS-1:0] i_rel_valid,
    output logic  [NUM_PORTS-1:0] o_rel_ready,
    input  cell_t [NUM_PORTS-1:0] i_rel_cell,

    // Releases of frames flushed by disabled egress ports
    input  logic  [NUM_PORTS-1:0] i_flush_rel_valid,
    output logic  [NUM_PORTS-1:0] o_flush_rel_ready,
    input  cell_t [NUM_PORTS-1:0] i_flush_rel_cell,

    // Pool credit once a frame's chain is back on the free lists
    output logic        o_credit_valid,
    output frame_acct_t o_credit,

    output logic [CELL_W:0] o_free_cells
);

  localparam int BANK_CELLS = NUM_CELLS / NUM_BANKS;
  localparam int BANK_IDX_W = $clog2(BANK_CELLS);
  localparam int FREE_DEPTH = 16;
  localparam int FREE_CNT_W = $clog2(FREE_DEPTH + 1);
  localparam int FLUSH_DEPTH = 4;
  localparam int FLUSH_CNT_W = $clog2(FLUSH_DEPTH + 1);
  localparam int NUM_WALKS = 4;
  // Walks that flushed frames may hold at once
  localparam int FLUSH_WALKS = 2;
  // Request picked, RAM read, RAM output, capture
  localparam int TABLE_LAT = 3;
  // The free engine sees its ready one cycle after the pick
  localparam int LINK_LAT = TABLE_LAT - 1;
  localparam int META_W = $bits(meta_t);
  localparam int LINK_REQS = NUM_PORTS + 1;

  if ((NUM_CELLS < 4) || ((NUM_CELLS & (NUM_CELLS - 1)) != 0) || (NUM_CELLS > 2 ** CELL_W)) begin
    : g_bad_cells
    $error("NUM_CELLS must be a power of two from 4 to 2**CELL_W");
  end

  typedef struct packed {
    cell_t                 cell_id;
    logic [WORD_IDX_W-1:0] word;
    logic                  lossless;
  } wr_addr_t;

  typedef struct packed {
    logic  lossless;
    cell_t cell_id;
  } table_rd_t;

  // Request flops
  wr_addr_t  [  NUM_PORTS-1:0] wr_addr_in;
  wr_addr_t  [  NUM_PORTS-1:0] wr_addr;
  logic      [  NUM_PORTS-1:0] wr_pend;
  logic      [  NUM_PORTS-1:0] wr_taken;
  wr_req_t   [  NUM_PORTS-1:0] wr_pend_req;
  logic      [  NUM_PORTS-1:0] rd_pend;
  logic      [  NUM_PORTS-1:0] rd_taken;
  rd_req_t   [  NUM_PORTS-1:0] rd_pend_req;
  logic      [  NUM_PORTS-1:0] rd_urgent_r;
  logic      [  NUM_PORTS-1:0] rd_urgent;
  table_rd_t [  NUM_PORTS-1:0] meta_rd_req;
  logic      [  NUM_PORTS-1:0] meta_pend;
  logic      [  NUM_PORTS-1:0] meta_taken;
  table_rd_t [  NUM_PORTS-1:0] meta_pend_req;
  cell_t     [  NUM_PORTS-1:0] meta_pend_cell;
  logic      [  NUM_PORTS-1:0] meta_pend_lossless;
  logic      [  NUM_PORTS-1:0] rel_pend;
  logic      [  NUM_PORTS-1:0] rel_taken;
  cell_t     [  NUM_PORTS-1:0] rel_pend_cell;

  // Free lists
  logic      [  NUM_BANKS-1:0] avail;
  cell_t     [  NUM_BANKS-1:0] head;
  logic      [  NUM_BANKS-1:0] pop;
  logic      [  NUM_BANKS-1:0] push;
  logic      [   BANK_IDX_W:0] bank_free          [NUM_BANKS];

  // Allocation link write
  logic                        link_wr_valid;
  cell_t                       link_wr_cell;
  cell_t                       link_wr_next;

  // Link reads, the free engine is the last reader
  logic      [  LINK_REQS-1:0] link_rd_valid;
  logic      [  LINK_REQS-1:0] link_rd_ready;
  table_rd_t [  LINK_REQS-1:0] link_rd_req;
  logic      [  LINK_REQS-1:0] link_pend;
  logic      [  LINK_REQS-1:0] link_taken;
  table_rd_t [  LINK_REQS-1:0] link_pend_req;
  cell_t     [  LINK_REQS-1:0] link_pend_cell;
  logic      [  LINK_REQS-1:0] link_pend_lossless;
  logic      [  LINK_REQS-1:0] link_rd_rsp;
  logic      [     META_W-1:0] meta_rd_data;

  // Free engine
  logic                        free_valid;
  cell_t                       free_cell;
  rc_entry_t                   free_entry;
  logic      [ FREE_CNT_W-1:0] free_count;
  logic                        fe_link_req;
  cell_t                       fe_link_cell;
  logic                        fe_push;
  cell_t                       fe_push_cell;

  // Flushed releases
  logic      [  NUM_PORTS-1:0] flush_pend;
  logic      [  NUM_PORTS-1:0] flush_taken;
  cell_t     [  NUM_PORTS-1:0] flush_pend_cell;
  logic                        free_flush;
  logic      [FLUSH_CNT_W-1:0] flush_count;

  // Word writes. Only the word address and class wait in flops. The data is
  // taken from the port in the cycle after the pick, which is the cycle of its
  // ready, so the port still holds it. The class may rise while a write
  // waits, and the flop then picks it up in the next cycle.
  localparam wr_addr_t WR_RISE = '{cell_id: '0, word: '0, lossless: 1'b1};

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_wr_addr
    assign wr_addr_in[p].cell_id   = i_wr_req[p].cell_id;
    assign wr_addr_in[p].word      = i_wr_req[p].word;
    assign wr_addr_in[p].lossless  = i_wr_req[p].lossless;
    assign wr_pend_req[p].cell_id  = wr_addr[p].cell_id;
    assign wr_pend_req[p].word     = wr_addr[p].word;
    assign wr_pend_req[p].lossless = wr_addr[p].lossless;
    assign wr_pend_req[p].data     = i_wr_req[p].data;
  end

  kf_buf_req #(
      .NUM_REQ(NUM_PORTS),
      .WIDTH  ($bits(wr_addr_t)),
      .RISE   (WR_RISE)
  ) u_wr_req (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_wr_valid),
      .o_ready(o_wr_ready),
      .i_req  (wr_addr_in),
      .o_valid(wr_pend),
      .o_req  (wr_addr),
      .i_taken(wr_taken)
  );

  // Words loaded into the request flops. The arbiter flops their banks and
  // checks them against its holding buffers a cycle ahead.
  cell_t [NUM_PORTS-1:0]                 wr_next_cell;
  logic  [NUM_PORTS-1:0][WORD_IDX_W-1:0] wr_next_word;
  cell_t [NUM_PORTS-1:0]                 rd_next_cell;
  logic  [NUM_PORTS-1:0][WORD_IDX_W-1:0] rd_next_word;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_next_word
    assign wr_next_cell[p] = i_wr_req[p].cell_id;
    assign wr_next_word[p] = i_wr_req[p].word;
    assign rd_next_cell[p] = i_rd_req[p].cell_id;
    assign rd_next_word[p] = i_rd_req[p].word;
  end

  // Word reads
  kf_buf_req #(
      .NUM_REQ(NUM_PORTS),
      .WIDTH  ($bits(rd_req_t))
  ) u_rd_req (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_rd_valid),
      .o_ready(o_rd_ready),
      .i_req  (i_rd_req),
      .o_valid(rd_pend),
      .o_req  (rd_pend_req),
      .i_taken(rd_taken)
  );

  // The urgent flag has a flop of its own beside the request flops, because
  // it can rise while the request waits. It is masked by the request flop,
  // since the port still shows an answered read in the cycle of its ready.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_urgent_r <= '0;
    end else begin
      rd_urgent_r <= i_rd_valid & i_rd_urgent;
    end
  end

  assign rd_urgent = rd_urgent_r & rd_pend;

  // Cell banks
  kf_buf_arb #(
      .NUM_PORTS (NUM_PORTS),
      .BANK_CELLS(BANK_CELLS)
  ) u_arb (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_wr_valid    (wr_pend),
      .o_wr_ready    (wr_taken),
      .i_wr_req      (wr_pend_req),
      .i_rd_valid    (rd_pend),
      .o_rd_ready    (rd_taken),
      .i_rd_req      (rd_pend_req),
      .i_rd_urgent   (rd_urgent),
      .i_wr_next_cell(wr_next_cell),
      .i_wr_next_word(wr_next_word),
      .i_rd_next_cell(rd_next_cell),
      .i_rd_next_word(rd_next_word),
      .o_rd_rsp      (o_rd_rsp),
      .o_rd_data     (o_rd_data)
  );

  // Allocation
  kf_buf_alloc #(
      .NUM_PORTS(NUM_PORTS)
  ) u_alloc (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_alloc_valid   (i_alloc_valid),
      .i_alloc         (i_alloc),
      .o_cell_rsp_valid(o_cell_rsp_valid),
      .o_cell_rsp      (o_cell_rsp),
      .i_avail         (avail),
      .i_head          (head),
      .o_pop           (pop),
      .o_link_wr_valid (link_wr_valid),
      .o_link_wr_cell  (link_wr_cell),
      .o_link_wr_next  (link_wr_next)
  );

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_free
    assign push[b] = fe_push && (fe_push_cell[0] == b[0]);

    kf_buf_free #(
        .BANK      (b),
        .BANK_CELLS(BANK_CELLS)
    ) u_free (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_pop      (pop[b]),
        .o_avail    (avail[b]),
        .o_cell     (head[b]),
        .i_push     (push[b]),
        .i_push_cell(fe_push_cell),
        .o_count    (bank_free[b])
    );
  end

  assign o_free_cells = (CELL_W + 1)'(bank_free[0]) + (CELL_W + 1)'(bank_free[1]);

  // Link RAM, the free engine's reads are best effort
  assign link_rd_valid = {fe_link_req, i_link_rd_valid};
  assign link_rd_req[NUM_PORTS].lossless = 1'b0;
  assign link_rd_req[NUM_PORTS].cell_id = fe_link_cell;
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_link_req
    assign link_rd_req[p].lossless = i_link_rd_lossless[p];
    assign link_rd_req[p].cell_id  = i_link_rd_cell[p];
  end

  kf_buf_req #(
      .NUM_REQ(LINK_REQS),
      .WIDTH  ($bits(table_rd_t))
  ) u_link_req (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(link_rd_valid),
      .o_ready(link_rd_ready),
      .i_req  (link_rd_req),
      .o_valid(link_pend),
      .o_req  (link_pend_req),
      .i_taken(link_taken)
  );

  for (genvar r = 0; r < LINK_REQS; r++) begin : g_link_pend
    assign link_pend_cell[r]     = link_pend_req[r].cell_id;
    assign link_pend_lossless[r] = link_pend_req[r].lossless;
  end

  kf_buf_table #(
      .NUM_REQ   (LINK_REQS),
      .BANK_CELLS(BANK_CELLS),
      .WIDTH     (CELL_W)
  ) u_link (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_wr_valid   (link_wr_valid),
      .i_wr_cell    (link_wr_cell),
      .i_wr_data    (link_wr_next),
      .i_rd_valid   (link_pend),
      .o_rd_ready   (link_taken),
      .i_rd_cell    (link_pend_cell),
      .i_rd_lossless(link_pend_lossless),
      .o_rd_rsp     (link_rd_rsp),
      .o_rd_data    (o_link_rd_data)
  );

  assign o_link_rd_ready = link_rd_ready[NUM_PORTS-1:0];
  assign o_link_rd_rsp   = link_rd_rsp[NUM_PORTS-1:0];

  // Frame metadata. The class may rise while a read waits, when the port of a
  // flushed frame is enabled again.
  localparam table_rd_t META_RISE = '{lossless: 1'b1, cell_id: '0};

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_meta_req
    assign meta_rd_req[p].lossless = i_meta_rd_lossless[p];
    assign meta_rd_req[p].cell_id  = i_meta_rd_cell[p];
    assign meta_pend_cell[p]       = meta_pend_req[p].cell_id;
    assign meta_pend_lossless[p]   = meta_pend_req[p].lossless;
  end

  kf_buf_req #(
      .NUM_REQ(NUM_PORTS),
      .WIDTH  ($bits(table_rd_t)),
      .RISE   (META_RISE)
  ) u_meta_req (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_meta_rd_valid),
      .o_ready(o_meta_rd_ready),
      .i_req  (meta_rd_req),
      .o_valid(meta_pend),
      .o_req  (meta_pend_req),
      .i_taken(meta_taken)
  );

  kf_buf_table #(
      .NUM_REQ   (NUM_PORTS),
      .BANK_CELLS(BANK_CELLS),
      .WIDTH     (META_W)
  ) u_meta (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_wr_valid   (i_meta_wr_valid),
      .i_wr_cell    (i_meta_wr_cell),
      .i_wr_data    (i_meta_wr),
      .i_rd_valid   (meta_pend),
      .o_rd_ready   (meta_taken),
      .i_rd_cell    (meta_pend_cell),
      .i_rd_lossless(meta_pend_lossless),
      .o_rd_rsp     (o_meta_rd_rsp),
      .o_rd_data    (meta_rd_data)
  );

  assign o_meta_rd_data = meta_t'(meta_rd_data);

  // Reference counts
  kf_buf_req #(
      .NUM_REQ(NUM_PORTS),
      .WIDTH  (CELL_W)
  ) u_rel_req (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_rel_valid),
      .o_ready(o_rel_ready),
      .i_req  (i_rel_cell),
      .o_valid(rel_pend),
      .o_req  (rel_pend_cell),
      .i_taken(rel_taken)
  );

  kf_buf_req #(
      .NUM_REQ(NUM_PORTS),
      .WIDTH  (CELL_W)
  ) u_flush_rel_req (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_flush_rel_valid),
      .o_ready(o_flush_rel_ready),
      .i_req  (i_flush_rel_cell),
      .o_valid(flush_pend),
      .o_req  (flush_pend_cell),
      .i_taken(flush_taken)
  );

  kf_buf_refcnt #(
      .NUM_PORTS  (NUM_PORTS),
      .BANK_CELLS (BANK_CELLS),
      .FREE_DEPTH (FREE_DEPTH),
      .FLUSH_DEPTH(FLUSH_DEPTH)
  ) u_refcnt (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .o_fin_ready  (o_fin_ready),
      .i_fin_valid  (i_fin_valid),
      .i_fin_cell   (i_fin_cell),
      .i_fin_entry  (i_fin_entry),
      .i_rel_valid  (rel_pend),
      .o_rel_ready  (rel_taken),
      .i_rel_cell   (rel_pend_cell),
      .i_flush_valid(flush_pend),
      .o_flush_ready(flush_taken),
      .i_flush_cell (flush_pend_cell),
      .i_free_count (free_count),
      .i_flush_count(flush_count),
      .o_free_valid (free_valid),
      .o_free_flush (free_flush),
      .o_free_cell  (free_cell),
      .o_free_entry (free_entry)
  );

  // Free engine
  kf_buf_free_eng #(
      .FREE_DEPTH (FREE_DEPTH),
      .FLUSH_DEPTH(FLUSH_DEPTH),
      .NUM_WALKS  (NUM_WALKS),
      .FLUSH_WALKS(FLUSH_WALKS),
      .LINK_LAT   (LINK_LAT)
  ) u_free_eng (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_free_valid  (free_valid),
      .i_free_flush  (free_flush),
      .i_free_cell   (free_cell),
      .i_free_entry  (free_entry),
      .o_free_count  (free_count),
      .o_flush_count (flush_count),
      .o_link_req    (fe_link_req),
      .o_link_cell   (fe_link_cell),
      .i_link_gnt    (link_rd_ready[NUM_PORTS]),
      .i_link_rsp    (link_rd_rsp[NUM_PORTS]),
      .i_link_data   (o_link_rd_data),
      .o_push        (fe_push),
      .o_push_cell   (fe_push_cell),
      .o_credit_valid(o_credit_valid),
      .o_credit      (o_credit)
  );

`ifndef SYNTHESIS
  // Cells on the free lists plus cells waiting to be freed never exceed the
  // buffer
  logic [CELL_W+1:0] pending_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= '0;
    end else begin
      pending_r <= pending_r + (free_valid ? (CELL_W + 2)'(free_entry.cells) : '0) -
          (CELL_W + 2)'(fe_push);
    end
  end
  a_cells_conserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (int'(o_free_cells) + int'(pending_r)) <=
                   NUM_CELLS);
  a_free_cells_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(o_free_cells) <= NUM_CELLS);
  a_one_alloc_per_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(pop));

  // The bank takes write data in the cycle of the ready
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_wr_data
    a_wr_data_hold :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_wr_valid[p] && !o_wr_ready[p]) |=>
                     $stable(
        i_wr_req[p].data
    ));
  end

  // An urgent read stays urgent until its ready
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_rd_urgent
    a_rd_urgent_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     (i_rd_valid[p] && i_rd_urgent[p] && !o_rd_ready[p]) |=> i_rd_urgent[p]);
  end
`endif

endmodule
