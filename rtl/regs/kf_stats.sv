// Statistics counters
//
// Every counter is a 32-bit flop register that wraps, because up to ten
// transmit events and a receive event can hit different counters in one
// cycle. Events and the clear strobe are registered on entry, so every
// counter flop is fed from flops. A read captures the addressed counter in
// a flop and a clear lands one cycle after its strobe, with the address
// decoded in the strobe's own cycle.

// The size parameter shadows the package default so reduced builds can set it
/* verilator lint_off VARHIDDEN */
module kf_stats
  import kf_tm_pkg::*;
#(
    parameter int NUM_PORTS = kf_tm_pkg::NUM_PORTS
) (
    input logic i_clk,
    input logic i_rst_n,

    // Events
    input  rx_evt_t                    i_rx_evt,
    input  port_mask_t                 i_evt_dest_drop,
    input  logic                       i_evt_dup,
    input  logic                       i_evt_own,
    input  logic                       i_evt_overflow,
    input  tx_evt_t    [NUM_PORTS-1:0] i_tx_evt,
    input  logic       [NUM_PORTS-1:0] i_evt_pause,
    output logic                       o_evt_drop,

    // Register access
    input  logic                  i_rd,
    input  logic                  i_clr,
    input  logic [APB_ADDR_W-1:0] i_addr,
    output logic                  o_hit,
    output logic [    STAT_W-1:0] o_rdata
);
  /* verilator lint_on VARHIDDEN */

  // Port counters, in address order at 0x800 + 0x40 * port
  typedef enum logic [3:0] {
    STAT_RX_FRAMES    = 4'd0,
    STAT_RX_BYTES     = 4'd1,
    STAT_TX_FRAMES    = 4'd2,
    STAT_TX_BYTES     = 4'd3,
    STAT_DROP_ERROR   = 4'd4,
    STAT_DROP_FRAMING = 4'd5,
    STAT_DROP_LONG    = 4'd6,
    STAT_DROP_NODEST  = 4'd7,
    STAT_DROP_ADMIT   = 4'd8,
    STAT_DROP_DUP     = 4'd9,
    STAT_TX_DROP      = 4'd10,
    STAT_TX_FLUSH     = 4'd11,
    STAT_PAUSE_EVENTS = 4'd12
  } port_stat_t;

  // Block counters at 0xC00, after the eight class counters
  typedef enum logic [3:0] {
    STAT_DUP_DISCARD  = 4'd8,
    STAT_OWN_REMOVED  = 4'd9,
    STAT_DDT_OVERFLOW = 4'd10
  } block_stat_t;

  localparam int PORT_STATS = 13;
  localparam int BLOCK_STATS = NUM_CLASSES + 3;
  localparam logic [1:0] REGION_PORT = 2'd2;
  localparam logic [1:0] REGION_BLOCK = 2'd3;
  localparam int PORT_SEL_W = 4;
  localparam int INDEX_W = 4;

  typedef logic [STAT_W-1:0] count_t;

  count_t     [  NUM_PORTS-1:0][PORT_STATS-1:0] port_count_r;
  count_t     [  NUM_PORTS-1:0][PORT_STATS-1:0] port_count_nxt;
  count_t     [  NUM_PORTS-1:0][PORT_STATS-1:0] port_inc;
  count_t     [BLOCK_STATS-1:0]                 block_count_r;
  count_t     [BLOCK_STATS-1:0]                 block_count_nxt;
  count_t     [BLOCK_STATS-1:0]                 block_inc;
  logic                                         evt_drop_r;
  logic                                         evt_drop_nxt;

  // Events and clear, registered on entry
  rx_evt_t                                      rx_evt_r;
  port_mask_t                                   evt_dest_drop_r;
  logic                                         evt_dup_r;
  logic                                         evt_own_r;
  logic                                         evt_overflow_r;
  tx_evt_t    [  NUM_PORTS-1:0]                 tx_evt_r;
  logic       [  NUM_PORTS-1:0]                 evt_pause_r;
  logic                                         clear_r;

  // Address decode
  logic                                         aligned;
  logic                                         port_region;
  logic                                         block_region;
  logic       [ PORT_SEL_W-1:0]                 port_sel;
  logic       [    INDEX_W-1:0]                 index;
  logic                                         port_hit;
  logic                                         block_hit;

  // Decode of the previous cycle, for the hit and the clear
  logic                                         port_hit_r;
  logic                                         block_hit_r;
  logic       [ PORT_SEL_W-1:0]                 port_sel_r;
  logic       [    INDEX_W-1:0]                 index_r;

  // Read data, one counter of each port and the block counter
  count_t     [  NUM_PORTS-1:0]                 port_pick_r;
  count_t     [  NUM_PORTS-1:0]                 port_pick_nxt;
  count_t                                       block_pick_r;
  count_t                                       block_pick_nxt;

  function automatic logic admission_drop(input drop_t drop);
    admission_drop = (drop == DROP_REFUSED) || (drop == DROP_POOL) || (drop == DROP_ADMIT) ||
        (drop == DROP_HOLDOFF);
  endfunction

  // Address decode
  always_comb begin
    aligned      = (i_addr[1:0] == 2'b00);
    port_region  = aligned && (i_addr[APB_ADDR_W-1:APB_ADDR_W-2] == REGION_PORT);
    block_region = aligned && (i_addr[APB_ADDR_W-1:APB_ADDR_W-2] == REGION_BLOCK);
    port_sel     = i_addr[6+:PORT_SEL_W];
    index        = i_addr[2+:INDEX_W];

    port_hit     = port_region && (int'(port_sel) < NUM_PORTS) && (int'(index) < PORT_STATS);
    block_hit    = block_region && (i_addr[9:6] == '0) && (int'(index) < BLOCK_STATS);
  end

  // Increments of the registered events
  always_comb begin
    port_inc  = '0;
    block_inc = '0;

    if (rx_evt_r.valid && (int'(rx_evt_r.port) < NUM_PORTS)) begin
      port_inc[rx_evt_r.port][STAT_RX_FRAMES] = count_t'(1);
      port_inc[rx_evt_r.port][STAT_RX_BYTES]  = count_t'(rx_evt_r.len);
      case (rx_evt_r.drop)
        DROP_ERROR: port_inc[rx_evt_r.port][STAT_DROP_ERROR] = count_t'(1);
        DROP_FRAMING: port_inc[rx_evt_r.port][STAT_DROP_FRAMING] = count_t'(1);
        DROP_LONG: port_inc[rx_evt_r.port][STAT_DROP_LONG] = count_t'(1);
        DROP_NODEST: port_inc[rx_evt_r.port][STAT_DROP_NODEST] = count_t'(1);
        DROP_DUP, DROP_OWN: port_inc[rx_evt_r.port][STAT_DROP_DUP] = count_t'(1);
        default: ;
      endcase
      if (admission_drop(rx_evt_r.drop)) begin
        port_inc[rx_evt_r.port][STAT_DROP_ADMIT] = count_t'(1);
        block_inc[rx_evt_r.tclass]               = count_t'(1);
      end
    end

    for (int p = 0; p < NUM_PORTS; p++) begin
      port_inc[p][STAT_TX_FRAMES]    = count_t'(tx_evt_r[p].sent);
      port_inc[p][STAT_TX_BYTES]     = tx_evt_r[p].sent ? count_t'(tx_evt_r[p].len) : '0;
      port_inc[p][STAT_TX_DROP]      = count_t'(evt_dest_drop_r[p]);
      port_inc[p][STAT_TX_FLUSH]     = count_t'(tx_evt_r[p].flushed);
      port_inc[p][STAT_PAUSE_EVENTS] = count_t'(evt_pause_r[p]);
    end

    block_inc[STAT_DUP_DISCARD]  = count_t'(evt_dup_r);
    block_inc[STAT_OWN_REMOVED]  = count_t'(evt_own_r);
    block_inc[STAT_DDT_OVERFLOW] = count_t'(evt_overflow_r);
  end

  // Clear, then count
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int s = 0; s < PORT_STATS; s++) begin
        if (clear_r && port_hit_r && (int'(port_sel_r) == p) && (int'(index_r) == s)) begin
          port_count_nxt[p][s] = port_inc[p][s];
        end else begin
          port_count_nxt[p][s] = port_count_r[p][s] + port_inc[p][s];
        end
      end
    end

    for (int s = 0; s < BLOCK_STATS; s++) begin
      if (clear_r && block_hit_r && (int'(index_r) == s)) begin
        block_count_nxt[s] = block_inc[s];
      end else begin
        block_count_nxt[s] = block_count_r[s] + block_inc[s];
      end
    end
  end

  // Read
  // The counter is picked in two steps, because one multiplexer over every
  // counter from i_addr did not fit the cycle. The first step takes the
  // counter of the index in every port and the block, the second picks the
  // port from flops and drives o_rdata.
  always_comb begin
    port_pick_nxt  = '0;
    block_pick_nxt = '0;
    if (i_rd && port_hit) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int s = 0; s < PORT_STATS; s++) begin
          if (int'(index) == s) begin
            port_pick_nxt[p] = port_count_r[p][s];
          end
        end
      end
    end
    if (i_rd && block_hit) begin
      for (int s = 0; s < BLOCK_STATS; s++) begin
        if (int'(index) == s) begin
          block_pick_nxt = block_count_r[s];
        end
      end
    end
  end

  always_comb begin
    o_rdata = block_pick_r;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (int'(port_sel_r) == p) begin
        o_rdata = o_rdata | port_pick_r[p];
      end
    end
  end

  // Drop interrupt source
  assign evt_drop_nxt = (i_rx_evt.valid && (i_rx_evt.drop != DROP_NONE)) ||
      (|i_evt_dest_drop[NUM_PORTS-1:0]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rx_evt_r        <= '0;
      evt_dest_drop_r <= '0;
      evt_dup_r       <= 1'b0;
      evt_own_r       <= 1'b0;
      evt_overflow_r  <= 1'b0;
      tx_evt_r        <= '0;
      evt_pause_r     <= '0;
      clear_r         <= 1'b0;
      port_hit_r      <= 1'b0;
      block_hit_r     <= 1'b0;
      port_sel_r      <= '0;
      index_r         <= '0;
      port_pick_r     <= '0;
      block_pick_r    <= '0;
      port_count_r    <= '0;
      block_count_r   <= '0;
      evt_drop_r      <= 1'b0;
    end else begin
      rx_evt_r        <= i_rx_evt;
      evt_dest_drop_r <= i_evt_dest_drop;
      evt_dup_r       <= i_evt_dup;
      evt_own_r       <= i_evt_own;
      evt_overflow_r  <= i_evt_overflow;
      tx_evt_r        <= i_tx_evt;
      evt_pause_r     <= i_evt_pause;
      clear_r         <= i_clr;
      port_hit_r      <= port_hit;
      block_hit_r     <= block_hit;
      port_sel_r      <= port_sel;
      index_r         <= index;
      port_pick_r     <= port_pick_nxt;
      block_pick_r    <= block_pick_nxt;
      port_count_r    <= port_count_nxt;
      block_count_r   <= block_count_nxt;
      evt_drop_r      <= evt_drop_nxt;
    end
  end

  assign o_evt_drop = evt_drop_r;
  assign o_hit      = port_hit_r || block_hit_r;

`ifndef SYNTHESIS
  a_rx_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rx_evt.valid |-> (int'(i_rx_evt.port) < NUM_PORTS));

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_tx_check
    a_sent_or_flushed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_tx_evt[p].sent && i_tx_evt[p].flushed));
  end

  a_access_one_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_rd && i_clr));

  a_read_data_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$past(i_rd) |-> (o_rdata == '0));
`endif

endmodule
