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
  localparam int unsigned RX_REC_LATENCY = 8;

  // port to stream analyzer, one record per good frame with a valid signature
  typedef struct packed {
    logic [STREAM_W-1:0] stream;
    logic [SEQ_W-1:0]    seq;
    logic [RX_LEN_W-1:0] len;
    logic                late;
    logic                lat_valid;
    logic [RX_LAT_W-1:0] latency;
  } stg_rx_rec_t;

endpackage
