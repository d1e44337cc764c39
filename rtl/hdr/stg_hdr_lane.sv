module stg_hdr_lane
  import stg_pkg::*;
  import stg_lane_pkg::*;
#(
    parameter stg_pkg::stg_cfg_t CFG = stg_pkg::STG_CFG_FULL,
    parameter int unsigned ROW_W = 512,
    localparam int unsigned TIDX_W = (CFG.templates > 1) ? $clog2(CFG.templates) : 1,
    localparam int unsigned ROW_ADDR_W = TIDX_W + 2
) (
    input logic clk,
    input logic rst_n,

    input  logic     tt_job_valid,
    input  stg_job_t tt_job,
    output logic     tt_job_ready,
    input  logic     be_job_valid,
    input  stg_job_t be_job,
    output logic     be_job_ready,

    output stg_next_t              lane_next,
    output logic                   tmpl_release_valid,
    output logic      [TMPL_W-1:0] tmpl_release_index,
    output logic                   tmpl_release_copy,

    output logic                    alloc_valid,
    output stg_alloc_t              alloc,
    input  logic                    alloc_ready,
    input  logic       [LINE_W-1:0] alloc_start,

    output logic                         mem_req,
    output logic        [ROW_ADDR_W-1:0] mem_row,
    output logic                         mem_layout,
    input  logic                         mem_grant,
    input  logic                         mem_rvalid,
    input  logic        [     ROW_W-1:0] mem_rdata,
    input  stg_layout_t                  mem_layout_rdata,

    // capture replay copy
    output logic                   rp_taken,
    input  logic                   rp_line_valid,
    input  logic [LINE_DATA_W-1:0] rp_line_data,
    // the line count comes from the job, and the last flag is only checked against it
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                   rp_line_last,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                   rp_line_ready,

    input  logic           tt_done,
    input  logic           be_done,
    output logic           line_valid,
    output stg_hdr_line_t  line,
    output stg_hdr_frame_t frame,

    // time step
    input  logic           [EPOCH_W-1:0] epoch_cur,
    input  logic                         step_valid,
    output logic                         old_tt,
    // background flush
    input  logic                         be_purge,
    output logic                         be_idle,
    output logic                         flush_valid,
    output stg_flush_evt_t               flush,
    input  logic                         flush_ready
);

  localparam int unsigned ITEMS = MODS + 5;
  localparam int unsigned ITEM_IPV4_LEN = MODS;
  localparam int unsigned ITEM_UDP_LEN = MODS + 1;
  localparam int unsigned ITEM_SIG_ID = MODS + 2;
  localparam int unsigned ITEM_SIG_SEQ = MODS + 3;
  localparam int unsigned ITEM_SIG_ZERO = MODS + 4;
  localparam int unsigned SEL_W = $clog2(ITEMS + 1);
  localparam int unsigned POS_W = LINE_W + 4;
  localparam int unsigned TT_QUEUE_DEPTH = 4;
  localparam int unsigned TT_COUNT_W = $clog2(TT_QUEUE_DEPTH + 1);
  localparam int unsigned BE_FRAMES_W = 4;
  localparam int unsigned TMPL_LINES = HDR_BYTES_MAX / LINE_BYTES;
  localparam int unsigned FIELD_LINES = 256 / LINE_BYTES;
  localparam int unsigned ROW_BYTES = ROW_W / 8;

  // idle cycles after a frame's last line so that the checksum stage can write its two held
  // lines and the record before the next frame arrives
  localparam int unsigned FRAME_GAP = 5;

  // byte offsets inside the ipv4 and udp headers
  localparam int unsigned IPV4_LEN_OFF = 2;
  localparam int unsigned IPV4_PROTO_WORD_OFF = 8;
  localparam int unsigned IPV4_CSUM_OFF = 10;
  localparam int unsigned IPV4_ADDR_OFF = 12;
  localparam int unsigned IPV4_HDR_BYTES = 20;
  localparam int unsigned UDP_LEN_OFF = 4;
  localparam int unsigned UDP_CSUM_OFF = 6;

  // bytes placed over the template, big-endian from offset
  typedef struct packed {
    logic        en;
    logic [8:0]  offset;
    logic [3:0]  last;
    logic [31:0] value;
  } item_t;

  typedef enum logic [2:0] {
    P_FETCH0,
    P_WAIT0,
    P_FETCH1,
    P_WAIT1,
    P_READY
  } prep_state_e;

  // candidates
  logic                                        running;
  logic                                        tt_cand_valid;
  stg_job_t                                    tt_cand;
  logic           [       LINE_W:0]            tt_cand_lines;
  logic                                        be_cand_valid;
  stg_job_t                                    be_cand;
  logic           [       LINE_W:0]            be_cand_lines;
  logic                                        be_offer;
  logic                                        tt_queue_ready;
  logic                                        tt_queue_valid;
  stg_time_t                                   tt_queue_sched;
  logic           [ TT_COUNT_W-1:0]            tt_queue_count;
  logic                                        grant;
  logic                                        tt_grant;

  // old tt work
  logic                                        cand_old;
  logic                                        tt_asked;
  logic                                        tt_offer;
  logic                                        discard;
  logic                                        discard_fire;
  logic                                        release_now;
  logic                                        release_wait;
  logic           [     TMPL_W-1:0]            release_wait_index;
  logic                                        release_wait_copy;

  // background discard
  logic                                        be_asked;
  logic                                        be_discard;
  logic                                        be_discard_fire;
  logic                                        be_flush_wait;
  logic           [BE_FRAMES_W-1:0]            be_frames;

  // prep slot
  logic                                        p_valid;
  prep_state_e                                 p_state;
  stg_job_t                                    p_job;
  logic           [     LINE_W-1:0]            p_start;
  logic           [       LINE_W:0]            p_lines;
  logic           [      ROW_W-1:0]            p_row0;
  logic           [      ROW_W-1:0]            p_row1;
  stg_layout_t                                 p_layout;
  logic                                        p_need_row1;
  logic                                        p_has_row1;
  logic                                        p_to_build;

  // build slot
  logic                                        b_valid;
  logic           [     LINE_W-1:0]            b_index;
  logic           [     LINE_W-1:0]            b_last_index;
  logic           [            4:0]            b_last_keep;
  logic           [    2*ROW_W-1:0]            b_tmpl;
  logic           [            7:0]            b_hdr_len;
  item_t          [      ITEMS-1:0]            b_item;
  logic                                        b_ipv4_en;
  logic                                        b_udp_en;
  logic           [            8:0]            b_ipv4_off;
  logic           [            8:0]            b_udp_off;
  logic           [     LINE_W-1:0]            b_ipv4_line;
  logic           [     LINE_W-1:0]            b_udp_line;
  stg_hdr_frame_t                              b_frame;
  logic           [            2:0]            b_gap;
  logic                                        b_replay;
  logic                                        issue;

  // line pipeline
  logic                                        h1_valid;
  logic                                        h1_first;
  logic                                        h1_last;
  logic           [     LINE_W-1:0]            h1_index;
  logic           [LINE_DATA_W-1:0]            h1_tline;
  logic           [ LINE_BYTES-1:0][SEL_W-1:0] h1_sel;
  logic           [ LINE_BYTES-1:0][      1:0] h1_bsel;
  logic           [ LINE_BYTES-1:0]            h1_head;
  logic           [ LINE_BYTES-1:0]            h1_keep;
  logic           [ LINE_WORDS-1:0]            h1_ipv4_words;
  logic           [ LINE_WORDS-1:0]            h1_udp_words;
  logic           [ LINE_WORDS-1:0]            h1_pseudo_words;
  logic                                        h1_hold_ipv4;
  logic                                        h1_hold_udp;

  // job intake, closed while in reset
  assign tt_job_ready = running && !tt_cand_valid && tt_queue_ready;
  assign be_job_ready = running && !be_cand_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= 1'b0;
      tt_cand_valid <= 1'b0;
      be_cand_valid <= 1'b0;
    end else begin
      running <= 1'b1;
      if (tt_job_valid && tt_job_ready) begin
        tt_cand_valid <= 1'b1;
      end else if (tt_grant || discard_fire) begin
        tt_cand_valid <= 1'b0;
      end
      if (be_job_valid && be_job_ready) begin
        be_cand_valid <= 1'b1;
      end else if ((grant && alloc.be) || be_discard_fire) begin
        be_cand_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (tt_job_valid && tt_job_ready) begin
      tt_cand <= tt_job;
      tt_cand_lines <= frame_lines(tt_job.len);
    end
    if (be_job_valid && be_job_ready) begin
      be_cand <= be_job;
      be_cand_lines <= frame_lines(be_job.len);
    end
  end

  // A tt job of an old epoch that has not asked for lines is discarded and reported as flushed.
  // One that has asked keeps its request, because a waiting space request may not be withdrawn,
  // and is built to the end for the stage to flush. A replay job is discarded without a report,
  // because its record was never taken from the replay buffer.
  assign cand_old = (tt_cand.epoch != epoch_cur) || step_valid;
  assign tt_offer = tt_cand_valid && (!cand_old || tt_asked);
  assign discard = tt_cand_valid && cand_old && !tt_asked && !release_wait && !be_flush_wait;
  assign discard_fire = discard && (flush_ready || tt_cand.replay);

  // A background candidate whose request for lines is not waiting is discarded while the port
  // purges, after any tt discard. One whose request waits is built once granted, and the stage
  // flushes it, unless a tt job takes the request over first. A discard offered and not yet taken
  // keeps the flush output until it is taken.
  assign be_discard = be_cand_valid && be_purge && !be_asked && !release_wait &&
      (be_flush_wait || !discard);
  assign be_discard_fire = be_discard && flush_ready;

  assign flush_valid = (discard && !tt_cand.replay) || be_discard;
  assign flush.stream = be_discard ? be_cand.stream : tt_cand.stream;
  assign flush.len = be_discard ? be_cand.len : tt_cand.len;
  assign flush.seq_state = be_discard ? be_cand.seq_state : tt_cand.seq_state;
  assign flush.replay = 1'b0;
  assign flush.be = be_discard;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tt_asked <= 1'b0;
      be_asked <= 1'b0;
      be_flush_wait <= 1'b0;
    end else begin
      tt_asked <= alloc_valid && !alloc.be && !alloc_ready;
      be_asked <= alloc_valid && alloc.be && !alloc_ready;
      be_flush_wait <= be_discard && !flush_ready;
    end
  end

  // background frames given lines, until their records are pushed
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      be_frames <= '0;
    end else begin
      be_frames <= be_frames + BE_FRAMES_W'(grant && alloc.be) - BE_FRAMES_W'(be_done);
    end
  end

  assign be_idle = !be_cand_valid && (be_frames == '0);

  // tt frames with lines, oldest first, until their records are pushed
  stg_fifo #(
      .T(stg_time_t),
      .DEPTH(TT_QUEUE_DEPTH)
  ) u_tt_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (tt_grant),
      .in_ready (tt_queue_ready),
      .in_data  (tt_cand.sched),
      .out_valid(tt_queue_valid),
      .out_ready(tt_done),
      .out_data (tt_queue_sched),
      .count    (tt_queue_count)
  );

  // Old frames lead the queue: a step makes every queued frame old, and only old jobs are given
  // lines until the old ones are gone.
  logic [TT_COUNT_W-1:0] old_frames;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      old_frames <= '0;
    end else if (step_valid) begin
      old_frames <= tt_queue_count + TT_COUNT_W'(tt_grant) - TT_COUNT_W'(tt_done);
    end else begin
      old_frames <= old_frames + TT_COUNT_W'(tt_grant && cand_old) -
                    TT_COUNT_W'(tt_done && (old_frames != '0));
    end
  end

  assign old_tt = (tt_cand_valid && cand_old) || (old_frames != '0) ||
                  (step_valid && (tt_queue_count != '0));

  // No current tt job arrives while old ones are held, so a lane with old ones reports none.
  always_comb begin
    lane_next.valid = (tt_queue_valid || tt_cand_valid) && !old_tt;
    lane_next.sched = tt_queue_valid ? tt_queue_sched : tt_cand.sched;
  end

  // reservation, tt first. A be request still waiting is replaced by a tt job that arrives, so
  // the stage grants from the request of the same cycle.
  assign be_offer = be_cand_valid && (!be_purge || be_asked);
  assign alloc_valid = !p_valid && (tt_offer || be_offer);
  assign alloc.be = !tt_offer;
  assign alloc.lines = tt_offer ? tt_cand_lines : be_cand_lines;
  assign grant = alloc_valid && alloc_ready;
  assign tt_grant = grant && !alloc.be;
  assign rp_taken = tt_grant && tt_cand.replay;

  // template fetch
  assign mem_req = p_valid && ((p_state == P_FETCH0) || (p_state == P_FETCH1));
  assign mem_row = {p_job.tmpl[TIDX_W-1:0], p_job.tmpl_copy, p_state == P_FETCH1};
  assign mem_layout = (p_state == P_FETCH0);

  always_comb begin
    logic [LEN_W-1:0] body;
    logic [LEN_W-1:0] head;
    body = p_job.len - LEN_W'(4);
    head = LEN_W'(mem_layout_rdata.hdr_len);
    if (body < head) begin
      head = body;
    end
    p_need_row1 = (head > LEN_W'(ROW_BYTES));
  end

  // A discarded job releases its template generation like a built one, in a free cycle.
  assign release_now = ((p_state == P_WAIT0) && mem_rvalid && !p_need_row1) ||
                       ((p_state == P_WAIT1) && mem_rvalid);

  assign p_to_build = p_valid && (p_state == P_READY) && !b_valid && !h1_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p_valid <= 1'b0;
      p_state <= P_FETCH0;
      tmpl_release_valid <= 1'b0;
      release_wait <= 1'b0;
    end else begin
      tmpl_release_valid <= release_now || release_wait;
      if ((discard_fire && !tt_cand.replay) || be_discard_fire) begin
        release_wait <= 1'b1;
      end else if (!release_now) begin
        release_wait <= 1'b0;
      end
      // a replay job has no template to fetch
      if (grant) begin
        p_valid <= 1'b1;
        p_state <= rp_taken ? P_READY : P_FETCH0;
      end else if (p_to_build) begin
        p_valid <= 1'b0;
      end
      case (p_state)
        P_FETCH0: if (p_valid && mem_grant) p_state <= P_WAIT0;
        P_FETCH1: if (mem_grant) p_state <= P_WAIT1;
        P_WAIT0: begin
          if (mem_rvalid) begin
            p_state <= p_need_row1 ? P_FETCH1 : P_READY;
          end
        end
        P_WAIT1: begin
          if (mem_rvalid) begin
            p_state <= P_READY;
          end
        end
        default:  ;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    tmpl_release_index <= release_now ? p_job.tmpl : release_wait_index;
    tmpl_release_copy  <= release_now ? p_job.tmpl_copy : release_wait_copy;
    if (be_discard_fire) begin
      release_wait_index <= be_cand.tmpl;
      release_wait_copy  <= be_cand.tmpl_copy;
    end else if (discard_fire) begin
      release_wait_index <= tt_cand.tmpl;
      release_wait_copy  <= tt_cand.tmpl_copy;
    end
    if (grant) begin
      p_job   <= alloc.be ? be_cand : tt_cand;
      p_lines <= alloc.lines;
      p_start <= alloc_start;
    end
    if ((p_state == P_WAIT0) && mem_rvalid) begin
      p_row0 <= mem_rdata;
      p_layout <= mem_layout_rdata;
      p_has_row1 <= p_need_row1;
    end
    if ((p_state == P_WAIT1) && mem_rvalid) begin
      p_row1 <= mem_rdata;
    end
  end

  // build slot load
  always_ff @(posedge clk) begin
    if (p_to_build) begin
      logic [LEN_W-1:0] body;
      logic [     15:0] sig_flags;
      body = p_job.len - LEN_W'(4);
      sig_flags = '0;
      sig_flags[SIG_FLAG_BE] = p_job.be;
      sig_flags[SIG_FLAG_TS] = p_job.ts_flag;
      sig_flags[SIG_MAGIC_LSB+:4] = SIG_MAGIC;

      b_last_index <= LINE_W'(p_lines - 1'b1);
      b_last_keep <= {body[3:0] == 4'd0, body[3:0]};
      b_tmpl <= {p_has_row1 ? p_row1 : {ROW_W{1'b0}}, p_row0};
      b_hdr_len <= p_layout.hdr_len;

      for (int k = 0; k < MODS; k++) begin
        b_item[k].en <= p_layout.mod_pos[k].en;
        b_item[k].offset <= {2'b00, p_layout.mod_pos[k].offset};
        b_item[k].last <= {2'b00, p_layout.mod_pos[k].width_m1};
        b_item[k].value <= p_job.field[k];
      end
      b_item[ITEM_IPV4_LEN].en <= p_layout.flags[stg_regmap_pkg::L_FLAG_IPV4];
      b_item[ITEM_IPV4_LEN].offset <= {1'b0, p_layout.ipv4_off} + 9'(IPV4_LEN_OFF);
      b_item[ITEM_IPV4_LEN].last <= 4'd1;
      b_item[ITEM_IPV4_LEN].value <= {16'h0000, 16'(body) - 16'(p_layout.ipv4_off)};
      b_item[ITEM_UDP_LEN].en <= p_layout.flags[stg_regmap_pkg::L_FLAG_UDP_LEN];
      b_item[ITEM_UDP_LEN].offset <= {1'b0, p_layout.udp_off} + 9'(UDP_LEN_OFF);
      b_item[ITEM_UDP_LEN].last <= 4'd1;
      b_item[ITEM_UDP_LEN].value <= {16'h0000, 16'(body) - 16'(p_layout.udp_off)};
      b_item[ITEM_SIG_ID].en <= p_layout.flags[stg_regmap_pkg::L_FLAG_SIG];
      b_item[ITEM_SIG_ID].offset <= {1'b0, p_layout.sig_off} + 9'(SIG_FLAGS_OFF);
      b_item[ITEM_SIG_ID].last <= 4'd3;
      b_item[ITEM_SIG_ID].value <= {sig_flags, 16'(p_job.stream)};
      b_item[ITEM_SIG_SEQ].en <= p_layout.flags[stg_regmap_pkg::L_FLAG_SIG];
      b_item[ITEM_SIG_SEQ].offset <= {1'b0, p_layout.sig_off} + 9'(SIG_SEQ_OFF);
      b_item[ITEM_SIG_SEQ].last <= 4'd3;
      b_item[ITEM_SIG_SEQ].value <= p_job.seq;
      b_item[ITEM_SIG_ZERO].en <= p_layout.flags[stg_regmap_pkg::L_FLAG_SIG];
      b_item[ITEM_SIG_ZERO].offset <= {1'b0, p_layout.sig_off} + 9'(SIG_TIME_OFF);
      b_item[ITEM_SIG_ZERO].last <= 4'(SIG_BYTES - SIG_TIME_OFF - 1);
      b_item[ITEM_SIG_ZERO].value <= '0;

      b_ipv4_en <= p_layout.flags[stg_regmap_pkg::L_FLAG_IPV4];
      b_udp_en <= p_layout.flags[stg_regmap_pkg::L_FLAG_UDP_CSUM];
      b_ipv4_off <= {1'b0, p_layout.ipv4_off};
      b_udp_off <= {1'b0, p_layout.udp_off};
      b_ipv4_line <= LINE_W'(8'(p_layout.ipv4_off + 8'(IPV4_CSUM_OFF)) >> 4);
      b_udp_line <= LINE_W'(8'(p_layout.udp_off + 8'(UDP_CSUM_OFF)) >> 4);

      b_frame.rec.be <= p_job.be;
      b_frame.rec.start <= p_start;
      b_frame.rec.len <= p_job.len;
      b_frame.rec.sched <= p_job.sched;
      b_frame.rec.stream <= p_job.stream;
      b_frame.rec.seq <= p_job.seq;
      b_frame.rec.seq_state <= p_job.seq_state;
      b_frame.rec.sig_en <= p_job.replay ? p_job.sig_en : p_layout.flags[stg_regmap_pkg::L_FLAG_SIG];
      b_frame.rec.sig_off <= p_job.replay ? p_job.sig_off :
          SIG_OFF_W'(p_layout.sig_off[HDR_OFF_W-1:0]);
      b_frame.rec.epoch <= p_job.epoch;
      b_frame.rec.bad_fcs <= p_job.bad_fcs;
      b_frame.rec.ts_flag <= p_job.ts_flag;
      b_frame.rec.slot <= p_job.slot;
      b_frame.rec.replay <= p_job.replay;
      b_frame.pay.mode <= p_job.pay_mode;
      b_frame.pay.prbs <= p_job.prbs;
      b_frame.pay.word <= p_job.pay_word;
      b_frame.csum.ipv4_pos <= 4'(p_layout.ipv4_off + 8'(IPV4_CSUM_OFF));
      b_frame.csum.udp_pos <= 4'(p_layout.udp_off + 8'(UDP_CSUM_OFF));
    end
  end

  // line issue, spaced so the checksum stage finishes the previous frame first. A replay line is
  // pulled from the replay buffer in the cycle it is issued.
  assign rp_line_ready = b_valid && b_replay && (b_gap == '0);
  assign issue = b_valid && (b_gap == '0) && (!b_replay || rp_line_valid);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid  <= 1'b0;
      b_index  <= '0;
      b_gap    <= '0;
      b_replay <= 1'b0;
    end else begin
      if (b_gap != '0) begin
        b_gap <= b_gap - 1'b1;
      end
      if (p_to_build) begin
        b_valid  <= 1'b1;
        b_index  <= '0;
        b_replay <= p_job.replay;
      end else if (issue) begin
        b_index <= b_index + 1'b1;
        if (b_index == b_last_index) begin
          b_valid <= 1'b0;
          b_gap   <= 3'(FRAME_GAP);
        end
      end
    end
  end

  // overlay selection and checksum word masks for the issued line
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      h1_valid <= 1'b0;
    end else begin
      h1_valid <= issue;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      logic             in_tmpl;
      logic             in_reach;
      logic [      7:0] pos;
      logic [      9:0] diff;
      logic [POS_W-1:0] word_pos;

      in_tmpl  = (b_index < LINE_W'(TMPL_LINES));
      in_reach = (b_index < LINE_W'(FIELD_LINES));
      h1_first <= (b_index == '0);
      h1_last  <= (b_index == b_last_index);
      h1_index <= b_index;
      h1_tline <= in_tmpl ? b_tmpl[b_index[2:0]*LINE_DATA_W+:LINE_DATA_W] : '0;

      // Mark field bytes as header bytes wherever they lie, because the payload is merged under
      // header bytes only and fields may be placed past hdr_len. Positions are eight bits wide
      // and match in the first 16 lines only.
      for (int j = 0; j < LINE_BYTES; j++) begin
        logic [SEL_W-1:0] sel;
        logic [      1:0] bsel;
        logic             field;
        pos   = {b_index[3:0], 4'(j)};
        sel   = '0;
        bsel  = '0;
        field = 1'b0;
        for (int k = 0; k < ITEMS; k++) begin
          diff = {2'b00, pos} - {1'b0, b_item[k].offset};
          if (in_reach && b_item[k].en && !diff[9] && (diff[8:4] == '0)
              && (diff[3:0] <= b_item[k].last)) begin
            sel   = SEL_W'(k + 1);
            bsel  = 2'(b_item[k].last - diff[3:0]);
            field = 1'b1;
          end
        end
        h1_sel[j]  <= sel;
        h1_bsel[j] <= bsel;
        h1_head[j] <= field || (in_tmpl && ({1'b0, pos} < {1'b0, b_hdr_len}));
        h1_keep[j] <= (b_index != b_last_index) || (5'(j) < b_last_keep);
      end

      for (int m = 0; m < LINE_WORDS; m++) begin
        logic keep_word;
        word_pos  = {b_index, 3'(m), 1'b0};
        keep_word = (b_index != b_last_index) || (5'(2 * m) < b_last_keep);
        h1_ipv4_words[m] <= b_ipv4_en
                            && (word_pos >= POS_W'(b_ipv4_off))
                            && (word_pos < POS_W'(b_ipv4_off) + POS_W'(IPV4_HDR_BYTES))
                            && (word_pos != POS_W'(b_ipv4_off) + POS_W'(IPV4_CSUM_OFF));
        h1_udp_words[m] <= b_udp_en && keep_word
                           && (word_pos >= POS_W'(b_udp_off))
                           && (word_pos != POS_W'(b_udp_off) + POS_W'(UDP_CSUM_OFF));
        h1_pseudo_words[m] <= b_udp_en
                              && (((word_pos >= POS_W'(b_ipv4_off) + POS_W'(IPV4_ADDR_OFF))
                                   && (word_pos < POS_W'(b_ipv4_off) + POS_W'(IPV4_HDR_BYTES)))
                                  || (word_pos == POS_W'(b_ipv4_off) + POS_W'(IPV4_PROTO_WORD_OFF))
                                  || (word_pos == POS_W'(b_udp_off) + POS_W'(UDP_LEN_OFF)));
      end
      h1_hold_ipv4 <= b_ipv4_en && (b_index == b_ipv4_line);
      h1_hold_udp  <= b_udp_en && (b_index == b_udp_line);

      // replay bytes pass as header bytes, with no field and no checksum
      if (b_replay) begin
        h1_tline <= rp_line_data;
        h1_sel <= '0;
        h1_head <= '1;
        h1_ipv4_words <= '0;
        h1_udp_words <= '0;
        h1_pseudo_words <= '0;
        h1_hold_ipv4 <= 1'b0;
        h1_hold_udp <= 1'b0;
      end
    end
  end

  // header bytes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_valid <= 1'b0;
    end else begin
      line_valid <= h1_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (h1_valid) begin
      for (int j = 0; j < LINE_BYTES; j++) begin
        logic [7:0] value;
        value = h1_tline[8*j+:8];
        for (int k = 0; k < ITEMS; k++) begin
          if (h1_sel[j] == SEL_W'(k + 1)) begin
            value = b_item[k].value[8*h1_bsel[j]+:8];
          end
        end
        line.data[8*j+:8] <= value;
      end
      line.first <= h1_first;
      line.last <= h1_last;
      line.index <= h1_index;
      line.head <= h1_head;
      line.keep <= h1_keep;
      line.ipv4_words <= h1_ipv4_words;
      line.udp_words <= h1_udp_words;
      line.pseudo_words <= h1_pseudo_words;
      line.hold_ipv4 <= h1_hold_ipv4;
      line.hold_udp <= h1_hold_udp;
      if (h1_first) begin
        frame <= b_frame;
      end
    end
  end

  // verilog_format: off
`ifndef SYNTHESIS
  tt_job_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    tt_job_valid && !tt_job_ready |=> tt_job_valid && $stable(tt_job))
  else $error("stg_hdr_lane: tt job withdrawn or changed before it was taken");

  be_job_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    be_job_valid && !be_job_ready |=> be_job_valid && $stable(be_job))
  else $error("stg_hdr_lane: be job withdrawn or changed before it was taken");

  tt_alloc_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    alloc_valid && !alloc.be && !alloc_ready |=> alloc_valid && $stable(alloc))
  else $error("stg_hdr_lane: tt reservation changed before its grant");

  be_alloc_gives_way_only_to_tt :
  assert property (@(posedge clk) disable iff (!rst_n)
    alloc_valid && alloc.be && !alloc_ready |=> alloc_valid && (!alloc.be || $stable(alloc)))
  else $error("stg_hdr_lane: be reservation dropped");

  no_be_while_tt_waits :
  assert property (@(posedge clk) disable iff (!rst_n)
    alloc_valid && alloc.be |-> !tt_cand_valid || cand_old)
  else $error("stg_hdr_lane: be reservation while a tt job waits");

  start_known :
  assert property (@(posedge clk) disable iff (!rst_n)
    grant |-> !$isunknown(alloc_start))
  else $error("stg_hdr_lane: unknown start line");

  one_fetch_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n)
    mem_grant |-> mem_req)
  else $error("stg_hdr_lane: memory granted without a request");

  data_after_grant :
  assert property (@(posedge clk) disable iff (!rst_n)
    mem_rvalid |-> (p_state == P_WAIT0) || (p_state == P_WAIT1))
  else $error("stg_hdr_lane: template data without a fetch");

  one_frame_in_build :
  assert property (@(posedge clk) disable iff (!rst_n)
    p_to_build |-> !b_valid && !h1_valid)
  else $error("stg_hdr_lane: build slot loaded while a frame is issued");

  // one template release per job taken, built or discarded
  int unsigned jobs_taken;
  int unsigned releases;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      jobs_taken <= 0;
      releases <= 0;
    end else begin
      jobs_taken <= jobs_taken + 32'(tt_job_valid && tt_job_ready && !tt_job.replay) +
                    32'(be_job_valid && be_job_ready);
      releases <= releases + 32'(tmpl_release_valid);
    end
  end

  release_per_job :
  assert property (@(posedge clk) disable iff (!rst_n)
    (releases <= jobs_taken) && (jobs_taken - releases <= 5))
  else $error("stg_hdr_lane: %0d template releases for %0d jobs", releases, jobs_taken);

  lines_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    h1_valid && !h1_first |-> h1_index == $past(h1_index) + 1'b1)
  else $error("stg_hdr_lane: line index skipped");

  old_frames_lead :
  assert property (@(posedge clk) disable iff (!rst_n)
    old_frames <= tt_queue_count)
  else $error("stg_hdr_lane: %0d old tt frames counted, %0d held", old_frames, tt_queue_count);

  old_behind_old :
  assert property (@(posedge clk) disable iff (!rst_n)
    tt_grant && cand_old && !step_valid |-> old_frames == tt_queue_count)
  else $error("stg_hdr_lane: old tt frame queued behind a current one");

  tt_grant_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) tt_grant |-> tt_queue_ready)
  else $error("stg_hdr_lane: tt frame queue overflow");

  flush_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    flush_valid && !flush_ready |=> flush_valid && $stable(flush))
  else $error("stg_hdr_lane: discard withdrawn or changed before it was taken");

  current_after_old :
  assert property (@(posedge clk) disable iff (!rst_n)
    tt_job_valid && tt_job_ready && (tt_job.epoch == epoch_cur) && !step_valid |-> !old_tt)
  else $error("stg_hdr_lane: current tt job taken while old ones are held");

  old_not_offered :
  assert property (@(posedge clk) disable iff (!rst_n)
    tt_grant |-> !cand_old || tt_asked)
  else $error("stg_hdr_lane: old tt job given lines it had not asked for");

  // replay jobs: taken once each, discarded, or the one waiting
  int unsigned replay_jobs;
  int unsigned replay_taken;
  int unsigned replay_discarded;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replay_jobs <= 0;
      replay_taken <= 0;
      replay_discarded <= 0;
    end else begin
      replay_jobs <= replay_jobs + 32'(tt_job_valid && tt_job_ready && tt_job.replay);
      replay_taken <= replay_taken + 32'(rp_taken);
      replay_discarded <= replay_discarded + 32'(discard_fire && tt_cand.replay);
    end
  end

  replay_taken_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    (replay_taken + replay_discarded <= replay_jobs)
    && (replay_jobs - replay_taken - replay_discarded <= 32'(tt_cand_valid && tt_cand.replay)))
  else $error("stg_hdr_lane: %0d replay jobs, %0d taken, %0d discarded", replay_jobs,
              replay_taken, replay_discarded);

  replay_taken_is_current :
  assert property (@(posedge clk) disable iff (!rst_n)
    rp_taken |-> tt_cand_valid && tt_cand.replay && (!cand_old || tt_asked))
  else $error("stg_hdr_lane: replay record taken for an old job without a reservation");

  replay_pull_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
    rp_line_ready |-> b_valid && b_replay)
  else $error("stg_hdr_lane: replay line pulled outside a replay frame");

  replay_last_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
    rp_line_valid && rp_line_ready |-> rp_line_last == (b_index == b_last_index))
  else $error("stg_hdr_lane: replay last flag at line %0d, frame ends at line %0d", b_index,
              b_last_index);

  replay_data_known :
  assert property (@(posedge clk) disable iff (!rst_n)
    rp_line_valid && rp_line_ready |-> !$isunknown(rp_line_data))
  else $error("stg_hdr_lane: unknown replay line data");

  replay_no_fetch :
  assert property (@(posedge clk) disable iff (!rst_n)
    p_valid && p_job.replay |-> !mem_req && (p_state == P_READY))
  else $error("stg_hdr_lane: template fetch for a replay job");

  replay_no_release :
  assert property (@(posedge clk) disable iff (!rst_n)
    release_now |-> !p_job.replay)
  else $error("stg_hdr_lane: template released for a replay job");

  done_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
    tt_done |-> tt_queue_valid)
  else $error("stg_hdr_lane: tt record without a tt job");

  // background flush
  be_done_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
    be_done |-> be_frames != '0)
  else $error("stg_hdr_lane: background record without a background frame");

  be_frames_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
    be_frames != '1)
  else $error("stg_hdr_lane: background frame count at its limit");

  be_idle_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
    be_idle |-> !(p_valid && p_job.be) && !(b_valid && b_frame.rec.be))
  else $error("stg_hdr_lane: background frame in build while the lane reports none");

  be_discard_after_tt :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(be_discard_fire && discard_fire))
  else $error("stg_hdr_lane: tt and background jobs discarded in one cycle");

  be_purge_no_new_request :
  assert property (@(posedge clk) disable iff (!rst_n)
    be_purge && be_cand_valid && !be_asked |-> !(grant && alloc.be))
  else $error("stg_hdr_lane: background job given lines while the port purges");

  be_asked_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
    be_asked && be_cand_valid && !tt_offer && !p_valid |-> alloc_valid && alloc.be)
  else $error("stg_hdr_lane: background reservation withdrawn while the port purges");

  be_discard_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
    be_discard && !flush_ready |=> be_discard)
  else $error("stg_hdr_lane: background discard withdrawn before it was taken");
`endif
// verilog_format: on

endmodule
