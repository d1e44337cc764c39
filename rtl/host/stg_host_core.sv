module stg_host_core #(
    parameter stg_pkg::stg_cfg_t CFG = stg_pkg::STG_CFG_FULL,
    parameter type req_t = stg_pkg::stg_reg_req_t,
    parameter type rsp_t = stg_pkg::stg_reg_rsp_t,
    parameter int unsigned NUM_TARGETS = 1
) (
    input logic clk,
    input logic rst_n,
    input logic host_up,

    input  logic                           req_valid,
    output logic                           req_ready,
    input  logic                           req_write,
    input  logic                           req_strb_ok,
    input  logic [stg_pkg::REG_ADDR_W-1:0] req_addr,
    input  logic [stg_pkg::REG_DATA_W-1:0] req_wdata,

    output logic                           rsp_valid,
    input  logic                           rsp_ready,
    output logic                           rsp_write,
    output logic                           rsp_error,
    output logic [stg_pkg::REG_DATA_W-1:0] rsp_rdata,

    output req_t                   reg_req,
    input  rsp_t [NUM_TARGETS-1:0] reg_rsp_in,

    input  stg_pkg::stg_time_t                   tl_next,
    output stg_pkg::stg_commit_t [CFG.ports-1:0] cal_commit,
    input  logic                 [CFG.ports-1:0] cal_commit_done,
    input  logic                 [CFG.ports-1:0] cal_admin_ok,
    input  logic                 [CFG.ports-1:0] cal_admin_nonzero,
    input  logic                 [CFG.ports-1:0] rp_active,
    output stg_pkg::stg_commit_t                 strm_commit,
    input  logic                                 strm_commit_done,
    output logic                 [CFG.ports-1:0] cal_pending,
    output logic                                 strm_pending,
    input  logic                                 ts_event,
    input  logic                 [CFG.ports-1:0] step_busy,
    input  logic                 [CFG.ports-1:0] rp_done_evt,
    input  logic                 [CFG.ports-1:0] rp_stopped_evt,
    input  logic                 [CFG.ports-1:0] rp_error_evt,
    output logic                                 irq_core
);

  import stg_pkg::*;
  import stg_regmap_pkg::*;

  localparam int unsigned TIMER_W = $clog2(REG_TIMEOUT + 1);
  localparam int unsigned IRQ_W = IRQ_BITS;
  localparam int unsigned OFFSET_W = 12;
  localparam int unsigned STATUS_PENDING = 8;
  localparam int unsigned CAL_STRIDE_SHIFT = $clog2(G_CAL_COMMIT_STRIDE);
  localparam int unsigned CHANGE_NS_W = 30;

  typedef enum logic [1:0] {
    ENGINE_IDLE = 2'd0,
    ENGINE_BUS  = 2'd1,
    ENGINE_RESP = 2'd2
  } engine_state_e;

  typedef struct packed {
    logic [1:0] state;
    logic [2:0] reason;
  } commit_status_t;

  engine_state_e                        state;
  logic                                 take;
  logic                                 stale;
  logic           [   TIMER_W-1:0]      timer;
  rsp_t                                 bus_rsp;

  logic                                 aligned;
  logic                                 in_global;
  logic                                 in_unit_window;
  logic           [  OFFSET_W-1:0]      offset;
  logic                                 local_write;
  logic                                 local_error;
  logic           [REG_DATA_W-1:0]      local_rdata;

  // global registers
  logic           [     IRQ_W-1:0]      irq_sticky;
  logic           [     IRQ_W-1:0]      irq_status;
  logic           [     IRQ_W-1:0]      irq_enable;
  logic           [REG_DATA_W-1:0]      scratch;
  logic                                 step_busy_any;
  logic                                 step_busy_any_q;
  logic                                 step_done;
  stg_time_t                            strm_change;
  commit_status_t                       strm_status;
  stg_time_t      [ CFG.ports-1:0]      cal_change;
  commit_status_t [ CFG.ports-1:0]      cal_status;

  // commit checks
  stg_time_t                            change_floor;
  logic                                 floor_wrap;
  logic           [      NS_W-1:0]      floor_sum;
  logic           [      NS_W-1:0]      floor_sum_wrapped;
  logic           [      NS_W-1:0]      change_ns;
  logic                                 change_ns_error;
  logic                                 cal_hit;
  logic           [    PORT_W-1:0]      cal_port;
  logic           [           4:0]      cal_word;
  logic                                 strm_commit_write;
  logic           [ CFG.ports-1:0]      cal_commit_write;
  logic                                 strm_refuse;
  logic           [           2:0]      strm_reason;
  logic           [ CFG.ports-1:0]      cal_refuse;
  logic           [ CFG.ports-1:0][2:0] cal_reason;

  function automatic logic in_range(logic [REG_ADDR_W-1:0] addr, logic [REG_ADDR_W-1:0] base,
                                    logic [REG_ADDR_W-1:0] size);
    return (addr >= base) && (addr < base + size);
  endfunction

  // window decode
  assign aligned = (req_addr[1:0] == 2'b00);
  assign in_global = in_range(req_addr, WIN_GLOBAL_BASE, WIN_GLOBAL_SIZE);
  assign in_unit_window = in_range(
      req_addr, WIN_PTC_BASE, WIN_PTC_SIZE
  ) || in_range(
      req_addr, WIN_CAL_CTRL_BASE, WIN_CAL_CTRL_SIZE
  ) || in_range(
      req_addr, WIN_BG_BASE, WIN_BG_SIZE
  ) || in_range(
      req_addr, WIN_STAT_PORT_BASE, WIN_STAT_PORT_SIZE
  ) || in_range(
      req_addr, WIN_TS_BASE, WIN_TS_SIZE
  ) || in_range(
      req_addr, WIN_STRM_CTRL_BASE, WIN_STRM_CTRL_SIZE
  ) || in_range(
      req_addr, WIN_LAYOUT_BASE, WIN_LAYOUT_SIZE
  ) || in_range(
      req_addr, WIN_MODDEF_BASE, WIN_MODDEF_SIZE
  ) || in_range(
      req_addr, WIN_TMPL_BASE, WIN_TMPL_SIZE
  ) || in_range(
      req_addr, WIN_DESC_BASE, WIN_DESC_SIZE
  ) || in_range(
      req_addr, WIN_CAL_BANK_BASE, WIN_CAL_BANK_SIZE
  ) || in_range(
      req_addr, WIN_STAT_STRM_BASE, WIN_STAT_STRM_SIZE
  ) || in_range(
      req_addr, WIN_LIST_BASE, WIN_LIST_SIZE
  ) || in_range(
      req_addr, WIN_RX_BASE, WIN_RX_SIZE
  ) || in_range(
      req_addr, WIN_RX_STRM_BASE, WIN_RX_STRM_SIZE
  ) || in_range(
      req_addr, WIN_REPLAY_BASE, WIN_REPLAY_SIZE
  );
  assign offset = req_addr[OFFSET_W-1:0];

  // request engine, one register access at a time
  assign req_ready = (state == ENGINE_IDLE) && host_up;
  assign take = req_valid && req_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= ENGINE_IDLE;
      stale <= 1'b0;
      timer <= '0;
      reg_req <= '0;
      rsp_write <= 1'b0;
      rsp_error <= 1'b0;
      rsp_rdata <= '0;
    end else begin
      reg_req <= '0;
      case (state)
        ENGINE_IDLE: begin
          stale <= 1'b0;
          if (take) begin
            rsp_write <= req_write;
            rsp_rdata <= '0;
            if (!aligned || (req_write && !req_strb_ok)) begin
              rsp_error <= 1'b1;
              state <= ENGINE_RESP;
            end else if (in_global) begin
              rsp_error <= local_error;
              rsp_rdata <= local_error ? '0 : local_rdata;
              state <= ENGINE_RESP;
            end else if (in_unit_window) begin
              reg_req.valid <= 1'b1;
              reg_req.write <= req_write;
              reg_req.addr <= req_addr;
              reg_req.wdata <= req_write ? req_wdata : '0;
              timer <= '0;
              state <= ENGINE_BUS;
            end else begin
              rsp_error <= 1'b1;
              state <= ENGINE_RESP;
            end
          end
        end
        ENGINE_BUS: begin
          timer <= timer + 1'b1;
          if (!host_up) begin
            stale <= 1'b1;
          end
          if (bus_rsp.valid) begin
            rsp_error <= bus_rsp.error;
            rsp_rdata <= bus_rsp.error ? '0 : bus_rsp.rdata;
            state <= ENGINE_RESP;
          end else if (32'(timer) == REG_TIMEOUT - 1) begin
            rsp_error <= 1'b1;
            state <= ENGINE_RESP;
          end
        end
        ENGINE_RESP: begin
          if (!host_up) begin
            stale <= 1'b1;
          end
          if (stale || !host_up || rsp_ready) begin
            state <= ENGINE_IDLE;
          end
        end
        default: begin
          state <= ENGINE_IDLE;
        end
      endcase
    end
  end

  // responses of all targets, each zero while idle
  always_comb begin
    bus_rsp = '0;
    for (int t = 0; t < NUM_TARGETS; t++) begin
      bus_rsp = bus_rsp | reg_rsp_in[t];
    end
  end

  // a response still owed to a host that has since been reset is dropped
  assign rsp_valid = (state == ENGINE_RESP) && !stale && host_up;

  // lead time plus lookahead, valid for the current word
  assign floor_wrap = (tl_next.ns >= NS_W'(NS_PER_SEC - CFG.lookahead_ns));
  assign floor_sum = tl_next.ns + NS_W'(CFG.lookahead_ns);
  assign floor_sum_wrapped = tl_next.ns - NS_W'(NS_PER_SEC - CFG.lookahead_ns);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      change_floor <= '0;
    end else if (floor_wrap) begin
      change_floor.sec <= tl_next.sec + 1'b1;
      change_floor.ns  <= floor_sum_wrapped;
    end else begin
      change_floor.sec <= tl_next.sec;
      change_floor.ns  <= floor_sum;
    end
  end

  // global window registers
  assign change_ns = NS_W'(req_wdata[CHANGE_NS_W-1:0]);
  assign change_ns_error = req_write && (change_ns >= NS_PER_SEC);
  assign local_write = take && aligned && in_global && req_write && req_strb_ok;
  assign cal_hit = (32'(offset) >= G_CAL_COMMIT_BASE)
      && (32'(offset) < G_CAL_COMMIT_BASE + CFG.ports * G_CAL_COMMIT_STRIDE);
  assign cal_port = PORT_W'((32'(offset) - G_CAL_COMMIT_BASE) >> CAL_STRIDE_SHIFT);
  assign cal_word = offset[4:0];

  assign irq_status = irq_sticky | (IRQ_W'(ts_event) << IRQ_TS);

  // step sequences of all ports ended
  assign step_busy_any = |step_busy;
  assign step_done = step_busy_any_q && !step_busy_any;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_busy_any_q <= 1'b0;
    end else begin
      step_busy_any_q <= step_busy_any;
    end
  end

  always_comb begin
    local_error = 1'b0;
    local_rdata = '0;
    if (cal_hit) begin
      case (32'(cal_word))
        G_CAL_CHANGE_SEC_HI: local_rdata = 32'(cal_change[cal_port].sec[SEC_W-1:32]);
        G_CAL_CHANGE_SEC_LO: local_rdata = cal_change[cal_port].sec[31:0];
        G_CAL_CHANGE_NS: begin
          local_rdata = cal_change[cal_port].ns;
          local_error = change_ns_error;
        end
        G_CAL_COMMIT: local_rdata = '0;
        G_CAL_STATUS: begin
          local_rdata = 32'({cal_status[cal_port].reason, 2'b00, cal_status[cal_port].state});
          local_rdata[STATUS_PENDING] = cal_pending[cal_port];
          local_error = req_write;
        end
        default: local_error = 1'b1;
      endcase
    end else begin
      case (32'(offset))
        G_ID: begin
          local_rdata = ID_VALUE;
          local_error = req_write;
        end
        G_VERSION: begin
          local_rdata = VERSION_VALUE;
          local_error = req_write;
        end
        G_CFG_SIZE: begin
          local_rdata = {CFG.entries[15:0], CFG.streams[15:0]};
          local_error = req_write;
        end
        G_CFG_PORTS: begin
          local_rdata = {CFG.ports[7:0], CFG.be_slots[7:0], CFG.templates[15:0]};
          local_error = req_write;
        end
        G_IRQ_STATUS: local_rdata = 32'(irq_status);
        G_IRQ_ENABLE: local_rdata = 32'(irq_enable);
        G_SCRATCH: local_rdata = scratch;
        G_STRM_CHANGE_SEC_HI: local_rdata = 32'(strm_change.sec[SEC_W-1:32]);
        G_STRM_CHANGE_SEC_LO: local_rdata = strm_change.sec[31:0];
        G_STRM_CHANGE_NS: begin
          local_rdata = strm_change.ns;
          local_error = change_ns_error;
        end
        G_STRM_COMMIT: local_rdata = '0;
        G_STRM_STATUS: begin
          local_rdata = 32'({strm_status.reason, 2'b00, strm_status.state});
          local_rdata[STATUS_PENDING] = strm_pending;
          local_error = req_write;
        end
        default: local_error = 1'b1;
      endcase
    end
  end

  // commit requests
  assign strm_commit_write = local_write && !local_error && !cal_hit
      && (32'(offset) == G_STRM_COMMIT) && req_wdata[0];

  always_comb begin
    for (int p = 0; p < CFG.ports; p++) begin
      cal_commit_write[p] = local_write && !local_error && cal_hit && (32'(cal_port) == p)
          && (32'(cal_word) == G_CAL_COMMIT) && req_wdata[0];
    end
  end

  // refusal order: busy, change time, calendar parameters, then a replay of the port
  always_comb begin
    strm_refuse = 1'b1;
    if (strm_pending) begin
      strm_reason = CR_BUSY;
    end else if (time_lt(strm_change, change_floor)) begin
      strm_reason = CR_TIME;
    end else begin
      strm_reason = CR_NONE;
      strm_refuse = 1'b0;
    end
    for (int p = 0; p < CFG.ports; p++) begin
      cal_refuse[p] = 1'b1;
      if (cal_pending[p]) begin
        cal_reason[p] = CR_BUSY;
      end else if (time_lt(cal_change[p], change_floor)) begin
        cal_reason[p] = CR_TIME;
      end else if (!cal_admin_ok[p]) begin
        cal_reason[p] = CR_PARAM;
      end else if (rp_active[p] && cal_admin_nonzero[p]) begin
        cal_reason[p] = CR_REPLAY;
      end else begin
        cal_reason[p] = CR_NONE;
        cal_refuse[p] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_sticky <= '0;
      irq_enable <= '0;
      scratch <= '0;
      strm_change <= '0;
      strm_status <= '0;
      strm_pending <= 1'b0;
      strm_commit <= '0;
      cal_change <= '0;
      cal_status <= '0;
      cal_pending <= '0;
      cal_commit <= '0;
    end else begin
      strm_commit.valid <= 1'b0;
      for (int p = 0; p < CFG.ports; p++) begin
        cal_commit[p].valid <= 1'b0;
      end

      // plain registers
      if (local_write && !local_error && !cal_hit) begin
        case (32'(offset))
          G_IRQ_ENABLE: irq_enable <= req_wdata[IRQ_W-1:0];
          G_SCRATCH: scratch <= req_wdata;
          G_STRM_CHANGE_SEC_HI: strm_change.sec[SEC_W-1:32] <= req_wdata[SEC_W-33:0];
          G_STRM_CHANGE_SEC_LO: strm_change.sec[31:0] <= req_wdata;
          G_STRM_CHANGE_NS: strm_change.ns <= change_ns;
          default: begin
          end
        endcase
      end
      if (local_write && !local_error && cal_hit) begin
        case (32'(cal_word))
          G_CAL_CHANGE_SEC_HI: cal_change[cal_port].sec[SEC_W-1:32] <= req_wdata[SEC_W-33:0];
          G_CAL_CHANGE_SEC_LO: cal_change[cal_port].sec[31:0] <= req_wdata;
          G_CAL_CHANGE_NS: cal_change[cal_port].ns <= change_ns;
          default: begin
          end
        endcase
      end

      // stream commit
      if (strm_commit_done && strm_pending) begin
        strm_pending <= 1'b0;
        strm_status  <= '{state: CS_DONE, reason: CR_NONE};
      end
      if (strm_commit_write) begin
        if (strm_refuse) begin
          strm_status <= '{state: CS_REFUSED, reason: strm_reason};
        end else begin
          strm_status <= '{state: CS_PENDING, reason: CR_NONE};
          strm_pending <= 1'b1;
          strm_commit.valid <= 1'b1;
          strm_commit.change <= strm_change;
        end
      end

      // calendar commits
      for (int p = 0; p < CFG.ports; p++) begin
        if (cal_commit_done[p] && cal_pending[p]) begin
          cal_pending[p] <= 1'b0;
          cal_status[p]  <= '{state: CS_DONE, reason: CR_NONE};
        end
        if (cal_commit_write[p]) begin
          if (cal_refuse[p]) begin
            cal_status[p] <= '{state: CS_REFUSED, reason: cal_reason[p]};
          end else begin
            cal_status[p] <= '{state: CS_PENDING, reason: CR_NONE};
            cal_pending[p] <= 1'b1;
            cal_commit[p].valid <= 1'b1;
            cal_commit[p].change <= cal_change[p];
          end
        end
      end

      // interrupt status, set wins over a clear in the same cycle
      begin
        logic [IRQ_W-1:0] set_bits;
        logic [IRQ_W-1:0] clear_bits;
        set_bits   = '0;
        clear_bits = '0;
        if (local_write && !local_error && !cal_hit && (32'(offset) == G_IRQ_STATUS)) begin
          clear_bits = req_wdata[IRQ_W-1:0];
        end
        set_bits[IRQ_STRM_DONE] = strm_commit_done && strm_pending;
        set_bits[IRQ_STRM_REFUSED] = strm_commit_write && strm_refuse;
        set_bits[IRQ_STEP_DONE] = step_done;
        for (int p = 0; p < CFG.ports; p++) begin
          set_bits[IRQ_CAL_DONE+p] = cal_commit_done[p] && cal_pending[p];
          set_bits[IRQ_CAL_REFUSED+p] = cal_commit_write[p] && cal_refuse[p];
          set_bits[IRQ_RP_DONE+p] = rp_done_evt[p];
          set_bits[IRQ_RP_STOPPED+p] = rp_stopped_evt[p];
          set_bits[IRQ_RP_ERROR+p] = rp_error_evt[p];
        end
        irq_sticky <= (irq_sticky & ~clear_bits) | set_bits;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_core <= 1'b0;
    end else begin
      irq_core <= |(irq_status & irq_enable);
    end
  end

`ifndef SYNTHESIS
  // disable iff reads the reset as data, which the linter reports as a mixed use
  /* verilator lint_off SYNCASYNCNET */
  one_request_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) reg_req.valid |-> (state == ENGINE_BUS))
  else $error("stg_host_core: register request issued outside the bus state");

  request_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) reg_req.valid |=> !reg_req.valid)
  else $error("stg_host_core: register request longer than one cycle");

  response_only_when_owed :
  assert property (@(posedge clk) disable iff (!rst_n) bus_rsp.valid |-> (state == ENGINE_BUS)
    && !reg_req.valid)
  else $error("stg_host_core: register response with no request waiting");

  one_target_answers :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(reg_rsp_valid_bits()) <= 1)
  else $error("stg_host_core: more than one target answered");

  response_within_timeout :
  assert property (@(posedge clk) disable iff (!rst_n)
    (state == ENGINE_BUS) |-> (32'(timer) < REG_TIMEOUT))
  else $error("stg_host_core: waited past the register timeout");

  step_done_sets_status :
  assert property (@(posedge clk) disable iff (!rst_n) step_done |=> irq_sticky[IRQ_STEP_DONE])
  else $error("stg_host_core: end of the step sequences not recorded in the interrupt status");

  done_only_when_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!strm_commit_done || strm_pending) && ((cal_commit_done & ~cal_pending) == '0))
  else $error("stg_host_core: commit done with no commit pending");

  for (genvar p = 0; p < CFG.ports; p++) begin : g_replay_checks
    no_commit_beside_replay :
    assert property (@(posedge clk) disable iff (!rst_n) cal_commit[p].valid |-> !$past(
        rp_active[p] && cal_admin_nonzero[p]
    ))
    else $error("stg_host_core: calendar commit of port %0d accepted while it replays", p);

    replay_end_sets_status :
    assert property (@(posedge clk) disable iff (!rst_n)
      rp_done_evt[p] || rp_stopped_evt[p] || rp_error_evt[p] |=>
        (!$past(
        rp_done_evt[p]
    ) || irq_sticky[IRQ_RP_DONE+p]) && (!$past(
        rp_stopped_evt[p]
    ) || irq_sticky[IRQ_RP_STOPPED+p]) && (!$past(
        rp_error_evt[p]
    ) || irq_sticky[IRQ_RP_ERROR+p]))
    else $error("stg_host_core: end of the replay of port %0d not in the interrupt status", p);
  end

  response_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    rsp_valid && !rsp_ready |=> !host_up || (rsp_valid && $stable(
      {rsp_error, rsp_rdata}
  )))
  else $error("stg_host_core: response dropped before it was taken");
  /* verilator lint_on SYNCASYNCNET */

  function automatic logic [NUM_TARGETS-1:0] reg_rsp_valid_bits();
    for (int t = 0; t < NUM_TARGETS; t++) begin
      reg_rsp_valid_bits[t] = reg_rsp_in[t].valid;
    end
  endfunction
`endif

endmodule
