// Egress port types shared by the reader, editor and output stage
package kf_egr_pkg;
  import kf_tm_pkg::*;

  // Frame layout
  localparam int DA_SA_BYTES = 12;
  localparam int VLAN_TAG_BYTES = 4;
  localparam int HSR_TAG_BYTES = 6;
  localparam int PRP_TRAILER_BYTES = 6;
  localparam int HDR_MAX_BYTES = VLAN_TAG_BYTES + HSR_TAG_BYTES;
  localparam int HDR_IDX_W = $clog2(HDR_MAX_BYTES);
  localparam int TRAILER_IDX_W = $clog2(PRP_TRAILER_BYTES);
  localparam int ETH_HDR_BYTES = 14;
  localparam int LSDU_W = 12;

  // Word and beat positions
  localparam int FRAME_WORDS_W = $clog2(MAX_LEN_CEIL / WORD_BYTES + 1);
  localparam int WORD_OFFSET_W = $clog2(WORD_BYTES);

  typedef logic [FRAME_WORDS_W-1:0] frame_words_t;

  // A port takes its next frame once the frames it has taken have at most
  // this many edited bytes left to hand to the MAC. The window has to cover
  // the reads of the next frame when all ports pick in the same cycle, or
  // the ports fall behind 1 Gb/s.
  localparam int PICK_WINDOW_BYTES = 8;
  localparam int SEND_BYTES_W = LEN_W + 1;

  // A 1 Gb/s line in 1/25 cycle units, in which a byte takes 16 and a cycle
  // 25. The preamble, FCS and gap after a frame add 24 byte times.
  localparam int LINE_CYCLE = 25;
  localparam int LINE_BYTE = 16;
  localparam int LINE_FRAME_GAP = 24 * LINE_BYTE;
  localparam int LINE_W = 16;
  localparam int SCHED_W = 20;

  typedef logic [LINE_W-1:0] line_t;
  typedef logic signed [SCHED_W-1:0] sched_t;

  // Port settings taken with each frame from the queue
  typedef struct packed {
    vlan_mode_t  vlan_mode;
    logic        pcp_remark;
    logic [11:0] def_vid;
    logic [3:0]  red_id;
  } egr_cfg_t;

  // Edit of one frame, in output byte positions. The header region
  // [DA_SA_BYTES, hdr_end) is built, the body [hdr_end, body_end) is copied
  // from input position (output position + shift), then zero padding up to
  // pad_end and the PRP trailer up to len_out. The shift is kept modulo the
  // word size, which is all the word offset needs.
  typedef struct packed {
    frame_words_t             in_words;
    logic [WORD_OFFSET_W-1:0] shift;
    len_t                     hdr_end;
    len_t                     body_end;
    len_t                     pad_end;
    len_t                     len_out;
    logic                     tag_out;
    logic                     tag_keep;
    logic                     remark;
    prio_t                    prio;
    logic [11:0]              vid;
    logic [3:0]               red_id;
    logic [LSDU_W-1:0]        lsdu;
    seq_t                     seq;
  } egr_plan_t;

  typedef struct packed {
    logic [BEAT_BITS-1:0]  data;
    logic [BEAT_BYTES-1:0] keep;
    logic                  last;
    logic                  aborted;
    len_t                  len;
  } egr_beat_t;

endpackage
