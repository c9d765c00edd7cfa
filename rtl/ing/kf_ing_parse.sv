// Ingress front end: frame delineation, header parse and classification
//
// We accept one AXI beat per cycle and give every frame that starts with RX_EN
// set a slot, which holds what we learn about the frame until its descriptor
// leaves. The first 24 bytes are kept, and the frame is classified with the
// beat that completes its EtherType (the fourth beat of an untagged frame, the
// fifth with one tag, the sixth with a VLAN and an HSR tag), which is when the
// start-of-frame request goes to admission. The redundancy mode is taken with
// the first beat and decides the header search for the whole frame. Drop
// causes are kept as separate flags and ranked only when the descriptor is
// built, because they turn up in any order over the frame.
module kf_ing_parse
  import kf_tm_pkg::*;
#(
    parameter  int PORT   = 0,
    parameter  int SLOTS  = 4,
    localparam int SLOT_W = $clog2(SLOTS)
) (
    input logic i_clk,
    input logic i_rst_n,
    // Only this port's settings and the classification fields are used
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic i_init_done,

    // Received beats, registered at the port entry
    input  logic                        i_tvalid,
    output logic                        o_ready,
    input  logic       [ BEAT_BITS-1:0] i_tdata,
    input  logic       [BEAT_BYTES-1:0] i_tkeep,
    input  logic                        i_tlast,
    input  logic       [           1:0] i_tuser,
    input  port_mask_t                  i_tdest,

    // Start of frame
    output logic     o_sof_valid,
    output sof_req_t o_sof_req,
    input  logic     i_sof_rsp_valid,
    input  logic     i_sof_admit,

    // Beats to store
    input  logic                 i_room,
    output logic                 o_beat_valid,
    output logic [   SLOT_W-1:0] o_beat_slot,
    output len_t                 o_beat_offset,
    output logic [BEAT_BITS-1:0] o_beat_data,
    output logic                 o_beat_last,

    // Frame slots
    output logic                o_open,
    output logic   [SLOT_W-1:0] o_open_slot,
    output cells_t [ SLOTS-1:0] o_want,
    output logic   [ SLOTS-1:0] o_stop,
    output logic   [ SLOTS-1:0] o_used,
    output logic   [ SLOTS-1:0] o_lossless,
    output logic   [ SLOTS-1:0] o_pausing,
    output class_t [ SLOTS-1:0] o_tclass,
    output logic                o_lossless_held,

    // Oldest slot, closed when its descriptor is taken
    output logic               o_oldest_done,
    output logic  [SLOT_W-1:0] o_oldest_slot,
    output desc_t              o_oldest_desc,
    input  logic               i_close
);

  localparam int START_BIT = 0;
  localparam int ERROR_BIT = 1;
  localparam int HDR_BEATS = 6;
  localparam int HDR_BITS = HDR_BEATS * BEAT_BITS;
  localparam int BEAT_CNT_W = $clog2(HDR_BEATS + 1);
  localparam int TRAILER_BYTES = 6;
  localparam int TAIL_BYTES = TRAILER_BYTES - 1;
  localparam int TAIL_BITS = 8 * TAIL_BYTES;
  localparam int TRAILER_BITS = 8 * TRAILER_BYTES;
  localparam int CELL_SHIFT = $clog2(CELL_BYTES);
  localparam int COUNT_W = $clog2(SLOTS + 1);
  localparam int CHECK_W = LEN_W + 2;
  localparam logic IS_EDGE = (PORT < NUM_EDGE);

  // Slot numbers wrap
  if ((1 << SLOT_W) != SLOTS) begin : g_slots_pow2
    $error("SLOTS must be a power of two");
  end

  // Header byte positions
  localparam int SA_POS = 6;
  localparam int ETYPE_POS = 12;
  localparam int TCI_POS = 14;
  localparam int VLAN_ETYPE_POS = 16;
  localparam int HSR_SEQ_POS = 16;
  localparam int HSR_ETYPE_POS = 18;
  localparam int VLAN_TAG_BYTES = 4;
  localparam int ETH_HDR_BYTES = 14;
  localparam int PCP_LSB = 5;
  localparam int ETYPE_BEAT = ETYPE_POS / BEAT_BYTES;

  // Drop causes, ranked in this order
  typedef struct packed {
    logic cut;
    logic error;
    logic framing;
    logic too_long;
    logic nodest;
    logic refused;
  } causes_t;

  typedef struct packed {
    logic       done;
    logic       sof_pend;
    logic       admitted;
    causes_t    causes;
    cells_t     want;
    port_mask_t dest;
    len_t       len;
    prio_t      prio;
    class_t     tclass;
    logic       lossless;
    logic       pausing;
    logic       vlan;
    red_kind_t  red;
    seq_t       red_seq;
    mac_t       sa;
    red_mode_t  mode;
  } slot_t;

  function automatic drop_t drop_reason(input causes_t causes);
    if (causes.cut) drop_reason = DROP_FRAMING;
    else if (causes.error) drop_reason = DROP_ERROR;
    else if (causes.framing) drop_reason = DROP_FRAMING;
    else if (causes.too_long) drop_reason = DROP_LONG;
    else if (causes.nodest) drop_reason = DROP_NODEST;
    else if (causes.refused) drop_reason = DROP_REFUSED;
    else drop_reason = DROP_NONE;
  endfunction

  function automatic logic [15:0] field16(input logic [HDR_BITS-1:0] bytes, input int pos);
    field16 = {bytes[8*pos+:8], bytes[8*pos+8+:8]};
  endfunction

  // Registers
  slot_t      [              SLOTS-1:0]                slot_r;
  slot_t      [              SLOTS-1:0]                slot_nxt;
  logic       [             SLOT_W-1:0]                alloc_r;
  logic       [             SLOT_W-1:0]                alloc_nxt;
  logic       [             SLOT_W-1:0]                oldest_r;
  logic       [             SLOT_W-1:0]                oldest_nxt;
  logic       [            COUNT_W-1:0]                count_r;
  logic       [            COUNT_W-1:0]                count_nxt;
  logic       [             SLOT_W-1:0]                used_rank;
  logic                                                room_r;
  logic                                                room_nxt;
  logic                                                in_frame_r;
  logic                                                in_frame_nxt;
  logic                                                recorded_r;
  logic                                                recorded_nxt;
  logic       [             SLOT_W-1:0]                cur_slot_r;
  logic       [             SLOT_W-1:0]                cur_slot_nxt;
  len_t                                                len_r;
  len_t                                                len_nxt;
  logic       [         BEAT_CNT_W-1:0]                beat_r;
  logic       [         BEAT_CNT_W-1:0]                beat_nxt;
  len_t                                                max_len_r;
  len_t                                                max_len_nxt;
  logic                                                trust_r;
  logic                                                trust_nxt;
  logic                                                pause_en_r;
  logic                                                pause_en_nxt;
  prio_t                                               def_prio_r;
  prio_t                                               def_prio_nxt;
  red_mode_t                                           mode_r;
  red_mode_t                                           mode_nxt;
  logic       [          HDR_BEATS-1:0][BEAT_BITS-1:0] hdr_r;
  logic       [          HDR_BEATS-1:0][BEAT_BITS-1:0] hdr_nxt;
  logic       [          TAIL_BITS-1:0]                tail_r;
  logic       [          TAIL_BITS-1:0]                tail_nxt;
  logic                                                sof_valid_r;
  logic                                                sof_valid_nxt;
  sof_req_t                                            sof_req_r;
  sof_req_t                                            sof_req_nxt;
  logic       [             SLOT_W-1:0]                sof_slot_r;
  logic       [             SLOT_W-1:0]                sof_slot_nxt;

  // Slot position behind the oldest
  logic       [              SLOTS-1:0][   SLOT_W-1:0] slot_rank;

  // Beat decode
  logic                                                accept;
  logic                                                start;
  logic                                                open;
  logic                                                cut;
  logic                                                beat_in;
  logic       [             SLOT_W-1:0]                slot;
  causes_t                                             cur_causes;
  logic       [          BEAT_BITS-1:0]                data;
  logic       [                    2:0]                beat_bytes;
  len_t                                                offset;
  logic       [                LEN_W:0]                len_sum;
  len_t                                                new_len;
  logic       [         BEAT_CNT_W-1:0]                beat_idx;
  len_t                                                limit;
  port_mask_t                                          dest_first;
  logic                                                keep_ok;
  logic                                                framing_now;
  logic                                                long_now;
  logic                                                error_now;
  logic                                                refused_now;
  logic                                                stop_now;
  logic                                                boundary;

  // Header and classification
  logic       [          HDR_BEATS-1:0][BEAT_BITS-1:0] hdr_view;
  logic       [           HDR_BITS-1:0]                hdr_bytes;
  logic       [                   15:0]                etype_outer;
  logic                                                vlan_now;
  logic       [                   15:0]                etype_next;
  logic                                                hsr_now;
  seq_t                                                hsr_seq;
  logic       [         BEAT_CNT_W-1:0]                class_beat;
  logic                                                class_point;
  logic       [                   15:0]                etype_class;
  logic                                                port_trust;
  logic                                                port_pause_en;
  prio_t                                               port_def_prio;
  red_mode_t                                           frame_mode;
  prio_t                                               prio_now;
  class_t                                              tclass_now;
  logic                                                lossless_now;
  mac_t                                                sa_now;

  // Trailer
  logic       [TAIL_BITS+BEAT_BITS-1:0]                tail_view;
  // The LAN id is not needed at ingress
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [       TRAILER_BITS-1:0]                trailer;
  /* verilator lint_on UNUSEDSIGNAL */
  seq_t                                                prp_seq;
  logic       [                   11:0]                prp_lsdu;
  logic       [                   15:0]                prp_suffix;
  logic                                                prp_vlan;
  logic                                                prp_match;

  // Beat acceptance
  assign o_ready = i_init_done && i_room && room_r;
  assign accept = i_tvalid && o_ready;
  assign start = accept && i_tuser[START_BIT];
  assign open = start && i_cfg.port[PORT].rx_en;
  assign cut = start && in_frame_r && recorded_r;
  assign beat_in = open || (accept && !i_tuser[START_BIT] && in_frame_r && recorded_r);
  assign slot = open ? alloc_r : cur_slot_r;
  assign cur_causes = slot_r[cur_slot_r].causes;

  // Keep-masked data and length
  always_comb begin
    beat_bytes = '0;
    for (int i = 0; i < BEAT_BYTES; i++) begin
      data[8*i+:8] = i_tkeep[i] ? i_tdata[8*i+:8] : 8'h00;
      beat_bytes   = beat_bytes + 3'(i_tkeep[i]);
    end
    offset   = open ? '0 : len_r;
    len_sum  = {1'b0, offset} + (LEN_W + 1)'(beat_bytes);
    new_len  = len_sum[LEN_W] ? '1 : len_sum[LEN_W-1:0];
    beat_idx = open ? '0 : beat_r;
  end

  // Port settings and the mode are taken at the first beat. The limit is
  // clamped to the 12-cell frame so a stray MAX_LEN can never ask for a
  // thirteenth cell.
  always_comb begin
    dest_first = i_tdest & i_cfg.port[PORT].fwd_mask & ~(port_mask_t'(1) << PORT);
    limit = max_len_r;
    port_trust = trust_r;
    port_pause_en = pause_en_r;
    port_def_prio = def_prio_r;
    frame_mode = mode_r;
    if (open) begin
      limit = (32'(i_cfg.max_len) > MAX_LEN_CEIL) ? len_t'(MAX_LEN_CEIL) : i_cfg.max_len;
      port_trust = i_cfg.port[PORT].trust;
      port_pause_en = i_cfg.port[PORT].pause_en;
      port_def_prio = i_cfg.port[PORT].def_prio;
      frame_mode = i_cfg.red_mode;
    end
  end

  // Drop conditions of this beat
  always_comb begin
    keep_ok = i_tlast ? ((i_tkeep != '0) && ((i_tkeep & (i_tkeep + 1'b1)) == '0)) : (i_tkeep == '1);
    framing_now = !keep_ok || (i_tlast && (32'(new_len) < MIN_LEN));
    long_now = new_len > limit;
    error_now = i_tlast && i_tuser[ERROR_BIT];
    refused_now = !open && i_sof_rsp_valid && !i_sof_admit && (sof_slot_r == cur_slot_r);
    stop_now = framing_now || long_now || error_now || (open ? (dest_first == '0) :
        ((cur_causes != '0) || refused_now));
    boundary = !open && (offset[CELL_SHIFT-1:0] == '0);
  end

  // Header view with this beat in place
  always_comb begin
    for (int b = 0; b < HDR_BEATS; b++) begin
      if (32'(beat_idx) == b) hdr_view[b] = data;
      else if (open) hdr_view[b] = '0;
      else hdr_view[b] = hdr_r[b];
    end
    hdr_bytes = hdr_view;
  end

  // Tags
  always_comb begin
    etype_outer = field16(hdr_bytes, ETYPE_POS);
    vlan_now = (etype_outer == ETYPE_VLAN);
    etype_next = vlan_now ? field16(hdr_bytes, VLAN_ETYPE_POS) : etype_outer;
    hsr_now = (frame_mode == MODE_HSR) && (etype_next == ETYPE_HSR);
    if (vlan_now) begin
      hsr_seq = field16(hdr_bytes, HSR_SEQ_POS + VLAN_TAG_BYTES);
      etype_class = hsr_now ? field16(hdr_bytes, HSR_ETYPE_POS + VLAN_TAG_BYTES) : etype_next;
    end else begin
      hsr_seq = field16(hdr_bytes, HSR_SEQ_POS);
      etype_class = hsr_now ? field16(hdr_bytes, HSR_ETYPE_POS) : etype_next;
    end
    for (int i = 0; i < MAC_W / 8; i++) begin
      sa_now[MAC_W-8-8*i+:8] = hdr_bytes[8*(SA_POS+i)+:8];
    end
  end

  // Class point. Bytes not yet in read as zero, so a tag is only seen once
  // its EtherType is in, and the point moves one beat further for each tag.
  // A frame that ends before it is classified with its last beat.
  always_comb begin
    class_beat  = BEAT_CNT_W'(ETYPE_BEAT) + BEAT_CNT_W'(vlan_now) + BEAT_CNT_W'(hsr_now);
    class_point = beat_in && ((beat_idx == class_beat) || (i_tlast && (beat_idx < class_beat)));
  end

  // Priority and class
  always_comb begin
    prio_now = (port_trust && vlan_now) ? hdr_bytes[8*TCI_POS+PCP_LSB+:PRIO_W] : port_def_prio;
    if (i_cfg.goose.en && (etype_class == i_cfg.goose.etype)) prio_now = i_cfg.goose.prio;
    else if (i_cfg.sv.en && (etype_class == i_cfg.sv.etype)) prio_now = i_cfg.sv.prio;
    else if (i_cfg.ptp.en && (etype_class == i_cfg.ptp.etype)) prio_now = i_cfg.ptp.prio;
    tclass_now   = i_cfg.prio_class[prio_now];
    lossless_now = i_cfg.lossless[tclass_now];
  end

  // PRP trailer in the last six bytes, five held from earlier beats
  always_comb begin
    tail_view = {data, tail_r};
    case (i_tkeep)
      4'b0001: trailer = tail_view[0+:TRAILER_BITS];
      4'b0011: trailer = tail_view[8+:TRAILER_BITS];
      4'b0111: trailer = tail_view[16+:TRAILER_BITS];
      default: trailer = tail_view[24+:TRAILER_BITS];
    endcase
    prp_seq = {trailer[7:0], trailer[15:8]};
    prp_lsdu = {trailer[19:16], trailer[31:24]};
    prp_suffix = {trailer[39:32], trailer[47:40]};
    prp_vlan = class_point ? vlan_now : slot_r[cur_slot_r].vlan;
    prp_match = (frame_mode == MODE_PRP) && (prp_suffix == PRP_SUFFIX) &&
        (CHECK_W'(prp_lsdu) + CHECK_W'(ETH_HDR_BYTES) + (prp_vlan ? CHECK_W'(VLAN_TAG_BYTES) : '0)
        == CHECK_W'(new_len));
  end

  // Frame tracking
  always_comb begin
    in_frame_nxt = in_frame_r;
    recorded_nxt = recorded_r;
    cur_slot_nxt = cur_slot_r;
    len_nxt      = len_r;
    beat_nxt     = beat_r;
    max_len_nxt  = max_len_r;
    trust_nxt    = trust_r;
    pause_en_nxt = pause_en_r;
    def_prio_nxt = def_prio_r;
    mode_nxt     = mode_r;
    hdr_nxt      = hdr_r;
    tail_nxt     = tail_r;

    if (start) begin
      in_frame_nxt = !i_tlast;
      recorded_nxt = i_cfg.port[PORT].rx_en;
      cur_slot_nxt = alloc_r;
    end else if (accept && i_tlast) begin
      in_frame_nxt = 1'b0;
    end

    if (beat_in) begin
      len_nxt      = new_len;
      beat_nxt     = (32'(beat_idx) == HDR_BEATS) ? beat_idx : beat_idx + 1'b1;
      max_len_nxt  = limit;
      trust_nxt    = port_trust;
      pause_en_nxt = port_pause_en;
      def_prio_nxt = port_def_prio;
      mode_nxt     = frame_mode;
      hdr_nxt      = hdr_view;
      tail_nxt     = tail_view[TAIL_BITS+BEAT_BITS-1:BEAT_BITS];
    end
  end

  // Slot updates
  always_comb begin
    slot_nxt = slot_r;

    // Frame cut short by a start bit
    if (cut) begin
      slot_nxt[cur_slot_r].causes.cut = 1'b1;
      slot_nxt[cur_slot_r].done = 1'b1;
    end

    // Admission answer. A lossless frame has already counted its first cell.
    if (i_sof_rsp_valid) begin
      slot_nxt[sof_slot_r].sof_pend = 1'b0;
      if (i_sof_admit) begin
        slot_nxt[sof_slot_r].admitted = 1'b1;
        if (!slot_r[sof_slot_r].lossless) begin
          slot_nxt[sof_slot_r].want = slot_nxt[sof_slot_r].want + 1'b1;
        end
      end else begin
        slot_nxt[sof_slot_r].causes.refused = 1'b1;
      end
    end

    // New frame
    if (open) begin
      slot_nxt[alloc_r]               = '0;
      slot_nxt[alloc_r].dest          = dest_first;
      slot_nxt[alloc_r].causes.nodest = (dest_first == '0);
      slot_nxt[alloc_r].mode          = i_cfg.red_mode;
    end

    // Frame beat
    if (beat_in) begin
      slot_nxt[slot].len             = new_len;
      slot_nxt[slot].causes.framing  = slot_nxt[slot].causes.framing || framing_now;
      slot_nxt[slot].causes.too_long = slot_nxt[slot].causes.too_long || long_now;
      slot_nxt[slot].causes.error    = slot_nxt[slot].causes.error || error_now;
      if (class_point) begin
        slot_nxt[slot].prio     = prio_now;
        slot_nxt[slot].tclass   = tclass_now;
        slot_nxt[slot].lossless = lossless_now;
        slot_nxt[slot].pausing  = IS_EDGE && port_pause_en && lossless_now;
        slot_nxt[slot].vlan     = vlan_now;
        slot_nxt[slot].sa       = sa_now;
        if (hsr_now) begin
          slot_nxt[slot].red     = RED_HSR;
          slot_nxt[slot].red_seq = hsr_seq;
        end
        slot_nxt[slot].sof_pend = !stop_now;
      end

      // Admission always admits a lossless frame, so its first cell is asked
      // for with the start request rather than after the answer. That wins
      // cycles for a short lossless frame whose port waits behind the other
      // ports' cell grants. The next cell of any frame is asked for only when
      // its first byte is in, because a frame that ends at the boundary must
      // not be charged a cell it never fills.
      if (class_point && lossless_now && !stop_now) begin
        slot_nxt[slot].want = slot_nxt[slot].want + 1'b1;
      end
      if (boundary && slot_r[slot].admitted && !stop_now) begin
        slot_nxt[slot].want = slot_nxt[slot].want + 1'b1;
      end
      if (i_tlast) begin
        slot_nxt[slot].done = 1'b1;
        if (prp_match) begin
          slot_nxt[slot].red     = RED_PRP;
          slot_nxt[slot].red_seq = prp_seq;
        end
      end
    end
  end

  // Start-of-frame request
  always_comb begin
    sof_valid_nxt = class_point && !stop_now;
    sof_req_nxt   = sof_req_r;
    sof_slot_nxt  = sof_slot_r;
    if (sof_valid_nxt) begin
      sof_req_nxt.tclass = tclass_now;
      sof_req_nxt.lossless = lossless_now;
      sof_req_nxt.dest = open ? dest_first : slot_r[cur_slot_r].dest;
      sof_slot_nxt = slot;
    end
  end

  // Slot ring
  always_comb begin
    alloc_nxt  = open ? alloc_r + 1'b1 : alloc_r;
    oldest_nxt = i_close ? oldest_r + 1'b1 : oldest_r;
    count_nxt  = count_r + COUNT_W'(open) - COUNT_W'(i_close);
    room_nxt   = (32'(count_nxt) < SLOTS);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_r      <= '0;
      alloc_r     <= '0;
      oldest_r    <= '0;
      count_r     <= '0;
      room_r      <= 1'b0;
      in_frame_r  <= 1'b0;
      recorded_r  <= 1'b0;
      cur_slot_r  <= '0;
      len_r       <= '0;
      beat_r      <= '0;
      max_len_r   <= '0;
      trust_r     <= 1'b0;
      pause_en_r  <= 1'b0;
      def_prio_r  <= '0;
      mode_r      <= MODE_OFF;
      tail_r      <= '0;
      sof_valid_r <= 1'b0;
      sof_req_r   <= '0;
      sof_slot_r  <= '0;
    end else begin
      slot_r      <= slot_nxt;
      alloc_r     <= alloc_nxt;
      oldest_r    <= oldest_nxt;
      count_r     <= count_nxt;
      room_r      <= room_nxt;
      in_frame_r  <= in_frame_nxt;
      recorded_r  <= recorded_nxt;
      cur_slot_r  <= cur_slot_nxt;
      len_r       <= len_nxt;
      beat_r      <= beat_nxt;
      max_len_r   <= max_len_nxt;
      trust_r     <= trust_nxt;
      pause_en_r  <= pause_en_nxt;
      def_prio_r  <= def_prio_nxt;
      mode_r      <= mode_nxt;
      tail_r      <= tail_nxt;
      sof_valid_r <= sof_valid_nxt;
      sof_req_r   <= sof_req_nxt;
      sof_slot_r  <= sof_slot_nxt;
    end
  end

  // Header bytes need no reset, the view zeroes them at each frame start
  always_ff @(posedge i_clk) begin
    hdr_r <= hdr_nxt;
  end

  // Outputs
  assign o_sof_valid   = sof_valid_r;
  assign o_sof_req     = sof_req_r;
  assign o_beat_valid  = beat_in && !stop_now;
  assign o_beat_slot   = slot;
  assign o_beat_offset = offset;
  assign o_beat_data   = data;
  assign o_beat_last   = i_tlast;
  assign o_open        = open;
  assign o_open_slot   = alloc_r;
  assign o_oldest_slot = oldest_r;
  assign o_oldest_done = (count_r != '0) && slot_r[oldest_r].done && !slot_r[oldest_r].sof_pend;

  // Lossless frame in any slot in use, classified and with no drop cause
  always_comb begin
    o_lossless_held = 1'b0;
    for (int s = 0; s < SLOTS; s++) begin
      slot_rank[s] = SLOT_W'(s) - oldest_r;
      if ((COUNT_W'(slot_rank[s]) < count_r) && slot_r[s].lossless && (slot_r[s].causes == '0)) begin
        o_lossless_held = 1'b1;
      end
    end
  end

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      used_rank     = SLOT_W'(s) - oldest_r;
      o_used[s]     = (COUNT_W'(used_rank) < count_r);
      o_want[s]     = slot_r[s].want;
      o_stop[s]     = (slot_r[s].causes != '0);
      o_lossless[s] = slot_r[s].lossless;
      o_pausing[s]  = slot_r[s].pausing;
      o_tclass[s]   = slot_r[s].tclass;
    end
  end

  always_comb begin
    o_oldest_desc          = '0;
    o_oldest_desc.src      = port_t'(PORT);
    o_oldest_desc.dest     = slot_r[oldest_r].dest;
    o_oldest_desc.len      = slot_r[oldest_r].len;
    o_oldest_desc.prio     = slot_r[oldest_r].prio;
    o_oldest_desc.tclass   = slot_r[oldest_r].tclass;
    o_oldest_desc.lossless = slot_r[oldest_r].lossless;
    o_oldest_desc.pausing  = slot_r[oldest_r].pausing;
    o_oldest_desc.drop     = drop_reason(slot_r[oldest_r].causes);
    o_oldest_desc.vlan     = slot_r[oldest_r].vlan;
    o_oldest_desc.red      = slot_r[oldest_r].red;
    o_oldest_desc.red_seq  = slot_r[oldest_r].red_seq;
    o_oldest_desc.sa       = slot_r[oldest_r].sa;
    o_oldest_desc.mode     = slot_r[oldest_r].mode;
  end

`ifndef SYNTHESIS
  // Admission answers exactly one cycle after the request
  a_sof_answer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sof_rsp_valid == $past(o_sof_valid));

  // A slot is only opened while one is free and only closed while one is in use
  a_open_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) open |-> (32'(count_r) < SLOTS));
  a_close_used :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_close |-> o_oldest_done);

  // The next cell of a frame is only wanted once admission has answered, and
  // a lossless frame, which has its first cell already, is always admitted
  a_boundary_admitted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (beat_in && boundary && !stop_now) |-> (slot_r[slot].admitted && !slot_r[slot].sof_pend));
  a_lossless_admitted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_sof_rsp_valid && slot_r[sof_slot_r].lossless) |-> i_sof_admit);

  // Never more cells than the longest frame needs
  for (genvar s = 0; s < SLOTS; s++) begin : g_slot_check
    a_want_max :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        32'(slot_r[s].want) <= MAX_FRAME_CELLS);
  end

  // A frame keeps the mode of its first beat, and only that mode's header
  // is recognized
  a_mode_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (beat_in && !open) |-> (frame_mode == slot_r[slot].mode));
  a_header_of_mode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((o_oldest_desc.red != RED_HSR) || (o_oldest_desc.mode == MODE_HSR)) &&
      ((o_oldest_desc.red != RED_PRP) || (o_oldest_desc.mode == MODE_PRP)));
`endif

endmodule
