// the mac has no size-dependent state, so CFG is carried for the common interface only
/* verilator lint_off UNUSEDPARAM */
module stg_mac #(
    parameter stg_pkg::stg_cfg_t CFG = stg_pkg::STG_CFG_FULL,
    parameter int unsigned PORT = 0
) (
    /* verilator lint_on UNUSEDPARAM */
    input  logic                                               clk,
    input  logic                                               rst_n,
    // launch and frame words from staging
    input  logic                                               launch_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // the record also carries the start line, step epoch and rewind state, which the mac has no
    // use for
    input  stg_pkg::stg_launch_t                               launch,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                     [stg_pkg::TL_EPOCH_W-1:0] tl_epoch,
    input  logic                                               word_valid,
    input  logic                     [    stg_pkg::WIRE_W-1:0] word,
    output logic                                               start_ok,
    // 25gmii
    output logic                     [    stg_pkg::WIRE_W-1:0] gmii_txd,
    output logic                     [  stg_pkg::WIRE_W/8-1:0] gmii_txc,
    // statistics
    output logic                                               launch_evt_valid,
    output stg_pkg::stg_launch_evt_t                           launch_evt
);

  import stg_pkg::*;

  localparam int unsigned LANES = WIRE_W / 8;
  localparam int unsigned REL_W = 16;
  localparam int unsigned WORDS_W = 12;
  localparam int unsigned CRC_W = 32;
  localparam int unsigned IPG_BYTES = 12;
  localparam int unsigned DIC_MAX = 7;
  localparam int unsigned GAP_WORDS_MAX = 3;
  localparam logic [WIRE_W-1:0] PREAMBLE_WORD = {GMII_SFD, {6{GMII_PREAMBLE}}, GMII_START};
  localparam logic [LANES-1:0] PREAMBLE_CTRL = 8'h01;

  // what the signature patch writes into a byte lane
  localparam int unsigned PATCH_W = 4;
  localparam logic [PATCH_W-1:0] PATCH_NONE = 4'd0;
  localparam logic [PATCH_W-1:0] PATCH_FLAGS = 4'd1;
  localparam logic [PATCH_W-1:0] PATCH_COMP_HI = 4'd2;
  localparam logic [PATCH_W-1:0] PATCH_COMP_LO = 4'd3;
  localparam logic [PATCH_W-1:0] PATCH_EPOCH = 4'd4;
  localparam logic [PATCH_W-1:0] PATCH_TIME = 4'd5;

  function automatic logic [PATCH_W-1:0] patch_kind(int unsigned sig_byte);
    if (sig_byte == SIG_FLAGS_OFF) begin
      return PATCH_FLAGS;
    end else if (sig_byte == SIG_FLAGS_OFF + 1) begin
      return PATCH_EPOCH;
    end else if (sig_byte == SIG_COMP_OFF) begin
      return PATCH_COMP_HI;
    end else if (sig_byte == SIG_COMP_OFF + 1) begin
      return PATCH_COMP_LO;
    end else if (sig_byte >= SIG_TIME_OFF && sig_byte < SIG_TIME_OFF + TIME_W / 8) begin
      return PATCH_TIME + PATCH_W'(sig_byte - SIG_TIME_OFF);
    end
    return PATCH_NONE;
  endfunction

  // input stage
  logic                                      r0_valid;
  logic        [    WIRE_W-1:0]              r0_data;
  logic                                      r0_first;
  logic        [     LANES-1:0]              r0_last_lane;
  logic        [     LANES-1:0][PATCH_W-1:0] r0_patch;

  /* verilator lint_off UNUSEDSIGNAL */
  // read only by the assertions
  logic                                      in_busy;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [     LEN_W-1:0]              in_left;
  logic signed [     REL_W-1:0]              in_rel;
  logic        [     LEN_W-1:0]              left_now;
  logic signed [     REL_W-1:0]              rel_now;
  logic                                      last_now;
  logic        [     LANES-1:0][PATCH_W-1:0] patch_now;
  logic        [     LANES-1:0]              last_lane_now;
  logic        [    WIRE_W-1:0]              aligned_now;
  logic        [     LANES-1:0][PATCH_W-1:0] aligned_patch_now;
  logic        [    WIRE_W-1:0]              r0_aligned;
  logic        [     LANES-1:0][PATCH_W-1:0] r0_aligned_patch;

  // signature context
  logic                                      sig_en;
  logic                                      sig_late;
  logic        [TL_EPOCH_W-1:0]              sig_epoch;
  logic        [TL_EPOCH_W-1:0]              decision_epoch;
  logic        [    TIME_W-1:0]              sig_time;
  logic        [ SIG_SUM_W-1:0]              comp_sum;
  logic        [          15:0]              comp;
  logic        [ SIG_SUM_W-1:0]              comp_sum_now;
  logic        [          15:0]              comp_folded;

  // patch and crc stages
  logic                                      r1_valid;
  logic        [    WIRE_W-1:0]              r1_data;
  logic                                      r1_first;
  logic        [     LANES-1:0]              r1_last_lane;
  logic        [     CRC_W-1:0]              state_crc;
  logic        [     CRC_W-1:0]              init_crc;
  logic        [    WIRE_W-1:0]              patched;
  logic        [     CRC_W-1:0]              crc_q;
  logic        [    WIRE_W-1:0]              aligned_patched;
  logic        [     CRC_W-1:0]              data_crc;
  logic        [     CRC_W-1:0]              r1_data_crc;
  logic        [     CRC_W-1:0]              state_part        [LANES];
  logic        [     CRC_W-1:0]              init_part         [LANES];
  logic        [    WIRE_W-1:0]              r2_data;

  // transmit stage
  logic                                      l1_valid;
  logic        [     LEN_W-1:0]              l1_len;
  logic                                      l1_bad_fcs;
  logic                                      l2_valid;
  logic        [     LEN_W-1:0]              l2_len;
  logic                                      l2_bad_fcs;
  logic                                      tx_active;
  logic        [     LEN_W-1:0]              tx_rem;
  logic                                      tx_bad_fcs;
  logic        [     CRC_W-1:0]              fcs;
  logic        [    WIRE_W-1:0]              txd_next;
  logic        [     LANES-1:0]              txc_next;

  // gap accounting, in decision cycles
  logic                                      out_of_reset;
  logic                                      have_prev;
  logic                                      prev_be;
  logic        [     LEN_W-4:0]              prev_term_word;
  logic        [           3:0]              prev_term_idle;
  logic        [   WORDS_W-1:0]              since;
  logic        [   WORDS_W-1:0]              words_min;
  logic        [           2:0]              dic;
  logic        [   WORDS_W-1:0]              prev_span;
  logic        [   WORDS_W-1:0]              gap_words;
  logic        [           1:0]              gap_words_sat;
  logic        [           5:0]              gap_prev;
  logic        [           3:0]              dic_now;
  logic        [           4:0]              threshold;
  logic        [           3:0]              term_idle;
  logic        [           1:0]              gap_words_min;

  // input words
  assign left_now = launch_valid ? LEN_W'(launch.rec.len - LEN_W'(4)) : in_left;
  assign rel_now  = launch_valid ? -REL_W'(launch.rec.sig_off) : in_rel;
  assign last_now = (left_now <= LEN_W'(LANES));

  // Lane j holds signature byte k when the word starts k - j bytes into the signature. A first word
  // starts sig_off bytes before it, so the launch offset is compared without a negation.
  always_comb begin
    for (int j = 0; j < LANES; j++) begin
      patch_now[j] = PATCH_NONE;
      for (int k = 0; k < SIG_BYTES; k++) begin
        if (patch_kind(k) != PATCH_NONE) begin
          if (launch_valid ? launch.rec.sig_en && REL_W'(launch.rec.sig_off) == REL_W'(j - k)
                           : sig_en && in_rel == REL_W'(k - j)) begin
            patch_now[j] = patch_kind(k);
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r0_valid <= 1'b0;
      in_busy  <= 1'b0;
      in_left  <= '0;
      in_rel   <= '0;
    end else begin
      r0_valid <= word_valid;
      if (word_valid) begin
        in_busy <= !last_now;
        in_left <= left_now - LEN_W'(LANES);
        in_rel  <= rel_now + REL_W'(LANES);
      end
    end
  end

  // The crc takes the data bytes moved to the top of the word, because leading zero bytes leave a
  // zero crc unchanged and one tree then serves every byte count. The move and the lane codes that
  // go with it are made here, a stage ahead of the tree.
  assign last_lane_now = last_now ? LANES'(1) << 3'(left_now - 1'b1) : LANES'(1) << (LANES - 1);

  always_comb begin
    aligned_now = '0;
    aligned_patch_now = '0;
    for (int last = 0; last < LANES; last++) begin
      if (last_lane_now[last]) begin
        aligned_now = word << (8 * (LANES - 1 - last));
        aligned_patch_now = patch_now << (PATCH_W * (LANES - 1 - last));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (word_valid) begin
      r0_data <= word;
      r0_first <= launch_valid;
      r0_last_lane <= last_lane_now;
      r0_patch <= patch_now;
      r0_aligned <= aligned_now;
      r0_aligned_patch <= aligned_patch_now;
    end
  end

  // compensation word
  // The epoch is the time line's in the decision cycle, not one kept in the record, because a
  // background frame built before a step can leave after it. The launch arrives a cycle after its
  // decision, so the epoch is held for one cycle to stay with the launch time it belongs to.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decision_epoch <= '0;
    end else begin
      decision_epoch <= tl_epoch;
    end
  end

  assign comp_sum_now = sig_sum(launch.launch, launch.late, decision_epoch);
  assign comp_folded  = ones_fold(comp_sum);

  always_ff @(posedge clk) begin
    if (launch_valid) begin
      sig_en <= launch.rec.sig_en;
      sig_late <= launch.late;
      sig_epoch <= decision_epoch;
      sig_time <= launch.launch;
      comp_sum <= comp_sum_now;
    end
    comp <= ~comp_folded;
  end

  // signature patch, each lane decoded a stage ahead, on the word and on its moved copy
  function automatic logic [WIRE_W-1:0] apply_patch(
      logic [WIRE_W-1:0] data, logic [LANES-1:0][PATCH_W-1:0] patch, logic late,
      logic [TL_EPOCH_W-1:0] epoch, logic [15:0] comp_word, logic [TIME_W-1:0] time_value);
    logic [WIRE_W-1:0] result;
    result = data;
    for (int j = 0; j < LANES; j++) begin
      case (patch[j])
        PATCH_NONE: ;
        PATCH_FLAGS: result[8*j+7] = data[8*j+7] | late;
        PATCH_EPOCH: result[8*j+SIG_EPOCH_LSB+:TL_EPOCH_W] = epoch;
        PATCH_COMP_HI: result[8*j+:8] = comp_word[15:8];
        PATCH_COMP_LO: result[8*j+:8] = comp_word[7:0];
        default: begin
          for (int t = 0; t < TIME_W / 8; t++) begin
            if (patch[j] == PATCH_TIME + PATCH_W'(t)) begin
              result[8*j+:8] = time_value[TIME_W-8-8*t+:8];
            end
          end
        end
      endcase
    end
    return result;
  endfunction

  assign patched = apply_patch(r0_data, r0_patch, sig_late, sig_epoch, comp, sig_time);
  assign aligned_patched = apply_patch(
      r0_aligned, r0_aligned_patch, sig_late, sig_epoch, comp, sig_time
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r1_valid <= 1'b0;
    end else begin
      r1_valid <= r0_valid;
    end
  end

  // The crc is linear, so the share of the data is found a stage ahead and only the share of the
  // running value stays in the word-to-word loop.
  assign data_crc = crc32_bytes('0, aligned_patched, LANES);

  always_ff @(posedge clk) begin
    if (r0_valid) begin
      r1_data <= patched;
      r1_data_crc <= data_crc;
      r1_first <= r0_first;
      r1_last_lane <= r0_last_lane;
    end
    r2_data <= r1_data;
  end

  // crc over the patched words
  for (genvar n = 0; n < LANES; n++) begin : g_state_crc
    assign state_part[n] = crc32_bytes(crc_q, '0, n + 1);
    assign init_part[n]  = crc32_bytes(CRC32_INIT, '0, n + 1);
  end

  // the last byte lane of a word is held one-hot, so a byte count costs one and-or level
  always_comb begin
    state_crc = '0;
    init_crc  = '0;
    for (int n = 0; n < LANES; n++) begin
      if (r1_last_lane[n]) begin
        state_crc = state_crc | state_part[n];
        init_crc  = init_crc | init_part[n];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (r1_valid) begin
      if (r1_first) begin
        crc_q <= init_crc ^ r1_data_crc;
      end else begin
        crc_q <= state_crc ^ r1_data_crc;
      end
    end
  end

  // transmit sequencing
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      l1_valid <= 1'b0;
      l2_valid <= 1'b0;
    end else begin
      l1_valid <= launch_valid;
      l2_valid <= l1_valid;
    end
  end

  always_ff @(posedge clk) begin
    l1_len <= launch.rec.len;
    l1_bad_fcs <= launch.rec.bad_fcs;
    l2_len <= l1_len;
    l2_bad_fcs <= l1_bad_fcs;
  end

  assign fcs = tx_bad_fcs ? crc_q : ~crc_q;

  always_comb begin
    logic signed [LEN_W:0] rem;
    logic signed [LEN_W:0] lane;
    logic        [    1:0] fcs_byte;
    txd_next = {LANES{GMII_IDLE}};
    txc_next = '1;
    rem = (LEN_W + 1)'(tx_rem);
    lane = '0;
    fcs_byte = '0;
    if (l2_valid) begin
      txd_next = PREAMBLE_WORD;
      txc_next = PREAMBLE_CTRL;
    end else if (tx_active) begin
      for (int j = 0; j < LANES; j++) begin
        lane = (LEN_W + 1)'(j);
        fcs_byte = 2'(lane - rem);
        if (lane < rem - 4) begin
          txd_next[8*j+:8] = r2_data[8*j+:8];
          txc_next[j] = 1'b0;
        end else if (lane < rem) begin
          txd_next[8*j+:8] = fcs[8*fcs_byte+:8];
          txc_next[j] = 1'b0;
        end else if (lane == rem) begin
          txd_next[8*j+:8] = GMII_TERM;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_active <= 1'b0;
      tx_rem <= '0;
      tx_bad_fcs <= 1'b0;
      gmii_txd <= {LANES{GMII_IDLE}};
      gmii_txc <= '1;
    end else begin
      gmii_txd <= txd_next;
      gmii_txc <= txc_next;
      if (l2_valid) begin
        tx_active <= 1'b1;
        tx_rem <= l2_len;
        tx_bad_fcs <= l2_bad_fcs;
      end else if (tx_active) begin
        tx_active <= (tx_rem >= LEN_W'(LANES));
        tx_rem <= tx_rem - LEN_W'(LANES);
      end
    end
  end

  // deficit idle count and start permission
  assign prev_span = WORDS_W'(prev_term_word) + WORDS_W'(2);
  assign gap_words = since - WORDS_W'(1) - prev_span;
  assign gap_words_sat = (gap_words > WORDS_W'(GAP_WORDS_MAX)) ? 2'(GAP_WORDS_MAX) : 2'(gap_words);
  assign gap_prev = 6'(prev_term_idle) + {1'b0, gap_words_sat, 3'b000};

  always_comb begin
    if (!have_prev || prev_be) begin
      dic_now = '0;
    end else if (gap_prev < 6'(IPG_BYTES)) begin
      dic_now = 4'(dic) + 4'(6'(IPG_BYTES) - gap_prev);
    end else if (gap_prev - 6'(IPG_BYTES) >= 6'(dic)) begin
      dic_now = '0;
    end else begin
      dic_now = 4'(dic) - 4'(gap_prev - 6'(IPG_BYTES));
    end
    threshold = launch.rec.be ? 5'(IPG_BYTES) + 5'(dic_now) : 5'(IPG_BYTES - DIC_MAX) + 5'(dic_now);
    term_idle = 4'(LANES) - 4'(launch.rec.len[2:0]);
    gap_words_min = (threshold <= 5'(term_idle)) ? 2'd0 : 2'((threshold - 5'(term_idle) + 5'd7) >> 3);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_of_reset <= 1'b0;
      have_prev <= 1'b0;
      prev_be <= 1'b0;
      prev_term_word <= '0;
      prev_term_idle <= '0;
      since <= '0;
      words_min <= '0;
      dic <= '0;
    end else if (launch_valid) begin
      out_of_reset <= 1'b1;
      have_prev <= 1'b1;
      prev_be <= launch.rec.be;
      prev_term_word <= launch.rec.len[LEN_W-1:3];
      prev_term_idle <= term_idle;
      since <= WORDS_W'(2);
      words_min <= WORDS_W'(launch.rec.len[LEN_W-1:3]) + WORDS_W'(2) + WORDS_W'(gap_words_min);
      dic <= 3'(dic_now);
    end else begin
      out_of_reset <= 1'b1;
      if (since != '1) begin
        since <= since + 1'b1;
      end
    end
  end

  assign start_ok = out_of_reset && !launch_valid && (!have_prev || since >= words_min);

  // launch event
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      launch_evt_valid <= 1'b0;
    end else begin
      launch_evt_valid <= launch_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (launch_valid) begin
      launch_evt.port <= PORT_W'(PORT);
      launch_evt.stream <= launch.rec.stream;
      launch_evt.len <= launch.rec.len;
      launch_evt.be <= launch.rec.be;
      launch_evt.late <= launch.late;
      launch_evt.ts_flag <= launch.rec.ts_flag;
      launch_evt.seq <= launch.rec.seq;
      launch_evt.launch <= launch.launch;
      launch_evt.replay <= launch.rec.replay;
    end
  end

`ifndef SYNTHESIS
  // disable iff reads the reset as data, which the linter reports as a mixed use
  /* verilator lint_off SYNCASYNCNET */
  port_in_range :
  assert property (@(posedge clk) PORT < CFG.ports)
  else $error("stg_mac: PORT %0d outside the build", PORT);

  launch_when_free :
  assert property (@(posedge clk) disable iff (!rst_n) launch_valid |-> $past(start_ok))
  else $error("stg_mac: launch without start permission");

  signature_offset_even :
  assert property (@(posedge clk) disable iff (!rst_n)
    launch_valid && launch.rec.sig_en |-> !launch.rec.sig_off[0])
  else $error("stg_mac: odd signature offset %0d", launch.rec.sig_off);

  launch_brings_word :
  assert property (@(posedge clk) disable iff (!rst_n) launch_valid |-> word_valid)
  else $error("stg_mac: no first word with the launch");

  never_starved :
  assert property (@(posedge clk) disable iff (!rst_n) in_busy |-> word_valid && !launch_valid)
  else $error("stg_mac: data word missing in mid-frame");

  no_stray_word :
  assert property (@(posedge clk) disable iff (!rst_n) word_valid && !in_busy |-> launch_valid)
  else $error("stg_mac: data word outside a frame");

  length_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    launch_valid |-> launch.rec.len >= LEN_W'(LEN_RUNT) && launch.rec.len <= LEN_W'(LEN_OVERSIZE))
  else $error("stg_mac: frame length %0d out of range", launch.rec.len);

  dic_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) launch_valid |-> dic_now <= 4'(DIC_MAX))
  else $error("stg_mac: deficit idle count %0d above %0d", dic_now, DIC_MAX);

  last_lane_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) r1_valid |-> $onehot(r1_last_lane))
  else $error("stg_mac: last byte lane %b not one-hot", r1_last_lane);

  preamble_on_idle :
  assert property (@(posedge clk) disable iff (!rst_n) l2_valid |-> !tx_active)
  else $error("stg_mac: preamble while a frame is on the wire");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
