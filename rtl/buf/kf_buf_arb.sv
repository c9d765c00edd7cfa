// Cell banks and their word arbiter
//
// Word w of cell c lies in bank c[0] ^ w[0], so the words of a frame alternate
// banks and word 0 lies in the bank of the cell's free list. Each cycle we
// pick at most one word read, and one word write for each bank. A read goes
// from its pick straight into the bank flops, while a write waits one cycle
// in its lane's slot flops, because its data is taken from the port in the
// cycle after the pick. The read therefore takes a bank without a slot
// write, and before the writes are picked we keep one bank free for the next
// read: that of the oldest lossless read left waiting, or else one bank with
// best-effort reads waiting, in turns with the writes of that bank, whose
// reads then go ahead of the other bank's best-effort reads. A lossless read
// that is not urgent gives its bank to a backlog of lossless writes every
// other cycle. A lane with no write of its own takes a second lossless write
// of the other bank into that bank's holding buffer, which drains into the
// bank when the bank has a free write slot, and reads of a held word wait
// until then. Read data is captured behind each macro in the RAM wrapper and
// leaves through a flop after the bank select.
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
    input  logic    [NUM_PORTS-1:0] i_rd_urgent,

    // Words that the request flops load at the next edge
    input cell_t [NUM_PORTS-1:0]                 i_wr_next_cell,
    input logic  [NUM_PORTS-1:0][WORD_IDX_W-1:0] i_wr_next_word,
    input cell_t [NUM_PORTS-1:0]                 i_rd_next_cell,
    input logic  [NUM_PORTS-1:0][WORD_IDX_W-1:0] i_rd_next_word,

    output logic [NUM_PORTS-1:0] o_rd_rsp,
    output logic [WORD_BITS-1:0] o_rd_data
);

  localparam int BANK_IDX_W = $clog2(BANK_CELLS);
  localparam int WORD_ADDR_W = BANK_IDX_W + WORD_IDX_W;
  localparam int WORD_DEPTH = BANK_CELLS * WORDS_PER_CELL;
  localparam int HOLD_DEPTH = 8;

  typedef logic [WORD_ADDR_W-1:0] word_addr_t;
  typedef word_addr_t [HOLD_DEPTH-1:0] hold_addr_t;

  // Bank and row of a word. The row keeps the cell bit that the bank leaves
  // out, and each function takes whole cell and word numbers but reads only
  // its own bits of them.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic word_bank(input cell_t cell_id, input logic [WORD_IDX_W-1:0] word);
    word_bank = cell_id[0] ^ word[0];
  endfunction

  function automatic word_addr_t word_addr(input cell_t cell_id, input logic [WORD_IDX_W-1:0] word);
    word_addr = {cell_id[BANK_IDX_W:1], word[WORD_IDX_W-1:1], cell_id[0]};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Word in a holding buffer or in the spill on its way there
  function automatic logic held_word(input logic [HOLD_DEPTH-1:0] valid, input hold_addr_t entries,
                                     input logic spill, input word_addr_t spill_addr,
                                     input word_addr_t addr);
    held_word = spill && (spill_addr == addr);
    for (int e = 0; e < HOLD_DEPTH; e++) begin
      held_word = held_word || (valid[e] && (entries[e] == addr));
    end
  endfunction

  // Request banks and classes. Each request's bank has a flop of its own,
  // loaded from the word its port shows like the request flop beside it, so
  // the bank compares start at a flop and not at an XOR.
  logic       [ NUM_PORTS-1:0]                 rd_bank_r;
  logic       [ NUM_PORTS-1:0]                 wr_bank_r;
  logic       [ NUM_PORTS-1:0]                 rd_next_bank;
  logic       [ NUM_PORTS-1:0]                 wr_next_bank;
  logic       [ NUM_BANKS-1:0][ NUM_PORTS-1:0] rd_in_bank;
  logic       [ NUM_BANKS-1:0][ NUM_PORTS-1:0] wr_in_bank;
  logic       [ NUM_PORTS-1:0]                 rd_lossless;
  logic       [ NUM_PORTS-1:0]                 wr_lossless;

  // Writes picked in the cycle before, one slot for each bank
  logic       [ NUM_BANKS-1:0]                 slot_valid_r;
  logic       [ NUM_BANKS-1:0]                 bank_busy_r;
  word_addr_t [ NUM_BANKS-1:0]                 slot_addr_r;
  logic       [ NUM_BANKS-1:0][ NUM_PORTS-1:0] wr_grant_r;
  logic       [ NUM_BANKS-1:0][ WORD_BITS-1:0] wr_data;

  // Read pick
  logic       [ NUM_PORTS-1:0]                 rd_cand;
  logic                                        rd_any_lossless;
  logic       [ NUM_PORTS-1:0][ NUM_PORTS-1:0] rd_ahead;
  logic       [ NUM_PORTS-1:0]                 rd_grant;
  logic       [PORT_IDX_W-1:0]                 rd_index;
  logic                                        rd_go;
  logic                                        rd_go_bank;
  rd_req_t                                     rd_sel;
  logic       [ NUM_PORTS-1:0]                 rd_served;
  logic       [ NUM_PORTS-1:0][ NUM_PORTS-1:0] rd_same;
  logic                                        last_rd_bank_r;

  // Bank kept free for the read of the next cycle
  logic       [ NUM_PORTS-1:0]                 free_lossless;
  logic       [ NUM_PORTS-1:0]                 oldest_lossless;
  logic       [ NUM_PORTS-1:0]                 oldest_word;
  logic       [ NUM_PORTS-1:0]                 other_lossless;
  logic       [ NUM_PORTS-1:0]                 second_lossless;
  logic       [ NUM_PORTS-1:0]                 held_older;
  logic       [ NUM_BANKS-1:0]                 oldest_keep;
  logic       [ NUM_BANKS-1:0]                 second_keep;
  logic       [ NUM_BANKS-1:0]                 oldest_stay;
  logic       [ NUM_BANKS-1:0]                 second_stay;
  logic       [ NUM_BANKS-1:0]                 read_keeps;
  logic       [ NUM_BANKS-1:0][ NUM_PORTS-1:0] lane_lossless_req;
  logic       [ NUM_BANKS-1:0]                 lane_backlog;
  logic       [ NUM_BANKS-1:0]                 read_off_r;
  logic       [ NUM_BANKS-1:0]                 read_off_nxt;
  logic                                        oldest_served;
  logic       [ NUM_PORTS-1:0]                 next_lossless;
  logic       [ NUM_PORTS-1:0]                 held_lossless;
  logic       [ NUM_BANKS-1:0]                 lossless_keeps;
  logic       [ NUM_BANKS-1:0][ NUM_PORTS-1:0] be_free;
  logic       [ NUM_BANKS-1:0][ NUM_PORTS-1:0] be_left;
  logic       [ NUM_PORTS-1:0]                 lossless_left;
  logic                                        lossless_wait;
  logic       [ NUM_BANKS-1:0]                 be_wait;
  logic                                        recent_bank;
  logic                                        be_bank;
  logic                                        be_claim;
  logic       [ NUM_BANKS-1:0]                 wr_lossless_wait;
  logic       [ NUM_BANKS-1:0]                 put_off_r;
  logic       [ NUM_BANKS-1:0]                 put_off_nxt;
  logic       [ NUM_BANKS-1:0]                 keep;
  logic       [ NUM_BANKS-1:0]                 be_keep;
  logic       [ NUM_BANKS-1:0]                 be_kept_r;
  logic       [ NUM_PORTS-1:0]                 rd_prefer;
  logic       [ NUM_BANKS-1:0]                 spill_ok;

  // Write lanes
  logic       [ NUM_BANKS-1:0][ NUM_PORTS-1:0] lane_req;
  logic       [ NUM_BANKS-1:0]                 lane_open;
  logic       [ NUM_BANKS-1:0]                 drain_want;
  logic       [ NUM_BANKS-1:0][ NUM_PORTS-1:0] lane_pick;
  logic       [ NUM_BANKS-1:0]                 lane_valid;
  logic       [ NUM_BANKS-1:0][ NUM_PORTS-1:0] wr_cand;
  logic       [ NUM_BANKS-1:0][ NUM_PORTS-1:0] wr_grant;
  logic       [ NUM_BANKS-1:0][PORT_IDX_W-1:0] wr_index;
  logic       [ NUM_BANKS-1:0]                 wr_go;
  word_addr_t [ NUM_BANKS-1:0]                 wr_sel_addr;
  logic       [ NUM_BANKS-1:0][ NUM_PORTS-1:0] lane_grant;
  logic       [ NUM_BANKS-1:0]                 lane_lossless;

  // Holding buffers, one for each bank
  hold_addr_t [ NUM_BANKS-1:0]                 hold_addr;
  logic       [ NUM_BANKS-1:0][HOLD_DEPTH-1:0] hold_valid;
  logic       [ NUM_BANKS-1:0][HOLD_DEPTH-1:0] hold_stay;
  word_addr_t [ NUM_BANKS-1:0]                 hold_head_addr;
  logic       [ NUM_BANKS-1:0][ WORD_BITS-1:0] hold_head_data;
  logic       [ NUM_BANKS-1:0]                 hold_room;
  logic       [ NUM_BANKS-1:0]                 hold_avail;
  logic       [ NUM_BANKS-1:0]                 hold_urgent;
  logic       [ NUM_PORTS-1:0]                 rd_held;
  logic       [ NUM_PORTS-1:0]                 wr_held;
  logic       [ NUM_PORTS-1:0]                 rd_held_r;
  logic       [ NUM_PORTS-1:0]                 rd_held_nxt;
  logic       [ NUM_PORTS-1:0]                 wr_held_r;
  logic       [ NUM_PORTS-1:0]                 wr_held_nxt;
  word_addr_t [ NUM_PORTS-1:0]                 rd_next_addr;
  word_addr_t [ NUM_PORTS-1:0]                 wr_next_addr;
  logic       [ NUM_BANKS-1:0][ NUM_PORTS-1:0] rd_next_in_bank;
  logic       [ NUM_BANKS-1:0][ NUM_PORTS-1:0] wr_next_in_bank;
  logic       [ NUM_PORTS-1:0]                 rd_held_stay;
  logic       [ NUM_PORTS-1:0]                 wr_held_stay;
  logic       [ NUM_BANKS-1:0][ NUM_PORTS-1:0] rd_first_hit;
  logic       [ NUM_BANKS-1:0][ NUM_PORTS-1:0] rd_second_hit;
  logic       [ NUM_BANKS-1:0][ NUM_PORTS-1:0] wr_first_hit;
  logic       [ NUM_BANKS-1:0][ NUM_PORTS-1:0] wr_second_hit;

  // Writes taken into a holding buffer, and its drains into the bank
  logic       [ NUM_BANKS-1:0][ NUM_PORTS-1:0] spill_cand;
  logic       [ NUM_BANKS-1:0][ NUM_PORTS-1:0] spill_above_r;
  logic       [ NUM_BANKS-1:0][ NUM_PORTS-1:0] spill_above_nxt;
  logic       [ NUM_BANKS-1:0][ NUM_PORTS-1:0] spill_first;
  logic       [ NUM_BANKS-1:0][ NUM_PORTS-1:0] spill_second;
  logic       [ NUM_BANKS-1:0][PORT_IDX_W-1:0] spill_first_index;
  logic       [ NUM_BANKS-1:0][PORT_IDX_W-1:0] spill_second_index;
  logic       [ NUM_BANKS-1:0]                 spill_first_lane;
  logic       [ NUM_BANKS-1:0]                 spill_first_taken;
  logic       [ NUM_BANKS-1:0]                 spill_any;
  logic       [ NUM_BANKS-1:0][ NUM_PORTS-1:0] spill_grant;
  logic       [ NUM_BANKS-1:0]                 spill_go;
  word_addr_t [ NUM_BANKS-1:0]                 spill_first_addr;
  word_addr_t [ NUM_BANKS-1:0]                 spill_second_addr;
  word_addr_t [ NUM_BANKS-1:0]                 spill_sel_addr;
  logic       [ NUM_BANKS-1:0]                 spill_r;
  word_addr_t [ NUM_BANKS-1:0]                 spill_addr_r;
  logic       [ NUM_BANKS-1:0]                 drain_go;
  logic       [ NUM_BANKS-1:0]                 drain_r;

  // Bank inputs, straight from flops
  logic       [ NUM_BANKS-1:0]                 bank_en_r;
  logic       [ NUM_BANKS-1:0]                 bank_en_nxt;
  logic       [ NUM_BANKS-1:0]                 bank_we_r;
  logic       [ NUM_BANKS-1:0]                 bank_we_nxt;
  word_addr_t [ NUM_BANKS-1:0]                 bank_addr_r;
  word_addr_t [ NUM_BANKS-1:0]                 bank_addr_nxt;
  logic       [ NUM_BANKS-1:0][ WORD_BITS-1:0] wdata_r;
  logic       [ NUM_BANKS-1:0][ WORD_BITS-1:0] wdata_nxt;
  logic       [ WORD_BITS-1:0]                 bank_rdata         [NUM_BANKS];

  // Read response pipe: RAM cycle, RAM output, capture, output
  logic       [ NUM_PORTS-1:0]                 rsp_ram_r;
  logic       [ NUM_PORTS-1:0]                 rsp_out_r;
  logic       [ NUM_PORTS-1:0]                 rsp_cap_r;
  logic       [ NUM_PORTS-1:0]                 rsp_r;
  logic                                        bank_ram_r;
  logic                                        bank_out_r;
  logic                                        bank_cap_r;
  logic       [ WORD_BITS-1:0]                 rd_data_r;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      rd_lossless[p]  = i_rd_req[p].lossless || i_rd_urgent[p];
      wr_lossless[p]  = i_wr_req[p].lossless;
      rd_next_addr[p] = word_addr(i_rd_next_cell[p], i_rd_next_word[p]);
      wr_next_addr[p] = word_addr(i_wr_next_cell[p], i_wr_next_word[p]);
      rd_next_bank[p] = word_bank(i_rd_next_cell[p], i_rd_next_word[p]);
      wr_next_bank[p] = word_bank(i_wr_next_cell[p], i_wr_next_word[p]);
      for (int b = 0; b < NUM_BANKS; b++) begin
        rd_in_bank[b][p] = (rd_bank_r[p] == b[0]);
        wr_in_bank[b][p] = (wr_bank_r[p] == b[0]);
        rd_next_in_bank[b][p] = (rd_next_bank[p] == b[0]);
        wr_next_in_bank[b][p] = (wr_next_bank[p] == b[0]);
      end
    end
  end

  // Held words, flagged a cycle ahead. A request flop always loads the word
  // its port shows now, so we compare that word with the entries that stay,
  // the spill placed at the tail at the next edge and both spill choices of
  // this cycle. The lanes select among the last two at the very end.
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      rd_held_stay[p] = 1'b0;
      wr_held_stay[p] = 1'b0;
      for (int b = 0; b < NUM_BANKS; b++) begin
        rd_held_stay[p] = rd_held_stay[p] ||
            (rd_next_in_bank[b][p] &&
             held_word(hold_stay[b], hold_addr[b], spill_r[b], spill_addr_r[b], rd_next_addr[p]));
        wr_held_stay[p] = wr_held_stay[p] ||
            (wr_next_in_bank[b][p] &&
             held_word(hold_stay[b], hold_addr[b], spill_r[b], spill_addr_r[b], wr_next_addr[p]));
        rd_first_hit[b][p] = rd_next_in_bank[b][p] && (spill_first_addr[b] == rd_next_addr[p]);
        rd_second_hit[b][p] = rd_next_in_bank[b][p] && (spill_second_addr[b] == rd_next_addr[p]);
        wr_first_hit[b][p] = wr_next_in_bank[b][p] && (spill_first_addr[b] == wr_next_addr[p]);
        wr_second_hit[b][p] = wr_next_in_bank[b][p] && (spill_second_addr[b] == wr_next_addr[p]);
      end
    end
  end

  always_comb begin
    rd_held_nxt = rd_held_stay;
    wr_held_nxt = wr_held_stay;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (spill_go[b]) begin
        rd_held_nxt = rd_held_nxt | (spill_first_taken[b] ? rd_second_hit[b] : rd_first_hit[b]);
        wr_held_nxt = wr_held_nxt | (spill_first_taken[b] ? wr_second_hit[b] : wr_first_hit[b]);
      end
    end
  end

  assign rd_held = rd_held_r;
  assign wr_held = wr_held_r;

  // Read side. A read may not take a bank that a slot write or a drain takes,
  // nor a held word. The bank flag is a flop of its own, because the slot and
  // drain flops also select the 256 bits of write data.
  always_comb begin
    rd_cand = i_rd_valid & ~rd_held;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (bank_busy_r[b]) begin
        rd_cand = rd_cand & ~rd_in_bank[b];
      end
    end
  end

  // A bank kept free for a best-effort read goes to its reads first. Any other
  // read would leave that bank idle for a cycle, without its read or a write,
  // and with the round robin choosing among every bank the writes of one bank
  // could lose most cycles that way.
  always_comb begin
    rd_prefer = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (be_kept_r[b]) begin
        rd_prefer = rd_prefer | rd_in_bank[b];
      end
    end
  end

  kf_buf_pick #(
      .NUM_REQ(NUM_PORTS)
  ) u_rd_pick (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_valid   (i_rd_valid),
      .i_cand    (rd_cand),
      .i_lossless(rd_lossless),
      .i_urgent  (i_rd_urgent),
      .i_prefer  (rd_prefer),
      .o_grant   (rd_grant),
      .o_index   (rd_index),
      .o_go      (rd_go),
      .o_lossless(rd_any_lossless),
      .o_ahead   (rd_ahead)
  );

  // Reads of one word, compared beside the pick so that the grant only selects
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int q = 0; q < NUM_PORTS; q++) begin
        rd_same[p][q] = (i_rd_req[p].cell_id == i_rd_req[q].cell_id) &&
            (i_rd_req[p].word == i_rd_req[q].word);
      end
    end
  end

  always_comb begin
    rd_sel     = i_rd_req[rd_index];
    rd_go_bank = |(rd_grant & rd_in_bank[1]);
    for (int p = 0; p < NUM_PORTS; p++) begin
      rd_served[p] = i_rd_valid[p] && ((rd_grant & rd_same[p]) != '0);
    end
  end

  // Bank kept for the next read. The oldest lossless read left waiting that
  // is not held wins the next pick, unless an older held read is let go, so we
  // keep its bank. Held reads keep no bank, because the bank must take the
  // drain that frees them, and an older held read of the same bank keeps it
  // from younger reads too, or they would hold off that drain. Best-effort
  // reads take turns with the writes of one bank only while no lossless read
  // waits, and lose a turn to lossless writes at most once in a row. Urgent
  // drains count as lossless writes, and lossless writes that can go into the
  // holding buffer put off no read. A lossless read that is not urgent is put
  // off for one cycle when two or more lossless writes of its bank wait, or
  // its holding buffer is full, and
  // then keeps the bank in the next cycle, so in a burst of lossless writes
  // the reads and writes of a bank take turns.
  //
  // Everything here is worked out from the request flops beside the read
  // pick, and its grant only selects. The oldest lossless read is left
  // waiting unless the grant reads its word, and then the oldest one of
  // another word is. A held word is never read, so held reads always wait.
  always_comb begin
    free_lossless = i_rd_valid & ~rd_held & rd_lossless;
    held_lossless = i_rd_valid & rd_held & rd_lossless;

    // Lossless reads with an older held read of their bank
    for (int p = 0; p < NUM_PORTS; p++) begin
      held_older[p] = |(held_lossless & rd_ahead[p] & rd_in_bank[rd_bank_r[p]]);
    end

    // Oldest lossless read, and the oldest of another word
    oldest_lossless = '0;
    oldest_word     = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      oldest_lossless[p] = free_lossless[p] && ((free_lossless & rd_ahead[p]) == '0);
      if (oldest_lossless[p]) begin
        oldest_word = rd_same[p];
      end
    end
    other_lossless  = free_lossless & ~oldest_word;
    second_lossless = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      second_lossless[p] = other_lossless[p] && ((other_lossless & rd_ahead[p]) == '0);
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      oldest_keep[b] = |(oldest_lossless & ~held_older & rd_in_bank[b]);
      second_keep[b] = |(second_lossless & ~held_older & rd_in_bank[b]);
    end

    // Keeps that stay when lossless writes wait, worked out before the grant
    for (int b = 0; b < NUM_BANKS; b++) begin
      oldest_stay[b] = oldest_keep[b] && (read_off_r[b] || !lane_backlog[b] ||
          (|(oldest_lossless & i_rd_urgent & ~held_older & rd_in_bank[b])));
      second_stay[b] = second_keep[b] && (read_off_r[b] || !lane_backlog[b] ||
          (|(second_lossless & i_rd_urgent & ~held_older & rd_in_bank[b])));
    end

    // Reads that stay waiting for each grant
    for (int b = 0; b < NUM_BANKS; b++) begin
      be_free[b] = i_rd_valid & ~rd_held & ~rd_lossless & rd_in_bank[b];
    end
    for (int g = 0; g < NUM_PORTS; g++) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        be_left[b][g] = |(be_free[b] & ~rd_same[g]);
      end
      lossless_left[g] = |(i_rd_valid & rd_lossless & ~rd_same[g]);
    end
  end

  // Late select by the read grant
  always_comb begin
    oldest_served  = |(rd_grant & oldest_word);
    next_lossless  = oldest_served ? second_lossless : oldest_lossless;
    lossless_keeps = oldest_served ? second_keep : oldest_keep;
    read_keeps     = oldest_served ? second_stay : oldest_stay;
    read_off_nxt   = lossless_keeps & ~read_keeps;

    for (int b = 0; b < NUM_BANKS; b++) begin
      be_wait[b] = rd_go ? |(rd_grant & be_left[b]) : (be_free[b] != '0);
    end
    lossless_wait = rd_go ? |(rd_grant & lossless_left) : |(i_rd_valid & rd_lossless);

    for (int b = 0; b < NUM_BANKS; b++) begin
      lane_lossless_req[b] = i_wr_valid & wr_lossless & wr_in_bank[b] & ~wr_held;
      lane_lossless[b] = |lane_lossless_req[b];
      lane_backlog[b] = |(lane_lossless_req[b] & (lane_lossless_req[b] - 1'b1)) ||
          (hold_avail[b] && !hold_room[b]);
      wr_lossless_wait[b] = lane_lossless[b] || (hold_avail[b] && hold_urgent[b]);
    end
    recent_bank = rd_go ? rd_go_bank : last_rd_bank_r;
    be_bank = (be_wait == '1) ? !recent_bank : be_wait[1];
    be_claim = !lossless_wait && (be_wait != '0) && !(rd_go && (rd_go_bank == be_bank));

    for (int b = 0; b < NUM_BANKS; b++) begin
      spill_ok[b] = !(|(i_wr_valid & wr_in_bank[1-b])) && hold_room[b] && !hold_urgent[b];
      put_off_nxt[b] = be_claim && (be_bank == b[0]) && wr_lossless_wait[b] && !spill_ok[b] &&
          !put_off_r[b];
      be_keep[b] = be_claim && (be_bank == b[0]) && !put_off_nxt[b];
      keep[b] = read_keeps[b] || be_keep[b];
    end
  end

  // Drains. A bank not kept for a read drains its buffer when no lossless
  // write of a port can take it. A drain is urgent, and counts as a lossless
  // write against best-effort reads, when the buffer is full or a read waits
  // for a held word.
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      hold_urgent[b] = !hold_room[b] || (|(i_rd_valid & rd_held & rd_in_bank[b]));
      drain_want[b] = hold_avail[b] && (hold_urgent[b] || !lane_lossless[b]);
      drain_go[b] = !keep[b] && drain_want[b];
      lane_open[b] = !keep[b] && !drain_want[b];
    end
  end

  // Write lanes, one for each bank. A held word's later writes wait until it
  // is drained, or follow it through the buffer. Each round robin picks among
  // the writes of its bank before we know whether the lane is open, and it
  // moves only when it is.
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_lane
    assign lane_req[b] = i_wr_valid & wr_in_bank[b] & ~wr_held;

    kf_buf_rr #(
        .WIDTH(NUM_PORTS)
    ) u_wr_rr (
        .i_clk   (i_clk),
        .i_rst_n (i_rst_n),
        .i_req   (lane_req[b]),
        .i_first (wr_lossless),
        .i_update(lane_open[b]),
        .o_grant (lane_pick[b]),
        .o_index (wr_index[b]),
        .o_valid (lane_valid[b])
    );

    assign wr_cand[b] = lane_open[b] ? lane_req[b] : '0;
    assign wr_grant[b] = lane_open[b] ? lane_pick[b] : '0;
    assign wr_go[b] = lane_open[b] && lane_valid[b];

    assign wr_sel_addr[b] = word_addr(i_wr_req[wr_index[b]].cell_id, i_wr_req[wr_index[b]].word);

    // Second lossless write of this bank, through the other lane while that
    // bank has no lossless write of its own waiting. We pick the first two
    // in round-robin order beside the lanes and drop the first when the
    // bank's own lane took it, so the lane's grant only selects.
    assign spill_cand[b] = (!lane_lossless[1-b] && hold_room[b]) ?
        (i_wr_valid & wr_in_bank[b] & wr_lossless) : '0;

    always_comb begin
      logic [NUM_PORTS-1:0] masked;
      logic [NUM_PORTS-1:0] rest;

      masked = spill_cand[b] & spill_above_r[b];
      spill_first[b] = (masked != '0) ? (masked & (~masked + 1'b1)) :
          (spill_cand[b] & (~spill_cand[b] + 1'b1));
      masked = masked & ~spill_first[b];
      rest = spill_cand[b] & ~spill_first[b];
      spill_second[b] = (masked != '0) ? (masked & (~masked + 1'b1)) : (rest & (~rest + 1'b1));

      spill_first_index[b] = '0;
      spill_second_index[b] = '0;
      for (int p = NUM_PORTS - 1; p >= 0; p--) begin
        if (spill_first[b][p]) begin
          spill_first_index[b] = PORT_IDX_W'(p);
        end
        if (spill_second[b][p]) begin
          spill_second_index[b] = PORT_IDX_W'(p);
        end
      end
    end

    assign spill_first_addr[b] = word_addr(
        i_wr_req[spill_first_index[b]].cell_id, i_wr_req[spill_first_index[b]].word
    );
    assign spill_second_addr[b] = word_addr(
        i_wr_req[spill_second_index[b]].cell_id, i_wr_req[spill_second_index[b]].word
    );

    // Late select by the lanes
    assign spill_first_lane[b] = |(spill_first[b] & lane_pick[b]);
    assign spill_first_taken[b] = lane_open[b] && spill_first_lane[b];
    assign spill_any[b] = spill_first_taken[b] ? (spill_second[b] != '0) : (spill_first[b] != '0);
    assign spill_go[b] = spill_any[b] && !wr_go[1-b];
    assign spill_grant[b] = !wr_go[1-b] ? (spill_first_taken[b] ? spill_second[b] : spill_first[b]) :
        '0;
    assign spill_sel_addr[b] = spill_first_taken[b] ? spill_second_addr[b] : spill_first_addr[b];

    // Each port above the spill is searched first next time
    always_comb begin
      spill_above_nxt[b] = spill_above_r[b];
      if (spill_go[b]) begin
        spill_above_nxt[b] = spill_first_taken[b] ? ~(spill_second[b] | (spill_second[b] - 1'b1)) :
            ~(spill_first[b] | (spill_first[b] - 1'b1));
      end
    end

    // Each lane's data select serves its own write or the spill it carries
    assign lane_grant[b] = wr_go[b] ? wr_grant[b] : spill_grant[1-b];
  end

  assign o_rd_ready = rd_served;
  assign o_wr_ready = wr_grant[0] | wr_grant[1] | spill_grant[0] | spill_grant[1];

  // Bank requests: the slot write or drain, or else the read just picked
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      bank_en_nxt[b]   = 1'b0;
      bank_we_nxt[b]   = 1'b0;
      bank_addr_nxt[b] = bank_addr_r[b];
      if (slot_valid_r[b]) begin
        bank_en_nxt[b]   = 1'b1;
        bank_we_nxt[b]   = 1'b1;
        bank_addr_nxt[b] = slot_addr_r[b];
      end else if (drain_r[b]) begin
        bank_en_nxt[b]   = 1'b1;
        bank_we_nxt[b]   = 1'b1;
        bank_addr_nxt[b] = hold_head_addr[b];
      end else if (rd_go && (rd_go_bank == b[0])) begin
        bank_en_nxt[b]   = 1'b1;
        bank_addr_nxt[b] = word_addr(rd_sel.cell_id, rd_sel.word);
      end
    end
  end

  // Write data of the slot writes. The ports still hold it, because their
  // ready comes in this cycle, and each lane's select starts at its grant flop.
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      wr_data[b] = '0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        wr_data[b] = wr_data[b] | (wr_grant_r[b][p] ? i_wr_req[p].data : '0);
      end
      if (slot_valid_r[b]) begin
        wdata_nxt[b] = wr_data[b];
      end else if (drain_r[b]) begin
        wdata_nxt[b] = hold_head_data[b];
      end else begin
        wdata_nxt[b] = wdata_r[b];
      end
    end
  end

  // Holding buffers. A spill taken in the cycle before is placed at the
  // tail with its carrying lane's data, and a drain leaves the head.
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_hold
    kf_buf_hold #(
        .ADDR_W(WORD_ADDR_W),
        .DATA_W(WORD_BITS),
        .DEPTH (HOLD_DEPTH)
    ) u_hold (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_push     (spill_r[b]),
        .i_push_addr(spill_addr_r[b]),
        .i_push_data(wr_data[1-b]),
        .i_pop      (drain_r[b]),
        .o_valid    (hold_valid[b]),
        .o_stay     (hold_stay[b]),
        .o_addr     (hold_addr[b]),
        .o_head_addr(hold_head_addr[b]),
        .o_head_data(hold_head_data[b]),
        .o_room     (hold_room[b]),
        .o_avail    (hold_avail[b])
    );
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_valid_r   <= '0;
      bank_busy_r    <= '0;
      spill_r        <= '0;
      drain_r        <= '0;
      wr_grant_r     <= '0;
      put_off_r      <= '0;
      read_off_r     <= '0;
      be_kept_r      <= '0;
      rd_held_r      <= '0;
      wr_held_r      <= '0;
      spill_above_r  <= '0;
      last_rd_bank_r <= 1'b0;
      bank_en_r      <= '0;
      bank_we_r      <= '0;
      rsp_ram_r      <= '0;
      rsp_out_r      <= '0;
      rsp_cap_r      <= '0;
      rsp_r          <= '0;
    end else begin
      slot_valid_r   <= wr_go;
      bank_busy_r    <= wr_go | drain_go;
      spill_r        <= spill_go;
      drain_r        <= drain_go;
      wr_grant_r     <= lane_grant;
      put_off_r      <= put_off_nxt;
      read_off_r     <= read_off_nxt;
      be_kept_r      <= be_keep;
      rd_held_r      <= rd_held_nxt;
      wr_held_r      <= wr_held_nxt;
      spill_above_r  <= spill_above_nxt;
      last_rd_bank_r <= recent_bank;
      bank_en_r      <= bank_en_nxt;
      bank_we_r      <= bank_we_nxt;
      rsp_ram_r      <= rd_served;
      rsp_out_r      <= rsp_ram_r;
      rsp_cap_r      <= rsp_out_r;
      rsp_r          <= rsp_cap_r;
    end
  end

  // Datapath flops, qualified by the control flops above
  always_ff @(posedge i_clk) begin
    rd_bank_r    <= rd_next_bank;
    wr_bank_r    <= wr_next_bank;
    slot_addr_r  <= wr_sel_addr;
    spill_addr_r <= spill_sel_addr;
    bank_addr_r  <= bank_addr_nxt;
    wdata_r      <= wdata_nxt;
    bank_ram_r   <= rd_go_bank;
    bank_out_r   <= bank_ram_r;
    bank_cap_r   <= bank_out_r;
  end

  // Banks
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    kf_ram_1p #(
        .DEPTH     (WORD_DEPTH),
        .WIDTH     (WORD_BITS),
        .OUTPUT_REG(1'b1)
    ) u_ram (
        .i_clk  (i_clk),
        .i_en   (bank_en_r[b]),
        .i_we   (bank_we_r[b]),
        .i_addr (bank_addr_r[b]),
        .i_wdata(wdata_r[b]),
        .i_wmask('1),
        .o_rdata(bank_rdata[b])
    );
  end

  // The bank select ends in a flop that drives the output. It should be
  // placed at the pins, because the unit's outputs cross a 4.2 mm die.
  always_ff @(posedge i_clk) begin
    rd_data_r <= bank_rdata[bank_cap_r];
  end

  assign o_rd_rsp  = rsp_r;
  assign o_rd_data = rd_data_r;

`ifndef SYNTHESIS
  // Held words compared in the cycle of use
  word_addr_t [NUM_PORTS-1:0] rd_req_addr;
  word_addr_t [NUM_PORTS-1:0] wr_req_addr;
  logic       [NUM_PORTS-1:0] rd_held_check;
  logic       [NUM_PORTS-1:0] wr_held_check;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      rd_req_addr[p]   = word_addr(i_rd_req[p].cell_id, i_rd_req[p].word);
      wr_req_addr[p]   = word_addr(i_wr_req[p].cell_id, i_wr_req[p].word);
      rd_held_check[p] = 1'b0;
      wr_held_check[p] = 1'b0;
      for (int b = 0; b < NUM_BANKS; b++) begin
        rd_held_check[p] = rd_held_check[p] ||
            ((word_bank(i_rd_req[p].cell_id, i_rd_req[p].word) == b[0]) &&
             held_word(hold_valid[b], hold_addr[b], spill_r[b], spill_addr_r[b], rd_req_addr[p]));
        wr_held_check[p] = wr_held_check[p] ||
            ((word_bank(i_wr_req[p].cell_id, i_wr_req[p].word) == b[0]) &&
             held_word(hold_valid[b], hold_addr[b], spill_r[b], spill_addr_r[b], wr_req_addr[p]));
      end
    end
  end

  // Reads older than the next lossless read
  logic [NUM_PORTS-1:0] before_next;

  always_comb begin
    before_next = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (next_lossless[p]) begin
        before_next = rd_ahead[p];
      end
    end
  end

  a_held_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (rd_held == rd_held_check) &&
                   (wr_held == wr_held_check));
  a_rd_ready_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_rd_ready & ~i_rd_valid) == '0);
  a_wr_ready_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_wr_ready & ~i_wr_valid) == '0);
  a_read_grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      rd_grant
  ) && (rd_go == (|rd_grant)) && ((rd_grant & ~rd_cand) == '0));
  a_bank_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_go |->
                   !slot_valid_r[rd_go_bank] && !drain_r[rd_go_bank]);
  a_read_not_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (rd_served & rd_held) == '0);
  a_read_cand_granted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (|rd_cand) |-> rd_go);
  // A best-effort read of the bank kept for it goes ahead of the other bank's
  a_kept_bank_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!rd_any_lossless && ((rd_cand & ~rd_lossless & rd_prefer) != '0)) |->
      ((rd_grant & rd_prefer) != '0));
  a_one_served_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_go |-> |(rd_served & rd_grant));
  a_lossless_read_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_any_lossless |->
                   (rd_sel.lossless || i_rd_urgent[rd_index]));
  a_lossless_read_oldest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_any_lossless |->
                   ((rd_cand & rd_lossless & rd_ahead[rd_index]) == '0));
  // The oldest lossless read left waiting and not held, with no older held
  // read of its bank, is served in the next cycle, or else an older one that
  // was held or a read that has just turned urgent
  a_lossless_read_next :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (|read_keeps) |=> (|(rd_served & ($past(
      next_lossless | (i_rd_valid & rd_lossless & rd_held & before_next)
  ) | (i_rd_urgent & ~$past(
      i_rd_urgent
  ))))));
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_lane_check
    // A lossless read put off gives its bank to a write, never twice in a row
    a_read_off_write :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) read_off_nxt[b] |->
                     ((wr_go[b] || drain_go[b]) && !read_off_r[b]));
    a_lane_bank :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        wr_grant[b]
    ) && ((wr_grant[b] & ~(i_wr_valid & wr_in_bank[b])) == '0));
    a_lane_kept :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) keep[b] |-> !wr_go[b]);
    a_write_cand_granted :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (|wr_cand[b]) |-> wr_go[b]);
    a_lossless_write_first :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (|(wr_cand[b] & wr_lossless)) |->
                     (|(wr_grant[b] & wr_lossless)));
    a_bank_busy :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     bank_busy_r[b] == (slot_valid_r[b] || drain_r[b]));
    a_lane_one_use :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(slot_valid_r[b] && drain_r[b]));
    a_spill_pick :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        spill_grant[b]
    ) && (spill_go[b] == (|spill_grant[b])) &&
        ((spill_grant[b] & ~(spill_cand[b] & ~wr_grant[b])) == '0));
    a_spill_when_request :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     (!wr_go[1-b] && ((spill_cand[b] & ~wr_grant[b]) != '0)) |-> spill_go[b]);
    a_spill_lane_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) spill_go[b] |->
                     !wr_go[1-b] && ((spill_grant[b] & (wr_grant[b] | ~wr_lossless)) == '0));
  end
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_handshake
    a_rd_bank :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_valid[p] |->
                     (rd_bank_r[p] == word_bank(
        i_rd_req[p].cell_id, i_rd_req[p].word
    )));
    a_wr_bank :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_valid[p] |->
                     (wr_bank_r[p] == word_bank(
        i_wr_req[p].cell_id, i_wr_req[p].word
    )));
    a_rd_hold :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_rd_valid[p] && !o_rd_ready[p]) |=>
                     (i_rd_valid[p] && $stable(
        i_rd_req[p]
    )));
    // A waiting write's class may rise, as a port promotes it
    a_wr_hold :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_wr_valid[p] && !o_wr_ready[p]) |=>
                     (i_wr_valid[p] && $stable(
        i_wr_req[p].cell_id
    ) && $stable(
        i_wr_req[p].word
    ) && $stable(
        i_wr_req[p].data
    ) && !$fell(
        i_wr_req[p].lossless
    )));
  end
`endif

endmodule
