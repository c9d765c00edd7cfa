// Cell banks and their word arbiter
//
// Each cycle we pick at most one word read and one word write. A read goes
// from its pick straight into the bank flops, while a write waits one cycle in
// the write slot flops, because its data is taken from the port in the cycle
// after the pick. The read therefore shares its bank cycle with the write
// picked in the cycle before and takes the other bank. Reads held back by that
// write steer the next write pick to the other bank, unless lossless writes
// wait there and no lossless read does. A write left waiting is picked in the
// next cycle, because then no write holds a bank, so reads and writes that want
// one bank take turns. Read data leaves through a flop after the bank select.
module kf_buf_arb
  import kf_tm_pkg::*;
#(
    /* verilator lint_off VARHIDDEN */
    // Sizes shadow the package defaults so reduced builds can set them
    parameter  int NUM_PORTS  = kf_tm_pkg::NUM_PORTS,
    /* verilator lint_on VARHIDDEN */
    parameter  int BANK_CELLS = kf_tm_pkg::NUM_CELLS / NUM_BANKS,
    localparam int PORT_IDX_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic    [NUM_PORTS-1:0] i_wr_valid,
    output logic    [NUM_PORTS-1:0] o_wr_ready,
    input  wr_req_t [NUM_PORTS-1:0] i_wr_req,

    input  logic    [NUM_PORTS-1:0] i_rd_valid,
    output logic    [NUM_PORTS-1:0] o_rd_ready,
    input  rd_req_t [NUM_PORTS-1:0] i_rd_req,
    output logic    [NUM_PORTS-1:0] o_rd_rsp,
    output logic    [WORD_BITS-1:0] o_rd_data
);

  localparam int BANK_IDX_W = $clog2(BANK_CELLS);
  localparam int WORD_ADDR_W = BANK_IDX_W + WORD_IDX_W;
  localparam int WORD_DEPTH = BANK_CELLS * WORDS_PER_CELL;

  typedef logic [WORD_ADDR_W-1:0] word_addr_t;

  function automatic word_addr_t word_addr(input logic [BANK_IDX_W-1:0] index,
                                           input logic [WORD_IDX_W-1:0] word);
    word_addr = {index, word};
  endfunction

  // Request banks and classes
  logic       [ NUM_PORTS-1:0] rd_bank;
  logic       [ NUM_PORTS-1:0] rd_lossless;
  logic       [ NUM_PORTS-1:0] wr_bank;
  logic       [ NUM_PORTS-1:0] wr_lossless;

  // Write picked in the cycle before, waiting for its data
  logic                        slot_valid_r;
  logic                        slot_bank_r;
  word_addr_t                  slot_addr_r;
  logic       [ NUM_PORTS-1:0] wr_grant_r;
  logic       [ WORD_BITS-1:0] wr_data;

  // Reads held back by the slot write, and the steer of the next write
  logic       [ NUM_PORTS-1:0] rd_slot_bank;
  logic       [ NUM_PORTS-1:0] wr_slot_bank;
  logic       [ NUM_PORTS-1:0] rd_held;
  logic                        rd_held_lossless;
  logic                        wr_held_lossless;
  logic                        read_first;

  // Read pick
  logic       [ NUM_PORTS-1:0] rd_cand;
  logic       [ NUM_PORTS-1:0] rd_grant;
  logic       [PORT_IDX_W-1:0] rd_index;
  logic                        rd_go;
  logic                        rd_go_bank;
  rd_req_t                     rd_sel;
  logic       [ NUM_PORTS-1:0] rd_served;

  // Write pick
  logic       [ NUM_PORTS-1:0] wr_cand;
  logic       [ NUM_PORTS-1:0] wr_grant;
  logic       [PORT_IDX_W-1:0] wr_index;
  logic                        wr_go;
  cell_t                       wr_sel_cell;
  logic       [WORD_IDX_W-1:0] wr_sel_word;
  logic                        wr_sel_lossless;

  // Bank inputs, straight from flops
  logic       [ NUM_BANKS-1:0] bank_en_r;
  logic       [ NUM_BANKS-1:0] bank_en_nxt;
  logic       [ NUM_BANKS-1:0] bank_we_r;
  logic       [ NUM_BANKS-1:0] bank_we_nxt;
  word_addr_t [ NUM_BANKS-1:0] bank_addr_r;
  word_addr_t [ NUM_BANKS-1:0] bank_addr_nxt;
  logic       [ WORD_BITS-1:0] wdata_r;
  logic       [ WORD_BITS-1:0] wdata_nxt;
  logic       [ WORD_BITS-1:0] bank_rdata       [NUM_BANKS];

  // Read response pipe: RAM cycle, RAM output, capture, output
  logic       [ NUM_PORTS-1:0] rsp_ram_r;
  logic       [ NUM_PORTS-1:0] rsp_out_r;
  logic       [ NUM_PORTS-1:0] rsp_cap_r;
  logic       [ NUM_PORTS-1:0] rsp_r;
  logic                        bank_ram_r;
  logic                        bank_out_r;
  logic                        bank_cap_r;
  logic       [ WORD_BITS-1:0] cap_r            [NUM_BANKS];
  logic       [ WORD_BITS-1:0] rd_data_r;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      rd_bank[p]     = i_rd_req[p].cell_id[0];
      rd_lossless[p] = i_rd_req[p].lossless;
      wr_bank[p]     = i_wr_req[p].cell_id[0];
      wr_lossless[p] = i_wr_req[p].lossless;
    end
  end

  // Steer. Reads in the slot write's bank wait this cycle and get the next
  // bank cycle there, unless only the writes for that bank are lossless.
  always_comb begin
    rd_slot_bank     = slot_bank_r ? rd_bank : ~rd_bank;
    wr_slot_bank     = slot_bank_r ? wr_bank : ~wr_bank;
    rd_held          = slot_valid_r ? (i_rd_valid & rd_slot_bank) : '0;
    rd_held_lossless = |(rd_held & rd_lossless);
    wr_held_lossless = |(i_wr_valid & wr_slot_bank & wr_lossless);
    read_first       = (rd_held != '0) && (rd_held_lossless || !wr_held_lossless);
  end

  // Read side
  assign rd_cand = i_rd_valid & ~rd_held;

  kf_buf_rr #(
      .WIDTH(NUM_PORTS)
  ) u_rd_rr (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_req   (rd_cand),
      .i_first (rd_lossless),
      .i_update(1'b1),
      .o_grant (rd_grant),
      .o_index (rd_index),
      .o_valid (rd_go)
  );

  always_comb begin
    rd_sel     = i_rd_req[rd_index];
    rd_go_bank = |(rd_grant & rd_bank);
    rd_served  = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      rd_served[p] = rd_go && i_rd_valid[p] && (i_rd_req[p].cell_id == rd_sel.cell_id) &&
          (i_rd_req[p].word == rd_sel.word);
    end
  end

  // Write side
  assign wr_cand = read_first ? (i_wr_valid & ~wr_slot_bank) : i_wr_valid;

  kf_buf_rr #(
      .WIDTH(NUM_PORTS)
  ) u_wr_rr (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_req   (wr_cand),
      .i_first (wr_lossless),
      .i_update(1'b1),
      .o_grant (wr_grant),
      .o_index (wr_index),
      .o_valid (wr_go)
  );

  assign wr_sel_cell     = i_wr_req[wr_index].cell_id;
  assign wr_sel_word     = i_wr_req[wr_index].word;
  assign wr_sel_lossless = i_wr_req[wr_index].lossless;

  assign o_rd_ready      = rd_served;
  assign o_wr_ready      = wr_grant;

  // Bank requests: the slot write and the read just picked, never in one bank
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      bank_en_nxt[b]   = 1'b0;
      bank_we_nxt[b]   = 1'b0;
      bank_addr_nxt[b] = bank_addr_r[b];
      if (slot_valid_r && (slot_bank_r == b[0])) begin
        bank_en_nxt[b]   = 1'b1;
        bank_we_nxt[b]   = 1'b1;
        bank_addr_nxt[b] = slot_addr_r;
      end else if (rd_go && (rd_go_bank == b[0])) begin
        bank_en_nxt[b]   = 1'b1;
        bank_addr_nxt[b] = word_addr(rd_sel.cell_id[BANK_IDX_W:1], rd_sel.word);
      end
    end
  end

  // Write data of the slot write. The port still holds it, because its ready
  // comes in this cycle, and the select starts at a flop.
  always_comb begin
    wr_data = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      wr_data = wr_data | (wr_grant_r[p] ? i_wr_req[p].data : '0);
    end
    wdata_nxt = slot_valid_r ? wr_data : wdata_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_valid_r <= 1'b0;
      wr_grant_r   <= '0;
      bank_en_r    <= '0;
      bank_we_r    <= '0;
      rsp_ram_r    <= '0;
      rsp_out_r    <= '0;
      rsp_cap_r    <= '0;
      rsp_r        <= '0;
    end else begin
      slot_valid_r <= wr_go;
      wr_grant_r   <= wr_grant;
      bank_en_r    <= bank_en_nxt;
      bank_we_r    <= bank_we_nxt;
      rsp_ram_r    <= rd_served;
      rsp_out_r    <= rsp_ram_r;
      rsp_cap_r    <= rsp_out_r;
      rsp_r        <= rsp_cap_r;
    end
  end

  // Datapath flops, qualified by the control flops above
  always_ff @(posedge i_clk) begin
    slot_bank_r <= wr_sel_cell[0];
    slot_addr_r <= word_addr(wr_sel_cell[BANK_IDX_W:1], wr_sel_word);
    bank_addr_r <= bank_addr_nxt;
    wdata_r     <= wdata_nxt;
    bank_ram_r  <= rd_go_bank;
    bank_out_r  <= bank_ram_r;
    bank_cap_r  <= bank_out_r;
  end

  // Banks
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    kf_ram_1p #(
        .DEPTH(WORD_DEPTH),
        .WIDTH(WORD_BITS)
    ) u_ram (
        .i_clk  (i_clk),
        .i_en   (bank_en_r[b]),
        .i_we   (bank_we_r[b]),
        .i_addr (bank_addr_r[b]),
        .i_wdata(wdata_r),
        .o_rdata(bank_rdata[b])
    );

    // Each bank output has its own capture flop, so the macro drives no mux
    always_ff @(posedge i_clk) begin
      cap_r[b] <= bank_rdata[b];
    end
  end

  // The bank select ends in a flop that drives the output. It should be
  // placed at the pins, because the unit's outputs cross a 4.2 mm die.
  always_ff @(posedge i_clk) begin
    rd_data_r <= cap_r[bank_cap_r];
  end

  assign o_rd_rsp  = rsp_r;
  assign o_rd_data = rd_data_r;

`ifndef SYNTHESIS
  a_rd_ready_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_rd_ready & ~i_rd_valid) == '0);
  a_wr_ready_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      o_wr_ready & i_wr_valid
  ) && ((o_wr_ready & ~i_wr_valid) == '0));
  a_bank_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (rd_go && slot_valid_r) |->
                   (rd_go_bank != slot_bank_r));
  a_write_candidate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (wr_grant & ~wr_cand) == '0);
  a_write_cand_granted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (|wr_cand) |-> wr_go);
  a_read_cand_granted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (|rd_cand) |-> rd_go);
  a_one_served_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_go |-> |(rd_served & rd_grant));
  a_lossless_read_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (|(rd_cand & rd_lossless)) |->
                   rd_sel.lossless);
  a_lossless_write_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (|(wr_cand & wr_lossless)) |->
                   wr_sel_lossless);
  // A best-effort read never holds a lossless write back
  a_lossless_write_not_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ((|(i_wr_valid & wr_lossless)) &&
                   !rd_held_lossless) |-> (wr_go && wr_sel_lossless));
  // Held reads find their bank free in the next cycle
  a_held_read_next :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_first |=>
                   !(slot_valid_r && (slot_bank_r == $past(
      slot_bank_r
  ))));
  a_write_waits_one_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ((|i_wr_valid) && !wr_go) |=>
                   (!(|i_wr_valid) || wr_go));
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_handshake
    a_rd_hold :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_rd_valid[p] && !o_rd_ready[p]) |=>
                     (i_rd_valid[p] && $stable(
        i_rd_req[p]
    )));
    a_wr_hold :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_wr_valid[p] && !o_wr_ready[p]) |=>
                     (i_wr_valid[p] && $stable(
        i_wr_req[p]
    )));
  end
`endif

endmodule
