// Egress reader. A dequeued head waits in the pending slot for its metadata,
// so one frame is prefetched while the active frame issues its word reads.
// The metadata read and the read of word 0 go out in the cycle the head
// arrives, word 0 only once the active frame has issued its last read. Word
// 1 follows in the cycle after word 0's ready once it is due, still ahead of
// the metadata, because a frame that strips tags shows it five beats after
// the first. The active frame reads the remaining words cell after cell and
// reads each cell's link as soon as the cell becomes current. A word is requested only
// when the word FIFO has room for every outstanding response, and the head
// cell is released when the response to the last word has arrived. Reads of
// a lossless frame are lossless. A word read turns urgent when a 1 Gb/s line
// would need its word within the urgent read bound, word 0 included, and word
// 0 of a lossless frame taken by an idle port is urgent from the start.
module kf_egr_read
  import kf_tm_pkg::*;
  import kf_egr_pkg::*;
#(
    parameter  int PORT            = 0,
    parameter  int WORD_FIFO_DEPTH = 4,
    localparam int WORD_COUNT_W    = $clog2(WORD_FIFO_DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,
    // Only this port's transmit and edit settings are used
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // Taken frames have at most the pick window left for the MAC
    input logic i_window_open,

    // Next frame from the queue manager, with the class's lossless flag
    output logic  o_ready,
    input  logic  i_head_valid,
    input  cell_t i_head_cell,
    input  logic  i_head_lossless,
    // Nothing taken earlier is left to send
    input  logic  i_port_idle,

    // Metadata read
    output logic  o_meta_rd_valid,
    input  logic  i_meta_rd_ready,
    output cell_t o_meta_rd_cell,
    output logic  o_meta_rd_lossless,
    input  logic  i_meta_rd_rsp,
    input  meta_t i_meta_rd_data,

    // Link read
    output logic  o_link_rd_valid,
    input  logic  i_link_rd_ready,
    output cell_t o_link_rd_cell,
    output logic  o_link_rd_lossless,
    input  logic  i_link_rd_rsp,
    input  cell_t i_link_rd_data,

    // Word read, responses land in the word FIFO
    output logic                       o_rd_valid,
    input  logic                       i_rd_ready,
    output rd_req_t                    o_rd_req,
    output logic                       o_rd_urgent,
    input  logic                       i_rd_rsp,
    input  logic    [WORD_COUNT_W-1:0] i_word_count,
    output logic    [WORD_COUNT_W-1:0] o_rd_pending,

    // Release slots, reserved by the last word read and by an early word 1,
    // and the tags of the word responses
    output logic  o_last_read,
    output logic  o_early1_read,
    output logic  o_pend_to_act,
    output logic  o_two_words,
    output cell_t o_pend_cell,
    input  logic  i_rel_room,
    output logic  o_rsp_last,
    output logic  o_rsp_early1,
    output cell_t o_rsp_head,

    // Frame report
    output logic      o_info_valid,
    output deq_info_t o_info,

    // Frame handed to the editor
    output logic     o_frame_valid,
    input  logic     i_frame_ready,
    output meta_t    o_frame_meta,
    output egr_cfg_t o_frame_cfg,

    // Frame flushed by a disabled port, and room for its release
    output logic o_flush_valid,
    input  logic i_flush_ready,
    output len_t o_flush_len,
    input  logic i_flush_room,

    // Words of the pending frame requested before its plan
    output logic [1:0] o_early_words,

    // Line time until a 1 Gb/s MAC reaches byte 0 of the active frame and of
    // a frame not planned yet, the beats the active frame's edit strips ahead
    // of the body, from its plan, and whether the MAC has taken its first beat
    input sched_t       i_sched_base,
    input sched_t       i_sched_next,
    input logic   [1:0] i_strip_beats,
    input logic         i_started
);

  localparam int CELL_IDX_W = FRAME_WORDS_W - WORD_IDX_W;

  // A word read that turns urgent is ready within URGENT_BOUND cycles: two
  // flops on the way to the pick, the ready flop, one write picked before it
  // was seen, nine older urgent reads and the drains of a held word. It turns
  // urgent when a 1 Gb/s line would take the beat ahead of the word's first
  // beat within that bound plus the four cycles from ready to the word FIFO
  // and one for the line time the model rounds up.
  localparam int URGENT_BOUND = 23;
  localparam int URGENT_LINE = LINE_CYCLE * (URGENT_BOUND + 5);
  // Word 1 of a frame whose first beat has not gone yet is due later, at the
  // bound of a read that is not held. A busy port reads it while the frame
  // in progress and the gap go out. At the full level it turns urgent at
  // almost every frame start, ahead of the word 0 reads of other ports that
  // take in the same cycle, and their first beats come late. Word 0 is due at
  // the same level before the MAC wants the frame's first beat.
  localparam int START_BOUND = 13;
  localparam int START_LINE = LINE_CYCLE * (START_BOUND + 5);
  // Word 1 is read right after word 0, before the plan is in, so its due
  // time is taken for the largest strip (three beats), which shows it in beat 5
  localparam int STRIP_BEATS_MAX = (HDR_MAX_BYTES + BEAT_BYTES - 1) / BEAT_BYTES;
  localparam int WORD1_LINE = LINE_BYTE * BEAT_BYTES * (BEATS_PER_WORD - STRIP_BEATS_MAX - 1);
  localparam int START1_LINE = START_LINE - WORD1_LINE;

  typedef enum logic [2:0] {
    PEND_IDLE,
    PEND_META_REQ,
    PEND_META_WAIT,
    PEND_READY,
    PEND_PLAN
  } pend_state_t;

  typedef enum logic [2:0] {
    EARLY_NONE,
    EARLY_WAIT,
    EARLY_REQ,
    EARLY_DONE,
    EARLY_REQ1,
    EARLY_DONE1
  } early_state_t;

  typedef enum logic [1:0] {
    LINK_IDLE,
    LINK_REQ,
    LINK_WAIT,
    LINK_HAVE
  } link_state_t;

  // An early word 1 is the frame's last word when the frame has two words,
  // which is known only once the metadata is in
  typedef struct packed {
    logic  last;
    logic  early1;
    cell_t head;
  } rd_tag_t;

  // Pending slot
  pend_state_t                     pend_state_r;
  pend_state_t                     pend_state_nxt;
  cell_t                           pend_cell_r;
  cell_t                           pend_cell_nxt;
  logic                            pend_flush_r;
  logic                            pend_flush_nxt;
  logic                            pend_lossless_r;
  logic                            pend_lossless_nxt;
  logic                            pend_hurry_r;
  logic                            pend_hurry_nxt;
  logic                            pend_rush_r;
  logic                            pend_rush_nxt;
  logic                            pend_due_r;
  logic                            pend_due_nxt;
  logic                            next_due;
  logic                            pend_due1_r;
  logic                            pend_due1_nxt;
  logic                            next_due1;
  early_state_t                    early_state_r;
  early_state_t                    early_state_nxt;
  egr_cfg_t                        pend_cfg_r;
  egr_cfg_t                        pend_cfg_nxt;
  meta_t                           pend_meta_r;
  meta_t                           pend_meta_nxt;
  logic                            ready_r;
  logic                            ready_nxt;
  logic                            tx_en_r;
  logic                            tx_en_take_r;
  logic                            info_valid_r;
  logic                            info_valid_nxt;
  deq_info_t                       info_r;
  deq_info_t                       info_nxt;

  // Active frame
  logic                            act_valid_r;
  logic                            act_valid_nxt;
  cell_t                           act_head_r;
  cell_t                           act_head_nxt;
  cell_t                           act_cell_r;
  cell_t                           act_cell_nxt;
  logic         [  CELL_IDX_W-1:0] act_cell_idx_r;
  logic         [  CELL_IDX_W-1:0] act_cell_idx_nxt;
  frame_words_t                    act_word_r;
  frame_words_t                    act_word_nxt;
  frame_words_t                    act_last_word_r;
  frame_words_t                    act_last_word_nxt;
  logic                            act_lossless_r;
  logic                            act_lossless_nxt;
  logic                            act_hurry_r;
  logic                            act_hurry_nxt;
  logic                            act_due1_r;
  logic                            act_due1_nxt;
  logic                            sched_urgent_r;
  logic                            sched_urgent_nxt;
  sched_t                          sched_need;
  logic                            first_due;
  logic                            sched_due;
  link_state_t                     link_state_r;
  link_state_t                     link_state_nxt;
  cell_t                           link_next_r;
  cell_t                           link_next_nxt;

  // Outstanding reads
  logic                            tag_push;
  rd_tag_t                         tag_in;
  rd_tag_t                         tag_out;
  logic                            tag_empty;
  logic                            tag_full;
  logic         [WORD_COUNT_W-1:0] tag_count;

  logic                            head_take;
  logic                            head_hurry;
  logic                            head_flush;
  logic                            head_rush;
  logic                            meta_bypass;
  logic                            pend_to_act;
  len_t                            act_len;
  logic                            early_room;
  logic                            early_valid;
  logic                            early_fire;
  logic                            early1_valid;
  logic                            early1_fire;
  logic                            early_word0_done;
  logic                            early_word1_done;
  logic                            two_words;
  logic                            act_rd_valid;
  logic                            pend_flushed;
  logic                            new_cell;
  logic                            cell_ok;
  logic                            word_room;
  logic                            last_word;
  logic                            rel_room;
  logic                            rd_fire;
  logic                            act_fire;
  logic         [  CELL_IDX_W-1:0] last_cell_idx;
  frame_words_t                    frame_words;

  // Word 0 of the pending frame turns urgent once the MAC would want its first
  // beat within the start level, counted from the frames planned ahead of it.
  // The flag waits a flop, to keep the compare off the request.
  assign next_due  = i_sched_next <= sched_t'(START_LINE);
  assign next_due1 = i_sched_next <= sched_t'(START1_LINE);

  // Pending slot
  always_comb begin
    pend_state_nxt = pend_state_r;
    pend_cell_nxt = pend_cell_r;
    pend_flush_nxt = pend_flush_r;
    pend_lossless_nxt = pend_lossless_r;
    pend_hurry_nxt = pend_hurry_r;
    pend_rush_nxt = pend_rush_r || (pend_flush_r && tx_en_r);
    pend_due_nxt = pend_due_r || next_due;
    pend_due1_nxt = pend_due1_r || next_due1;
    pend_cfg_nxt = pend_cfg_r;
    pend_meta_nxt = pend_meta_r;
    info_valid_nxt = 1'b0;
    info_nxt = info_r;

    head_take = (pend_state_r == PEND_IDLE) && i_head_valid;

    // An idle port's lossless frame is due within the latency bound, so its
    // word 0 reads as urgent. A busy port has the frame in progress to cover it.
    head_hurry = i_head_lossless && i_port_idle;
    // The take is flushed by the TX_EN that also set its ready, from the cycle
    // before the take. The head comes one cycle after the take, so that TX_EN
    // is two flops old here. A younger one would send a frame taken outside the
    // window when the port is enabled in the cycle of the take.
    head_flush = !tx_en_take_r;
    // A flushed frame holds the pending slot until its metadata is in. Once
    // TX_EN is set again its metadata read turns lossless, so the next frame
    // does not wait behind best-effort readers. While the port flushes, the
    // read stays best effort and leaves the table to the sending ports.
    head_rush = head_flush && tx_en_r;

    // The metadata response can start the active frame in its own cycle. Its
    // plan is then pushed one cycle later from the captured metadata, to keep
    // the plan arithmetic off the broadcast response bus.
    meta_bypass = (pend_state_r == PEND_META_WAIT) && i_meta_rd_rsp && !pend_flush_r
        && !act_valid_r && i_frame_ready;
    pend_to_act = meta_bypass
        || ((pend_state_r == PEND_READY) && !pend_flush_r && !act_valid_r && i_frame_ready);
    act_len = meta_bypass ? i_meta_rd_data.len : pend_meta_r.len;
    pend_flushed = (pend_state_r == PEND_READY) && pend_flush_r && i_flush_ready;

    case (pend_state_r)
      PEND_IDLE: begin
        pend_due_nxt  = head_take && next_due;
        pend_due1_nxt = head_take && next_due1;
        if (head_take) begin
          pend_state_nxt          = i_meta_rd_ready ? PEND_META_WAIT : PEND_META_REQ;
          pend_cell_nxt           = i_head_cell;
          pend_flush_nxt          = head_flush;
          pend_lossless_nxt       = i_head_lossless;
          pend_hurry_nxt          = head_hurry;
          pend_rush_nxt           = head_rush;
          pend_cfg_nxt.vlan_mode  = i_cfg.port[PORT].vlan_mode;
          pend_cfg_nxt.pcp_remark = i_cfg.port[PORT].pcp_remark;
          pend_cfg_nxt.def_vid    = i_cfg.port[PORT].def_vid;
          pend_cfg_nxt.red_id     = i_cfg.port[PORT].red_id;
        end
      end
      PEND_META_REQ: begin
        if (i_meta_rd_ready) begin
          pend_state_nxt = PEND_META_WAIT;
        end
      end
      PEND_META_WAIT: begin
        if (i_meta_rd_rsp) begin
          pend_state_nxt  = meta_bypass ? PEND_PLAN : PEND_READY;
          pend_meta_nxt   = i_meta_rd_data;
          info_valid_nxt  = 1'b1;
          info_nxt.tclass = i_meta_rd_data.tclass;
          info_nxt.len    = i_meta_rd_data.len;
          info_nxt.cells  = len_to_cells(i_meta_rd_data.len);
        end
      end
      PEND_READY: begin
        if (pend_to_act || pend_flushed) begin
          pend_state_nxt = PEND_IDLE;
        end
      end
      PEND_PLAN: begin
        pend_state_nxt = PEND_IDLE;
      end
      default: begin
        pend_state_nxt = PEND_IDLE;
      end
    endcase

    // Early word 0
    // A request still waiting for its ready when the frame becomes active is
    // taken over by the active frame, which asks for the same word.
    early_state_nxt = early_state_r;
    case (early_state_r)
      EARLY_NONE: begin
        if (head_take && !head_flush) begin
          early_state_nxt = early_fire ? EARLY_DONE : (early_valid ? EARLY_REQ : EARLY_WAIT);
        end
      end
      EARLY_WAIT: begin
        if (early_valid) begin
          early_state_nxt = early_fire ? EARLY_DONE : EARLY_REQ;
        end
      end
      EARLY_REQ: begin
        if (early_fire) begin
          early_state_nxt = EARLY_DONE;
        end
      end
      EARLY_DONE: begin
        if (early1_valid) begin
          early_state_nxt = early1_fire ? EARLY_DONE1 : EARLY_REQ1;
        end
      end
      EARLY_REQ1: begin
        if (early1_fire) begin
          early_state_nxt = EARLY_DONE1;
        end
      end
      EARLY_DONE1: begin
      end
      default: begin
        early_state_nxt = EARLY_NONE;
      end
    endcase
    // The active frame takes over a word 1 request still waiting, and the
    // words read early stay counted until the plan is pushed
    if (pend_to_act) begin
      case (early_state_nxt)
        EARLY_DONE, EARLY_DONE1: begin
        end
        EARLY_REQ1: begin
          early_state_nxt = EARLY_DONE;
        end
        default: begin
          early_state_nxt = EARLY_NONE;
        end
      endcase
    end
    if (o_frame_valid) begin
      early_state_nxt = EARLY_NONE;
    end

    // Take the next frame only near the end of the one being sent, so that a
    // lossless frame arriving meanwhile is not left behind a best-effort pick.
    // A disabled port sends nothing, and its flushes need no window, only room
    // for their releases, so a flushed frame never waits for its release.
    ready_nxt = (pend_state_nxt == PEND_IDLE)
        && (i_cfg.port[PORT].tx_en ? i_window_open : i_flush_room);
  end

  // Word requests
  always_comb begin
    frame_words = frame_words_t'((32'(act_len) + WORD_BYTES - 1) >> WORD_OFFSET_W);
    two_words = frame_words == frame_words_t'(2);
    last_cell_idx = act_last_word_r[FRAME_WORDS_W-1:WORD_IDX_W];
    new_cell = act_word_r[FRAME_WORDS_W-1:WORD_IDX_W] != act_cell_idx_r;
    cell_ok = !new_cell || (link_state_r == LINK_HAVE);
    word_room = (int'(i_word_count) + int'(tag_count)) < WORD_FIFO_DEPTH;
    last_word = act_word_r == act_last_word_r;
    rel_room = i_rel_room;
    act_rd_valid = act_valid_r && cell_ok && word_room && (!last_word || rel_room);

    // Words 0 and 1 of the pending frame go after the last read of the
    // active one. Word 1 goes ahead of the plan only once it is due, which
    // leaves the reads of busy ports as they were. Every frame has word 1 in
    // its head cell, and word 1 asks for room for a release too, because it
    // may be the last word.
    early_room = !act_valid_r && word_room;
    early_valid = early_room && ((head_take && !head_flush) || (early_state_r == EARLY_WAIT)
        || (early_state_r == EARLY_REQ));
    early1_valid = early_room && rel_room && pend_due1_r
        && ((early_state_r == EARLY_DONE) || (early_state_r == EARLY_REQ1));

    if (act_valid_r) begin
      o_rd_req.cell_id = new_cell ? link_next_r : act_cell_r;
      o_rd_req.word = act_word_r[WORD_IDX_W-1:0];
      o_rd_req.lossless = act_lossless_r;
      o_rd_urgent       = sched_urgent_r || (act_hurry_r && (act_word_r == '0))
          || (act_due1_r && (act_word_r == frame_words_t'(1)));
    end else if (early1_valid) begin
      o_rd_req.cell_id  = pend_cell_r;
      o_rd_req.word     = WORD_IDX_W'(1);
      o_rd_req.lossless = pend_lossless_r;
      o_rd_urgent       = pend_due1_r;
    end else begin
      o_rd_req.cell_id  = head_take ? i_head_cell : pend_cell_r;
      o_rd_req.word     = '0;
      o_rd_req.lossless = head_take ? i_head_lossless : pend_lossless_r;
      o_rd_urgent       = head_take ? head_hurry : (pend_hurry_r || pend_due_r);
    end
    o_rd_valid = act_rd_valid || early_valid || early1_valid;
    rd_fire = o_rd_valid && i_rd_ready;
    act_fire = act_rd_valid && i_rd_ready;
    early_fire = early_valid && i_rd_ready;
    early1_fire = early1_valid && i_rd_ready;

    early_word0_done = (early_state_r == EARLY_DONE) || (early_state_r == EARLY_REQ1)
        || (early_state_r == EARLY_DONE1) || early_fire;
    early_word1_done = (early_state_r == EARLY_DONE1) || early1_fire;

    tag_push = rd_fire;
    tag_in.last = act_valid_r && last_word;
    tag_in.early1 = early1_valid;
    tag_in.head = act_valid_r ? act_head_r : o_rd_req.cell_id;
  end

  // Urgency of the active frame's next word read. Stored word k first shows
  // in output beat 8k minus the stripped beats, so it must be in the FIFO
  // when a 1 Gb/s MAC takes the beat before that one. The flag is kept until
  // the read's ready, and the plan must be in before the schedule applies.
  // Word 0 must be there when the MAC would take beat 0. Its flag has a flop
  // of its own, to keep its compare off the longer one of the later words.
  always_comb begin
    sched_need = i_sched_base + sched_t'(BEATS_PER_WORD * BEAT_BYTES * LINE_BYTE) * sched_t'(act_word_r)
        - sched_t'(BEAT_BYTES * LINE_BYTE) * (sched_t'(i_strip_beats) + sched_t'(1));
    sched_due = act_valid_r && !o_frame_valid && (act_word_r != '0) && (sched_need <= sched_t'(
        (i_started || (act_word_r != frame_words_t'(1))) ? URGENT_LINE : START_LINE));
    sched_urgent_nxt = !rd_fire && (sched_urgent_r || sched_due);
    first_due = act_valid_r && !o_frame_valid && (i_sched_base <= sched_t'(START_LINE));
  end

  // Word 1 is due from the time the largest strip would need it, so its flag
  // is set before the read is raised, in the cycle after word 0's ready. It
  // counts from the pending frame until the plan is pushed.
  always_comb begin
    if (pend_to_act) begin
      act_due1_nxt = pend_due1_r || next_due1;
    end else if (o_frame_valid) begin
      act_due1_nxt = act_due1_r || next_due1;
    end else begin
      act_due1_nxt = act_due1_r || (act_valid_r && (i_sched_base <= sched_t'(START1_LINE)));
    end
  end

  // Active frame and link reads
  always_comb begin
    act_valid_nxt     = act_valid_r;
    act_head_nxt      = act_head_r;
    act_cell_nxt      = act_cell_r;
    act_cell_idx_nxt  = act_cell_idx_r;
    act_word_nxt      = act_word_r;
    act_last_word_nxt = act_last_word_r;
    act_lossless_nxt  = act_lossless_r;
    act_hurry_nxt     = act_hurry_r || first_due;
    link_state_nxt    = link_state_r;
    link_next_nxt     = link_next_r;

    if (pend_to_act) begin
      act_valid_nxt     = !(early_word1_done && two_words);
      act_head_nxt      = pend_cell_r;
      act_cell_nxt      = pend_cell_r;
      act_cell_idx_nxt  = '0;
      act_word_nxt      = early_word1_done ? frame_words_t'(2) : frame_words_t'(early_word0_done);
      act_last_word_nxt = frame_words - 1'b1;
      act_lossless_nxt  = pend_lossless_r;
      act_hurry_nxt     = pend_hurry_r || pend_due_r || next_due;
      link_state_nxt    = (frame_words > frame_words_t'(WORDS_PER_CELL)) ? LINK_REQ : LINK_IDLE;
    end

    if (act_fire) begin
      act_word_nxt = act_word_r + 1'b1;
      if (last_word) begin
        act_valid_nxt = 1'b0;
      end
      if (new_cell) begin
        act_cell_nxt     = link_next_r;
        act_cell_idx_nxt = act_cell_idx_r + 1'b1;
        link_state_nxt   = (act_cell_idx_r + 1'b1 != last_cell_idx) ? LINK_REQ : LINK_IDLE;
      end
    end

    case (link_state_r)
      LINK_REQ: begin
        if (i_link_rd_ready) begin
          link_state_nxt = LINK_WAIT;
        end
      end
      LINK_WAIT: begin
        if (i_link_rd_rsp) begin
          link_state_nxt = LINK_HAVE;
          link_next_nxt  = i_link_rd_data;
        end
      end
      LINK_IDLE, LINK_HAVE: begin
      end
      default: begin
        link_state_nxt = LINK_IDLE;
      end
    endcase
  end

  kf_fifo #(
      .WIDTH($bits(rd_tag_t)),
      .DEPTH(WORD_FIFO_DEPTH)
  ) u_tag_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (tag_push),
      .i_data (tag_in),
      .i_pop  (i_rd_rsp),
      .o_data (tag_out),
      .o_empty(tag_empty),
      .o_full (tag_full),
      .o_count(tag_count)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_state_r    <= PEND_IDLE;
      pend_cell_r     <= '0;
      pend_flush_r    <= 1'b0;
      pend_lossless_r <= 1'b0;
      pend_hurry_r    <= 1'b0;
      pend_rush_r     <= 1'b0;
      pend_due_r      <= 1'b0;
      pend_due1_r     <= 1'b0;
      early_state_r   <= EARLY_NONE;
      pend_cfg_r      <= '0;
      pend_meta_r     <= '0;
      ready_r         <= 1'b0;
      tx_en_r         <= 1'b1;
      tx_en_take_r    <= 1'b1;
      info_valid_r    <= 1'b0;
      info_r          <= '0;
      act_valid_r     <= 1'b0;
      act_head_r      <= '0;
      act_cell_r      <= '0;
      act_cell_idx_r  <= '0;
      act_word_r      <= '0;
      act_last_word_r <= '0;
      act_lossless_r  <= 1'b0;
      act_hurry_r     <= 1'b0;
      act_due1_r      <= 1'b0;
      sched_urgent_r  <= 1'b0;
      link_state_r    <= LINK_IDLE;
      link_next_r     <= '0;
    end else begin
      pend_state_r    <= pend_state_nxt;
      pend_cell_r     <= pend_cell_nxt;
      pend_flush_r    <= pend_flush_nxt;
      pend_lossless_r <= pend_lossless_nxt;
      pend_hurry_r    <= pend_hurry_nxt;
      pend_rush_r     <= pend_rush_nxt;
      pend_due_r      <= pend_due_nxt;
      pend_due1_r     <= pend_due1_nxt;
      early_state_r   <= early_state_nxt;
      pend_cfg_r      <= pend_cfg_nxt;
      pend_meta_r     <= pend_meta_nxt;
      ready_r         <= ready_nxt;
      tx_en_r         <= i_cfg.port[PORT].tx_en;
      tx_en_take_r    <= tx_en_r;
      info_valid_r    <= info_valid_nxt;
      info_r          <= info_nxt;
      act_valid_r     <= act_valid_nxt;
      act_head_r      <= act_head_nxt;
      act_cell_r      <= act_cell_nxt;
      act_cell_idx_r  <= act_cell_idx_nxt;
      act_word_r      <= act_word_nxt;
      act_last_word_r <= act_last_word_nxt;
      act_lossless_r  <= act_lossless_nxt;
      act_hurry_r     <= act_hurry_nxt;
      act_due1_r      <= act_due1_nxt;
      sched_urgent_r  <= sched_urgent_nxt;
      link_state_r    <= link_state_nxt;
      link_next_r     <= link_next_nxt;
    end
  end

  // Outputs
  assign o_ready = ready_r;
  assign o_meta_rd_valid = (pend_state_r == PEND_META_REQ) || head_take;
  assign o_meta_rd_cell = head_take ? i_head_cell : pend_cell_r;
  assign o_meta_rd_lossless = head_take ? (head_hurry || head_rush)
      : (pend_hurry_r || pend_rush_r || (pend_flush_r && tx_en_r));
  assign o_link_rd_valid = (link_state_r == LINK_REQ);
  assign o_link_rd_cell = act_cell_r;
  // Every link read of a port goes oldest first, so the next cell's link is
  // back within a bound whatever the frame's class. Only the free engine's
  // walks read links round robin.
  assign o_link_rd_lossless = 1'b1;
  assign o_info_valid = info_valid_r;
  assign o_info = info_r;
  assign o_frame_valid   = (pend_state_r == PEND_PLAN)
      || ((pend_state_r == PEND_READY) && pend_to_act);
  assign o_frame_meta = pend_meta_r;
  assign o_frame_cfg = pend_cfg_r;
  assign o_flush_valid = (pend_state_r == PEND_READY) && pend_flush_r;
  assign o_flush_len = pend_meta_r.len;
  always_comb begin
    case (early_state_r)
      EARLY_DONE, EARLY_REQ1: o_early_words = 2'd1;
      EARLY_DONE1:            o_early_words = 2'd2;
      default:                o_early_words = 2'd0;
    endcase
  end
  assign o_rd_pending = tag_count;
  assign o_last_read = act_fire && last_word;
  assign o_early1_read = early1_fire;
  assign o_pend_to_act = pend_to_act;
  assign o_two_words = two_words;
  assign o_pend_cell = pend_cell_r;
  assign o_rsp_last = tag_out.last;
  assign o_rsp_early1 = tag_out.early1;
  assign o_rsp_head = tag_out.head;

`ifndef SYNTHESIS
  // Handshakes
  a_head_when_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 
    i_head_valid |-> (pend_state_r == PEND_IDLE));
  a_take_in_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (head_take && !head_flush) |-> $past(
      i_window_open
  ));
  a_early_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (pend_state_r == PEND_IDLE) |-> (early_state_r == EARLY_NONE));
  a_early_not_flushed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (early_state_r != EARLY_NONE) |-> !pend_flush_r);
  a_early_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (early_state_r == EARLY_REQ) |-> early_valid);
  a_one_read_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {act_rd_valid, early_valid, early1_valid}
  ));
  a_early1_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (early_state_r == EARLY_REQ1) |-> (early1_valid || pend_to_act));
  a_meta_rsp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 
    i_meta_rd_rsp |-> (pend_state_r == PEND_META_WAIT));
  a_link_rsp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 
    i_link_rd_rsp |-> (link_state_r == LINK_WAIT));
  a_rd_rsp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_rsp |-> !tag_empty);
  a_meta_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_meta_rd_valid && !i_meta_rd_ready) |=> (o_meta_rd_valid && $stable(
      o_meta_rd_cell
  )));
  a_link_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_link_rd_valid && !i_link_rd_ready) |=> (o_link_rd_valid && $stable(
      o_link_rd_cell
  )));
  a_meta_lossless_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_meta_rd_valid && o_meta_rd_lossless && !i_meta_rd_ready) |=> o_meta_rd_lossless);
  a_rd_urgent_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_rd_valid && o_rd_urgent && !i_rd_ready) |=> o_rd_urgent);
  a_rd_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_rd_valid && !i_rd_ready) |=> (o_rd_valid && $stable(
      o_rd_req
  )));

  // Stored frames are never runts
  a_meta_len :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_meta_rd_rsp |-> ((int'(i_meta_rd_data.len) >= MIN_LEN)
      && (int'(i_meta_rd_data.len) <= MAX_LEN_CEIL)));

  // Room for every outstanding word
  a_word_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (int'(i_word_count) + int'(tag_count)) <= WORD_FIFO_DEPTH);
  a_tag_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tag_push |-> (!tag_full || i_rd_rsp));
  // A due word 1 is asked for, urgent, in the cycle after the ready of word 0
  a_word1_after_word0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (early_fire && pend_due1_r) |=>
    ((o_rd_valid && (o_rd_req.word == WORD_IDX_W'(1)) && o_rd_urgent) || !word_room || !rel_room));
  a_cell_advance_linked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (act_fire && new_cell) |-> (link_state_r == LINK_HAVE));
`endif

endmodule
