module stg_top
  import stg_pkg::*;
#(
    parameter stg_cfg_t CFG = STG_CFG_FULL
) (
    input logic clk_core,
    input logic rst_core_n,
    input logic clk_host,
    input logic rst_host_n,

    input  logic        s_axi_awvalid,
    output logic        s_axi_awready,
    input  logic [21:0] s_axi_awaddr,
    input  logic [ 2:0] s_axi_awprot,
    input  logic        s_axi_wvalid,
    output logic        s_axi_wready,
    input  logic [31:0] s_axi_wdata,
    input  logic [ 3:0] s_axi_wstrb,
    output logic        s_axi_bvalid,
    input  logic        s_axi_bready,
    output logic [ 1:0] s_axi_bresp,
    input  logic        s_axi_arvalid,
    output logic        s_axi_arready,
    input  logic [21:0] s_axi_araddr,
    input  logic [ 2:0] s_axi_arprot,
    output logic        s_axi_rvalid,
    input  logic        s_axi_rready,
    output logic [31:0] s_axi_rdata,
    output logic [ 1:0] s_axi_rresp,
    output logic        irq,

    output logic [CFG.ports-1:0][63:0] gmii_txd,
    output logic [CFG.ports-1:0][ 7:0] gmii_txc,
    input  logic [CFG.ports-1:0][63:0] gmii_rxd,
    input  logic [CFG.ports-1:0][ 7:0] gmii_rxc,

    input  logic pps_in,
    output logic pps_out,

    output logic                         m_axi_arvalid,
    input  logic                         m_axi_arready,
    output logic [CFG.replay_addr_w-1:0] m_axi_araddr,
    output logic [          RP_ID_W-1:0] m_axi_arid,
    output logic [                  7:0] m_axi_arlen,
    output logic [                  2:0] m_axi_arsize,
    output logic [                  1:0] m_axi_arburst,
    output logic [                  3:0] m_axi_arcache,
    output logic [                  2:0] m_axi_arprot,
    output logic [                  3:0] m_axi_arqos,
    input  logic                         m_axi_rvalid,
    output logic                         m_axi_rready,
    input  logic [        RP_DATA_W-1:0] m_axi_rdata,
    input  logic [          RP_ID_W-1:0] m_axi_rid,
    input  logic [                  1:0] m_axi_rresp,
    input  logic                         m_axi_rlast
);

  localparam int unsigned PORTS = CFG.ports;
  localparam int unsigned SLOTS = CFG.be_slots;
  localparam int unsigned LINE_BYTES = LINE_DATA_W / 8;
  localparam int unsigned LINE_WORDS = LINE_DATA_W / 16;

  typedef enum int unsigned {
    TGT_PTC,
    TGT_CAL,
    TGT_BG,
    TGT_STAT,
    TGT_STRM,
    TGT_HDR,
    TGT_RX,
    TGT_REPLAY,
    TGT_COUNT
  } target_e;

  // resets
  logic core_rst_n;
  logic host_rst_n;

  stg_reset_sync u_core_reset (
      .clk      (clk_core),
      .rst_n_in (rst_core_n),
      .rst_n_out(core_rst_n)
  );

  stg_reset_sync u_host_reset (
      .clk      (clk_host),
      .rst_n_in (rst_host_n),
      .rst_n_out(host_rst_n)
  );

  // register bus and time
  stg_reg_req_t                                         reg_req;
  stg_reg_rsp_t    [    TGT_COUNT-1:0]                  reg_rsp;
  stg_time_t                                            tl;
  stg_time_t                                            tl_next;
  logic            [   TL_EPOCH_W-1:0]                  tl_epoch;
  stg_pin_t                                             pin;
  stg_step_mark_t                                       step_mark;
  stg_step_t                                            step;

  // commits
  stg_commit_t     [        PORTS-1:0]                  cal_commit;
  logic            [        PORTS-1:0]                  cal_commit_done;
  logic            [        PORTS-1:0]                  cal_admin_ok;
  logic            [        PORTS-1:0]                  cal_admin_nonzero;
  logic            [        PORTS-1:0]                  cal_oper_nonzero;
  logic            [        PORTS-1:0]                  cal_pending;
  stg_commit_t                                          strm_commit;
  logic                                                 strm_commit_done;
  logic                                                 strm_pending;
  logic                                                 ts_event;

  // requests and jobs
  logic            [        PORTS-1:0]                  tt_req_valid;
  stg_tt_req_t     [        PORTS-1:0]                  tt_req;
  logic            [        PORTS-1:0]                  tt_req_ready;
  logic            [        PORTS-1:0]                  be_req_valid;
  stg_be_req_t     [        PORTS-1:0]                  be_req;
  logic            [        PORTS-1:0]                  be_req_ready;
  logic            [        PORTS-1:0]                  be_done_valid;
  stg_be_done_t    [        PORTS-1:0]                  be_done;
  logic            [        PORTS-1:0]                  tt_job_valid;
  stg_job_t        [        PORTS-1:0]                  tt_job;
  logic            [        PORTS-1:0]                  tt_job_ready;
  logic            [        PORTS-1:0]                  be_job_valid;
  stg_job_t        [        PORTS-1:0]                  be_job;
  logic            [        PORTS-1:0]                  be_job_ready;
  logic            [        PORTS-1:0][      SLOTS-1:0] be_admit;
  logic            [        PORTS-1:0]                  be_take_valid;
  stg_be_take_t    [        PORTS-1:0]                  be_take;
  logic            [CFG.templates-1:0]                  tmpl_version;
  logic            [CFG.templates-1:0]                  tmpl_busy;
  logic            [        PORTS-1:0]                  tmpl_release_valid;
  logic            [        PORTS-1:0][     TMPL_W-1:0] tmpl_release_index;
  logic            [        PORTS-1:0]                  tmpl_release_copy;

  // capture replay
  logic            [        PORTS-1:0]                  rp_active;
  logic            [        PORTS-1:0]                  rp_req_valid;
  stg_tt_req_t     [        PORTS-1:0]                  rp_req;
  logic            [        PORTS-1:0]                  rp_req_ready;
  stg_next_t       [        PORTS-1:0]                  rp_next;
  logic            [        PORTS-1:0]                  rp_taken;
  logic            [        PORTS-1:0]                  rp_line_valid;
  logic            [        PORTS-1:0][LINE_DATA_W-1:0] rp_line_data;
  logic            [        PORTS-1:0]                  rp_line_last;
  logic            [        PORTS-1:0]                  rp_line_ready;
  logic            [        PORTS-1:0]                  rp_done_evt;
  logic            [        PORTS-1:0]                  rp_stopped_evt;
  logic            [        PORTS-1:0]                  rp_error_evt;

  // guard band inputs
  stg_next_t       [        PORTS-1:0]                  cal_next;
  stg_next_t       [        PORTS-1:0]                  strm_next;
  stg_next_t       [        PORTS-1:0]                  lane_next;
  stg_next_t       [        PORTS-1:0]                  stage_next;

  // staging
  logic            [        PORTS-1:0]                  alloc_valid;
  stg_alloc_t      [        PORTS-1:0]                  alloc;
  logic            [        PORTS-1:0]                  alloc_ready;
  logic            [        PORTS-1:0][     LINE_W-1:0] alloc_start;
  logic            [        PORTS-1:0]                  line_valid;
  stg_line_t       [        PORTS-1:0]                  line;
  logic            [        PORTS-1:0]                  rec_valid;
  stg_rec_t        [        PORTS-1:0]                  rec;
  logic            [        PORTS-1:0]                  be_head_valid;
  logic            [        PORTS-1:0][      LEN_W-1:0] be_head_len;
  logic            [        PORTS-1:0][     SLOT_W-1:0] be_head_slot;
  logic            [        PORTS-1:0]                  be_grant;
  logic            [        PORTS-1:0]                  be_start;
  logic            [        PORTS-1:0]                  be_purge;
  logic            [        PORTS-1:0]                  be_dropped;
  logic            [        PORTS-1:0]                  lane_be_idle;
  logic            [        PORTS-1:0]                  stage_be_quiet;
  logic            [        PORTS-1:0][       NS_W-1:0] cal_cycle;
  logic            [        PORTS-1:0]                  cal_switch;
  logic            [        PORTS-1:0]                  frame_start;
  logic            [        PORTS-1:0][      LEN_W-1:0] frame_len;
  logic            [        PORTS-1:0]                  mac_start_ok;

  // events
  logic            [        PORTS-1:0]                  launch_evt_valid;
  stg_launch_evt_t [        PORTS-1:0]                  launch_evt;
  logic            [        PORTS-1:0]                  flush_evt_valid;
  stg_flush_evt_t  [        PORTS-1:0]                  flush_evt;
  logic            [        PORTS-1:0]                  flush_evt_ready;
  logic            [        PORTS-1:0]                  rewind_valid;
  stg_flush_evt_t  [        PORTS-1:0]                  rewind;
  logic            [        PORTS-1:0]                  rewind_ready;
  logic            [        PORTS-1:0]                  tt_rewinds_queued;
  logic            [        PORTS-1:0]                  skip_evt;
  logic            [        PORTS-1:0]                  drop_evt;

  // step sequence
  logic            [        PORTS-1:0]                  strm_old_tt;
  logic            [        PORTS-1:0]                  lane_old_tt;
  logic            [        PORTS-1:0]                  lane_flush_valid;
  stg_flush_evt_t  [        PORTS-1:0]                  lane_flush;
  logic            [        PORTS-1:0]                  lane_flush_ready;
  logic            [        PORTS-1:0]                  rewind_done;
  logic            [        PORTS-1:0]                  step_busy;

  // lane, header to payload
  logic            [        PORTS-1:0]                  hdr_valid;
  logic            [        PORTS-1:0]                  hdr_first;
  logic            [        PORTS-1:0]                  hdr_last;
  logic            [        PORTS-1:0][     LINE_W-1:0] hdr_index;
  logic            [        PORTS-1:0][LINE_DATA_W-1:0] hdr_data;
  logic            [        PORTS-1:0][ LINE_BYTES-1:0] hdr_head;
  logic            [        PORTS-1:0][ LINE_BYTES-1:0] hdr_keep;
  logic            [        PORTS-1:0][ LINE_WORDS-1:0] hdr_ipv4_words;
  logic            [        PORTS-1:0][ LINE_WORDS-1:0] hdr_udp_words;
  logic            [        PORTS-1:0][ LINE_WORDS-1:0] hdr_pseudo_words;
  logic            [        PORTS-1:0]                  hdr_hold_ipv4;
  logic            [        PORTS-1:0]                  hdr_hold_udp;
  stg_rec_t        [        PORTS-1:0]                  hdr_rec;
  stg_pay_mode_e   [        PORTS-1:0]                  hdr_pay_mode;
  logic            [        PORTS-1:0][     PRBS_W-1:0] hdr_prbs;
  logic            [        PORTS-1:0][           31:0] hdr_pay_word;
  logic            [        PORTS-1:0][            3:0] hdr_ipv4_pos;
  logic            [        PORTS-1:0][            3:0] hdr_udp_pos;

  // lane, payload to checksum
  logic            [        PORTS-1:0]                  pay_valid;
  logic            [        PORTS-1:0]                  pay_first;
  logic            [        PORTS-1:0]                  pay_last;
  logic            [        PORTS-1:0][     LINE_W-1:0] pay_index;
  logic            [        PORTS-1:0][LINE_DATA_W-1:0] pay_data;
  logic            [        PORTS-1:0][ LINE_BYTES-1:0] pay_keep;
  logic            [        PORTS-1:0][ LINE_WORDS-1:0] pay_ipv4_words;
  logic            [        PORTS-1:0][ LINE_WORDS-1:0] pay_udp_words;
  logic            [        PORTS-1:0][ LINE_WORDS-1:0] pay_pseudo_words;
  logic            [        PORTS-1:0]                  pay_hold_ipv4;
  logic            [        PORTS-1:0]                  pay_hold_udp;
  stg_rec_t        [        PORTS-1:0]                  pay_rec;
  logic            [        PORTS-1:0][            3:0] pay_ipv4_pos;
  logic            [        PORTS-1:0][            3:0] pay_udp_pos;
  logic            [        PORTS-1:0]                  tt_done;
  logic            [        PORTS-1:0]                  be_rec_done;

  // staging to mac
  logic            [        PORTS-1:0]                  launch_valid;
  stg_launch_t     [        PORTS-1:0]                  launch;
  logic            [        PORTS-1:0]                  word_valid;
  logic            [        PORTS-1:0][     WIRE_W-1:0] word;

  // host and clock
  stg_host #(
      .CFG(CFG),
      .NUM_TARGETS(TGT_COUNT)
  ) u_host (
      .clk_host         (clk_host),
      .rst_host_n       (host_rst_n),
      .s_axi_awvalid    (s_axi_awvalid),
      .s_axi_awready    (s_axi_awready),
      .s_axi_awaddr     (s_axi_awaddr),
      .s_axi_awprot     (s_axi_awprot),
      .s_axi_wvalid     (s_axi_wvalid),
      .s_axi_wready     (s_axi_wready),
      .s_axi_wdata      (s_axi_wdata),
      .s_axi_wstrb      (s_axi_wstrb),
      .s_axi_bvalid     (s_axi_bvalid),
      .s_axi_bready     (s_axi_bready),
      .s_axi_bresp      (s_axi_bresp),
      .s_axi_arvalid    (s_axi_arvalid),
      .s_axi_arready    (s_axi_arready),
      .s_axi_araddr     (s_axi_araddr),
      .s_axi_arprot     (s_axi_arprot),
      .s_axi_rvalid     (s_axi_rvalid),
      .s_axi_rready     (s_axi_rready),
      .s_axi_rdata      (s_axi_rdata),
      .s_axi_rresp      (s_axi_rresp),
      .irq              (irq),
      .clk              (clk_core),
      .rst_n            (core_rst_n),
      .reg_req          (reg_req),
      .reg_rsp_in       (reg_rsp),
      .tl               (tl),
      .tl_next          (tl_next),
      .cal_commit       (cal_commit),
      .cal_commit_done  (cal_commit_done),
      .cal_admin_ok     (cal_admin_ok),
      .cal_admin_nonzero(cal_admin_nonzero),
      .rp_active        (rp_active),
      .strm_commit      (strm_commit),
      .strm_commit_done (strm_commit_done),
      .cal_pending      (cal_pending),
      .strm_pending     (strm_pending),
      .ts_event         (ts_event),
      .step_busy        (step_busy),
      .rp_done_evt      (rp_done_evt),
      .rp_stopped_evt   (rp_stopped_evt),
      .rp_error_evt     (rp_error_evt)
  );

  stg_ptc #(
      .CFG(CFG)
  ) u_ptc (
      .clk      (clk_core),
      .rst_n    (core_rst_n),
      .reg_req  (reg_req),
      .reg_rsp  (reg_rsp[TGT_PTC]),
      .tl       (tl),
      .tl_next  (tl_next),
      .tl_epoch (tl_epoch),
      .pin      (pin),
      .step_mark(step_mark),
      .step     (step),
      .pps_in   (pps_in),
      .pps_out  (pps_out)
  );

  // calendars and background engines
  stg_cal #(
      .CFG(CFG)
  ) u_cal (
      .clk              (clk_core),
      .rst_n            (core_rst_n),
      .reg_req          (reg_req),
      .reg_rsp          (reg_rsp[TGT_CAL]),
      .tl               (tl),
      .step             (step),
      .rewind_done      (rewind_done),
      .cal_commit       (cal_commit),
      .cal_commit_done  (cal_commit_done),
      .cal_admin_ok     (cal_admin_ok),
      .cal_admin_nonzero(cal_admin_nonzero),
      .cal_oper_nonzero (cal_oper_nonzero),
      .cal_pending      (cal_pending),
      .rp_active        (rp_active),
      .rp_req_valid     (rp_req_valid),
      .rp_req           (rp_req),
      .rp_req_ready     (rp_req_ready),
      .rp_next          (rp_next),
      .tt_req_valid     (tt_req_valid),
      .tt_req           (tt_req),
      .tt_req_ready     (tt_req_ready),
      .cal_next         (cal_next),
      .skip_evt         (skip_evt),
      .cal_cycle        (cal_cycle),
      .cal_switch       (cal_switch)
  );

  // capture replay, one engine for every port
  stg_replay #(
      .CFG(CFG)
  ) u_replay (
      .clk             (clk_core),
      .rst_n           (core_rst_n),
      .reg_req         (reg_req),
      .reg_rsp         (reg_rsp[TGT_REPLAY]),
      .tl              (tl),
      .step            (step),
      .rewind_done     (rewind_done),
      .cal_oper_nonzero(cal_oper_nonzero),
      .cal_pending     (cal_pending),
      .rp_active       (rp_active),
      .rp_req_valid    (rp_req_valid),
      .rp_req          (rp_req),
      .rp_req_ready    (rp_req_ready),
      .rp_next         (rp_next),
      .rp_taken        (rp_taken),
      .rp_line_valid   (rp_line_valid),
      .rp_line_data    (rp_line_data),
      .rp_line_last    (rp_line_last),
      .rp_line_ready   (rp_line_ready),
      .launch_evt_valid(launch_evt_valid),
      .launch_evt      (launch_evt),
      .flush_evt_valid (flush_evt_valid),
      .flush_evt       (flush_evt),
      .flush_evt_ready (flush_evt_ready),
      .rp_done_evt     (rp_done_evt),
      .rp_stopped_evt  (rp_stopped_evt),
      .rp_error_evt    (rp_error_evt),
      .m_axi_arvalid   (m_axi_arvalid),
      .m_axi_arready   (m_axi_arready),
      .m_axi_araddr    (m_axi_araddr),
      .m_axi_arid      (m_axi_arid),
      .m_axi_arlen     (m_axi_arlen),
      .m_axi_arsize    (m_axi_arsize),
      .m_axi_arburst   (m_axi_arburst),
      .m_axi_arcache   (m_axi_arcache),
      .m_axi_arprot    (m_axi_arprot),
      .m_axi_arqos     (m_axi_arqos),
      .m_axi_rvalid    (m_axi_rvalid),
      .m_axi_rready    (m_axi_rready),
      .m_axi_rdata     (m_axi_rdata),
      .m_axi_rid       (m_axi_rid),
      .m_axi_rresp     (m_axi_rresp),
      .m_axi_rlast     (m_axi_rlast)
  );

  stg_bg #(
      .CFG(CFG)
  ) u_bg (
      .clk           (clk_core),
      .rst_n         (core_rst_n),
      .reg_req       (reg_req),
      .reg_rsp       (reg_rsp[TGT_BG]),
      .tl            (tl),
      .be_req_valid  (be_req_valid),
      .be_req        (be_req),
      .be_req_ready  (be_req_ready),
      .be_done_valid (be_done_valid),
      .be_done       (be_done),
      .stage_next    (stage_next),
      .lane_next     (lane_next),
      .strm_next     (strm_next),
      .cal_next      (cal_next),
      .cal_cycle     (cal_cycle),
      .cal_switch    (cal_switch),
      .be_head_valid (be_head_valid),
      .be_head_len   (be_head_len),
      .be_head_slot  (be_head_slot),
      .mac_start_ok  (mac_start_ok),
      .step_valid    (step.valid),
      .be_grant      (be_grant),
      .be_start      (be_start),
      .be_purge      (be_purge),
      .be_dropped    (be_dropped),
      .lane_be_idle  (lane_be_idle),
      .stage_be_quiet(stage_be_quiet),
      .frame_start   (frame_start),
      .frame_len     (frame_len),
      .be_admit      (be_admit),
      .be_take_valid (be_take_valid),
      .be_take       (be_take)
  );

  // request and job stages
  stg_strm #(
      .CFG(CFG)
  ) u_strm (
      .clk               (clk_core),
      .rst_n             (core_rst_n),
      .reg_req           (reg_req),
      .reg_rsp           (reg_rsp[TGT_STRM]),
      .tl                (tl),
      .step              (step),
      .strm_commit       (strm_commit),
      .strm_commit_done  (strm_commit_done),
      .strm_pending      (strm_pending),
      .tt_req_valid      (tt_req_valid),
      .tt_req            (tt_req),
      .tt_req_ready      (tt_req_ready),
      .be_req_valid      (be_req_valid),
      .be_req            (be_req),
      .be_req_ready      (be_req_ready),
      .be_done_valid     (be_done_valid),
      .be_done           (be_done),
      .tt_job_valid      (tt_job_valid),
      .tt_job            (tt_job),
      .tt_job_ready      (tt_job_ready),
      .be_job_valid      (be_job_valid),
      .be_job            (be_job),
      .be_job_ready      (be_job_ready),
      .strm_next         (strm_next),
      .be_admit          (be_admit),
      .be_take_valid     (be_take_valid),
      .be_take           (be_take),
      .stage_next        (stage_next),
      .lane_next         (lane_next),
      .cal_next          (cal_next),
      .tmpl_version      (tmpl_version),
      .tmpl_busy         (tmpl_busy),
      .tmpl_release_valid(tmpl_release_valid),
      .tmpl_release_index(tmpl_release_index),
      .tmpl_release_copy (tmpl_release_copy),
      .drop_evt          (drop_evt),
      .rewind_valid      (rewind_valid),
      .rewind            (rewind),
      .rewind_ready      (rewind_ready),
      .tt_rewinds_queued (tt_rewinds_queued),
      .launch_evt_valid  (launch_evt_valid),
      .launch_evt        (launch_evt),
      .strm_old_tt       (strm_old_tt),
      .step_busy         (step_busy)
  );

  // lane front ends and template memories
  stg_hdr #(
      .CFG(CFG)
  ) u_hdr (
      .clk               (clk_core),
      .rst_n             (core_rst_n),
      .reg_req           (reg_req),
      .reg_rsp           (reg_rsp[TGT_HDR]),
      .step              (step),
      .tmpl_version      (tmpl_version),
      .tmpl_busy         (tmpl_busy),
      .tt_job_valid      (tt_job_valid),
      .tt_job            (tt_job),
      .tt_job_ready      (tt_job_ready),
      .be_job_valid      (be_job_valid),
      .be_job            (be_job),
      .be_job_ready      (be_job_ready),
      .lane_next         (lane_next),
      .tmpl_release_valid(tmpl_release_valid),
      .tmpl_release_index(tmpl_release_index),
      .tmpl_release_copy (tmpl_release_copy),
      .alloc_valid       (alloc_valid),
      .alloc             (alloc),
      .alloc_ready       (alloc_ready),
      .alloc_start       (alloc_start),
      .rp_taken          (rp_taken),
      .rp_line_valid     (rp_line_valid),
      .rp_line_data      (rp_line_data),
      .rp_line_last      (rp_line_last),
      .rp_line_ready     (rp_line_ready),
      .tt_done           (tt_done),
      .be_done           (be_rec_done),
      .lane_valid        (hdr_valid),
      .lane_first        (hdr_first),
      .lane_last         (hdr_last),
      .lane_index        (hdr_index),
      .lane_data         (hdr_data),
      .lane_head         (hdr_head),
      .lane_keep         (hdr_keep),
      .lane_ipv4_words   (hdr_ipv4_words),
      .lane_udp_words    (hdr_udp_words),
      .lane_pseudo_words (hdr_pseudo_words),
      .lane_hold_ipv4    (hdr_hold_ipv4),
      .lane_hold_udp     (hdr_hold_udp),
      .lane_rec          (hdr_rec),
      .lane_pay_mode     (hdr_pay_mode),
      .lane_prbs         (hdr_prbs),
      .lane_pay_word     (hdr_pay_word),
      .lane_ipv4_pos     (hdr_ipv4_pos),
      .lane_udp_pos      (hdr_udp_pos),
      .lane_old_tt       (lane_old_tt),
      .lane_flush_valid  (lane_flush_valid),
      .lane_flush        (lane_flush),
      .lane_flush_ready  (lane_flush_ready),
      .be_purge          (be_purge),
      .be_idle           (lane_be_idle)
  );

  // per-port lanes, staging and mac
  for (genvar port = 0; port < PORTS; port++) begin : g_port
    stg_pay #(
        .CFG(CFG)
    ) u_pay (
        .clk             (clk_core),
        .rst_n           (core_rst_n),
        .in_valid        (hdr_valid[port]),
        .in_first        (hdr_first[port]),
        .in_last         (hdr_last[port]),
        .in_index        (hdr_index[port]),
        .in_data         (hdr_data[port]),
        .in_head         (hdr_head[port]),
        .in_keep         (hdr_keep[port]),
        .in_ipv4_words   (hdr_ipv4_words[port]),
        .in_udp_words    (hdr_udp_words[port]),
        .in_pseudo_words (hdr_pseudo_words[port]),
        .in_hold_ipv4    (hdr_hold_ipv4[port]),
        .in_hold_udp     (hdr_hold_udp[port]),
        .in_rec          (hdr_rec[port]),
        .in_pay_mode     (hdr_pay_mode[port]),
        .in_prbs         (hdr_prbs[port]),
        .in_pay_word     (hdr_pay_word[port]),
        .in_ipv4_pos     (hdr_ipv4_pos[port]),
        .in_udp_pos      (hdr_udp_pos[port]),
        .out_valid       (pay_valid[port]),
        .out_first       (pay_first[port]),
        .out_last        (pay_last[port]),
        .out_index       (pay_index[port]),
        .out_data        (pay_data[port]),
        .out_keep        (pay_keep[port]),
        .out_ipv4_words  (pay_ipv4_words[port]),
        .out_udp_words   (pay_udp_words[port]),
        .out_pseudo_words(pay_pseudo_words[port]),
        .out_hold_ipv4   (pay_hold_ipv4[port]),
        .out_hold_udp    (pay_hold_udp[port]),
        .out_rec         (pay_rec[port]),
        .out_ipv4_pos    (pay_ipv4_pos[port]),
        .out_udp_pos     (pay_udp_pos[port])
    );

    stg_csum #(
        .CFG(CFG)
    ) u_csum (
        .clk            (clk_core),
        .rst_n          (core_rst_n),
        .in_valid       (pay_valid[port]),
        .in_first       (pay_first[port]),
        .in_last        (pay_last[port]),
        .in_index       (pay_index[port]),
        .in_data        (pay_data[port]),
        .in_keep        (pay_keep[port]),
        .in_ipv4_words  (pay_ipv4_words[port]),
        .in_udp_words   (pay_udp_words[port]),
        .in_pseudo_words(pay_pseudo_words[port]),
        .in_hold_ipv4   (pay_hold_ipv4[port]),
        .in_hold_udp    (pay_hold_udp[port]),
        .in_rec         (pay_rec[port]),
        .in_ipv4_pos    (pay_ipv4_pos[port]),
        .in_udp_pos     (pay_udp_pos[port]),
        .line_valid     (line_valid[port]),
        .line           (line[port]),
        .rec_valid      (rec_valid[port]),
        .rec            (rec[port]),
        .tt_done        (tt_done[port])
    );

    assign be_rec_done[port] = rec_valid[port] && rec[port].be;

    stg_stage #(
        .CFG (CFG),
        .PORT(port)
    ) u_stage (
        .clk              (clk_core),
        .rst_n            (core_rst_n),
        .alloc_valid      (alloc_valid[port]),
        .alloc            (alloc[port]),
        .alloc_ready      (alloc_ready[port]),
        .alloc_start      (alloc_start[port]),
        .line_valid       (line_valid[port]),
        .line             (line[port]),
        .rec_valid        (rec_valid[port]),
        .rec              (rec[port]),
        .tl               (tl),
        .tl_next          (tl_next),
        .step             (step),
        .launch_valid     (launch_valid[port]),
        .launch           (launch[port]),
        .word_valid       (word_valid[port]),
        .word             (word[port]),
        .mac_start_ok     (mac_start_ok[port]),
        .stage_next       (stage_next[port]),
        .be_head_valid    (be_head_valid[port]),
        .be_head_len      (be_head_len[port]),
        .be_head_slot     (be_head_slot[port]),
        .be_grant         (be_grant[port]),
        .be_start         (be_start[port]),
        .be_purge         (be_purge[port]),
        .be_dropped       (be_dropped[port]),
        .be_quiet         (stage_be_quiet[port]),
        .frame_start      (frame_start[port]),
        .frame_len        (frame_len[port]),
        .strm_old_tt      (strm_old_tt[port]),
        .lane_old_tt      (lane_old_tt[port]),
        .lane_flush_valid (lane_flush_valid[port]),
        .lane_flush       (lane_flush[port]),
        .lane_flush_ready (lane_flush_ready[port]),
        .flush_evt_valid  (flush_evt_valid[port]),
        .flush_evt        (flush_evt[port]),
        .flush_evt_ready  (flush_evt_ready[port]),
        .rewind_valid     (rewind_valid[port]),
        .rewind           (rewind[port]),
        .rewind_ready     (rewind_ready[port]),
        .tt_rewinds_queued(tt_rewinds_queued[port]),
        .rewind_done      (rewind_done[port]),
        .step_busy        (step_busy[port])
    );

    stg_mac #(
        .CFG (CFG),
        .PORT(port)
    ) u_mac (
        .clk             (clk_core),
        .rst_n           (core_rst_n),
        .launch_valid    (launch_valid[port]),
        .launch          (launch[port]),
        .tl_epoch        (tl_epoch),
        .word_valid      (word_valid[port]),
        .word            (word[port]),
        .start_ok        (mac_start_ok[port]),
        .gmii_txd        (gmii_txd[port]),
        .gmii_txc        (gmii_txc[port]),
        .launch_evt_valid(launch_evt_valid[port]),
        .launch_evt      (launch_evt[port])
    );
  end

  // counters and timestamps
  stg_stat #(
      .CFG(CFG)
  ) u_stat (
      .clk             (clk_core),
      .rst_n           (core_rst_n),
      .reg_req         (reg_req),
      .reg_rsp         (reg_rsp[TGT_STAT]),
      .launch_evt_valid(launch_evt_valid),
      .launch_evt      (launch_evt),
      .flush_evt_valid (flush_evt_valid),
      .flush_evt       (flush_evt),
      .flush_evt_ready (flush_evt_ready),
      .skip_evt        (skip_evt),
      .drop_evt        (drop_evt),
      .ts_event        (ts_event)
  );

  // receive analyzer
  stg_rx #(
      .CFG(CFG)
  ) u_rx (
      .clk      (clk_core),
      .rst_n    (core_rst_n),
      .reg_req  (reg_req),
      .reg_rsp  (reg_rsp[TGT_RX]),
      .pin      (pin),
      .step_mark(step_mark),
      .gmii_rxd (gmii_rxd),
      .gmii_rxc (gmii_rxc)
  );

`ifndef SYNTHESIS
  // disable iff reads the reset as data, which the linter reports as a mixed use
  /* verilator lint_off SYNCASYNCNET */
  // Every background request ends in a drop, a start, or a flush event of a flushed frame or a
  // discarded job, so a background flush ends with every request of its port answered.
  for (genvar p = 0; p < PORTS; p++) begin : g_flush_check
    longint unsigned asked;
    longint unsigned answered;

    always_ff @(posedge clk_core or negedge core_rst_n) begin
      if (!core_rst_n) begin
        asked <= '0;
        answered <= '0;
      end else begin
        asked <= asked + 64'(be_req_valid[p] && be_req_ready[p]);
        answered <= answered + 64'(be_done_valid[p] && be_done[p].dropped) + 64'(be_start[p]) +
            64'(flush_evt_valid[p] && flush_evt_ready[p] && flush_evt[p].be);
      end
    end

    flush_ends_answered :
    assert property (@(posedge clk_core) disable iff (!core_rst_n) $fell(
        be_purge[p]
    ) |-> !be_req_valid[p] && asked == answered)
    else
      $error(
          "stg_top: port %0d background flush ended with %0d requests asked and %0d answered",
          p,
          asked,
          answered
      );
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
