module stg_rx_port_data
  import stg_pkg::*;
  import stg_rx_pkg::*;
  import stg_rx_port_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    input  stg_rx_word_t                        word,
    input  logic            [       WIRE_W-1:0] word_top,
    input  stg_rx_capture_t [RX_CANDIDATES-1:0] capture,
    input  logic                                end_valid,
    input  stg_rx_end_t                         end_how,
    input  stg_rx_frame_t                       end_frame,
    input  logic                                lo_cut,
    output stg_rx_summary_t                     summary,
    output logic                                summary_lo_cut
);

  localparam int unsigned HALF_W = WIRE_W / 2;

  // data share of the crc, a stage ahead of the loop
  stg_rx_word_t                                   word_q;
  stg_rx_capture_t [RX_CANDIDATES-1:0]            capture_q;
  logic                                           end_valid_q;
  stg_rx_end_t                                    end_how_q;
  stg_rx_frame_t                                  end_frame_q;
  logic                                           lo_cut_q;
  logic            [             31:0]            low_share_q;
  logic            [             31:0]            high_share_q;
  logic            [             31:0]            data_share;

  // crc loop and capture
  logic            [             31:0]            crc_q;
  logic            [             31:0]            state_share  [LANES+1];
  logic            [             31:0]            crc_final;
  logic            [RX_CANDIDATES-1:0][SIG_W-1:0] sig_q;
  logic            [RX_CANDIDATES-1:0][SIG_W-1:0] sig_next;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_q <= '0;
      capture_q <= '0;
      end_valid_q <= 1'b0;
      end_how_q <= '0;
      end_frame_q <= '0;
      lo_cut_q <= 1'b0;
      low_share_q <= '0;
      high_share_q <= '0;
    end else begin
      word_q <= word;
      capture_q <= capture;
      end_valid_q <= end_valid;
      end_how_q <= end_how;
      lo_cut_q <= lo_cut;
      if (end_valid) begin
        end_frame_q <= end_frame;
      end
      if (word.valid) begin
        low_share_q  <= crc32_bytes('0, {HALF_W'(0), word_top[HALF_W-1:0]}, LANES);
        high_share_q <= crc32_bytes('0, {word_top[WIRE_W-1:HALF_W], HALF_W'(0)}, LANES);
      end
    end
  end

  // state share for every byte count of the last word
  // The crc is linear, so the shares of the two halves of a word add up to the share of the word.
  // Each half has a shallower tree, and their sum sits beside the deeper register share.
  assign data_share = low_share_q ^ high_share_q;

  // The loop restarts from the last word of a frame, so the register needs no mux at a first word.
  for (genvar n = 0; n <= LANES; n++) begin : g_state_share
    assign state_share[n] = crc32_bytes(crc_q, '0, n);
  end

  always_comb begin
    crc_final = data_share;
    for (int n = 0; n <= LANES; n++) begin
      if (word_q.bytes == LANE_W'(n)) begin
        crc_final = state_share[n] ^ data_share;
      end
    end
  end

  // signature byte i is frame byte offset + i, in word (2 x shift + i) / 8 of the window
  always_comb begin
    sig_next = sig_q;
    for (int k = 0; k < RX_CANDIDATES; k++) begin
      for (int i = 0; i < SIG_BYTES; i++) begin
        for (int shift = 0; shift < SIG_WORDS; shift++) begin
          if ((capture_q[k].shift == SIG_SHIFT_W'(shift))
              && capture_q[k].hit[(2*shift+i)/LANES]) begin
            sig_next[k][SIG_W-1-8*i-:8] = word_q.data[8*((2*shift+i)%LANES)+:8];
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_q <= CRC32_INIT;
      sig_q <= '0;
      summary <= '0;
      summary_lo_cut <= 1'b0;
    end else begin
      if (word_q.valid) begin
        crc_q <= word_q.last ? CRC32_INIT : (state_share[LANES] ^ data_share);
      end
      sig_q <= sig_next;
      summary.valid <= end_valid_q;
      summary_lo_cut <= lo_cut_q;
      if (end_valid_q) begin
        summary.how   <= end_how_q;
        summary.frame <= end_frame_q;
        summary.crc   <= crc_final;
        summary.len   <= RX_FRAME_LEN_W'({word_q.index, 3'b000}) + RX_FRAME_LEN_W'(word_q.bytes);
        summary.sig   <= sig_next;
      end
    end
  end

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */
  bytes_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    word_q.valid |-> (32'(word_q.bytes) <= LANES))
  else $error("stg_rx_port_data: byte count past the word");

  partial_only_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    (word_q.valid && !word_q.last) |-> (32'(word_q.bytes) == LANES))
  else $error("stg_rx_port_data: partial word inside a frame");

  crc_restarted :
  assert property (@(posedge clk) disable iff (!rst_n)
    (word_q.valid && (word_q.index == '0)) |-> (crc_q == CRC32_INIT))
  else $error("stg_rx_port_data: frame begun on a crc that did not restart");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
