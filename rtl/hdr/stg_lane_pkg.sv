package stg_lane_pkg;

  import stg_pkg::*;

  localparam int unsigned LINE_BYTES = LINE_DATA_W / 8;
  localparam int unsigned LINE_WORDS = LINE_DATA_W / 16;
  localparam int unsigned LAYOUT_OFF_W = 8;

  // layout of one template copy
  typedef struct packed {
    logic                 en;
    logic [1:0]           width_m1;
    logic [HDR_OFF_W-1:0] offset;
  } stg_mod_pos_t;

  typedef struct packed {
    logic [3:0]              flags;
    logic [LAYOUT_OFF_W-1:0] sig_off;
    logic [LAYOUT_OFF_W-1:0] udp_off;
    logic [LAYOUT_OFF_W-1:0] ipv4_off;
    logic [LAYOUT_OFF_W-1:0] hdr_len;
    stg_mod_pos_t [MODS-1:0] mod_pos;
  } stg_layout_t;

  // per-frame settings, valid from the frame's first line until the next first line
  typedef struct packed {
    stg_pay_mode_e     mode;
    logic [PRBS_W-1:0] prbs;
    logic [31:0]       word;
  } stg_lane_pay_t;

  typedef struct packed {
    logic [3:0] ipv4_pos;
    logic [3:0] udp_pos;
  } stg_lane_csum_t;

  typedef struct packed {
    stg_rec_t       rec;
    stg_lane_pay_t  pay;
    stg_lane_csum_t csum;
  } stg_hdr_frame_t;

  // one line of a frame, with the 16-bit words that each checksum sums
  typedef struct packed {
    logic                   first;
    logic                   last;
    logic [LINE_W-1:0]      index;
    logic [LINE_DATA_W-1:0] data;
    logic [LINE_BYTES-1:0]  head;
    logic [LINE_BYTES-1:0]  keep;
    logic [LINE_WORDS-1:0]  ipv4_words;
    logic [LINE_WORDS-1:0]  udp_words;
    logic [LINE_WORDS-1:0]  pseudo_words;
    logic                   hold_ipv4;
    logic                   hold_udp;
  } stg_hdr_line_t;

  function automatic logic [LINE_W:0] frame_lines(logic [LEN_W-1:0] len);
    logic [LEN_W:0] bytes;
    bytes = {1'b0, len} + (LEN_W + 1)'(LINE_BYTES - 1 - 4);
    return (LINE_W + 1)'(bytes >> 4);
  endfunction

endpackage
