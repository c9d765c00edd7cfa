// Statistics unit testbench, with its own counter model
module tb_stats;
  import kf_tm_pkg::*;

  localparam int PORT_STATS = 13;
  localparam int BLOCK_STATS = NUM_CLASSES + 3;
  localparam int PORT_BASE = 'h800;
  localparam int PORT_STRIDE = 'h40;
  localparam int BLOCK_BASE = 'hC00;
  localparam int RANDOM_CYCLES = 20000;

  // Counter offsets of a port, as in the register map
  localparam int COUNT_RX_FRAMES = 0;
  localparam int COUNT_RX_BYTES = 1;
  localparam int COUNT_TX_FRAMES = 2;
  localparam int COUNT_TX_BYTES = 3;
  localparam int COUNT_DROP_ERROR = 4;
  localparam int COUNT_DROP_FRAMING = 5;
  localparam int COUNT_DROP_LONG = 6;
  localparam int COUNT_DROP_NODEST = 7;
  localparam int COUNT_DROP_ADMIT = 8;
  localparam int COUNT_DROP_DUP = 9;
  localparam int COUNT_TX_DROP = 10;
  localparam int COUNT_TX_FLUSH = 11;
  localparam int COUNT_PAUSE_EVENTS = 12;

  // Block counters after the class counters
  localparam int COUNT_DUP_DISCARD = NUM_CLASSES;
  localparam int COUNT_OWN_REMOVED = NUM_CLASSES + 1;
  localparam int COUNT_DDT_OVERFLOW = NUM_CLASSES + 2;

  // Counters in one flat list, port counters first
  localparam int NUM_COUNTERS = NUM_PORTS * PORT_STATS + BLOCK_STATS;
  localparam int NONE = -1;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  rx_evt_t                     rx_evt = '0;
  port_mask_t                  evt_dest_drop = '0;
  logic                        evt_dup = 1'b0;
  logic                        evt_own = 1'b0;
  logic                        evt_overflow = 1'b0;
  tx_evt_t    [ NUM_PORTS-1:0] tx_evt = '0;
  logic       [ NUM_PORTS-1:0] evt_pause = '0;
  logic                        rd = 1'b0;
  logic                        clr = 1'b0;
  logic       [APB_ADDR_W-1:0] addr = '0;
  logic                        evt_drop;
  logic                        hit;
  logic       [    STAT_W-1:0] rdata;

  kf_stats #(
      .NUM_PORTS(NUM_PORTS)
  ) dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_rx_evt       (rx_evt),
      .i_evt_dest_drop(evt_dest_drop),
      .i_evt_dup      (evt_dup),
      .i_evt_own      (evt_own),
      .i_evt_overflow (evt_overflow),
      .i_tx_evt       (tx_evt),
      .i_evt_pause    (evt_pause),
      .o_evt_drop     (evt_drop),
      .i_rd           (rd),
      .i_clr          (clr),
      .i_addr         (addr),
      .o_hit          (hit),
      .o_rdata        (rdata)
  );

  // Model
  // Events reach a counter at the end of the cycle after they arrive. A read
  // returns the count held in its own cycle, one cycle later. A clear
  // replaces the count at the end of the cycle after its strobe, and the
  // events counted in that cycle are added to zero.
  logic [STAT_W-1:0] count[NUM_COUNTERS];
  logic [STAT_W-1:0] pending[NUM_COUNTERS];
  int pending_clear = NONE;
  bit expect_hit = 1'b0;
  logic [STAT_W-1:0] expect_rdata = '0;

  int cyc = 0;
  int errors = 0;
  int reads_checked = 0;
  string test_name;

  function automatic void fail(input string msg);
    errors++;
    if (errors <= 40) begin
      $display("tb_stats: ERROR cycle %0d [%s] %s", cyc, test_name, msg);
    end
  endfunction

  function automatic int port_counter(input int port, input int index);
    return port * PORT_STATS + index;
  endfunction

  function automatic int block_counter(input int index);
    return NUM_PORTS * PORT_STATS + index;
  endfunction

  function automatic logic [APB_ADDR_W-1:0] counter_addr(input int counter);
    if (counter < NUM_PORTS * PORT_STATS) begin
      return APB_ADDR_W'(PORT_BASE + PORT_STRIDE * (counter / PORT_STATS) +
                         4 * (counter % PORT_STATS));
    end
    return APB_ADDR_W'(BLOCK_BASE + 4 * (counter - NUM_PORTS * PORT_STATS));
  endfunction

  // Counter at an address, or NONE
  function automatic int decode(input logic [APB_ADDR_W-1:0] address);
    for (int c = 0; c < NUM_COUNTERS; c++) begin
      if (counter_addr(c) == address) begin
        return c;
      end
    end
    return NONE;
  endfunction

  function automatic void add(input int counter, input int amount);
    pending[counter] += STAT_W'(amount);
  endfunction

  // Counts of the inputs of this cycle, from the counter table
  function automatic void collect_events();
    for (int c = 0; c < NUM_COUNTERS; c++) begin
      pending[c] = '0;
    end
    if (rx_evt.valid) begin
      add(port_counter(int'(rx_evt.port), COUNT_RX_FRAMES), 1);
      add(port_counter(int'(rx_evt.port), COUNT_RX_BYTES), int'(rx_evt.len));
      case (rx_evt.drop)
        DROP_ERROR: add(port_counter(int'(rx_evt.port), COUNT_DROP_ERROR), 1);
        DROP_FRAMING: add(port_counter(int'(rx_evt.port), COUNT_DROP_FRAMING), 1);
        DROP_LONG: add(port_counter(int'(rx_evt.port), COUNT_DROP_LONG), 1);
        DROP_NODEST: add(port_counter(int'(rx_evt.port), COUNT_DROP_NODEST), 1);
        DROP_DUP, DROP_OWN: add(port_counter(int'(rx_evt.port), COUNT_DROP_DUP), 1);
        DROP_REFUSED, DROP_POOL, DROP_ADMIT, DROP_HOLDOFF: begin
          add(port_counter(int'(rx_evt.port), COUNT_DROP_ADMIT), 1);
          add(block_counter(int'(rx_evt.tclass)), 1);
        end
        default: ;
      endcase
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (tx_evt[p].sent) begin
        add(port_counter(p, COUNT_TX_FRAMES), 1);
        add(port_counter(p, COUNT_TX_BYTES), int'(tx_evt[p].len));
      end
      if (tx_evt[p].flushed) add(port_counter(p, COUNT_TX_FLUSH), 1);
      if (evt_dest_drop[p]) add(port_counter(p, COUNT_TX_DROP), 1);
      if (evt_pause[p]) add(port_counter(p, COUNT_PAUSE_EVENTS), 1);
    end
    if (evt_dup) add(block_counter(COUNT_DUP_DISCARD), 1);
    if (evt_own) add(block_counter(COUNT_OWN_REMOVED), 1);
    if (evt_overflow) add(block_counter(COUNT_DDT_OVERFLOW), 1);
  endfunction

  // One clock edge: check the outputs, advance the model, clear the inputs
  logic [STAT_W-1:0] arriving[NUM_COUNTERS];

  task automatic step();
    int counter;
    int clear_now;
    counter = decode(addr);
    for (int c = 0; c < NUM_COUNTERS; c++) begin
      arriving[c] = pending[c];
    end
    clear_now = pending_clear;
    collect_events();
    @(posedge clk);
    cyc++;
    for (int c = 0; c < NUM_COUNTERS; c++) begin
      if (c == clear_now) count[c] = '0;
      count[c] += arriving[c];
    end
    pending_clear = (clr && (counter != NONE)) ? counter : NONE;
    #1;
    if (hit !== expect_hit) fail($sformatf("hit %b, expected %b", hit, expect_hit));
    if (rdata !== expect_rdata) begin
      fail($sformatf("read data %08x, expected %08x", rdata, expect_rdata));
    end
    reads_checked++;
    expect_hit = (decode(addr) != NONE);
    expect_rdata = '0;
    rx_evt = '0;
    evt_dest_drop = '0;
    evt_dup = 1'b0;
    evt_own = 1'b0;
    evt_overflow = 1'b0;
    tx_evt = '0;
    evt_pause = '0;
    rd = 1'b0;
    clr = 1'b0;
  endtask

  // Read and clear strobes, with the expected outputs of the next cycle
  task automatic set_read(input logic [APB_ADDR_W-1:0] address);
    int counter;
    counter = decode(address);
    addr = address;
    rd = 1'b1;
    expect_hit = (counter != NONE);
    expect_rdata = (counter != NONE) ? count[counter] : '0;
  endtask

  task automatic set_idle(input logic [APB_ADDR_W-1:0] address);
    addr = address;
    expect_hit = (decode(address) != NONE);
    expect_rdata = '0;
  endtask

  task automatic set_clear(input logic [APB_ADDR_W-1:0] address);
    set_idle(address);
    clr = 1'b1;
  endtask

  task automatic rx_frame(input int port, input int len);
    rx_evt.valid = 1'b1;
    rx_evt.port  = port_t'(port);
    rx_evt.len   = len_t'(len);
    rx_evt.drop  = DROP_NONE;
  endtask

  // Reads one counter and returns what the DUT answered
  task automatic read_value(input int counter, output logic [STAT_W-1:0] value);
    set_read(counter_addr(counter));
    step();
    value = rdata;
    set_idle(counter_addr(counter));
  endtask

  task automatic check_read(input int counter, input logic [STAT_W-1:0] expected,
                            input string when);
    logic [STAT_W-1:0] value;
    read_value(counter, value);
    if (value !== expected) fail($sformatf("read %0d %s, expected %0d", value, when, expected));
  endtask

  // Directed cases
  // An event counted in the cycle of a read is not in that read, and is in
  // the next one.
  task automatic test_read_meets_count();
    int counter;
    logic [STAT_W-1:0] first;
    test_name = "read_meets_count";
    counter   = port_counter(3, COUNT_RX_FRAMES);
    read_value(counter, first);
    step();
    // Arrives now, counted at the end of the next cycle, which reads it
    rx_frame(3, 64);
    step();
    check_read(counter, first, "with the event counted in its cycle");
    check_read(counter, first + 1, "after the event");

    // Counted one cycle before the read is in it
    rx_frame(3, 64);
    step();
    step();
    check_read(counter, first + 2, "with the event counted before");
  endtask

  // An event counted in the cycle a clear lands is kept on top of it
  task automatic test_clear_meets_count();
    int counter;
    test_name = "clear_meets_count";
    counter   = port_counter(5, COUNT_TX_FRAMES);
    for (int i = 0; i < 5; i++) begin
      tx_evt[5].sent = 1'b1;
      tx_evt[5].len  = len_t'(100);
      step();
    end
    step();
    step();
    check_read(counter, 5, "before the clear");

    // Clear lands with the event counted in the same cycle
    set_clear(counter_addr(counter));
    tx_evt[5].sent = 1'b1;
    step();
    step();
    step();
    check_read(counter, 1, "after a clear meeting an event");

    // An event counted one cycle before the clear lands is cleared with it
    tx_evt[5].sent = 1'b1;
    step();
    set_clear(counter_addr(counter));
    step();
    step();
    step();
    check_read(counter, 0, "after a clear following an event");
  endtask

  // Random events every cycle, with reads and clears of any address
  function automatic logic [APB_ADDR_W-1:0] random_addr();
    int pick;
    pick = $urandom_range(0, 9);
    if (pick < 8) return counter_addr($urandom_range(0, NUM_COUNTERS - 1));
    if (pick == 8) return APB_ADDR_W'($urandom_range('h800, 'hFFF));
    return APB_ADDR_W'($urandom());
  endfunction

  task automatic test_random();
    int action;
    test_name = "random";
    for (int i = 0; i < RANDOM_CYCLES; i++) begin
      if ($urandom_range(0, 3) != 0) begin
        rx_evt.valid = 1'b1;
        rx_evt.port = port_t'($urandom_range(0, NUM_PORTS - 1));
        rx_evt.len = len_t'($urandom_range(60, 2047));
        rx_evt.drop = drop_t'($urandom_range(0, 10));
        rx_evt.tclass = class_t'($urandom());
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        case ($urandom_range(
            0, 3
        ))
          0: tx_evt[p].sent = 1'b1;
          1: tx_evt[p].flushed = 1'b1;
          default: ;
        endcase
        tx_evt[p].len = len_t'($urandom_range(60, 2047));
      end
      evt_dest_drop = port_mask_t'($urandom());
      evt_pause = NUM_PORTS'($urandom());
      evt_dup = 1'($urandom());
      evt_own = 1'($urandom());
      evt_overflow = 1'($urandom());
      action = $urandom_range(0, 9);
      if (action < 6) begin
        set_read(random_addr());
      end else if (action == 6) begin
        set_clear(random_addr());
      end else begin
        set_idle(random_addr());
      end
      step();
    end
  endtask

  task automatic test_reset();
    test_name = "reset";
    rst_n = 1'b0;
    for (int c = 0; c < NUM_COUNTERS; c++) begin
      count[c]   = '0;
      pending[c] = '0;
    end
    pending_clear = NONE;
    set_idle('0);
    repeat (3) @(posedge clk);
    #1;
    if ((hit !== 1'b0) || (rdata !== '0)) fail("outputs not idle in reset");
    rst_n = 1'b1;
    collect_events();
    for (int c = 0; c < NUM_COUNTERS; c++) begin
      set_read(counter_addr(c));
      step();
    end
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    $display("tb_stats: seed %0d", seed);
    test_reset();
    test_read_meets_count();
    test_clear_meets_count();
    test_random();
    test_reset();
    $display("tb_stats: %0d cycles checked, %0d errors", reads_checked, errors);
    if (errors > 0) begin
      $fatal(1, "tb_stats: %0d errors", errors);
    end
    $finish;
  end

endmodule
