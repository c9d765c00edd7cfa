// Buffer manager unit testbench, with its own reference model
module tb_buf;
  import kf_tm_pkg::*;

  localparam int BANK_CELLS = NUM_CELLS / NUM_BANKS;
  localparam int MAX_FRAMES = 1 << 16;
  localparam int CYCLE_LIMIT = 1_500_000;
  localparam int ACCT_W = $bits(frame_acct_t);
  localparam int META_W = $bits(meta_t);
  // A request shown in cycle t with nothing in its way sees its ready in t + 2
  localparam int READY_LAT = 2;
  // Answers after the ready: the word read passes one more flop than a table
  localparam int WORD_RSP_LAT = 3;
  localparam int TABLE_RSP_LAT = 2;
  // Lossless words a bank holds back from its RAM, and the one on its way in
  localparam int HOLD_WORDS = 8;
  // Word requests of either bank
  localparam int ANY_BANK = -1;

  // Frame states
  localparam int FR_NONE = 0;
  localparam int FR_BUILD = 1;
  localparam int FR_PIPE = 2;
  localparam int FR_QUEUED = 3;
  localparam int FR_PENDING = 4;
  localparam int FR_CREDITED = 5;
  localparam int FR_GONE = 6;

  // Cell states
  localparam int C_FRESH = 0;
  localparam int C_FREE = 1;
  localparam int C_PEND = 2;
  localparam int C_HELD = 3;

  // Egress agent states
  localparam int EA_IDLE = 0;
  localparam int EA_META = 1;
  localparam int EA_META_WAIT = 2;
  localparam int EA_WORDS = 3;
  localparam int EA_RELEASE = 4;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // Stimulus
  logic                        alloc_valid = 1'b0;
  alloc_t                      alloc = '0;
  logic        [NUM_PORTS-1:0] wr_valid = '0;
  wr_req_t     [NUM_PORTS-1:0] wr_req = '0;
  logic                        meta_wr_valid = 1'b0;
  cell_t                       meta_wr_cell = '0;
  meta_t                       meta_wr = '0;
  logic                        fin_valid = 1'b0;
  cell_t                       fin_cell = '0;
  rc_entry_t                   fin_entry = '0;
  logic        [NUM_PORTS-1:0] meta_rd_valid = '0;
  cell_t       [NUM_PORTS-1:0] meta_rd_cell = '0;
  logic        [NUM_PORTS-1:0] meta_rd_lossless = '0;
  logic        [NUM_PORTS-1:0] link_rd_valid = '0;
  cell_t       [NUM_PORTS-1:0] link_rd_cell = '0;
  logic        [NUM_PORTS-1:0] link_rd_lossless = '0;
  logic        [NUM_PORTS-1:0] rd_valid = '0;
  rd_req_t     [NUM_PORTS-1:0] rd_req = '0;
  logic        [NUM_PORTS-1:0] rd_urgent = '0;
  logic        [NUM_PORTS-1:0] rel_valid = '0;
  cell_t       [NUM_PORTS-1:0] rel_cell = '0;
  logic        [NUM_PORTS-1:0] flush_rel_valid = '0;
  cell_t       [NUM_PORTS-1:0] flush_rel_cell = '0;

  // Responses
  logic        [NUM_PORTS-1:0] cell_rsp_valid;
  cell_rsp_t                   cell_rsp;
  logic        [NUM_PORTS-1:0] wr_ready;
  logic                        fin_ready;
  logic        [NUM_PORTS-1:0] meta_rd_ready;
  logic        [NUM_PORTS-1:0] meta_rd_rsp;
  meta_t                       meta_rd_data;
  logic        [NUM_PORTS-1:0] link_rd_ready;
  logic        [NUM_PORTS-1:0] link_rd_rsp;
  cell_t                       link_rd_data;
  logic        [NUM_PORTS-1:0] rd_ready;
  logic        [NUM_PORTS-1:0] rd_rsp;
  logic        [WORD_BITS-1:0] rd_data;
  logic        [NUM_PORTS-1:0] rel_ready;
  logic        [NUM_PORTS-1:0] flush_rel_ready;
  logic                        credit_valid;
  frame_acct_t                 credit;
  logic        [     CELL_W:0] free_cells;

  kf_buf_mgr #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_CELLS(NUM_CELLS)
  ) dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_alloc_valid     (alloc_valid),
      .i_alloc           (alloc),
      .o_cell_rsp_valid  (cell_rsp_valid),
      .o_cell_rsp        (cell_rsp),
      .i_wr_valid        (wr_valid),
      .o_wr_ready        (wr_ready),
      .i_wr_req          (wr_req),
      .o_fin_ready       (fin_ready),
      .i_meta_wr_valid   (meta_wr_valid),
      .i_meta_wr_cell    (meta_wr_cell),
      .i_meta_wr         (meta_wr),
      .i_fin_valid       (fin_valid),
      .i_fin_cell        (fin_cell),
      .i_fin_entry       (fin_entry),
      .i_meta_rd_valid   (meta_rd_valid),
      .o_meta_rd_ready   (meta_rd_ready),
      .i_meta_rd_cell    (meta_rd_cell),
      .i_meta_rd_lossless(meta_rd_lossless),
      .o_meta_rd_rsp     (meta_rd_rsp),
      .o_meta_rd_data    (meta_rd_data),
      .i_link_rd_valid   (link_rd_valid),
      .o_link_rd_ready   (link_rd_ready),
      .i_link_rd_cell    (link_rd_cell),
      .i_link_rd_lossless(link_rd_lossless),
      .o_link_rd_rsp     (link_rd_rsp),
      .o_link_rd_data    (link_rd_data),
      .i_rd_valid        (rd_valid),
      .o_rd_ready        (rd_ready),
      .i_rd_req          (rd_req),
      .i_rd_urgent       (rd_urgent),
      .o_rd_rsp          (rd_rsp),
      .o_rd_data         (rd_data),
      .i_rel_valid       (rel_valid),
      .o_rel_ready       (rel_ready),
      .i_rel_cell        (rel_cell),
      .i_flush_rel_valid (flush_rel_valid),
      .o_flush_rel_ready (flush_rel_ready),
      .i_flush_rel_cell  (flush_rel_cell),
      .o_credit_valid    (credit_valid),
      .o_credit          (credit),
      .o_free_cells      (free_cells)
  );

  // Random numbers, own generator so every simulator gives the same run

  int unsigned rng_state;

  function automatic int unsigned rnd();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 17);
    rng_state = rng_state ^ (rng_state << 5);
    return rng_state;
  endfunction

  function automatic int rnd_range(input int lo, input int hi);
    return lo + int'(rnd() % unsigned'(hi - lo + 1));
  endfunction

  function automatic bit chance(input int pct);
    return int'(rnd() % 100) < pct;
  endfunction

  function automatic logic [WORD_BITS-1:0] rnd_word();
    logic [WORD_BITS-1:0] word;
    for (int i = 0; i < WORD_BITS / 32; i++) begin
      word[32*i+:32] = rnd();
    end
    return word;
  endfunction

  function automatic meta_t rnd_meta();
    return meta_t'(META_W'({rnd(), rnd()}));
  endfunction

  // Results

  int cyc = 0;
  int errors = 0;
  int tests_passed = 0;
  int tests_failed = 0;
  int test_errors_at_start;
  string test_name;

  function automatic void fail(input string msg);
    errors++;
    if (errors <= 30) begin
      $display("tb_buf: ERROR cycle %0d [%s] %s", cyc, test_name, msg);
    end
  endfunction

  function automatic void check(input bit cond, input string msg);
    if (!cond) begin
      fail(msg);
    end
  endfunction

  task automatic start_test(input string name);
    test_name = name;
    test_errors_at_start = errors;
  endtask

  task automatic end_test();
    if (errors == test_errors_at_start) begin
      tests_passed++;
      $display("tb_buf: PASS %s (cycle %0d)", test_name, cyc);
    end else begin
      tests_failed++;
      $display("tb_buf: FAIL %s, %0d errors", test_name, errors - test_errors_at_start);
    end
  endtask

  // Reference model

  int cstate[NUM_CELLS];
  int cowner[NUM_CELLS];
  int fresh_next[NUM_BANKS];
  int cert_cnt[NUM_BANKS];
  int pend_cnt[NUM_BANKS];
  logic [WORD_BITS-1:0] mem[NUM_CELLS*WORDS_PER_CELL];
  cell_t link_m[NUM_CELLS];
  meta_t meta_m[NUM_CELLS];
  int head_frame[NUM_CELLS];
  int adm_used;
  int reuse_allocs;
  int credits_seen;
  int live_frames;

  int next_frame_id = 1;
  int fr_state[MAX_FRAMES];
  int fr_src[MAX_FRAMES];
  int fr_plan[MAX_FRAMES];
  int fr_ncells[MAX_FRAMES];
  cell_t fr_cells[MAX_FRAMES][MAX_FRAME_CELLS];
  int fr_words_last[MAX_FRAMES];
  bit fr_lossless[MAX_FRAMES];
  bit fr_dropped[MAX_FRAMES];
  int fr_left[MAX_FRAMES];
  meta_t fr_meta[MAX_FRAMES];

  function automatic int new_frame(input int src);
    int id;
    id = next_frame_id;
    next_frame_id++;
    if (next_frame_id >= MAX_FRAMES) begin
      $fatal(1, "tb_buf: frame ids exhausted");
    end
    fr_state[id] = FR_BUILD;
    fr_src[id] = src;
    fr_plan[id] = 1;
    fr_ncells[id] = 0;
    fr_words_last[id] = WORDS_PER_CELL;
    fr_lossless[id] = 1'b0;
    fr_dropped[id] = 1'b0;
    fr_left[id] = 0;
    fr_meta[id] = rnd_meta();
    return id;
  endfunction

  function automatic int frame_words(input int id);
    return (fr_ncells[id] - 1) * WORDS_PER_CELL + fr_words_last[id];
  endfunction

  function automatic void model_reset();
    for (int c = 0; c < NUM_CELLS; c++) begin
      cstate[c] = C_FRESH;
      cowner[c] = 0;
      head_frame[c] = 0;
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      fresh_next[b] = 0;
      cert_cnt[b]   = 0;
      pend_cnt[b]   = 0;
    end
    for (int id = 1; id < next_frame_id; id++) begin
      if (fr_state[id] != FR_CREDITED) begin
        fr_state[id] = FR_GONE;
      end
    end
    adm_used = 0;
    live_frames = 0;
  endfunction

  // An allocation answer for a port that wanted bank `wanted`
  function automatic void model_alloc(input int port, input bit wanted, input cell_t cell_id,
                                      input int id);
    int b;
    b = int'(cell_id[0]);
    if (32'(cell_id) >= NUM_CELLS) begin
      fail($sformatf("port %0d got cell %0d out of range", port, cell_id));
      return;
    end
    if (((fresh_next[wanted] < BANK_CELLS) || (cert_cnt[wanted] > 0)) && (b != int'(wanted))) begin
      fail($sformatf("port %0d wanted bank %0d with free cells, got cell %0d", port, wanted, cell_id
           ));
    end
    if ((fresh_next[wanted] == BANK_CELLS) && (cert_cnt[wanted] == 0) &&
        (pend_cnt[wanted] == 0) && (b == int'(wanted))) begin
      fail($sformatf("port %0d got cell %0d from a bank with no free cell", port, cell_id));
    end
    if (fresh_next[b] < BANK_CELLS) begin
      check(32'(cell_id) == 32'(2 * fresh_next[b] + b), $sformatf(
            "never-used cell order: got %0d, expected %0d", cell_id, 2 * fresh_next[b] + b));
      check(cstate[cell_id] == C_FRESH, $sformatf("cell %0d handed out twice", cell_id));
      fresh_next[b]++;
    end else begin
      reuse_allocs++;
      if (cstate[cell_id] == C_FREE) begin
        cert_cnt[b]--;
      end else if (cstate[cell_id] == C_PEND) begin
        pend_cnt[b]--;
      end else begin
        fail($sformatf("cell %0d handed out while not free (state %0d)", cell_id, cstate[cell_id]));
      end
    end
    cstate[cell_id] = C_HELD;
    cowner[cell_id] = id;
    if (fr_ncells[id] < MAX_FRAME_CELLS) begin
      fr_cells[id][fr_ncells[id]] = cell_id;
      fr_ncells[id]++;
    end else begin
      fail("frame longer than the largest frame");
    end
  endfunction

  // The count of a frame reached zero, or it was finished with none
  function automatic void model_to_pending(input int id);
    fr_state[id] = FR_PENDING;
    for (int k = 0; k < fr_ncells[id]; k++) begin
      if ((cstate[fr_cells[id][k]] == C_HELD) && (cowner[fr_cells[id][k]] == id)) begin
        cstate[fr_cells[id][k]] = C_PEND;
        pend_cnt[fr_cells[id][k][0]]++;
      end else begin
        fail($sformatf("frame %0d cell %0d not held by it", id, fr_cells[id][k]));
      end
    end
  endfunction

  function automatic void model_release(input int port, input cell_t head);
    int id;
    id = head_frame[head];
    if ((id == 0) || (fr_state[id] != FR_QUEUED) || (fr_left[id] <= 0)) begin
      fail($sformatf("port %0d released head %0d that holds no count", port, head));
      return;
    end
    fr_left[id]--;
    if (fr_left[id] == 0) begin
      model_to_pending(id);
    end
  endfunction

  function automatic void model_credit(input frame_acct_t acct);
    int id;
    id = int'({{(32 - ACCT_W) {1'b0}}, acct});
    if ((id <= 0) || (id >= next_frame_id) || (fr_state[id] != FR_PENDING)) begin
      fail($sformatf("credit with acct %0h matches no frame waiting for one", acct));
      return;
    end
    fr_state[id] = FR_CREDITED;
    credits_seen++;
    live_frames--;
    adm_used -= fr_ncells[id];
    for (int k = 0; k < fr_ncells[id]; k++) begin
      if ((cstate[fr_cells[id][k]] == C_PEND) && (cowner[fr_cells[id][k]] == id)) begin
        cstate[fr_cells[id][k]] = C_FREE;
        pend_cnt[fr_cells[id][k][0]]--;
        cert_cnt[fr_cells[id][k][0]]++;
      end
    end
  endfunction

  // Agents

  // Knobs
  bit agents_on = 1'b0;
  bit ing_start = 1'b0;
  int start_pct = 20;
  int max_cells = 12;
  int lossless_pct = 20;
  int wr_pct = 70;
  int alloc_pct = 80;
  int refuse_pct = 3;
  int zero_pct = 5;
  int mcast_pct = 30;
  int fill_budget = -1;
  int pipe_pct = 80;
  bit egr_on[NUM_PORTS];
  int req_pct = 70;
  int flush_pct = 10;
  int max_out = 4;
  int urgent_pct = 0;

  // Ingress ports
  int ia_state[NUM_PORTS];
  int ia_frame[NUM_PORTS];
  bit ia_want[NUM_PORTS];
  bit ia_pend[NUM_PORTS];
  bit ia_bank[NUM_PORTS];
  bit ia_first[NUM_PORTS];
  cell_t ia_prev[NUM_PORTS];
  int ia_wq[NUM_PORTS][$];

  // Allocation answer due next cycle
  bit pa_valid = 1'b0;
  bit pa_agent;
  int pa_port;
  pool_t pa_pool;
  bit pa_bank;
  bit pa_first;
  cell_t pa_prev;
  int pa_frame;
  bit last_alloc_ok;
  cell_t last_alloc_cell;

  // Frame pipeline
  int desc_q[$];
  int pipe_id[$];
  int pipe_due[$];
  port_mask_t fr_dest[MAX_FRAMES];

  // Egress ports
  int ea_q[NUM_PORTS][$];
  int ea_state[NUM_PORTS];
  int ea_frame[NUM_PORTS];
  bit ea_flush[NUM_PORTS];
  int ea_word[NUM_PORTS];
  int ea_links[NUM_PORTS];
  int ea_known[NUM_PORTS];
  int ea_out[NUM_PORTS];
  cell_t ea_cells[NUM_PORTS][MAX_FRAME_CELLS];

  // Expected responses, in request order per port
  logic [WORD_BITS-1:0] exp_rd[NUM_PORTS][$];
  meta_t exp_meta[NUM_PORTS][$];
  cell_t exp_link[NUM_PORTS][$];

  // Transfers taken at the coming edge
  logic [NUM_PORTS-1:0] acc_wr = '0;
  logic [NUM_PORTS-1:0] acc_rd = '0;
  logic [NUM_PORTS-1:0] acc_meta = '0;
  logic [NUM_PORTS-1:0] acc_link = '0;
  logic [NUM_PORTS-1:0] acc_rel = '0;
  logic [NUM_PORTS-1:0] acc_flush = '0;
  int rel_stalls;
  int flush_stalls;
  int fin_stalls;
  // Banks that the writes taken in the cycle before surely use now
  logic [NUM_BANKS-1:0] last_write_banks = '0;

  function automatic void agents_reset();
    for (int p = 0; p < NUM_PORTS; p++) begin
      ia_state[p] = 0;
      ia_want[p]  = 1'b0;
      ia_pend[p]  = 1'b0;
      ia_bank[p]  = p[0];
      ia_first[p] = 1'b1;
      ia_prev[p]  = '0;
      ia_wq[p].delete();
      ea_q[p].delete();
      ea_state[p] = EA_IDLE;
      ea_out[p]   = 0;
      exp_rd[p].delete();
      exp_meta[p].delete();
      exp_link[p].delete();
    end
    desc_q.delete();
    pipe_id.delete();
    pipe_due.delete();
    pa_valid = 1'b0;
  endfunction

  function automatic bit quiet();
    if ((desc_q.size() != 0) || (pipe_id.size() != 0) || pa_valid || (live_frames != 0)) begin
      return 1'b0;
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      if ((ia_state[p] != 0) || (ea_state[p] != EA_IDLE) || (ea_q[p].size() != 0) ||
          (exp_rd[p].size() != 0) || (exp_meta[p].size() != 0) || (exp_link[p].size() != 0)) begin
        return 1'b0;
      end
    end
    return (wr_valid == '0) && (rd_valid == '0) && (meta_rd_valid == '0) &&
        (link_rd_valid == '0) && (rel_valid == '0) && (flush_rel_valid == '0);
  endfunction

  function automatic void drive_fin(input int id, input int count);
    cell_t head;
    head = fr_cells[id][0];
    fin_valid = 1'b1;
    fin_cell = head;
    fin_entry = '0;
    fin_entry.cells = cells_t'(fr_ncells[id]);
    fin_entry.count = PORT_W'(count);
    fin_entry.acct = frame_acct_t'(ACCT_W'(id));
    if (count > 0) begin
      meta_wr_valid = 1'b1;
      meta_wr_cell = head;
      meta_wr = fr_meta[id];
      meta_m[head] = fr_meta[id];
      head_frame[head] = id;
      fr_state[id] = FR_QUEUED;
      fr_left[id] = count;
    end else begin
      model_to_pending(id);
    end
  endfunction

  function automatic void drive_alloc(input int port, input pool_t pool, input bit bank,
                                      input bit first, input cell_t prev, input int id,
                                      input bit agent);
    alloc_valid = 1'b1;
    alloc.port = port_t'(port);
    alloc.pool = pool;
    alloc.bank = bank;
    alloc.first = first;
    alloc.prev = prev;
    pa_valid = 1'b1;
    pa_agent = agent;
    pa_port = port;
    pa_pool = pool;
    pa_bank = bank;
    pa_first = first;
    pa_prev = prev;
    pa_frame = id;
    if (pool != POOL_NONE) begin
      adm_used++;
    end
  endfunction

  // Admission: one grant per cycle among the ports asking
  function automatic void admission_step();
    int cand[$];
    int p;
    pool_t pool;
    for (int q = 0; q < NUM_PORTS; q++) begin
      if (ia_want[q] && !ia_pend[q]) begin
        cand.push_back(q);
      end
    end
    if ((cand.size() == 0) || !chance(alloc_pct)) begin
      return;
    end
    p = cand[rnd_range(0, cand.size()-1)];
    if ((adm_used >= NUM_CELLS) || chance(refuse_pct)) begin
      pool = POOL_NONE;
    end else begin
      pool = pool_t'(rnd_range(0, 2));
    end
    drive_alloc(p, pool, ia_bank[p], ia_first[p], ia_prev[p], ia_frame[p], 1'b1);
    ia_want[p] = 1'b0;
    ia_pend[p] = 1'b1;
  endfunction

  function automatic port_mask_t pick_dest(input int src);
    port_mask_t mask;
    int n;
    mask = '0;
    if (chance(mcast_pct)) begin
      n = rnd_range(2, NUM_PORTS - 1);
    end else begin
      n = 1;
    end
    while ($countones(
        mask
    ) < n) begin
      mask[rnd_range(0, NUM_PORTS-1)] = 1'b1;
      mask[src] = 1'b0;
    end
    return mask;
  endfunction

  function automatic void ingress_step();
    int id;
    int plan;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (ia_state[p] == 0) begin
        if (ing_start && chance(start_pct) && (fill_budget != 0)) begin
          id   = new_frame(p);
          plan = rnd_range(1, max_cells);
          if ((fill_budget > 0) && (plan > fill_budget)) begin
            plan = fill_budget;
          end
          if (fill_budget > 0) begin
            fill_budget -= plan;
          end
          fr_plan[id] = plan;
          fr_words_last[id] = rnd_range(1, WORDS_PER_CELL);
          fr_lossless[id] = chance(lossless_pct);
          ia_frame[p] = id;
          ia_state[p] = 1;
          ia_want[p] = 1'b1;
          ia_first[p] = 1'b1;
          live_frames++;
        end
      end else begin
        id = ia_frame[p];
        if (!wr_valid[p] && (ia_wq[p].size() != 0) && chance(wr_pct)) begin
          wr_valid[p] = 1'b1;
          wr_req[p].cell_id = cell_t'(ia_wq[p][0] / WORDS_PER_CELL);
          wr_req[p].word = WORD_IDX_W'(ia_wq[p][0] % WORDS_PER_CELL);
          wr_req[p].lossless = fr_lossless[id];
          wr_req[p].data = rnd_word();
        end
        if (!ia_want[p] && !ia_pend[p] && (ia_wq[p].size() == 0) && !wr_valid[p]) begin
          ia_state[p] = 0;
          if (fr_ncells[id] == 0) begin
            fr_state[id] = FR_GONE;
            live_frames--;
          end else begin
            fr_state[id] = FR_PIPE;
            if (fr_dropped[id] || chance(zero_pct)) begin
              fr_dest[id] = '0;
            end else begin
              fr_dest[id] = pick_dest(p);
            end
            desc_q.push_back(id);
          end
        end
      end
    end
  endfunction

  // Frame pipeline: take while fin_ready, finish PIPE_LAT cycles later
  function automatic void pipe_step();
    int id;
    if ((pipe_id.size() != 0) && (pipe_due[0] == cyc)) begin
      id = pipe_id.pop_front();
      void'(pipe_due.pop_front());
      drive_fin(id, $countones(fr_dest[id]));
      for (int d = 0; d < NUM_PORTS; d++) begin
        if (fr_dest[id][d]) begin
          ea_q[d].push_back(id);
        end
      end
    end
    if ((desc_q.size() != 0) && fin_ready && chance(pipe_pct)) begin
      pipe_id.push_back(desc_q.pop_front());
      pipe_due.push_back(cyc + PIPE_LAT);
    end
  endfunction

  function automatic void egress_step();
    int id;
    int words;
    for (int d = 0; d < NUM_PORTS; d++) begin
      if (!egr_on[d]) begin
        continue;
      end
      id = ea_frame[d];
      case (ea_state[d])
        EA_IDLE: begin
          if ((ea_q[d].size() != 0) && chance(req_pct)) begin
            ea_frame[d] = ea_q[d].pop_front();
            ea_flush[d] = chance(flush_pct);
            ea_state[d] = EA_META;
          end
        end
        EA_META: begin
          if (!meta_rd_valid[d] && chance(req_pct)) begin
            meta_rd_valid[d] = 1'b1;
            meta_rd_cell[d] = fr_cells[id][0];
            meta_rd_lossless[d] = fr_lossless[id];
          end
        end
        EA_WORDS: begin
          words = frame_words(id);
          if (!link_rd_valid[d] && (ea_links[d] < fr_ncells[id] - 1) &&
              (ea_links[d] < ea_known[d]) && chance(
                  req_pct
              )) begin
            link_rd_valid[d] = 1'b1;
            link_rd_cell[d] = ea_cells[d][ea_links[d]];
            link_rd_lossless[d] = fr_lossless[id];
          end
          if (!rd_valid[d] && (ea_word[d] < words) &&
              ((ea_word[d] / WORDS_PER_CELL) < ea_known[d]) && (ea_out[d] < max_out) &&
              chance(
                  req_pct
              )) begin
            rd_valid[d] = 1'b1;
            rd_req[d].cell_id = ea_cells[d][ea_word[d]/WORDS_PER_CELL];
            rd_req[d].word = WORD_IDX_W'(ea_word[d] % WORDS_PER_CELL);
            rd_req[d].lossless = fr_lossless[id];
          end else if (rd_valid[d] && !rd_urgent[d] && chance(urgent_pct)) begin
            // A waiting read may turn urgent, and stays so until its ready
            rd_urgent[d] = 1'b1;
          end
          if ((ea_word[d] == words) && (ea_out[d] == 0) && !rd_valid[d]) begin
            ea_state[d] = EA_RELEASE;
          end
        end
        // A flushed frame is released on the flush channel
        EA_RELEASE: begin
          if (ea_flush[d]) begin
            if (!flush_rel_valid[d] && chance(req_pct)) begin
              flush_rel_valid[d] = 1'b1;
              flush_rel_cell[d]  = fr_cells[id][0];
            end
          end else if (!rel_valid[d] && chance(req_pct)) begin
            rel_valid[d] = 1'b1;
            rel_cell[d]  = fr_cells[id][0];
          end
        end
        default: ;
      endcase
    end
  endfunction

  // Responses

  function automatic void observe();
    int id;
    // Allocation, exactly one cycle after the grant
    if (pa_valid) begin
      check(cell_rsp_valid == (NUM_PORTS'(1) << pa_port), $sformatf(
            "allocation answer %b, expected port %0d", cell_rsp_valid, pa_port));
      check(cell_rsp.ok == (pa_pool != POOL_NONE), "allocation ok bit");
      check(cell_rsp.pool == pa_pool, "allocation pool");
      last_alloc_ok   = cell_rsp.ok;
      last_alloc_cell = cell_rsp.cell_id;
      if (cell_rsp.ok) begin
        model_alloc(pa_port, pa_bank, cell_rsp.cell_id, pa_frame);
        if (!pa_first) begin
          link_m[pa_prev] = cell_rsp.cell_id;
        end
      end
      if (pa_agent) begin
        id = pa_frame;
        ia_pend[pa_port] = 1'b0;
        if (cell_rsp.ok) begin
          ia_prev[pa_port]  = cell_rsp.cell_id;
          ia_bank[pa_port]  = !cell_rsp.cell_id[0];
          ia_first[pa_port] = 1'b0;
          for (
              int w = 0;
              w < ((fr_ncells[id] == fr_plan[id]) ? fr_words_last[id] : WORDS_PER_CELL);
              w++
          ) begin
            ia_wq[pa_port].push_back(int'(cell_rsp.cell_id) * WORDS_PER_CELL + w);
          end
          ia_want[pa_port] = (fr_ncells[id] < fr_plan[id]);
        end else begin
          fr_dropped[id] = 1'b1;
          fr_words_last[id] = WORDS_PER_CELL;
        end
      end
      pa_valid = 1'b0;
    end else begin
      check(cell_rsp_valid == '0, "allocation answer without a grant");
    end

    for (int p = 0; p < NUM_PORTS; p++) begin
      if (rd_rsp[p]) begin
        if (exp_rd[p].size() == 0) begin
          fail($sformatf("word response on port %0d with none asked", p));
        end else begin
          check(rd_data == exp_rd[p].pop_front(), $sformatf("word data on port %0d", p));
          if (agents_on && (ea_state[p] == EA_WORDS)) begin
            ea_out[p]--;
          end
        end
      end
      if (meta_rd_rsp[p]) begin
        if (exp_meta[p].size() == 0) begin
          fail($sformatf("metadata response on port %0d with none asked", p));
        end else begin
          check(meta_rd_data == exp_meta[p].pop_front(), $sformatf("metadata on port %0d", p));
          if (agents_on && (ea_state[p] == EA_META_WAIT)) begin
            id = ea_frame[p];
            ea_state[p] = ea_flush[p] ? EA_RELEASE : EA_WORDS;
            ea_word[p] = 0;
            ea_links[p] = 0;
            ea_known[p] = 1;
            ea_out[p] = 0;
            ea_cells[p][0] = fr_cells[id][0];
          end
        end
      end
      if (link_rd_rsp[p]) begin
        if (exp_link[p].size() == 0) begin
          fail($sformatf("link response on port %0d with none asked", p));
        end else begin
          cell_t asked;
          asked = exp_link[p].pop_front();
          check(link_rd_data == link_m[asked], $sformatf(
                "link of cell %0d on port %0d: %0d, expected %0d",
                asked,
                p,
                link_rd_data,
                link_m[asked]
                ));
          if (agents_on && (ea_state[p] == EA_WORDS)) begin
            id = ea_frame[p];
            check(link_rd_data == fr_cells[id][ea_known[p]], "chain differs from allocations");
            ea_cells[p][ea_known[p]] = link_rd_data;
            ea_known[p]++;
          end
        end
      end
    end

    if (credit_valid) begin
      model_credit(credit);
    end
  endfunction

  function automatic void check_free_count();
    int lower;
    int upper;
    lower = cert_cnt[0] + cert_cnt[1] + 2 * BANK_CELLS - fresh_next[0] - fresh_next[1];
    upper = lower + pend_cnt[0] + pend_cnt[1];
    if ((32'(free_cells) < lower) || (32'(free_cells) > upper)) begin
      fail($sformatf("free cells %0d outside %0d..%0d", free_cells, lower, upper));
    end
  endfunction

  // Transfers that the coming edge takes. A word read uses its bank in the
  // cycle of its ready and a write in the cycle after, unless the write went
  // to the bank's holding buffer. Reads see the words of writes with an
  // earlier ready only. Up to two writes are taken in one cycle, one for each
  // bank, or two for one bank while the other takes none, one of them lossless.
  // Only a lossless write can be held, so a bank surely takes the write of
  // the next cycle when it took a best-effort write or two writes.
  function automatic void handshake();
    int read_word;
    int read_bank;
    int bank_writes[NUM_BANKS];
    logic [NUM_BANKS-1:0] bank_lossless;
    logic [NUM_BANKS-1:0] write_banks;
    int addr;
    int bank;
    check((wr_ready & ~wr_valid) == '0, "write ready without valid");
    check((rd_ready & ~rd_valid) == '0, "read ready without valid");
    check((rel_ready & ~rel_valid) == '0, "release ready without valid");
    check((flush_rel_ready & ~flush_rel_valid) == '0, "flushed release ready without valid");
    check($countones({rel_valid & rel_ready, flush_rel_valid & flush_rel_ready}) <= 1,
          "two releases taken in one cycle");
    read_word = -1;
    read_bank = -1;
    write_banks = '0;
    bank_lossless = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      bank_writes[b] = 0;
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (rd_valid[p] && rd_ready[p]) begin
        acc_rd[p] = 1'b1;
        addr = int'(rd_req[p].cell_id) * WORDS_PER_CELL + int'(rd_req[p].word);
        if (read_word < 0) begin
          read_word = addr;
          read_bank = word_bank(rd_req[p].cell_id, int'(rd_req[p].word));
        end
        check(addr == read_word, "two words read in one cycle");
        exp_rd[p].push_back(mem[addr]);
        if (agents_on && (ea_state[p] == EA_WORDS)) begin
          ea_word[p]++;
          ea_out[p]++;
        end
      end
    end
    check(!((read_bank >= 0) && last_write_banks[read_bank]), $sformatf(
          "read and write in bank %0d in one bank cycle", read_bank));
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (wr_valid[p] && wr_ready[p]) begin
        acc_wr[p] = 1'b1;
        bank = word_bank(wr_req[p].cell_id, int'(wr_req[p].word));
        bank_writes[bank]++;
        if (wr_req[p].lossless) begin
          bank_lossless[bank] = 1'b1;
        end else begin
          write_banks[bank] = 1'b1;
        end
        mem[int'(wr_req[p].cell_id)*WORDS_PER_CELL+int'(wr_req[p].word)] = wr_req[p].data;
        if (agents_on && (ia_state[p] == 1)) begin
          void'(ia_wq[p].pop_front());
        end
      end
    end
    check(bank_writes[0] + bank_writes[1] <= NUM_BANKS, "more than two writes taken in one cycle");
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (bank_writes[b] == 2) begin
        check(bank_lossless[b] && (bank_writes[1-b] == 0), $sformatf(
              "two writes for bank %0d taken in one cycle beside a write of the other", b));
        write_banks[b] = 1'b1;
      end
    end
    last_write_banks = write_banks;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (meta_rd_valid[p] && meta_rd_ready[p]) begin
        acc_meta[p] = 1'b1;
        exp_meta[p].push_back(meta_m[meta_rd_cell[p]]);
        if (agents_on && (ea_state[p] == EA_META)) begin
          ea_state[p] = EA_META_WAIT;
        end
      end
      if (link_rd_valid[p] && link_rd_ready[p]) begin
        acc_link[p] = 1'b1;
        exp_link[p].push_back(link_rd_cell[p]);
        if (agents_on && (ea_state[p] == EA_WORDS)) begin
          ea_links[p]++;
        end
      end
      if (rel_valid[p] && rel_ready[p]) begin
        acc_rel[p] = 1'b1;
        model_release(p, rel_cell[p]);
        if (agents_on && (ea_state[p] == EA_RELEASE)) begin
          ea_state[p] = EA_IDLE;
        end
      end
      if (flush_rel_valid[p] && flush_rel_ready[p]) begin
        acc_flush[p] = 1'b1;
        model_release(p, flush_rel_cell[p]);
        if (agents_on && (ea_state[p] == EA_RELEASE)) begin
          ea_state[p] = EA_IDLE;
        end
      end
    end
    if ((rel_valid != '0) && (rel_ready == '0)) begin
      rel_stalls++;
    end
    if ((flush_rel_valid != '0) && (flush_rel_ready == '0)) begin
      flush_stalls++;
    end
  endfunction

  // Cycle framing

  // One process runs the model and the agents at every falling edge, so their
  // code is elaborated once. Inputs change at the falling edge and readies are
  // sampled one time unit later. Tests hook in between the two events.
  event ev_drive;
  event ev_done;

  always begin
    @(negedge clk);
    cyc++;
    if (cyc > CYCLE_LIMIT) begin
      $display("tb_buf: %0d passed, %0d failed", tests_passed, tests_failed + 1);
      $fatal(1, "tb_buf: cycle watchdog fired in %s", test_name);
    end
    wr_valid &= ~acc_wr;
    rd_valid &= ~acc_rd;
    rd_urgent &= ~acc_rd;
    meta_rd_valid &= ~acc_meta;
    link_rd_valid &= ~acc_link;
    rel_valid &= ~acc_rel;
    flush_rel_valid &= ~acc_flush;
    acc_wr = '0;
    acc_rd = '0;
    acc_meta = '0;
    acc_link = '0;
    acc_rel = '0;
    acc_flush = '0;
    alloc_valid = 1'b0;
    fin_valid = 1'b0;
    meta_wr_valid = 1'b0;
    if (rst_n) begin
      if (!fin_ready) begin
        fin_stalls++;
      end
      observe();
      check_free_count();
      if (agents_on) begin
        admission_step();
        ingress_step();
        pipe_step();
        egress_step();
      end
    end
    ->ev_drive;
    #1;
    if (rst_n) begin
      handshake();
    end else begin
      last_write_banks = '0;
    end
    ->ev_done;
  end

  // Drives set between these two calls are seen at the next rising edge
  task automatic begin_cycle();
    @(ev_drive);
  endtask

  task automatic end_cycle();
    @(ev_done);
  endtask

  task automatic idle(input int n);
    for (int i = 0; i < n; i++) begin
      begin_cycle();
      end_cycle();
    end
  endtask

  task automatic wait_quiet(input int limit);
    int n;
    n = 0;
    while (!quiet()) begin
      begin_cycle();
      end_cycle();
      n++;
      if (n > limit) begin
        fail("traffic did not drain");
        $display("tb_buf: %0d passed, %0d failed", tests_passed, tests_failed + 1);
        $fatal(1, "tb_buf: drain watchdog fired in %s", test_name);
      end
    end
    idle(8);
  endtask

  task automatic check_empty();
    check(32'(free_cells) == NUM_CELLS, $sformatf("free cells %0d after drain", free_cells));
    check(live_frames == 0, "frames left uncredited");
    check(cert_cnt[0] + cert_cnt[1] + 2 * BANK_CELLS - fresh_next[0] - fresh_next[1] == NUM_CELLS,
          "model lost cells");
  endtask

  task automatic do_reset(input int n);
    begin_cycle();
    rst_n = 1'b0;
    wr_valid = '0;
    rd_valid = '0;
    meta_rd_valid = '0;
    link_rd_valid = '0;
    rel_valid = '0;
    flush_rel_valid = '0;
    end_cycle();
    for (int i = 1; i < n; i++) begin
      begin_cycle();
      end_cycle();
    end
    model_reset();
    agents_reset();
  endtask

  // Directed helpers, with the agents off

  task automatic direct_alloc(input int port, input bit bank, input bit first, input cell_t prev,
                              input int id, output cell_t cell_id);
    begin_cycle();
    drive_alloc(port, POOL_SHARED, bank, first, prev, id, 1'b0);
    end_cycle();
    begin_cycle();
    end_cycle();
    check(last_alloc_ok, "directed allocation refused");
    cell_id = last_alloc_cell;
  endtask

  task automatic direct_write(input int port, input cell_t cell_id, input int word,
                              input bit lossless);
    int n;
    begin_cycle();
    wr_valid[port] = 1'b1;
    wr_req[port].cell_id = cell_id;
    wr_req[port].word = WORD_IDX_W'(word);
    wr_req[port].lossless = lossless;
    wr_req[port].data = rnd_word();
    end_cycle();
    n = 0;
    while (!acc_wr[port]) begin
      begin_cycle();
      end_cycle();
      n++;
      check(n < 100, "directed write never taken");
      if (n >= 100) break;
    end
  endtask

  task automatic direct_read(input int port, input cell_t cell_id, input int word,
                             input bit lossless);
    int n;
    begin_cycle();
    rd_valid[port] = 1'b1;
    rd_req[port].cell_id = cell_id;
    rd_req[port].word = WORD_IDX_W'(word);
    rd_req[port].lossless = lossless;
    end_cycle();
    n = 0;
    while (!acc_rd[port]) begin
      begin_cycle();
      end_cycle();
      n++;
      check(n < 100, "directed read never taken");
      if (n >= 100) break;
    end
  endtask

  // Build a stored frame: cells, words, then the finish
  task automatic make_frame(input int src, input int ncells, input int count, input bit lossless,
                            input bit bank, input bit finish, output int id);
    cell_t cell_id;
    cell_t prev;
    bit want;
    id = new_frame(src);
    fr_plan[id] = ncells;
    fr_lossless[id] = lossless;
    live_frames++;
    want = bank;
    prev = '0;
    for (int k = 0; k < ncells; k++) begin
      direct_alloc(src, want, k == 0, prev, id, cell_id);
      prev = cell_id;
      want = !cell_id[0];
    end
    for (int k = 0; k < ncells; k++) begin
      for (int w = 0; w < WORDS_PER_CELL; w++) begin
        direct_write(src, fr_cells[id][k], w, lossless);
      end
    end
    if (finish) begin
      begin_cycle();
      while (!fin_ready) begin
        end_cycle();
        begin_cycle();
      end
      fr_state[id] = FR_PIPE;
      drive_fin(id, count);
      end_cycle();
    end
  endtask

  task automatic wait_credit(input int id);
    int n;
    n = 0;
    while (fr_state[id] != FR_CREDITED) begin
      begin_cycle();
      end_cycle();
      n++;
      if (n > 200) begin
        fail($sformatf("no credit for frame %0d", id));
        break;
      end
    end
  endtask

  // Raise again every write of the writers and every read of the readers that
  // is down, each with chance pct. A write goes to a random word of the port's
  // own frame, a read to one of the frame of the port offset places above it
  // among the first span ports, both in one of the frame's first cells and in
  // the given bank.
  task automatic keep_raised(input int ids[NUM_PORTS], input logic [NUM_PORTS-1:0] writers,
                             input logic [NUM_PORTS-1:0] readers, input bit wr_lossless,
                             input int span, input int offset, input int cells, input int pct,
                             input int bank);
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (writers[p] && !wr_valid[p] && ((pct >= 100) || chance(pct))) begin
        wr_valid[p] = 1'b1;
        wr_req[p].cell_id = some_cell(ids[p], cells);
        wr_req[p].word = WORD_IDX_W'(some_word(wr_req[p].cell_id, bank));
        wr_req[p].lossless = wr_lossless;
        wr_req[p].data = rnd_word();
      end
      if (readers[p] && !rd_valid[p] && ((pct >= 100) || chance(pct))) begin
        rd_valid[p] = 1'b1;
        rd_req[p].cell_id = some_cell(ids[(p+offset)%span], cells);
        rd_req[p].word = WORD_IDX_W'(some_word(rd_req[p].cell_id, bank));
        rd_req[p].lossless = 1'b0;
      end
    end
  endtask

  function automatic cell_t some_cell(input int id, input int cells);
    if (cells > 1) begin
      return fr_cells[id][rnd_range(0, cells-1)];
    end
    return fr_cells[id][0];
  endfunction

  // Bank of a word. Cells alternate banks, and so do the words of a cell.
  function automatic int word_bank(input cell_t cell_id, input int word);
    return (int'(cell_id[0]) + word) % NUM_BANKS;
  endfunction

  // Word k of the cell's words in a bank, in word order
  function automatic int bank_word(input cell_t cell_id, input int bank, input int k);
    return NUM_BANKS * (k % (WORDS_PER_CELL / NUM_BANKS)) + (bank + int'(cell_id[0])) % NUM_BANKS;
  endfunction

  // A random word of the cell in a bank, or in either bank
  function automatic int some_word(input cell_t cell_id, input int bank);
    int word;
    word = rnd_range(0, WORDS_PER_CELL - 1);
    if (bank != ANY_BANK) begin
      word = bank_word(cell_id, bank, word);
    end
    return word;
  endfunction

  // Frames of one cell in bank 0, one from each port
  task automatic make_bank0_frames(output int ids[NUM_PORTS], input logic [NUM_PORTS-1:0] lossless);
    for (int p = 0; p < NUM_PORTS; p++) begin
      make_frame(p, 1, 1, lossless[p], 1'b0, 1'b1, ids[p]);
      check(fr_cells[ids[p]][0][0] == 1'b0, "frame not in bank 0");
    end
    idle(2);
  endtask

  // A one-cell frame whose allocation is driven in this cycle
  function automatic int alloc_one_cell_frame(input int port, input pool_t pool, input bit bank);
    int id;
    id = new_frame(port);
    fr_plan[id] = 1;
    live_frames++;
    drive_alloc(port, pool, bank, 1'b1, '0, id, 1'b0);
    return id;
  endfunction

  task automatic finish_now(input int id, input int count);
    begin_cycle();
    fr_state[id] = FR_PIPE;
    drive_fin(id, count);
    end_cycle();
  endtask

  function automatic void check_reset_outputs(input string when);
    check(cell_rsp_valid == '0, {"allocation answer ", when});
    check(rd_rsp == '0 && meta_rd_rsp == '0 && link_rd_rsp == '0, {"read answer ", when});
    check(!credit_valid, {"credit ", when});
    check(32'(free_cells) == NUM_CELLS, {"free cells ", when});
    check(fin_ready, {"finish not ready ", when});
  endfunction

  // Wait up to limit cycles for the raised reads and writes to be taken
  task automatic drain_requests(input int limit);
    for (
        int i = 0; (i < limit) && ((rd_valid & ~acc_rd) != '0 || (wr_valid & ~acc_wr) != '0); i++
    ) begin
      begin_cycle();
      end_cycle();
    end
    idle(6);
  endtask

  // Lossless reads of random words of the own cell in a bank, from every
  // reader that is down
  function automatic void raise_stream_reads(input int ids[NUM_PORTS],
                                             input logic [NUM_PORTS-1:0] readers, input int bank);
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (readers[p] && !rd_valid[p]) begin
        rd_valid[p] = 1'b1;
        rd_req[p].cell_id = fr_cells[ids[p]][0];
        rd_req[p].word = WORD_IDX_W'(some_word(rd_req[p].cell_id, bank));
        rd_req[p].lossless = 1'b1;
      end
    end
  endfunction

  function automatic void check_reads_answered();
    for (int p = 0; p < NUM_PORTS; p++) begin
      check(exp_rd[p].size() == 0, "word reads not answered");
    end
  endfunction

  // Release ids[p] from every port p in ports, all in one cycle, then wait
  // for the credits and check that every cell is free again
  task automatic release_and_drain(input int ids[NUM_PORTS], input logic [NUM_PORTS-1:0] ports);
    begin_cycle();
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (ports[p]) begin
        rel_valid[p] = 1'b1;
        rel_cell[p]  = fr_cells[ids[p]][0];
      end
    end
    end_cycle();
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (ports[p]) begin
        wait_credit(ids[p]);
      end
    end
    idle(4);
    check_empty();
  endtask

  // Agents on for a number of cycles, then drained to an empty buffer
  task automatic run_agents(input int cycles);
    agents_on = 1'b1;
    ing_start = 1'b1;
    idle(cycles);
    ing_start = 1'b0;
    wait_quiet(100_000);
    check_empty();
    agents_on = 1'b0;
  endtask

  // Tests

  task automatic test_first_cycle_after_reset();
    int id;
    start_test("first_cycle_after_reset");
    begin_cycle();
    rst_n = 1'b0;
    end_cycle();
    idle(3);
    // State is back to reset
    begin_cycle();
    check_reset_outputs("in reset");
    model_reset();
    agents_reset();
    // First cycle out of reset: an allocation, a word write and a finish-ready look
    rst_n = 1'b1;
    id = alloc_one_cell_frame(3, POOL_GUAR, 1'b1);
    wr_valid[3] = 1'b1;
    wr_req[3].cell_id = cell_t'(1);
    wr_req[3].word = '0;
    wr_req[3].lossless = 1'b0;
    wr_req[3].data = rnd_word();
    end_cycle();
    check(!acc_wr[3], "write ready in the first cycle after reset");
    begin_cycle();
    end_cycle();
    check(last_alloc_ok && (last_alloc_cell == cell_t'(1)), $sformatf(
          "first cell after reset %0d, expected 1", last_alloc_cell));
    idle(READY_LAT - 1);
    check(acc_wr[3], "write from the first cycle after reset not taken two cycles later");
    for (int w = 1; w < WORDS_PER_CELL; w++) begin
      direct_write(3, cell_t'(1), w, 1'b0);
    end
    finish_now(id, 1);
    idle(2);
    // Read it back on port 0 and release
    for (int w = 0; w < WORDS_PER_CELL; w++) begin
      direct_read(0, cell_t'(1), w, 1'b0);
    end
    idle(6);
    check(exp_rd[0].size() == 0, "word reads not answered");
    begin_cycle();
    rel_valid[0] = 1'b1;
    rel_cell[0]  = cell_t'(1);
    end_cycle();
    wait_credit(id);
    idle(4);
    check_empty();
    end_test();
  endtask

  task automatic test_lossless_read_first();
    int id;
    start_test("lossless_read_first");
    make_frame(0, 2, 4, 1'b0, 1'b0, 1'b1, id);
    check(fr_cells[id][0][0] == 1'b0, "frame not in bank 0");
    idle(2);
    begin_cycle();
    for (int p = 1; p <= 4; p++) begin
      rd_valid[p] = 1'b1;
      rd_req[p].cell_id = fr_cells[id][0];
      rd_req[p].word = WORD_IDX_W'(p - 1);
      rd_req[p].lossless = (p == 4);
    end
    end_cycle();
    idle(READY_LAT);
    check(acc_rd == NUM_PORTS'(1 << 4), $sformatf("lossless read not first, took %b", acc_rd));
    idle(8);
    check(rd_valid == '0, "reads left waiting");
    // Same for writes of bank 0, with no read in the way
    begin_cycle();
    for (int p = 5; p <= 8; p++) begin
      wr_valid[p] = 1'b1;
      wr_req[p].cell_id = fr_cells[id][(p-5)/2];
      wr_req[p].word = WORD_IDX_W'(bank_word(wr_req[p].cell_id, 0, p - 5));
      wr_req[p].lossless = (p == 7);
      wr_req[p].data = rnd_word();
    end
    end_cycle();
    idle(READY_LAT);
    check(acc_wr == NUM_PORTS'(1 << 7), $sformatf("lossless write not first, took %b", acc_wr));
    idle(6);
    check(wr_valid == '0, "writes left waiting");
    // Four releases in adjacent cycles
    begin_cycle();
    for (int p = 1; p <= 4; p++) begin
      rel_valid[p] = 1'b1;
      rel_cell[p]  = fr_cells[id][0];
    end
    end_cycle();
    idle(READY_LAT);
    for (int i = 0; i < 4; i++) begin
      check($onehot(acc_rel), "release not taken in an adjacent cycle");
      if (i < 3) begin
        begin_cycle();
        end_cycle();
      end
    end
    wait_credit(id);
    idle(4);
    check_empty();
    end_test();
  endtask

  // Metadata and link reads of four ports raised in one cycle, one of each
  // lossless
  task automatic test_lossless_table_first();
    int ids[NUM_PORTS];
    start_test("lossless_table_first");
    for (int p = 1; p <= 4; p++) begin
      make_frame(p - 1, 2, 1, 1'b0, 1'(p - 1), 1'b1, ids[p]);
    end
    idle(2);
    begin_cycle();
    for (int p = 1; p <= 4; p++) begin
      meta_rd_valid[p] = 1'b1;
      meta_rd_cell[p] = fr_cells[ids[p]][0];
      meta_rd_lossless[p] = (p == 4);
      link_rd_valid[p] = 1'b1;
      link_rd_cell[p] = fr_cells[ids[p]][0];
      link_rd_lossless[p] = (p == 2);
    end
    end_cycle();
    idle(READY_LAT);
    check(acc_meta == NUM_PORTS'(1 << 4), $sformatf(
          "lossless metadata read not first, took %b", acc_meta));
    check(acc_link == NUM_PORTS'(1 << 2), $sformatf(
          "lossless link read not first, took %b", acc_link));
    idle(12);
    check((meta_rd_valid == '0) && (link_rd_valid == '0), "table reads left waiting");
    check((exp_meta[4].size() == 0) && (exp_link[2].size() == 0), "table reads not answered");
    meta_rd_lossless = '0;
    link_rd_lossless = '0;
    release_and_drain(ids, NUM_PORTS'(5'b11110));
    end_test();
  endtask

  // One port raises the metadata read and the first word read of a lossless
  // frame's head cell together, while eight ports do the same for best-effort
  // frames in the same bank
  task automatic test_head_read_together();
    int ids[NUM_PORTS];
    int meta_seen_at;
    int word_seen_at;
    int last;
    last = NUM_PORTS - 1;
    start_test("head_read_together");
    for (int p = 1; p <= last; p++) begin
      make_frame(p, 1, 1, p == last, 1'b0, 1'b1, ids[p]);
      check(fr_cells[ids[p]][0][0] == 1'b0, "frame not in bank 0");
    end
    idle(2);
    begin_cycle();
    for (int p = 1; p <= last; p++) begin
      meta_rd_valid[p] = 1'b1;
      meta_rd_cell[p] = fr_cells[ids[p]][0];
      meta_rd_lossless[p] = (p == last);
      rd_valid[p] = 1'b1;
      rd_req[p].cell_id = fr_cells[ids[p]][0];
      rd_req[p].word = '0;
      rd_req[p].lossless = (p == last);
    end
    end_cycle();
    idle(READY_LAT);
    check(acc_meta == NUM_PORTS'(1 << last), $sformatf("metadata read took %b", acc_meta));
    check(acc_rd == NUM_PORTS'(1 << last), $sformatf("word read took %b", acc_rd));
    meta_seen_at = 0;
    word_seen_at = 0;
    for (int i = 1; i <= 6; i++) begin
      begin_cycle();
      if ((meta_seen_at == 0) && meta_rd_rsp[last]) meta_seen_at = i;
      if ((word_seen_at == 0) && rd_rsp[last]) word_seen_at = i;
      end_cycle();
    end
    check(meta_seen_at == TABLE_RSP_LAT, $sformatf(
          "metadata answer %0d cycles after the ready, expected %0d", meta_seen_at, TABLE_RSP_LAT));
    check(word_seen_at == WORD_RSP_LAT, $sformatf(
          "word answer %0d cycles after the ready, expected %0d", word_seen_at, WORD_RSP_LAT));
    for (int i = 0; (i < 60) && ((rd_valid != '0) || (meta_rd_valid != '0)); i++) begin
      begin_cycle();
      end_cycle();
    end
    idle(6);
    check((rd_valid == '0) && (meta_rd_valid == '0), "reads left waiting");
    meta_rd_lossless = '0;
    release_and_drain(ids, ~NUM_PORTS'(1));
    end_test();
  endtask

  // Best-effort reads and writes of bank 0 from every port but the last, which
  // raises a lossless write or read of bank 0 now and then. A lossless write is
  // never held back by the reads, and a lossless read waits at most one cycle
  // for the write picked before it.
  task automatic test_class_across_sides();
    localparam int RUN = 160;
    int ids[NUM_PORTS];
    int last;
    int raised_at;
    int next_raise;
    int waited;
    bit is_write;
    int lossless_writes;
    int lossless_reads;
    int held_reads;
    logic [NUM_PORTS-1:0] busy;
    last = NUM_PORTS - 1;
    busy = NUM_PORTS'((1 << last) - 1);
    start_test("class_across_sides");
    make_bank0_frames(ids, '0);
    raised_at = -1;
    next_raise = 8;
    is_write = 1'b0;
    lossless_writes = 0;
    lossless_reads = 0;
    held_reads = 0;
    for (int i = 0; i < RUN; i++) begin
      begin_cycle();
      keep_raised(ids, busy, busy, 1'b0, last, 1, 1, 100, 0);
      if ((raised_at < 0) && (i == next_raise) && (i < RUN - 10)) begin
        raised_at = i;
        is_write  = !is_write;
        if (is_write) begin
          wr_valid[last] = 1'b1;
          wr_req[last].cell_id = fr_cells[ids[last]][0];
          wr_req[last].word = WORD_IDX_W'(some_word(wr_req[last].cell_id, 0));
          wr_req[last].lossless = 1'b1;
          wr_req[last].data = rnd_word();
        end else begin
          rd_valid[last] = 1'b1;
          rd_req[last].cell_id = fr_cells[ids[0]][0];
          rd_req[last].word = WORD_IDX_W'(some_word(rd_req[last].cell_id, 0));
          rd_req[last].lossless = 1'b1;
        end
      end
      end_cycle();
      if ((raised_at >= 0) && (is_write ? acc_wr[last] : acc_rd[last])) begin
        waited = i - raised_at;
        if (is_write) begin
          lossless_writes++;
          check(waited == READY_LAT, $sformatf(
                "lossless write ready %0d cycles after it was raised", waited));
        end else begin
          lossless_reads++;
          if (waited > READY_LAT) held_reads++;
          check(waited <= READY_LAT + 1, $sformatf(
                "lossless read ready %0d cycles after it was raised", waited));
        end
        raised_at  = -1;
        next_raise = i + rnd_range(1, 4);
      end
    end
    drain_requests(50);
    $display("tb_buf: %0d lossless writes, %0d lossless reads, %0d of them held one cycle",
             lossless_writes, lossless_reads, held_reads);
    check((lossless_writes >= 5) && (lossless_reads >= 5), "too few lossless requests");
    check(held_reads > 0, "no lossless read met a write in its bank");
    release_and_drain(ids, '1);
    end_test();
  endtask

  // Ten ports write three cells each, all raised again right after their
  // ready. In every cycle each bank takes exactly one write when one of its
  // writes was raised two or more cycles before, a lossless one if any.
  task automatic test_two_write_lanes();
    localparam int NCELLS = 3;
    int ids[NUM_PORTS];
    int next_word[NUM_PORTS];
    int raised_at[NUM_PORTS];
    int total;
    int written;
    int cycles;
    int pairs;
    bit waiting[NUM_BANKS];
    bit waiting_lossless[NUM_BANKS];
    int taken[NUM_BANKS];
    bit taken_lossless[NUM_BANKS];
    int bank;
    start_test("two_write_lanes");
    for (int p = 0; p < NUM_PORTS; p++) begin
      make_frame(p, NCELLS, 1, (p == 3) || (p == 8), 1'(p), 1'b1, ids[p]);
      next_word[p] = 0;
      raised_at[p] = -1;
    end
    idle(2);
    total   = NUM_PORTS * NCELLS * WORDS_PER_CELL;
    written = 0;
    cycles  = 0;
    pairs   = 0;
    while ((written < total) && (cycles < 4 * total)) begin
      begin_cycle();
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (!wr_valid[p] && (next_word[p] < NCELLS * WORDS_PER_CELL)) begin
          wr_valid[p] = 1'b1;
          wr_req[p].cell_id = fr_cells[ids[p]][next_word[p]/WORDS_PER_CELL];
          wr_req[p].word = WORD_IDX_W'(next_word[p] % WORDS_PER_CELL);
          wr_req[p].lossless = fr_lossless[ids[p]];
          wr_req[p].data = rnd_word();
          raised_at[p] = cyc;
          next_word[p]++;
        end
      end
      end_cycle();
      cycles++;
      // Model: writes raised by cycle - 2 were in their flops at the pick
      for (int b = 0; b < NUM_BANKS; b++) begin
        waiting[b] = 1'b0;
        waiting_lossless[b] = 1'b0;
        taken[b] = 0;
        taken_lossless[b] = 1'b0;
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        bank = word_bank(wr_req[p].cell_id, int'(wr_req[p].word));
        if (wr_valid[p] && (raised_at[p] <= cyc - READY_LAT)) begin
          waiting[bank] = 1'b1;
          if (wr_req[p].lossless) waiting_lossless[bank] = 1'b1;
        end
        if (acc_wr[p]) begin
          check(raised_at[p] <= cyc - READY_LAT, $sformatf(
                "write of port %0d ready %0d cycles after it was raised", p, cyc - raised_at[p]));
          taken[bank]++;
          if (wr_req[p].lossless) taken_lossless[bank] = 1'b1;
          written++;
        end
      end
      for (int b = 0; b < NUM_BANKS; b++) begin
        check(taken[b] == int'(waiting[b]), $sformatf(
              "bank %0d took %0d writes with writes waiting %0d", b, taken[b], waiting[b]));
        check(taken_lossless[b] == waiting_lossless[b], $sformatf(
              "bank %0d lossless write taken %0d with one waiting %0d",
              b,
              taken_lossless[b],
              waiting_lossless[b]
              ));
      end
      if ((taken[0] == 1) && (taken[1] == 1)) pairs++;
    end
    $display("tb_buf: two write lanes took %0d words in %0d cycles, %0d cycles with two writes",
             written, cycles, pairs);
    check(written == total, "writes left waiting");
    check(pairs >= total / 4, "two writes in one cycle too rarely");
    // Read every word back
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int k = 0; k < NCELLS; k++) begin
        for (int w = 0; w < WORDS_PER_CELL; w++) begin
          direct_read(p, fr_cells[ids[p]][k], w, 1'b0);
        end
      end
    end
    idle(6);
    check_reads_answered();
    release_and_drain(ids, '1);
    end_test();
  endtask

  // Five ports write lossless words of bank 0 and five read best-effort
  // words of bank 0, all raised again right after their ready. Bank 0 goes
  // to writes at most two cycles in a row and is never idle. The writes
  // taken and the bank cycles they use differ by at most the holding buffer.
  task automatic test_read_put_off();
    localparam int RUN = 300;
    localparam int WRITERS = 5;
    int ids[NUM_PORTS];
    bit read_at[RUN];
    int write_at[RUN];
    int reads;
    int writes;
    int run;
    int longest;
    int idle_cycles;
    logic [NUM_PORTS-1:0] writers;
    writers = NUM_PORTS'((1 << WRITERS) - 1);
    start_test("read_put_off");
    make_bank0_frames(ids, writers);
    for (int i = 0; i < RUN; i++) begin
      begin_cycle();
      keep_raised(ids, writers, ~writers, 1'b1, NUM_PORTS, 0, 1, 100, 0);
      end_cycle();
      read_at[i]  = (acc_rd != '0);
      write_at[i] = $countones(acc_wr);
    end
    // Bank 0 cycle i holds the read ready in i, or else a write, at the
    // earliest one taken in i - 1
    reads = 0;
    writes = 0;
    run = 0;
    longest = 0;
    for (int i = 8; i < RUN; i++) begin
      writes += write_at[i-1];
      if (read_at[i]) begin
        reads++;
        run = 0;
      end else begin
        run++;
        if (run > longest) longest = run;
      end
    end
    idle_cycles = (RUN - 8) - reads - writes;
    drain_requests(50);
    $display("tb_buf: put-off %0d reads, %0d lossless writes, at most %0d writes in a row", reads,
             writes, longest);
    check((idle_cycles <= HOLD_WORDS + 1) && (idle_cycles >= -(HOLD_WORDS + 1)), $sformatf(
          "%0d bank cycles without a read against %0d writes taken", RUN - 8 - reads, writes));
    check(longest <= 2, $sformatf("%0d bank cycles in a row went to writes", longest));
    check(reads >= (RUN - 8) / 3 - 1, "best-effort reads got less than a third of the bank");
    check(writes >= (RUN - 8) / 2, "lossless writes got too little of the bank");
    release_and_drain(ids, '1);
    end_test();
  endtask

  // Five ports keep lossless writes of bank 0 waiting, and the five others
  // keep lossless reads of bank 0 waiting that never turn urgent. The reads
  // give every other cycle of the bank to the backlog of writes, so each side
  // gets at least a third of the bank. Without the put-off the reads would
  // keep the bank in every cycle and only the holding buffer would take writes.
  task automatic test_lossless_read_put_off();
    localparam int RUN = 300;
    localparam int WRITERS = 5;
    localparam int SETTLE = 8;
    int ids[NUM_PORTS];
    int read_cycles;
    int writes;
    logic [NUM_PORTS-1:0] writers;
    writers = NUM_PORTS'((1 << WRITERS) - 1);
    start_test("lossless_read_put_off");
    make_bank0_frames(ids, writers);
    read_cycles = 0;
    writes = 0;
    for (int i = 0; i < RUN; i++) begin
      begin_cycle();
      keep_raised(ids, writers, ~writers, 1'b1, NUM_PORTS, 0, 1, 100, 0);
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (!writers[p] && rd_valid[p]) begin
          rd_req[p].lossless = 1'b1;
        end
      end
      end_cycle();
      if (i >= SETTLE) begin
        read_cycles += int'(acc_rd != '0);
        writes += $countones(acc_wr);
      end
    end
    drain_requests(50);
    check_reads_answered();
    $display("tb_buf: lossless put-off %0d read cycles, %0d lossless writes in %0d cycles",
             read_cycles, writes, RUN - SETTLE);
    check(read_cycles >= (RUN - SETTLE) / 3, "lossless reads got less than a third of the bank");
    check(writes >= (RUN - SETTLE) / 3, "lossless writes got less than a third of the bank");
    release_and_drain(ids, '1);
    end_test();
  endtask

  // Five ports rewrite random bank 0 words of their own lossless two-cell
  // frames, raised again right after each ready, and five ports read those words
  // back, while bank 1 has nothing to write. Bank 0 then takes two writes in
  // some cycles, one of them into its holding buffer, so reads meet held words
  // and writes meet older held writes of the same word. Every read must
  // return the data of the last write with an earlier ready.
  task automatic test_held_words();
    localparam int RUN = 300;
    localparam int WRITERS = 5;
    int ids[NUM_PORTS];
    int pairs;
    int reads;
    logic [NUM_PORTS-1:0] writers;
    writers = NUM_PORTS'((1 << WRITERS) - 1);
    start_test("held_words");
    for (int p = 0; p < NUM_PORTS; p++) begin
      make_frame(p, 2, 1, writers[p], 1'b0, 1'b1, ids[p]);
    end
    idle(2);
    pairs = 0;
    reads = 0;
    for (int i = 0; i < RUN; i++) begin
      begin_cycle();
      keep_raised(ids, writers, ~writers, 1'b1, WRITERS, 0, 2, 100, 0);
      end_cycle();
      if ($countones(acc_wr) == 2) pairs++;
      if (acc_rd != '0) reads++;
    end
    drain_requests(100);
    $display("tb_buf: held words %0d reads, %0d cycles with two writes of bank 0", reads, pairs);
    check(pairs > 0, "bank 0 never took two writes in one cycle");
    check(reads >= RUN / 4, "reads of rewritten words starved");
    check_reads_answered();
    release_and_drain(ids, '1);
    end_test();
  endtask

  // Ports 6 to 9 write lossless bank 0 words of their own cells while ports
  // 0 and 2 to 5 stream lossless reads of bank 0, so bank 0 is kept for reads
  // and the writes go into its holding buffer. Port 1 then reads the word of
  // the last write taken. Held or not, it must be ready within the older
  // lossless reads waiting, the drains of the buffer and two more cycles.
  task automatic test_held_read_streams();
    localparam int FILL = 40;
    localparam int RUN = 60;
    localparam int HELD_PORT = 1;
    localparam int EXTRA = 2;
    int ids[NUM_PORTS];
    int next_word[NUM_PORTS];
    logic [NUM_PORTS-1:0] writers;
    logic [NUM_PORTS-1:0] readers;
    cell_t last_cell;
    int last_word;
    int raised_at;
    int older;
    int ready_at;
    int bound;
    writers = NUM_PORTS'(10'b11_1100_0000);
    readers = NUM_PORTS'(10'b00_0011_1101);
    start_test("held_read_streams");
    make_bank0_frames(ids, '1);
    for (int p = 0; p < NUM_PORTS; p++) begin
      next_word[p] = 0;
    end
    last_word = -1;
    last_cell = '0;

    // Fill the holding buffer under streaming reads
    for (int i = 0; i < FILL; i++) begin
      begin_cycle();
      raise_stream_reads(ids, readers, 0);
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (writers[p] && !wr_valid[p]) begin
          wr_valid[p] = 1'b1;
          wr_req[p].cell_id = fr_cells[ids[p]][0];
          wr_req[p].word = WORD_IDX_W'(bank_word(wr_req[p].cell_id, 0, next_word[p]));
          wr_req[p].lossless = 1'b1;
          wr_req[p].data = rnd_word();
          next_word[p]++;
        end
      end
      end_cycle();
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (acc_wr[p]) begin
          last_cell = wr_req[p].cell_id;
          last_word = int'(wr_req[p].word);
        end
      end
    end
    check(last_word >= 0, "no lossless write taken under streaming reads");

    // Held read among the streams, with no new writes
    raised_at = -1;
    ready_at = -1;
    older = 0;
    for (int i = 0; i < RUN; i++) begin
      begin_cycle();
      if (i == 0) begin
        older = $countones(rd_valid & readers);
        rd_valid[HELD_PORT] = 1'b1;
        rd_req[HELD_PORT].cell_id = last_cell;
        rd_req[HELD_PORT].word = WORD_IDX_W'(last_word);
        rd_req[HELD_PORT].lossless = 1'b1;
        raised_at = cyc;
      end
      raise_stream_reads(ids, readers, 0);
      end_cycle();
      if (acc_rd[HELD_PORT] && (ready_at < 0)) ready_at = cyc;
    end
    bound = READY_LAT + older + HOLD_WORDS + EXTRA;
    $display("tb_buf: held read among streams ready after %0d cycles, %0d older, bound %0d",
             ready_at - raised_at, older, bound);
    check(ready_at >= 0, "held lossless read never taken");
    check((ready_at >= 0) && (ready_at - raised_at <= bound), $sformatf(
          "held lossless read ready after %0d cycles, bound %0d", ready_at - raised_at, bound));

    drain_requests(200);
    check_reads_answered();
    release_and_drain(ids, '1);
    end_test();
  endtask

  // Best-effort writes and reads of both banks from eight ports, while port 9
  // raises a lossless read and port 8 a lossless write now and then, in
  // either bank. The lossless read waits at most one cycle for a write.
  task automatic test_lossless_two_lanes();
    localparam int RUN = 400;
    int ids[NUM_PORTS];
    int rd_raised;
    int wr_raised;
    int rd_next;
    int wr_next;
    int lossless_reads;
    int lossless_writes;
    int held_reads;
    int held_writes;
    int pairs;
    start_test("lossless_two_lanes");
    for (int p = 0; p < NUM_PORTS; p++) begin
      make_frame(p, 2, 1, 1'b0, 1'(p), 1'b1, ids[p]);
    end
    idle(2);
    rd_raised = -1;
    wr_raised = -1;
    rd_next = 5;
    wr_next = 7;
    lossless_reads = 0;
    lossless_writes = 0;
    held_reads = 0;
    held_writes = 0;
    pairs = 0;
    for (int i = 0; i < RUN; i++) begin
      begin_cycle();
      keep_raised(ids, NUM_PORTS'(8'hFF), NUM_PORTS'(8'hFF), 1'b0, 8, 1, 2, 70, ANY_BANK);
      if ((rd_raised < 0) && (i >= rd_next) && (i < RUN - 10)) begin
        rd_raised = i;
        rd_valid[9] = 1'b1;
        rd_req[9].cell_id = fr_cells[ids[rnd_range(0, 7)]][rnd_range(0, 1)];
        rd_req[9].word = WORD_IDX_W'(rnd_range(0, 3));
        rd_req[9].lossless = 1'b1;
      end
      if ((wr_raised < 0) && (i >= wr_next) && (i < RUN - 10)) begin
        wr_raised = i;
        wr_valid[8] = 1'b1;
        wr_req[8].cell_id = fr_cells[ids[8]][rnd_range(0, 1)];
        wr_req[8].word = WORD_IDX_W'(rnd_range(0, 3));
        wr_req[8].lossless = 1'b1;
        wr_req[8].data = rnd_word();
      end
      end_cycle();
      if ($countones(acc_wr) == 2) pairs++;
      if ((rd_raised >= 0) && acc_rd[9]) begin
        lossless_reads++;
        if (i - rd_raised > READY_LAT) held_reads++;
        check(i - rd_raised <= READY_LAT + 1, $sformatf(
              "lossless read ready %0d cycles after it was raised", i - rd_raised));
        rd_raised = -1;
        rd_next   = i + rnd_range(1, 3);
      end
      // A lossless write waits at most for one cycle of a lossless read
      if ((wr_raised >= 0) && acc_wr[8]) begin
        lossless_writes++;
        if (i - wr_raised > READY_LAT) held_writes++;
        check(i - wr_raised <= READY_LAT + 1, $sformatf(
              "lossless write ready %0d cycles after it was raised", i - wr_raised));
        wr_raised = -1;
        wr_next   = i + rnd_range(1, 3);
      end
    end
    drain_requests(50);
    $display(
        "tb_buf: %0d lossless reads (%0d held), %0d lossless writes (%0d held), %0d double writes",
        lossless_reads, held_reads, lossless_writes, held_writes, pairs);
    check((lossless_reads >= 40) && (lossless_writes >= 40), "too few lossless requests");
    check(held_reads > 0, "no lossless read met a write in its bank");
    check(pairs > 0, "no cycle took two writes");
    release_and_drain(ids, '1);
    end_test();
  endtask

  // Lossless metadata, link and word reads raised by port 5, then 2 and 7
  // together, then 0, while six best-effort readers wait. Each arbiter serves
  // them oldest first, ties by port, one per cycle, and all three in the
  // same order. Round robin from above port 5 would take 7 before 2.
  task automatic test_oldest_first();
    localparam int NUM_LOSSLESS = 4;
    int ids[NUM_PORTS];
    int raise_at[NUM_PORTS];
    int order[NUM_LOSSLESS];
    int expect_at[NUM_PORTS];
    int meta_at[NUM_PORTS];
    int link_at[NUM_PORTS];
    int word_at[NUM_PORTS];
    int lossless_port[NUM_LOSSLESS];
    int prev;
    int tmp;
    int t0;
    start_test("oldest_first");
    lossless_port = '{5, 2, 7, 0};
    for (int p = 0; p < NUM_PORTS; p++) begin
      make_frame(p, 2, 1, 1'b0, 1'(p), 1'b1, ids[p]);
      raise_at[p]  = 0;
      expect_at[p] = -1;
      meta_at[p]   = -1;
      link_at[p]   = -1;
      word_at[p]   = -1;
    end
    raise_at[5] = 0;
    raise_at[2] = 1;
    raise_at[7] = 1;
    raise_at[0] = 2;
    // Model: order by raise cycle, then by port, one ready a cycle
    order = lossless_port;
    for (int a = 0; a < NUM_LOSSLESS; a++) begin
      for (int b = a + 1; b < NUM_LOSSLESS; b++) begin
        if ((raise_at[order[b]] < raise_at[order[a]]) ||
            ((raise_at[order[b]] == raise_at[order[a]]) && (order[b] < order[a]))) begin
          tmp = order[a];
          order[a] = order[b];
          order[b] = tmp;
        end
      end
    end
    prev = -1;
    for (int k = 0; k < NUM_LOSSLESS; k++) begin
      expect_at[order[k]] = (raise_at[order[k]] + READY_LAT > prev + 1) ?
          raise_at[order[k]] + READY_LAT : prev + 1;
      prev = expect_at[order[k]];
    end
    idle(2);
    t0 = cyc + 1;
    for (int i = 0; i < 40; i++) begin
      begin_cycle();
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (raise_at[p] == i) begin
          meta_rd_valid[p] = 1'b1;
          meta_rd_cell[p] = fr_cells[ids[p]][0];
          meta_rd_lossless[p] = (expect_at[p] >= 0);
          link_rd_valid[p] = 1'b1;
          link_rd_cell[p] = fr_cells[ids[p]][0];
          link_rd_lossless[p] = (expect_at[p] >= 0);
          rd_valid[p] = 1'b1;
          rd_req[p].cell_id = fr_cells[ids[p]][0];
          rd_req[p].word = '0;
          rd_req[p].lossless = (expect_at[p] >= 0);
        end
      end
      end_cycle();
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (acc_meta[p]) meta_at[p] = cyc - t0;
        if (acc_link[p]) link_at[p] = cyc - t0;
        if (acc_rd[p]) word_at[p] = cyc - t0;
      end
    end
    for (int k = 0; k < NUM_LOSSLESS; k++) begin
      int p;
      p = order[k];
      check(meta_at[p] == expect_at[p], $sformatf(
            "lossless metadata read of port %0d ready at +%0d, expected +%0d",
            p,
            meta_at[p],
            expect_at[p]
            ));
      check(
          link_at[p] == expect_at[p], $sformatf(
          "lossless link read of port %0d ready at +%0d, expected +%0d", p, link_at[p], expect_at[p]
          ));
      check(
          word_at[p] == expect_at[p], $sformatf(
          "lossless word read of port %0d ready at +%0d, expected +%0d", p, word_at[p], expect_at[p]
          ));
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      check((meta_at[p] > prev) || (expect_at[p] >= 0), $sformatf(
            "best-effort metadata read of port %0d ready before the lossless ones", p));
      check((meta_at[p] >= 0) && (link_at[p] >= 0) && (word_at[p] >= 0), $sformatf(
            "reads of port %0d not taken", p));
    end
    idle(6);
    check((exp_meta[order[0]].size() == 0) && (exp_rd[order[0]].size() == 0), "reads not answered");
    meta_rd_lossless = '0;
    link_rd_lossless = '0;
    release_and_drain(ids, '1);
    end_test();
  endtask

  // Urgent reads go ahead of lossless ones, oldest first by the cycle their
  // request entered its flop, whenever they turned urgent. Ports 1, 2 and 3
  // raise lossless reads and port 8 a best-effort read in cycle 0. In cycle 2
  // port 8 turns urgent and port 7 raises an urgent best-effort read. With no
  // write in the way one read is picked a cycle, so the readies come at
  // +2 (1), +3 (2, the only lossless read against port 8's best-effort one),
  // +4 (8, urgent and older than 7), +5 (7) and +6 (3).
  task automatic test_urgent_first();
    localparam int NUM_READERS = 5;
    int ids[NUM_PORTS];
    int reader[NUM_READERS];
    int expect_at[NUM_READERS];
    int ready_at[NUM_PORTS];
    int t0;
    start_test("urgent_first");
    reader = '{1, 2, 8, 7, 3};
    expect_at = '{2, 3, 4, 5, 6};
    for (int p = 0; p < NUM_PORTS; p++) begin
      make_frame(p, 2, 1, 1'b0, 1'(p), 1'b1, ids[p]);
      ready_at[p] = -1;
    end
    idle(2);
    t0 = cyc + 1;
    for (int i = 0; i < 20; i++) begin
      begin_cycle();
      if (i == 0) begin
        for (int p = 1; p <= 3; p++) begin
          rd_valid[p] = 1'b1;
          rd_req[p].cell_id = fr_cells[ids[p]][0];
          rd_req[p].word = WORD_IDX_W'(p);
          rd_req[p].lossless = 1'b1;
        end
        rd_valid[8] = 1'b1;
        rd_req[8].cell_id = fr_cells[ids[8]][1];
        rd_req[8].word = '0;
        rd_req[8].lossless = 1'b0;
      end
      if (i == 2) begin
        check(rd_valid[8], "best-effort read of port 8 taken before it turned urgent");
        rd_urgent[8] = 1'b1;
        rd_valid[7] = 1'b1;
        rd_req[7].cell_id = fr_cells[ids[7]][0];
        rd_req[7].word = WORD_IDX_W'(2);
        rd_req[7].lossless = 1'b0;
        rd_urgent[7] = 1'b1;
      end
      end_cycle();
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (acc_rd[p]) ready_at[p] = cyc - t0;
      end
    end
    for (int k = 0; k < NUM_READERS; k++) begin
      check(ready_at[reader[k]] == expect_at[k], $sformatf(
            "read of port %0d ready at +%0d, expected +%0d", reader[k], ready_at[reader[k]],
            expect_at[k]));
    end
    idle(6);
    check_reads_answered();
    release_and_drain(ids, '1);
    end_test();
  endtask

  // Ports 0 to 7 stream lossless writes into bank 0 words of their own cells
  // and port 8 best-effort reads of bank 0, while port 9 raises an urgent
  // best-effort read of a bank 0 word that nobody writes now and then. Without the flag
  // the read would lose its bank to the lossless writes. As the oldest urgent
  // read it waits at most one cycle, for a write picked before it was seen.
  task automatic test_urgent_against_writes();
    localparam int RUN = 400;
    localparam int URGENT_PORT = 9;
    int ids[NUM_PORTS];
    int raised_at;
    int next_raise;
    int waited;
    int urgent_reads;
    int late_reads;
    int writes;
    logic [NUM_PORTS-1:0] writers;
    writers = NUM_PORTS'(8'hFF);
    start_test("urgent_against_writes");
    make_bank0_frames(ids, writers);
    raised_at = -1;
    next_raise = 8;
    urgent_reads = 0;
    late_reads = 0;
    writes = 0;
    for (int i = 0; i < RUN; i++) begin
      begin_cycle();
      keep_raised(ids, writers, NUM_PORTS'(1 << 8), 1'b1, 8, 1, 1, 100, 0);
      if ((raised_at < 0) && (i == next_raise) && (i < RUN - 10)) begin
        raised_at = i;
        rd_valid[URGENT_PORT] = 1'b1;
        rd_req[URGENT_PORT].cell_id = fr_cells[ids[URGENT_PORT]][0];
        rd_req[URGENT_PORT].word = WORD_IDX_W'(some_word(rd_req[URGENT_PORT].cell_id, 0));
        rd_req[URGENT_PORT].lossless = 1'b0;
        rd_urgent[URGENT_PORT] = 1'b1;
      end
      end_cycle();
      writes += $countones(acc_wr);
      if ((raised_at >= 0) && acc_rd[URGENT_PORT]) begin
        waited = i - raised_at;
        urgent_reads++;
        if (waited > READY_LAT) late_reads++;
        check(waited <= READY_LAT + 1, $sformatf(
              "urgent read ready %0d cycles after it was raised", waited));
        raised_at  = -1;
        next_raise = i + rnd_range(1, 4);
      end
    end
    drain_requests(100);
    $display("tb_buf: %0d urgent reads against lossless writes, %0d waited for a write, %0d writes",
             urgent_reads, late_reads, writes);
    check(urgent_reads >= 40, "too few urgent reads");
    check(late_reads > 0, "no urgent read met a write in its bank");
    check(writes >= RUN / 2, "lossless writes starved");
    check_reads_answered();
    release_and_drain(ids, '1);
    end_test();
  endtask

  // As in the held read test, ports 6 to 9 write lossless words of bank 0
  // while ports 0 and 2 to 5 stream lossless reads of bank 0, which fills the
  // holding buffer. Port 1 then reads the word of the last write taken, as a
  // best-effort read flagged urgent. No other read is urgent, so it waits for
  // none of the streaming reads, only for the drains of its bank up to its
  // word and two more cycles.
  task automatic test_urgent_held_read();
    localparam int FILL = 40;
    localparam int RUN = 60;
    localparam int HELD_PORT = 1;
    localparam int EXTRA = 2;
    int ids[NUM_PORTS];
    int next_word[NUM_PORTS];
    logic [NUM_PORTS-1:0] writers;
    logic [NUM_PORTS-1:0] readers;
    cell_t last_cell;
    int last_word;
    int raised_at;
    int ready_at;
    int streamed;
    int bound;
    writers = NUM_PORTS'(10'b11_1100_0000);
    readers = NUM_PORTS'(10'b00_0011_1101);
    start_test("urgent_held_read");
    make_bank0_frames(ids, '1);
    for (int p = 0; p < NUM_PORTS; p++) begin
      next_word[p] = 0;
    end
    last_word = -1;
    last_cell = '0;
    for (int i = 0; i < FILL; i++) begin
      begin_cycle();
      raise_stream_reads(ids, readers, 0);
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (writers[p] && !wr_valid[p]) begin
          wr_valid[p] = 1'b1;
          wr_req[p].cell_id = fr_cells[ids[p]][0];
          wr_req[p].word = WORD_IDX_W'(bank_word(wr_req[p].cell_id, 0, next_word[p]));
          wr_req[p].lossless = 1'b1;
          wr_req[p].data = rnd_word();
          next_word[p]++;
        end
      end
      end_cycle();
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (acc_wr[p]) begin
          last_cell = wr_req[p].cell_id;
          last_word = int'(wr_req[p].word);
        end
      end
    end
    check(last_word >= 0, "no lossless write taken under streaming reads");
    raised_at = -1;
    ready_at = -1;
    streamed = 0;
    for (int i = 0; i < RUN; i++) begin
      begin_cycle();
      if (i == 0) begin
        rd_valid[HELD_PORT] = 1'b1;
        rd_req[HELD_PORT].cell_id = last_cell;
        rd_req[HELD_PORT].word = WORD_IDX_W'(last_word);
        rd_req[HELD_PORT].lossless = 1'b0;
        rd_urgent[HELD_PORT] = 1'b1;
        raised_at = cyc;
      end
      raise_stream_reads(ids, readers, 0);
      end_cycle();
      if ((ready_at < 0) && ((acc_rd & readers) != '0)) streamed++;
      if (acc_rd[HELD_PORT] && (ready_at < 0)) ready_at = cyc;
    end
    bound = READY_LAT + HOLD_WORDS + EXTRA;
    $display("tb_buf: urgent held read ready after %0d cycles, %0d streaming reads meanwhile, bound %0d",
             ready_at - raised_at, streamed, bound);
    check(ready_at >= 0, "urgent held read never taken");
    check((ready_at >= 0) && (ready_at - raised_at <= bound), $sformatf(
          "urgent held read ready after %0d cycles, bound %0d", ready_at - raised_at, bound));
    drain_requests(200);
    check_reads_answered();
    release_and_drain(ids, '1);
    end_test();
  endtask

  task automatic test_one_read_many_ports();
    int id;
    int seen_at;
    int meta_seen_at;
    start_test("one_read_many_ports");
    make_frame(5, 2, 6, 1'b1, 1'b1, 1'b1, id);
    idle(2);
    begin_cycle();
    for (int p = 0; p < 6; p++) begin
      rd_valid[p] = 1'b1;
      rd_req[p].cell_id = fr_cells[id][1];
      rd_req[p].word = 2'd2;
      rd_req[p].lossless = 1'b1;
      meta_rd_valid[p] = 1'b1;
      meta_rd_cell[p] = fr_cells[id][0];
    end
    end_cycle();
    idle(READY_LAT);
    check(acc_rd == NUM_PORTS'(6'h3F), $sformatf("one read served %b", acc_rd));
    check(acc_meta == NUM_PORTS'(6'h3F), $sformatf("one metadata read served %b", acc_meta));
    seen_at = 0;
    meta_seen_at = 0;
    for (int i = 1; i <= 6; i++) begin
      begin_cycle();
      if ((seen_at == 0) && (rd_rsp == NUM_PORTS'(6'h3F))) seen_at = i;
      if ((meta_seen_at == 0) && (meta_rd_rsp == NUM_PORTS'(6'h3F))) meta_seen_at = i;
      end_cycle();
    end
    check(seen_at == WORD_RSP_LAT, $sformatf(
          "word answer to six ports %0d cycles after the ready, expected %0d", seen_at, WORD_RSP_LAT
          ));
    check(meta_seen_at == TABLE_RSP_LAT, $sformatf(
          "metadata answer to six ports %0d cycles after the ready, expected %0d",
          meta_seen_at,
          TABLE_RSP_LAT
          ));
    // Six releases at once
    release_and_drain('{default: id}, NUM_PORTS'(6'h3F));
    end_test();
  endtask

  // Nine copies released in nine adjacent cycles, and two frames whose
  // releases interleave
  task automatic test_multicast_release();
    int id;
    int id_a;
    int id_b;
    int taken;
    int credits_before;
    start_test("multicast_release");
    make_frame(9, 3, 9, 1'b1, 1'b1, 1'b1, id);
    idle(2);
    credits_before = credits_seen;
    begin_cycle();
    for (int p = 0; p < 9; p++) begin
      rel_valid[p] = 1'b1;
      rel_cell[p]  = fr_cells[id][0];
    end
    end_cycle();
    idle(READY_LAT);
    taken = 0;
    for (int i = 0; i < 9; i++) begin
      check($onehot(acc_rel), $sformatf("release cycle %0d took %b", i, acc_rel));
      taken += $countones(acc_rel);
      check(fr_state[id] == ((taken == 9) ? FR_PENDING : FR_QUEUED), "count state");
      begin_cycle();
      end_cycle();
    end
    check(taken == 9, "not all nine releases taken");
    wait_credit(id);
    idle(6);
    check(credits_seen == credits_before + 1, "one frame credited more than once");

    make_frame(0, 2, 3, 1'b0, 1'b0, 1'b1, id_a);
    make_frame(1, 4, 3, 1'b0, 1'b1, 1'b1, id_b);
    idle(2);
    begin_cycle();
    for (int p = 2; p < 8; p++) begin
      rel_valid[p] = 1'b1;
      rel_cell[p]  = (p % 2 == 0) ? fr_cells[id_a][0] : fr_cells[id_b][0];
    end
    end_cycle();
    wait_credit(id_a);
    wait_credit(id_b);
    idle(6);
    check(credits_seen == credits_before + 3, "credit count after interleaved releases");
    check_empty();
    end_test();
  endtask

  task automatic test_fin_count_zero();
    int id;
    start_test("fin_count_zero");
    make_frame(7, 5, 0, 1'b0, 1'b1, 1'b1, id);
    wait_credit(id);
    idle(4);
    check_empty();
    end_test();
  endtask

  // A link read picked in the cycle of the allocation that writes that link.
  // The read is shown one cycle ahead, since it is picked from its flop.
  task automatic test_link_collision();
    int id;
    cell_t first_cell;
    cell_t second_cell;
    start_test("link_collision");
    id = new_frame(4);
    fr_plan[id] = 2;
    live_frames++;
    direct_alloc(4, 1'b0, 1'b1, '0, id, first_cell);
    begin_cycle();
    link_rd_valid[6] = 1'b1;
    link_rd_cell[6]  = first_cell;
    end_cycle();
    begin_cycle();
    drive_alloc(4, POOL_SHARED, !first_cell[0], 1'b0, first_cell, id, 1'b0);
    end_cycle();
    begin_cycle();
    end_cycle();
    check(acc_link[6], "link read not taken");
    second_cell = last_alloc_cell;
    idle(4);
    check(exp_link[6].size() == 0, "link read not answered");
    for (int k = 0; k < 2; k++) begin
      for (int w = 0; w < WORDS_PER_CELL; w++) begin
        direct_write(4, fr_cells[id][k], w, 1'b0);
      end
    end
    finish_now(id, 1);
    idle(2);
    begin_cycle();
    rel_valid[6] = 1'b1;
    rel_cell[6]  = first_cell;
    end_cycle();
    wait_credit(id);
    idle(4);
    check(second_cell != first_cell, "second cell");
    check_empty();
    end_test();
  endtask

  // Every port writes and reads bank 0 in every cycle. A read uses the bank
  // in the cycle of its ready and a write in the cycle after its ready.
  task automatic test_bank_alternation();
    localparam int RUN = 200;
    int ids[NUM_PORTS];
    int reads;
    int writes;
    int idle_cycles;
    bit read_at[RUN];
    bit write_at[RUN];
    start_test("bank_alternation");
    make_bank0_frames(ids, '0);
    reads  = 0;
    writes = 0;
    for (int i = 0; i < RUN; i++) begin
      begin_cycle();
      keep_raised(ids, '1, '1, 1'b0, NUM_PORTS, 1, 1, 100, 0);
      end_cycle();
      read_at[i]  = (acc_rd != '0);
      write_at[i] = (acc_wr != '0);
      if (read_at[i]) reads++;
      if (write_at[i]) writes++;
    end
    // The first handshakes come READY_LAT cycles after the first requests.
    // Two users of one bank cycle are caught in every test by handshake().
    idle_cycles = 0;
    for (int i = READY_LAT; i < RUN; i++) begin
      if (!read_at[i] && !write_at[i-1]) idle_cycles++;
    end
    drain_requests(50);
    $display("tb_buf: bank alternation %0d reads, %0d writes in %0d cycles", reads, writes, RUN);
    check(idle_cycles == 0, $sformatf("%0d idle bank cycles with both sides waiting", idle_cycles));
    check((reads >= RUN / 2 - 1) && (writes >= RUN / 2 - 1), "one side starved");
    release_and_drain(ids, '1);
    end_test();
  endtask

  // Many long frames released back to back fill the free queue
  task automatic test_release_burst();
    int ids[40];
    int next[NUM_PORTS];
    int done;
    start_test("release_burst");
    for (int i = 0; i < 40; i++) begin
      make_frame(i % NUM_PORTS, MAX_FRAME_CELLS, 1, 1'b0, 1'(i), 1'b1, ids[i]);
    end
    idle(2);
    rel_stalls = 0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      next[p] = p;
    end
    done = 0;
    while (done < 40) begin
      begin_cycle();
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (!rel_valid[p] && (next[p] < 40)) begin
          rel_valid[p] = 1'b1;
          rel_cell[p]  = fr_cells[ids[next[p]]][0];
        end
      end
      end_cycle();
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (acc_rel[p]) begin
          next[p] += NUM_PORTS;
          done++;
        end
      end
    end
    for (int i = 0; i < 40; i++) begin
      wait_credit(ids[i]);
    end
    idle(4);
    $display("tb_buf: release burst held releases back in %0d cycles", rel_stalls);
    check(rel_stalls > 0, "free queue never held releases back");
    check_empty();
    end_test();
  endtask

  // Nine ports flush frames of twelve cells, which fill the flush queue and
  // the walks that flushes may hold. Port 0 meanwhile releases one-cell frames
  // it has sent, each once the one before is credited. Every sent release must
  // see its ready with no wait, and its frame must be credited long before a
  // flushed chain could free a walk.
  localparam int FLUSHED = 36;
  localparam int SENT = 12;
  // Count pipeline and free queue (4), the load (1), a held flushed link read
  // (2), one flushed link step ahead in the round robin (3), the walk's own
  // step (1 + 2) and the credit flop (1)
  localparam int SENT_CREDIT_LIMIT = 14;
  localparam int FLUSH_TEST_LIMIT = 5000;

  task automatic test_sent_release_beside_flushes();
    int flushed[FLUSHED];
    int sent[SENT];
    int next[NUM_PORTS];
    int done;
    int raised;
    int raised_at;
    int freed_at[SENT];
    int credit_wait;
    int waited;
    int started;
    start_test("sent_release_beside_flushes");
    for (int i = 0; i < FLUSHED; i++) begin
      make_frame(1 + i % (NUM_PORTS - 1), MAX_FRAME_CELLS, 1, 1'b0, 1'(i), 1'b1, flushed[i]);
    end
    for (int i = 0; i < SENT; i++) begin
      make_frame(0, 1, 1, 1'b0, 1'(i), 1'b1, sent[i]);
      freed_at[i] = -1;
    end
    idle(2);
    started = cyc;
    flush_stalls = 0;
    for (int p = 1; p < NUM_PORTS; p++) begin
      next[p] = p - 1;
    end
    done = 0;
    raised = 0;
    raised_at = -1;
    credit_wait = 0;
    while ((done < FLUSHED) || (raised < SENT) || rel_valid[0]) begin
      begin_cycle();
      for (int p = 1; p < NUM_PORTS; p++) begin
        if (!flush_rel_valid[p] && (next[p] < FLUSHED)) begin
          flush_rel_valid[p] = 1'b1;
          flush_rel_cell[p]  = fr_cells[flushed[next[p]]][0];
        end
      end
      // Sent releases start once the flushes are held back
      if (!rel_valid[0] && (raised < SENT) && (flush_stalls > 20) &&
          ((raised == 0) || (fr_state[sent[raised-1]] == FR_CREDITED))) begin
        rel_valid[0] = 1'b1;
        rel_cell[0]  = fr_cells[sent[raised]][0];
        raised_at    = cyc;
        raised++;
      end
      end_cycle();
      for (int p = 1; p < NUM_PORTS; p++) begin
        if (acc_flush[p]) begin
          next[p] += NUM_PORTS - 1;
          done++;
        end
      end
      if (acc_rel[0]) begin
        waited = cyc - raised_at;
        check(waited == READY_LAT, $sformatf(
              "sent release %0d ready %0d cycles after it was raised, beside flushes", raised - 1,
              waited));
        freed_at[raised-1] = cyc;
      end
      for (int i = 0; i < raised; i++) begin
        if ((fr_state[sent[i]] == FR_CREDITED) && (freed_at[i] >= 0)) begin
          credit_wait = (cyc - freed_at[i] > credit_wait) ? cyc - freed_at[i] : credit_wait;
          freed_at[i] = -1;
        end
      end
      if (cyc - started > FLUSH_TEST_LIMIT) begin
        fail("releases not all taken");
        break;
      end
    end
    for (int i = 0; i < SENT; i++) begin
      wait_credit(sent[i]);
      if (freed_at[i] >= 0) begin
        credit_wait = (cyc - freed_at[i] > credit_wait) ? cyc - freed_at[i] : credit_wait;
      end
    end
    for (int i = 0; i < FLUSHED; i++) begin
      wait_credit(flushed[i]);
    end
    idle(4);
    $display("tb_buf: flushes held back in %0d cycles, sent frame credit at most %0d cycles",
             flush_stalls, credit_wait);
    check(flush_stalls > 0, "flushed releases never held back");
    check(credit_wait <= SENT_CREDIT_LIMIT, $sformatf(
          "sent frame credited %0d cycles after its release", credit_wait));
    check_empty();
    end_test();
  endtask

  // Port 9 flushes frames of twelve cells, which hold the flush queue and both
  // walks that flushes may take. Ports 1 to 8 then release twelve-cell frames
  // together, while port 0, whose MAC takes at the full AXI rate, has a
  // one-cell frame to release every 21 cycles. The reader of port 0 holds at
  // most twelve releases, so no more than twelve may ever wait at once.
  localparam int BACKLOG_FLUSHED = 16;
  localparam int BACKLOG_LONG = 8;
  localparam int BACKLOG_SHORT = 40;
  localparam int SHORT_PERIOD = 21;
  localparam int RELEASE_SLOTS = 12;

  task automatic test_sent_backlog_beside_flushes();
    int flushed[BACKLOG_FLUSHED];
    int long_frames[BACKLOG_LONG];
    int short_frames[BACKLOG_SHORT];
    int next_flush;
    int long_done;
    int due;
    int taken;
    int waiting;
    int most_waiting;
    int longest_wait;
    int due_at[BACKLOG_SHORT];
    int started;
    int first_due;
    start_test("sent_backlog_beside_flushes");
    for (int i = 0; i < BACKLOG_FLUSHED; i++) begin
      make_frame(9, MAX_FRAME_CELLS, 1, 1'b0, 1'(i), 1'b1, flushed[i]);
    end
    for (int i = 0; i < BACKLOG_LONG; i++) begin
      make_frame(1 + i, MAX_FRAME_CELLS, 1, 1'b0, 1'(i), 1'b1, long_frames[i]);
    end
    for (int i = 0; i < BACKLOG_SHORT; i++) begin
      make_frame(0, 1, 1, 1'b0, 1'(i), 1'b1, short_frames[i]);
    end
    idle(2);
    started = cyc;
    flush_stalls = 0;
    next_flush = 0;
    long_done = 0;
    due = 0;
    taken = 0;
    most_waiting = 0;
    longest_wait = 0;
    first_due = -1;
    while ((next_flush < BACKLOG_FLUSHED) || (long_done < BACKLOG_LONG) || (taken < BACKLOG_SHORT)) begin
      begin_cycle();
      if (!flush_rel_valid[9] && (next_flush < BACKLOG_FLUSHED)) begin
        flush_rel_valid[9] = 1'b1;
        flush_rel_cell[9]  = fr_cells[flushed[next_flush]][0];
      end

      // Sent releases start together once the flushes are held back
      if ((first_due < 0) && (flush_stalls > 20)) begin
        first_due = cyc;
        for (int p = 1; p <= BACKLOG_LONG; p++) begin
          rel_valid[p] = 1'b1;
          rel_cell[p]  = fr_cells[long_frames[p-1]][0];
        end
      end
      if ((first_due >= 0) && (due < BACKLOG_SHORT) && (cyc == first_due + due * SHORT_PERIOD)) begin
        due_at[due] = cyc;
        due++;
      end
      if (!rel_valid[0] && (taken < due)) begin
        rel_valid[0] = 1'b1;
        rel_cell[0]  = fr_cells[short_frames[taken]][0];
      end
      waiting = due - taken;
      most_waiting = (waiting > most_waiting) ? waiting : most_waiting;
      end_cycle();

      if (acc_flush[9]) begin
        next_flush++;
      end
      for (int p = 1; p <= BACKLOG_LONG; p++) begin
        if (acc_rel[p]) begin
          long_done++;
        end
      end
      if (acc_rel[0]) begin
        longest_wait = (cyc - due_at[taken] > longest_wait) ? cyc - due_at[taken] : longest_wait;
        taken++;
      end
      if (cyc - started > FLUSH_TEST_LIMIT) begin
        fail("releases not all taken");
        break;
      end
    end
    for (int i = 0; i < BACKLOG_SHORT; i++) begin
      wait_credit(short_frames[i]);
    end
    for (int i = 0; i < BACKLOG_LONG; i++) begin
      wait_credit(long_frames[i]);
    end
    for (int i = 0; i < BACKLOG_FLUSHED; i++) begin
      wait_credit(flushed[i]);
    end
    idle(4);
    $display("tb_buf: sent backlog beside flushes, %0d releases of port 0 waiting at most, %0d cycles",
             most_waiting, longest_wait);
    check(flush_stalls > 0, "flushed releases never held back");
    check(most_waiting <= RELEASE_SLOTS, $sformatf(
          "%0d releases of port 0 waiting, more than its %0d release slots", most_waiting,
          RELEASE_SLOTS));
    check_empty();
    end_test();
  endtask

  // Dropped long frames finished back to back through the pipeline
  task automatic test_finish_burst();
    int ids[40];
    start_test("finish_burst");
    for (int i = 0; i < 40; i++) begin
      make_frame(i % NUM_PORTS, MAX_FRAME_CELLS, 0, 1'b0, 1'(i), 1'b0, ids[i]);
      fr_state[ids[i]] = FR_PIPE;
      fr_dest[ids[i]]  = '0;
    end
    fin_stalls = 0;
    pipe_pct   = 100;
    agents_on  = 1'b1;
    ing_start  = 1'b0;
    begin_cycle();
    for (int i = 0; i < 40; i++) begin
      desc_q.push_back(ids[i]);
    end
    end_cycle();
    wait_quiet(20_000);
    agents_on = 1'b0;
    $display("tb_buf: finish burst held the pipeline back in %0d cycles", fin_stalls);
    check(fin_stalls > 0, "free queue never held finishes back");
    check_empty();
    end_test();
  endtask

  // Fill every cell, check the counter order, drain, then reuse
  task automatic test_fresh_then_reuse();
    start_test("fresh_then_reuse");
    for (int d = 0; d < NUM_PORTS; d++) begin
      egr_on[d] = 1'b0;
    end
    refuse_pct = 0;
    zero_pct = 0;
    fill_budget = NUM_CELLS;
    agents_on = 1'b1;
    ing_start = 1'b1;
    while ((fill_budget != 0) || (desc_q.size() != 0) || (pipe_id.size() != 0)) begin
      begin_cycle();
      end_cycle();
    end
    ing_start = 1'b0;
    for (int i = 0; i < 2000; i++) begin
      begin_cycle();
      end_cycle();
      if ((desc_q.size() == 0) && (pipe_id.size() == 0) && (adm_used == NUM_CELLS)) begin
        bit busy;
        busy = 1'b0;
        for (int p = 0; p < NUM_PORTS; p++) begin
          busy |= (ia_state[p] != 0);
        end
        if (!busy) break;
      end
    end
    idle(4);
    check(32'(free_cells) == 0, $sformatf("free cells %0d with the buffer full", free_cells));
    check((fresh_next[0] == BANK_CELLS) && (fresh_next[1] == BANK_CELLS),
          "never-used cells left with the buffer full");
    for (int d = 0; d < NUM_PORTS; d++) begin
      egr_on[d] = 1'b1;
    end
    fill_budget = -1;
    wait_quiet(100_000);
    check_empty();
    reuse_allocs = 0;
    refuse_pct = 3;
    zero_pct = 5;
    ing_start = 1'b1;
    idle(3000);
    ing_start = 1'b0;
    wait_quiet(50_000);
    check(reuse_allocs > 0, "no freed cell was handed out again");
    check_empty();
    agents_on = 1'b0;
    end_test();
  endtask

  task automatic test_random(input string name, input int cycles, input int start, input int cells,
                             input int pct, input int urgent = 0);
    start_test(name);
    urgent_pct = urgent;
    start_pct = start;
    max_cells = cells;
    wr_pct = pct;
    req_pct = pct;
    pipe_pct = pct;
    alloc_pct = pct;
    run_agents(cycles);
    urgent_pct = 0;
    end_test();
  endtask

  task automatic test_reset_mid_traffic();
    int id;
    start_test("reset_mid_traffic");
    agents_on = 1'b1;
    ing_start = 1'b1;
    idle(rnd_range(1500, 4000));
    agents_on = 1'b0;
    ing_start = 1'b0;
    do_reset(4);
    // Last reset cycle: everything is back to reset
    begin_cycle();
    check_reset_outputs("after reset");
    rst_n = 1'b1;
    // A request in the first cycle after reset
    id = alloc_one_cell_frame(6, POOL_HEAD, 1'b0);
    end_cycle();
    begin_cycle();
    end_cycle();
    check(last_alloc_ok && (last_alloc_cell == cell_t'(0)), $sformatf(
          "first cell after reset %0d, expected 0", last_alloc_cell));
    for (int w = 0; w < WORDS_PER_CELL; w++) begin
      direct_write(6, cell_t'(0), w, 1'b0);
    end
    finish_now(id, 0);
    wait_credit(id);
    run_agents(3000);
    end_test();
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    rng_state = 32'h9E37_79B9 ^ unsigned'(seed);
    if (rng_state == 0) begin
      rng_state = 1;
    end
    $display("tb_buf: seed %0d", seed);
    for (int d = 0; d < NUM_PORTS; d++) begin
      egr_on[d] = 1'b1;
    end
    for (int c = 0; c < NUM_CELLS; c++) begin
      link_m[c] = '0;
      meta_m[c] = '0;
    end
    model_reset();
    agents_reset();
    test_name = "reset";
    idle(4);
    rst_n = 1'b1;
    idle(2);

    test_first_cycle_after_reset();
    test_lossless_read_first();
    test_lossless_table_first();
    test_head_read_together();
    test_class_across_sides();
    test_two_write_lanes();
    test_read_put_off();
    test_lossless_read_put_off();
    test_held_words();
    test_held_read_streams();
    test_lossless_two_lanes();
    test_oldest_first();
    test_urgent_first();
    test_urgent_against_writes();
    test_urgent_held_read();
    test_one_read_many_ports();
    test_multicast_release();
    test_fin_count_zero();
    test_link_collision();
    test_bank_alternation();
    test_release_burst();
    test_sent_release_beside_flushes();
    test_sent_backlog_beside_flushes();
    test_finish_burst();
    test_fresh_then_reuse();
    test_random("random_light", 20000, 10, 12, 80);
    test_random("random_backpressure", 20000, 30, 12, 35);
    test_random("random_short_frames", 20000, 60, 3, 90);
    test_random("random_urgent", 20000, 60, 6, 90, 20);
    test_reset_mid_traffic();

    $display("tb_buf: %0d passed, %0d failed", tests_passed, tests_failed);
    if (tests_failed > 0) begin
      $fatal(1, "tb_buf: %0d tests failed", tests_failed);
    end
    $finish;
  end

endmodule
