// Free list of one cell bank
//
// Cells never used since reset come from a counter, so the list needs no
// initialization. Freed cells go into a small prefetch store when it has room
// and otherwise into a FIFO in RAM, which refills the store one read per cycle.
// Allocation always pops from the counter or the store, which keeps the store
// non-empty whenever the bank holds a free cell. The order of reuse is free.
module kf_buf_free
  import kf_tm_pkg::*;
#(
    parameter  int BANK       = 0,
    parameter  int BANK_CELLS = kf_tm_pkg::NUM_CELLS / NUM_BANKS,
    localparam int BANK_IDX_W = $clog2(BANK_CELLS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Allocation
    input  logic  i_pop,
    output logic  o_avail,
    output cell_t o_cell,

    // Free engine
    input logic  i_push,
    input cell_t i_push_cell,

    output logic [BANK_IDX_W:0] o_count
);

  // Four entries cover the read loop of four cycles (issue, RAM, output,
  // capture), so pops at one per cycle never find the store empty
  localparam int PRE_DEPTH = 4;
  localparam int PRE_CNT_W = $clog2(PRE_DEPTH + 1);
  localparam logic [PRE_CNT_W-1:0] PRE_FULL = PRE_CNT_W'(PRE_DEPTH);

  typedef logic [BANK_IDX_W-1:0] idx_t;
  typedef logic [BANK_IDX_W:0] cnt_t;

  // Never-used counter
  cnt_t                 fresh_r;
  cnt_t                 fresh_nxt;
  logic                 fresh_left;

  // Prefetch store
  logic [PRE_DEPTH-1:0] pre_valid_r;
  logic [PRE_DEPTH-1:0] pre_valid_nxt;
  idx_t                 pre_idx_r     [PRE_DEPTH];
  idx_t                 pre_idx_nxt   [PRE_DEPTH];
  logic [PRE_DEPTH-1:0] pre_pop_slot;
  logic [PRE_DEPTH-1:0] pre_open;
  idx_t                 pre_head;
  logic                 pre_pop;
  logic [PRE_CNT_W-1:0] pre_count;
  logic [PRE_CNT_W-1:0] held;
  logic [PRE_CNT_W-1:0] held_stay;
  logic [PRE_CNT_W-1:0] held_popped;
  logic                 bypass_stay;
  logic                 bypass_popped;
  logic                 refill_stay;
  logic                 refill_popped;

  // RAM FIFO
  idx_t                 head_r;
  idx_t                 head_nxt;
  idx_t                 tail_r;
  idx_t                 tail_nxt;
  cnt_t                 ram_used_r;
  cnt_t                 ram_used_nxt;
  logic                 ram_wr_r;
  logic                 ram_wr_nxt;
  idx_t                 ram_wr_addr_r;
  idx_t                 ram_wr_data_r;
  logic                 ram_rd_r;
  logic                 ram_rd_nxt;
  idx_t                 ram_rd_addr_r;
  idx_t                 ram_rd_data;
  logic                 ram_out_r;
  logic                 cap_valid_r;
  idx_t                 cap_idx_r;

  logic                 bypass;

  cnt_t                 count_r;
  cnt_t                 count_nxt;

  assign fresh_left = (fresh_r != cnt_t'(BANK_CELLS));

  // Store head and the pop
  always_comb begin
    pre_pop_slot = '0;
    pre_head     = '0;
    for (int i = PRE_DEPTH - 1; i >= 0; i--) begin
      if (pre_valid_r[i]) begin
        pre_pop_slot = PRE_DEPTH'(1) << i;
        pre_head     = pre_idx_r[i];
      end
    end
    pre_pop   = i_pop && !fresh_left;
    pre_count = '0;
    for (int i = 0; i < PRE_DEPTH; i++) begin
      pre_count = pre_count + PRE_CNT_W'(pre_valid_r[i]);
    end
  end

  assign o_avail = fresh_left || (|pre_valid_r);
  assign o_cell = cell_t'({fresh_left ? fresh_r[BANK_IDX_W-1:0] : pre_head, BANK[0]});
  assign fresh_nxt = fresh_r + cnt_t'(i_pop && fresh_left);

  // Entries held or on their way to the store after this cycle's pop. A pushed
  // cell goes straight into the store while this leaves room.
  //
  // The bypass and the refill read are worked out for both outcomes of the
  // pop, which then only selects one. The pop comes from the admission grant
  // late in the cycle and must not pass the adders on its way to the pointers.
  always_comb begin
    held_stay = pre_count + PRE_CNT_W'(ram_rd_r) + PRE_CNT_W'(ram_out_r) + PRE_CNT_W'(cap_valid_r);
    held_popped = held_stay - PRE_CNT_W'(1);
    bypass_stay = i_push && (held_stay < PRE_FULL);
    bypass_popped = i_push && (held_popped < PRE_FULL);
    refill_stay = (ram_used_r != '0) && ((held_stay + PRE_CNT_W'(bypass_stay)) < PRE_FULL);
    refill_popped = (ram_used_r != '0) && ((held_popped + PRE_CNT_W'(bypass_popped)) < PRE_FULL);

    held = pre_pop ? held_popped : held_stay;
    bypass = pre_pop ? bypass_popped : bypass_stay;
    ram_wr_nxt = i_push && !bypass;
    ram_rd_nxt = pre_pop ? refill_popped : refill_stay;
  end

  // Store update. The capture and the bypass may both fill a slot in one
  // cycle, and either may take the slot the pop frees.
  always_comb begin
    pre_valid_nxt = pre_valid_r & ~(pre_pop ? pre_pop_slot : '0);
    for (int i = 0; i < PRE_DEPTH; i++) begin
      pre_idx_nxt[i] = pre_idx_r[i];
    end
    pre_open = ~pre_valid_nxt;
    if (cap_valid_r) begin
      for (int i = PRE_DEPTH - 1; i >= 0; i--) begin
        if (pre_open[i]) begin
          pre_open = PRE_DEPTH'(1) << i;
        end
      end
      for (int i = 0; i < PRE_DEPTH; i++) begin
        if (pre_open[i]) begin
          pre_valid_nxt[i] = 1'b1;
          pre_idx_nxt[i]   = cap_idx_r;
        end
      end
    end
    pre_open = ~pre_valid_nxt;
    if (bypass) begin
      for (int i = PRE_DEPTH - 1; i >= 0; i--) begin
        if (pre_open[i]) begin
          pre_open = PRE_DEPTH'(1) << i;
        end
      end
      for (int i = 0; i < PRE_DEPTH; i++) begin
        if (pre_open[i]) begin
          pre_valid_nxt[i] = 1'b1;
          pre_idx_nxt[i]   = i_push_cell[BANK_IDX_W:1];
        end
      end
    end
  end

  // RAM pointers. An entry counts from the cycle its push arrives, so it can
  // be read the cycle after its RAM write and the store refills without a gap.
  always_comb begin
    tail_nxt     = tail_r + idx_t'(ram_wr_nxt);
    head_nxt     = head_r + idx_t'(ram_rd_nxt);
    ram_used_nxt = ram_used_r + cnt_t'(ram_wr_nxt) - cnt_t'(ram_rd_nxt);
    count_nxt    = count_r + cnt_t'(i_push) - cnt_t'(i_pop);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fresh_r     <= '0;
      pre_valid_r <= '0;
      head_r      <= '0;
      tail_r      <= '0;
      ram_used_r  <= '0;
      ram_wr_r    <= 1'b0;
      ram_rd_r    <= 1'b0;
      ram_out_r   <= 1'b0;
      cap_valid_r <= 1'b0;
      count_r     <= cnt_t'(BANK_CELLS);
    end else begin
      fresh_r     <= fresh_nxt;
      pre_valid_r <= pre_valid_nxt;
      head_r      <= head_nxt;
      tail_r      <= tail_nxt;
      ram_used_r  <= ram_used_nxt;
      ram_wr_r    <= ram_wr_nxt;
      ram_rd_r    <= ram_rd_nxt;
      ram_out_r   <= ram_rd_r;
      cap_valid_r <= ram_out_r;
      count_r     <= count_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < PRE_DEPTH; i++) begin
      pre_idx_r[i] <= pre_idx_nxt[i];
    end
    if (ram_wr_nxt) begin
      ram_wr_addr_r <= tail_r;
      ram_wr_data_r <= i_push_cell[BANK_IDX_W:1];
    end
    if (ram_rd_nxt) begin
      ram_rd_addr_r <= head_r;
    end
    cap_idx_r <= ram_rd_data;
  end

  // Reads are held off in reset. The enable flops power up random, and a
  // read meeting a random write of one address is undefined on the macro.
  kf_ram_1r1w #(
      .DEPTH(BANK_CELLS),
      .WIDTH(BANK_IDX_W)
  ) u_ram (
      .i_clk    (i_clk),
      .i_wr_en  (ram_wr_r),
      .i_wr_addr(ram_wr_addr_r),
      .i_wr_data(ram_wr_data_r),
      .i_rd_en  (ram_rd_r && i_rst_n),
      .i_rd_addr(ram_rd_addr_r),
      .o_rd_data(ram_rd_data)
  );

  assign o_count = count_r;

`ifndef SYNTHESIS
  a_pop_avail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_avail);
  a_push_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> (i_push_cell[0] == BANK[0]));
  a_push_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |->
                   (int'(i_push_cell) < 2 * BANK_CELLS));
  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(count_r) <= BANK_CELLS);
  a_ram_used_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(ram_used_r) <= BANK_CELLS);
  a_store_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (held + PRE_CNT_W'(bypass)) <= PRE_FULL);
  // Every free cell can be popped at once
  a_free_means_avail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (count_r != '0) |-> o_avail);
  a_count_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   count_r == (cnt_t'(BANK_CELLS) - fresh_r + cnt_t'(pre_count) + ram_used_r +
                               cnt_t'(ram_rd_r) + cnt_t'(ram_out_r) + cnt_t'(cap_valid_r)));

  // Debug map of free cells, to catch a cell freed twice or handed out twice
  logic [BANK_CELLS-1:0] free_map_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_map_r <= '1;
    end else begin
      if (i_pop) begin
        free_map_r[o_cell[BANK_IDX_W:1]] <= 1'b0;
      end
      if (i_push) begin
        free_map_r[i_push_cell[BANK_IDX_W:1]] <= 1'b1;
      end
    end
  end
  a_pop_was_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> free_map_r[o_cell[BANK_IDX_W:1]]);
  a_push_not_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |->
                   !free_map_r[i_push_cell[BANK_IDX_W:1]]);
  a_push_not_popped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_push && i_pop) |->
                   (i_push_cell != o_cell));
  a_map_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(free_map_r) == int'(count_r));
`endif

endmodule
