// Cell banks and their word arbiter
//
// Each cycle we grant at most one word read and one word write, in opposite
// banks. The read is picked first (lossless, then round robin) and serves every
// port asking for the same word, then a write is granted in the other bank.
// The write candidate of each bank and its request are chosen alongside the
// read, which then only selects one of them. When a write was left waiting, the
// next cycle lets the writes pick their bank first, so reads and writes that
// want one bank take turns. The grant and the bank request wait one cycle in
// flops, and the write data is taken from the port in that next cycle.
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

  typedef struct packed {
    cell_t                 cell_id;
    logic [WORD_IDX_W-1:0] word;
    logic                  lossless;
  } wr_addr_t;

  function automatic word_addr_t word_addr(input logic [BANK_IDX_W-1:0] index,
                                           input logic [WORD_IDX_W-1:0] word);
    word_addr = {index, word};
  endfunction

  // Round robin over a request set, with the lossless subset served first
  function automatic logic [NUM_PORTS-1:0] rr_pick(input logic [NUM_PORTS-1:0] req,
                                                   input logic [NUM_PORTS-1:0] first,
                                                   input logic [NUM_PORTS-1:0] above);
    logic [NUM_PORTS-1:0] eligible;
    logic [NUM_PORTS-1:0] masked;
    logic [NUM_PORTS-1:0] pick;
    eligible = (|(req & first)) ? (req & first) : req;
    masked = eligible & above;
    pick = (|masked) ? masked : eligible;
    rr_pick = pick & (~pick + 1'b1);
  endfunction

  // Request banks
  logic       [ NUM_PORTS-1:0] rd_bank;
  logic       [ NUM_PORTS-1:0] rd_lossless;
  logic       [ NUM_PORTS-1:0] wr_bank;
  logic       [ NUM_PORTS-1:0] wr_lossless;
  logic       [ NUM_BANKS-1:0] wr_banks;
  logic                        wr_one_bank;
  logic                        wr_only_bank;
  logic                        write_first;

  // Read pick
  logic       [ NUM_PORTS-1:0] rd_cand;
  logic       [ NUM_PORTS-1:0] rd_grant;
  logic       [PORT_IDX_W-1:0] rd_index;
  logic                        rd_go;
  logic                        rd_go_bank;
  rd_req_t                     rd_sel;
  logic       [ NUM_PORTS-1:0] rd_served;

  // Write pick, one candidate per bank
  logic       [ NUM_PORTS-1:0] wr_pick_bank   [NUM_BANKS];
  wr_addr_t                    wr_pick_req    [NUM_BANKS];
  logic       [ NUM_PORTS-1:0] wr_pick_any;
  logic                        wr_any_bank;
  logic                        wr_sel_bank;
  logic       [ NUM_PORTS-1:0] wr_grant;
  logic                        wr_go;
  wr_addr_t                    wr_sel;
  logic       [ NUM_PORTS-1:0] wr_above_r;
  logic       [ NUM_PORTS-1:0] wr_above_nxt;

  logic                        write_turn_r;
  logic                        write_turn_nxt;

  // Granted bank requests, one cycle before the banks
  logic       [ NUM_BANKS-1:0] pick_en_r;
  logic       [ NUM_BANKS-1:0] pick_en_nxt;
  logic       [ NUM_BANKS-1:0] pick_we_r;
  logic       [ NUM_BANKS-1:0] pick_we_nxt;
  word_addr_t [ NUM_BANKS-1:0] pick_addr_r;
  word_addr_t [ NUM_BANKS-1:0] pick_addr_nxt;
  logic       [ NUM_PORTS-1:0] wr_grant_r;
  logic       [ WORD_BITS-1:0] wr_data;

  // Bank inputs, straight from flops
  logic       [ NUM_BANKS-1:0] bank_en_r;
  logic       [ NUM_BANKS-1:0] bank_we_r;
  word_addr_t [ NUM_BANKS-1:0] bank_addr_r;
  logic       [ WORD_BITS-1:0] wdata_r;
  logic       [ WORD_BITS-1:0] wdata_nxt;
  logic       [ WORD_BITS-1:0] bank_rdata     [NUM_BANKS];

  // Read response pipe: grant, RAM cycle, RAM output, capture
  logic       [ NUM_PORTS-1:0] rsp_pick_r;
  logic       [ NUM_PORTS-1:0] rsp_ram_r;
  logic       [ NUM_PORTS-1:0] rsp_out_r;
  logic       [ NUM_PORTS-1:0] rsp_cap_r;
  logic                        bank_pick_r;
  logic                        bank_ram_r;
  logic                        bank_out_r;
  logic                        bank_cap_r;
  logic       [ WORD_BITS-1:0] cap_r          [NUM_BANKS];

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      rd_bank[p]     = i_rd_req[p].cell_id[0];
      rd_lossless[p] = i_rd_req[p].lossless;
      wr_bank[p]     = i_wr_req[p].cell_id[0];
      wr_lossless[p] = i_wr_req[p].lossless;
    end
    wr_banks[0]  = |(i_wr_valid & ~wr_bank);
    wr_banks[1]  = |(i_wr_valid & wr_bank);
    wr_one_bank  = ^wr_banks;
    wr_only_bank = wr_banks[1];
    write_first  = write_turn_r && wr_one_bank;
  end

  // Read side
  always_comb begin
    rd_cand = i_rd_valid;
    if (write_first) begin
      rd_cand = i_rd_valid & (wr_only_bank ? ~rd_bank : rd_bank);
    end
  end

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

  // Write side. The candidate of each bank and its request are ready before
  // the read pick. Without a read, the round robin over all writes picks the
  // candidate of the winner's bank, so only that bank is needed.
  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      wr_pick_bank[bank] =
          rr_pick(i_wr_valid & (bank[0] ? wr_bank : ~wr_bank), wr_lossless, wr_above_r);
      wr_pick_req[bank] = '0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (wr_pick_bank[bank][p]) begin
          wr_pick_req[bank].cell_id  = wr_pick_req[bank].cell_id | i_wr_req[p].cell_id;
          wr_pick_req[bank].word     = wr_pick_req[bank].word | i_wr_req[p].word;
          wr_pick_req[bank].lossless = wr_pick_req[bank].lossless | i_wr_req[p].lossless;
        end
      end
    end
    wr_pick_any = rr_pick(i_wr_valid, wr_lossless, wr_above_r);
    wr_any_bank = |(wr_pick_any & wr_bank);

    // In the bank the read left free
    wr_sel_bank = rd_go ? !rd_go_bank : wr_any_bank;
    wr_grant = wr_pick_bank[wr_sel_bank];
    wr_sel = wr_pick_req[wr_sel_bank];
    wr_go = |wr_grant;

    wr_above_nxt = wr_above_r;
    if (wr_go) begin
      wr_above_nxt = ~(wr_grant | (wr_grant - 1'b1));
    end
  end

  assign o_rd_ready = rd_served;
  assign o_wr_ready = wr_grant;

  // Turn to the writes after a cycle that left one waiting, back after one
  // write-first cycle
  always_comb begin
    write_turn_nxt = write_turn_r;
    if (write_first) begin
      write_turn_nxt = 1'b0;
    end else if ((|i_wr_valid) && !wr_go) begin
      write_turn_nxt = 1'b1;
    end
  end

  // Bank requests
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      pick_en_nxt[b]   = 1'b0;
      pick_we_nxt[b]   = 1'b0;
      pick_addr_nxt[b] = pick_addr_r[b];
      if (rd_go && (rd_go_bank == b[0])) begin
        pick_en_nxt[b]   = 1'b1;
        pick_addr_nxt[b] = word_addr(rd_sel.cell_id[BANK_IDX_W:1], rd_sel.word);
      end else if (wr_go && (wr_sel_bank == b[0])) begin
        pick_en_nxt[b]   = 1'b1;
        pick_we_nxt[b]   = 1'b1;
        pick_addr_nxt[b] = word_addr(wr_sel.cell_id[BANK_IDX_W:1], wr_sel.word);
      end
    end
  end

  // Write data of the flopped grant. The port still holds it, because its
  // ready comes in this cycle, and the select now starts at a flop.
  always_comb begin
    wr_data = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      wr_data = wr_data | (wr_grant_r[p] ? i_wr_req[p].data : '0);
    end
    wdata_nxt = (|wr_grant_r) ? wr_data : wdata_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_turn_r <= 1'b0;
      wr_above_r   <= '0;
      pick_en_r    <= '0;
      pick_we_r    <= '0;
      wr_grant_r   <= '0;
      bank_en_r    <= '0;
      bank_we_r    <= '0;
      rsp_pick_r   <= '0;
      rsp_ram_r    <= '0;
      rsp_out_r    <= '0;
      rsp_cap_r    <= '0;
    end else begin
      write_turn_r <= write_turn_nxt;
      wr_above_r   <= wr_above_nxt;
      pick_en_r    <= pick_en_nxt;
      pick_we_r    <= pick_we_nxt;
      wr_grant_r   <= wr_grant;
      bank_en_r    <= pick_en_r;
      bank_we_r    <= pick_we_r;
      rsp_pick_r   <= rd_served;
      rsp_ram_r    <= rsp_pick_r;
      rsp_out_r    <= rsp_ram_r;
      rsp_cap_r    <= rsp_out_r;
    end
  end

  // Datapath flops, qualified by the control flops above
  always_ff @(posedge i_clk) begin
    pick_addr_r <= pick_addr_nxt;
    bank_addr_r <= pick_addr_r;
    wdata_r     <= wdata_nxt;
    bank_pick_r <= rd_go_bank;
    bank_ram_r  <= bank_pick_r;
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

  assign o_rd_rsp  = rsp_cap_r;
  assign o_rd_data = cap_r[bank_cap_r];

`ifndef SYNTHESIS
  logic [NUM_PORTS-1:0] wr_cand;
  assign wr_cand = rd_go ? (i_wr_valid & (rd_go_bank ? ~wr_bank : wr_bank)) : i_wr_valid;

  a_rd_ready_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_rd_ready & ~i_rd_valid) == '0);
  a_wr_ready_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      o_wr_ready & i_wr_valid
  ) && ((o_wr_ready & ~i_wr_valid) == '0));
  a_opposite_banks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (rd_go && wr_go) |->
                   (rd_sel.cell_id[0] != wr_sel.cell_id[0]));
  a_read_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_go |->
                   (rd_go_bank == rd_sel.cell_id[0]));
  a_write_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_go |->
                   (wr_sel_bank == wr_sel.cell_id[0]));
  a_write_candidate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (wr_grant & ~wr_cand) == '0);
  a_write_cand_granted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (|wr_cand) |-> wr_go);
  a_any_write_pick :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !rd_go |-> (wr_grant == wr_pick_any));
  a_one_served_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_go |-> |(rd_served & rd_grant));
  a_lossless_read_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (|(rd_cand & rd_lossless)) |->
                   rd_sel.lossless);
  a_lossless_write_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (|(wr_cand & wr_lossless)) |->
                   wr_sel.lossless);
  a_no_idle_bank_with_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (|i_wr_valid && !rd_go) |-> wr_go);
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
