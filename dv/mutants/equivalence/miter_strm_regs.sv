module miter_strm_regs
  import stg_pkg::*, stg_strm_pkg::*;
#(
  // the reduced build keeps the proof near two minutes, and the age counter has no size
  parameter stg_cfg_t CFG = STG_CFG_REDUCED
) (
  input logic clk,
  input logic rst_n,
  input stg_reg_req_t reg_req,
  input stg_time_t tl,
  input stg_commit_t strm_commit,
  input logic strm_pending,
  input logic [CFG.ports-1:0] tt_req_valid,
  input stg_tt_req_t [CFG.ports-1:0] tt_req,
  input logic pre_change_busy,
  input logic tmpl_take_valid,
  input logic [TMPL_W-1:0] tmpl_take_index,
  input logic tmpl_take_copy,
  input logic [CFG.ports-1:0] tmpl_release_valid,
  input logic [CFG.ports-1:0][TMPL_W-1:0] tmpl_release_index,
  input logic [CFG.ports-1:0] tmpl_release_copy,
  input stg_next_t [CFG.ports-1:0] stage_next,
  input stg_next_t [CFG.ports-1:0] lane_next,
  input stg_next_t [CFG.ports-1:0] strm_next,
  input stg_next_t [CFG.ports-1:0] cal_next,
  input logic desc_host_grant,
  input strm_desc_t desc_host_rdata,
  input logic moddef_host_grant,
  input strm_moddef_row_t moddef_host_rdata,
  input logic list_host_grant,
  input logic [31:0] list_host_rdata
);

  localparam int unsigned STREAM_IDX_W = $clog2(CFG.streams);
  localparam int unsigned TMPL_IDX_W = $clog2(CFG.templates);
  localparam int unsigned LIST_ADDR_W = TMPL_IDX_W + 1 + LIST_IDX_W;

  stg_reg_rsp_t ref_reg_rsp;
  stg_reg_rsp_t mut_reg_rsp;
  logic ref_strm_commit_done;
  logic mut_strm_commit_done;
  logic [CFG.ports-1:0] ref_tt_below_change;
  logic [CFG.ports-1:0] mut_tt_below_change;
  logic [CFG.streams-1:0] ref_stream_version;
  logic [CFG.streams-1:0] mut_stream_version;
  logic [CFG.streams-1:0] ref_stream_mark;
  logic [CFG.streams-1:0] mut_stream_mark;
  logic [CFG.templates-1:0] ref_tmpl_version;
  logic [CFG.templates-1:0] mut_tmpl_version;
  logic [CFG.templates-1:0] ref_tmpl_mark;
  logic [CFG.templates-1:0] mut_tmpl_mark;
  logic [CFG.templates-1:0] ref_tmpl_busy;
  logic [CFG.templates-1:0] mut_tmpl_busy;
  logic ref_commit_active;
  logic mut_commit_active;
  stg_time_t ref_commit_time;
  stg_time_t mut_commit_time;
  stg_time_t ref_commit_lead;
  stg_time_t mut_commit_lead;
  logic ref_desc_host_valid;
  logic mut_desc_host_valid;
  logic ref_desc_host_write;
  logic mut_desc_host_write;
  logic [STREAM_IDX_W:0] ref_desc_host_addr;
  logic [STREAM_IDX_W:0] mut_desc_host_addr;
  strm_desc_t ref_desc_host_wdata;
  strm_desc_t mut_desc_host_wdata;
  logic ref_moddef_host_valid;
  logic mut_moddef_host_valid;
  logic ref_moddef_host_write;
  logic mut_moddef_host_write;
  logic [TMPL_IDX_W:0] ref_moddef_host_addr;
  logic [TMPL_IDX_W:0] mut_moddef_host_addr;
  strm_moddef_row_t ref_moddef_host_wdata;
  strm_moddef_row_t mut_moddef_host_wdata;
  logic ref_list_host_valid;
  logic mut_list_host_valid;
  logic ref_list_host_write;
  logic mut_list_host_write;
  logic [MOD_IDX_W-1:0] ref_list_host_bank;
  logic [MOD_IDX_W-1:0] mut_list_host_bank;
  logic [LIST_ADDR_W-1:0] ref_list_host_addr;
  logic [LIST_ADDR_W-1:0] mut_list_host_addr;
  logic [31:0] ref_list_host_wdata;
  logic [31:0] mut_list_host_wdata;

  stg_strm_regs #(
    .CFG(CFG)
  ) u_ref (
    .clk(clk),
    .rst_n(rst_n),
    .reg_req(reg_req),
    .reg_rsp(ref_reg_rsp),
    .tl(tl),
    .strm_commit(strm_commit),
    .strm_commit_done(ref_strm_commit_done),
    .strm_pending(strm_pending),
    .tt_req_valid(tt_req_valid),
    .tt_req(tt_req),
    .pre_change_busy(pre_change_busy),
    .tmpl_take_valid(tmpl_take_valid),
    .tmpl_take_index(tmpl_take_index),
    .tmpl_take_copy(tmpl_take_copy),
    .tmpl_release_valid(tmpl_release_valid),
    .tmpl_release_index(tmpl_release_index),
    .tmpl_release_copy(tmpl_release_copy),
    .stage_next(stage_next),
    .lane_next(lane_next),
    .strm_next(strm_next),
    .cal_next(cal_next),
    .tt_below_change(ref_tt_below_change),
    .stream_version(ref_stream_version),
    .stream_mark(ref_stream_mark),
    .tmpl_version(ref_tmpl_version),
    .tmpl_mark(ref_tmpl_mark),
    .tmpl_busy(ref_tmpl_busy),
    .commit_active(ref_commit_active),
    .commit_time(ref_commit_time),
    .commit_lead(ref_commit_lead),
    .desc_host_valid(ref_desc_host_valid),
    .desc_host_write(ref_desc_host_write),
    .desc_host_addr(ref_desc_host_addr),
    .desc_host_wdata(ref_desc_host_wdata),
    .desc_host_grant(desc_host_grant),
    .desc_host_rdata(desc_host_rdata),
    .moddef_host_valid(ref_moddef_host_valid),
    .moddef_host_write(ref_moddef_host_write),
    .moddef_host_addr(ref_moddef_host_addr),
    .moddef_host_wdata(ref_moddef_host_wdata),
    .moddef_host_grant(moddef_host_grant),
    .moddef_host_rdata(moddef_host_rdata),
    .list_host_valid(ref_list_host_valid),
    .list_host_write(ref_list_host_write),
    .list_host_bank(ref_list_host_bank),
    .list_host_addr(ref_list_host_addr),
    .list_host_wdata(ref_list_host_wdata),
    .list_host_grant(list_host_grant),
    .list_host_rdata(list_host_rdata)
  );

  stg_strm_regs_mutant #(
    .CFG(CFG)
  ) u_mut (
    .clk(clk),
    .rst_n(rst_n),
    .reg_req(reg_req),
    .reg_rsp(mut_reg_rsp),
    .tl(tl),
    .strm_commit(strm_commit),
    .strm_commit_done(mut_strm_commit_done),
    .strm_pending(strm_pending),
    .tt_req_valid(tt_req_valid),
    .tt_req(tt_req),
    .pre_change_busy(pre_change_busy),
    .tmpl_take_valid(tmpl_take_valid),
    .tmpl_take_index(tmpl_take_index),
    .tmpl_take_copy(tmpl_take_copy),
    .tmpl_release_valid(tmpl_release_valid),
    .tmpl_release_index(tmpl_release_index),
    .tmpl_release_copy(tmpl_release_copy),
    .stage_next(stage_next),
    .lane_next(lane_next),
    .strm_next(strm_next),
    .cal_next(cal_next),
    .tt_below_change(mut_tt_below_change),
    .stream_version(mut_stream_version),
    .stream_mark(mut_stream_mark),
    .tmpl_version(mut_tmpl_version),
    .tmpl_mark(mut_tmpl_mark),
    .tmpl_busy(mut_tmpl_busy),
    .commit_active(mut_commit_active),
    .commit_time(mut_commit_time),
    .commit_lead(mut_commit_lead),
    .desc_host_valid(mut_desc_host_valid),
    .desc_host_write(mut_desc_host_write),
    .desc_host_addr(mut_desc_host_addr),
    .desc_host_wdata(mut_desc_host_wdata),
    .desc_host_grant(desc_host_grant),
    .desc_host_rdata(desc_host_rdata),
    .moddef_host_valid(mut_moddef_host_valid),
    .moddef_host_write(mut_moddef_host_write),
    .moddef_host_addr(mut_moddef_host_addr),
    .moddef_host_wdata(mut_moddef_host_wdata),
    .moddef_host_grant(moddef_host_grant),
    .moddef_host_rdata(moddef_host_rdata),
    .list_host_valid(mut_list_host_valid),
    .list_host_write(mut_list_host_write),
    .list_host_bank(mut_list_host_bank),
    .list_host_addr(mut_list_host_addr),
    .list_host_wdata(mut_list_host_wdata),
    .list_host_grant(list_host_grant),
    .list_host_rdata(list_host_rdata)
  );

  // start from reset
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  // The rows of a read-modify-write are data without a reset, so both copies start alike.
  always_comb begin
    if (!started) begin
      assume (!rst_n);
      assume (u_ref.desc_row == u_mut.desc_row && u_ref.moddef_row == u_mut.moddef_row);
    end
  end

  // The mutated age counts 0, 3, 2 where the original counts 0, 1, 2, and only age 2 is read.
  // This relation and the equality of every other register strengthen the induction.
  logic age_related;
  logic rest_equal;
  logic outputs_equal;

  always_comb begin
    age_related = (u_ref.commit_age == u_mut.commit_age && u_ref.commit_age != 2'd1 &&
                   u_ref.commit_age != 2'd3) ||
                  (u_ref.commit_age == 2'd1 && u_mut.commit_age == 2'd3);
    rest_equal = u_ref.bound_split == u_mut.bound_split
            && u_ref.bound_valid_q == u_mut.bound_valid_q
            && u_ref.change_reached_q == u_mut.change_reached_q
            && u_ref.change_split == u_mut.change_split
            && u_ref.commit_active == u_mut.commit_active
            && u_ref.commit_finish == u_mut.commit_finish
            && u_ref.commit_lead == u_mut.commit_lead
            && u_ref.commit_time == u_mut.commit_time
            && u_ref.desc_row == u_mut.desc_row
            && u_ref.head_split == u_mut.head_split
            && u_ref.head_valid_q == u_mut.head_valid_q
            && u_ref.host_desc_addr == u_mut.host_desc_addr
            && u_ref.host_desc_word == u_mut.host_desc_word
            && u_ref.host_list_index == u_mut.host_list_index
            && u_ref.host_moddef_word == u_mut.host_moddef_word
            && u_ref.host_slot == u_mut.host_slot
            && u_ref.host_state == u_mut.host_state
            && u_ref.host_tmpl_addr == u_mut.host_tmpl_addr
            && u_ref.host_wdata == u_mut.host_wdata
            && u_ref.host_write == u_mut.host_write
            && u_ref.job_count == u_mut.job_count
            && u_ref.moddef_row == u_mut.moddef_row
            && u_ref.port_past_q == u_mut.port_past_q
            && u_ref.pre_change_busy_q == u_mut.pre_change_busy_q
            && u_ref.rsp_error == u_mut.rsp_error
            && u_ref.rsp_rdata == u_mut.rsp_rdata
            && u_ref.stream_mark == u_mut.stream_mark
            && u_ref.stream_mark_count == u_mut.stream_mark_count
            && u_ref.stream_version == u_mut.stream_version
            && u_ref.strm_commit_done == u_mut.strm_commit_done
            && u_ref.target == u_mut.target
            && u_ref.tmpl_mark == u_mut.tmpl_mark
            && u_ref.tmpl_mark_count == u_mut.tmpl_mark_count
            && u_ref.tmpl_retired_busy == u_mut.tmpl_retired_busy
            && u_ref.tmpl_version == u_mut.tmpl_version
            && u_ref.tt_below_change == u_mut.tt_below_change;
    outputs_equal = ref_reg_rsp == mut_reg_rsp
            && ref_strm_commit_done == mut_strm_commit_done
            && ref_tt_below_change == mut_tt_below_change
            && ref_stream_version == mut_stream_version
            && ref_stream_mark == mut_stream_mark
            && ref_tmpl_version == mut_tmpl_version
            && ref_tmpl_mark == mut_tmpl_mark
            && ref_tmpl_busy == mut_tmpl_busy
            && ref_commit_active == mut_commit_active
            && ref_commit_time == mut_commit_time
            && ref_commit_lead == mut_commit_lead
            && ref_desc_host_valid == mut_desc_host_valid
            && ref_desc_host_write == mut_desc_host_write
            && ref_desc_host_addr == mut_desc_host_addr
            && ref_desc_host_wdata == mut_desc_host_wdata
            && ref_moddef_host_valid == mut_moddef_host_valid
            && ref_moddef_host_write == mut_moddef_host_write
            && ref_moddef_host_addr == mut_moddef_host_addr
            && ref_moddef_host_wdata == mut_moddef_host_wdata
            && ref_list_host_valid == mut_list_host_valid
            && ref_list_host_write == mut_list_host_write
            && ref_list_host_bank == mut_list_host_bank
            && ref_list_host_addr == mut_list_host_addr
            && ref_list_host_wdata == mut_list_host_wdata;
  end

  always_comb begin
    if (started) begin
      outputs_match : assert (outputs_equal);
      age_follows : assert (age_related);
      state_equal : assert (rest_equal);
    end
  end

endmodule
