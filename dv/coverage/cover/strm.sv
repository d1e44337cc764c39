module stg_strm_cover #(
  parameter stg_pkg::stg_cfg_t CFG = stg_pkg::STG_CFG_FULL
) (
  input logic                             clk,
  input logic                             rst_n,
  input logic [CFG.ports-1:0]             tt_req_valid,
  input logic [CFG.ports-1:0]             tt_req_ready,
  input logic [CFG.ports-1:0]             be_req_valid,
  input logic [CFG.ports-1:0]             be_req_ready,
  input logic [CFG.ports-1:0]             tt_job_valid,
  input stg_pkg::stg_job_t [CFG.ports-1:0] tt_job,
  input logic [CFG.ports-1:0]             tt_job_ready,
  input logic [CFG.ports-1:0]             be_job_valid,
  input stg_pkg::stg_job_t [CFG.ports-1:0] be_job,
  input logic [CFG.ports-1:0]             be_job_ready,
  input logic [CFG.ports-1:0]             drop_evt,
  input stg_pkg::stg_step_t               step,
  input logic                             strm_pending,
  input stg_pkg::stg_time_t               tl,
  input stg_pkg::stg_commit_t             strm_commit,
  input logic                             strm_commit_done
);

  localparam int BUSY_RUN = 1000;
  localparam int BLOCKED_RUN = 64;

  logic                 request_taken;
  int                   busy_cycles;
  logic [CFG.ports-1:0] job_taken;
  int                   blocked_cycles[CFG.ports];
  logic                 blocked_while_others_run;
  logic                 inject_bad_fcs;
  logic                 inject_runt;
  logic                 inject_oversize;
  logic                 inject_skip;
  stg_pkg::stg_time_t   change;
  logic [1:0]           step_below_change;

  assign request_taken = |{tt_req_valid & tt_req_ready, be_req_valid & be_req_ready};
  assign job_taken = (tt_job_valid & tt_job_ready) | (be_job_valid & be_job_ready);

  // steps that left the time below the pending change time, one and two words back
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      change <= '0;
      step_below_change <= '0;
    end else begin
      if (strm_commit.valid) change <= strm_commit.change;
      step_below_change <= {step_below_change[0],
                            step.valid && strm_pending && stg_pkg::time_lt(tl, change)};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_cycles <= 0;
      for (int p = 0; p < CFG.ports; p++) blocked_cycles[p] <= 0;
    end else begin
      busy_cycles <= request_taken ? busy_cycles + 1 : 0;
      for (int p = 0; p < CFG.ports; p++) begin
        blocked_cycles[p] <= (tt_job_valid[p] && !tt_job_ready[p]) ? blocked_cycles[p] + 1 : 0;
      end
    end
  end

  // a skipped sequence number shows as a job that carries more than its saved state
  always_comb begin
    blocked_while_others_run = 1'b0;
    inject_bad_fcs = 1'b0;
    inject_runt = 1'b0;
    inject_oversize = 1'b0;
    inject_skip = 1'b0;
    for (int p = 0; p < CFG.ports; p++) begin
      if (blocked_cycles[p] >= BLOCKED_RUN && |(job_taken & ~(CFG.ports'(1) << p))) begin
        blocked_while_others_run = 1'b1;
      end
      if (tt_job_valid[p] && tt_job_ready[p]) begin
        inject_bad_fcs |= tt_job[p].bad_fcs;
        inject_runt |= (32'(tt_job[p].len) == stg_pkg::LEN_RUNT);
        inject_oversize |= (32'(tt_job[p].len) == stg_pkg::LEN_OVERSIZE);
        inject_skip |= (tt_job[p].seq != tt_job[p].seq_state.seq);
      end
      if (be_job_valid[p] && be_job_ready[p]) begin
        inject_bad_fcs |= be_job[p].bad_fcs;
        inject_runt |= (32'(be_job[p].len) == stg_pkg::LEN_RUNT);
        inject_oversize |= (32'(be_job[p].len) == stg_pkg::LEN_OVERSIZE);
        inject_skip |= (be_job[p].seq != be_job[p].seq_state.seq);
      end
    end
  end

  request_dropped :
  cover property (@(posedge clk) disable iff (!rst_n) |drop_evt);

  request_stage_busy_1000_cycles :
  cover property (@(posedge clk) disable iff (!rst_n) busy_cycles >= BUSY_RUN);

  request_port_blocked_others_run :
  cover property (@(posedge clk) disable iff (!rst_n) blocked_while_others_run);

  injection_bad_fcs :
  cover property (@(posedge clk) disable iff (!rst_n) inject_bad_fcs);

  injection_runt :
  cover property (@(posedge clk) disable iff (!rst_n) inject_runt);

  injection_oversize :
  cover property (@(posedge clk) disable iff (!rst_n) inject_oversize);

  injection_skip_sequence :
  cover property (@(posedge clk) disable iff (!rst_n) inject_skip);

  step_with_stream_commit_pending :
  cover property (@(posedge clk) disable iff (!rst_n) step.valid && strm_pending);

  step_below_change_before_stream_done :
  cover property (@(posedge clk) disable iff (!rst_n) strm_commit_done && |step_below_change);

endmodule

bind stg_strm stg_strm_cover #(
  .CFG(CFG)
) u_cover (
  .clk(clk),
  .rst_n(rst_n),
  .tt_req_valid(tt_req_valid),
  .tt_req_ready(tt_req_ready),
  .be_req_valid(be_req_valid),
  .be_req_ready(be_req_ready),
  .tt_job_valid(tt_job_valid),
  .tt_job(tt_job),
  .tt_job_ready(tt_job_ready),
  .be_job_valid(be_job_valid),
  .be_job(be_job),
  .be_job_ready(be_job_ready),
  .drop_evt(drop_evt),
  .step(step),
  .strm_pending(strm_pending),
  .tl(tl),
  .strm_commit(strm_commit),
  .strm_commit_done(strm_commit_done)
);

module stg_strm_job_cover
  import stg_pkg::*;
  import stg_strm_pkg::*;
(
  input logic              clk,
  input logic              rst_n,
  input logic              work_valid,
  input strm_work_t        work,
  input logic              work_ready,
  input logic              s2_valid,
  input logic              s2_rewind,
  input logic              s2_seed,
  input logic [MODS-1:0]   s2_mod_restart,
  input strm_moddef_row_t  s2_moddef,
  input strm_build_t       s2_build,
  input logic              s3_valid,
  input logic              s3_rewind,
  input strm_work_t        s3_work,
  input stg_seq_state_t    s3_seq_state,
  input stg_seq_state_t    s3_next_seq
);

  logic            work_taken;
  logic [MODS-1:0] inc_wrap;
  logic [MODS-1:0] dec_wrap;
  logic [MODS-1:0] rand_drawn;
  logic [MODS-1:0] list_wrap;
  logic            count_reached;

  assign work_taken = work_valid && work_ready;

  // wraps predicted from the stored value and the definition, as the interface specification states them
  always_comb begin
    for (int k = 0; k < MODS; k++) begin
      logic live;
      logic ordered;
      logic [32:0] value;
      live = s2_valid && !s2_rewind && !s2_seed && !s2_mod_restart[k];
      ordered = live && s2_moddef[k].min <= s2_moddef[k].max;
      value = {1'b0, s2_build.mod_state[k]};
      inc_wrap[k] = ordered && s2_moddef[k].op == MOD_INC && value + 33'(s2_moddef[k].step) > 33'(s2_moddef[k].max);
      dec_wrap[k] = ordered && s2_moddef[k].op == MOD_DEC && value < 33'(s2_moddef[k].min) + 33'(s2_moddef[k].step);
      rand_drawn[k] = ordered && s2_moddef[k].op == MOD_RAND && s2_moddef[k].min < s2_moddef[k].max;
      list_wrap[k] = live && s2_moddef[k].op == MOD_LIST
                     && s2_build.mod_state[k][LIST_IDX_W-1:0] == s2_moddef[k].last;
    end
  end

  assign count_reached = s3_valid && !s3_rewind && s3_work.inj_kind != INJ_NONE && s3_work.inj_count != 0
                         && s3_seq_state.inj_done != s3_next_seq.inj_done
                         && s3_next_seq.inj_done == 16'(s3_work.inj_count);

  lane_length_fixed :
  cover property (@(posedge clk) disable iff (!rst_n) work_taken && work.len_mode == LEN_FIXED);

  lane_length_incrementing :
  cover property (@(posedge clk) disable iff (!rst_n) work_taken && work.len_mode == LEN_INCR);

  lane_length_random :
  cover property (@(posedge clk) disable iff (!rst_n) work_taken && work.len_mode == LEN_RAND);

  lane_modifier_increment_wrap :
  cover property (@(posedge clk) disable iff (!rst_n) |inc_wrap);

  lane_modifier_decrement_wrap :
  cover property (@(posedge clk) disable iff (!rst_n) |dec_wrap);

  lane_modifier_random :
  cover property (@(posedge clk) disable iff (!rst_n) |rand_drawn);

  lane_modifier_list_wrap :
  cover property (@(posedge clk) disable iff (!rst_n) |list_wrap);

  injection_count_reached :
  cover property (@(posedge clk) disable iff (!rst_n) count_reached);

endmodule

bind stg_strm_job stg_strm_job_cover u_cover (
  .clk(clk),
  .rst_n(rst_n),
  .work_valid(work_valid),
  .work(work),
  .work_ready(work_ready),
  .s2_valid(s2_valid),
  .s2_rewind(s2_rewind),
  .s2_seed(s2_seed),
  .s2_mod_restart(s2_mod_restart),
  .s2_moddef(s2_moddef),
  .s2_build(s2_build),
  .s3_valid(s3_valid),
  .s3_rewind(s3_rewind),
  .s3_work(u_draw.s3_work),
  .s3_seq_state(u_draw.s3_seq_state),
  .s3_next_seq(s3_next_seq)
);
