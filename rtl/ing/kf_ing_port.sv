// Ingress port
//
// The receive inputs and the configuration are registered at the entry, and a
// beat the front end cannot take waits in a hold register. The front end
// parses and classifies each frame and asks admission whether it may start.
// The packer stores its words in the cells it is granted. Once the front end
// has seen the frame end and the packer has its last word written, the oldest
// frame's descriptor is built and presented to the frame pipeline. Frames keep
// their slots until then, so the next frames can arrive while a descriptor
// waits.
// NUM_PORTS shadows the package default so reduced builds can set it
/* verilator lint_off VARHIDDEN */
module kf_ing_port
  import kf_tm_pkg::*;
#(
    parameter int PORT = 0,
    parameter int NUM_PORTS = kf_tm_pkg::NUM_PORTS
) (
    input logic i_clk,
    input logic i_rst_n,
    input cfg_t i_cfg,
    input logic i_init_done,

    // AXI4-Stream slave
    input  logic                  i_tvalid,
    output logic                  o_tready,
    input  logic [ BEAT_BITS-1:0] i_tdata,
    input  logic [BEAT_BYTES-1:0] i_tkeep,
    input  logic                  i_tlast,
    input  logic [           1:0] i_tuser,
    input  logic [ NUM_PORTS-1:0] i_tdest,

    // Start of frame to admission, answered one cycle later
    output logic     o_sof_valid,
    output sof_req_t o_sof_req,
    input  logic     i_sof_rsp_valid,
    input  logic     i_sof_admit,

    // Cell requests, held until answered
    output logic      o_cell_req,
    output cell_req_t o_cell_req_data,
    input  logic      i_cell_rsp_valid,
    input  cell_rsp_t i_cell_rsp,

    // Word writes
    output logic    o_wr_valid,
    input  logic    i_wr_ready,
    output wr_req_t o_wr_req,

    // End-of-frame descriptor
    output logic  o_desc_valid,
    input  logic  i_desc_ready,
    output desc_t o_desc,
    output logic  o_lossless_wait
);
  /* verilator lint_on VARHIDDEN */

  localparam int SLOTS = 4;
  localparam int SLOT_W = $clog2(SLOTS);
  localparam int WORD_FIFO_DEPTH = 4;

  typedef struct packed {
    logic [BEAT_BITS-1:0]  data;
    logic [BEAT_BYTES-1:0] keep;
    logic                  last;
    logic [1:0]            user;
    port_mask_t            dest;
  } rx_beat_t;

  // Receive stage
  logic                        rx_valid_r;
  rx_beat_t                    rx_beat_r;
  logic                        hold_valid_r;
  logic                        hold_valid_nxt;
  rx_beat_t                    hold_beat_r;
  rx_beat_t                    hold_beat_nxt;
  logic                        rx_valid_nxt;
  logic                        staged_take;
  logic                        rx_ready_r;
  logic                        init_done_r;
  cfg_t                        cfg_r;
  cfg_t                        hold_cfg_r;
  cfg_t                        hold_cfg_nxt;
  cfg_t                        staged_cfg;
  logic                        beat_ready;
  logic                        staged_valid;
  rx_beat_t                    staged_beat;

  // Front end to packer
  logic                        beat_valid;
  logic        [   SLOT_W-1:0] beat_slot;
  len_t                        beat_offset;
  logic        [BEAT_BITS-1:0] beat_data;
  logic                        beat_last;
  logic                        room;
  logic                        open;
  logic        [   SLOT_W-1:0] open_slot;
  cells_t      [    SLOTS-1:0] want;
  logic        [    SLOTS-1:0] stop;
  logic        [    SLOTS-1:0] used;
  logic        [    SLOTS-1:0] lossless;
  logic        [    SLOTS-1:0] pausing;
  class_t      [    SLOTS-1:0] tclass;
  logic                        lossless_held;
  logic                        lossless_wait_r;

  // Oldest frame
  logic                        oldest_done;
  logic        [   SLOT_W-1:0] oldest_slot;
  desc_t                       oldest_desc;
  logic                        oldest_idle;
  cell_t                       oldest_head;
  cells_t                      oldest_cells;
  pool_split_t                 oldest_split;
  logic                        oldest_pool;

  // Descriptor
  logic                        take;
  logic                        desc_valid_r;
  logic                        desc_valid_nxt;
  desc_t                       desc_r;
  desc_t                       desc_nxt;

  // Receive registers
  // Reset gates tready directly, because the flops behind it only clear at
  // the first clock edge of a reset. The front end takes the hold register
  // first. tready is low exactly while the hold register is full, so a beat
  // lands in the beat register only when that register is free by then.
  assign o_tready = i_rst_n && i_init_done && rx_ready_r;

  always_comb begin
    staged_valid   = hold_valid_r || rx_valid_r;
    staged_beat    = hold_valid_r ? hold_beat_r : rx_beat_r;
    staged_cfg     = hold_valid_r ? hold_cfg_r : cfg_r;
    staged_take    = staged_valid && beat_ready;
    hold_valid_nxt = (hold_valid_r && rx_valid_r) || (staged_valid && !beat_ready);
    hold_beat_nxt  = (hold_valid_r && !staged_take) ? hold_beat_r : rx_beat_r;
    hold_cfg_nxt   = (hold_valid_r && !staged_take) ? hold_cfg_r : cfg_r;
    rx_valid_nxt   = rx_ready_r ? (i_tvalid && o_tready) : (rx_valid_r && !staged_take);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rx_valid_r   <= 1'b0;
      hold_valid_r <= 1'b0;
      rx_ready_r   <= 1'b1;
      init_done_r  <= 1'b0;
    end else begin
      rx_valid_r   <= rx_valid_nxt;
      hold_valid_r <= hold_valid_nxt;
      rx_ready_r   <= !hold_valid_nxt;
      init_done_r  <= i_init_done;
    end
  end

  // Configuration changes only by register writes, so one more cycle on it
  // keeps the beat and the settings it is parsed with in step. A waiting beat
  // keeps the settings of the cycle it was accepted in beside it, because a
  // write may land while it waits. Only the fields the parser reads survive
  // synthesis.
  always_ff @(posedge i_clk) begin
    if (rx_ready_r) begin
      rx_beat_r.data <= i_tdata;
      rx_beat_r.keep <= i_tkeep;
      rx_beat_r.last <= i_tlast;
      rx_beat_r.user <= i_tuser;
      rx_beat_r.dest <= port_mask_t'(i_tdest);
      cfg_r          <= i_cfg;
    end
    hold_beat_r <= hold_beat_nxt;
    hold_cfg_r  <= hold_cfg_nxt;
  end

  kf_ing_parse #(
      .PORT (PORT),
      .SLOTS(SLOTS)
  ) u_parse (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_cfg          (staged_cfg),
      .i_init_done    (init_done_r),
      .i_tvalid       (staged_valid),
      .o_ready        (beat_ready),
      .i_tdata        (staged_beat.data),
      .i_tkeep        (staged_beat.keep),
      .i_tlast        (staged_beat.last),
      .i_tuser        (staged_beat.user),
      .i_tdest        (staged_beat.dest),
      .o_sof_valid    (o_sof_valid),
      .o_sof_req      (o_sof_req),
      .i_sof_rsp_valid(i_sof_rsp_valid),
      .i_sof_admit    (i_sof_admit),
      .i_room         (room),
      .o_beat_valid   (beat_valid),
      .o_beat_slot    (beat_slot),
      .o_beat_offset  (beat_offset),
      .o_beat_data    (beat_data),
      .o_beat_last    (beat_last),
      .o_open         (open),
      .o_open_slot    (open_slot),
      .o_want         (want),
      .o_stop         (stop),
      .o_used         (used),
      .o_lossless     (lossless),
      .o_pausing      (pausing),
      .o_tclass       (tclass),
      .o_lossless_held(lossless_held),
      .o_oldest_done  (oldest_done),
      .o_oldest_slot  (oldest_slot),
      .o_oldest_desc  (oldest_desc),
      .i_close        (take)
  );

  kf_ing_pack #(
      .PORT           (PORT),
      .SLOTS          (SLOTS),
      .WORD_FIFO_DEPTH(WORD_FIFO_DEPTH)
  ) u_pack (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_beat_valid    (beat_valid),
      .i_beat_slot     (beat_slot),
      .i_beat_offset   (beat_offset),
      .i_beat_data     (beat_data),
      .i_beat_last     (beat_last),
      .o_room          (room),
      .i_open          (open),
      .i_open_slot     (open_slot),
      .i_want          (want),
      .i_stop          (stop),
      .i_used          (used),
      .i_lossless      (lossless),
      .i_pausing       (pausing),
      .i_tclass        (tclass),
      .i_oldest_slot   (oldest_slot),
      .o_oldest_idle   (oldest_idle),
      .o_oldest_head   (oldest_head),
      .o_oldest_cells  (oldest_cells),
      .o_oldest_split  (oldest_split),
      .o_oldest_pool   (oldest_pool),
      .o_cell_req      (o_cell_req),
      .o_cell_req_data (o_cell_req_data),
      .i_cell_rsp_valid(i_cell_rsp_valid),
      .i_cell_rsp      (i_cell_rsp),
      .o_wr_valid      (o_wr_valid),
      .i_wr_ready      (i_wr_ready),
      .o_wr_req        (o_wr_req)
  );

  // Descriptor of the oldest frame
  always_comb begin
    take = oldest_done && oldest_idle && (!desc_valid_r || i_desc_ready);
    desc_valid_nxt = take || (desc_valid_r && !i_desc_ready);
    desc_nxt = desc_r;
    if (take) begin
      desc_nxt       = oldest_desc;
      desc_nxt.head  = oldest_head;
      desc_nxt.cells = oldest_cells;
      desc_nxt.split = oldest_split;
      if ((oldest_desc.drop == DROP_NONE) && oldest_pool) begin
        desc_nxt.drop = DROP_POOL;
      end
    end
  end

  // Lossless frame behind the descriptor
  // The pipeline cannot see our slots, so while this is set it promotes the
  // frame we present, or the oldest one it has parked for us. The flag rises
  // two cycles after the class point and falls two cycles after a drop cause.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      desc_valid_r    <= 1'b0;
      desc_r          <= '0;
      lossless_wait_r <= 1'b0;
    end else begin
      desc_valid_r    <= desc_valid_nxt;
      desc_r          <= desc_nxt;
      lossless_wait_r <= lossless_held;
    end
  end

  assign o_desc_valid    = desc_valid_r;
  assign o_desc          = desc_r;
  assign o_lossless_wait = lossless_wait_r;

`ifndef SYNTHESIS
  // A beat is never overwritten while it waits
  a_rx_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rx_ready_r == !hold_valid_r);
  a_rx_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (hold_valid_r && rx_valid_r && !beat_ready) |=> (rx_valid_r && $stable(
      rx_beat_r
  ) && $stable(
      cfg_r
  )));
  a_rx_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (staged_valid && !beat_ready) |=> (hold_valid_r && $stable(
      staged_beat
  ) && $stable(
      staged_cfg
  )));

  int     split_sum;
  cells_t cells_need;
  logic   desc_wait;
  assign split_sum  = 32'(o_desc.split.guar) + 32'(o_desc.split.shared) + 32'(o_desc.split.head);
  assign cells_need = len_to_cells(o_desc.len);
  assign desc_wait  = o_desc_valid && !i_desc_ready;

  a_desc_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) desc_wait |=> $stable(o_desc));
  a_desc_kept_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) desc_wait |=> o_desc_valid);
  a_desc_cells :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_desc_valid |-> (32'(o_desc.cells) <= MAX_FRAME_CELLS));
  a_desc_split :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_desc_valid |-> (split_sum == 32'(o_desc.cells)));

  // A lossless frame is flagged before its descriptor is built, so the
  // pipeline sees it behind every frame ahead of it
  a_lossless_flagged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (take && oldest_desc.lossless && (oldest_desc.drop == DROP_NONE)) |-> lossless_wait_r);

  // A kept frame holds exactly the cells its length needs
  a_desc_stored :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_desc_valid && (o_desc.drop == DROP_NONE)) |-> (o_desc.cells == cells_need));
`endif

endmodule
