// Reset of the synthesized netlist from power-up X, with idle inputs
`timescale 1ns / 10ps

module tb_gate_reset;

  import kf_tm_pkg::*;

  localparam int CONTROLS = 8;
  localparam int CONTROL_W = NUM_PORTS * NUM_PRIOS;
  localparam int SWEEP_LIMIT = 4000;

  logic clk;
  logic rst_n;
  int cycle = 0;
  int reset_cycles;
  int tail_cycles;

  // Idle inputs
  logic [NUM_PORTS-1:0] rx_tvalid = '0;
  logic [NUM_PORTS*BEAT_BITS-1:0] rx_tdata = '0;
  logic [NUM_PORTS*BEAT_BYTES-1:0] rx_tkeep = '0;
  logic [NUM_PORTS-1:0] rx_tlast = '0;
  logic [NUM_PORTS*2-1:0] rx_tuser = '0;
  logic [NUM_PORTS*NUM_PORTS-1:0] rx_tdest = '0;
  logic [NUM_PORTS-1:0] tx_tready = '1;
  logic [NUM_PORTS*NUM_PRIOS-1:0] pause_state = '0;
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [APB_ADDR_W-1:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic [2:0] pprot = '0;

  // Outputs
  wire [NUM_PORTS-1:0] rx_tready;
  wire [NUM_PORTS-1:0] tx_tvalid;
  wire [NUM_PORTS*BEAT_BITS-1:0] tx_tdata;
  wire [NUM_PORTS*BEAT_BYTES-1:0] tx_tkeep;
  wire [NUM_PORTS-1:0] tx_tlast;
  wire [NUM_PORTS-1:0] tx_tuser;
  wire [NUM_PORTS*NUM_PRIOS-1:0] pause_req;
  wire pready;
  wire [31:0] prdata;
  wire pslverr;
  wire irq;

  kf_tm_top u_dut (
    .i_clk        (clk),
    .i_rst_n      (rst_n),
    .i_rx_tvalid  (rx_tvalid),
    .o_rx_tready  (rx_tready),
    .i_rx_tdata   (rx_tdata),
    .i_rx_tkeep   (rx_tkeep),
    .i_rx_tlast   (rx_tlast),
    .i_rx_tuser   (rx_tuser),
    .i_rx_tdest   (rx_tdest),
    .o_tx_tvalid  (tx_tvalid),
    .i_tx_tready  (tx_tready),
    .o_tx_tdata   (tx_tdata),
    .o_tx_tkeep   (tx_tkeep),
    .o_tx_tlast   (tx_tlast),
    .o_tx_tuser   (tx_tuser),
    .o_pause_req  (pause_req),
    .i_pause_state(pause_state),
    .i_psel       (psel),
    .i_penable    (penable),
    .i_pwrite     (pwrite),
    .i_paddr      (paddr),
    .i_pwdata     (pwdata),
    .i_pstrb      (pstrb),
    .i_pprot      (pprot),
    .o_pready     (pready),
    .o_prdata     (prdata),
    .o_pslverr    (pslverr),
    .o_irq        (irq)
  );

  // Clock
  initial clk = 1'b0;
  always #6.25 clk = ~clk;

  // Control outputs, one row each
  string control_name[CONTROLS];
  int control_width[CONTROLS];
  int control_group[CONTROLS];
  logic [CONTROL_W-1:0] unknown_bits[CONTROLS];
  int first_unknown[CONTROLS];
  int data_errors;

  initial begin
    control_name = '{"o_rx_tready", "o_tx_tvalid", "o_tx_tlast", "o_tx_tuser", "o_pause_req",
                     "o_pready", "o_pslverr", "o_irq"};
    control_width = '{NUM_PORTS, NUM_PORTS, NUM_PORTS, NUM_PORTS, CONTROL_W, 1, 1, 1};
    control_group = '{1, 1, 1, 1, NUM_PRIOS, 1, 1, 1};
  end

  function automatic logic [CONTROL_W-1:0] control_value(int index);
    case (index)
      0: return CONTROL_W'(rx_tready);
      1: return CONTROL_W'(tx_tvalid);
      2: return CONTROL_W'(tx_tlast);
      3: return CONTROL_W'(tx_tuser);
      4: return CONTROL_W'(pause_req);
      5: return CONTROL_W'(pready);
      6: return CONTROL_W'(pslverr);
      default: return CONTROL_W'(irq);
    endcase
  endfunction

  function automatic bit known(logic value);
    return value === 1'b0 || value === 1'b1;
  endfunction

  // Icarus 13 crashed on a return from inside these loops, so the result is accumulated
  function automatic bit all_known();
    logic [CONTROL_W-1:0] value;
    bit result;
    result = 1'b1;
    for (int index = 0; index < CONTROLS; index++) begin
      value = control_value(index);
      for (int bit_index = 0; bit_index < control_width[index]; bit_index++) begin
        if (!known(value[bit_index])) result = 1'b0;
      end
    end
    return result;
  endfunction

  function automatic string bit_name(int index, int bit_index);
    if (control_width[index] == 1) return control_name[index];
    if (control_group[index] == 1) return $sformatf("%s[%0d]", control_name[index], bit_index);
    return $sformatf("%s[%0d][%0d]", control_name[index], bit_index / control_group[index],
                     bit_index % control_group[index]);
  endfunction

  // One sample of every control output, and of egress data while tvalid is high
  task automatic sample();
    logic [CONTROL_W-1:0] value;
    for (int index = 0; index < CONTROLS; index++) begin
      value = control_value(index);
      for (int bit_index = 0; bit_index < control_width[index]; bit_index++) begin
        if (!known(value[bit_index])) begin
          if (unknown_bits[index] == '0) first_unknown[index] = cycle;
          unknown_bits[index][bit_index] = 1'b1;
        end
      end
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (tx_tvalid[port] === 1'b1 && ($isunknown(tx_tdata[port*BEAT_BITS+:BEAT_BITS]) ||
                                       $isunknown(tx_tkeep[port*BEAT_BYTES+:BEAT_BYTES]))) begin
        if (data_errors < 20) begin
          $display("tb_gate_reset: cycle %0d port %0d tvalid with unknown tdata %h or tkeep %b", cycle,
                   port, tx_tdata[port*BEAT_BITS+:BEAT_BITS], tx_tkeep[port*BEAT_BYTES+:BEAT_BYTES]);
        end
        data_errors++;
      end
    end
  endtask

  initial begin
    int known_in_reset;
    int sweep_end;
    int failures;

    if (!$value$plusargs("reset_cycles=%d", reset_cycles)) reset_cycles = 16;
    if (!$value$plusargs("tail=%d", tail_cycles)) tail_cycles = 500;
    for (int index = 0; index < CONTROLS; index++) begin
      unknown_bits[index] = '0;
      first_unknown[index] = -1;
    end
    data_errors = 0;

    // Reset from power-up, noting when the outputs first become known
    rst_n = 1'b0;
    known_in_reset = 0;
    for (int reset_cycle = 1; reset_cycle <= reset_cycles; reset_cycle++) begin
      @(negedge clk);
      if (known_in_reset == 0 && all_known()) known_in_reset = reset_cycle;
    end
    @(posedge clk);
    rst_n <= 1'b1;
    if (known_in_reset == 0) begin
      $display("tb_gate_reset: control outputs still unknown after %0d reset cycles", reset_cycles);
    end else begin
      $display("tb_gate_reset: control outputs known from reset cycle %0d of %0d", known_in_reset,
               reset_cycles);
    end

    // Table clear sweep, seen as every o_rx_tready high
    cycle = 1;
    sweep_end = 0;
    while (sweep_end == 0 && cycle <= SWEEP_LIMIT) begin
      @(negedge clk);
      sample();
      if (rx_tready === '1) sweep_end = cycle;
      cycle++;
    end
    repeat (tail_cycles) begin
      @(negedge clk);
      sample();
      cycle++;
    end

    // Verdict
    failures = 0;
    for (int index = 0; index < CONTROLS; index++) begin
      if (unknown_bits[index] != '0) begin
        failures++;
        $display("tb_gate_reset: %s unknown, first in cycle %0d, bits:", control_name[index],
                 first_unknown[index]);
        for (int bit_index = 0; bit_index < control_width[index]; bit_index++) begin
          if (unknown_bits[index][bit_index]) $display("  %s", bit_name(index, bit_index));
        end
      end
    end
    if (sweep_end == 0) begin
      failures++;
      $display("tb_gate_reset: o_rx_tready not high on every port within %0d cycles of reset: %b",
               SWEEP_LIMIT, rx_tready);
    end
    if (data_errors != 0) failures++;
    if (failures != 0) begin
      $fatal(1, "tb_gate_reset: FAIL, %0d findings in %0d cycles after reset", failures, cycle - 1);
    end
    $display("tb_gate_reset: PASS, control outputs known in all %0d cycles after reset, o_rx_tready high on every port from cycle %0d",
             cycle - 1, sweep_end);
    $finish;
  end

endmodule
