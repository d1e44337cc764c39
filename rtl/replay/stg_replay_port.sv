module stg_replay_port
  import stg_pkg::*;
  import stg_regmap_pkg::*;
  import stg_replay_pkg::*;
#(
    parameter stg_pkg::stg_cfg_t CFG        = stg_pkg::STG_CFG_FULL,
    parameter int unsigned       PEND_DEPTH = 16
) (
    input logic clk,
    input logic rst_n,

    // registers of the port
    input  logic        cfg_valid,
    input  logic        cfg_write,
    input  logic [ 7:0] cfg_offset,
    input  logic [31:0] cfg_wdata,
    output logic        cfg_rsp_valid,
    output logic        cfg_rsp_error,
    output logic [31:0] cfg_rsp_rdata,

    input stg_time_t limit,
    input stg_step_t step,
    input logic      rewind_done,
    input logic      cal_oper_nonzero,
    input logic      cal_pending,

    // tt path
    output logic                              active,
    output logic                              req_valid,
    output stg_tt_req_t                       req,
    input  logic                              req_ready,
    output stg_next_t                         next,
    input  logic                              taken,
    output logic                              line_valid,
    output logic            [LINE_DATA_W-1:0] line_data,
    output logic                              line_last,
    input  logic                              line_ready,
    input  logic                              launch_valid,
    input  stg_launch_evt_t                   launch_evt,
    input  logic                              flush_valid,
    input  stg_flush_evt_t                    flush_evt,
    input  logic                              flush_ready,
    output logic                              done_evt,
    output logic                              stopped_evt,
    output logic                              error_evt,

    // memory reads
    output logic                     ar_want,
    output logic [RP_ADDR_W_MAX-1:0] ar_addr,
    output logic [              7:0] ar_len,
    input  logic                     ar_grant,
    input  logic                     beat_valid,
    input  logic                     beat_error,
    input  logic [    RP_DATA_W-1:0] beat_data
);

  localparam int unsigned ROWS = CFG.replay_buf_bytes / RP_ROW_BYTES;
  localparam int unsigned ROW_W = $clog2(ROWS);
  localparam int unsigned PEND_W = $clog2(PEND_DEPTH + 1);
  localparam int unsigned INFLIGHT_W = 16;
  localparam logic [RP_ADDR_W_MAX:0] ADDR_END = (RP_ADDR_W_MAX + 1)'(1) << CFG.replay_addr_w;

  // parameters
  logic          [RP_ADDR_W_MAX-1:0] base;
  logic          [     RP_OFF_W-1:0] size;
  stg_time_t                         start_time;
  logic          [    RP_LOOP_W-1:0] loops;
  stg_time_t                         period;
  logic                              params_bad;
  logic                              start_late;
  logic                              calendar_busy;

  // state
  logic          [              2:0] state;
  logic          [              2:0] outcome;
  logic          [              2:0] refusal;
  logic                              ended;
  logic          [RP_ADDR_W_MAX-1:0] error_addr;
  logic          [   INFLIGHT_W-1:0] inflight;

  logic                              busy;
  logic                              is_ctrl;
  logic                              arm_cmd;
  logic                              stop_cmd;
  logic          [              2:0] arm_reason;
  logic                              arm_ok;
  logic                              start;
  logic                              stoppable;
  logic                              end_now;
  logic                              param_write;
  logic                              offset_known;
  logic                              read_only;
  logic          [             31:0] rdata;

  // sub-units
  rp_row_t                           free_row;
  rp_row_t                           written_row;
  logic          [        ROW_W-1:0] beat_row;
  logic                              bus_error_valid;
  rp_row_t                           bus_error_row;
  logic          [RP_ADDR_W_MAX-1:0] bus_error_addr;
  logic                              fetch_idle;

  logic                              parse_read_req;
  logic          [        ROW_W-1:0] parse_read_row;
  logic                              parse_read_grant;
  logic                              parse_read_valid;
  logic          [    RP_DATA_W-1:0] parse_read_data;
  logic                              line_read_req;
  logic          [        ROW_W-1:0] line_read_row;
  logic                              line_read_grant;
  logic                              line_read_valid;
  logic          [    RP_DATA_W-1:0] line_read_data;

  logic                              item_valid;
  rp_item_t                          item;
  logic                              item_ready;
  logic                              parse_flush;
  logic                              parse_load;
  rp_resume_t                        parse_place;
  logic                              parse_anchor;
  logic                              anchor_valid;
  logic                              anchor_move;
  stg_time_t                         anchor_start;

  logic                              copy_valid;
  rp_copy_t                          copy;
  logic                              emit;
  logic                              emit_last;
  logic                              error_take;
  rp_item_kind_e                     error_kind;
  logic          [     RP_OFF_W-1:0] error_offset;
  logic                              discard_valid;
  logic          [       PEND_W-1:0] discard_count;
  logic          [    RP_LOOP_W-1:0] loops_done;
  logic                              reemit_idle;
  logic                              lines_idle;
  stg_next_t                         emit_next;
  logic                              drained;
  logic                              parse_idle;

  // register access
  assign busy = (state == RPS_ARMED) || (state == RPS_RUNNING) || (state == RPS_DRAINING);
  assign is_ctrl = (cfg_offset == 8'(RP_CTRL));
  assign arm_cmd = cfg_valid && cfg_write && is_ctrl && cfg_wdata[RP_CTRL_ARM];
  assign stop_cmd = cfg_valid && cfg_write && is_ctrl && cfg_wdata[RP_CTRL_STOP];

  always_comb begin
    if (busy) begin
      arm_reason = RPR_BUSY;
    end else if (params_bad) begin
      arm_reason = RPR_PARAM;
    end else if (calendar_busy) begin
      arm_reason = RPR_CALENDAR;
    end else if (start_late) begin
      arm_reason = RPR_TIME;
    end else begin
      arm_reason = RPR_NONE;
    end
  end

  assign arm_ok = (arm_reason == RPR_NONE);
  assign start = arm_cmd && arm_ok;

  // a stop in the write of an accepted arm acts on the armed replay
  assign stoppable = start || (state == RPS_ARMED) || (state == RPS_RUNNING);
  assign end_now = stop_cmd && stoppable;

  always_comb begin
    offset_known = 1'b1;
    read_only = 1'b0;
    param_write = 1'b0;
    rdata = '0;
    case (32'(cfg_offset))
      RP_BASE_LO: begin
        rdata = {base[31:6], 6'd0};
        param_write = 1'b1;
      end
      RP_BASE_HI: begin
        rdata = 32'(base[RP_ADDR_W_MAX-1:32]);
        param_write = 1'b1;
      end
      RP_SIZE: begin
        rdata = {size[31:4], 4'd0};
        param_write = 1'b1;
      end
      RP_START_SEC_HI: begin
        rdata = 32'(start_time.sec[SEC_W-1:32]);
        param_write = 1'b1;
      end
      RP_START_SEC_LO: begin
        rdata = start_time.sec[31:0];
        param_write = 1'b1;
      end
      RP_START_NS: begin
        rdata = start_time.ns;
        param_write = 1'b1;
      end
      RP_LOOPS: begin
        rdata = loops;
        param_write = 1'b1;
      end
      RP_PERIOD_SEC: begin
        rdata = period.sec[31:0];
        param_write = 1'b1;
      end
      RP_PERIOD_NS: begin
        rdata = period.ns;
        param_write = 1'b1;
      end
      RP_CTRL: rdata = '0;
      RP_STATE: begin
        rdata = 32'(state);
        read_only = 1'b1;
      end
      RP_REFUSAL: begin
        rdata = 32'(refusal);
        read_only = 1'b1;
      end
      RP_ERR_ADDR_LO: begin
        rdata = error_addr[31:0];
        read_only = 1'b1;
      end
      RP_ERR_ADDR_HI: begin
        rdata = 32'(error_addr[RP_ADDR_W_MAX-1:32]);
        read_only = 1'b1;
      end
      RP_LOOPS_DONE: begin
        rdata = loops_done;
        read_only = 1'b1;
      end
      default: offset_known = 1'b0;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_rsp_valid <= 1'b0;
      cfg_rsp_error <= 1'b0;
      cfg_rsp_rdata <= '0;
    end else begin
      cfg_rsp_valid <= cfg_valid;
      cfg_rsp_error <= 1'b0;
      cfg_rsp_rdata <= '0;
      if (cfg_valid) begin
        if (!offset_known) begin
          cfg_rsp_error <= 1'b1;
        end else if (cfg_write) begin
          cfg_rsp_error <= read_only || (param_write && busy) || (arm_cmd && !arm_ok);
        end else begin
          cfg_rsp_rdata <= rdata;
        end
      end
    end
  end

  // parameter registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      base       <= '0;
      size       <= '0;
      start_time <= '0;
      loops      <= '0;
      period     <= '0;
    end else if (cfg_valid && cfg_write && param_write && !busy) begin
      case (32'(cfg_offset))
        RP_BASE_LO: base[31:0] <= {cfg_wdata[31:6], 6'd0};
        RP_BASE_HI: base[RP_ADDR_W_MAX-1:32] <= cfg_wdata[RP_ADDR_W_MAX-33:0];
        RP_SIZE: size <= {cfg_wdata[31:4], 4'd0};
        RP_START_SEC_HI: start_time.sec[SEC_W-1:32] <= cfg_wdata[SEC_W-33:0];
        RP_START_SEC_LO: start_time.sec[31:0] <= cfg_wdata;
        RP_START_NS: start_time.ns <= {2'd0, cfg_wdata[29:0]};
        RP_LOOPS: loops <= cfg_wdata;
        RP_PERIOD_SEC: period.sec <= SEC_W'(cfg_wdata);
        RP_PERIOD_NS: period.ns <= {2'd0, cfg_wdata[29:0]};
        default: ;
      endcase
    end
  end

  // arm checks, formed a cycle ahead from the registers, the calendar and the lookahead limit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      params_bad    <= 1'b1;
      start_late    <= 1'b1;
      calendar_busy <= 1'b1;
    end else begin
      params_bad <= (size == '0) || (({1'b0, base} + (RP_ADDR_W_MAX + 1)'(size)) > ADDR_END)
          || (period.ns >= NS_PER_SEC) || (start_time.ns >= NS_PER_SEC)
          || ((loops != 32'd1) && (period == '0));
      start_late <= time_lt(start_time, limit);
      calendar_busy <= cal_oper_nonzero || cal_pending;
    end
  end

  // replay state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state       <= RPS_IDLE;
      outcome     <= RPS_DONE;
      refusal     <= RPR_NONE;
      ended       <= 1'b0;
      error_addr  <= '0;
      done_evt    <= 1'b0;
      stopped_evt <= 1'b0;
      error_evt   <= 1'b0;
    end else begin
      done_evt    <= 1'b0;
      stopped_evt <= 1'b0;
      error_evt   <= 1'b0;
      if (arm_cmd && !arm_ok) begin
        refusal <= arm_reason;
      end

      if (start) begin
        state      <= RPS_ARMED;
        ended      <= 1'b0;
        error_addr <= '0;
      end else if (emit && state == RPS_ARMED) begin
        state <= RPS_RUNNING;
      end

      if (end_now) begin
        ended   <= 1'b1;
        outcome <= RPS_STOPPED;
        state   <= RPS_DRAINING;
      end else if (error_take) begin
        ended <= 1'b1;
        state <= RPS_DRAINING;
        if (error_kind == RP_ITEM_FORMAT) begin
          outcome    <= RPS_FORMAT_ERROR;
          error_addr <= wide_add(base, error_offset, 1'b0);
        end else begin
          outcome    <= RPS_BUS_ERROR;
          error_addr <= bus_error_addr;
        end
      end else if (emit_last && !ended) begin
        ended   <= 1'b1;
        outcome <= RPS_DONE;
        state   <= RPS_DRAINING;
      end else if (state == RPS_DRAINING && drained) begin
        state       <= outcome;
        done_evt    <= (outcome == RPS_DONE);
        stopped_evt <= (outcome == RPS_STOPPED);
        error_evt   <= (outcome == RPS_FORMAT_ERROR) || (outcome == RPS_BUS_ERROR);
      end
    end
  end

  // replay items in the tt path: emitted, less launched, flushed and discarded by a step
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight <= '0;
    end else if (start) begin
      inflight <= '0;
    end else begin
      inflight <= inflight + INFLIGHT_W'(emit)
                - INFLIGHT_W'(launch_valid && launch_evt.replay)
                - INFLIGHT_W'(flush_valid && flush_ready && flush_evt.replay)
                - (discard_valid ? INFLIGHT_W'(discard_count) : '0);
    end
  end

  assign drained = ended && (inflight == '0) && fetch_idle && lines_idle && reemit_idle
                && !step.valid;

  assign active = busy;

  // the parser of an ended replay is emptied, so parameter writes reach no stalled item
  assign parse_idle = !busy && !start;
  assign next = busy ? emit_next : '0;

  stg_replay_fetch #(
      .ROWS (ROWS),
      .BURST(CFG.replay_burst)
  ) u_fetch (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (start),
      .base_row_in(base[RP_ADDR_W_MAX-1:6]),
      .size       (size),
      .loops      (loops),
      .halt       (ended || end_now),
      .free_row   (free_row),
      .written_row(written_row),
      .ar_want    (ar_want),
      .ar_addr    (ar_addr),
      .ar_len     (ar_len),
      .ar_grant   (ar_grant),
      .beat_valid (beat_valid),
      .beat_error (beat_error),
      .beat_row   (beat_row),
      .error_valid(bus_error_valid),
      .error_row  (bus_error_row),
      .error_addr (bus_error_addr),
      .idle       (fetch_idle)
  );

  stg_replay_buf #(
      .ROWS(ROWS)
  ) u_buf (
      .clk        (clk),
      .rst_n      (rst_n),
      .write_en   (beat_valid),
      .write_row  (beat_row),
      .write_data (beat_data),
      .parse_req  (parse_read_req),
      .parse_row  (parse_read_row),
      .parse_grant(parse_read_grant),
      .parse_valid(parse_read_valid),
      .parse_data (parse_read_data),
      .line_req   (line_read_req),
      .line_row   (line_read_row),
      .line_grant (line_read_grant),
      .line_valid (line_read_valid),
      .line_data  (line_read_data)
  );

  stg_replay_parse #(
      .ROWS(ROWS)
  ) u_parse (
      .clk         (clk),
      .rst_n       (rst_n),
      .load        (parse_load),
      .load_place  (parse_place),
      .load_anchor (parse_anchor),
      .flush       (parse_flush || parse_idle),
      .run         (busy),
      .size        (size),
      .loops       (loops),
      .period      (period),
      .written_row (written_row),
      .error_valid (bus_error_valid),
      .error_row   (bus_error_row),
      .read_req    (parse_read_req),
      .read_row    (parse_read_row),
      .read_grant  (parse_read_grant),
      .read_valid  (parse_read_valid),
      .read_data   (parse_read_data),
      .item_valid  (item_valid),
      .item        (item),
      .item_ready  (item_ready),
      .anchor_valid(anchor_valid),
      .anchor_move (anchor_move),
      .anchor_start(anchor_start)
  );

  stg_replay_emit #(
      .PEND_DEPTH(PEND_DEPTH)
  ) u_emit (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (start),
      .start_time   (start_time),
      .limit        (limit),
      .step         (step),
      .rewind_done  (rewind_done),
      .ended        (ended),
      .end_now      (end_now),
      .reemit_idle  (reemit_idle),
      .item_valid   (item_valid),
      .item         (item),
      .item_ready   (item_ready),
      .parse_flush  (parse_flush),
      .parse_load   (parse_load),
      .parse_place  (parse_place),
      .parse_anchor (parse_anchor),
      .anchor_valid (anchor_valid),
      .anchor_move  (anchor_move),
      .anchor_start (anchor_start),
      .written_row  (written_row),
      .error_valid  (bus_error_valid),
      .error_row    (bus_error_row),
      .req_valid    (req_valid),
      .req          (req),
      .req_ready    (req_ready),
      .next         (emit_next),
      .taken        (taken),
      .copy_valid   (copy_valid),
      .copy         (copy),
      .emit         (emit),
      .emit_last    (emit_last),
      .error_take   (error_take),
      .error_kind   (error_kind),
      .error_offset (error_offset),
      .discard_valid(discard_valid),
      .discard_count(discard_count),
      .loops_done   (loops_done)
  );

  stg_replay_lines #(
      .ROWS(ROWS)
  ) u_lines (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (start),
      .copy_valid(copy_valid),
      .copy      (copy),
      .read_req  (line_read_req),
      .read_row  (line_read_row),
      .read_grant(line_read_grant),
      .read_valid(line_read_valid),
      .read_data (line_read_data),
      .line_valid(line_valid),
      .line_data (line_data),
      .line_last (line_last),
      .line_ready(line_ready),
      .free_row  (free_row),
      .idle      (lines_idle)
  );

  logic unused_signals;
  assign unused_signals = ^{launch_evt, flush_evt};

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */
  inflight_never_negative :
  assert property (@(posedge clk) disable iff (!rst_n) !inflight[INFLIGHT_W-1])
  else $error("stg_replay_port: more replay frames left the path than were emitted");

  one_outcome_event :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({done_evt, stopped_evt, error_evt}))
  else $error("stg_replay_port: two outcome events at once");

  drained_only_when_ended :
  assert property (@(posedge clk) disable iff (!rst_n) (state == RPS_DRAINING) |-> ended)
  else $error("stg_replay_port: draining before emission ended");

  no_emission_after_end :
  assert property (@(posedge clk) disable iff (!rst_n) emit |-> busy)
  else $error("stg_replay_port: record emitted outside an active replay");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
