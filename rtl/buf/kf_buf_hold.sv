// Holding buffer of one bank
//
// Lossless words that the other bank's lane took for this bank wait here in
// order until a drain writes them into the bank. A push places its word at
// the tail and a drain takes the head. Every entry's address and valid bit
// leave the module, because the arbiter compares each read and write request
// with all of them.
module kf_buf_hold #(
    parameter int ADDR_W = 16,
    parameter int DATA_W = 256,
    parameter int DEPTH  = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic              i_push,
    input logic [ADDR_W-1:0] i_push_addr,
    input logic [DATA_W-1:0] i_push_data,
    input logic              i_pop,

    output logic [ DEPTH-1:0]             o_valid,
    output logic [ DEPTH-1:0]             o_stay,
    output logic [ DEPTH-1:0][ADDR_W-1:0] o_addr,
    output logic [ADDR_W-1:0]             o_head_addr,
    output logic [DATA_W-1:0]             o_head_data,
    output logic                          o_room,
    output logic                          o_avail
);

  localparam int IDX_W = $clog2(DEPTH);

  // The pointers wrap by overflow
  if (DEPTH != 2 ** IDX_W) begin : g_depth_check
    $error("kf_buf_hold: DEPTH %0d is not a power of two", DEPTH);
  end

  logic [ DEPTH-1:0]             valid_r;
  logic [ DEPTH-1:0][ADDR_W-1:0] addr_r;
  logic [DATA_W-1:0]             data_r     [DEPTH];
  logic [ IDX_W-1:0]             head_r;
  logic [ IDX_W-1:0]             tail_r;
  logic [ IDX_W-1:0]             after_head;
  logic [ IDX_W-1:0]             after_tail;

  assign after_head = head_r + 1'b1;
  assign after_tail = tail_r + 1'b1;

  // Occupancy from the valid bits. The held words always run from the head
  // without a gap, so the tail entry is valid only when the buffer is full,
  // the entry after the tail only when at most one is free, and the entry
  // after the head only when two or more are held.
  assign o_room = !valid_r[tail_r] && !(i_push && valid_r[after_tail]);
  assign o_avail = i_pop ? valid_r[after_head] : valid_r[head_r];

  // Entries that stay after this cycle's drain
  always_comb begin
    o_stay = valid_r;
    if (i_pop) begin
      o_stay[head_r] = 1'b0;
    end
  end

  assign o_valid = valid_r;
  assign o_addr = addr_r;
  assign o_head_addr = addr_r[head_r];
  assign o_head_data = data_r[head_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      head_r  <= '0;
      tail_r  <= '0;
    end else begin
      if (i_push) begin
        valid_r[tail_r] <= 1'b1;
        tail_r <= after_tail;
      end
      if (i_pop) begin
        valid_r[head_r] <= 1'b0;
        head_r <= after_head;
      end
    end
  end

  // Entries, guarded by the valid bits
  always_ff @(posedge i_clk) begin
    if (i_push) begin
      addr_r[tail_r] <= i_push_addr;
      data_r[tail_r] <= i_push_data;
    end
  end

`ifndef SYNTHESIS
  // Valid bits expected from the head and the tail
  logic [DEPTH-1:0] ring;

  always_comb begin
    for (int e = 0; e < DEPTH; e++) begin
      ring[e] = IDX_W'(e - int'(head_r)) < IDX_W'(tail_r - head_r);
    end
    if (head_r == tail_r) begin
      ring = valid_r[head_r] ? '1 : '0;
    end
  end

  a_hold_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r == ring);
  a_hold_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> !valid_r[tail_r]);
  a_drain_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> valid_r[head_r]);
`endif

endmodule
