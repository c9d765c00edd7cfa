// Kaifeng-TM top-level testbench
module tb_top;

  import kf_tm_pkg::*;
  import tb_pkg::*;

  localparam int WATCHDOG_CYCLES = 200_000;
  localparam int APB_TIMEOUT = 1_000;
  localparam int STATS_BASE = 'h800;
  localparam int INIT_RESET_CYCLES = 8;
  localparam int EGRESS_LIMIT = 4096;

  // Line pacing runs in 1/25 cycle units, since one byte time of 8 ns is 16/25 of a 12.5 ns cycle
  localparam longint SUBCYCLES = 25;
  localparam longint BYTE_SUBCYCLES = 16;
  localparam longint PREAMBLE_BYTES = 8;
  localparam longint FCS_BYTES = 4;
  localparam longint FRAME_OVERHEAD = 24;

  logic clk;
  logic rst_n;
  longint cycle;

  initial begin
    clk = 1'b0;
    cycle = 0;
  end

  always #6.25ns clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // DUT signals
  logic [NUM_PORTS-1:0] rx_tvalid;
  logic [NUM_PORTS-1:0] rx_tready;
  logic [NUM_PORTS-1:0][BEAT_BITS-1:0] rx_tdata;
  logic [NUM_PORTS-1:0][BEAT_BYTES-1:0] rx_tkeep;
  logic [NUM_PORTS-1:0] rx_tlast;
  logic [NUM_PORTS-1:0][1:0] rx_tuser;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] rx_tdest;

  logic [NUM_PORTS-1:0] tx_tvalid;
  logic [NUM_PORTS-1:0] tx_tready;
  logic [NUM_PORTS-1:0][BEAT_BITS-1:0] tx_tdata;
  logic [NUM_PORTS-1:0][BEAT_BYTES-1:0] tx_tkeep;
  logic [NUM_PORTS-1:0] tx_tlast;
  logic [NUM_PORTS-1:0] tx_tuser;

  logic [NUM_PORTS-1:0][NUM_PRIOS-1:0] pause_req;
  logic [NUM_PORTS-1:0][NUM_PRIOS-1:0] pause_state;

  logic psel;
  logic penable;
  logic pwrite;
  logic [APB_ADDR_W-1:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic pready;
  logic [31:0] prdata;
  logic pslverr;
  logic irq;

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

  // Shared testbench state
  integer log_fd = 0;
  int error_count = 0;
  longint last_progress = 0;
  longint last_egress = 0;
  longint reset_start = 0;
  bit waiting_on_dut = 1'b0;
  bit apb_open = 1'b0;
  bit first_apb_pending = 1'b0;
  bit first_apb_write = 1'b0;
  logic [APB_ADDR_W-1:0] first_apb_addr = '0;
  logic [31:0] first_apb_data = '0;

  // Ingress MAC pacing. Both 1 Gb/s modes give a frame its bytes plus FRAME_OVERHEAD of
  // wire time. PACE_LINE spreads the beats evenly over it, and PACE_MAC hands a beat over
  // once its last byte is in, the tlast beat once the FCS is in.
  typedef enum int {
    PACE_LINE,
    PACE_MAC,
    PACE_FULL
  } pace_mode_t;

  tb_frame ingress_queue[NUM_PORTS][$];
  int ingress_count[NUM_PORTS];
  pace_mode_t ingress_pace[NUM_PORTS];
  longint ingress_stall_max[NUM_PORTS];

  // Link partner of each ingress port: -1 sends in queue order and ignores pause
  int partner_delay[NUM_PORTS];

  typedef enum int {
    READY_ON,
    READY_OFF,
    READY_RAND,
    READY_LINE
  } ready_mode_t;
  ready_mode_t egress_mode[NUM_PORTS];
  int egress_percent[NUM_PORTS];
  int egress_frame_beats[NUM_PORTS];

  // Open underrun of each 1 Gb/s egress MAC: cycles its tready was high and tvalid low
  // inside a frame, from gap_first, before beat gap_beat of the frame from gap_frame
  longint gap_cycles[NUM_PORTS];
  longint gap_first[NUM_PORTS];
  longint gap_frame[NUM_PORTS];
  int gap_beat[NUM_PORTS];

  // Open run of cycles with tvalid low inside a frame at a 1 Gb/s MAC, whether or not the
  // MAC asked for a beat. It is logged, not an error, so only tests that check every cycle
  // of a frame read it.
  longint low_cycles[NUM_PORTS];
  longint low_first[NUM_PORTS];
  longint low_frame[NUM_PORTS];

  // Pause state of each egress link partner: the bits of the last pause command of the
  // port, and those of its schedule
  bit pause_sched_on[NUM_PORTS][NUM_PRIOS];
  int pause_sched_range[NUM_PORTS][NUM_PRIOS][4];
  logic [NUM_PORTS-1:0][NUM_PRIOS-1:0] pause_fixed;
  logic [NUM_PORTS-1:0][NUM_PRIOS-1:0] pause_scheduled;

  function automatic void log_line(string text);
    $fdisplay(log_fd, "%s", text);
  endfunction

  function automatic void tb_error(string text);
    error_count++;
    $fdisplay(log_fd, "error %s", text);
    $fflush(log_fd);
    $display("tb_top: error %s", text);
  endfunction

  function automatic void close_gap(int port);
    if (gap_cycles[port] != 0) begin
      tb_error($sformatf({"egress port %0d underrun at 1 Gb/s: tvalid low for %0d cycles ",
                          "from cycle %0d before beat %0d of the frame started in cycle %0d"},
                         port, gap_cycles[port], gap_first[port], gap_beat[port],
                         gap_frame[port]));
    end
    gap_cycles[port] = 0;
  endfunction

  function automatic void close_low(int port);
    if (low_cycles[port] != 0) begin
      log_line($sformatf("txlow %0d %0d %0d %0d", port, low_first[port], low_cycles[port],
                         low_frame[port]));
    end
    low_cycles[port] = 0;
  endfunction

  // Earliest line time of a beat, counted from the start of the frame's wire time
  function automatic longint beat_offset(pace_mode_t mode, tb_frame frame, longint span,
                                         int beat);
    longint bytes;
    if (mode != PACE_MAC) return span * beat / longint'(frame.num_beats());
    bytes = longint'(BEAT_BYTES) * (longint'(beat) + 1);
    if (frame.is_last(beat) && frame.cut_beats == 0) begin
      bytes = longint'(frame.data.size()) + FCS_BYTES;
    end
    return (PREAMBLE_BYTES + bytes) * BYTE_SUBCYCLES;
  endfunction

  function automatic bit ingress_idle();
    foreach (ingress_queue[port]) if (ingress_queue[port].size() != 0) return 1'b0;
    return 1'b1;
  endfunction

  // Ingress MACs. With a partner delay set, the MAC acts as a PFC link partner. It sees
  // o_pause_req that many cycles late, starts no frame of a paused priority, and lets
  // frames of other priorities pass the held ones in queue order.
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_ingress
    tb_frame head;
    int head_position;
    int beat;
    longint frame_start;
    longint frame_span;
    longint line_free;
    longint earliest;
    longint stall_run;
    bit ready_seen;
    logic ready_logged;
    logic [NUM_PRIOS-1:0] request_seen;
    logic [NUM_PRIOS-1:0] partner_view;
    longint request_cycle[$];
    logic [NUM_PRIOS-1:0] request_mask[$];

    initial begin
      head = null;
      head_position = 0;
      beat = 0;
      frame_start = 0;
      frame_span = 0;
      line_free = 0;
      earliest = 0;
      stall_run = 0;
      ready_seen = 1'b0;
      ready_logged = 1'b0;
      request_seen = '0;
      partner_view = '0;
      rx_tvalid[p] = 1'b0;
      rx_tdata[p] = '0;
      rx_tkeep[p] = '0;
      rx_tlast[p] = 1'b0;
      rx_tuser[p] = '0;
      rx_tdest[p] = '0;

      forever begin
        @(posedge clk);

        // Pause requests as the partner sees them
        if (pause_req[p] !== request_seen) begin
          request_seen = pause_req[p];
          request_cycle.push_back(cycle);
          request_mask.push_back(pause_req[p]);
        end
        while (request_cycle.size() != 0 && partner_delay[p] > 0 &&
               request_cycle[0] + longint'(partner_delay[p]) <= cycle + 1) begin
          if (request_mask[0] !== partner_view) begin
            partner_view = request_mask[0];
            log_line($sformatf("pview %0d %0d %02x", cycle + 1, p, partner_view));
          end
          void'(request_cycle.pop_front());
          void'(request_mask.pop_front());
        end
        if (partner_delay[p] <= 0) begin
          request_cycle.delete();
          request_mask.delete();
        end

        // Stall measure, restarted by every reset
        if (!rst_n) begin
          ready_seen = 1'b0;
          stall_run = 0;
        end else begin
          if (rx_tready[p]) ready_seen = 1'b1;
          if (ready_seen && rx_tvalid[p] && !rx_tready[p]) begin
            stall_run++;
            if (stall_run > ingress_stall_max[p]) ingress_stall_max[p] = stall_run;
          end else begin
            stall_run = 0;
          end
        end

        // Ready changes, so a test can place a write against a beat held in the port
        if (!rst_n) begin
          ready_logged = 1'b0;
        end else if (rx_tready[p] !== ready_logged) begin
          ready_logged = rx_tready[p];
          log_line($sformatf("rxready %0d %0d %0d", cycle, p, rx_tready[p]));
        end

        // Beat accepted
        if (rx_tvalid[p] && rx_tready[p]) begin
          if (!rst_n) tb_error($sformatf("ingress port %0d beat taken in reset at cycle %0d", p, cycle));
          if (beat == 0) head.first_cycle = cycle;
          head.accepted++;
          last_progress = cycle;
          // A beat that had to wait pushes the rest of the frame back, so a stalled MAC never
          // catches up faster than the line
          earliest = frame_start + beat_offset(ingress_pace[p], head, frame_span, beat);
          earliest = (earliest + SUBCYCLES - 1) / SUBCYCLES * SUBCYCLES;
          if (cycle * SUBCYCLES > earliest) frame_start += cycle * SUBCYCLES - earliest;
          if (head.is_last(beat)) begin
            line_free = frame_start + frame_span;
            log_line($sformatf("txq %0d %0d %0d %0d", p, head.index, head.first_cycle, cycle));
            ingress_queue[p].delete(head_position);
            head = null;
            beat = 0;
          end else begin
            beat++;
          end
        end else if (rx_tvalid[p]) begin
          continue;
        end

        // Next frame. A partner chooses only once the line is free, so that a pause seen
        // during the gap counts.
        if (head == null && partner_delay[p] <= 0 && ingress_queue[p].size() != 0) begin
          head = ingress_queue[p][0];
          head_position = 0;
          beat = 0;
          frame_start = (cycle + 1) * SUBCYCLES;
          if (line_free > frame_start) frame_start = line_free;
          frame_span = (longint'(head.data.size()) + FRAME_OVERHEAD) * BYTE_SUBCYCLES;
        end else if (head == null && partner_delay[p] > 0 &&
                     (ingress_pace[p] == PACE_FULL || (cycle + 1) * SUBCYCLES >= line_free)) begin
          foreach (ingress_queue[p][position]) begin
            if (!partner_view[ingress_queue[p][position].prio]) begin
              head = ingress_queue[p][position];
              head_position = position;
              break;
            end
          end
          // The pick is logged with the cycle whose pause view it used. At byte pacing the
          // preamble and first bytes still go ahead of the first beat.
          if (head != null) begin
            log_line($sformatf("ppick %0d %0d %0d", cycle + 1, p, head.index));
            beat = 0;
            frame_start = line_free > cycle * SUBCYCLES ? line_free : (cycle + 1) * SUBCYCLES;
            frame_span = (longint'(head.data.size()) + FRAME_OVERHEAD) * BYTE_SUBCYCLES;
          end
        end

        if (head != null) begin
          earliest = frame_start + beat_offset(ingress_pace[p], head, frame_span, beat);
        end

        if (head != null &&
            (ingress_pace[p] == PACE_FULL || (cycle + 1) * SUBCYCLES >= earliest)) begin
          rx_tvalid[p] <= 1'b1;
          rx_tdata[p] <= head.beat_data(beat);
          rx_tkeep[p] <= head.beat_keep(beat);
          rx_tlast[p] <= head.is_last(beat) && head.cut_beats == 0;
          rx_tuser[p] <= head.beat_user(beat);
          rx_tdest[p] <= head.dest;
        end else begin
          rx_tvalid[p] <= 1'b0;
          rx_tdata[p] <= $urandom();
          rx_tkeep[p] <= BEAT_BYTES'($urandom());
          rx_tlast[p] <= 1'($urandom());
          rx_tuser[p] <= 2'($urandom());
          rx_tdest[p] <= NUM_PORTS'($urandom());
        end
      end
    end
  end

  // Egress MACs
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_egress
    byte unsigned frame[$];
    longint frame_first;
    longint line_next;
    longint beat_start;
    bit held;
    logic [BEAT_BITS-1:0] held_data;
    logic [BEAT_BYTES-1:0] held_keep;
    logic held_last;
    logic held_user;
    bit line_ready;
    bit line_frame;

    initial begin
      frame.delete();
      frame_first = 0;
      line_ready = 1'b0;
      line_frame = 1'b0;
      gap_cycles[p] = 0;
      low_cycles[p] = 0;
      held = 1'b0;
      held_data = '0;
      held_keep = '0;
      held_last = 1'b0;
      held_user = 1'b0;
      line_next = 0;
      beat_start = 0;
      tx_tready[p] = 1'b1;

      forever begin
        @(posedge clk);

        // Stable while stalled
        if (held && rst_n) begin
          if (!tx_tvalid[p]) begin
            tb_error($sformatf("egress port %0d tvalid dropped before tready", p));
          end else if (tx_tdata[p] !== held_data || tx_tkeep[p] !== held_keep ||
                       tx_tlast[p] !== held_last || tx_tuser[p] !== held_user) begin
            tb_error($sformatf("egress port %0d beat changed while stalled", p));
          end
        end
        held = rst_n && tx_tvalid[p] && !tx_tready[p];
        held_data = tx_tdata[p];
        held_keep = tx_tkeep[p];
        held_last = tx_tlast[p];
        held_user = tx_tuser[p];

        // Underrun. A frame is watched from a first beat taken at 1 Gb/s pacing to its tlast
        // beat, and a reset or a change of pacing ends the watch. A MAC on the wire cannot
        // wait, so every cycle it asks for a beat and gets none is a gap.
        if (rst_n && line_ready && line_frame && tx_tvalid[p] !== 1'b1) begin
          if (low_cycles[p] == 0) begin
            low_first[p] = cycle;
            low_frame[p] = frame_first;
          end
          low_cycles[p]++;
        end else begin
          close_low(p);
        end
        if (!rst_n || !line_ready) begin
          close_gap(p);
          line_frame = 1'b0;
        end else if (line_frame && tx_tready[p] && tx_tvalid[p] !== 1'b1) begin
          if (gap_cycles[p] == 0) begin
            gap_first[p] = cycle;
            gap_beat[p] = egress_frame_beats[p];
            gap_frame[p] = frame_first;
          end
          gap_cycles[p]++;
        end else begin
          close_gap(p);
        end
        if (rst_n && line_ready && tx_tvalid[p] && tx_tready[p]) begin
          line_frame = tx_tlast[p] ? 1'b0 : line_frame || egress_frame_beats[p] == 0;
        end

        // Outputs are undefined until the first reset edge, so beats in reset are only noted
        if (!rst_n && tx_tvalid[p] && tx_tready[p] && cycle > 0) begin
          log_line($sformatf("txreset %0d %0d", cycle, p));
        end

        // Beat taken
        if (rst_n && tx_tvalid[p] && tx_tready[p]) begin
          if (frame.size() == 0 && egress_frame_beats[p] == 0) frame_first = cycle;
          egress_frame_beats[p]++;
          last_egress = cycle;
          last_progress = cycle;
          if (tx_tkeep[p] == '0) begin
            tb_error($sformatf("egress port %0d beat with empty tkeep", p));
          end else if (!tx_tlast[p] && tx_tkeep[p] != '1) begin
            tb_error($sformatf("egress port %0d partial tkeep before tlast", p));
          end else if (tx_tlast[p] && (tx_tkeep[p] & (tx_tkeep[p] + 1'b1)) != '0) begin
            tb_error($sformatf("egress port %0d tkeep %b not contiguous", p, tx_tkeep[p]));
          end
          for (int lane = 0; lane < BEAT_BYTES; lane++) begin
            if (tx_tkeep[p][lane]) frame.push_back(tx_tdata[p][8*lane+:8]);
          end

          // Line time of the beat. A beat taken at its earliest cycle keeps the fraction.
          beat_start = line_next > (cycle - 1) * SUBCYCLES ? line_next : cycle * SUBCYCLES;
          line_next = beat_start + longint'($countones(tx_tkeep[p])) * BYTE_SUBCYCLES;
          if (tx_tlast[p]) line_next += FRAME_OVERHEAD * BYTE_SUBCYCLES;
          if (!tx_tlast[p] && frame.size() > EGRESS_LIMIT) begin
            tb_error($sformatf("egress port %0d frame runs past %0d bytes", p, EGRESS_LIMIT));
            frame.delete();
          end
          if (tx_tlast[p]) begin
            log_line($sformatf("rx %0d %0d %0d %0d %s", p, frame_first, cycle, tx_tuser[p],
                               bytes_hex(frame)));
            frame.delete();
            egress_frame_beats[p] = 0;
          end
        end

        // Ready pattern
        line_ready = egress_mode[p] == READY_LINE;
        case (egress_mode[p])
          READY_ON: tx_tready[p] <= 1'b1;
          READY_OFF: tx_tready[p] <= 1'b0;
          READY_LINE: tx_tready[p] <= (cycle + 1) * SUBCYCLES >= line_next;
          default: tx_tready[p] <= $urandom_range(99) < egress_percent[p];
        endcase
      end
    end
  end

  // Egress link partners on a pause schedule. Each scheduled priority is paused and released
  // for random spans drawn from its ranges.
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_partner
    logic [NUM_PRIOS-1:0] scheduled;
    longint flip[NUM_PRIOS];

    initial begin
      scheduled = '0;
      foreach (flip[prio]) flip[prio] = 0;
      forever begin
        @(posedge clk);
        for (int prio = 0; prio < NUM_PRIOS; prio++) begin
          if (!pause_sched_on[p][prio]) begin
            scheduled[prio] = 1'b0;
            flip[prio] = cycle + 1;
            continue;
          end
          if (cycle + 1 >= flip[prio]) begin
            scheduled[prio] = !scheduled[prio];
            if (scheduled[prio]) begin
              flip[prio] = cycle + 1 + longint'($urandom_range(pause_sched_range[p][prio][1],
                                                               pause_sched_range[p][prio][0]));
            end else begin
              flip[prio] = cycle + 1 + longint'($urandom_range(pause_sched_range[p][prio][3],
                                                               pause_sched_range[p][prio][2]));
            end
          end
        end
        pause_scheduled[p] = scheduled;
      end
    end
  end

  // Pause state to the DUT. Every change is made right after a rising edge, so we drive the
  // whole vector on the falling edge. A nonblocking write of one port per command kept only
  // the last of several commands in one cycle in our simulator.
  initial begin
    pause_fixed = '0;
    pause_scheduled = '0;
    pause_state = '0;
    forever begin
      @(negedge clk);
      if (pause_state !== (pause_fixed | pause_scheduled)) begin
        pause_state <= pause_fixed | pause_scheduled;
      end
    end
  end

  // Pause and interrupt outputs
  logic [NUM_PORTS-1:0][NUM_PRIOS-1:0] pause_seen;
  logic [NUM_PORTS-1:0][NUM_PRIOS-1:0] pause_state_seen;
  logic irq_seen;

  initial begin
    pause_seen = '0;
    pause_state_seen = '0;
    irq_seen = 1'b0;
    forever begin
      @(posedge clk);
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (pause_state[port] !== pause_state_seen[port]) begin
          log_line($sformatf("pstate %0d %0d %02x", cycle, port, pause_state[port]));
          pause_state_seen[port] = pause_state[port];
        end
      end
      if (!rst_n) begin
        pause_seen = '0;
        irq_seen = 1'b0;
      end else begin
        for (int port = 0; port < NUM_PORTS; port++) begin
          if (pause_req[port] !== pause_seen[port]) begin
            log_line($sformatf("pause %0d %0d %02x", cycle, port, pause_req[port]));
            pause_seen[port] = pause_req[port];
          end
        end
        if (irq !== irq_seen) begin
          log_line($sformatf("irq %0d %0d", cycle, irq));
          irq_seen = irq;
        end
      end
    end
  end

  // APB bus in every reset cycle, from the first reset edge on
  initial begin
    forever begin
      @(posedge clk);
      if (!rst_n && cycle > 0) begin
        log_line($sformatf("rstbus %0d %0d %0d %0d", cycle, psel, penable, pready));
      end
    end
  end

  // Watchdog and run limit
  longint max_cycles = 50_000_000;

  initial begin
    forever begin
      @(posedge clk);
      if ((!ingress_idle() || waiting_on_dut) && cycle - last_progress > longint'(WATCHDOG_CYCLES)) begin
        tb_error("watchdog");
        $fatal(1, "tb_top: watchdog at cycle %0d", cycle);
      end
      if (cycle > max_cycles) begin
        tb_error("run limit");
        $fatal(1, "tb_top: run limit at cycle %0d", cycle);
      end
    end
  end

  // Wait states of a transfer, two in the statistics window
  function automatic int apb_waits(input logic [APB_ADDR_W-1:0] addr);
    return addr >= APB_ADDR_W'(STATS_BASE) ? 2 : 1;
  endfunction

  // APB4 master, entered right after a clock edge
  task automatic apb_start(input bit write, input logic [APB_ADDR_W-1:0] addr,
                           input logic [31:0] data, input logic [3:0] strb);
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= write;
    paddr <= addr;
    pwdata <= write ? data : 32'($urandom());
    pstrb <= write ? strb : 4'h0;
    pprot <= 3'b000;
  endtask

  task automatic apb_finish(input bit write, input logic [APB_ADDR_W-1:0] addr,
                            input logic [31:0] data);
    int waited;
    @(posedge clk);
    penable <= 1'b1;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
      if (waited > APB_TIMEOUT) begin
        tb_error($sformatf("apb timeout at %03x", addr));
        $fatal(1, "tb_top: apb timeout");
      end
    end while (!pready);
    if (waited != apb_waits(addr) + 1) begin
      log_line($sformatf("apbwait %0d %03x %0d", cycle, addr, waited - 1));
    end
    if (write) begin
      log_line($sformatf("wr %0d %03x %08x %0d", cycle, addr, data, pslverr));
    end else begin
      log_line($sformatf("rd %0d %03x %08x %0d", cycle, addr, prdata, pslverr));
    end
    apb_open = 1'b1;
  endtask

  // Two nonblocking writes to one signal in one step came out of order across tasks in our
  // simulator, so the bus is released only once the next command is known not to be a transfer.
  task automatic apb_release();
    if (apb_open) begin
      psel <= 1'b0;
      penable <= 1'b0;
      paddr <= APB_ADDR_W'($urandom());
      pwrite <= 1'($urandom());
    end
    apb_open = 1'b0;
  endtask

  task automatic apb_access(input bit write, input logic [APB_ADDR_W-1:0] addr,
                            input logic [31:0] data, input logic [3:0] strb);
    apb_start(write, addr, data, strb);
    apb_finish(write, addr, data);
  endtask

  // Reset with an APB access started in the first cycle after it
  task automatic apply_reset(input int hold);
    rst_n <= 1'b0;
    reset_start = cycle + 1;
    repeat (hold) @(posedge clk);
    rst_n <= 1'b1;
    log_line($sformatf("reset %0d %0d", reset_start, cycle));
    if (first_apb_pending) begin
      apb_start(first_apb_write, first_apb_addr, first_apb_data, 4'hf);
      apb_finish(first_apb_write, first_apb_addr, first_apb_data);
    end else begin
      apb_start(1'b0, '0, '0, 4'h0);
      apb_finish(1'b0, '0, '0);
    end
    first_apb_pending = 1'b0;
  endtask

  // Reset whose first cycle is access cycle `access` of a transfer. The master does not see
  // the reset, so it holds the transfer until the reset ends.
  task automatic apb_reset(input int access, input int hold, input bit write,
                           input logic [APB_ADDR_W-1:0] addr, input logic [31:0] data);
    apb_start(write, addr, data, 4'hf);
    log_line($sformatf("apbcut %0d %03x %0d", cycle + 1, addr, access));
    @(posedge clk);
    penable <= 1'b1;
    repeat (access - 1) @(posedge clk);
    apply_reset(hold);
  endtask

  // Pause state change a number of cycles after its command, while later commands go on
  task automatic pause_later(input int port, input logic [NUM_PRIOS-1:0] mask, input int delay);
    fork
      begin
        repeat (delay) @(posedge clk);
        pause_fixed[port] = mask;
      end
    join_none
  endtask

  // Stimulus interpreter
  task automatic wait_drain(input longint quiet);
    longint since = cycle;
    forever begin
      @(posedge clk);
      if (last_egress > since) since = last_egress;
      if (cycle - since >= quiet) break;
    end
  endtask

  task automatic wait_sync();
    waiting_on_dut = 1'b1;
    while (!ingress_idle()) @(posedge clk);
    waiting_on_dut = 1'b0;
  endtask

  task automatic wait_ingress_beats(input int port, input int beats);
    tb_frame target;
    waiting_on_dut = 1'b1;
    while (ingress_queue[port].size() == 0) @(posedge clk);
    target = ingress_queue[port][0];
    while (target.accepted < beats && target.accepted < target.num_beats()) @(posedge clk);
    waiting_on_dut = 1'b0;
  endtask

  task automatic wait_egress_beats(input int port, input int beats);
    waiting_on_dut = 1'b1;
    while (egress_frame_beats[port] < beats) @(posedge clk);
    waiting_on_dut = 1'b0;
  endtask

  function automatic bit queue_frame(ref string words[$], input bit cut);
    tb_frame frame;
    int port;
    string flags;
    frame = new();
    port = words[1].atoi();
    if (port < 0 || port >= NUM_PORTS) return 1'b0;
    frame.dest = NUM_PORTS'(words[2].atohex());
    frame.cut_beats = 0;
    if (cut) begin
      frame.cut_beats = words[3].atoi();
      if (frame.cut_beats < 1) return 1'b0;
      flags = "-";
    end else begin
      flags = words[3];
    end
    for (int i = 0; i < flags.len(); i++) begin
      case (flags[i])
        "e": frame.error = 1'b1;
        "m": frame.no_start = 1'b1;
        "k": frame.bad_keep = 1'b1;
        "z": frame.empty_last = 1'b1;
        "-": ;
        default: return 1'b0;
      endcase
    end
    if (!parse_bytes(words[4], frame.data) || frame.data.size() == 0) return 1'b0;
    frame.prio = words.size() > 5 ? words[5].atoi() : 0;
    if (frame.prio < 0 || frame.prio >= NUM_PRIOS) return 1'b0;
    if (cut && frame.cut_beats * BEAT_BYTES > frame.data.size()) return 1'b0;
    frame.index = ingress_count[port]++;
    frame.accepted = 0;
    ingress_queue[port].push_back(frame);
    return 1'b1;
  endfunction

  function automatic int words_needed(string command);
    case (command)
      "cfg": return 3;
      "tx", "cut": return 5;
      "rd", "sync", "end": return 1;
      "pace", "ready", "pause", "beat", "rxbeat", "pfc", "psched": return 3;
      "wait", "reset", "apb_first": return 2;
      "apb_reset": return 4;
      "drain": return 1;
      default: return -1;
    endcase
  endfunction

  // A port, priority or mask out of range would index past the arrays and be dropped unseen
  function automatic bit out_of_range(ref string words[$]);
    int port;
    port = words[1].atoi();
    case (words[0])
      "pace", "ready", "pfc", "beat", "rxbeat": return port < 0 || port >= NUM_PORTS;
      "apb_reset": return words[1].atoi() < 1 || words[2].atoi() < 1;
      "pause": return port < 0 || port >= NUM_PORTS || words[2].atohex() >= (1 << NUM_PRIOS);
      "psched": begin
        if (port < 0 || port >= NUM_PORTS) return 1'b1;
        return words[2] != "off" && (words[2].atoi() < 0 || words[2].atoi() >= NUM_PRIOS);
      end
      default: return 1'b0;
    endcase
  endfunction

  initial begin
    string stim_name;
    string log_name;
    string line;
    string words[$];
    integer stim_fd;
    int line_number;
    bit done;
    longint limit;
    logic [3:0] strb;
    int target;

    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    foreach (ingress_count[port]) begin
      partner_delay[port] = -1;
      foreach (pause_sched_on[port][prio]) pause_sched_on[port][prio] = 1'b0;
      ingress_count[port] = 0;
      ingress_pace[port] = PACE_LINE;
      ingress_stall_max[port] = 0;
      egress_mode[port] = READY_ON;
      egress_percent[port] = 100;
      egress_frame_beats[port] = 0;
    end

    if (!$value$plusargs("stim=%s", stim_name)) $fatal(1, "tb_top: +stim=FILE missing");
    if (!$value$plusargs("log=%s", log_name)) log_name = "tb_top.log";
    if ($value$plusargs("max_cycles=%d", limit)) max_cycles = limit;
    stim_fd = $fopen(stim_name, "r");
    if (stim_fd == 0) $fatal(1, "tb_top: cannot open %s", stim_name);
    log_fd = $fopen(log_name, "w");
    if (log_fd == 0) $fatal(1, "tb_top: cannot open %s", log_name);

    // Power-on reset
    rst_n = 1'b0;
    repeat (INIT_RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;
    log_line($sformatf("reset 0 %0d", cycle));
    @(posedge clk);

    line_number = 0;
    done = 1'b0;
    while (!done) begin
      if ($fgets(line, stim_fd) == 0) begin
        done = 1'b1;
        break;
      end
      line_number++;
      split_words(line, words);
      if (words.size() == 0) continue;
      if (words_needed(words[0]) < 0 || words.size() < words_needed(words[0])) begin
        tb_error($sformatf("stimulus line %0d not understood", line_number));
        $fatal(1, "tb_top: bad stimulus line %0d: %s", line_number, line);
      end
      if (out_of_range(words)) begin
        tb_error($sformatf("stimulus line %0d out of range", line_number));
        $fatal(1, "tb_top: stimulus line %0d out of range: %s", line_number, line);
      end

      if (words[0] != "cfg" && words[0] != "rd" && words[0] != "apb_reset") apb_release();

      case (words[0])
        "cfg": begin
          strb = words.size() > 3 ? 4'(words[3].atohex()) : 4'hf;
          apb_access(1'b1, APB_ADDR_W'(words[1].atohex()), words[2].atohex(), strb);
        end
        "rd": apb_access(1'b0, APB_ADDR_W'(words[1].atohex()), '0, 4'h0);
        "pace": begin
          target = words[1].atoi();
          case (words[2])
            "line": ingress_pace[target] = PACE_LINE;
            "mac": ingress_pace[target] = PACE_MAC;
            "full": ingress_pace[target] = PACE_FULL;
            default: begin
              tb_error($sformatf("stimulus line %0d not understood", line_number));
              $fatal(1, "tb_top: bad stimulus line %0d: %s", line_number, line);
            end
          endcase
        end
        "tx", "cut": begin
          if (!queue_frame(words, words[0] == "cut")) begin
            tb_error($sformatf("stimulus line %0d has a bad frame", line_number));
            $fatal(1, "tb_top: bad frame on line %0d", line_number);
          end
        end
        "ready": begin
          target = words[1].atoi();
          case (words[2])
            "on": egress_mode[target] = READY_ON;
            "off": egress_mode[target] = READY_OFF;
            "line": egress_mode[target] = READY_LINE;
            default: begin
              egress_mode[target] = READY_RAND;
              egress_percent[target] = words.size() > 3 ? words[3].atoi() : 50;
            end
          endcase
        end
        "pause": begin
          if (words.size() > 3) begin
            pause_later(words[1].atoi(), NUM_PRIOS'(words[2].atohex()), words[3].atoi());
          end else begin
            pause_fixed[words[1].atoi()] = NUM_PRIOS'(words[2].atohex());
          end
        end
        "pfc": partner_delay[words[1].atoi()] = words[2] == "off" ? -1 : words[2].atoi();
        "psched": begin
          target = words[1].atoi();
          if (words[2] == "off") begin
            for (int prio = 0; prio < NUM_PRIOS; prio++) pause_sched_on[target][prio] = 1'b0;
          end else if (words.size() < 7) begin
            tb_error($sformatf("stimulus line %0d not understood", line_number));
            $fatal(1, "tb_top: bad stimulus line %0d: %s", line_number, line);
          end else begin
            for (int bound = 0; bound < 4; bound++) begin
              pause_sched_range[target][words[2].atoi()][bound] = words[3 + bound].atoi();
            end
            pause_sched_on[target][words[2].atoi()] = 1'b1;
          end
        end
        "wait": repeat (words[1].atoi()) @(posedge clk);
        "sync": wait_sync();
        "drain": wait_drain(words.size() > 1 ? longint'(words[1].atoi()) : 2000);
        "beat": wait_ingress_beats(words[1].atoi(), words[2].atoi());
        "rxbeat": wait_egress_beats(words[1].atoi(), words[2].atoi());
        "reset": apply_reset(words[1].atoi());
        "apb_reset": begin
          apb_reset(words[1].atoi(), words[2].atoi(), words.size() > 4,
                    APB_ADDR_W'(words[3].atohex()), words.size() > 4 ? words[4].atohex() : '0);
        end
        "apb_first": begin
          first_apb_pending = 1'b1;
          first_apb_addr = APB_ADDR_W'(words[1].atohex());
          first_apb_write = words.size() > 2;
          first_apb_data = words.size() > 2 ? words[2].atohex() : '0;
        end
        "end": done = 1'b1;
        default: ;
      endcase
    end

    apb_release();
    foreach (gap_cycles[port]) close_gap(port);
    foreach (low_cycles[port]) close_low(port);
    foreach (ingress_stall_max[port]) log_line($sformatf("stall %0d %0d", port, ingress_stall_max[port]));
    log_line($sformatf("done %0d", cycle));
    $fclose(log_fd);
    $fclose(stim_fd);
    $finish;
  end

endmodule
