// Egress queues of one port.
// Eight class queues are linked lists of frames by head cell, with head, tail
// and count in flops and the next-frame pointers in a RAM indexed by head cell.
// A dequeue answers with the head at once and fetches the new head from the
// RAM, so the port takes no other dequeue until every head is valid again.
module kf_que_port
  import kf_tm_pkg::*;
#(
    /* verilator lint_off VARHIDDEN */
    // The cell count is a parameter so reduced builds can shrink it
    parameter int NUM_CELLS = kf_tm_pkg::NUM_CELLS
    /* verilator lint_on VARHIDDEN */
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic   i_enq_valid,
    input class_t i_enq_class,
    input cell_t  i_enq_cell,

    output logic   o_deq_ready,
    input  logic   i_deq_valid,
    input  class_t i_deq_class,
    output logic   o_deq_rsp_valid,
    output cell_t  o_deq_cell,

    output logic [NUM_CLASSES-1:0] o_nonempty
);

  localparam int ADDR_W = $clog2(NUM_CELLS);
  localparam int COUNT_W = $clog2(NUM_CELLS + 1);

  typedef logic [COUNT_W-1:0] count_t;

  // Queue state
  cell_t  [NUM_CLASSES-1:0] head_r;
  cell_t  [NUM_CLASSES-1:0] head_nxt;
  cell_t  [NUM_CLASSES-1:0] tail_r;
  cell_t  [NUM_CLASSES-1:0] tail_nxt;
  count_t [NUM_CLASSES-1:0] count_r;
  count_t [NUM_CLASSES-1:0] count_nxt;

  // Dequeue response and head refill
  logic                     rsp_valid_r;
  logic                     rsp_valid_nxt;
  cell_t                    rsp_cell_r;
  cell_t                    rsp_cell_nxt;
  class_t                   refill_class_r;
  class_t                   refill_class_nxt;
  logic                     refill_read_r;
  logic                     refill_read_nxt;
  logic                     refill_data_r;
  logic                     refill_data_nxt;
  logic                     refill_head_r;
  logic                     refill_head_nxt;
  cell_t                    refill_next_r;
  cell_t                    refill_next_nxt;

  // Link write, one cycle behind the enqueue
  logic                     link_wr_r;
  logic                     link_wr_nxt;
  cell_t                    link_wr_addr_r;
  cell_t                    link_wr_addr_nxt;
  cell_t                    link_wr_data_r;
  cell_t                    link_wr_data_nxt;

  logic                     deq;
  logic                     deq_last;
  logic   [NUM_CLASSES-1:0] deq_hit;
  logic   [NUM_CLASSES-1:0] enq_hit;
  logic   [NUM_CLASSES-1:0] count_one;
  count_t [NUM_CLASSES-1:0] count_up;
  count_t [NUM_CLASSES-1:0] count_down;
  logic                     enq_same;
  logic                     enq_joins_empty;
  cell_t                    ram_rd_data;

  // Next-frame RAM
  // Both RAM ports are driven from flops: the link write waits one cycle
  // after its enqueue, and the head refill reads with the registered head.
  kf_ram_1r1w #(
      .DEPTH(NUM_CELLS),
      .WIDTH(CELL_W)
  ) u_next_ram (
      .i_clk    (i_clk),
      .i_wr_en  (link_wr_r),
      .i_wr_addr(link_wr_addr_r[ADDR_W-1:0]),
      .i_wr_data(link_wr_data_r),
      .i_rd_en  (refill_read_r),
      .i_rd_addr(rsp_cell_r[ADDR_W-1:0]),
      .o_rd_data(ram_rd_data)
  );

  // Dequeue and enqueue on one class
  // When the last frame of a queue leaves in the cycle a new one arrives,
  // the new frame becomes the head directly. Neither the RAM read nor the
  // link write is issued then, because both would address the leaving head.
  // The dequeue class arrives late from the scheduler, so it only selects
  // among per-class results that are computed from flops in parallel.
  always_comb begin
    deq = i_deq_valid && o_deq_ready;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      deq_hit[c]    = deq && (i_deq_class == class_t'(c));
      enq_hit[c]    = i_enq_valid && (i_enq_class == class_t'(c));
      count_one[c]  = (count_r[c] == count_t'(1));
      count_up[c]   = count_r[c] + 1'b1;
      count_down[c] = count_r[c] - 1'b1;
    end
    deq_last        = |(deq_hit & count_one);
    enq_same        = |(deq_hit & enq_hit);
    enq_joins_empty = i_enq_valid && ((count_r[i_enq_class] == '0) || (enq_same && deq_last));
  end

  // Queue state
  always_comb begin
    head_nxt  = head_r;
    tail_nxt  = tail_r;
    count_nxt = count_r;

    if (refill_head_r) begin
      head_nxt[refill_class_r] = refill_next_r;
    end

    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (enq_hit[c] && !deq_hit[c]) begin
        count_nxt[c] = count_up[c];
      end else if (deq_hit[c] && !enq_hit[c]) begin
        count_nxt[c] = count_down[c];
      end
    end

    if (i_enq_valid) begin
      tail_nxt[i_enq_class] = i_enq_cell;
      if (enq_joins_empty) begin
        head_nxt[i_enq_class] = i_enq_cell;
      end
    end
  end

  // Link write
  always_comb begin
    link_wr_nxt      = i_enq_valid && !enq_joins_empty;
    link_wr_addr_nxt = tail_r[i_enq_class];
    link_wr_data_nxt = i_enq_cell;
  end

  // Response and refill
  always_comb begin
    rsp_valid_nxt    = deq;
    rsp_cell_nxt     = deq ? head_r[i_deq_class] : rsp_cell_r;
    refill_read_nxt  = deq && !deq_last;
    refill_class_nxt = deq ? i_deq_class : refill_class_r;
    refill_data_nxt  = refill_read_r;
    refill_head_nxt  = refill_data_r;
    refill_next_nxt  = refill_data_r ? ram_rd_data : refill_next_r;
  end

  always_comb begin
    o_deq_ready     = !(refill_read_r || refill_data_r || refill_head_r);
    o_deq_rsp_valid = rsp_valid_r;
    o_deq_cell      = rsp_cell_r;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      o_nonempty[c] = (count_r[c] != '0);
    end
  end

  // Control state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r       <= '0;
      rsp_valid_r   <= 1'b0;
      refill_read_r <= 1'b0;
      refill_data_r <= 1'b0;
      refill_head_r <= 1'b0;
      link_wr_r     <= 1'b0;
    end else begin
      count_r       <= count_nxt;
      rsp_valid_r   <= rsp_valid_nxt;
      refill_read_r <= refill_read_nxt;
      refill_data_r <= refill_data_nxt;
      refill_head_r <= refill_head_nxt;
      link_wr_r     <= link_wr_nxt;
    end
  end

  // Pointers need no reset, the counts guard them
  always_ff @(posedge i_clk) begin
    head_r         <= head_nxt;
    tail_r         <= tail_nxt;
    rsp_cell_r     <= rsp_cell_nxt;
    refill_class_r <= refill_class_nxt;
    refill_next_r  <= refill_next_nxt;
    link_wr_addr_r <= link_wr_addr_nxt;
    link_wr_data_r <= link_wr_data_nxt;
  end

`ifndef SYNTHESIS
  // Reference lists
  // Each queue is mirrored as a list of head cells, so the count and every
  // dequeued cell can be checked against it.
  cell_t model_list[NUM_CLASSES][$];
  int    model_size[NUM_CLASSES];
  cell_t model_front_r;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        model_list[c].delete();
      end
    end else begin
      if (deq && (model_list[i_deq_class].size() != 0)) begin
        model_front_r <= model_list[i_deq_class].pop_front();
      end
      if (i_enq_valid) begin
        model_list[i_enq_class].push_back(i_enq_cell);
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      model_size[c] = model_list[c].size();
    end
  end

  a_deq_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_deq_valid |-> o_deq_ready);

  a_deq_not_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_deq_valid |-> (count_r[i_deq_class] != '0));

  a_enq_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_enq_valid |-> (count_r[i_enq_class] < count_t'(NUM_CELLS)));

  a_deq_cell :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_deq_rsp_valid |-> (o_deq_cell == model_front_r));

  a_no_collision :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (link_wr_r && refill_read_r) |-> (link_wr_addr_r != rsp_cell_r));

  a_refill_one_class :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   refill_head_r |-> !(i_enq_valid && (i_enq_class == refill_class_r) &&
                                       enq_joins_empty));

  a_refill_not_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   refill_head_r |-> (count_r[refill_class_r] != '0));

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class_checks
    a_count_matches_list :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(count_r[c]) == model_size[c]);

    a_single_frame_ends :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     ((count_r[c] == count_t'(1)) &&
                      (o_deq_ready || (refill_class_r != class_t'(c)))) |->
                     (head_r[c] == tail_r[c]));
  end
`endif

endmodule
