// Ingress packer, cell requests and word writes
//
// Beats are gathered into 256-bit words, which wait in a small FIFO for their
// cell and then in an output register for the bank arbiter. Cells are
// requested one at a time, oldest frame first, as the front end reports that a
// frame needs one, and each frame slot keeps its head, its last two cells and
// its pool split. A word whose cell will never come (the frame was dropped
// first) leaves the FIFO without a write. A word with a lossless frame of the
// port behind it is written as lossless, so that frame never waits for a
// best-effort word held off by the lossless writes of other ports.
module kf_ing_pack
  import kf_tm_pkg::*;
#(
    parameter int PORT = 0,
    parameter int SLOTS = 4,
    parameter int WORD_FIFO_DEPTH = 4,
    localparam int SLOT_W = $clog2(SLOTS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Beats from the front end
    input  logic                 i_beat_valid,
    input  logic [   SLOT_W-1:0] i_beat_slot,
    input  len_t                 i_beat_offset,
    input  logic [BEAT_BITS-1:0] i_beat_data,
    input  logic                 i_beat_last,
    output logic                 o_room,

    // Frame slots
    input logic                i_open,
    input logic   [SLOT_W-1:0] i_open_slot,
    input cells_t [ SLOTS-1:0] i_want,
    input logic   [ SLOTS-1:0] i_stop,
    input logic   [ SLOTS-1:0] i_used,
    input logic   [ SLOTS-1:0] i_lossless,
    input logic   [ SLOTS-1:0] i_pausing,
    input class_t [ SLOTS-1:0] i_tclass,

    // Oldest slot, for the descriptor
    input  logic        [SLOT_W-1:0] i_oldest_slot,
    output logic                     o_oldest_idle,
    output cell_t                    o_oldest_head,
    output cells_t                   o_oldest_cells,
    output pool_split_t              o_oldest_split,
    output logic                     o_oldest_pool,

    // Cell requests
    output logic      o_cell_req,
    output cell_req_t o_cell_req_data,
    input  logic      i_cell_rsp_valid,
    input  cell_rsp_t i_cell_rsp,

    // Word writes
    output logic    o_wr_valid,
    input  logic    i_wr_ready,
    output wr_req_t o_wr_req
);

  localparam int BEAT_SHIFT = $clog2(BEAT_BYTES);
  localparam int WORD_SHIFT = $clog2(WORD_BYTES);
  localparam int CELL_SHIFT = $clog2(CELL_BYTES);
  localparam int BEAT_POS_W = WORD_SHIFT - BEAT_SHIFT;
  localparam logic FIRST_BANK = 1'(PORT % NUM_BANKS);

  // Slot numbers wrap, and a word must find its cell among the newest two
  if ((1 << SLOT_W) != SLOTS) begin : g_slots_pow2
    $error("SLOTS must be a power of two");
  end
  if (WORD_FIFO_DEPTH > WORDS_PER_CELL) begin : g_fifo_depth
    $error("WORD_FIFO_DEPTH must not exceed one cell of words");
  end

  typedef struct packed {
    logic [SLOT_W-1:0]     slot;
    cells_t                cell_idx;
    logic [WORD_IDX_W-1:0] word;
  } word_entry_t;

  typedef struct packed {
    cells_t      asked;
    cells_t      cells;
    pool_split_t split;
    cell_t       head;
    cell_t       last;
    cell_t       prev;
    logic        pool_drop;
  } store_t;

  // Registers
  logic        [ WORD_BITS-1:0] word_r;
  logic        [ WORD_BITS-1:0] word_nxt;
  store_t      [     SLOTS-1:0] store_r;
  store_t      [     SLOTS-1:0] store_nxt;
  logic                         req_r;
  logic                         req_nxt;
  logic        [    SLOT_W-1:0] req_slot_r;
  logic        [    SLOT_W-1:0] req_slot_nxt;
  cell_req_t                    req_data_r;
  cell_req_t                    req_data_nxt;
  logic                         bank_r;
  logic                         bank_nxt;

  // Packer
  logic        [BEAT_POS_W-1:0] beat_pos;
  logic        [ WORD_BITS-1:0] word_fill;
  logic                         push;
  word_entry_t                  push_entry;

  // Word FIFO, place and data kept apart
  word_entry_t                  fifo_head;
  logic        [ WORD_BITS-1:0] fifo_data;
  logic                         fifo_empty;
  logic                         fifo_full;
  logic                         fifo_push;
  logic                         pop;

  // Next word to write, the FIFO head or the word completed now
  logic                         head_valid;
  word_entry_t                  head;
  logic        [ WORD_BITS-1:0] head_data;

  // Requester
  logic        [     SLOTS-1:0] owed;
  logic                         pick_valid;
  logic        [    SLOT_W-1:0] pick;

  // Writer
  cells_t                       head_cells;
  logic                         granted_now;
  logic                         held;
  logic                         orphan;
  cell_t                        wr_cell;
  logic                         load;
  logic                         wr_valid_r;
  logic                         wr_valid_nxt;
  wr_req_t                      wr_req_r;
  wr_req_t                      wr_req_nxt;
  logic        [    SLOT_W-1:0] wr_slot_r;
  logic        [    SLOT_W-1:0] wr_slot_nxt;

  // Lossless frames behind a word
  logic        [    SLOT_W-1:0] head_rank;
  logic        [    SLOT_W-1:0] wr_rank;
  logic        [    SLOT_W-1:0] slot_rank;
  logic                         lossless_after_head;
  logic                         lossless_after_wr;

  // Packer
  always_comb begin
    beat_pos = i_beat_offset[WORD_SHIFT-1:BEAT_SHIFT];
    word_fill = (beat_pos == '0) ? '0 : word_r;
    word_fill[32'(beat_pos)*BEAT_BITS+:BEAT_BITS] = i_beat_data;
    word_nxt = i_beat_valid ? word_fill : word_r;
    push = i_beat_valid && ((32'(beat_pos) == BEATS_PER_WORD - 1) || i_beat_last);
    push_entry.slot = i_beat_slot;
    push_entry.cell_idx = cells_t'(i_beat_offset >> CELL_SHIFT);
    push_entry.word = i_beat_offset[CELL_SHIFT-1:WORD_SHIFT];
  end

  // The word register holds data only, a frame's first beat clears it
  always_ff @(posedge i_clk) begin
    word_r <= word_nxt;
  end

  // The word's place goes in its own FIFO, so the read pointer that picks the
  // head's slot drives a few bits and not the whole word.
  kf_fifo #(
      .WIDTH($bits(word_entry_t)),
      .DEPTH(WORD_FIFO_DEPTH)
  ) u_word_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (fifo_push),
      .i_data (push_entry),
      .i_pop  (pop),
      .o_data (fifo_head),
      .o_empty(fifo_empty),
      .o_full (fifo_full),
      // The fill level is not needed, full is enough
      /* verilator lint_off PINCONNECTEMPTY */
      .o_count()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  kf_fifo #(
      .WIDTH(WORD_BITS),
      .DEPTH(WORD_FIFO_DEPTH)
  ) u_data_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (fifo_push),
      .i_data (word_fill),
      .i_pop  (pop),
      .o_data (fifo_data),
      /* verilator lint_off PINCONNECTEMPTY */
      // Both FIFOs move together, the other one reports the level
      .o_empty(),
      .o_full (),
      .o_count()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign o_room = !fifo_full;

  // Oldest frame owed a cell
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      owed[s] = (i_want[s] != store_r[s].asked) && !i_stop[s] && !store_r[s].pool_drop;
    end
    pick_valid = 1'b0;
    pick = i_oldest_slot;
    for (int i = SLOTS - 1; i >= 0; i--) begin
      if (owed[i_oldest_slot+SLOT_W'(i)]) begin
        pick_valid = 1'b1;
        pick = i_oldest_slot + SLOT_W'(i);
      end
    end
  end

  // Cell request. It drops for at least one cycle after each answer, which
  // admission needs to tell a new request from the one just served.
  always_comb begin
    req_nxt = req_r;
    req_slot_nxt = req_slot_r;
    req_data_nxt = req_data_r;
    if (req_r) begin
      req_nxt = !i_cell_rsp_valid;
    end else if (pick_valid) begin
      req_nxt = 1'b1;
      req_slot_nxt = pick;
      req_data_nxt.tclass = i_tclass[pick];
      req_data_nxt.lossless = i_lossless[pick];
      req_data_nxt.pausing = i_pausing[pick];
      req_data_nxt.bank = bank_r;
      req_data_nxt.first = (store_r[pick].asked == '0);
      req_data_nxt.prev = store_r[pick].last;
    end
  end

  // Slot cell state
  always_comb begin
    store_nxt = store_r;
    bank_nxt  = bank_r;

    if (i_open) begin
      store_nxt[i_open_slot] = '0;
    end

    if (i_cell_rsp_valid) begin
      store_nxt[req_slot_r].asked = store_r[req_slot_r].asked + 1'b1;
      if (i_cell_rsp.ok) begin
        store_nxt[req_slot_r].cells = store_r[req_slot_r].cells + 1'b1;
        store_nxt[req_slot_r].prev  = store_r[req_slot_r].last;
        store_nxt[req_slot_r].last  = i_cell_rsp.cell_id;
        if (store_r[req_slot_r].cells == '0) begin
          store_nxt[req_slot_r].head = i_cell_rsp.cell_id;
        end
        case (i_cell_rsp.pool)
          POOL_GUAR: store_nxt[req_slot_r].split.guar = store_r[req_slot_r].split.guar + 1'b1;
          POOL_SHARED: store_nxt[req_slot_r].split.shared = store_r[req_slot_r].split.shared + 1'b1;
          POOL_HEAD: store_nxt[req_slot_r].split.head = store_r[req_slot_r].split.head + 1'b1;
          default: ;
        endcase
        bank_nxt = !i_cell_rsp.cell_id[0];
      end else begin
        store_nxt[req_slot_r].pool_drop = 1'b1;
      end
    end
  end

  // Lossless frames younger than the head word and than the word waiting in
  // the write register. Slots count from the oldest, so a younger frame has a
  // higher rank.
  always_comb begin
    head_rank = head.slot - i_oldest_slot;
    wr_rank = wr_slot_r - i_oldest_slot;
    lossless_after_head = 1'b0;
    lossless_after_wr = 1'b0;
    for (int s = 0; s < SLOTS; s++) begin
      slot_rank = SLOT_W'(s) - i_oldest_slot;
      if (i_used[s] && i_lossless[s] && (slot_rank > head_rank)) begin
        lossless_after_head = 1'b1;
      end
      if (i_used[s] && i_lossless[s] && (slot_rank > wr_rank)) begin
        lossless_after_wr = 1'b1;
      end
    end
  end

  // Word writer. A word's cell is the frame's newest or the one before, since
  // the FIFO holds at most one cell of words and the next cell is only asked
  // for once its first beat is in. The write request comes from a register,
  // so the cell lookup stays out of the arbiter's cycle.
  //
  // Two shortcuts save a cycle each on a frame's last word. With the FIFO
  // empty, the word completed in this cycle is loaded at once and enters the
  // FIFO only when it cannot be. A word that waits for the cell being
  // answered is loaded in the answer's cycle, which matters for a short
  // frame that ended before its cell came.
  //
  // The class of a waiting write may rise when a lossless frame of the port
  // is classified behind it, and never falls. The buffer manager reloads its
  // request flop in every cycle and picks by the class it holds.
  always_comb begin
    head_valid = !fifo_empty || push;
    head = fifo_empty ? push_entry : fifo_head;
    head_data = fifo_empty ? word_fill : fifo_data;

    head_cells = store_r[head.slot].cells;
    granted_now = i_cell_rsp_valid && i_cell_rsp.ok && (req_slot_r == head.slot) &&
        (head.cell_idx == head_cells);
    held = (head.cell_idx < head_cells) || granted_now;
    if (granted_now) begin
      wr_cell = i_cell_rsp.cell_id;
    end else if (head.cell_idx == head_cells - 1'b1) begin
      wr_cell = store_r[head.slot].last;
    end else begin
      wr_cell = store_r[head.slot].prev;
    end
    orphan = !held && (i_stop[head.slot] || store_r[head.slot].pool_drop) &&
        !(req_r && (req_slot_r == head.slot));
    load = head_valid && held && (!wr_valid_r || i_wr_ready);
    pop = !fifo_empty && (load || orphan);
    fifo_push = push && !(fifo_empty && load);

    wr_valid_nxt = load || (wr_valid_r && !i_wr_ready);
    wr_req_nxt = wr_req_r;
    wr_slot_nxt = wr_slot_r;
    if (load) begin
      wr_req_nxt.cell_id = wr_cell;
      wr_req_nxt.word = head.word;
      wr_req_nxt.lossless = i_lossless[head.slot] || lossless_after_head;
      wr_req_nxt.data = head_data;
      wr_slot_nxt = head.slot;
    end else if (lossless_after_wr) begin
      wr_req_nxt.lossless = 1'b1;
    end
  end

  assign o_wr_valid = wr_valid_r;
  assign o_wr_req   = wr_req_r;

  // Write request data, qualified by wr_valid_r
  always_ff @(posedge i_clk) begin
    wr_req_r  <= wr_req_nxt;
    wr_slot_r <= wr_slot_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      store_r    <= '0;
      req_r      <= 1'b0;
      req_slot_r <= '0;
      req_data_r <= '0;
      bank_r     <= FIRST_BANK;
      wr_valid_r <= 1'b0;
    end else begin
      store_r    <= store_nxt;
      req_r      <= req_nxt;
      req_slot_r <= req_slot_nxt;
      req_data_r <= req_data_nxt;
      bank_r     <= bank_nxt;
      wr_valid_r <= wr_valid_nxt;
    end
  end

  // Outputs
  assign o_cell_req = req_r;
  assign o_cell_req_data = req_data_r;
  assign o_oldest_head = store_r[i_oldest_slot].head;
  assign o_oldest_cells = store_r[i_oldest_slot].cells;
  assign o_oldest_split = store_r[i_oldest_slot].split;
  assign o_oldest_pool = store_r[i_oldest_slot].pool_drop;

  // The frame is idle from the ready of its last word on, so its descriptor
  // can be registered in that cycle. The word is written in the next cycle,
  // long before the pipeline queues the frame.
  assign o_oldest_idle   = !(req_r && (req_slot_r == i_oldest_slot)) &&
      ((i_want[i_oldest_slot] == store_r[i_oldest_slot].asked) || i_stop[i_oldest_slot] ||
       store_r[i_oldest_slot].pool_drop) && (fifo_empty || (fifo_head.slot != i_oldest_slot)) &&
      !(wr_valid_r && !i_wr_ready && (wr_slot_r == i_oldest_slot));

`ifndef SYNTHESIS
  logic req_wait;
  logic wr_wait;
  assign req_wait = o_cell_req && !i_cell_rsp_valid;
  assign wr_wait  = o_wr_valid && !i_wr_ready;

  // Cell request held unchanged until answered, then dropped for a cycle
  a_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) req_wait |=> o_cell_req);
  a_req_data_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) req_wait |=> $stable(o_cell_req_data));
  a_req_gap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cell_rsp_valid |=> !o_cell_req);
  a_rsp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cell_rsp_valid |-> o_cell_req);

  // Word write held until taken, its class only rising
  a_wr_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_wait |=> o_wr_valid);
  a_wr_data_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_wait |=> $stable(
      o_wr_req.cell_id
  ) && $stable(
      o_wr_req.word
  ) && $stable(
      o_wr_req.data
  ) && !$fell(
      o_wr_req.lossless
  ));

  // A lossless write belongs to a lossless frame or has one behind it, and a
  // write with a lossless frame behind it turns lossless in the next cycle
  a_wr_lossless_cause :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_wr_valid && o_wr_req.lossless) |-> (i_lossless[wr_slot_r] || lossless_after_wr));
  a_wr_promoted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (wr_wait && lossless_after_wr) |=> o_wr_req.lossless);
  a_wr_slot_used :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wr_valid |-> i_used[wr_slot_r]);

  // Words only go to one of the frame's two newest cells
  a_wr_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      load |-> (32'(head_cells) - 32'(head.cell_idx) <= 2));

  // Cells granted per slot, kept for checking only
  cell_t granted[SLOTS][MAX_FRAME_CELLS];
  cells_t grant_idx;
  assign grant_idx = store_r[req_slot_r].cells;
  always_ff @(posedge i_clk) begin
    if (i_cell_rsp_valid && i_cell_rsp.ok && (32'(grant_idx) < MAX_FRAME_CELLS)) begin
      granted[req_slot_r][grant_idx] <= i_cell_rsp.cell_id;
    end
  end

  // Every word goes to the cell granted for its place in the frame, checked
  // a cycle later because a word may be loaded in its cell's answer cycle
  a_wr_own_cell :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      load |=> (wr_req_r.cell_id == granted[wr_slot_r][$past(
      head.cell_idx
  )]));

  for (genvar s = 0; s < SLOTS; s++) begin : g_slot_check
    a_cells_max :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        32'(store_r[s].cells) <= MAX_FRAME_CELLS);
    a_asked_max :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) store_r[s].asked <= i_want[s]);
  end
`endif

endmodule
