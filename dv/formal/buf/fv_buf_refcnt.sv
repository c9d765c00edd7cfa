// Formal harness of the reference count pipeline alone
//
// Small enough for an unbounded proof. A frame is keyed by its head cell, is
// finished once, released once by each port it was kept on, as a sent or a
// flushed frame, and can be finished again only after its free pulse. The
// free engine queues drain at any rate.
module fv_buf_refcnt
  import kf_tm_pkg::*;
#(
    parameter int NUM_PORTS   = 2,
    parameter int NUM_CELLS   = 8,
    parameter int FREE_DEPTH  = 16,
    parameter int FLUSH_DEPTH = 4,
    // Finish to free pulse. A release frees one cycle sooner after it is
    // accepted, because it skips the finish flop.
    parameter int COUNT_LAT   = 4
) (
    input logic                        i_clk,
    input logic                        i_rst_n,
    input logic                        i_fin_valid,
    input cell_t                       i_fin_cell,
    input logic        [NUM_PORTS-1:0] i_fin_dest,
    input cells_t                      i_fin_cells,
    input frame_acct_t                 i_fin_acct,
    input logic        [NUM_PORTS-1:0] i_rel_valid,
    input cell_t       [NUM_PORTS-1:0] i_rel_cell,
    input logic        [NUM_PORTS-1:0] i_flush_valid,
    input cell_t       [NUM_PORTS-1:0] i_flush_cell,
    input logic                        i_queue_pop,
    input logic                        i_flush_pop
);

  localparam int ADDR_W = $clog2(NUM_CELLS);
  localparam int FREE_CNT_W = $clog2(FREE_DEPTH + 1);
  localparam int FLUSH_CNT_W = $clog2(FLUSH_DEPTH + 1);

  typedef logic [ADDR_W-1:0] addr_t;

  logic                        fin_ready;
  logic      [  NUM_PORTS-1:0] rel_ready;
  logic      [  NUM_PORTS-1:0] flush_ready;
  logic                        free_valid;
  logic                        free_flush;
  cell_t                       free_cell;
  rc_entry_t                   free_entry;
  rc_entry_t                   fin_entry;
  logic      [ FREE_CNT_W-1:0] queue_count_r;
  logic      [FLUSH_CNT_W-1:0] flush_count_r;

  kf_buf_refcnt #(
      .NUM_PORTS  (NUM_PORTS),
      .BANK_CELLS (NUM_CELLS / NUM_BANKS),
      .FREE_DEPTH (FREE_DEPTH),
      .FLUSH_DEPTH(FLUSH_DEPTH)
  ) u_dut (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .o_fin_ready  (fin_ready),
      .i_fin_valid  (i_fin_valid),
      .i_fin_cell   (i_fin_cell),
      .i_fin_entry  (fin_entry),
      .i_rel_valid  (i_rel_valid),
      .o_rel_ready  (rel_ready),
      .i_rel_cell   (i_rel_cell),
      .i_flush_valid(i_flush_valid),
      .o_flush_ready(flush_ready),
      .i_flush_cell (i_flush_cell),
      .i_free_count (queue_count_r),
      .i_flush_count(flush_count_r),
      .o_free_valid (free_valid),
      .o_free_flush (free_flush),
      .o_free_cell  (free_cell),
      .o_free_entry (free_entry)
  );

  // Start in reset
  logic started_r = 1'b0;
  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
  end

  function automatic logic [PORT_W-1:0] ones(input logic [NUM_PORTS-1:0] mask);
    ones = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      ones = ones + PORT_W'(mask[p]);
    end
  endfunction

  always_comb begin
    fin_entry       = '0;
    fin_entry.cells = i_fin_cells;
    fin_entry.count = ones(i_fin_dest);
    fin_entry.acct  = i_fin_acct;
  end

  // Free engine queues, popped at any rate
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queue_count_r <= '0;
      flush_count_r <= '0;
    end else begin
      queue_count_r <= queue_count_r + FREE_CNT_W'(free_valid && !free_flush) -
          FREE_CNT_W'(i_queue_pop && (queue_count_r != '0));
      flush_count_r <= flush_count_r + FLUSH_CNT_W'(free_valid && free_flush) -
          FLUSH_CNT_W'(i_flush_pop && (flush_count_r != '0));
    end
  end

  // Frames by head cell
  logic      [NUM_CELLS-1:0]                live_r;
  logic      [NUM_CELLS-1:0][NUM_PORTS-1:0] owed_r;
  rc_entry_t [NUM_CELLS-1:0]                entry_r;
  // The finish window starts full after reset, as if merges had seen the
  // ready before, which the empty pipeline allows
  logic      [ PIPE_LAT-1:0]                fin_ready_hist_r;
  logic      [COUNT_LAT-1:0]                zero_valid_r;
  addr_t     [COUNT_LAT-1:0]                zero_cell_r;
  logic      [COUNT_LAT-1:0]                zero_flush_r;
  logic      [COUNT_LAT-1:0]                zero_flush_nxt;

  logic                                     rel_take;
  logic                                     rel_flush;
  int                                       rel_port;
  addr_t                                    rel_cell;
  logic                                     zero_now;
  addr_t                                    zero_cell;
  logic                                     zero_rel_now;
  logic      [COUNT_LAT-1:0]                zero_valid_nxt;
  addr_t     [COUNT_LAT-1:0]                zero_cell_nxt;

  // A sent or flushed release taken in this cycle
  always_comb begin
    rel_take  = 1'b0;
    rel_flush = 1'b0;
    rel_port  = 0;
    rel_cell  = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (rel_ready[p] && i_rel_valid[p]) begin
        rel_take = 1'b1;
        rel_port = p;
        rel_cell = i_rel_cell[p][ADDR_W-1:0];
      end
      if (flush_ready[p] && i_flush_valid[p]) begin
        rel_take  = 1'b1;
        rel_flush = 1'b1;
        rel_port  = p;
        rel_cell  = i_flush_cell[p][ADDR_W-1:0];
      end
    end
    zero_now  = 1'b0;
    zero_cell = '0;
    if (i_fin_valid && (i_fin_dest == '0)) begin
      zero_now  = 1'b1;
      zero_cell = i_fin_cell[ADDR_W-1:0];
    end
    zero_rel_now   = rel_take && ((owed_r[rel_cell] & ~(NUM_PORTS'(1) << rel_port)) == '0);

    // A release enters one stage later than a finish
    zero_valid_nxt = {zero_valid_r[COUNT_LAT-2:0], zero_now};
    zero_cell_nxt  = {zero_cell_r[COUNT_LAT-2:0], zero_cell};
    zero_flush_nxt = {zero_flush_r[COUNT_LAT-2:0], 1'b0};
    if (zero_rel_now) begin
      zero_valid_nxt[COUNT_LAT-3] = 1'b1;
      zero_cell_nxt[COUNT_LAT-3]  = rel_cell;
      zero_flush_nxt[COUNT_LAT-3] = rel_flush;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r           <= '0;
      owed_r           <= '0;
      fin_ready_hist_r <= '1;
      zero_valid_r     <= '0;
    end else begin
      fin_ready_hist_r <= {fin_ready_hist_r[PIPE_LAT-2:0], fin_ready};
      zero_valid_r     <= zero_valid_nxt;
      if (i_fin_valid) begin
        live_r[i_fin_cell[ADDR_W-1:0]] <= 1'b1;
        owed_r[i_fin_cell[ADDR_W-1:0]] <= i_fin_dest;
      end
      if (rel_take) begin
        owed_r[rel_cell][rel_port] <= 1'b0;
      end
      if (free_valid) begin
        live_r[free_cell[ADDR_W-1:0]] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_fin_valid) begin
      entry_r[i_fin_cell[ADDR_W-1:0]] <= fin_entry;
    end
    zero_cell_r  <= zero_cell_nxt;
    zero_flush_r <= zero_flush_nxt;
  end

  // Callers
  logic  [NUM_PORTS-1:0] rel_wait_r;
  cell_t [NUM_PORTS-1:0] rel_wait_cell_r;
  logic  [NUM_PORTS-1:0] flush_wait_r;
  cell_t [NUM_PORTS-1:0] flush_wait_cell_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rel_wait_r   <= '0;
      flush_wait_r <= '0;
    end else begin
      rel_wait_r   <= i_rel_valid & ~rel_ready;
      flush_wait_r <= i_flush_valid & ~flush_ready;
    end
    rel_wait_cell_r   <= i_rel_cell;
    flush_wait_cell_r <= i_flush_cell;
  end

  always_comb begin
    if (i_rst_n) begin
      if (i_fin_valid) begin
        assume (fin_ready_hist_r[PIPE_LAT-1]);
        assume (32'(i_fin_cell) < NUM_CELLS);
        assume (!live_r[i_fin_cell[ADDR_W-1:0]]);
        assume (i_fin_cells != '0);
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (rel_wait_r[p]) begin
          assume (i_rel_valid[p] && (i_rel_cell[p] == rel_wait_cell_r[p]));
        end
        if (i_rel_valid[p]) begin
          assume (32'(i_rel_cell[p]) < NUM_CELLS);
          assume (live_r[i_rel_cell[p][ADDR_W-1:0]]);
          assume (owed_r[i_rel_cell[p][ADDR_W-1:0]][p]);
        end
        if (flush_wait_r[p]) begin
          assume (i_flush_valid[p] && (i_flush_cell[p] == flush_wait_cell_r[p]));
        end
        if (i_flush_valid[p]) begin
          assume (32'(i_flush_cell[p]) < NUM_CELLS);
          assume (live_r[i_flush_cell[p][ADDR_W-1:0]]);
          assume (owed_r[i_flush_cell[p][ADDR_W-1:0]][p]);
          assume (!(i_rel_valid[p] && (i_rel_cell[p] == i_flush_cell[p])));
        end
      end
    end
  end

  // Properties
  always_ff @(posedge i_clk) begin
    if (started_r && i_rst_n) begin
      // A release is never taken in the cycle that the finish leaves its flop
      a_zero_apart : assert (!(zero_valid_r[COUNT_LAT-4] && zero_rel_now));
      a_free_when_zero : assert (free_valid == zero_valid_r[COUNT_LAT-1]);
      a_free_frame : assert (!free_valid || (free_cell == cell_t'(zero_cell_r[COUNT_LAT-1])));
      a_free_entry :
      assert (!free_valid || ((free_entry.cells == entry_r[free_cell[ADDR_W-1:0]].cells) &&
                              (free_entry.acct == entry_r[free_cell[ADDR_W-1:0]].acct)));
      a_queue_room : assert (32'(queue_count_r) <= FREE_DEPTH);
      a_flush_queue_room : assert (32'(flush_count_r) <= FLUSH_DEPTH);
      a_one_release : assert ($countones({rel_ready, flush_ready}) <= 1);
      // The frame goes to the queue of the release that freed it
      a_free_queue : assert (!free_valid || (free_flush == zero_flush_r[COUNT_LAT-1]));
    end
  end

  // Inductive strengthening
  // A frame waiting for its pulse is still live and owed nowhere.
  logic zero_pending_ok;
  always_comb begin
    zero_pending_ok = 1'b1;
    for (int s = 0; s < COUNT_LAT; s++) begin
      if (zero_valid_r[s] && !(live_r[zero_cell_r[s]] && (owed_r[zero_cell_r[s]] == '0))) begin
        zero_pending_ok = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (started_r && i_rst_n) begin
      h_zero_live : assert (zero_pending_ok);
    end
  end

  // Reachability
  always_ff @(posedge i_clk) begin
    if (started_r && i_rst_n) begin
      c_back_to_back :
      cover (free_valid && zero_valid_r[COUNT_LAT-2] && (owed_r == '0) && (live_r != '0));
    end
  end

endmodule
