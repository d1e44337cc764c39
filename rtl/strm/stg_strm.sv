module stg_strm
  import stg_pkg::*;
  import stg_strm_pkg::*;
#(
    parameter stg_pkg::stg_cfg_t CFG = stg_pkg::STG_CFG_FULL,
    parameter type req_t = stg_pkg::stg_reg_req_t,
    parameter type rsp_t = stg_pkg::stg_reg_rsp_t,
    parameter int unsigned TT_JOB_DEPTH = 6,
    parameter int unsigned BE_JOB_DEPTH = BE_SLOT_JOBS * CFG.be_slots
) (
    input  logic      clk,
    input  logic      rst_n,
    input  req_t      reg_req,
    output rsp_t      reg_rsp,
    input  stg_time_t tl,
    input  stg_step_t step,

    // stream commit
    input  stg_commit_t strm_commit,
    output logic        strm_commit_done,
    input  logic        strm_pending,

    // requests
    input  logic         [CFG.ports-1:0] tt_req_valid,
    input  stg_tt_req_t  [CFG.ports-1:0] tt_req,
    output logic         [CFG.ports-1:0] tt_req_ready,
    input  logic         [CFG.ports-1:0] be_req_valid,
    input  stg_be_req_t  [CFG.ports-1:0] be_req,
    output logic         [CFG.ports-1:0] be_req_ready,
    output logic         [CFG.ports-1:0] be_done_valid,
    output stg_be_done_t [CFG.ports-1:0] be_done,

    // jobs
    output logic      [CFG.ports-1:0] tt_job_valid,
    output stg_job_t  [CFG.ports-1:0] tt_job,
    input  logic      [CFG.ports-1:0] tt_job_ready,
    output logic      [CFG.ports-1:0] be_job_valid,
    output stg_job_t  [CFG.ports-1:0] be_job,
    input  logic      [CFG.ports-1:0] be_job_ready,
    output stg_next_t [CFG.ports-1:0] strm_next,

    // background admission and takes
    input  logic         [CFG.ports-1:0][CFG.be_slots-1:0] be_admit,
    output logic         [CFG.ports-1:0]                   be_take_valid,
    output stg_be_take_t [CFG.ports-1:0]                   be_take,

    // guard band bounds of the next tt frame
    input stg_next_t [CFG.ports-1:0] stage_next,
    input stg_next_t [CFG.ports-1:0] lane_next,
    input stg_next_t [CFG.ports-1:0] cal_next,

    // templates
    output logic [CFG.templates-1:0]             tmpl_version,
    output logic [CFG.templates-1:0]             tmpl_busy,
    input  logic [    CFG.ports-1:0]             tmpl_release_valid,
    input  logic [    CFG.ports-1:0][TMPL_W-1:0] tmpl_release_index,
    input  logic [    CFG.ports-1:0]             tmpl_release_copy,

    output logic [CFG.ports-1:0] drop_evt,

    // sequence rewind after a flush
    input  logic           [CFG.ports-1:0] rewind_valid,
    input  stg_flush_evt_t [CFG.ports-1:0] rewind,
    output logic           [CFG.ports-1:0] rewind_ready,
    input  logic           [CFG.ports-1:0] tt_rewinds_queued,

    // frame starts
    input logic            [CFG.ports-1:0] launch_evt_valid,
    input stg_launch_evt_t [CFG.ports-1:0] launch_evt,

    // old time-triggered work held, per port
    output logic [CFG.ports-1:0] strm_old_tt,
    input  logic [CFG.ports-1:0] step_busy
);

  localparam int unsigned STREAM_IDX_W = $clog2(CFG.streams);
  localparam int unsigned TMPL_IDX_W = $clog2(CFG.templates);
  localparam int unsigned LIST_ADDR_W = TMPL_IDX_W + 1 + LIST_IDX_W;

  logic             [  CFG.streams-1:0]             stream_version;
  logic             [  CFG.streams-1:0]             stream_mark;
  logic             [CFG.templates-1:0]             tmpl_mark;
  logic                                             commit_active;
  stg_time_t                                        commit_time;
  stg_time_t                                        commit_lead;
  logic                                             pre_change_busy;
  logic                                             tmpl_take_valid;
  logic             [       TMPL_W-1:0]             tmpl_take_index;
  logic                                             tmpl_take_copy;

  logic                                             desc_host_valid;
  logic                                             desc_host_write;
  logic             [   STREAM_IDX_W:0]             desc_host_addr;
  strm_desc_t                                       desc_host_wdata;
  logic                                             desc_host_grant;
  strm_desc_t                                       desc_host_rdata;
  logic                                             moddef_host_valid;
  logic                                             moddef_host_write;
  logic             [     TMPL_IDX_W:0]             moddef_host_addr;
  strm_moddef_row_t                                 moddef_host_wdata;
  logic                                             moddef_host_grant;
  strm_moddef_row_t                                 moddef_host_rdata;
  logic                                             list_host_valid;
  logic                                             list_host_write;
  logic             [    MOD_IDX_W-1:0]             list_host_bank;
  logic             [  LIST_ADDR_W-1:0]             list_host_addr;
  logic             [             31:0]             list_host_wdata;
  logic                                             list_host_grant;
  logic             [             31:0]             list_host_rdata;

  logic                                             work_valid;
  strm_work_t                                       work;
  logic                                             work_ready;
  logic             [    CFG.ports-1:0]             tt_job_push;
  logic             [    CFG.ports-1:0]             be_job_made;
  logic             [    CFG.ports-1:0][ LEN_W-1:0] be_job_len;
  logic             [    CFG.ports-1:0][SLOT_W-1:0] be_job_slot;
  stg_next_t        [    CFG.ports-1:0]             req_next;

  // ports with a tt frame below the change time not yet started
  logic             [    CFG.ports-1:0]             tt_below_change;

  // step epoch; a tt request or job of another epoch is old and will be flushed
  logic             [      EPOCH_W-1:0]             epoch_cur;
  logic             [    CFG.ports-1:0]             old_tt;
  logic                                             rewind_pending;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_cur <= '0;
    end else if (step.valid) begin
      epoch_cur <= step.epoch;
    end
  end

  stg_strm_regs #(
      .CFG         (CFG),
      .req_t       (req_t),
      .rsp_t       (rsp_t),
      .TT_JOB_DEPTH(TT_JOB_DEPTH),
      .BE_JOB_DEPTH(BE_JOB_DEPTH)
  ) u_regs (
      .clk               (clk),
      .rst_n             (rst_n),
      .reg_req           (reg_req),
      .reg_rsp           (reg_rsp),
      .tl                (tl),
      .strm_commit       (strm_commit),
      .strm_commit_done  (strm_commit_done),
      .strm_pending      (strm_pending),
      .tt_req_valid      (tt_req_valid),
      .tt_req            (tt_req),
      .pre_change_busy   (pre_change_busy),
      .tmpl_take_valid   (tmpl_take_valid),
      .tmpl_take_index   (tmpl_take_index),
      .tmpl_take_copy    (tmpl_take_copy),
      .tmpl_release_valid(tmpl_release_valid),
      .tmpl_release_index(tmpl_release_index),
      .tmpl_release_copy (tmpl_release_copy),
      .stage_next        (stage_next),
      .lane_next         (lane_next),
      .strm_next         (strm_next),
      .cal_next          (cal_next),
      .tt_below_change   (tt_below_change),
      .stream_version    (stream_version),
      .stream_mark       (stream_mark),
      .tmpl_version      (tmpl_version),
      .tmpl_mark         (tmpl_mark),
      .tmpl_busy         (tmpl_busy),
      .commit_active     (commit_active),
      .commit_time       (commit_time),
      .commit_lead       (commit_lead),
      .desc_host_valid   (desc_host_valid),
      .desc_host_write   (desc_host_write),
      .desc_host_addr    (desc_host_addr),
      .desc_host_wdata   (desc_host_wdata),
      .desc_host_grant   (desc_host_grant),
      .desc_host_rdata   (desc_host_rdata),
      .moddef_host_valid (moddef_host_valid),
      .moddef_host_write (moddef_host_write),
      .moddef_host_addr  (moddef_host_addr),
      .moddef_host_wdata (moddef_host_wdata),
      .moddef_host_grant (moddef_host_grant),
      .moddef_host_rdata (moddef_host_rdata),
      .list_host_valid   (list_host_valid),
      .list_host_write   (list_host_write),
      .list_host_bank    (list_host_bank),
      .list_host_addr    (list_host_addr),
      .list_host_wdata   (list_host_wdata),
      .list_host_grant   (list_host_grant),
      .list_host_rdata   (list_host_rdata)
  );

  stg_strm_req #(
      .CFG(CFG),
      .TT_JOB_DEPTH(TT_JOB_DEPTH),
      .BE_JOB_DEPTH(BE_JOB_DEPTH)
  ) u_req (
      .clk            (clk),
      .rst_n          (rst_n),
      .tl             (tl),
      .tt_req_valid   (tt_req_valid),
      .tt_req         (tt_req),
      .tt_req_ready   (tt_req_ready),
      .be_req_valid   (be_req_valid),
      .be_req         (be_req),
      .be_req_ready   (be_req_ready),
      .be_done_valid  (be_done_valid),
      .be_done        (be_done),
      .drop_evt       (drop_evt),
      .stream_version (stream_version),
      .stream_mark    (stream_mark),
      .tmpl_version   (tmpl_version),
      .tmpl_mark      (tmpl_mark),
      .commit_active  (commit_active),
      .commit_time    (commit_time),
      .commit_lead    (commit_lead),
      .tmpl_take_valid(tmpl_take_valid),
      .tmpl_take_index(tmpl_take_index),
      .tmpl_take_copy (tmpl_take_copy),
      .pre_change_busy(pre_change_busy),
      .tt_below_change(tt_below_change),
      .desc_host_valid(desc_host_valid),
      .desc_host_write(desc_host_write),
      .desc_host_addr (desc_host_addr),
      .desc_host_wdata(desc_host_wdata),
      .desc_host_grant(desc_host_grant),
      .desc_host_rdata(desc_host_rdata),
      .work_valid     (work_valid),
      .work           (work),
      .work_ready     (work_ready),
      .tt_job_push    (tt_job_push),
      .tt_job_pop     (tt_job_valid & tt_job_ready),
      .be_job_pop     (be_job_valid & be_job_ready),
      .be_job_made    (be_job_made),
      .be_job_len     (be_job_len),
      .be_job_slot    (be_job_slot),
      .req_next       (req_next),
      .epoch_cur      (epoch_cur),
      .step_valid     (step.valid),
      .rewind_pending (rewind_pending),
      .sequence_busy  (|step_busy),
      .old_tt         (old_tt)
  );

  stg_strm_job #(
      .CFG(CFG),
      .TT_JOB_DEPTH(TT_JOB_DEPTH),
      .BE_JOB_DEPTH(BE_JOB_DEPTH)
  ) u_job (
      .clk              (clk),
      .rst_n            (rst_n),
      .work_valid       (work_valid),
      .work             (work),
      .work_ready       (work_ready),
      .rewind_valid     (rewind_valid),
      .rewind           (rewind),
      .rewind_ready     (rewind_ready),
      .tt_rewinds_queued(tt_rewinds_queued),
      .launch_valid     (launch_evt_valid),
      .launch           (launch_evt),
      .epoch_cur        (epoch_cur),
      .step_valid       (step.valid),
      .old_held         (|old_tt),
      .rewind_pending   (rewind_pending),
      .commit_start     (strm_commit.valid && !commit_active),
      .stream_version   (stream_version),
      .stream_mark      (stream_mark),
      .moddef_host_valid(moddef_host_valid),
      .moddef_host_write(moddef_host_write),
      .moddef_host_addr (moddef_host_addr),
      .moddef_host_wdata(moddef_host_wdata),
      .moddef_host_grant(moddef_host_grant),
      .moddef_host_rdata(moddef_host_rdata),
      .list_host_valid  (list_host_valid),
      .list_host_write  (list_host_write),
      .list_host_bank   (list_host_bank),
      .list_host_addr   (list_host_addr),
      .list_host_wdata  (list_host_wdata),
      .list_host_grant  (list_host_grant),
      .list_host_rdata  (list_host_rdata),
      .tt_job_valid     (tt_job_valid),
      .tt_job           (tt_job),
      .tt_job_ready     (tt_job_ready),
      .be_job_valid     (be_job_valid),
      .be_job           (be_job),
      .be_job_ready     (be_job_ready),
      .tt_job_push      (tt_job_push),
      .be_job_made      (be_job_made),
      .be_job_len       (be_job_len),
      .be_job_slot      (be_job_slot),
      .be_admit         (be_admit),
      .be_take_valid    (be_take_valid),
      .be_take          (be_take)
  );

  assign strm_old_tt = old_tt;

  // First scheduled time held per port, the job fifo head being the oldest. Old items never
  // launch, and no current item of a port is taken while old ones are held, so a port with old
  // items reports none.
  always_comb begin
    for (int p = 0; p < CFG.ports; p++) begin
      strm_next[p] = req_next[p];
      if (tt_job_valid[p]) begin
        strm_next[p].valid = 1'b1;
        strm_next[p].sched = tt_job[p].sched;
      end
      if (old_tt[p]) begin
        strm_next[p].valid = 1'b0;
      end
    end
  end

`ifndef SYNTHESIS
  // requests taken against dropped requests and jobs made, per port
  int unsigned taken    [CFG.ports];
  int unsigned dropped  [CFG.ports];
  int unsigned made     [CFG.ports];
  int unsigned inflight;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < CFG.ports; p++) begin
        taken[p] <= 0;
        dropped[p] <= 0;
        made[p] <= 0;
      end
    end else begin
      for (int p = 0; p < CFG.ports; p++) begin
        taken[p] <= taken[p] + 32'(tt_req_valid[p] && tt_req_ready[p]) +
                    32'(be_req_valid[p] && be_req_ready[p]);
        dropped[p] <= dropped[p] + 32'(drop_evt[p]);
        made[p] <= made[p] + 32'(tt_job_push[p]) + 32'(be_job_made[p]);
      end
    end
  end

  // tt rewinds taken in the last three cycles, whose rows are not yet written
  logic [          2:0] rewind_taken;
  logic                 rewinds_open;
  logic [CFG.ports-1:0] rewind_replay;
  logic [CFG.ports-1:0] rewind_be;

  for (genvar p = 0; p < CFG.ports; p++) begin : g_rewind_replay
    assign rewind_replay[p] = rewind[p].replay;
    assign rewind_be[p] = rewind[p].be;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rewind_taken <= '0;
    end else begin
      rewind_taken <= {
        rewind_taken[1:0], |(rewind_valid & rewind_ready & ~rewind_replay & ~rewind_be)
      };
    end
  end

  assign rewinds_open = (|(rewind_valid & ~rewind_be)) || (|tt_rewinds_queued) || (|rewind_taken);

  always_comb begin
    inflight = 0;
    for (int p = 0; p < CFG.ports; p++) begin
      inflight += taken[p] - dropped[p] - made[p];
    end
  end

  for (genvar p = 0; p < CFG.ports; p++) begin : g_check
    no_request_lost :
    assert property (@(posedge clk) disable iff (!rst_n)
      (taken[p] >= dropped[p] + made[p]) &&
      (taken[p] - dropped[p] - made[p] <= TT_JOB_DEPTH + BE_JOB_DEPTH))
    else
      $error(
          "stg_strm: port %0d took %0d requests, dropped %0d, made %0d jobs",
          p,
          taken[p],
          dropped[p],
          made[p]
      );

    tt_job_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
      tt_job_valid[p] && !tt_job_ready[p] |=> tt_job_valid[p] && $stable(
        tt_job[p]
    ))
    else $error("stg_strm: port %0d tt job changed while stalled", p);

    old_jobs_first :
    assert property (@(posedge clk) disable iff (!rst_n)
      old_tt[p] && tt_job_valid[p] |-> (tt_job[p].epoch != epoch_cur) || step.valid)
    else $error("stg_strm: port %0d current tt job behind old ones", p);

    background_held_for_rewinds :
    assert property (@(posedge clk) disable iff (!rst_n)
      be_req_valid[p] && be_req_ready[p] |-> !rewinds_open)
    else $error("stg_strm: port %0d background request taken with rewinds open", p);

    current_held_for_rewinds :
    assert property (@(posedge clk) disable iff (!rst_n)
      tt_req_valid[p] && tt_req_ready[p] && (tt_req[p].epoch == epoch_cur) && !step.valid |->
      !rewinds_open)
    else $error("stg_strm: port %0d current tt request taken with rewinds open", p);

    be_job_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
      be_job_valid[p] && !be_job_ready[p] |=> be_job_valid[p] && $stable(
        be_job[p]
    ))
    else $error("stg_strm: port %0d be job changed while stalled", p);
  end

  response_only_when_asked :
  assert property (@(posedge clk) disable iff (!rst_n) !reg_rsp.valid |-> reg_rsp == '0)
  else $error("stg_strm: response bus not idle");
`endif

endmodule
