module miter_strm_job
  import stg_pkg::*, stg_strm_pkg::*;
#(
  parameter stg_cfg_t CFG = STG_CFG_FULL,
  localparam int unsigned TMPL_IDX_W = $clog2(CFG.templates),
  localparam int unsigned LIST_ADDR_W = TMPL_IDX_W + 1 + LIST_IDX_W
) (
  input logic                                        clk,
  input logic                                        rst_n,
  input logic                                        work_valid,
  input strm_work_t                                  work,
  input logic             [CFG.ports-1:0]            rewind_valid,
  input stg_flush_evt_t   [CFG.ports-1:0]            rewind,
  input logic             [CFG.ports-1:0]            tt_rewinds_queued,
  input logic             [CFG.ports-1:0]            launch_valid,
  input stg_launch_evt_t  [CFG.ports-1:0]            launch,
  input logic             [  EPOCH_W-1:0]            epoch_cur,
  input logic                                        step_valid,
  input logic                                        old_held,
  input logic                                        commit_start,
  input logic             [CFG.streams-1:0]          stream_version,
  input logic             [CFG.streams-1:0]          stream_mark,
  input logic                                        moddef_host_valid,
  input logic                                        moddef_host_write,
  input logic             [   TMPL_IDX_W:0]          moddef_host_addr,
  input strm_moddef_row_t                            moddef_host_wdata,
  input logic                                        list_host_valid,
  input logic                                        list_host_write,
  input logic             [  MOD_IDX_W-1:0]          list_host_bank,
  input logic             [LIST_ADDR_W-1:0]          list_host_addr,
  input logic             [           31:0]          list_host_wdata,
  input logic             [CFG.ports-1:0]            tt_job_ready,
  input logic             [CFG.ports-1:0]            be_job_ready,
  input logic             [CFG.ports-1:0][CFG.be_slots-1:0] be_admit
);

  // the mutated job stage alone, its outputs left open
  stg_strm_job_mutant #(
      .CFG(CFG)
  ) u_mut (
      .clk              (clk),
      .rst_n            (rst_n),
      .work_valid       (work_valid),
      .work             (work),
      .work_ready       (),
      .rewind_valid     (rewind_valid),
      .rewind           (rewind),
      .rewind_ready     (),
      .tt_rewinds_queued(tt_rewinds_queued),
      .launch_valid     (launch_valid),
      .launch           (launch),
      .epoch_cur        (epoch_cur),
      .step_valid       (step_valid),
      .old_held         (old_held),
      .rewind_pending   (),
      .commit_start     (commit_start),
      .stream_version   (stream_version),
      .stream_mark      (stream_mark),
      .moddef_host_valid(moddef_host_valid),
      .moddef_host_write(moddef_host_write),
      .moddef_host_addr (moddef_host_addr),
      .moddef_host_wdata(moddef_host_wdata),
      .moddef_host_grant(),
      .moddef_host_rdata(),
      .list_host_valid  (list_host_valid),
      .list_host_write  (list_host_write),
      .list_host_bank   (list_host_bank),
      .list_host_addr   (list_host_addr),
      .list_host_wdata  (list_host_wdata),
      .list_host_grant  (),
      .list_host_rdata  (),
      .tt_job_valid     (),
      .tt_job           (),
      .tt_job_ready     (tt_job_ready),
      .be_job_valid     (),
      .be_job           (),
      .be_job_ready     (be_job_ready),
      .tt_job_push      (),
      .be_job_made      (),
      .be_job_len       (),
      .be_job_slot      (),
      .be_admit         (be_admit),
      .be_take_valid    (),
      .be_take          ()
  );

  // start from reset
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // The register as the original has it, with its reset, fed from the same stage 2 flag. The
  // mutant differs from the original in this register alone, and rewind_pending is its only
  // reader, so the two designs match while that reader sees the same value in both.
  logic original_be;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      original_be <= 1'b0;
    end else begin
      original_be <= u_mut.s2_rewind_be;
    end
  end

  always_comb begin
    if (started && u_mut.s3_valid && u_mut.s3_rewind) begin
      read_equal : assert (u_mut.s3_rewind_be == original_be);
    end
  end

endmodule
