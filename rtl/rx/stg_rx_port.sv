module stg_rx_port #(
    parameter stg_pkg::stg_cfg_t CFG = stg_pkg::STG_CFG_FULL,
    parameter int unsigned PORT = 0,
    parameter type req_t = stg_pkg::stg_reg_req_t,
    parameter type rsp_t = stg_pkg::stg_reg_rsp_t
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  req_t                           reg_req,
    output rsp_t                           reg_rsp,
    input  stg_pkg::stg_pin_t              pin,
    input  stg_pkg::stg_step_mark_t        step_mark,
    input  logic                           clear,
    input  logic                    [63:0] gmii_rxd,
    input  logic                    [ 7:0] gmii_rxc,
    output logic                           rec_valid,
    output stg_rx_pkg::stg_rx_rec_t        rec
);

  import stg_pkg::*;
  import stg_regmap_pkg::*;
  import stg_rx_pkg::*;
  import stg_rx_port_pkg::*;

  typedef enum int unsigned {
    C_GOOD_FRAMES = 0,
    C_GOOD_BYTES = 1,
    C_FCS_ERRORS = 2,
    C_RUNTS = 3,
    C_OVERSIZE = 4,
    C_CODE_ERRORS = 5,
    C_PREAMBLE_ERRORS = 6,
    C_NO_SIGNATURE = 7,
    C_NO_LATENCY = 8
  } counter_e;

  localparam int unsigned COUNTERS = 9;
  localparam int unsigned HALF_W = RX_COUNTER_W / 2;
  localparam int unsigned INC_W = RX_LEN_W;
  localparam int unsigned OFFSET_W = 8;
  localparam int unsigned STRM_FIGURE_W = 7;
  localparam logic [REG_ADDR_W-1:0] BASE = WIN_RX_BASE + REG_ADDR_W'(RX_PORT_STRIDE * PORT);
  localparam int unsigned PORT_WINDOWS_W = 3;
  localparam int unsigned SHARED_BIT = 11;

  // settings
  logic                                                           enable_q;
  logic             [        RX_CANDIDATES-1:0]                   cand_en_q;
  logic             [        RX_CANDIDATES-1:0][    RX_OFF_W-1:0] cand_off_q;
  logic             [             RX_LEN_W-1:0]                   max_len_q;
  logic             [             RX_LAT_W-1:0]                   lat_max_q;
  stg_rx_settings_t                                               settings;

  // datapath
  stg_rx_word_t                                                   word;
  logic             [               WIRE_W-1:0]                   word_top;
  stg_rx_capture_t  [        RX_CANDIDATES-1:0]                   capture;
  logic                                                           end_valid;
  stg_rx_end_t                                                    end_how;
  stg_rx_frame_t                                                  end_frame;
  logic                                                           lo_cut;
  stg_rx_summary_t                                                summary;
  logic                                                           summary_lo_cut;
  stg_rx_result_t                                                 result;

  // counters
  logic             [             COUNTERS-1:0][RX_COUNTER_W-1:0] count_q;
  logic             [             COUNTERS-1:0][       INC_W-1:0] count_inc;
  logic             [             COUNTERS-1:0][       INC_W-1:0] count_inc_q;
  logic             [         RX_COUNTER_W-1:0]                   counter_now;
  logic                                                           lo_cut_q;

  // record, one cycle later when the terminate was in the word at the pins
  logic                                                           hold_valid_q;
  stg_rx_rec_t                                                    hold_rec_q;
  logic                                                           direct_valid;

  // register decode
  logic                                                           in_port;
  logic             [             OFFSET_W-1:0]                   offset;
  logic                                                           is_counter;
  logic             [     $clog2(COUNTERS)-1:0]                   counter_index;
  logic                                                           is_high;
  logic                                                           is_sig_off;
  logic             [$clog2(RX_CANDIDATES)-1:0]                   sig_index;
  logic                                                           read_low_rx;
  logic                                                           now_error;
  logic             [           REG_DATA_W-1:0]                   now_rdata;
  logic             [               HALF_W-1:0]                   high_word_q;
  logic             [           REG_ADDR_W-1:0]                   high_addr_q;
  logic                                                           high_valid_q;

  // the stream analyzer orders records by this fixed latency
  localparam int unsigned PIPE_LATENCY = RX_FRAME_STAGES + RX_DATA_STAGES + RX_SIG_STAGES
      + RX_RECORD_STAGES;
  if (PIPE_LATENCY != RX_REC_LATENCY) begin : g_latency_mismatch
    $error(
        "stg_rx_port: pipeline of %0d cycles against a record latency of %0d",
        PIPE_LATENCY,
        RX_REC_LATENCY
    );
  end

  assign settings = '{
          cand_en: cand_en_q,
          cand_off: cand_off_q,
          max_len: max_len_q,
          lat_max: lat_max_q
      };

  stg_rx_port_frame u_frame (
      .clk      (clk),
      .rst_n    (rst_n),
      .enable   (enable_q),
      .settings (settings),
      .pin      (pin),
      .step_mark(step_mark),
      .gmii_rxd (gmii_rxd),
      .gmii_rxc (gmii_rxc),
      .word     (word),
      .word_top (word_top),
      .capture  (capture),
      .end_valid(end_valid),
      .end_how  (end_how),
      .end_frame(end_frame),
      .lo_cut   (lo_cut)
  );

  stg_rx_port_data u_data (
      .clk           (clk),
      .rst_n         (rst_n),
      .word          (word),
      .word_top      (word_top),
      .capture       (capture),
      .end_valid     (end_valid),
      .end_how       (end_how),
      .end_frame     (end_frame),
      .lo_cut        (lo_cut),
      .summary       (summary),
      .summary_lo_cut(summary_lo_cut)
  );

  stg_rx_sig #(
      .CFG(CFG)
  ) u_sig (
      .clk    (clk),
      .rst_n  (rst_n),
      .summary(summary),
      .result (result)
  );

  // counter increments
  always_comb begin
    logic counted;
    counted = result.valid;
    count_inc = '0;
    count_inc[C_GOOD_FRAMES] = INC_W'(counted && result.frame_class.good);
    count_inc[C_GOOD_BYTES] = (counted && result.frame_class.good) ? result.rec.len : '0;
    count_inc[C_FCS_ERRORS] = INC_W'(counted && result.frame_class.fcs);
    count_inc[C_RUNTS] = INC_W'(counted && result.frame_class.runt);
    count_inc[C_OVERSIZE] = INC_W'(counted && result.frame_class.oversize);
    count_inc[C_CODE_ERRORS] = INC_W'(counted && result.frame_class.code);
    count_inc[C_PREAMBLE_ERRORS] = INC_W'(counted && result.frame_class.preamble)
        + INC_W'(lo_cut_q);
    count_inc[C_NO_SIGNATURE] = INC_W'(counted && result.frame_class.good && !result.signature);
    count_inc[C_NO_LATENCY] = INC_W'(result.signature && !result.rec.lat_valid);
  end

  // the increments are registered ahead of the counters
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_inc_q <= '0;
      lo_cut_q <= 1'b0;
    end else begin
      lo_cut_q <= summary_lo_cut;
      count_inc_q <= count_inc;
    end
  end

  for (genvar c = 0; c < COUNTERS; c++) begin : g_counter
    stg_counter64 #(
        .AMOUNT_W(INC_W)
    ) u_counter (
        .clk   (clk),
        .rst_n (rst_n),
        .clear (clear),
        .add   (1'b1),
        .amount(count_inc_q[c]),
        .value (count_q[c])
    );
  end

  // records
  assign direct_valid = result.signature && result.lag;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid_q <= 1'b0;
      hold_rec_q <= '0;
      rec_valid <= 1'b0;
      rec <= '0;
    end else begin
      hold_valid_q <= result.signature && !result.lag;
      if (result.signature) begin
        hold_rec_q <= result.rec;
      end
      rec_valid <= direct_valid || hold_valid_q;
      if (direct_valid) begin
        rec <= result.rec;
      end else if (hold_valid_q) begin
        rec <= hold_rec_q;
      end
    end
  end

  // register decode
  assign in_port = reg_req.valid && (reg_req.addr[REG_ADDR_W-1:OFFSET_W] == BASE[REG_ADDR_W-1:OFFSET_W]);
  assign offset = reg_req.addr[OFFSET_W-1:0];
  assign is_counter = (32'(offset) >= R_GOOD_FRAMES) && (32'(offset) < R_NO_LATENCY + 8);
  assign counter_index = ($clog2(COUNTERS))'((32'(offset) - R_GOOD_FRAMES) >> 3);
  assign is_high = offset[2];
  assign is_sig_off = (32'(offset) >= R_SIG_OFF0) && (32'(offset) <= R_SIG_OFF3);
  assign sig_index = ($clog2(RX_CANDIDATES))'((32'(offset) - R_SIG_OFF0) >> 2);

  always_comb begin
    counter_now = '0;
    for (int c = 0; c < COUNTERS; c++) begin
      if (counter_index == ($clog2(COUNTERS))'(c)) begin
        counter_now = count_q[c];
      end
    end
  end

  // a successful low-word read of any 64-bit counter or figure of the receive windows
  always_comb begin
    logic [   REG_ADDR_W-1:0] strm_offset;
    logic [STRM_FIGURE_W-1:0] figure;
    logic [     OFFSET_W-1:0] port_offset;
    read_low_rx = 1'b0;
    strm_offset = '0;
    figure = '0;
    port_offset = reg_req.addr[OFFSET_W-1:0];
    if (reg_req.valid && !reg_req.write && (reg_req.addr[1:0] == '0)) begin
      if ((reg_req.addr >= WIN_RX_BASE) && (reg_req.addr < WIN_RX_BASE + WIN_RX_SIZE)
          && !reg_req.addr[SHARED_BIT]
          && (32'(reg_req.addr[OFFSET_W+:PORT_WINDOWS_W]) < CFG.ports)) begin
        read_low_rx = (32'(port_offset) >= R_GOOD_FRAMES) && (32'(port_offset) <= R_NO_LATENCY)
            && (port_offset[2:0] == '0);
      end
      if ((reg_req.addr >= WIN_RX_STRM_BASE)
          && (reg_req.addr < WIN_RX_STRM_BASE + WIN_RX_STRM_SIZE)) begin
        strm_offset = reg_req.addr - WIN_RX_STRM_BASE;
        figure = strm_offset[STRM_FIGURE_W-1:0];
        if ((32'(strm_offset) >> $clog2(RX_STRM_STRIDE)) < CFG.streams) begin
          read_low_rx = (figure[2:0] == '0) && (32'(figure) <= RS_JITTER)
              && (32'(figure) != RS_LAT_MIN);
        end
      end
    end
  end

  always_comb begin
    now_error = 1'b0;
    now_rdata = '0;
    if (reg_req.addr[1:0] != '0) begin
      now_error = 1'b1;
    end else if (is_counter) begin
      if (reg_req.write) begin
        now_error = 1'b1;
      end else if (is_high && high_valid_q && (reg_req.addr == high_addr_q)) begin
        now_rdata = high_word_q;
      end else begin
        now_rdata = is_high ? counter_now[RX_COUNTER_W-1:HALF_W] : counter_now[HALF_W-1:0];
      end
    end else if (32'(offset) == R_CTRL) begin
      now_rdata[R_CTRL_EN] = enable_q;
    end else if (is_sig_off) begin
      now_error = reg_req.write && reg_req.wdata[0];
      now_rdata[RX_OFF_W-1:0] = cand_off_q[sig_index];
      now_rdata[R_SIG_OFF_EN] = cand_en_q[sig_index];
    end else if (32'(offset) == R_MAX_LEN) begin
      now_error = reg_req.write && (32'(reg_req.wdata[RX_LEN_W-1:0]) < LEN_MIN);
      now_rdata[RX_LEN_W-1:0] = max_len_q;
    end else if (32'(offset) == R_LAT_MAX) begin
      now_rdata = lat_max_q;
    end else begin
      now_error = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_rsp <= '0;
      enable_q <= 1'b0;
      cand_en_q <= '0;
      cand_off_q <= '0;
      max_len_q <= RX_LEN_W'(R_MAX_LEN_RESET);
      lat_max_q <= RX_LAT_W'(R_LAT_MAX_RESET);
      high_word_q <= '0;
      high_addr_q <= '0;
      high_valid_q <= 1'b0;
    end else begin
      reg_rsp <= '0;
      if (in_port) begin
        reg_rsp.valid <= 1'b1;
        reg_rsp.error <= now_error;
        reg_rsp.rdata <= (now_error || reg_req.write) ? '0 : now_rdata;
      end

      // settings
      if (in_port && reg_req.write && !now_error) begin
        if (32'(offset) == R_CTRL) begin
          enable_q <= reg_req.wdata[R_CTRL_EN];
        end
        if (is_sig_off) begin
          cand_off_q[sig_index] <= reg_req.wdata[RX_OFF_W-1:0];
          cand_en_q[sig_index]  <= reg_req.wdata[R_SIG_OFF_EN];
        end
        if (32'(offset) == R_MAX_LEN) begin
          max_len_q <= reg_req.wdata[RX_LEN_W-1:0];
        end
        if (32'(offset) == R_LAT_MAX) begin
          lat_max_q <= reg_req.wdata;
        end
      end

      // the hold follows the latest low-word read of either receive window
      if (read_low_rx) begin
        if (in_port && is_counter) begin
          high_word_q  <= counter_now[RX_COUNTER_W-1:HALF_W];
          high_addr_q  <= reg_req.addr + REG_ADDR_W'(4);
          high_valid_q <= 1'b1;
        end else begin
          high_valid_q <= 1'b0;
        end
      end
    end
  end

`ifndef SYNTHESIS
  // disable iff reads the reset as data, which the linter reports as a mixed use
  /* verilator lint_off SYNCASYNCNET */
  response_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) reg_rsp.valid |=> !reg_rsp.valid)
  else $error("stg_rx_port: response longer than one cycle");

  response_idle_zero :
  assert property (@(posedge clk) disable iff (!rst_n) !reg_rsp.valid |-> (reg_rsp == '0))
  else $error("stg_rx_port: response not zero while idle");

  record_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) rec_valid |=> !rec_valid [* 8])
  else $error("stg_rx_port: records closer than nine cycles");

  record_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n) !(direct_valid && hold_valid_q))
  else $error("stg_rx_port: held and direct record in one cycle");

  record_latency_only_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
    rec_valid && !rec.lat_valid |-> (rec.latency == '0))
  else $error("stg_rx_port: latency given without its valid bit");

  for (genvar c = 0; c < COUNTERS; c++) begin : g_counter_check
    counter_grows :
    assert property (@(posedge clk) disable iff (!rst_n) !clear |=> (count_q[c] == $past(
        count_q[c]
    ) + RX_COUNTER_W'($past(
        count_inc_q[c]
    ))))
    else $error("stg_rx_port: counter %0d moved by other than its increment", c);
  end

  good_bytes_with_frames :
  assert property (@(posedge clk) disable iff (!rst_n)
    (count_inc[C_GOOD_FRAMES] != '0) == (count_inc[C_GOOD_BYTES] != '0))
  else $error("stg_rx_port: good bytes counted without a good frame");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
