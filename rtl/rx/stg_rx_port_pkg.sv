package stg_rx_port_pkg;

  import stg_pkg::*;
  import stg_rx_pkg::*;

  localparam int unsigned LANES = WIRE_W / 8;
  localparam int unsigned LANE_W = $clog2(LANES + 1);
  localparam int unsigned HALF_LANES = LANES / 2;

  // a frame reaches the limit after this many data words
  localparam int unsigned RX_LIMIT_BYTES = 16384;
  localparam int unsigned RX_LIMIT_WORDS = RX_LIMIT_BYTES / LANES;
  localparam int unsigned RX_INDEX_W = $clog2(RX_LIMIT_WORDS);
  localparam int unsigned RX_FRAME_LEN_W = RX_LEN_W + 1;

  // a signature at an even offset touches at most four words
  localparam int unsigned SIG_WORDS = 4;
  localparam int unsigned SIG_SHIFT_W = 2;
  localparam int unsigned SIG_W = 8 * SIG_BYTES;

  // register stages from the pins to the record
  localparam int unsigned RX_FRAME_STAGES = 2;
  localparam int unsigned RX_DATA_STAGES = 2;
  localparam int unsigned RX_SIG_STAGES = 6;
  localparam int unsigned RX_RECORD_STAGES = 1;

  // per-frame settings, taken at the start character
  typedef struct packed {
    logic [RX_CANDIDATES-1:0]               cand_en;
    logic [RX_CANDIDATES-1:0][RX_OFF_W-1:0] cand_off;
    logic [RX_LEN_W-1:0]                    max_len;
    logic [RX_LAT_W-1:0]                    lat_max;
  } stg_rx_settings_t;

  typedef struct packed {
    stg_rx_settings_t settings;
    stg_pin_t         arrival;
    stg_step_mark_t   mark;
    logic             preamble_ok;
  } stg_rx_frame_t;

  // how a frame ended
  typedef struct packed {
    logic preamble_cut;
    logic code_cut;
    logic limit;
    logic lag;
  } stg_rx_end_t;

  // one data word of a frame, in lane-0 alignment
  typedef struct packed {
    logic                  valid;
    logic                  last;
    logic [LANE_W-1:0]     bytes;
    logic [RX_INDEX_W-1:0] index;
    logic [WIRE_W-1:0]     data;
  } stg_rx_word_t;

  // which signature words of a candidate the data word holds
  typedef struct packed {
    logic [SIG_WORDS-1:0]   hit;
    logic [SIG_SHIFT_W-1:0] shift;
  } stg_rx_capture_t;

  // frame summary at the end of the data path
  typedef struct packed {
    logic                                valid;
    stg_rx_end_t                         how;
    stg_rx_frame_t                       frame;
    logic [31:0]                         crc;
    logic [RX_FRAME_LEN_W-1:0]           len;
    logic [RX_CANDIDATES-1:0][SIG_W-1:0] sig;
  } stg_rx_summary_t;

  // outcome of a frame, one counter each
  typedef struct packed {
    logic preamble;
    logic code;
    logic oversize;
    logic runt;
    logic fcs;
    logic good;
  } stg_rx_class_t;

  typedef struct packed {
    logic          valid;
    logic          lag;
    stg_rx_class_t frame_class;
    logic          signature;
    stg_rx_rec_t   rec;
  } stg_rx_result_t;

  // first control lane of a word, LANES when there is none
  function automatic logic [LANE_W-1:0] first_lane(logic [LANES-1:0] ctrl);
    logic [LANE_W-1:0] lane;
    lane = LANE_W'(LANES);
    for (int i = LANES - 1; i >= 0; i--) begin
      if (ctrl[i]) begin
        lane = LANE_W'(i);
      end
    end
    return lane;
  endfunction

  function automatic logic [7:0] lane_byte(logic [WIRE_W-1:0] data, logic [LANE_W-2:0] lane);
    return data[8*lane+:8];
  endfunction

endpackage
