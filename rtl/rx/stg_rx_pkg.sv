package stg_rx_pkg;

  import stg_pkg::*;

  // receive port limits
  localparam int unsigned RX_CANDIDATES = 4;
  localparam int unsigned RX_OFF_W = 8;
  localparam int unsigned RX_LEN_W = 14;
  localparam int unsigned RX_LAT_W = 32;
  localparam int unsigned RX_JITTER_W = 36;
  localparam int unsigned RX_WINDOW = 64;
  localparam int unsigned RX_COUNTER_W = 64;

  // cycles from the word that holds a frame's terminate at the receive pins to its record
  localparam int unsigned RX_REC_LATENCY = 11;

  // port to stream analyzer, one record per good frame with a valid signature
  typedef struct packed {
    logic [STREAM_W-1:0] stream;
    logic [SEQ_W-1:0]    seq;
    logic [RX_LEN_W-1:0] len;
    logic                late;
    logic                lat_valid;
    logic [RX_LAT_W-1:0] latency;
  } stg_rx_rec_t;

  // stream analyzer rows
  localparam int unsigned RX_FILL_W = 7;
  localparam int unsigned RX_TAG_W = 6;

  typedef struct packed {
    logic [RX_COUNTER_W-1:0] frames;
    logic [RX_COUNTER_W-1:0] bytes;
    logic [RX_COUNTER_W-1:0] late;
    logic [RX_COUNTER_W-1:0] lost;
    logic [RX_COUNTER_W-1:0] reordered;
    logic [RX_COUNTER_W-1:0] duplicate;
    logic [RX_COUNTER_W-1:0] beyond;
    logic [RX_LAT_W-1:0]     lat_min;
    logic [RX_LAT_W-1:0]     lat_max;
    logic [RX_COUNTER_W-1:0] lat_sum;
    logic [RX_COUNTER_W-1:0] lat_count;
    logic [RX_JITTER_W-1:0]  jitter;
  } stg_rx_figures_t;

  // figures and the sequence and latency state that is not reported
  typedef struct packed {
    stg_rx_figures_t      figures;
    logic [SEQ_W-1:0]     next_seq;
    logic [RX_WINDOW-1:0] window;
    logic [RX_FILL_W-1:0] fill;
    logic                 lat_seen;
    logic [RX_LAT_W-1:0]  lat_prev;
  } stg_rx_row_t;

  // record in a port queue, tagged with its arrival cycle
  typedef struct packed {
    stg_rx_rec_t         rec;
    logic [RX_TAG_W-1:0] tag;
  } stg_rx_queued_t;

endpackage
