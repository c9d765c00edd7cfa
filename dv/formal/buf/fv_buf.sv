// Formal harness of the buffer manager at a reduced size
//
// Admission, the ingress ports, the frame pipeline and the egress ports are
// free inputs under assumptions that keep to their handshakes. The harness
// keeps its own state for every cell (free, held by a frame being written,
// closed and waiting for its finish, stored, or freed and on its way back) and
// checks each cell the buffer manager hands out or takes back against it. Word
// writes, word reads and metadata are tied off, because they never move a cell.
//
// Frames are tracked in slots of their own rather than by head cell, because a
// head cell goes back to its free list, and can start a new frame, before the
// old frame's credit.
module fv_buf
  import kf_tm_pkg::*;
#(
    parameter int NUM_PORTS = 2,
    parameter int NUM_CELLS = 16,
    // Finish to free pulse, through the finish flop and the count pipeline. A
    // release frees two cycles sooner after its ready, because it skips the
    // finish flop and was picked from its request flop in the cycle before.
    parameter int COUNT_LAT = 4,
    // Property groups to check: bit 0 cell conservation, bit 1 reference counts.
    // A run with one group reaches a greater depth in the same time.
    parameter logic [1:0] CHECKS = 2'b11
) (
    input logic i_clk,
    input logic i_rst_n,

    // Admission
    input logic   i_alloc_valid,
    input alloc_t i_alloc,

    // Ingress ports end their frame
    input logic [NUM_PORTS-1:0] i_close,

    // Frame pipeline
    input logic                  i_fin_valid,
    input cell_t                 i_fin_cell,
    input logic  [NUM_PORTS-1:0] i_fin_dest,

    // Egress ports
    input logic  [NUM_PORTS-1:0] i_rel_valid,
    input cell_t [NUM_PORTS-1:0] i_rel_cell,
    input logic  [NUM_PORTS-1:0] i_flush_rel_valid,
    input cell_t [NUM_PORTS-1:0] i_flush_rel_cell,
    input logic  [NUM_PORTS-1:0] i_link_rd_valid,
    input cell_t [NUM_PORTS-1:0] i_link_rd_cell,
    input logic  [NUM_PORTS-1:0] i_link_rd_lossless
);

  localparam int ADDR_W = $clog2(NUM_CELLS);
  localparam int PORT_IDX_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1;
  localparam int NUM_W = $clog2(NUM_CELLS + 1);
  // One frame per held cell, and one more whose last cell is back but whose
  // credit is not
  localparam int NUM_SLOTS = NUM_CELLS + 1;
  localparam int SLOT_W = $clog2(NUM_SLOTS);

  typedef logic [ADDR_W-1:0] addr_t;
  typedef logic [SLOT_W-1:0] slot_t;

  typedef enum logic [2:0] {
    CELL_FREE   = 3'd0,
    CELL_BUILD  = 3'd1,
    CELL_CLOSED = 3'd2,
    CELL_STORED = 3'd3,
    CELL_PEND   = 3'd4
  } cell_state_t;

  // Device under test
  logic                        o_fin_ready;
  logic        [NUM_PORTS-1:0] cell_rsp_valid;
  cell_rsp_t                   cell_rsp;
  logic        [NUM_PORTS-1:0] rel_ready;
  logic        [NUM_PORTS-1:0] flush_rel_ready;
  logic        [NUM_PORTS-1:0] link_rd_ready;
  logic        [NUM_PORTS-1:0] link_rd_rsp;
  cell_t                       link_rd_data;
  logic                        credit_valid;
  frame_acct_t                 credit;
  logic        [     CELL_W:0] free_cells;
  rc_entry_t                   fin_entry;

  // Unused outputs
  logic        [NUM_PORTS-1:0] wr_ready;
  logic        [NUM_PORTS-1:0] meta_rd_ready;
  logic        [NUM_PORTS-1:0] meta_rd_rsp;
  meta_t                       meta_rd_data;
  logic        [NUM_PORTS-1:0] rd_ready;
  logic        [NUM_PORTS-1:0] rd_rsp;
  logic        [WORD_BITS-1:0] rd_data;

  kf_buf_mgr #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_CELLS(NUM_CELLS)
  ) u_dut (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_alloc_valid     (i_alloc_valid),
      .i_alloc           (i_alloc),
      .o_cell_rsp_valid  (cell_rsp_valid),
      .o_cell_rsp        (cell_rsp),
      .i_wr_valid        ('0),
      .o_wr_ready        (wr_ready),
      .i_wr_req          ('0),
      .o_fin_ready       (o_fin_ready),
      .i_meta_wr_valid   (1'b0),
      .i_meta_wr_cell    ('0),
      .i_meta_wr         ('0),
      .i_fin_valid       (i_fin_valid),
      .i_fin_cell        (i_fin_cell),
      .i_fin_entry       (fin_entry),
      .i_meta_rd_valid   ('0),
      .o_meta_rd_ready   (meta_rd_ready),
      .i_meta_rd_cell    ('0),
      .i_meta_rd_lossless('0),
      .o_meta_rd_rsp     (meta_rd_rsp),
      .o_meta_rd_data    (meta_rd_data),
      .i_link_rd_valid   (i_link_rd_valid),
      .o_link_rd_ready   (link_rd_ready),
      .i_link_rd_cell    (i_link_rd_cell),
      .i_link_rd_lossless(i_link_rd_lossless),
      .o_link_rd_rsp     (link_rd_rsp),
      .o_link_rd_data    (link_rd_data),
      .i_rd_valid        ('0),
      .o_rd_ready        (rd_ready),
      .i_rd_req          ('0),
      .i_rd_urgent       ('0),
      .o_rd_rsp          (rd_rsp),
      .o_rd_data         (rd_data),
      .i_rel_valid       (i_rel_valid),
      .o_rel_ready       (rel_ready),
      .i_rel_cell        (i_rel_cell),
      .i_flush_rel_valid (i_flush_rel_valid),
      .o_flush_rel_ready (flush_rel_ready),
      .i_flush_rel_cell  (i_flush_rel_cell),
      .o_credit_valid    (credit_valid),
      .o_credit          (credit),
      .o_free_cells      (free_cells)
  );

  // Cells going back, and frames whose count reached zero, seen inside
  logic      push;
  cell_t     push_cell;
  logic      free_valid;
  cell_t     free_cell;
  rc_entry_t free_entry;

  assign push       = u_dut.fe_push;
  assign push_cell  = u_dut.fe_push_cell;
  assign free_valid = u_dut.free_valid;
  assign free_cell  = u_dut.free_cell;
  assign free_entry = u_dut.free_entry;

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

  // Harness state
  cell_state_t [NUM_CELLS-1:0]                state_r;
  cell_state_t [NUM_CELLS-1:0]                state_nxt;
  slot_t       [NUM_CELLS-1:0]                owner_r;
  slot_t       [NUM_CELLS-1:0]                owner_nxt;

  // Per frame slot
  logic        [NUM_SLOTS-1:0]                busy_r;
  logic        [NUM_SLOTS-1:0]                busy_nxt;
  cells_t      [NUM_SLOTS-1:0]                length_r;
  cells_t      [NUM_SLOTS-1:0]                length_nxt;
  cells_t      [NUM_SLOTS-1:0]                left_r;
  cells_t      [NUM_SLOTS-1:0]                left_nxt;
  logic        [NUM_SLOTS-1:0][NUM_PORTS-1:0] owed_r;
  logic        [NUM_SLOTS-1:0][NUM_PORTS-1:0] owed_nxt;
  logic        [NUM_SLOTS-1:0]                credit_due_r;
  logic        [NUM_SLOTS-1:0]                credit_due_nxt;

  // Per ingress port
  logic        [NUM_PORTS-1:0]                building_r;
  logic        [NUM_PORTS-1:0]                building_nxt;
  slot_t       [NUM_PORTS-1:0]                build_slot_r;
  slot_t       [NUM_PORTS-1:0]                build_slot_nxt;
  addr_t       [NUM_PORTS-1:0]                build_last_r;
  addr_t       [NUM_PORTS-1:0]                build_last_nxt;

  // Grant in flight and the cell pushed last cycle
  logic                                       granted_r;
  logic                                       alloc_seen_r;
  port_t                                      alloc_port_r;
  logic                                       push_r;
  cell_t                                      push_cell_r;

  // Finish window of the frame pipeline
  // It starts full after reset, as if merges had seen the ready before, which
  // the empty count pipeline allows. A finish can then come at once, which
  // saves proof depth.
  logic        [ PIPE_LAT-1:0]                fin_ready_hist_r;

  // Frames whose count reaches zero, by head cell, in order
  logic        [COUNT_LAT-1:0]                zero_valid_r;
  addr_t       [COUNT_LAT-1:0]                zero_head_r;
  logic                                       zero_now;
  addr_t                                      zero_head;
  logic                                       zero_rel_now;
  addr_t                                      zero_rel_head;
  logic        [COUNT_LAT-1:0]                zero_valid_nxt;
  addr_t       [COUNT_LAT-1:0]                zero_head_nxt;

  logic                                       grant;
  slot_t                                      new_slot;
  logic                                       slot_left;
  slot_t                                      fin_slot;
  slot_t                                      free_slot;
  logic                                       rel_take;
  port_t                                      rel_port;
  addr_t                                      rel_head;
  slot_t                                      rel_slot;
  logic        [    NUM_W-1:0]                free_count;

  function automatic logic [PORT_W-1:0] ones(input logic [NUM_PORTS-1:0] mask);
    ones = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      ones = ones + PORT_W'(mask[p]);
    end
  endfunction

  // Lowest idle slot for a new frame
  always_comb begin
    new_slot  = '0;
    slot_left = 1'b0;
    for (int s = NUM_SLOTS - 1; s >= 0; s--) begin
      if (!busy_r[s]) begin
        new_slot  = slot_t'(s);
        slot_left = 1'b1;
      end
    end
  end

  // Finish entry, tagged with the frame slot so its credit can be matched
  always_comb begin
    fin_slot        = owner_r[i_fin_cell[ADDR_W-1:0]];
    fin_entry       = '0;
    fin_entry.cells = length_r[fin_slot];
    fin_entry.count = ones(i_fin_dest);
    fin_entry.acct  = frame_acct_t'(fin_slot);
    free_slot       = owner_r[free_cell[ADDR_W-1:0]];
  end

  // Releases accepted this cycle, of sent or flushed frames, at most one
  always_comb begin
    rel_take = |(rel_ready & i_rel_valid) || |(flush_rel_ready & i_flush_rel_valid);
    rel_port = '0;
    rel_head = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (rel_ready[p] && i_rel_valid[p]) begin
        rel_port = port_t'(p);
        rel_head = i_rel_cell[p][ADDR_W-1:0];
      end
      if (flush_rel_ready[p] && i_flush_rel_valid[p]) begin
        rel_port = port_t'(p);
        rel_head = i_flush_rel_cell[p][ADDR_W-1:0];
      end
    end
    rel_slot = owner_r[rel_head];
  end

  assign grant = i_alloc_valid && (i_alloc.pool != POOL_NONE);

  always_comb begin
    free_count = '0;
    for (int c = 0; c < NUM_CELLS; c++) begin
      free_count = free_count + NUM_W'(state_r[c] == CELL_FREE);
    end
  end

  // Harness state update
  always_comb begin
    state_nxt      = state_r;
    owner_nxt      = owner_r;
    busy_nxt       = busy_r;
    length_nxt     = length_r;
    left_nxt       = left_r;
    owed_nxt       = owed_r;
    credit_due_nxt = credit_due_r;
    building_nxt   = building_r;
    build_slot_nxt = build_slot_r;
    build_last_nxt = build_last_r;
    zero_now       = 1'b0;
    zero_head      = '0;
    zero_rel_now   = 1'b0;
    zero_rel_head  = '0;

    // A cell reaches its port, which starts a frame or links the cell on
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (cell_rsp_valid[p] && cell_rsp.ok) begin
        if (!building_r[p]) begin
          building_nxt[p]                         = 1'b1;
          build_slot_nxt[p]                       = new_slot;
          busy_nxt[new_slot]                      = 1'b1;
          length_nxt[new_slot]                    = cells_t'(1);
          owner_nxt[cell_rsp.cell_id[ADDR_W-1:0]] = new_slot;
        end else begin
          owner_nxt[cell_rsp.cell_id[ADDR_W-1:0]] = build_slot_r[p];
          length_nxt[build_slot_r[p]] = length_r[build_slot_r[p]] + cells_t'(1);
        end
        build_last_nxt[p] = cell_rsp.cell_id[ADDR_W-1:0];
        state_nxt[cell_rsp.cell_id[ADDR_W-1:0]] = CELL_BUILD;
      end
    end

    // The port ends its frame
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (i_close[p]) begin
        building_nxt[p] = 1'b0;
        for (int c = 0; c < NUM_CELLS; c++) begin
          if ((state_r[c] == CELL_BUILD) && (owner_r[c] == build_slot_r[p])) begin
            state_nxt[c] = CELL_CLOSED;
          end
        end
      end
    end

    // Finish. A frame kept nowhere is freed at once.
    if (i_fin_valid) begin
      owed_nxt[fin_slot] = i_fin_dest;
      left_nxt[fin_slot] = length_r[fin_slot];
      for (int c = 0; c < NUM_CELLS; c++) begin
        if ((state_r[c] == CELL_CLOSED) && (owner_r[c] == fin_slot)) begin
          state_nxt[c] = CELL_STORED;
        end
      end
      if (i_fin_dest == '0) begin
        zero_now  = 1'b1;
        zero_head = i_fin_cell[ADDR_W-1:0];
      end
    end

    // Release. The last one brings the count to zero.
    if (rel_take) begin
      owed_nxt[rel_slot][rel_port] = 1'b0;
      if ((owed_r[rel_slot] & ~(NUM_PORTS'(1) << rel_port)) == '0) begin
        zero_rel_now  = 1'b1;
        zero_rel_head = rel_head;
      end
    end

    // Count reached zero
    if (free_valid) begin
      credit_due_nxt[free_slot] = 1'b1;
      for (int c = 0; c < NUM_CELLS; c++) begin
        if ((state_r[c] == CELL_STORED) && (owner_r[c] == free_slot)) begin
          state_nxt[c] = CELL_PEND;
        end
      end
    end

    // A cell back on its free list
    if (push) begin
      state_nxt[push_cell[ADDR_W-1:0]] = CELL_FREE;
      left_nxt[owner_r[push_cell[ADDR_W-1:0]]] = left_r[owner_r[push_cell[ADDR_W-1:0]]] -
          cells_t'(1);
    end

    // Credit ends the frame
    if (credit_valid) begin
      credit_due_nxt[credit[SLOT_W-1:0]] = 1'b0;
      busy_nxt[credit[SLOT_W-1:0]]       = 1'b0;
    end
  end

  // Zero events, a release entering two stages later than a finish
  always_comb begin
    zero_valid_nxt = {zero_valid_r[COUNT_LAT-2:0], zero_now};
    zero_head_nxt  = {zero_head_r[COUNT_LAT-2:0], zero_head};
    if (zero_rel_now) begin
      zero_valid_nxt[COUNT_LAT-2] = 1'b1;
      zero_head_nxt[COUNT_LAT-2]  = zero_rel_head;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < NUM_CELLS; c++) begin
        state_r[c] <= CELL_FREE;
      end
      busy_r           <= '0;
      credit_due_r     <= '0;
      owed_r           <= '0;
      building_r       <= '0;
      granted_r        <= 1'b0;
      alloc_seen_r     <= 1'b0;
      push_r           <= 1'b0;
      fin_ready_hist_r <= '1;
      zero_valid_r     <= '0;
    end else begin
      state_r          <= state_nxt;
      busy_r           <= busy_nxt;
      credit_due_r     <= credit_due_nxt;
      owed_r           <= owed_nxt;
      building_r       <= building_nxt;
      granted_r        <= grant;
      alloc_seen_r     <= i_alloc_valid;
      push_r           <= push;
      fin_ready_hist_r <= {fin_ready_hist_r[PIPE_LAT-2:0], o_fin_ready};
      zero_valid_r     <= zero_valid_nxt;
    end
  end

  // Contents are guarded by the states above
  always_ff @(posedge i_clk) begin
    owner_r      <= owner_nxt;
    length_r     <= length_nxt;
    left_r       <= left_nxt;
    build_slot_r <= build_slot_nxt;
    build_last_r <= build_last_nxt;
    alloc_port_r <= i_alloc.port;
    push_cell_r  <= push_cell;
    zero_head_r  <= zero_head_nxt;
  end

  // Admission
  // One grant per port until its answer is back, never with every cell in use,
  // and a later cell of a frame names the last cell the port got.
  always_comb begin
    if (i_rst_n && i_alloc_valid) begin
      assume (32'(i_alloc.port) < NUM_PORTS);
      assume (!(alloc_seen_r && (alloc_port_r == i_alloc.port)));
      assume (!i_close[i_alloc.port[PORT_IDX_W-1:0]]);
      if (grant) begin
        assume (free_cells != '0);
      end
      if (i_alloc.first) begin
        assume (!building_r[i_alloc.port[PORT_IDX_W-1:0]]);
      end else begin
        assume (building_r[i_alloc.port[PORT_IDX_W-1:0]]);
        assume (i_alloc.prev == cell_t'(build_last_r[i_alloc.port[PORT_IDX_W-1:0]]));
        assume (32'(length_r[build_slot_r[i_alloc.port[PORT_IDX_W-1:0]]]) < MAX_FRAME_CELLS);
      end
    end
  end

  // Ingress ports end a frame that holds cells, with no answer pending
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (i_rst_n && i_close[p]) begin
        assume (building_r[p]);
        assume (!cell_rsp_valid[p]);
        assume (!(alloc_seen_r && (32'(alloc_port_r) == p)));
      end
    end
  end

  // Frame pipeline
  // A finish comes PIPE_LAT cycles after a merge, which needs the finish
  // ready, for the head cell of a closed frame.
  always_comb begin
    if (i_rst_n && i_fin_valid) begin
      assume (fin_ready_hist_r[PIPE_LAT-1]);
      assume (32'(i_fin_cell) < NUM_CELLS);
      assume (state_r[i_fin_cell[ADDR_W-1:0]] == CELL_CLOSED);
      assume (is_head(i_fin_cell));
    end
  end

  // Head cells of frames, from the per-port first cell
  logic [NUM_CELLS-1:0] head_r;
  always_ff @(posedge i_clk) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (cell_rsp_valid[p] && cell_rsp.ok) begin
        head_r[cell_rsp.cell_id[ADDR_W-1:0]] <= !building_r[p];
      end
    end
  end

  function automatic logic is_head(input cell_t cell_id);
    is_head = head_r[cell_id[ADDR_W-1:0]];
  endfunction

  // Egress ports
  // A port releases each frame it owes once, and holds the release and any
  // link read until it is taken. Links are read only in frames the port still
  // owes.
  logic  [NUM_PORTS-1:0] rel_wait_r;
  cell_t [NUM_PORTS-1:0] rel_wait_cell_r;
  logic  [NUM_PORTS-1:0] flush_wait_r;
  cell_t [NUM_PORTS-1:0] flush_wait_cell_r;
  logic  [NUM_PORTS-1:0] link_wait_r;
  cell_t [NUM_PORTS-1:0] link_wait_cell_r;
  logic  [NUM_PORTS-1:0] link_wait_lossless_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rel_wait_r   <= '0;
      flush_wait_r <= '0;
      link_wait_r  <= '0;
    end else begin
      rel_wait_r   <= i_rel_valid & ~rel_ready;
      flush_wait_r <= i_flush_rel_valid & ~flush_rel_ready;
      link_wait_r  <= i_link_rd_valid & ~link_rd_ready;
    end
  end

  always_ff @(posedge i_clk) begin
    rel_wait_cell_r <= i_rel_cell;
    flush_wait_cell_r <= i_flush_rel_cell;
    link_wait_cell_r <= i_link_rd_cell;
    link_wait_lossless_r <= i_link_rd_lossless;
  end

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (i_rst_n) begin
        if (rel_wait_r[p]) begin
          assume (i_rel_valid[p] && (i_rel_cell[p] == rel_wait_cell_r[p]));
        end
        if (link_wait_r[p]) begin
          assume (i_link_rd_valid[p] && (i_link_rd_cell[p] == link_wait_cell_r[p]) &&
                  (i_link_rd_lossless[p] == link_wait_lossless_r[p]));
        end
        if (i_rel_valid[p]) begin
          assume (32'(i_rel_cell[p]) < NUM_CELLS);
          assume (state_r[i_rel_cell[p][ADDR_W-1:0]] == CELL_STORED);
          assume (is_head(i_rel_cell[p]));
          assume (owed_r[owner_r[i_rel_cell[p][ADDR_W-1:0]]][p]);
        end
        if (flush_wait_r[p]) begin
          assume (i_flush_rel_valid[p] && (i_flush_rel_cell[p] == flush_wait_cell_r[p]));
        end
        if (i_flush_rel_valid[p]) begin
          assume (32'(i_flush_rel_cell[p]) < NUM_CELLS);
          assume (state_r[i_flush_rel_cell[p][ADDR_W-1:0]] == CELL_STORED);
          assume (is_head(i_flush_rel_cell[p]));
          assume (owed_r[owner_r[i_flush_rel_cell[p][ADDR_W-1:0]]][p]);
          // A port releases a frame on one channel only
          assume (!(i_rel_valid[p] && (i_rel_cell[p] == i_flush_rel_cell[p])));
        end
        if (i_link_rd_valid[p]) begin
          assume (32'(i_link_rd_cell[p]) < NUM_CELLS);
          assume (state_r[i_link_rd_cell[p][ADDR_W-1:0]] == CELL_STORED);
          assume (owed_r[owner_r[i_link_rd_cell[p][ADDR_W-1:0]]][p]);
        end
      end
    end
  end

  // Properties
  always_ff @(posedge i_clk) begin
    if (started_r && i_rst_n && CHECKS[0]) begin
      // Every cell handed out is free, and the answer follows its grant
      a_alloc_answer :
      assert (cell_rsp_valid == (alloc_seen_r ? (NUM_PORTS'(1) << alloc_port_r) : '0));
      a_alloc_ok : assert (!alloc_seen_r || (cell_rsp.ok == granted_r));
      a_alloc_free :
      assert (!(granted_r && cell_rsp.ok) ||
              ((32'(cell_rsp.cell_id) < NUM_CELLS) &&
               (state_r[cell_rsp.cell_id[ADDR_W-1:0]] == CELL_FREE) &&
               !(push_r && (push_cell_r == cell_rsp.cell_id))));

      // Only a cell of a freed frame goes back, once
      a_push_pending :
      assert (!push || ((32'(push_cell) < NUM_CELLS) &&
                        (state_r[push_cell[ADDR_W-1:0]] == CELL_PEND)));

      // The free lists hold exactly the free cells
      a_free_count : assert (32'(free_cells) == (32'(free_count) - 32'(granted_r)));

      // One credit per freed frame, after its last cell is back
      a_credit_once :
      assert (!credit_valid ||
              ((32'(credit) < NUM_SLOTS) && credit_due_r[credit[SLOT_W-1:0]] &&
               (left_r[credit[SLOT_W-1:0]] == '0)));
    end

    if (started_r && i_rst_n && CHECKS[1]) begin
      // A frame is freed exactly once, COUNT_LAT cycles after the finish or
      // COUNT_LAT - 2 cycles after the release that leaves it owed nowhere,
      // with its own entry. A release is never picked in the cycle that the
      // finish leaves its flop, so the two never meet in one stage.
      a_zero_apart : assert (!(zero_valid_r[COUNT_LAT-3] && zero_rel_now));
      a_free_when_zero : assert (free_valid == zero_valid_r[COUNT_LAT-1]);
      a_free_frame : assert (!free_valid || (free_cell == cell_t'(zero_head_r[COUNT_LAT-1])));
      a_free_entry :
      assert (!free_valid || ((free_entry.cells == length_r[free_slot]) &&
                              (free_entry.acct == frame_acct_t'(free_slot))));
    end
  end

  // Harness sanity
  always_ff @(posedge i_clk) begin
    if (started_r && i_rst_n) begin
      h_slot_left : assert (!(cell_rsp_valid != '0) || !cell_rsp.ok || slot_left);
    end
  end

  // Reachability
  logic [NUM_CELLS-1:0] reused_r;
  logic [NUM_CELLS-1:0][1:0] fin_count_r;
  logic [NUM_SLOTS-1:0] flush_freed_r;

  always_ff @(posedge i_clk) begin
    if (free_valid) begin
      flush_freed_r[free_slot] <= u_dut.free_flush;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_fin_valid) begin
      fin_count_r[i_fin_cell[ADDR_W-1:0]] <= 2'(ones(i_fin_dest));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reused_r <= '0;
    end else if (push) begin
      reused_r[push_cell[ADDR_W-1:0]] <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (started_r && i_rst_n) begin
      c_credit : cover (credit_valid);
      c_reuse : cover (granted_r && cell_rsp.ok && reused_r[cell_rsp.cell_id[ADDR_W-1:0]]);
      c_two_releases : cover (free_valid && (fin_count_r[free_cell[ADDR_W-1:0]] == 2'd2));
      c_flush_free : cover (free_valid && u_dut.free_flush);
      c_flush_credit : cover (credit_valid && flush_freed_r[credit[SLOT_W-1:0]]);
      c_all_in_use : cover (free_cells == '0);
    end
  end

endmodule
