module stg_rx_port_frame
  import stg_pkg::*;
  import stg_rx_pkg::*;
  import stg_rx_port_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 enable,
    input  stg_rx_settings_t                     settings,
    input  stg_pin_t                             pin,
    input  stg_step_mark_t                       step_mark,
    input  logic             [       WIRE_W-1:0] gmii_rxd,
    input  logic             [        LANES-1:0] gmii_rxc,
    output stg_rx_word_t                         word,
    output logic             [       WIRE_W-1:0] word_top,
    output stg_rx_capture_t  [RX_CANDIDATES-1:0] capture,
    output logic                                 end_valid,
    output stg_rx_end_t                          end_how,
    output stg_rx_frame_t                        end_frame,
    output logic                                 lo_cut
);

  typedef enum logic [1:0] {
    RX_IDLE = 2'd0,
    RX_DATA = 2'd1,
    RX_DROP = 2'd2
  } rx_state_e;

  localparam logic [8*(LANES-2)-1:0] PREAMBLE = {(LANES - 2) {GMII_PREAMBLE}};
  localparam logic [LANES-1:0] AFTER_START = {{(LANES - 1) {1'b1}}, 1'b0};

  // registered pins and the upper half of the word before
  logic           [    WIRE_W-1:0] rxd_q;
  logic           [     LANES-1:0] rxc_q;
  stg_pin_t                        pin_q;
  stg_step_mark_t                  mark_q;
  logic           [  WIRE_W/2-1:0] upper_data_q;
  logic           [HALF_LANES-1:0] upper_ctrl_q;
  stg_pin_t                        upper_pin_q;
  stg_step_mark_t                  upper_mark_q;

  // words seen since the reset
  logic                            rxd_seen_q;
  logic                            before_seen_q;

  // frame state
  rx_state_e                       state_q;
  logic                            shifted_q;
  logic                            upper_free_q;
  logic           [RX_INDEX_W-1:0] index_q;
  stg_rx_frame_t                   frame_q;

  // two views of the current word
  logic           [    WIRE_W-1:0] view0_data;
  logic           [     LANES-1:0] view0_ctrl;
  logic           [    WIRE_W-1:0] view4_data;
  logic           [     LANES-1:0] view4_ctrl;
  logic           [    WIRE_W-1:0] run_data;
  logic           [     LANES-1:0] run_ctrl;

  logic                            running;
  logic           [    LANE_W-1:0] run_lane;
  logic                            run_end;
  logic                            run_end_before;
  logic                            run_end_lower;
  logic                            run_term;
  logic                            limit_hit;

  logic                            start4;
  logic           [    LANE_W-1:0] start4_lane;
  logic                            start4_cut;
  logic                            start4_cut_before;
  logic                            start4_term_lower;
  logic                            start4_values_ok;

  logic                            lower_free;
  logic                            start0;
  logic           [    LANE_W-1:0] start0_lane;
  logic                            start0_cut;
  logic                            start0_term_lower;
  logic                            start0_values_ok;

  logic                            upper_free_next;

  assign view0_data = rxd_q;
  assign view0_ctrl = rxc_q;
  assign view4_data = {rxd_q[WIRE_W/2-1:0], upper_data_q};
  assign view4_ctrl = {rxc_q[HALF_LANES-1:0], upper_ctrl_q};
  assign run_data = shifted_q ? view4_data : view0_data;
  assign run_ctrl = shifted_q ? view4_ctrl : view0_ctrl;

  // frame in progress: first control character ends it
  assign running = (state_q != RX_IDLE);
  assign run_lane = first_lane(run_ctrl);
  assign run_end = running && (run_lane != LANE_W'(LANES));
  assign run_end_before = shifted_q && (run_lane < LANE_W'(HALF_LANES));
  assign run_end_lower = shifted_q ? (run_lane >= LANE_W'(HALF_LANES))
      : (run_lane < LANE_W'(HALF_LANES));
  assign run_term = (lane_byte(run_data, run_lane[LANE_W-2:0]) == GMII_TERM);
  assign limit_hit = (state_q == RX_DATA) && !run_end
      && (index_q == RX_INDEX_W'(RX_LIMIT_WORDS - 1));

  // start in lane 4 of the word before
  assign start4 = (state_q == RX_IDLE) && upper_free_q && enable && view4_ctrl[0]
      && (view4_data[7:0] == GMII_START);
  assign start4_lane = first_lane(view4_ctrl & AFTER_START);
  assign start4_cut = start4 && (start4_lane != LANE_W'(LANES));
  assign start4_cut_before = start4_cut && (start4_lane < LANE_W'(HALF_LANES));
  assign start4_term_lower = start4_cut && !start4_cut_before && (lane_byte(
      view4_data, start4_lane[LANE_W-2:0]
  ) == GMII_TERM);
  assign start4_values_ok = (view4_data[WIRE_W-1-:8] == GMII_SFD)
      && (view4_data[WIRE_W-9:8] == PREAMBLE);

  // start in lane 0, also right after a frame that ended in the word before
  assign lower_free = ((state_q == RX_IDLE) && !start4) || (run_end && run_end_before)
      || start4_cut_before;
  assign start0 = lower_free && enable && view0_ctrl[0] && (view0_data[7:0] == GMII_START);
  assign start0_lane = first_lane(view0_ctrl & AFTER_START);
  assign start0_cut = start0 && (start0_lane != LANE_W'(LANES));
  assign start0_term_lower = start0_cut && (start0_lane < LANE_W'(HALF_LANES)) && (lane_byte(
      view0_data, start0_lane[LANE_W-2:0]
  ) == GMII_TERM);
  assign start0_values_ok = (view0_data[WIRE_W-1-:8] == GMII_SFD)
      && (view0_data[WIRE_W-9:8] == PREAMBLE);

  // A start in lane 4 counts after a terminate in lanes 0 to 3 of its word, and after the
  // control character that a frame past the limit swallowed.
  always_comb begin
    if (start0) begin
      upper_free_next = start0_term_lower;
    end else if (lower_free) begin
      upper_free_next = 1'b1;
    end else if (run_end) begin
      upper_free_next = run_end_lower && (run_term || (state_q == RX_DROP));
    end else begin
      upper_free_next = start4_term_lower;
    end
  end

  // input registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rxd_q <= '0;
      rxc_q <= '0;
      pin_q <= '0;
      mark_q <= '0;
      upper_data_q <= '0;
      upper_ctrl_q <= '0;
      upper_pin_q <= '0;
      upper_mark_q <= '0;
      rxd_seen_q <= 1'b0;
      before_seen_q <= 1'b0;
    end else begin
      rxd_q <= gmii_rxd;
      rxc_q <= gmii_rxc;
      pin_q <= pin;
      mark_q <= step_mark;
      upper_data_q <= rxd_q[WIRE_W-1:WIRE_W/2];
      upper_ctrl_q <= rxc_q[LANES-1:HALF_LANES];
      upper_pin_q <= pin_q;
      upper_mark_q <= mark_q;
      rxd_seen_q <= 1'b1;
      before_seen_q <= rxd_seen_q;
    end
  end

  // frame state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= RX_IDLE;
      shifted_q <= 1'b0;
      upper_free_q <= 1'b0;
      index_q <= '0;
      frame_q <= '0;
    end else begin
      // Lanes 0 to 3 of the first word after the reset may end a frame that was never seen, so
      // its lane 4 is not free.
      upper_free_q <= upper_free_next && before_seen_q;
      if (start0 && !start0_cut) begin
        state_q <= RX_DATA;
        shifted_q <= 1'b0;
        index_q <= '0;
        frame_q <= '{
            settings: settings,
            arrival: pin_q,
            mark: mark_q,
            preamble_ok: start0_values_ok
        };
      end else if (start4 && !start4_cut) begin
        state_q <= RX_DATA;
        shifted_q <= 1'b1;
        index_q <= '0;
        frame_q <= '{
            settings: settings,
            arrival: upper_pin_q,
            mark: upper_mark_q,
            preamble_ok: start4_values_ok
        };
      end else if (limit_hit) begin
        state_q <= RX_DROP;
      end else if (run_end) begin
        state_q <= RX_IDLE;
      end else if (state_q == RX_DATA) begin
        index_q <= index_q + 1'b1;
      end
    end
  end

  // data words, frame ends and capture windows
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word <= '0;
      word_top <= '0;
      capture <= '0;
      end_valid <= 1'b0;
      end_how <= '0;
      end_frame <= '0;
      lo_cut <= 1'b0;
    end else begin
      word.valid <= (state_q == RX_DATA);
      word.last  <= run_end || limit_hit;
      word.bytes <= run_end ? run_lane : LANE_W'(LANES);
      word.index <= index_q;
      word.data  <= run_data;

      // The crc takes the bytes of a last word moved to the top lanes, because leading zero bytes
      // leave a zero crc unchanged and one tree then serves every byte count.
      word_top   <= run_end ? (run_data << (8 * (LANES - 32'(run_lane)))) : run_data;
      for (int k = 0; k < RX_CANDIDATES; k++) begin
        logic [RX_INDEX_W-1:0] relative;
        relative = index_q - RX_INDEX_W'(frame_q.settings.cand_off[k][RX_OFF_W-1:3]);
        for (int w = 0; w < SIG_WORDS; w++) begin
          capture[k].hit[w] <= (state_q == RX_DATA) && frame_q.settings.cand_en[k]
              && (relative == RX_INDEX_W'(w));
        end
        capture[k].shift <= frame_q.settings.cand_off[k][2:1];
      end
      end_valid <= ((state_q == RX_DATA) && (run_end || limit_hit)) || start4_cut;
      end_how <= '{
          preamble_cut: start4_cut,
          code_cut: (state_q == RX_DATA) && run_end && !run_term,
          limit: limit_hit,
          lag: start4_cut ? start4_cut_before : run_end_before
      };
      if ((state_q == RX_DATA) && (run_end || limit_hit)) begin
        end_frame <= frame_q;
      end
      lo_cut <= start0_cut;
    end
  end

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */
  state_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
    (state_q == RX_IDLE) || (state_q == RX_DATA) || (state_q == RX_DROP))
  else $error("stg_rx_port_frame: illegal state");

  one_start :
  assert property (@(posedge clk) disable iff (!rst_n) !((start0 && !start0_cut) && start4))
  else $error("stg_rx_port_frame: two starts in one cycle");

  index_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(index_q) < RX_LIMIT_WORDS)
  else $error("stg_rx_port_frame: word index past the limit");

  full_word_unmoved :
  assert property (@(posedge clk) disable iff (!rst_n)
    (word.valid && !word.last) |-> (word_top == word.data))
  else $error("stg_rx_port_frame: full word moved for the crc");

  last_is_end :
  assert property (@(posedge clk) disable iff (!rst_n) (word.valid && word.last) |-> end_valid)
  else $error("stg_rx_port_frame: last word without a frame end");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
