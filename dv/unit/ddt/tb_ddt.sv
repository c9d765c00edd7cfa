// Unit testbench of the duplicate discard table

module tb_ddt;
  import kf_tm_pkg::*;

  localparam int SETS = DDT_SETS;
  localparam int STASH = DDT_STASH;
  localparam int SUBTABLES = DDT_SUBTABLES;
  localparam int WAYS = DDT_WAYS;
  localparam int IDX_W = $clog2(SETS);
  localparam int LINK_A = 0;
  localparam int LINK_B = 1;
  localparam port_mask_t EDGE = port_mask_t'((1 << NUM_EDGE) - 1);
  localparam port_mask_t PORT_A = port_mask_t'(1) << (NUM_PORTS - 2);
  localparam port_mask_t PORT_B = port_mask_t'(1) << (NUM_PORTS - 1);
  localparam longint WATCHDOG_CYCLES = 3_000_000;
  localparam int IDLE_TIMEOUT = 20_000;
  localparam logic [3:0][15:0] POLY = {16'h8BB7, 16'h3D65, 16'h8005, 16'h1021};

  // Clock, reset, configuration

  logic clk = 1'b0;
  logic rst_n;
  red_mode_t cfg_mode;
  logic [23:0] cfg_tick;
  logic [7:0] cfg_forget;

  always #5 clk = ~clk;

  // DUT

  logic tick;
  logic init_done;
  logic lkp_valid;
  logic lkp_ready;
  red_mode_t lkp_mode;
  mac_t lkp_sa;
  seq_t lkp_seq;
  logic lkp_link;
  port_mask_t lkp_dest;
  logic res_valid;
  port_mask_t res_dest;
  logic res_dup;
  logic res_own;
  logic cmt_valid;
  port_mask_t cmt_kept;
  logic own_valid;
  logic own_ready;
  mac_t own_sa;
  seq_t own_seq;
  logic evt_overflow;
  logic [5:0] stash_used;

  kf_ddt #(
      .NUM_PORTS(NUM_PORTS),
      .SETS     (SETS),
      .STASH    (STASH)
  ) dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_lkp_mode    (lkp_mode),
      .i_cfg_tick    (cfg_tick),
      .i_cfg_forget  (cfg_forget),
      .o_tick        (tick),
      .o_init_done   (init_done),
      .i_lkp_valid   (lkp_valid),
      .o_lkp_ready   (lkp_ready),
      .i_lkp_sa      (lkp_sa),
      .i_lkp_seq     (lkp_seq),
      .i_lkp_link    (lkp_link),
      .i_lkp_dest    (lkp_dest),
      .o_res_valid   (res_valid),
      .o_res_dest    (res_dest),
      .o_res_dup     (res_dup),
      .o_res_own     (res_own),
      .i_cmt_valid   (cmt_valid),
      .i_cmt_kept    (cmt_kept),
      .i_own_valid   (own_valid),
      .o_own_ready   (own_ready),
      .o_own_credit  (),
      .i_own_sa      (own_sa),
      .i_own_seq     (own_seq),
      .o_evt_overflow(evt_overflow),
      .o_stash_used  (stash_used)
  );

  // Exactly-once checker on one watched frame

  logic watch_enable;
  mac_t watch_sa;
  seq_t watch_seq;
  logic [1:0] watch_seen;
  logic [1:0] watch_passed;

  kf_ddt_once_check #(
      .NUM_PORTS(NUM_PORTS)
  ) u_once (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_enable   (watch_enable),
      .i_sa       (watch_sa),
      .i_seq      (watch_seq),
      .i_lkp_valid(lkp_valid),
      .i_lkp_ready(lkp_ready),
      .i_lkp_sa   (lkp_sa),
      .i_lkp_seq  (lkp_seq),
      .i_lkp_link (lkp_link),
      .i_cmt_valid(cmt_valid),
      .i_cmt_kept (cmt_kept),
      .o_seen     (watch_seen),
      .o_passed   (watch_passed)
  );

  // Bookkeeping

  int passed = 0;
  int failed = 0;
  longint cycle = 0;
  // ticks since reset, not wrapped, so the model never aliases a stamp
  longint tb_tick = 0;
  int overflow_pulses = 0;
  int sweep_meets = 0;
  bit trace = 0;

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("tb_ddt: FAIL at cycle %0d: %s", cycle, what);
    end
  endtask

  // Reference model of the table, written from the table's rules. It places
  // entries too, with its own copy of the hash, so the stash can be checked.

  typedef longint unsigned key_t;

  typedef struct {
    bit valid;
    bit own;
    bit [1:0] arrived;
    port_mask_t sent;
    longint stamp;
    bit in_stash;
    int sub;
    int set;
  } model_entry_t;

  model_entry_t model[key_t];
  key_t set_keys[SUBTABLES][SETS][$];
  key_t stash_keys[$];
  int model_overflows = 0;

  function automatic key_t make_key(input mac_t sa, input seq_t seq);
    return {sa, seq};
  endfunction

  // Remainder of key * x^16 by long division
  function automatic int tb_hash(input int sub, input key_t key);
    logic [79:0] value;
    logic [16:0] divisor;
    divisor = {1'b1, POLY[sub]};
    value   = {key, 16'h0000};
    for (int i = 79; i >= 16; i--) begin
      if (value[i]) begin
        value[i-:17] = value[i-:17] ^ divisor;
      end
    end
    return int'(value[IDX_W-1:0]);
  endfunction

  function automatic bit model_live(input key_t key, input longint now);
    if (!model.exists(key) || !model[key].valid) return 0;
    return now - model[key].stamp <= longint'(cfg_forget);
  endfunction

  function automatic bit in_set(input key_t key, input int sub, input int set, input longint now);
    return model_live(key, now) && !model[key].in_stash && (model[key].sub == sub) &&
        (model[key].set == set);
  endfunction

  function automatic bit in_stash(input key_t key, input longint now);
    return model_live(key, now) && model[key].in_stash;
  endfunction

  function automatic void model_forget_stash(input key_t key);
    foreach (stash_keys[i]) begin
      if (stash_keys[i] == key) begin
        stash_keys.delete(i);
        return;
      end
    end
  endfunction

  function automatic void model_place(input key_t key, input model_entry_t entry,
                                      input longint now);
    int   best;
    int   best_sub;
    int   count;
    key_t kept_keys[$];
    best = WAYS;
    best_sub = 0;
    for (int t = 0; t < SUBTABLES; t++) begin
      int set;
      set = tb_hash(t, key);
      count = 0;
      kept_keys = {};
      foreach (set_keys[t][set][i]) begin
        if (in_set(set_keys[t][set][i], t, set, now) && (set_keys[t][set][i] != key)) begin
          count++;
          kept_keys.push_back(set_keys[t][set][i]);
        end
      end
      set_keys[t][set] = kept_keys;
      if (count < best) begin
        best = count;
        best_sub = t;
      end
    end

    // the key's older, dead stash copy goes first
    model_forget_stash(key);
    if (best < WAYS) begin
      entry.in_stash = 0;
      entry.sub = best_sub;
      entry.set = tb_hash(best_sub, key);
      set_keys[best_sub][entry.set].push_back(key);
    end else begin
      kept_keys = {};
      foreach (stash_keys[i]) begin
        if (in_stash(stash_keys[i], now)) kept_keys.push_back(stash_keys[i]);
      end
      stash_keys = kept_keys;
      if (stash_keys.size() == STASH) begin
        model[stash_keys[0]].valid = 0;
        void'(stash_keys.pop_front());
        model_overflows++;
      end
      entry.in_stash = 1;
      stash_keys.push_back(key);
    end
    model[key] = entry;
  endfunction

  function automatic void model_remove(input key_t key);
    model[key].valid = 0;
    if (model[key].in_stash) model_forget_stash(key);
  endfunction

  function automatic void model_result(input key_t key, input port_mask_t dest, input longint now,
                                       output bit own, output bit dup, output port_mask_t allowed);
    own = 0;
    dup = 0;
    allowed = dest;
    if (model_live(key, now)) begin
      if (model[key].own) begin
        own = 1;
        allowed = '0;
      end else begin
        dup = 1;
        allowed = dest & ~model[key].sent;
      end
    end
  endfunction

  function automatic void model_commit(input key_t key, input bit link, input red_mode_t mode,
                                       input longint now, input port_mask_t kept);
    model_entry_t entry;
    if (model_live(key, now)) begin
      model[key].sent |= kept;
      model[key].arrived[link] = 1'b1;
      if ((mode == MODE_PRP) && !model[key].own && (model[key].arrived == 2'b11)) begin
        model_remove(key);
      end
    end else begin
      entry = '{
          valid: 1,
          own: 0,
          arrived: 2'b00,
          sent: kept,
          stamp: now,
          in_stash: 0,
          sub: 0,
          set: 0
      };
      entry.arrived[link] = 1'b1;
      model_place(key, entry, now);
    end
  endfunction

  function automatic void model_post(input key_t key, input longint now);
    model_entry_t entry;
    if (model_live(key, now)) begin
      model[key].own = 1;
    end else begin
      entry = '{
          valid: 1,
          own: 1,
          arrived: 2'b00,
          sent: '1,
          stamp: now,
          in_stash: 0,
          sub: 0,
          set: 0
      };
      model_place(key, entry, now);
    end
  endfunction

  function automatic int model_stash_live(input longint now);
    int count;
    count = 0;
    foreach (stash_keys[i]) begin
      if (in_stash(stash_keys[i], now)) count++;
    end
    return count;
  endfunction

  function automatic void model_clear();
    model.delete();
    for (int t = 0; t < SUBTABLES; t++) begin
      for (int s = 0; s < SETS; s++) begin
        set_keys[t][s] = {};
      end
    end
    stash_keys = {};
    model_overflows = 0;
  endfunction

  // Lookup requests, results and commits

  typedef struct {
    int tag;
    mac_t sa;
    seq_t seq;
    bit link;
    red_mode_t mode;
    port_mask_t dest;
    port_mask_t keep;
    longint earliest;
  } request_t;

  typedef struct {
    int tag;
    key_t key;
    bit link;
    red_mode_t mode;
    port_mask_t dest;
    port_mask_t keep;
    longint tick;
    longint accepted;
  } flight_t;

  typedef struct {
    bit own;
    bit dup;
    port_mask_t dest;
    port_mask_t kept;
    longint accepted;
    longint tick;
  } outcome_t;

  request_t requests[$];
  flight_t flight[$];
  outcome_t outcome[int];
  int next_tag = 0;
  bit cmt_pending = 0;
  port_mask_t cmt_pending_kept;

  typedef struct {
    mac_t sa;
    seq_t seq;
  } post_t;

  post_t posts[$];

  // Lookup in the frame's own mode
  function automatic int lookup_in(input red_mode_t mode, input mac_t sa, input seq_t seq,
                                   input bit link, input port_mask_t dest,
                                   input port_mask_t keep = '1, input longint delay = 0);
    request_t request;
    request = '{
        tag: next_tag,
        sa: sa,
        seq: seq,
        link: link,
        mode: mode,
        dest: dest,
        keep: keep,
        earliest: cycle + delay
    };
    requests.push_back(request);
    next_tag++;
    return request.tag;
  endfunction

  function automatic int lookup(input mac_t sa, input seq_t seq, input bit link,
                                input port_mask_t dest, input port_mask_t keep = '1,
                                input longint delay = 0);
    return lookup_in(cfg_mode, sa, seq, link, dest, keep, delay);
  endfunction

  function automatic int lookup_key(input red_mode_t mode, input key_t key, input bit link,
                                    input port_mask_t dest, input port_mask_t keep = '1,
                                    input longint delay = 0);
    return lookup_in(mode, key[63:16], key[15:0], link, dest, keep, delay);
  endfunction

  // what the frame pipeline asks for a copy from one interlink
  function automatic port_mask_t ask_in(input red_mode_t mode, input bit link);
    if (mode == MODE_HSR) begin
      return EDGE | (link ? PORT_A : PORT_B);
    end
    return EDGE;
  endfunction

  function automatic port_mask_t ask(input bit link);
    return ask_in(cfg_mode, link);
  endfunction

  // One cycle: outputs are sampled 1 ns after the edge and inputs for this
  // cycle are driven at the same time. The work is done in one process below
  // and step only waits for it, because the simulator inlines a task at each
  // of its calls and a scenario loop of inlined steps cannot be split for the
  // C++ compiler.
  int step_requests = 0;
  int step_done = 0;
  // the other mode between lookups, so that a mode sampled late shows
  bit mode_between = 0;

  task automatic step();
    @(posedge clk);
    #1;
    step_requests++;
    wait (step_done == step_requests);
  endtask

  task automatic step_work();
    bit own;
    bit dup;
    port_mask_t allowed;
    flight_t op;
    cycle++;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("tb_ddt: watchdog after %0d cycles", cycle);
      $display("tb_ddt: %0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "tb_ddt: watchdog");
    end
    if (!rst_n) return;

    if (tick) tb_tick++;
    if (evt_overflow) overflow_pulses++;

    // commit for last cycle's result
    cmt_valid = cmt_pending;
    cmt_kept = cmt_pending ? cmt_pending_kept : '0;
    cmt_pending = 0;

    // result against the model
    if (res_valid) begin
      if (flight.size() == 0) begin
        check(0, "result without a lookup");
      end else begin
        op = flight.pop_front();
        check(cycle - op.accepted == DDT_LKP_LAT, $sformatf(
              "tag %0d result after %0d cycles", op.tag, cycle - op.accepted));
        model_result(op.key, op.dest, op.tick, own, dup, allowed);
        check((res_own == own) && (res_dup == dup) && (res_dest == allowed), $sformatf(
              "tag %0d key %016h link %0d: own %0d dup %0d dest %03h, model %0d %0d %03h",
              op.tag,
              op.key,
              op.link,
              res_own,
              res_dup,
              res_dest,
              own,
              dup,
              allowed
              ));
        cmt_pending = 1;
        cmt_pending_kept = res_dest & op.keep;
        if (trace) begin
          $display(
              "tb_ddt: cycle %0d tag %0d key %016h link %0d tick %0d: own %0d dup %0d dest %03h kept %03h",
              cycle, op.tag, op.key, op.link, op.tick, res_own, res_dup, res_dest,
              res_dest & op.keep);
        end
        outcome[op.tag] = '{
            own: res_own,
            dup: res_dup,
            dest: res_dest,
            kept: res_dest & op.keep,
            accepted: op.accepted,
            tick: op.tick
        };
        model_commit(op.key, op.link, op.mode, op.tick, res_dest & op.keep);
      end
    end

    // lookup handshake, driven only while ready
    lkp_valid = 0;
    lkp_mode  = mode_between ? ((lkp_mode == MODE_PRP) ? MODE_HSR : MODE_PRP) : cfg_mode;
    if (requests.size() > 0 && lkp_ready && (cycle >= requests[0].earliest)) begin
      request_t request;
      request = requests.pop_front();
      lkp_valid = 1;
      lkp_sa = request.sa;
      lkp_seq = request.seq;
      lkp_link = request.link;
      lkp_mode = request.mode;
      lkp_dest = request.dest;
      flight.push_back('{tag: request.tag, key: make_key(request.sa, request.seq),
                       link: request.link, mode: request.mode, dest: request.dest,
                       keep: request.keep, tick: tb_tick, accepted: cycle});
    end

    // own posts; the model takes them at the handshake
    own_valid = 0;
    if (posts.size() > 0 && own_ready) begin
      post_t post;
      post = posts.pop_front();
      own_valid = 1;
      own_sa = post.sa;
      own_seq = post.seq;
      model_post(make_key(post.sa, post.seq), tb_tick);
    end
  endtask

  always @(step_requests) begin
    step_work();
    step_done = step_requests;
  end

  task automatic run(input int cycles);
    repeat (cycles) step();
  endtask

  task automatic wait_idle();
    int waited;
    waited = 0;
    while (requests.size() > 0 || flight.size() > 0 || posts.size() > 0 || cmt_pending) begin
      step();
      waited++;
      if (waited > IDLE_TIMEOUT) begin
        $display("tb_ddt: %0d passed, %0d failed", passed, failed + 1);
        $fatal(1, "tb_ddt: pipeline did not drain");
      end
    end
    run(8);
  endtask

  // wait until the lookup queue head could be taken by the table
  task automatic wait_cycles_until(input longint target);
    while (cycle < target) step();
  endtask

  task automatic reset_dut(input int cycles);
    rst_n = 0;
    lkp_valid = 0;
    own_valid = 0;
    cmt_valid = 0;
    cmt_kept = '0;
    requests = {};
    flight = {};
    posts = {};
    cmt_pending = 0;
    repeat (cycles) begin
      @(posedge clk);
      #1;
      cycle++;
    end
    rst_n   = 1;
    tb_tick = 0;
    model_clear();
    overflow_pulses = 0;
  endtask

  task automatic wait_init();
    int waited;
    waited = 0;
    while (!init_done) begin
      check(!lkp_ready && !own_ready, "ready during the init sweep");
      step();
      waited++;
      if (waited > SETS + 10) begin
        check(0, "init sweep too long");
        break;
      end
    end
  endtask

  task automatic configure(input red_mode_t mode, input int ticks, input int forget);
    cfg_mode   = mode;
    cfg_tick   = 24'(ticks);
    cfg_forget = 8'(forget);
  endtask

  task automatic check_stash();
    check(int'(stash_used) == model_stash_live(tb_tick), $sformatf(
          "stash holds %0d, model %0d", stash_used, model_stash_live(tb_tick)));
    check(overflow_pulses == model_overflows, $sformatf(
          "overflow pulses %0d, model %0d", overflow_pulses, model_overflows));
  endtask

  // Coverage probe only: a sweep in compare while a lookup write to the same
  // row is in flight. Nothing is checked against it.
  always @(posedge clk) begin
    if (rst_n && dut.p3_r.valid && (dut.p3_r.kind == 2'd2) && dut.p5_r.valid &&
        (dut.p5_r.kind == 2'd0) && !dut.p5_verdict_r.in_stash &&
        (dut.p5_r.idx[dut.p5_verdict_r.sub] == dut.p3_r.idx[0])) begin
      sweep_meets++;
    end
  end

  // Overflow pulses from the first reset edge on
  bit reset_watch = 0;
  bit reset_edge_seen = 0;
  int reset_pulses = 0;

  always @(posedge clk) begin
    if (!reset_watch) begin
      reset_edge_seen <= 0;
    end else begin
      if (reset_edge_seen && evt_overflow) reset_pulses++;
      if (!rst_n) reset_edge_seen <= 1;
    end
  end

  // Random numbers from the +seed value, independent of the simulator's
  // own generator
  longint unsigned rng_state = 64'h9E37_79B9_7F4A_7C15;

  function automatic int unsigned rand32();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state[63:32];
  endfunction

  function automatic int unsigned rand_range(input int unsigned high);
    return rand32() % (high + 1);
  endfunction

  // Tests

  function automatic mac_t remote_sa(input int source);
    return 48'h0A_1B_2C_00_00_00 | mac_t'(source);
  endfunction

  // A copy from link A, and the cycle the table takes it in
  task automatic lookup_taken(input mac_t sa, input seq_t seq, input longint delay, output int tag,
                              output longint accepted);
    tag = lookup(sa, seq, LINK_A, ask(LINK_A), '1, delay);
    while (!outcome.exists(tag)) step();
    accepted = outcome[tag].accepted;
  endtask

  // A copy that the table takes no earlier than cycle `when`
  function automatic int lookup_from(input mac_t sa, input seq_t seq, input bit link,
                                     input longint when);
    return lookup(sa, seq, link, ask(link), '1, when - cycle);
  endfunction

  // Both copies in the same cycle, in adjacent cycles and further apart
  task automatic test_two_copies(input red_mode_t mode);
    int tag_a;
    int tag_b;
    int delivered;
    configure(mode, 16, 20);
    for (int gap = 0; gap < 8; gap++) begin
      for (int first = 0; first < 2; first++) begin
        mac_t sa;
        seq_t seq;
        sa = remote_sa(100 + gap);
        seq = seq_t'(16'h1000 + first);
        watch_sa = sa;
        watch_seq = seq;
        watch_enable = 1;
        tag_a = lookup(sa, seq, first[0], ask(first[0]));
        tag_b = lookup(sa, seq, !first[0], ask(!first[0]), '1, gap);
        wait_idle();
        delivered = ((outcome[tag_a].dest & EDGE) != 0) + ((outcome[tag_b].dest & EDGE) != 0);
        check(delivered == 1, $sformatf("gap %0d: %0d edge deliveries", gap, delivered));
        check(outcome[tag_b].dup, "second copy not seen as a duplicate");
        if (mode == MODE_HSR) begin
          check(outcome[tag_b].dest == (first[0] ? PORT_B : PORT_A),
                "second HSR copy must still go to the ring");
        end
        check(watch_passed == 2'd1, "once checker count");
        watch_enable = 0;
        step();
      end
    end
  endtask

  // Sequence numbers 0xFFFE to 0x0001 are ordinary keys
  task automatic test_wrap();
    int tags[$];
    configure(MODE_PRP, 16, 20);
    for (int i = 0; i < 4; i++) begin
      seq_t seq;
      seq = seq_t'(16'hFFFE + i);
      tags.push_back(lookup(remote_sa(7), seq, LINK_A, EDGE));
    end
    for (int i = 0; i < 4; i++) begin
      seq_t seq;
      seq = seq_t'(16'hFFFE + i);
      tags.push_back(lookup(remote_sa(7), seq, LINK_B, EDGE));
    end
    wait_idle();
    for (int i = 0; i < 4; i++) begin
      check(outcome[tags[i]].dest == EDGE && !outcome[tags[i]].dup, "wrap: first copy dropped");
      check(outcome[tags[i+4]].dest == '0 && outcome[tags[i+4]].dup, "wrap: second copy delivered");
    end
  endtask

  // Skew up to the forget time, and the expiry edges
  task automatic test_expiry(input red_mode_t mode);
    localparam int TICKS = 13;
    localparam int FORGET = 5;
    int tag_a;
    int tag_b;
    longint accepted_a;
    configure(mode, TICKS, FORGET);

    // skews in whole ticks inside the forget time
    for (int skew = 0; skew <= FORGET; skew++) begin
      lookup_taken(remote_sa(20), seq_t'(skew), 0, tag_a, accepted_a);
      tag_b = lookup_from(remote_sa(20), seq_t'(skew), LINK_B, accepted_a + longint'(skew) * TICKS);
      wait_idle();
      check((outcome[tag_b].dest & EDGE) == 0, $sformatf("skew %0d ticks: delivered twice", skew));
    end

    // F ticks minus one cycle, then F + 1 ticks; the table takes lookups on
    // even cycles only, so F * TICKS is odd here
    for (int late = 0; late < 2; late++) begin
      longint offset;
      offset = late ? longint'(FORGET + 1) * TICKS : longint'(FORGET) * TICKS - 1;
      lookup_taken(remote_sa(21), seq_t'(late), 0, tag_a, accepted_a);
      tag_b = lookup_from(remote_sa(21), seq_t'(late), LINK_B, accepted_a + offset);
      wait_idle();
      check(outcome[tag_b].accepted - accepted_a == offset, $sformatf(
            "skew of %0d cycles not hit (%0d)", offset, outcome[tag_b].accepted - accepted_a));
      if (late) begin
        check((outcome[tag_b].dest & EDGE) == EDGE, "copy after F + 1 ticks discarded");
      end else begin
        check((outcome[tag_b].dest & EDGE) == 0, "copy F ticks minus one cycle later delivered");
      end
    end

    // The tick of a lookup is the one in the cycle it is taken. Sweeping the
    // first copy across a whole tick puts the second copy in the last cycle
    // before the tick that expires the entry, and in the first one after it.
    for (int phase = 0; phase < TICKS; phase++) begin
      longint tick_a;
      longint tick_b;
      lookup_taken(remote_sa(23), seq_t'(phase), phase, tag_a, accepted_a);
      tick_a = outcome[tag_a].tick;
      tag_b = lookup_from(remote_sa(23), seq_t'(phase), LINK_B,
                          accepted_a + longint'(FORGET + 1) * TICKS - 2);
      wait_idle();
      tick_b = outcome[tag_b].tick;
      check(((outcome[tag_b].dest & EDGE) == 0) == (tick_b - tick_a <= FORGET), $sformatf(
            "phase %0d: copy %0d ticks later gave dest %03h",
            phase,
            tick_b - tick_a,
            outcome[tag_b].dest
            ));
    end

    // A hit does not restamp: a copy F - 1 ticks in, then a new frame with
    // the same key after F + 1 ticks from the first copy
    lookup_taken(remote_sa(22), 16'h0042, 0, tag_a, accepted_a);
    tag_b = lookup_from(remote_sa(22), 16'h0042, LINK_A, accepted_a + longint'(FORGET - 1) * TICKS);
    void'(lookup_from(remote_sa(22), 16'h0042, LINK_A, accepted_a + longint'(FORGET + 1) * TICKS));
    wait_idle();
    check(outcome[tag_b].dup, "copy inside the forget time not discarded");
    check((outcome[tag_b+1].dest & EDGE) == EDGE, "hit restamped the entry");
  endtask

  // Copy A dropped by admission, copy B must still be delivered
  task automatic test_drop(input red_mode_t mode);
    int tag_a;
    int tag_b;
    configure(mode, 16, 20);
    watch_sa = remote_sa(30);
    watch_seq = 16'h0777;
    watch_enable = 1;
    tag_a = lookup(remote_sa(30), 16'h0777, LINK_A, ask(LINK_A), '0);
    tag_b = lookup(remote_sa(30), 16'h0777, LINK_B, ask(LINK_B));
    if (mode == MODE_HSR) begin
      void'(lookup(remote_sa(30), 16'h0777, LINK_A, ask(LINK_A), '1, 30));
    end
    wait_idle();
    check(outcome[tag_a].kept == '0, "copy A should have been dropped");
    check((outcome[tag_b].dest & EDGE) == EDGE, "copy B not delivered after copy A was dropped");
    if (mode == MODE_HSR) begin
      check(outcome[tag_b+1].dest == PORT_B, "circling copy A must go to B only");
    end
    check(watch_passed == 2'd1, "once checker count after a drop");
    watch_enable = 0;
    step();
  endtask

  // HSR copies that keep circling without an own entry at their source
  task automatic test_circulating();
    int tags[$];
    configure(MODE_HSR, 16, 20);
    for (int lap = 0; lap < 3; lap++) begin
      tags.push_back(lookup(remote_sa(40), 16'h0100, LINK_A, ask(LINK_A), '1, lap * 40));
      tags.push_back(lookup(remote_sa(40), 16'h0100, LINK_B, ask(LINK_B), '1, lap * 40 + 10));
    end
    wait_idle();
    check(outcome[tags[0]].dest == (EDGE | PORT_B), "first lap copy A");
    check(outcome[tags[1]].dest == PORT_A, "first lap copy B goes to A only");
    for (int i = 2; i < 6; i++) begin
      check(outcome[tags[i]].dest == '0 && outcome[tags[i]].dup, "circling copy forwarded again");
    end
  endtask

  // Own frames are removed on return, the own entry stays
  task automatic test_own();
    int tags[$];
    configure(MODE_HSR, 16, 20);
    posts.push_back('{sa: 48'h02_00_00_00_00_01, seq: 16'h0005});
    run(40);
    tags.push_back(lookup(48'h02_00_00_00_00_01, 16'h0005, LINK_A, ask(LINK_A)));
    tags.push_back(lookup(48'h02_00_00_00_00_01, 16'h0005, LINK_B, ask(LINK_B), '1, 10));
    tags.push_back(lookup(48'h02_00_00_00_00_01, 16'h0005, LINK_A, ask(LINK_A), '1, 30));
    wait_idle();
    foreach (tags[i]) begin
      check(outcome[tags[i]].own && outcome[tags[i]].dest == '0, "own frame not removed");
    end

    // a post that finds the key present marks it own
    tags = {};
    tags.push_back(lookup(48'h02_00_00_00_00_01, 16'h0006, LINK_A, ask(LINK_A)));
    wait_idle();
    posts.push_back('{sa: 48'h02_00_00_00_00_01, seq: 16'h0006});
    run(40);
    tags.push_back(lookup(48'h02_00_00_00_00_01, 16'h0006, LINK_B, ask(LINK_B)));
    wait_idle();
    check(!outcome[tags[0]].own, "fresh key reported own");
    check(outcome[tags[1]].own && outcome[tags[1]].dest == '0, "post did not mark the entry own");
  endtask

  // Keys that share their candidate set in every sub-table
  key_t collide[$];
  // keys that differ by a combination of these share all four sets
  key_t nulls  [$];

  function automatic void find_nulls();
    bit [31:0] pivot_vec[$];
    key_t pivot_comb[$];
    int pivot_bit[$];
    nulls = {};
    for (int i = 0; i < 64; i++) begin
      bit [31:0] vec;
      key_t comb;
      comb = key_t'(1) << i;
      for (int t = 0; t < SUBTABLES; t++) begin
        vec[t*8+:8] = 8'(tb_hash(t, comb));
      end
      foreach (pivot_vec[j]) begin
        if (vec[pivot_bit[j]]) begin
          vec ^= pivot_vec[j];
          comb ^= pivot_comb[j];
        end
      end
      if (vec == 0) begin
        nulls.push_back(comb);
      end else begin
        int low;
        low = 0;
        while (!vec[low]) low++;
        pivot_vec.push_back(vec);
        pivot_comb.push_back(comb);
        pivot_bit.push_back(low);
      end
    end
  endfunction

  function automatic void find_colliding(input key_t base, input int count);
    if (nulls.size() == 0) find_nulls();
    collide = {};
    for (int m = 0; m < count; m++) begin
      key_t key;
      key = base;
      for (int b = 0; b < 16; b++) begin
        if (m[b]) key ^= nulls[b];
      end
      collide.push_back(key);
    end
  endfunction

  // a key with the candidate sets of base
  function automatic key_t family_key(input key_t base, input int unsigned pick);
    key_t key;
    if (nulls.size() == 0) find_nulls();
    key = base;
    for (int b = 0; b < 32 && b < nulls.size(); b++) begin
      if (pick[b]) key ^= nulls[b];
    end
    return key;
  endfunction

  task automatic test_stash();
    int total;
    configure(MODE_PRP, 1000, 200);
    total = SUBTABLES * WAYS + STASH + 5;
    find_colliding(64'h0A1B_2C3D_4E5F_0001, total);
    for (int t = 0; t < SUBTABLES; t++) begin
      check(tb_hash(t, collide[total-1]) == tb_hash(t, collide[0]), "keys do not collide");
    end

    // fill the sets, then the stash
    for (int i = 0; i < SUBTABLES * WAYS + STASH; i++) begin
      void'(lookup(collide[i][63:16], collide[i][15:0], LINK_A, EDGE));
    end
    wait_idle();
    check(stash_used == 6'(STASH), $sformatf("stash holds %0d after the fill", stash_used));
    check(overflow_pulses == 0, "overflow before the stash was full");
    check_stash();

    // five more evict the five oldest stash entries
    for (int i = SUBTABLES * WAYS + STASH; i < total; i++) begin
      void'(lookup(collide[i][63:16], collide[i][15:0], LINK_A, EDGE));
    end
    wait_idle();
    check(overflow_pulses == 5, $sformatf("%0d overflow pulses, expected 5", overflow_pulses));
    check_stash();

    // the evicted frames come back as fresh, the kept ones as duplicates
    for (int i = SUBTABLES * WAYS; i < total; i++) begin
      void'(lookup(collide[i][63:16], collide[i][15:0], LINK_B, EDGE));
    end
    wait_idle();
    check_stash();

    // second copies empty the stash again in PRP mode
    for (int i = 0; i < total; i++) begin
      void'(lookup(collide[i][63:16], collide[i][15:0], LINK_B, EDGE));
    end
    wait_idle();
    check_stash();
  endtask

  // 75% occupancy with random keys, kept there by first and second copies
  task automatic test_occupancy();
    key_t live_keys[$];
    int   target;
    configure(MODE_PRP, 1000, 250);
    target = SUBTABLES * SETS * WAYS * 3 / 4;
    for (int i = 0; i < target; i++) begin
      key_t key;
      key = {rand32(), rand32()};
      live_keys.push_back(key);
      void'(lookup(key[63:16], key[15:0], LINK_A, EDGE));
    end
    wait_idle();
    check_stash();
    for (int i = 0; i < 3000; i++) begin
      int   pick;
      key_t key;
      pick = rand_range(live_keys.size() - 1);
      key  = live_keys[pick];
      live_keys.delete(pick);
      void'(lookup(key[63:16], key[15:0], LINK_B, EDGE));
      key = {rand32(), rand32()};
      live_keys.push_back(key);
      void'(lookup(key[63:16], key[15:0], LINK_A, EDGE));
      if (i % 500 == 0) begin
        wait_idle();
        check_stash();
      end
    end
    wait_idle();
    check_stash();
    check(model_overflows == 0, "overflow at 75% occupancy");
  endtask

  // Six lockstep sources with neighbouring MACs
  task automatic test_lockstep();
    int tags[int];
    configure(MODE_PRP, 16, 40);
    for (int n = 0; n < 200; n++) begin
      seq_t seq;
      seq = seq_t'(16'hFF80 + n);
      for (int s = 0; s < 6; s++) begin
        tags[n*12+s] = lookup(remote_sa(s), seq, LINK_A, EDGE);
      end
      for (int s = 0; s < 6; s++) begin
        tags[n*12+6+s] = lookup(remote_sa(s), seq, LINK_B, EDGE);
      end
      if (n % 20 == 19) wait_idle();
    end
    wait_idle();
    for (int n = 0; n < 200; n++) begin
      for (int s = 0; s < 6; s++) begin
        check(outcome[tags[n*12+s]].dest == EDGE, "lockstep: false discard");
        check(outcome[tags[n*12+6+s]].dest == '0, "lockstep: duplicate delivered");
      end
    end
  endtask

  // Lookups of many keys across their expiry while the sweep runs
  task automatic test_sweep_race();
    key_t keys[$];
    configure(MODE_HSR, 16, 2);
    for (int i = 0; i < 200; i++) begin
      keys.push_back({remote_sa(1000 + i), seq_t'(i)});
      void'(lookup(keys[i][63:16], keys[i][15:0], LINK_A, ask(LINK_A)));
    end
    for (int round = 0; round < 12; round++) begin
      foreach (keys[i]) begin
        bit link;
        link = rand_range(1);
        void'(lookup(keys[i][63:16], keys[i][15:0], link, ask(link), rand_range(1) ? '1 : '0));
      end
    end
    wait_idle();
  endtask

  // Random traffic: a small key pool, random links, skews, drops and own posts
  task automatic test_random(input red_mode_t mode, input int frames);
    configure(mode, 16, 30);
    for (int n = 0; n < frames; n++) begin
      mac_t sa;
      seq_t seq;
      int   delay;
      bit   link;
      sa = remote_sa(rand_range(7));
      seq = seq_t'(rand_range(15)) + 16'hFFF8;
      delay = rand_range(3) == 0 ? rand_range(600) : rand_range(6);
      link = rand_range(1);
      void'(lookup(sa, seq, link, ask(link), rand_range(3) == 0 ? port_mask_t'(rand32()) : '1));
      link = rand_range(1);
      void'(lookup(
          sa, seq, link, ask(link), rand_range(3) == 0 ? port_mask_t'(rand32()) : '1, delay
      ));
      if (mode == MODE_HSR && rand_range(7) == 0) begin
        posts.push_back('{sa: 48'h02_00_00_00_00_00 | mac_t'(rand_range(3)),
                        seq: seq_t'(rand_range(31))});
      end
      if (n % 16 == 15) wait_idle();
    end
    wait_idle();
  endtask

  // Reset in mid-traffic, then a lookup in the first cycle after init
  task automatic test_reset();
    int tag;
    longint init_cycle;
    configure(MODE_PRP, 16, 30);
    void'(lookup(remote_sa(50), 16'h0050, LINK_A, EDGE));
    wait_idle();
    for (int n = 0; n < 40; n++) begin
      void'(lookup(remote_sa(51), seq_t'(n), rand_range(1), EDGE));
    end
    run(23);
    reset_dut(3);
    check(!lkp_ready && !own_ready && !init_done, "ready straight after reset");
    tag = lookup(remote_sa(50), 16'h0050, LINK_B, EDGE);
    posts.push_back('{sa: 48'h02_00_00_00_00_09, seq: 16'h0001});
    wait_init();
    init_cycle = cycle;
    wait_idle();
    check(outcome[tag].accepted == init_cycle, $sformatf(
          "first lookup taken at %0d, init done at %0d", outcome[tag].accepted, init_cycle));
    check(outcome[tag].dest == EDGE && !outcome[tag].dup, "entry survived the reset");
  endtask

  // Both copies of a key with the lookup modes mixed. A PRP lookup that
  // completes both links removes the entry, an HSR lookup never does.
  task automatic test_mode_mix();
    red_mode_t modes[2];
    configure(MODE_PRP, 16, 30);
    modes = '{MODE_PRP, MODE_HSR};
    for (int gap = 0; gap < 6; gap++) begin
      int delay;
      delay = (gap < 5) ? 2 * gap : 60;
      for (int pattern = 0; pattern < 4; pattern++) begin
        red_mode_t mode_a;
        red_mode_t mode_b;
        mac_t sa;
        seq_t seq;
        int tag_b;
        int tag_c;
        mode_a = modes[pattern[0]];
        mode_b = modes[pattern[1]];
        sa = remote_sa(300 + gap);
        seq = seq_t'(16'h3000 + pattern);
        void'(lookup_in(mode_a, sa, seq, LINK_A, ask_in(mode_a, LINK_A)));
        tag_b = lookup_in(mode_b, sa, seq, LINK_B, ask_in(mode_b, LINK_B), '1, delay);
        tag_c = lookup_in(mode_a, sa, seq, LINK_A, ask_in(mode_a, LINK_A), '1, delay + 40);
        wait_idle();
        check(outcome[tag_b].dup, $sformatf(
              "modes %0d/%0d gap %0d: second copy not a duplicate", mode_a, mode_b, delay));
        check(outcome[tag_c].dup == (mode_b == MODE_HSR), $sformatf(
              "modes %0d/%0d gap %0d: third copy dup %0d", mode_a, mode_b, delay, outcome[tag_c].dup
              ));
      end
    end

    // random modes on a small key pool
    for (int n = 0; n < 600; n++) begin
      red_mode_t mode;
      mac_t sa;
      seq_t seq;
      bit link;
      port_mask_t keep;
      int delay;
      sa    = remote_sa(310 + rand_range(5));
      seq   = seq_t'(rand_range(11));
      link  = rand_range(1);
      mode  = modes[rand_range(1)];
      keep  = (rand_range(3) == 0) ? port_mask_t'(rand32()) : '1;
      delay = (rand_range(3) == 0) ? rand_range(300) : rand_range(5);
      void'(lookup_in(mode, sa, seq, link, ask_in(mode, link), keep, delay));
      if (n % 24 == 23) wait_idle();
    end
    wait_idle();
  endtask

  // Two operations on different ways of one row, in adjacent slots or up to
  // four slots apart.
  // The fill leaves two ways free in one sub-table's set and the other three
  // sets full, so both operations land in that row.
  localparam int RACE_INSERT = 0;
  localparam int RACE_HIT = 1;
  localparam int RACE_REMOVE = 2;

  int race_gaps[longint];

  function automatic int race_op(input int kind, input key_t key, input longint delay);
    red_mode_t mode;
    case (kind)
      RACE_INSERT: begin
        mode = rand_range(1) ? MODE_HSR : MODE_PRP;
        return lookup_key(mode, key, LINK_A, ask_in(mode, LINK_A), port_mask_t'(rand32()), delay);
      end
      RACE_HIT: begin
        // partial keep, so a lost commit merge shows in the sent mask
        return lookup_key(
            MODE_HSR, key, LINK_B, ask_in(MODE_HSR, LINK_B), port_mask_t'(rand32()), delay
        );
      end
      default: begin
        return lookup_key(MODE_PRP, key, LINK_B, EDGE, '1, delay);
      end
    endcase
  endfunction

  task automatic test_row_race();
    int iteration;
    iteration = 0;
    for (int sub = 0; sub < SUBTABLES; sub++) begin
      for (int kind_first = 0; kind_first < 3; kind_first++) begin
        for (int kind_second = 0; kind_second < 3; kind_second++) begin
          for (int delay = 0; delay < 10; delay += 2) begin
            key_t left[$];
            key_t first_key;
            key_t second_key;
            int tag_first;
            int tag_second;
            longint gap;
            reset_dut(3);
            wait_init();
            configure(MODE_PRP, 16, 30);
            find_colliding(64'h5A00_0000_0000_0000 ^ (key_t'(iteration) << 24) ^ key_t'(rand32()),
                           SUBTABLES * WAYS + 2);
            iteration++;

            // fill the four sets, then free two ways of one
            for (int i = 0; i < SUBTABLES * WAYS; i++) begin
              void'(lookup_key(MODE_PRP, collide[i], LINK_A, EDGE, port_mask_t'(rand32())));
            end
            wait_idle();
            for (int i = 0; i < SUBTABLES * WAYS; i++) begin
              if (in_set(collide[i], sub, tb_hash(sub, collide[i]), tb_tick))
                left.push_back(collide[i]);
            end
            check(left.size() == WAYS && stash_used == 0, $sformatf(
                  "row race setup: sub-table %0d holds %0d, stash %0d", sub, left.size(), stash_used
                  ));
            void'(lookup_key(MODE_PRP, left[0], LINK_B, EDGE));
            void'(lookup_key(MODE_PRP, left[1], LINK_B, EDGE));
            wait_idle();

            // the race
            first_key  = (kind_first == RACE_INSERT) ? collide[SUBTABLES*WAYS] : left[2];
            second_key = (kind_second == RACE_INSERT) ? collide[SUBTABLES*WAYS+1] : left[3];
            tag_first  = race_op(kind_first, first_key, 0);
            tag_second = race_op(kind_second, second_key, delay);
            wait_idle();
            gap = outcome[tag_second].accepted - outcome[tag_first].accepted;
            race_gaps[gap] = race_gaps.exists(gap) ? race_gaps[gap] + 1 : 1;
            if (kind_first == RACE_INSERT) begin
              check(in_set(first_key, sub, tb_hash(sub, first_key), tb_tick),
                    "row race: first insert not in the row");
            end
            if (kind_second == RACE_INSERT) begin
              check(in_set(second_key, sub, tb_hash(sub, second_key), tb_tick),
                    "row race: second insert not in the row");
            end

            // every key once more, changing nothing but the arrived links
            for (int i = 0; i < collide.size(); i++) begin
              void'(lookup_key(MODE_HSR, collide[i], LINK_A, ask_in(MODE_HSR, LINK_A), '0));
            end
            wait_idle();
            check_stash();
          end
        end
      end
    end
    for (longint gap = 2; gap <= 6; gap += 2) begin
      check(race_gaps.exists(gap), $sformatf("row race: no pair %0d cycles apart", gap));
    end
  endtask

  // Fresh keys and their second copies in every slot while short-lived
  // entries expire, so inserts keep landing on expired ways that the sweep
  // is clearing. Keys come from a few families that share their candidate
  // sets, which puts many expired entries in the rows inserts use. Some keys
  // are looked up again 256 ticks later, when an entry the sweep missed
  // would alias as live.
  localparam int SWEEP_TICK = 9;
  localparam int SWEEP_FORGET = 2;

  task automatic test_sweep_insert(input int lookups);
    key_t bases[$];
    key_t pending_keys[$];
    bit pending_links[$];
    int watched_tags[$];
    key_t watched_keys[$];
    int probe_firsts[$];
    int probe_tags[$];
    int first_meets;
    int issued;
    int in_window;
    // shortest tick the configuration rule allows for this forget time
    configure(MODE_HSR, SWEEP_TICK, SWEEP_FORGET);
    for (int i = 0; i < 16; i++) bases.push_back({rand32(), rand32()});
    first_meets = sweep_meets;
    issued = 0;
    while (issued < lookups) begin
      if (requests.size() < 2) begin
        int choice;
        bit probe;
        red_mode_t mode;
        mode   = rand_range(1) ? MODE_HSR : MODE_PRP;
        choice = rand_range(99);
        probe  = watched_tags.size() > 0 && outcome.exists(watched_tags[0]);
        if (probe) probe = tb_tick - outcome[watched_tags[0]].tick >= 256;
        if (probe) begin
          key_t key;
          key = watched_keys.pop_front();
          probe_firsts.push_back(watched_tags.pop_front());
          probe_tags.push_back(lookup_key(mode, key, LINK_A, ask_in(mode, LINK_A)));
        end else if (choice < 50 || pending_keys.size() == 0) begin
          key_t key;
          bit   link;
          int   tag;
          key = family_key(bases[rand_range(15)], rand32());
          link = rand_range(1);
          tag = lookup_key(mode, key, link, ask_in(mode, link),
                           rand_range(3) == 0 ? port_mask_t'(rand32()) : '1);
          pending_keys.push_back(key);
          pending_links.push_back(link);
          if (issued % 8 == 0) begin
            watched_tags.push_back(tag);
            watched_keys.push_back(key);
          end
        end else begin
          int pick;
          pick = rand_range(pending_keys.size() > 3 ? 3 : pending_keys.size() - 1);
          void'(lookup_key(
              mode, pending_keys[pick], !pending_links[pick], ask_in(mode, !pending_links[pick])
          ));
          pending_keys.delete(pick);
          pending_links.delete(pick);
        end
        issued++;
      end
      step();
    end
    wait_idle();

    // An entry 256 ticks old is long expired, whatever its stamp reads
    in_window = 0;
    foreach (probe_tags[i]) begin
      longint age;
      age = outcome[probe_tags[i]].tick - outcome[probe_firsts[i]].tick;
      if (age <= 256 + SWEEP_FORGET) in_window++;
      check(!outcome[probe_tags[i]].dup && !outcome[probe_tags[i]].own, $sformatf(
            "key %0d ticks old found again", age));
    end
    check(in_window > 0, "no probe in the aliasing window");
    check(sweep_meets > first_meets, "no sweep met an insert in flight");
    $display("tb_ddt: sweep and insert: %0d meetings, %0d of %0d probes in the aliasing window",
             sweep_meets - first_meets, in_window, probe_tags.size());
  endtask

  // Reset with an operation in each pipeline stage, the stash full and
  // appends on their way to evict. After init nothing seen before the reset
  // may be found, the stash starts empty and no overflow is reported.
  task automatic test_reset_stages();
    for (int offset = 0; offset < 12; offset++) begin
      key_t seen[$];
      int marker;
      int refill;
      int first_after;
      reset_dut(3);
      wait_init();
      configure(MODE_HSR, 16, 30);
      find_colliding(64'h6B00_0000_0000_0000 ^ (key_t'(offset) << 28),
                     SUBTABLES * WAYS + STASH + 4);

      // fill the sets and the stash, with other keys and own posts between
      foreach (collide[i]) begin
        if (i < SUBTABLES * WAYS + STASH) begin
          void'(lookup_key(rand_range(1) ? MODE_HSR : MODE_PRP, collide[i], LINK_A,
                           ask_in(MODE_HSR, LINK_A)));
        end
        seen.push_back(collide[i]);
      end
      for (int i = 0; i < 16; i++) begin
        key_t key;
        key = {remote_sa(400 + i), seq_t'(offset)};
        void'(lookup_key(MODE_HSR, key, i[0], ask_in(MODE_HSR, i[0])));
        seen.push_back(key);
      end
      posts.push_back('{sa: 48'h02_00_00_00_00_20, seq: seq_t'(offset)});
      seen.push_back({48'h02_00_00_00_00_20, seq_t'(offset)});
      wait_idle();
      check(stash_used == 6'(STASH), $sformatf("reset setup: stash holds %0d", stash_used));

      // appends that evict, second copies, a post, and the reset behind them
      marker =
          lookup_key(MODE_HSR, collide[SUBTABLES*WAYS+STASH], LINK_A, ask_in(MODE_HSR, LINK_A));
      for (int i = 1; i < 4; i++) begin
        void'(lookup_key(MODE_PRP, collide[SUBTABLES*WAYS+STASH+i], LINK_B, EDGE));
        void'(lookup_key(MODE_PRP, seen[SUBTABLES*WAYS+STASH+4+i], !i[0], EDGE));
      end
      posts.push_back('{sa: 48'h02_00_00_00_00_21, seq: seq_t'(offset)});
      seen.push_back({48'h02_00_00_00_00_21, seq_t'(offset)});
      while (!(flight.size() > 0 && flight[0].tag == marker)) step();
      run(offset);
      reset_watch = 1;
      reset_dut(3);
      while (!init_done) begin
        check(stash_used == 0, $sformatf("stash holds %0d during init", stash_used));
        step();
        if (cycle > WATCHDOG_CYCLES) break;
      end
      wait_init();
      check(stash_used == 0, "stash not empty after init");

      // every key seen before is new; the first 40 colliding keys take the
      // sets and 24 stash entries, which must be the only ones
      refill = SUBTABLES * WAYS + 24;
      first_after = next_tag;
      foreach (seen[i]) begin
        if (i >= refill && i < collide.size()) continue;
        void'(lookup_key(MODE_HSR, seen[i], LINK_B, ask_in(MODE_HSR, LINK_B)));
      end
      wait_idle();
      foreach (outcome[tag]) begin
        if (tag >= first_after && (outcome[tag].dup || outcome[tag].own)) begin
          check(0, $sformatf("reset at offset %0d: tag %0d found before the reset", offset, tag));
        end
      end
      run(40);
      check_stash();
      check(int'(stash_used) == 24, $sformatf("stash holds %0d after the refill", stash_used));
      check(reset_pulses == 0, $sformatf("%0d overflow pulses after the reset", reset_pulses));
      reset_watch  = 0;
      reset_pulses = 0;
    end
  endtask

  // Both copies of many keys that share one row, the second copy in the
  // next slot or a few slots behind, with other keys of the row between. Lone
  // copies fill part of the row first, so later keys reach the stash.
  task automatic test_copies_one_row(input int variant);
    localparam int LONE = 14;
    localparam int PAIRS = 30;
    for (int round = 0; round < 12; round++) begin
      int order[$];
      int slot[$];
      bit first_link[PAIRS];
      int tag_of[PAIRS][2];
      red_mode_t mode;
      reset_dut(3);
      wait_init();
      mode = (variant == 0) ? MODE_PRP : MODE_HSR;
      configure(mode, 16, 30);
      find_colliding(
          64'h7C00_0000_0000_0000 ^ (key_t'(variant * 16 + round) << 32) ^ key_t'(rand32()),
          LONE + PAIRS);
      for (int i = 0; i < LONE; i++) begin
        bit link;
        link = rand_range(1);
        void'(lookup_key(mode, collide[PAIRS+i], link, ask_in(mode, link)));
      end
      wait_idle();

      // second copies a few places behind their first copies
      for (int i = 0; i < PAIRS; i++) begin
        order.push_back(2 * i);
        slot.push_back(4 * i);
        order.push_back(2 * i + 1);
        slot.push_back(4 * i + 1 + 2 * rand_range(6));
        first_link[i] = rand_range(1);
      end
      for (int i = 1; i < order.size(); i++) begin
        for (int j = i; j > 0 && slot[j-1] > slot[j]; j--) begin
          int swap;
          swap = slot[j];
          slot[j] = slot[j-1];
          slot[j-1] = swap;
          swap = order[j];
          order[j] = order[j-1];
          order[j-1] = swap;
        end
      end
      watch_sa = collide[0][63:16];
      watch_seq = collide[0][15:0];
      watch_enable = 1;
      foreach (order[n]) begin
        int pair;
        bit copy;
        bit link;
        red_mode_t copy_mode;
        pair = order[n] / 2;
        copy = order[n][0];
        link = first_link[pair] ^ copy;
        copy_mode = (variant == 2) ? (rand_range(1) ? MODE_HSR : MODE_PRP) : mode;
        tag_of[pair][copy] = lookup_key(copy_mode, collide[pair], link, ask_in(copy_mode, link));
      end
      wait_idle();
      for (int i = 0; i < PAIRS; i++) begin
        int edge_copies;
        edge_copies = ((outcome[tag_of[i][0]].dest & EDGE) != 0) +
            ((outcome[tag_of[i][1]].dest & EDGE) != 0);
        check(edge_copies == 1, $sformatf("one row, key %0d: %0d copies to the edge", i, edge_copies
              ));
      end
      check(watch_passed == 2'd1, "once checker count in one row");
      watch_enable = 0;
      check(model_overflows == 0, "one row setup overflowed the stash");
      run(40);
      check_stash();
    end
  endtask

  // A full stash whose older half expires while appends arrive and the sweep
  // pops expired heads. Appends before the expiring tick evict live heads and
  // count, later ones drop expired heads silently. lead is how many slots
  // before that tick the appends start.
  localparam int STASH_TICK = 400;

  task automatic wait_tick();
    longint now;
    now = tb_tick;
    while (tb_tick == now) step();
  endtask

  // runs whose appends both evicted live heads and dropped expired ones
  int stash_mixed = 0;

  task automatic test_stash_sweep(input int lead, input red_mode_t mode);
    localparam int FILL = SUBTABLES * WAYS;
    localparam int APPENDS = 24;
    longint first_tick;
    longint expiring;
    reset_dut(3);
    wait_init();
    configure(MODE_PRP, STASH_TICK, 2);
    find_colliding(64'h3C00_0000_0000_0000 ^ (key_t'(lead + 64 * mode) << 36) ^ key_t'(rand32()),
                   2 * FILL + STASH + APPENDS);

    // sets and the older half of the stash in one tick
    wait_tick();
    first_tick = tb_tick;
    for (int i = 0; i < FILL + STASH / 2; i++) begin
      void'(lookup_key(MODE_PRP, collide[i], LINK_A, EDGE));
    end
    wait_idle();

    // the younger half a tick later, then the sets refilled with young keys
    wait_tick();
    expiring = cycle + 2 * STASH_TICK;
    for (int i = FILL + STASH / 2; i < FILL + STASH; i++) begin
      void'(lookup_key(MODE_PRP, collide[i], LINK_A, EDGE));
    end
    for (int i = 0; i < FILL; i++) void'(lookup_key(MODE_PRP, collide[i], LINK_B, EDGE));
    for (int i = FILL + STASH; i < 2 * FILL + STASH; i++) begin
      void'(lookup_key(MODE_PRP, collide[i], LINK_A, EDGE));
    end
    wait_idle();
    check(tb_tick == first_tick + 1, "stash setup ran past its tick");
    check(stash_used == 6'(STASH) && model_stash_live(tb_tick) == STASH, $sformatf(
          "stash setup: stash holds %0d, model %0d", stash_used, model_stash_live(tb_tick)));

    // appends across the tick that expires the older half
    for (int i = 2 * FILL + STASH; i < 2 * FILL + STASH + APPENDS; i++) begin
      longint delay;
      delay = (i == 2 * FILL + STASH) ? expiring - 2 * lead - cycle : 0;
      void'(lookup_key(mode, collide[i], LINK_A, ask_in(mode, LINK_A), '1, delay));
    end
    wait_idle();
    run(100);
    check(tb_tick == first_tick + 3, "stash appends left their tick");
    check_stash();
    if (model_overflows > 0 && model_overflows < APPENDS) stash_mixed++;

    // every stash and append key again
    for (int i = FILL; i < collide.size(); i++) begin
      if (i < FILL + STASH || i >= 2 * FILL + STASH) begin
        void'(lookup_key(MODE_HSR, collide[i], LINK_A, ask_in(MODE_HSR, LINK_A), '0));
      end
    end
    wait_idle();
    run(100);
    check_stash();
  endtask

  // Colliding keys in every way and stash slot, all from link A
  task automatic fill_collide(input key_t base, input int count);
    find_colliding(base, count);
    for (int i = 0; i < SUBTABLES * WAYS + STASH; i++) begin
      void'(lookup(collide[i][63:16], collide[i][15:0], LINK_A, EDGE));
    end
    wait_idle();
    check(stash_used == 6'(STASH), $sformatf("stash holds %0d after the fill", stash_used));
    check_stash();
  endtask

  // Two lookups one slot apart, taken after an idle table
  task automatic lookup_pair(input key_t first, input bit first_link, input key_t second,
                             input bit second_link, output int tag_first, output int tag_second);
    tag_first  = lookup(first[63:16], first[15:0], first_link, ask(first_link));
    tag_second = lookup(second[63:16], second[15:0], second_link, ask(second_link));
    wait_idle();
    check(outcome[tag_second].accepted - outcome[tag_first].accepted == 2, $sformatf(
          "lookups %0d cycles apart, not one slot",
          outcome[tag_second].accepted - outcome[tag_first].accepted
          ));
  endtask

  // PRP removal of a key in a way, then a further lookup of that key one
  // slot later, all candidate sets and the stash full. The freed way must
  // take the new entry, so no stash entry is dropped.
  task automatic test_removal_refill();
    key_t key;
    int   tag_remove;
    int   tag_again;
    configure(MODE_PRP, 1000, 200);
    reset_dut(3);
    wait_init();
    fill_collide(64'h0A1B_2C3D_4E5F_0101, SUBTABLES * WAYS + STASH);
    key = collide[3];
    check(!model[key].in_stash, "removal case: key not in a way");

    lookup_pair(key, LINK_B, key, LINK_A, tag_remove, tag_again);
    check(!model[key].in_stash, "removal case: model used the stash");
    check(model_overflows == 0, "removal case: model dropped a stash entry");
    check(!outcome[tag_again].dup && (outcome[tag_again].dest == EDGE),
          "removal case: further copy not delivered");
    check_stash();
  endtask

  // A full append drops stash slot 0 while the next lookup, one slot later,
  // has already matched that slot. The hit goes with the entry, so the copy
  // is a miss, and the entry that moved into slot 0 is not taken for it.
  task automatic test_stash_drop_hit();
    key_t head;
    key_t second;
    key_t extra;
    int   tag_append;
    int   tag_head;
    int   tag;
    configure(MODE_PRP, 1000, 200);
    reset_dut(3);
    wait_init();
    fill_collide(64'h0A1B_2C3D_4E5F_0202, SUBTABLES * WAYS + STASH + 1);
    head   = collide[SUBTABLES*WAYS];
    second = collide[SUBTABLES*WAYS+1];
    extra  = collide[SUBTABLES*WAYS+STASH];
    check(stash_keys[0] == head && stash_keys[1] == second, "drop case: stash order");

    lookup_pair(extra, LINK_A, head, LINK_B, tag_append, tag_head);
    check(model_overflows == 2, $sformatf("drop case: model dropped %0d entries", model_overflows));
    check(!outcome[tag_head].dup && (outcome[tag_head].dest == EDGE),
          "drop case: copy of the dropped entry not delivered");
    check_stash();

    // the entry that moved into slot 0 was dropped by the second append
    tag = lookup(second[63:16], second[15:0], LINK_B, EDGE);
    wait_idle();
    check(!outcome[tag].dup, "drop case: dropped entry still hit");

    // PRP removal of slot 0, then a hit on slot 1 one slot later
    head   = stash_keys[0];
    second = stash_keys[1];
    lookup_pair(head, LINK_B, second, LINK_B, tag_head, tag);
    check(outcome[tag].dup && (outcome[tag].dest == '0), "removal shift: hit lost");
    check_stash();
  endtask

  // Stash slots at or above the fill level hold old entries that must never
  // hit: after removals, after reset and on a sweep of an empty stash.
  task automatic test_stash_fill_level();
    key_t last;
    key_t keys [$];
    int   tags [$];
    configure(MODE_PRP, 1000, 200);
    reset_dut(3);
    wait_init();
    fill_collide(64'h0A1B_2C3D_4E5F_0303, SUBTABLES * WAYS + STASH);
    last = collide[SUBTABLES*WAYS+STASH-1];

    // a removal below the top leaves a copy of the top entry above the
    // fill level, the removal of the top entry a second one
    void'(lookup(collide[SUBTABLES*WAYS+5][63:16], collide[SUBTABLES*WAYS+5][15:0], LINK_B, EDGE));
    wait_idle();
    void'(lookup(last[63:16], last[15:0], LINK_B, EDGE));
    wait_idle();
    check(int'(stash_used) == STASH - 2, $sformatf("stash holds %0d after removals", stash_used));
    tags.push_back(lookup(last[63:16], last[15:0], LINK_A, EDGE));
    wait_idle();
    check(!outcome[tags[0]].dup, "removed top entry hit above the fill level");
    check_stash();

    // Reset with a full stash and lookups in flight. The tick stays 0, so
    // every old entry would still be live.
    configure(MODE_PRP, 1_000_000, 200);
    reset_dut(3);
    wait_init();
    fill_collide(64'h0A1B_2C3D_4E5F_0303, SUBTABLES * WAYS + STASH);
    for (int i = 0; i < 8; i++) begin
      key_t key;
      key = collide[SUBTABLES*WAYS+i];
      void'(lookup(key[63:16], key[15:0], LINK_B, EDGE));
    end
    run(7);
    reset_dut(3);
    wait_init();
    tags = {};
    for (int i = SUBTABLES * WAYS + STASH - 1; i >= 0; i--) begin
      tags.push_back(lookup(collide[i][63:16], collide[i][15:0], LINK_B, EDGE));
    end
    wait_idle();
    foreach (tags[i]) begin
      check(!outcome[tags[i]].dup && (outcome[tags[i]].dest == EDGE), $sformatf(
            "entry from before reset hit (lookup %0d)", i));
    end
    check_stash();

    // Reset again with short ticks. The old head has expired by the end of
    // the init sweep, and the sweep must not pop an empty stash.
    configure(MODE_PRP, 16, 2);
    reset_dut(3);
    wait_init();
    run(200);
    check(stash_used == '0, $sformatf("empty stash holds %0d after sweeps", stash_used));
    keys = {collide[0], collide[SUBTABLES*WAYS], last};
    tags = {};
    foreach (keys[i]) tags.push_back(lookup(keys[i][63:16], keys[i][15:0], LINK_A, EDGE));
    wait_idle();
    foreach (tags[i]) begin
      check(!outcome[tags[i]].dup, "old entry hit after reset with short ticks");
    end
    check_stash();
  endtask

  // HSR hit on an entry in the last tick of its forget time, then an insert
  // of another key into the same full sets in the first slot of the next
  // tick. The hit entry has expired for the insert, which takes its way.
  task automatic test_hit_at_forget();
    localparam int TICKS = 64;
    localparam int FORGET = 4;
    key_t   first;
    key_t   fresh;
    longint start;
    longint edge_cycle;
    int     tag_hit;
    int     tag_insert;
    configure(MODE_HSR, TICKS, FORGET);
    reset_dut(3);
    wait_init();
    find_colliding(64'h0A1B_2C3D_4E5F_0404, SUBTABLES * WAYS + 1);
    first   = collide[0];
    fresh   = collide[SUBTABLES*WAYS];

    tag_hit = lookup(first[63:16], first[15:0], LINK_A, ask(LINK_A));
    wait_idle();
    start = outcome[tag_hit].tick;
    while (tb_tick < start + 1) step();
    for (int i = 1; i < SUBTABLES * WAYS; i++) begin
      void'(lookup(collide[i][63:16], collide[i][15:0], LINK_A, ask(LINK_A)));
    end
    wait_idle();
    check(model_stash_live(tb_tick) == 0, "forget case: sets not filled");

    while (tb_tick < start + FORGET) step();
    edge_cycle = cycle + TICKS;
    tag_hit = lookup_from(first[63:16], first[15:0], LINK_B, edge_cycle - 2);
    tag_insert = lookup(fresh[63:16], fresh[15:0], LINK_A, ask(LINK_A));
    wait_idle();
    check(outcome[tag_insert].accepted - outcome[tag_hit].accepted == 2,
          "forget case: not one slot");
    check(outcome[tag_hit].tick == start + FORGET && outcome[tag_insert].tick == start + FORGET + 1,
          $sformatf(
          "forget case: ticks %0d and %0d from %0d",
          outcome[tag_hit].tick,
          outcome[tag_insert].tick,
          start
          ));
    check(outcome[tag_hit].dup, "forget case: entry not hit in its last tick");
    check(!model[fresh].in_stash, "forget case: model used the stash");
    check_stash();
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    trace = $test$plusargs("trace");
    rng_state = rng_state ^ longint'(seed) * 64'hBF58_476D_1CE4_E5B9;
    repeat (4) void'(rand32());
    $display("tb_ddt: seed %0d", seed);

    watch_enable = 0;
    watch_sa = '0;
    watch_seq = '0;
    lkp_sa = '0;
    lkp_seq = '0;
    lkp_link = 0;
    lkp_mode = MODE_PRP;
    lkp_dest = '0;
    own_sa = '0;
    own_seq = '0;
    configure(MODE_PRP, 16, 20);
    reset_dut(5);
    wait_init();

    test_two_copies(MODE_PRP);
    test_two_copies(MODE_HSR);
    test_wrap();
    test_expiry(MODE_PRP);
    test_expiry(MODE_HSR);
    test_drop(MODE_PRP);
    test_drop(MODE_HSR);
    test_circulating();
    test_own();
    test_lockstep();
    test_sweep_race();
    test_random(MODE_PRP, 400);
    test_random(MODE_HSR, 400);
    test_reset();

    reset_dut(3);
    wait_init();
    test_stash();
    reset_dut(3);
    wait_init();
    test_occupancy();
    test_removal_refill();
    test_stash_drop_hit();
    test_stash_fill_level();
    test_hit_at_forget();

    mode_between = 1;
    reset_dut(3);
    wait_init();
    test_mode_mix();
    test_sweep_insert(40000);
    test_row_race();
    test_reset_stages();
    for (int variant = 0; variant < 3; variant++) test_copies_one_row(variant);
    for (int lead = -3; lead <= 12; lead++) begin
      test_stash_sweep(lead, MODE_PRP);
      test_stash_sweep(lead, MODE_HSR);
    end
    check(stash_mixed > 0, "no stash run both evicted and dropped expired heads");

    check(sweep_meets > 0, "no sweep met a lookup write in flight");
    $display("tb_ddt: sweep met an in-flight lookup write %0d times", sweep_meets);
    $display("tb_ddt: %0d passed, %0d failed", passed, failed);
    if (failed > 0) $fatal(1, "tb_ddt: failures");
    $finish;
  end

endmodule
