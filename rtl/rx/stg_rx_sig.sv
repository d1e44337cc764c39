module stg_rx_sig
  import stg_pkg::*;
  import stg_rx_pkg::*;
  import stg_rx_port_pkg::*;
#(
    parameter stg_cfg_t CFG = STG_CFG_FULL
) (
    input  logic            clk,
    input  logic            rst_n,
    input  stg_rx_summary_t summary,
    output stg_rx_result_t  result
);

  localparam int unsigned DIFF_W = 35;
  localparam int unsigned FIT_MARGIN = SIG_BYTES + 4;
  localparam int unsigned TIME_STAGES = 3;

  // captured signature fields
  typedef struct packed {
    logic [15:0]      flags;
    logic [15:0]      stream;
    logic [SEQ_W-1:0] seq;
    stg_time_t        launch;
    logic [15:0]      comp;
  } sig_fields_t;

  // per candidate, carried while the time differences are formed
  typedef struct packed {
    logic                fields_ok;
    logic                comp_ok;
    logic                same_epoch;
    logic                previous_epoch;
    logic                late;
    logic [STREAM_W-1:0] stream;
    logic [SEQ_W-1:0]    seq;
  } cand_t;

  typedef struct packed {
    logic                valid;
    logic                lag;
    stg_rx_class_t       frame_class;
    logic [RX_LEN_W-1:0] len;
    logic [RX_LAT_W-1:0] lat_max;
  } frame_pipe_t;

  sig_fields_t   [RX_CANDIDATES-1:0]                    fields;
  stg_rx_class_t                                        frame_class;
  logic                                                 fcs_ok;

  frame_pipe_t   [    TIME_STAGES:1]                    frame_q;
  cand_t         [RX_CANDIDATES-1:0]                    cand_now;
  cand_t         [    TIME_STAGES:1][RX_CANDIDATES-1:0] cand_q;
  logic          [RX_CANDIDATES-1:0][    SIG_SUM_W-1:0] comp_sum_q;
  logic          [RX_CANDIDATES-1:0][             15:0] comp_expected_q;
  logic          [RX_CANDIDATES-1:0][             15:0] comp_seen_q;
  logic          [RX_CANDIDATES-1:0][             15:0] comp_seen_qq;

  // time differences: arrival less launch, old time at the step less launch, arrival less step
  logic          [RX_CANDIDATES-1:0]                    current_in_range;
  logic signed   [RX_CANDIDATES-1:0][       DIFF_W-1:0] current_diff;
  logic          [RX_CANDIDATES-1:0]                    old_in_range;
  logic signed   [RX_CANDIDATES-1:0][       DIFF_W-1:0] old_diff;
  logic                                                 step_in_range;
  logic signed   [       DIFF_W-1:0]                    step_diff;

  logic          [RX_CANDIDATES-1:0]                    pass;
  logic          [RX_CANDIDATES-1:0]                    pass_q;
  logic          [RX_CANDIDATES-1:0][     RX_LAT_W-1:0] latency_q;
  logic                                                 valid_qq;
  logic                                                 lag_qq;
  stg_rx_class_t                                        class_qq;
  logic          [     RX_LEN_W-1:0]                    len_qq;
  cand_t         [RX_CANDIDATES-1:0]                    cand_qq;

  function automatic logic lat_ok(logic in_range, logic signed [DIFF_W-1:0] diff,
                                  logic [RX_LAT_W-1:0] limit);
    return in_range && !diff[DIFF_W-1] && (diff[DIFF_W-2:RX_LAT_W] == '0)
        && (diff[RX_LAT_W-1:0] <= limit);
  endfunction

  // classification, first match wins
  assign fcs_ok = (summary.crc == CRC32_RESIDUE);
  always_comb begin
    frame_class = '0;
    if (summary.how.preamble_cut || !summary.frame.preamble_ok) begin
      frame_class.preamble = 1'b1;
    end else if (summary.how.code_cut) begin
      frame_class.code = 1'b1;
    end else if (summary.how.limit
                 || (summary.len > RX_FRAME_LEN_W'(summary.frame.settings.max_len))) begin
      frame_class.oversize = 1'b1;
    end else if (summary.len < RX_FRAME_LEN_W'(LEN_MIN)) begin
      frame_class.runt = 1'b1;
    end else if (!fcs_ok) begin
      frame_class.fcs = 1'b1;
    end else begin
      frame_class.good = 1'b1;
    end
  end

  // field checks of each candidate
  always_comb begin
    for (int k = 0; k < RX_CANDIDATES; k++) begin
      logic fits;
      fields[k] = summary.sig[k];
      fits = (RX_FRAME_LEN_W'(summary.frame.settings.cand_off[k]) + RX_FRAME_LEN_W'(FIT_MARGIN))
          <= summary.len;
      cand_now[k] = '{
          fields_ok:
          summary.frame.settings.cand_en[k]
          &&
          fits
          && (
          fields[k].flags[SIG_MAGIC_LSB+:4] == SIG_MAGIC
          ) && (
          fields[k].flags[SIG_ZERO_LSB+:SIG_ZERO_W] == '0
          ) && (
          32'(fields[k].stream) < CFG.streams
          ) && (
          fields[k].launch.ns < NS_PER_SEC
          ),
          comp_ok: 1'b0,
          same_epoch: (fields[k].flags[SIG_EPOCH_LSB+:TL_EPOCH_W] == summary.frame.arrival.epoch),
          previous_epoch:
          (
          fields[k].flags[SIG_EPOCH_LSB+:TL_EPOCH_W] + 1'b1
          ) ==
          summary.frame.arrival.epoch,
          late: fields[k].flags[SIG_FLAG_LATE],
          stream: fields[k].stream[STREAM_W-1:0],
          seq: fields[k].seq
      };
    end
  end

  for (genvar k = 0; k < RX_CANDIDATES; k++) begin : g_diff
    stg_rx_sig_diff #(
        .DIFF_W(DIFF_W)
    ) u_current (
        .clk     (clk),
        .rst_n   (rst_n),
        .later   (summary.frame.arrival.word_time),
        .earlier (fields[k].launch),
        .in_range(current_in_range[k]),
        .diff    (current_diff[k])
    );

    stg_rx_sig_diff #(
        .DIFF_W(DIFF_W)
    ) u_old (
        .clk     (clk),
        .rst_n   (rst_n),
        .later   (summary.frame.mark.old_time),
        .earlier (fields[k].launch),
        .in_range(old_in_range[k]),
        .diff    (old_diff[k])
    );
  end

  stg_rx_sig_diff #(
      .DIFF_W(DIFF_W)
  ) u_step (
      .clk     (clk),
      .rst_n   (rst_n),
      .later   (summary.frame.arrival.word_time),
      .earlier (summary.frame.mark.new_time),
      .in_range(step_in_range),
      .diff    (step_diff)
  );

  // stages beside the time differences, the compensation word among them in three: the sum, the
  // fold and the compare
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_q <= '0;
      cand_q <= '0;
      comp_sum_q <= '0;
      comp_expected_q <= '0;
      comp_seen_q <= '0;
      comp_seen_qq <= '0;
    end else begin
      frame_q[1] <= '{
          valid: summary.valid,
          lag: summary.how.lag,
          frame_class: frame_class,
          len: summary.len[RX_LEN_W-1:0],
          lat_max: summary.frame.settings.lat_max
      };
      cand_q[1] <= cand_now;
      for (int k = 0; k < RX_CANDIDATES; k++) begin
        comp_sum_q[k] <= sig_sum(
            fields[k].launch,
            fields[k].flags[SIG_FLAG_LATE],
            fields[k].flags[SIG_EPOCH_LSB+:TL_EPOCH_W]
        );
        comp_seen_q[k] <= fields[k].comp;
        comp_expected_q[k] <= ~ones_fold(comp_sum_q[k]);
        comp_seen_qq[k] <= comp_seen_q[k];
      end
      for (int stage = 2; stage <= TIME_STAGES; stage++) begin
        frame_q[stage] <= frame_q[stage-1];
        cand_q[stage]  <= cand_q[stage-1];
      end
      for (int k = 0; k < RX_CANDIDATES; k++) begin
        cand_q[TIME_STAGES][k].comp_ok <= (comp_expected_q[k] == comp_seen_qq[k]);
      end
    end
  end

  // a candidate passes with a plausible time on its own or on the previous time line
  always_comb begin
    for (int k = 0; k < RX_CANDIDATES; k++) begin
      pass[k] = cand_q[TIME_STAGES][k].fields_ok && cand_q[TIME_STAGES][k].comp_ok
          && ((cand_q[TIME_STAGES][k].same_epoch
               && lat_ok(current_in_range[k], current_diff[k], frame_q[TIME_STAGES].lat_max)) ||
          (cand_q[TIME_STAGES][k].previous_epoch &&
           lat_ok(old_in_range[k], old_diff[k], frame_q[TIME_STAGES].lat_max) &&
           lat_ok(step_in_range, step_diff, frame_q[TIME_STAGES].lat_max)));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_qq <= 1'b0;
      lag_qq <= 1'b0;
      class_qq <= '0;
      len_qq <= '0;
      cand_qq <= '0;
      pass_q <= '0;
      latency_q <= '0;
    end else begin
      valid_qq <= frame_q[TIME_STAGES].valid;
      lag_qq   <= frame_q[TIME_STAGES].lag;
      class_qq <= frame_q[TIME_STAGES].frame_class;
      len_qq   <= frame_q[TIME_STAGES].len;
      cand_qq  <= cand_q[TIME_STAGES];
      pass_q   <= pass;
      for (int k = 0; k < RX_CANDIDATES; k++) begin
        latency_q[k] <= current_diff[k][RX_LAT_W-1:0];
      end
    end
  end

  // lowest passing candidate
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result <= '0;
    end else begin
      result.valid <= valid_qq;
      result.lag <= lag_qq;
      result.frame_class <= class_qq;
      result.signature <= valid_qq && class_qq.good && (pass_q != '0);
      result.rec <= '0;
      result.rec.len <= len_qq;
      for (int k = RX_CANDIDATES - 1; k >= 0; k--) begin
        if (pass_q[k]) begin
          result.rec.stream <= cand_qq[k].stream;
          result.rec.seq <= cand_qq[k].seq;
          result.rec.late <= cand_qq[k].late;
          result.rec.lat_valid <= cand_qq[k].same_epoch;
          result.rec.latency <= cand_qq[k].same_epoch ? latency_q[k] : '0;
        end
      end
    end
  end

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */
  one_class :
  assert property (@(posedge clk) disable iff (!rst_n) result.valid |-> $onehot(result.frame_class))
  else $error("stg_rx_sig: frame in no counter or in two");

  signature_only_good :
  assert property (@(posedge clk) disable iff (!rst_n)
    result.signature |-> (result.valid && result.frame_class.good))
  else $error("stg_rx_sig: signature of a frame that is not good");

  for (genvar k = 0; k < RX_CANDIDATES; k++) begin : g_comp_check
    comp_split_matches :
    assert property (@(posedge clk) disable iff (!rst_n)
      frame_q[TIME_STAGES].valid |-> cand_q[TIME_STAGES][k].comp_ok == $past(
        sig_comp(
            fields[k].launch,
            fields[k].flags[SIG_FLAG_LATE],
            fields[k].flags[SIG_EPOCH_LSB+:TL_EPOCH_W]
        ) == fields[k].comp,
        TIME_STAGES
    ))
    else $error("stg_rx_sig: compensation check of candidate %0d differs from sig_comp", k);
  end

  record_stream_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    result.signature |-> (32'(result.rec.stream) < CFG.streams))
  else $error("stg_rx_sig: record stream out of range");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
