// Issue stage of the duplicate discard table. It keeps the tick count, runs
// the init sweep that clears every RAM row after reset, and then picks one
// operation for each slot (every second cycle): a lookup first, then the
// oldest queued own post, then the aging sweep, which also takes at least one
// slot in four. Both keys are hashed before the pick, which keeps the slot
// arbitration out of the CRC trees.
module kf_ddt_issue
  import kf_tm_pkg::*;
  import kf_ddt_pkg::*;
#(
    /* verilator lint_off VARHIDDEN */
    // same name as the package constant it defaults to
    parameter  int NUM_PORTS = kf_tm_pkg::NUM_PORTS,
    /* verilator lint_on VARHIDDEN */
    parameter  int SETS      = DDT_SETS,
    localparam int SUBTABLES = DDT_SUBTABLES,
    localparam int IDX_W     = (SETS > 1) ? $clog2(SETS) : 1
) (
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    input  logic      [         23:0]            i_cfg_tick,
    output logic                                 o_tick,
    // init sweep
    output logic                                 o_init_active,
    output logic      [    IDX_W-1:0]            o_init_row,
    output logic                                 o_init_done,
    // lookup
    input  logic                                 i_lkp_valid,
    output logic                                 o_lkp_ready,
    input  red_mode_t                            i_lkp_mode,
    input  mac_t                                 i_lkp_sa,
    input  seq_t                                 i_lkp_seq,
    input  logic                                 i_lkp_link,
    input  logic      [NUM_PORTS-1:0]            i_lkp_dest,
    // own-frame post
    input  logic                                 i_own_valid,
    output logic                                 o_own_ready,
    input  mac_t                                 i_own_sa,
    input  seq_t                                 i_own_seq,
    output logic                                 o_own_credit,
    // operation issued in this cycle
    output logic                                 o_op_valid,
    output op_kind_t                             o_op_kind,
    output red_mode_t                            o_op_mode,
    output mac_t                                 o_op_sa,
    output seq_t                                 o_op_seq,
    output logic                                 o_op_link,
    output logic      [NUM_PORTS-1:0]            o_op_dest,
    output stamp_t                               o_op_tick,
    output logic      [SUBTABLES-1:0][IDX_W-1:0] o_op_idx
);

  localparam int TICK_CNT_W = 24;
  localparam int SWEEP_GAP = 4;
  localparam int GAP_W = $clog2(SWEEP_GAP);
  localparam int OWN_FIFO_DEPTH = DDT_OWN_DEPTH;

  typedef logic [IDX_W-1:0] idx_t;

  typedef struct packed {
    mac_t sa;
    seq_t seq;
  } key_t;

  // Tick counter

  logic [TICK_CNT_W-1:0] tick_cnt_r;
  logic [TICK_CNT_W-1:0] tick_cnt_nxt;
  stamp_t tick_r;
  stamp_t tick_nxt;
  logic tick_pulse_r;
  logic tick_pulse_nxt;
  logic [TICK_CNT_W-1:0] tick_period;

  always_comb begin
    tick_period = (i_cfg_tick == '0) ? TICK_CNT_W'(1) : i_cfg_tick;
    tick_cnt_nxt = tick_cnt_r + 1'b1;
    tick_nxt = tick_r;
    tick_pulse_nxt = 1'b0;
    if (tick_cnt_r + 1'b1 >= tick_period) begin
      tick_cnt_nxt = '0;
      tick_nxt = tick_r + 1'b1;
      tick_pulse_nxt = 1'b1;
    end
  end

  // Init sweep and issue slots

  logic init_active_r;
  logic init_active_nxt;
  idx_t init_row_r;
  idx_t init_row_nxt;
  logic done_r;
  logic done_nxt;
  logic phase_r;
  logic phase_nxt;
  logic [GAP_W-1:0] gap_r;
  logic [GAP_W-1:0] gap_nxt;
  logic lkp_ready_r;
  logic lkp_ready_nxt;
  idx_t sweep_row_r;
  idx_t sweep_row_nxt;
  logic slot;
  logic forced;
  logic take_lookup;
  logic take_own;
  logic take_sweep;

  // own post queue
  logic own_fifo_pop;
  logic own_fifo_empty;
  logic own_fifo_full;
  key_t own_fifo_data;
  logic [$clog2(OWN_FIFO_DEPTH+1)-1:0] own_fifo_count;
  logic own_credit_r;

  kf_fifo #(
      .WIDTH($bits(key_t)),
      .DEPTH(OWN_FIFO_DEPTH)
  ) u_own_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_own_valid && o_own_ready),
      .i_data ({i_own_sa, i_own_seq}),
      .i_pop  (own_fifo_pop),
      .o_data (own_fifo_data),
      .o_empty(own_fifo_empty),
      .o_full (own_fifo_full),
      .o_count(own_fifo_count)
  );

  assign o_own_ready = done_r && !own_fifo_full;

  // The sweep takes every slot nobody else wants, and at least one slot in
  // SWEEP_GAP, so a row is revisited within 8 * SETS cycles.
  always_comb begin
    slot = done_r && !phase_r;
    forced = (gap_r == GAP_W'(SWEEP_GAP - 1));
    take_lookup = lkp_ready_r && i_lkp_valid;
    take_own = slot && !forced && !take_lookup && !own_fifo_empty;
    take_sweep = slot && !take_lookup && !take_own;
    own_fifo_pop = take_own;

    init_active_nxt = init_active_r;
    init_row_nxt = init_row_r;
    if (init_active_r) begin
      init_row_nxt = init_row_r + 1'b1;
      if (32'(init_row_r) == SETS - 1) begin
        init_active_nxt = 1'b0;
      end
    end
    done_nxt = !init_active_r;

    phase_nxt = done_r ? !phase_r : 1'b0;
    gap_nxt = gap_r;
    sweep_row_nxt = sweep_row_r;
    if (take_sweep) begin
      gap_nxt = '0;
      sweep_row_nxt = (32'(sweep_row_r) == SETS - 1) ? '0 : sweep_row_r + 1'b1;
    end else if (slot) begin
      gap_nxt = gap_r + 1'b1;
    end
    lkp_ready_nxt = done_nxt && !phase_nxt && (gap_nxt != GAP_W'(SWEEP_GAP - 1));
  end

  // Operation select

  idx_t [SUBTABLES-1:0] lookup_idx;
  idx_t [SUBTABLES-1:0] own_idx;

  kf_ddt_hash #(
      .SUBTABLES(SUBTABLES),
      .IDX_W    (IDX_W)
  ) u_lookup_hash (
      .i_sa (i_lkp_sa),
      .i_seq(i_lkp_seq),
      .o_idx(lookup_idx)
  );

  kf_ddt_hash #(
      .SUBTABLES(SUBTABLES),
      .IDX_W    (IDX_W)
  ) u_own_hash (
      .i_sa (own_fifo_data.sa),
      .i_seq(own_fifo_data.seq),
      .o_idx(own_idx)
  );

  always_comb begin
    o_op_valid = take_lookup || take_own || take_sweep;
    o_op_kind = OP_SWEEP;
    o_op_mode = MODE_OFF;
    o_op_sa = '0;
    o_op_seq = '0;
    o_op_link = 1'b0;
    o_op_dest = '0;
    o_op_tick = tick_r;
    for (int t = 0; t < SUBTABLES; t++) begin
      o_op_idx[t] = sweep_row_r;
    end
    if (take_lookup) begin
      o_op_kind = OP_LOOKUP;
      o_op_mode = i_lkp_mode;
      o_op_sa   = i_lkp_sa;
      o_op_seq  = i_lkp_seq;
      o_op_link = i_lkp_link;
      o_op_dest = i_lkp_dest;
      o_op_idx  = lookup_idx;
    end else if (take_own) begin
      o_op_kind = OP_OWN;
      o_op_sa   = own_fifo_data.sa;
      o_op_seq  = own_fifo_data.seq;
      o_op_idx  = own_idx;
    end
  end

  // Registers

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tick_cnt_r <= '0;
      tick_r <= '0;
      tick_pulse_r <= 1'b0;
      init_active_r <= 1'b1;
      init_row_r <= '0;
      done_r <= 1'b0;
      phase_r <= 1'b0;
      gap_r <= '0;
      lkp_ready_r <= 1'b0;
      sweep_row_r <= '0;
      own_credit_r <= 1'b0;
    end else begin
      tick_cnt_r <= tick_cnt_nxt;
      tick_r <= tick_nxt;
      tick_pulse_r <= tick_pulse_nxt;
      init_active_r <= init_active_nxt;
      init_row_r <= init_row_nxt;
      done_r <= done_nxt;
      phase_r <= phase_nxt;
      gap_r <= gap_nxt;
      lkp_ready_r <= lkp_ready_nxt;
      sweep_row_r <= sweep_row_nxt;
      own_credit_r <= own_fifo_pop;
    end
  end

  // Outputs

  assign o_tick = tick_pulse_r;
  assign o_init_active = init_active_r;
  assign o_init_row = init_row_r;
  assign o_init_done = done_r;
  assign o_lkp_ready = lkp_ready_r;

  // Every popped post returns one credit to the frame pipeline
  assign o_own_credit = own_credit_r;

`ifndef SYNTHESIS
  logic unused_ok;
  assign unused_ok = ^own_fifo_count;

  a_lookup_on_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_lkp_valid |-> o_lkp_ready);
  a_ready_after_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_lkp_ready || o_own_ready) |-> o_init_done);
  a_sweep_gap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) forced && slot |-> take_sweep);

  // The sender holds a credit for every post, so the FIFO is never full
  // when a post arrives
  a_own_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_own_valid |-> !own_fifo_full);
  a_own_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_own_valid |-> o_own_ready);
`endif

endmodule
