// Egress port: the reader fetches each dequeued frame from the buffer, the
// editor rewrites its tags on the 32-bit stream and the output stage drives
// the MAC. A frame's edit plan is computed once when its word reads start and
// waits in a small FIFO beside the word FIFO until the editor reaches it.
// The port asks for its next frame only when the frames it has taken have at
// most PICK_WINDOW_BYTES left for the MAC, so a late lossless frame still wins.
// Sent and flushed frames are released on separate channels.
// The size parameter shadows the package default so reduced builds can set it
/* verilator lint_off VARHIDDEN */
module kf_egr_port
  import kf_tm_pkg::*;
  import kf_egr_pkg::*;
#(
    parameter int PORT = 0,
    parameter int NUM_PORTS = kf_tm_pkg::NUM_PORTS
) (
    input logic i_clk,
    input logic i_rst_n,
    input cfg_t i_cfg,

    // Next frame from the queue manager, with the class's lossless flag
    output logic  o_ready,
    input  logic  i_head_valid,
    input  cell_t i_head_cell,
    input  logic  i_head_lossless,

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

    // Word read
    output logic                    o_rd_valid,
    input  logic                    i_rd_ready,
    output rd_req_t                 o_rd_req,
    output logic                    o_rd_urgent,
    input  logic                    i_rd_rsp,
    input  logic    [WORD_BITS-1:0] i_rd_data,

    // Release after the last word is read
    output logic  o_rel_valid,
    input  logic  i_rel_ready,
    output cell_t o_rel_cell,

    // Release of a flushed frame
    output logic  o_flush_rel_valid,
    input  logic  i_flush_rel_ready,
    output cell_t o_flush_rel_cell,

    // Frame report after the metadata read
    output logic      o_info_valid,
    output deq_info_t o_info,

    // AXI4-Stream master
    output logic                  o_tvalid,
    input  logic                  i_tready,
    output logic [ BEAT_BITS-1:0] o_tdata,
    output logic [BEAT_BYTES-1:0] o_tkeep,
    output logic                  o_tlast,
    output logic                  o_tuser,

    output tx_evt_t o_tx_evt
);
  /* verilator lint_on VARHIDDEN */

  if (PORT >= NUM_PORTS) begin : g_bad_port
    $error("kf_egr_port: PORT %0d is outside the %0d ports", PORT, NUM_PORTS);
  end

  localparam int WORD_FIFO_DEPTH = 4;
  localparam int WORD_COUNT_W = $clog2(WORD_FIFO_DEPTH + 1);
  localparam int PLAN_FIFO_DEPTH = 4;
  localparam int PLAN_COUNT_W = $clog2(PLAN_FIFO_DEPTH + 1);

  logic                         frame_valid;
  logic                         frame_ready;
  meta_t                        frame_meta;
  egr_cfg_t                     frame_cfg;
  egr_plan_t                    frame_plan;
  logic                         flush_valid;
  logic                         flush_ready;
  len_t                         flush_len;
  logic                         flush_push;
  logic                         flush_room;

  logic                         last_read;
  logic                         early1_read;
  logic                         pend_to_act;
  logic                         two_words;
  cell_t                        pend_cell;
  logic                         rel_room;
  logic                         rsp_last;
  logic                         rsp_early1;
  cell_t                        rsp_head;

  logic                         plan_pop;
  egr_plan_t                    plan;
  logic                         plan_empty;
  logic                         plan_full;
  logic      [PLAN_COUNT_W-1:0] plan_count;

  logic                         word_pop;
  logic      [   WORD_BITS-1:0] word;
  logic                         word_empty;
  logic                         word_full;
  logic      [WORD_COUNT_W-1:0] word_count;

  logic                         beat_valid;
  logic                         beat_ready;
  egr_beat_t                    beat;
  logic                         sent_valid;
  len_t                         sent_len;

  logic      [SEND_BYTES_W-1:0] send_bytes_r;
  logic      [SEND_BYTES_W-1:0] send_bytes_nxt;
  logic      [SEND_BYTES_W-1:0] send_bytes_left;
  logic      [SEND_BYTES_W-1:0] beat_bytes;
  logic                         beat_taken;
  logic                         window_open;
  logic      [             1:0] early_words;
  logic                         port_idle;
  logic      [WORD_COUNT_W-1:0] rd_pending;
  logic                         draining;

  localparam int LINE_SUM_W = LINE_W + 2;
  localparam int LINE_MAX = 2 ** LINE_W - 1;

  line_t                   line_r;
  line_t                   line_nxt;
  logic   [LINE_SUM_W-1:0] line_sum;
  logic                    frame_first_r;
  logic                    first_taken;
  len_t                    act_len_r;
  logic   [           1:0] act_strip_r;
  logic   [           1:0] strip_beats;
  sched_t                  sched_base;
  sched_t                  sched_next;
  logic                    act_started;

  // Reader
  kf_egr_read #(
      .PORT           (PORT),
      .WORD_FIFO_DEPTH(WORD_FIFO_DEPTH)
  ) u_read (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_cfg             (i_cfg),
      .i_window_open     (window_open),
      .o_ready           (o_ready),
      .i_head_valid      (i_head_valid),
      .i_head_cell       (i_head_cell),
      .i_head_lossless   (i_head_lossless),
      .i_port_idle       (port_idle),
      .o_meta_rd_valid   (o_meta_rd_valid),
      .i_meta_rd_ready   (i_meta_rd_ready),
      .o_meta_rd_cell    (o_meta_rd_cell),
      .o_meta_rd_lossless(o_meta_rd_lossless),
      .i_meta_rd_rsp     (i_meta_rd_rsp),
      .i_meta_rd_data    (i_meta_rd_data),
      .o_link_rd_valid   (o_link_rd_valid),
      .i_link_rd_ready   (i_link_rd_ready),
      .o_link_rd_cell    (o_link_rd_cell),
      .o_link_rd_lossless(o_link_rd_lossless),
      .i_link_rd_rsp     (i_link_rd_rsp),
      .i_link_rd_data    (i_link_rd_data),
      .o_rd_valid        (o_rd_valid),
      .i_rd_ready        (i_rd_ready),
      .o_rd_req          (o_rd_req),
      .o_rd_urgent       (o_rd_urgent),
      .i_rd_rsp          (i_rd_rsp),
      .i_word_count      (word_count),
      .o_rd_pending      (rd_pending),
      .o_last_read       (last_read),
      .o_early1_read     (early1_read),
      .o_pend_to_act     (pend_to_act),
      .o_two_words       (two_words),
      .o_pend_cell       (pend_cell),
      .i_rel_room        (rel_room),
      .o_rsp_last        (rsp_last),
      .o_rsp_early1      (rsp_early1),
      .o_rsp_head        (rsp_head),
      .o_info_valid      (o_info_valid),
      .o_info            (o_info),
      .o_frame_valid     (frame_valid),
      .i_frame_ready     (frame_ready),
      .o_frame_meta      (frame_meta),
      .o_frame_cfg       (frame_cfg),
      .o_flush_valid     (flush_valid),
      .i_flush_ready     (flush_ready),
      .o_flush_len       (flush_len),
      .i_flush_room      (flush_room),
      .o_early_words     (early_words),
      .i_sched_base      (sched_base),
      .i_sched_next      (sched_next),
      .i_strip_beats     (act_strip_r),
      .i_started         (act_started)
  );

  // Releases
  assign flush_push = flush_valid && flush_ready;

  kf_egr_release u_release (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_last_read      (last_read),
      .i_early1_read    (early1_read),
      .i_pend_to_act    (pend_to_act),
      .i_two_words      (two_words),
      .i_pend_cell      (pend_cell),
      .o_rel_room       (rel_room),
      .i_rd_rsp         (i_rd_rsp),
      .i_rsp_last       (rsp_last),
      .i_rsp_early1     (rsp_early1),
      .i_rsp_head       (rsp_head),
      .i_flush_push     (flush_push),
      .i_flush_cell     (pend_cell),
      .o_flush_room     (flush_room),
      .o_rel_valid      (o_rel_valid),
      .i_rel_ready      (i_rel_ready),
      .o_rel_cell       (o_rel_cell),
      .o_flush_rel_valid(o_flush_rel_valid),
      .i_flush_rel_ready(i_flush_rel_ready),
      .o_flush_rel_cell (o_flush_rel_cell)
  );

  // Frame plans
  kf_egr_plan #(
      .PORT(PORT)
  ) u_plan (
      .i_cfg (frame_cfg),
      .i_meta(frame_meta),
      .o_plan(frame_plan)
  );

  kf_fifo #(
      .WIDTH($bits(egr_plan_t)),
      .DEPTH(PLAN_FIFO_DEPTH)
  ) u_plan_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (frame_valid),
      .i_data (frame_plan),
      .i_pop  (plan_pop),
      .o_data (plan),
      .o_empty(plan_empty),
      .o_full (plan_full),
      .o_count(plan_count)
  );

  assign frame_ready = int'(plan_count) < PLAN_FIFO_DEPTH;

  // Word FIFO, filled by read responses
  kf_fifo #(
      .WIDTH(WORD_BITS),
      .DEPTH(WORD_FIFO_DEPTH)
  ) u_word_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_rd_rsp),
      .i_data (i_rd_data),
      .i_pop  (word_pop),
      .o_data (word),
      .o_empty(word_empty),
      .o_full (word_full),
      .o_count(word_count)
  );

  // Editor
  kf_egr_edit u_edit (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_plan_valid(!plan_empty),
      .i_plan      (plan),
      .o_plan_pop  (plan_pop),
      .i_word_valid(!word_empty),
      .i_word      (word),
      .o_word_pop  (word_pop),
      .o_beat_valid(beat_valid),
      .o_beat      (beat),
      .i_beat_ready(beat_ready),
      .o_draining  (draining)
  );

  // AXI4-Stream master
  kf_egr_axi u_axi (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_beat_valid(beat_valid),
      .i_beat      (beat),
      .o_beat_ready(beat_ready),
      .o_tvalid    (o_tvalid),
      .i_tready    (i_tready),
      .o_tdata     (o_tdata),
      .o_tkeep     (o_tkeep),
      .o_tlast     (o_tlast),
      .o_tuser     (o_tuser),
      .o_sent_valid(sent_valid),
      .o_sent_len  (sent_len)
  );

  // Bytes left for the MAC
  // A plan adds its whole edited length when it is pushed, and every beat
  // the MAC takes removes its bytes. A plan pushed in the same cycle keeps
  // the window shut, since every frame is longer than the window.
  always_comb begin
    beat_taken = o_tvalid && i_tready && !o_tuser;
    beat_bytes = SEND_BYTES_W'($countones(o_tkeep));
    send_bytes_left = send_bytes_r - (beat_taken ? beat_bytes : '0);
    send_bytes_nxt = send_bytes_left + (frame_valid ? SEND_BYTES_W'(frame_plan.len_out) : '0);
    window_open = !frame_valid && (send_bytes_left <= SEND_BYTES_W'(PICK_WINDOW_BYTES));
    port_idle = send_bytes_r == '0;
  end

  // 1 Gb/s line model. The line is free for a beat when the count has run
  // down, and every beat the MAC takes adds its bytes, and the frame gap
  // after a last beat. A first beat restarts the count, so a MAC faster
  // than the line carries no lead from one frame into the next.
  always_comb begin
    first_taken = beat_taken && frame_first_r;
    line_sum = LINE_SUM_W'(first_taken ? '0 : line_r);
    if (beat_taken) begin
      line_sum = line_sum + LINE_SUM_W'(LINE_BYTE) * LINE_SUM_W'(beat_bytes)
          + (o_tlast ? LINE_SUM_W'(LINE_FRAME_GAP) : '0);
    end
    line_sum = (line_sum > LINE_SUM_W'(LINE_CYCLE)) ? line_sum - LINE_SUM_W'(LINE_CYCLE) : '0;
    line_nxt = (line_sum > LINE_SUM_W'(LINE_MAX)) ? line_t'(LINE_MAX) : line_t'(line_sum);
  end

  // Stored bytes that the edit strips ahead of the body, rounded up to beats.
  // Insertions show up as a shift above the largest strip and count as none.
  always_comb begin
    strip_beats = '0;
    if (int'(frame_plan.shift) <= HDR_MAX_BYTES) begin
      strip_beats = 2'((int'(frame_plan.shift) + BEAT_BYTES - 1) >> $clog2(BEAT_BYTES));
    end
  end

  // Line time until the MAC reaches byte 0 of the frame being read, from the
  // bytes left of earlier frames, or back to it over the bytes already taken
  always_comb begin
    sched_base = sched_t'(line_r) + sched_t'(LINE_BYTE) * (sched_t'(send_bytes_r) - sched_t'(act_len_r));
    if (send_bytes_r > SEND_BYTES_W'(act_len_r)) begin
      sched_base = sched_base + sched_t'(LINE_FRAME_GAP);
    end
    act_started = send_bytes_r < SEND_BYTES_W'(act_len_r);
  end

  // Line time until the MAC reaches byte 0 of a frame not planned yet
  always_comb begin
    sched_next = sched_t'(line_r) + sched_t'(LINE_BYTE) * sched_t'(send_bytes_r);
    if (send_bytes_r != '0) begin
      sched_next = sched_next + sched_t'(LINE_FRAME_GAP);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      send_bytes_r  <= '0;
      line_r        <= '0;
      frame_first_r <= 1'b1;
      act_len_r     <= '0;
      act_strip_r   <= '0;
    end else begin
      send_bytes_r <= send_bytes_nxt;
      line_r       <= line_nxt;
      if (beat_taken) begin
        frame_first_r <= o_tlast;
      end
      if (frame_valid) begin
        act_len_r   <= frame_plan.len_out;
        act_strip_r <= strip_beats;
      end
    end
  end

  // Statistics events. A flush waits one cycle when it meets a sent frame,
  // because both share the length field.
  assign flush_ready      = !sent_valid;
  assign o_tx_evt.sent    = sent_valid;
  assign o_tx_evt.flushed = flush_push;
  assign o_tx_evt.len     = sent_valid ? sent_len : flush_len;

`ifndef SYNTHESIS
  a_word_fifo_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_rsp |-> (!word_full || word_pop));
  a_plan_fifo_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) frame_valid |-> !plan_full);
  a_send_bytes_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    beat_taken |-> (send_bytes_r >= beat_bytes));
  // The editor keeps a frame's plan while it drains the words past the body,
  // which can outlast the last beat at the MAC
  a_send_bytes_planned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (send_bytes_r == '0) |-> (!(o_tvalid && !o_tuser) && (plan_empty
      || ((plan_count == PLAN_COUNT_W'(1)) && draining))));
  a_window_below_min_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    window_open |-> (plan_count <= PLAN_COUNT_W'(1)));
  // A word without a plan can only be word 0 or 1 of the pending frame, read
  // ahead of its metadata
  a_words_for_plans :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !word_empty |-> (!plan_empty || (int'(word_count) <= int'(early_words))));
  a_reads_for_plans :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    plan_empty |-> ((int'(word_count) + int'(rd_pending)) <= int'(early_words)));

  // The edit adds at most a tag and an HSR tag or a trailer, and pads to 60
  // bytes, or to 66 with an inserted HSR tag
  a_plan_len :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    frame_valid |-> ((int'(frame_plan.len_out) >= MIN_LEN)
      && (int'(frame_plan.len_out) <= int'(frame_meta.len) + MAX_EDIT_GROWTH)));
  a_plan_layout :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    frame_valid |-> ((frame_plan.hdr_end < frame_plan.body_end)
      && (frame_plan.body_end <= frame_plan.pad_end)
      && (frame_plan.pad_end <= frame_plan.len_out)));
`endif

endmodule
