module stg_cal
  import stg_pkg::*;
#(
    parameter stg_pkg::stg_cfg_t CFG = stg_pkg::STG_CFG_FULL,
    parameter type req_t = stg_pkg::stg_reg_req_t,
    parameter type rsp_t = stg_pkg::stg_reg_rsp_t
) (
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  req_t                                           reg_req,
    output rsp_t                                           reg_rsp,
    input  stg_pkg::stg_time_t                             tl,
    input  stg_pkg::stg_step_t                             step,
    input  logic                 [CFG.ports-1:0]           rewind_done,
    input  stg_pkg::stg_commit_t [CFG.ports-1:0]           cal_commit,
    output logic                 [CFG.ports-1:0]           cal_commit_done,
    output logic                 [CFG.ports-1:0]           cal_admin_ok,
    input  logic                 [CFG.ports-1:0]           cal_pending,
    output logic                 [CFG.ports-1:0]           tt_req_valid,
    output stg_pkg::stg_tt_req_t [CFG.ports-1:0]           tt_req,
    input  logic                 [CFG.ports-1:0]           tt_req_ready,
    output stg_pkg::stg_next_t   [CFG.ports-1:0]           cal_next,
    output logic                 [CFG.ports-1:0]           skip_evt,
    // capture replay in place of the calendar
    input  logic                 [CFG.ports-1:0]           rp_active,
    input  logic                 [CFG.ports-1:0]           rp_req_valid,
    input  stg_pkg::stg_tt_req_t [CFG.ports-1:0]           rp_req,
    output logic                 [CFG.ports-1:0]           rp_req_ready,
    input  stg_pkg::stg_next_t   [CFG.ports-1:0]           rp_next,
    output logic                 [CFG.ports-1:0]           cal_oper_nonzero,
    output logic                 [CFG.ports-1:0]           cal_admin_nonzero,
    // cycle time of each running walk, 0 when none runs, all ones while the port replays
    output logic                 [CFG.ports-1:0][NS_W-1:0] cal_cycle,
    // One cycle, in the cycle in which cal_cycle shows the change, when the walk goes on with
    // another calendar: a swap to a committed calendar (a start from idle and a stop among them),
    // or a restart after a step's rewinds on another calendar than the one walked before the
    // step. A swap cut back by a step is no switch. Never raised while the port replays.
    output logic                 [CFG.ports-1:0]           cal_switch
);

  localparam int unsigned INDEX_W = (CFG.entries > 1) ? $clog2(CFG.entries) : 1;
  localparam int unsigned COUNT_W = $clog2(CFG.entries + 1);
  localparam logic [NS_W-1:0] LOOKAHEAD_NS = NS_W'(CFG.lookahead_ns);

  // The limit is formed from tl in one cycle, so the engines can compare against it a cycle
  // before they use it.
  stg_time_t limit_next;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      limit_next <= '0;
    end else begin
      limit_next <= lookahead_limit(tl, LOOKAHEAD_NS);
    end
  end

  stg_time_t   [CFG.ports-1:0]              admin_base;
  logic        [CFG.ports-1:0][   NS_W-1:0] admin_cycle;
  logic        [CFG.ports-1:0][COUNT_W-1:0] admin_count;
  logic        [CFG.ports-1:0]              running;
  logic        [CFG.ports-1:0]              oper_bank;
  logic        [CFG.ports-1:0][        1:0] phase;
  stg_time_t   [CFG.ports-1:0]              oper_base;
  logic        [CFG.ports-1:0][   NS_W-1:0] oper_cycle;
  logic        [CFG.ports-1:0][COUNT_W-1:0] oper_count;
  stg_time_t   [CFG.ports-1:0]              swap_time;
  logic        [CFG.ports-1:0]              host_valid;
  logic                                     host_write;
  logic                                     host_word;
  logic        [  INDEX_W-1:0]              host_entry;
  logic        [CFG.ports-1:0][       31:0] host_wdata;
  logic        [CFG.ports-1:0][       31:0] host_rdata;

  // engine requests, ahead of the replay mux
  logic        [CFG.ports-1:0]              engine_req_valid;
  stg_tt_req_t [CFG.ports-1:0]              engine_req;
  logic        [CFG.ports-1:0]              engine_req_ready;
  stg_next_t   [CFG.ports-1:0]              engine_next;
  logic        [CFG.ports-1:0][   NS_W-1:0] walk_cycle;
  logic        [CFG.ports-1:0]              walk_switch;

  stg_cal_regs #(
      .CFG  (CFG),
      .req_t(req_t),
      .rsp_t(rsp_t)
  ) u_regs (
      .clk        (clk),
      .rst_n      (rst_n),
      .reg_req    (reg_req),
      .reg_rsp    (reg_rsp),
      .cal_pending(cal_pending),
      .admin_base (admin_base),
      .admin_cycle(admin_cycle),
      .admin_count(admin_count),
      .admin_ok   (cal_admin_ok),
      .running    (running),
      .oper_bank  (oper_bank),
      .phase      (phase),
      .oper_base  (oper_base),
      .oper_cycle (oper_cycle),
      .oper_count (oper_count),
      .swap_time  (swap_time),
      .host_valid (host_valid),
      .host_write (host_write),
      .host_word  (host_word),
      .host_entry (host_entry),
      .host_wdata (host_wdata),
      .host_rdata (host_rdata)
  );

  for (genvar p = 0; p < CFG.ports; p++) begin : g_port
    stg_cal_engine #(
        .CFG(CFG)
    ) u_engine (
        .clk        (clk),
        .rst_n      (rst_n),
        .tl         (tl),
        .limit_next (limit_next),
        .step       (step),
        .rewind_done(rewind_done[p]),
        .commit     (cal_commit[p]),
        .commit_done(cal_commit_done[p]),
        .admin_base (admin_base[p]),
        .admin_cycle(admin_cycle[p]),
        .admin_count(admin_count[p]),
        .running    (running[p]),
        .oper_bank  (oper_bank[p]),
        .phase      (phase[p]),
        .oper_base  (oper_base[p]),
        .oper_cycle (oper_cycle[p]),
        .oper_count (oper_count[p]),
        .swap_time  (swap_time[p]),
        .cal_cycle  (walk_cycle[p]),
        .cal_switch (walk_switch[p]),
        .host_valid (host_valid[p]),
        .host_write (host_write),
        .host_word  (host_word),
        .host_entry (host_entry),
        .host_wdata (host_wdata[p]),
        .host_rdata (host_rdata[p]),
        .req_valid  (engine_req_valid[p]),
        .req        (engine_req[p]),
        .req_ready  (engine_req_ready[p]),
        .next       (engine_next[p]),
        .skip_evt   (skip_evt[p])
    );

    // A replay is armed only on a port whose calendar is empty, and ends only once it has emitted
    // everything, so the source not selected never holds a request across a change of rp_active.
    assign tt_req_valid[p] = rp_active[p] ? rp_req_valid[p] : engine_req_valid[p];
    assign tt_req[p] = rp_active[p] ? rp_req[p] : engine_req[p];
    assign rp_req_ready[p] = rp_active[p] && tt_req_ready[p];
    assign engine_req_ready[p] = !rp_active[p] && tt_req_ready[p];
    assign cal_next[p] = rp_active[p] ? rp_next[p] : engine_next[p];

    assign cal_oper_nonzero[p] = (oper_count[p] != '0);
    assign cal_admin_nonzero[p] = (admin_count[p] != '0);

    // a replay has no cycle, so the background unit gets the longest one
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        cal_cycle[p]  <= '0;
        cal_switch[p] <= 1'b0;
      end else begin
        cal_cycle[p]  <= rp_active[p] ? '1 : walk_cycle[p];
        cal_switch[p] <= walk_switch[p] && !rp_active[p];
      end
    end
  end

`ifndef SYNTHESIS
  limit_normalized :
  assert property (@(posedge clk) disable iff (!rst_n) limit_next.ns < NS_PER_SEC)
  else $error("stg_cal: lookahead limit not normalized");

  for (genvar p = 0; p < CFG.ports; p++) begin : g_check
    commit_only_when_ok :
    assert property (@(posedge clk) disable iff (!rst_n) cal_commit[p].valid |-> cal_admin_ok[p])
    else $error("stg_cal: commit on port %0d with administrative parameters out of range", p);

    done_is_pulse :
    assert property (@(posedge clk) disable iff (!rst_n) cal_commit_done[p] |=> !cal_commit_done[p])
    else $error("stg_cal: commit done on port %0d longer than one cycle", p);

    calendar_quiet_under_replay :
    assert property (@(posedge clk) disable iff (!rst_n) rp_active[p] |-> !engine_req_valid[p])
    else $error("stg_cal: calendar request on port %0d while its replay is active", p);

    replay_quiet_when_inactive :
    assert property (@(posedge clk) disable iff (!rst_n) !rp_active[p] |-> !rp_req_valid[p])
    else $error("stg_cal: replay request on port %0d while its replay is not active", p);

    replay_request_marked :
    assert property (@(posedge clk) disable iff (!rst_n) rp_req_valid[p] |-> rp_req[p].replay)
    else $error("stg_cal: replay request on port %0d without its replay bit", p);

    calendar_request_unmarked :
    assert property (@(posedge clk) disable iff (!rst_n)
      engine_req_valid[p] |-> !engine_req[p].replay && (engine_req[p].rp == '0))
    else $error("stg_cal: calendar request on port %0d with replay fields set", p);

    // a step may withdraw a replay request in its word and the next, as it flushes the calendar's
    replay_request_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
      rp_req_valid[p] && !rp_req_ready[p] && !step.valid
      |=> step.valid || (rp_req_valid[p] && $stable(
        rp_req[p]
    )))
    else $error("stg_cal: replay request on port %0d changed before it was taken", p);
  end
`endif

endmodule
