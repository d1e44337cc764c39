module stg_strm_req
  import stg_pkg::*;
  import stg_strm_pkg::*;
#(
    parameter stg_pkg::stg_cfg_t CFG = stg_pkg::STG_CFG_FULL,
    parameter int unsigned TT_JOB_DEPTH = 6,
    parameter int unsigned BE_JOB_DEPTH = BE_SLOT_JOBS * CFG.be_slots,
    parameter int unsigned WORK_DEPTH = 8,
    parameter int unsigned HOST_WAIT = 8,
    localparam int unsigned STREAM_IDX_W = $clog2(CFG.streams),
    localparam int unsigned TMPL_IDX_W = $clog2(CFG.templates),
    localparam int unsigned PORT_SEL_W = (CFG.ports > 1) ? $clog2(CFG.ports) : 1
) (
    input logic      clk,
    input logic      rst_n,
    input stg_time_t tl,

    // requests
    input  logic         [CFG.ports-1:0] tt_req_valid,
    input  stg_tt_req_t  [CFG.ports-1:0] tt_req,
    output logic         [CFG.ports-1:0] tt_req_ready,
    input  logic         [CFG.ports-1:0] be_req_valid,
    input  stg_be_req_t  [CFG.ports-1:0] be_req,
    output logic         [CFG.ports-1:0] be_req_ready,
    output logic         [CFG.ports-1:0] be_done_valid,
    output stg_be_done_t [CFG.ports-1:0] be_done,
    output logic         [CFG.ports-1:0] drop_evt,

    // copy choice
    input  logic      [  CFG.streams-1:0] stream_version,
    input  logic      [  CFG.streams-1:0] stream_mark,
    input  logic      [CFG.templates-1:0] tmpl_version,
    input  logic      [CFG.templates-1:0] tmpl_mark,
    input  logic                          commit_active,
    input  stg_time_t                     commit_time,
    input  stg_time_t                     commit_lead,
    output logic                          tmpl_take_valid,
    output logic      [       TMPL_W-1:0] tmpl_take_index,
    output logic                          tmpl_take_copy,
    output logic                          pre_change_busy,
    input  logic      [    CFG.ports-1:0] tt_below_change,

    // descriptor host access
    input  logic                        desc_host_valid,
    input  logic                        desc_host_write,
    input  logic       [STREAM_IDX_W:0] desc_host_addr,
    input  strm_desc_t                  desc_host_wdata,
    output logic                        desc_host_grant,
    output strm_desc_t                  desc_host_rdata,

    // job stage
    output logic                                   work_valid,
    output strm_work_t                             work,
    input  logic                                   work_ready,
    input  logic       [CFG.ports-1:0]             tt_job_push,
    input  logic       [CFG.ports-1:0]             tt_job_pop,
    input  logic       [CFG.ports-1:0]             be_job_pop,
    input  logic       [CFG.ports-1:0]             be_job_made,
    input  logic       [CFG.ports-1:0][ LEN_W-1:0] be_job_len,
    input  logic       [CFG.ports-1:0][SLOT_W-1:0] be_job_slot,
    output stg_next_t  [CFG.ports-1:0]             req_next,

    // time step
    input  logic [  EPOCH_W-1:0] epoch_cur,
    input  logic                 step_valid,
    input  logic                 rewind_pending,
    input  logic                 sequence_busy,
    output logic [CFG.ports-1:0] old_tt
);

  localparam int unsigned TT_CREDIT_W = $clog2(TT_JOB_DEPTH + 1);
  localparam int unsigned BE_CREDIT_W = $clog2(BE_JOB_DEPTH + 1);
  localparam int unsigned WORK_CREDIT_W = $clog2(WORK_DEPTH + 1);
  localparam int unsigned WAIT_W = $clog2(HOST_WAIT + 1);

  typedef struct packed {
    logic [PORT_W-1:0]   port;
    logic                be;
    logic [STREAM_W-1:0] stream;
    stg_time_t           sched;
    logic [EPOCH_W-1:0]  epoch;
    logic [SLOT_W-1:0]   slot;
    logic                replay;
    stg_rp_attr_t        rp;
  } take_t;

  typedef struct packed {
    take_t     take;
    stg_time_t ref_time;
    logic      copy;
    logic      after_change;
    logic      leaving;
    logic      arriving;
  } choice_t;

  // credits
  logic [    CFG.ports-1:0][TT_CREDIT_W-1:0] tt_credit;
  logic [    CFG.ports-1:0][BE_CREDIT_W-1:0] be_credit;
  logic [WORK_CREDIT_W-1:0]                  work_credit;

  // arbitration
  logic [    CFG.ports-1:0]                  tt_ok;
  logic [    CFG.ports-1:0]                  be_ok;
  logic [    CFG.ports-1:0]                  port_ok;
  logic [   PORT_SEL_W-1:0]                  last_port;
  logic [   PORT_SEL_W-1:0]                  grant_port;
  logic                                      grant;
  logic                                      grant_be;
  logic                                      host_hold;
  logic [       WAIT_W-1:0]                  host_wait;

  // Background requests and current tt requests wait in their slots and calendar queues while
  // any port runs its step sequence, has tt rewinds pending or holds old tt items. A commit may
  // have moved a stream, so a step flush of any port can be for the stream taken. Background
  // flush rewinds are left out, since their port's own flush holds its requests.
  logic [    CFG.ports-1:0]                  tt_req_old;
  logic                                      rewind_hold;

  assign rewind_hold = rewind_pending || sequence_busy || (|old_tt);

  always_comb begin
    for (int p = 0; p < CFG.ports; p++) begin
      tt_req_old[p] = (tt_req[p].epoch != epoch_cur) || step_valid;
      tt_ok[p] = tt_req_valid[p] && (tt_credit[p] != '0) && (tt_req_old[p] || !rewind_hold);
      be_ok[p] = be_req_valid[p] && (be_credit[p] != '0) && !rewind_hold;
      port_ok[p] = tt_ok[p] || be_ok[p];
    end
  end

  // no request is taken until the cycle after reset ends
  logic running;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= 1'b0;
    end else begin
      running <= 1'b1;
    end
  end

  // round robin: the lowest ready port above the last one served, else the lowest ready port
  logic [CFG.ports-1:0] grant_onehot;

  always_comb begin
    logic [CFG.ports-1:0] above;
    logic                 found;
    for (int p = 0; p < CFG.ports; p++) begin
      above[p] = port_ok[p] && (p > 32'(last_port));
    end
    grant_onehot = '0;
    grant_port = '0;
    found = 1'b0;
    for (int p = 0; p < CFG.ports; p++) begin
      if (above[p] && !found) begin
        grant_onehot[p] = 1'b1;
        grant_port = PORT_SEL_W'(p);
        found = 1'b1;
      end
    end
    for (int p = 0; p < CFG.ports; p++) begin
      if (port_ok[p] && !found) begin
        grant_onehot[p] = 1'b1;
        grant_port = PORT_SEL_W'(p);
        found = 1'b1;
      end
    end
    if (!running || host_hold || work_credit == '0) begin
      grant_onehot = '0;
    end
  end

  assign grant = |grant_onehot;
  assign grant_be = |(grant_onehot & ~tt_ok);
  assign tt_req_ready = grant_onehot & tt_ok;
  assign be_req_ready = grant_onehot & ~tt_ok;

  // stage 1: copy choice
  logic    r1_valid;
  take_t   r1;
  choice_t r1_choice;
  logic    r1_version;
  logic    r1_mark;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r1_valid  <= 1'b0;
      last_port <= '0;
    end else begin
      r1_valid <= grant;
      if (grant) begin
        last_port <= grant_port;
      end
    end
  end

  take_t taken;

  always_comb begin
    taken = '0;
    taken.port = PORT_W'(grant_port);
    taken.be = grant_be;
    for (int p = 0; p < CFG.ports; p++) begin
      if (tt_req_ready[p]) begin
        taken.stream |= tt_req[p].stream;
        taken.sched |= tt_req[p].sched;
        taken.epoch |= tt_req[p].epoch;
        taken.replay |= tt_req[p].replay;
        taken.rp |= tt_req[p].rp;
      end
      if (be_req_ready[p]) begin
        taken.stream |= be_req[p].stream;
        taken.slot |= be_req[p].slot;
      end
    end
    if (grant_be) begin
      taken.sched = tl;
    end
  end

  always_ff @(posedge clk) begin
    if (grant) begin
      r1 <= taken;
    end
  end

  assign r1_version = stream_version[r1.stream[STREAM_IDX_W-1:0]];
  assign r1_mark = stream_mark[r1.stream[STREAM_IDX_W-1:0]];

  // The seconds and nanoseconds are compared side by side, because one 80-bit compare was
  // built as a ripple chain that missed the cycle.
  strm_time_split_t r1_split;
  strm_time_split_t r1_lead_split;

  assign r1_split = time_split(r1.sched, commit_time);
  assign r1_lead_split = time_split(r1.sched, commit_lead);

  // A background request of a marked stream in the lookahead before the change time reads both
  // copies, and is dropped when the new one takes the stream off this port's background class.
  // Its last frames are then built before any frame of the new copy. After the change time both
  // copies are read again, and the request is dropped while the port of an old time-triggered
  // copy still has a frame below the change time waiting to start, so it cannot overtake it.
  always_comb begin
    r1_choice.take = r1;
    r1_choice.ref_time = r1.sched;
    r1_choice.after_change = commit_active && time_reached(r1_split);
    r1_choice.leaving = commit_active && r1.be && r1_mark && !r1_choice.after_change &&
                        time_reached(r1_lead_split);
    r1_choice.arriving = r1.be && r1_mark && r1_choice.after_change;
    r1_choice.copy = r1_version ^ (r1_mark && r1_choice.after_change);
  end

  // stage 2: descriptor read, one bank per copy
  logic                          r2_valid;
  choice_t                       r2;
  logic                          host_copy;
  logic       [             1:0] desc_en;
  logic       [             1:0] desc_we;
  logic       [STREAM_IDX_W-1:0] desc_addr;
  strm_desc_t [             1:0] desc_bank_rdata;
  logic                          read_copy;
  strm_desc_t                    desc_rdata;
  logic                          other_en;
  logic                          other_be;
  logic       [      PORT_W-1:0] other_port;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r2_valid <= 1'b0;
    end else begin
      r2_valid <= r1_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (r1_valid) begin
      r2 <= r1_choice;
    end
  end

  assign desc_host_grant = desc_host_valid && !r2_valid;
  assign host_copy = desc_host_addr[0];
  assign desc_addr = r2_valid ? r2.take.stream[STREAM_IDX_W-1:0] : desc_host_addr[STREAM_IDX_W:1];

  for (genvar c = 0; c < 2; c++) begin : g_desc_bank
    assign desc_en[c] = r2_valid ?
        (!r2.take.replay && ((r2.copy == 1'(c)) || r2.leaving || r2.arriving)) :
        (desc_host_grant && (host_copy == 1'(c)));
    assign desc_we[c] = !r2_valid && desc_host_write && (host_copy == 1'(c));

    stg_ram_sp #(
        .WIDTH($bits(strm_desc_t)),
        .DEPTH(CFG.streams)
    ) u_desc_ram (
        .clk  (clk),
        .en   (desc_en[c]),
        .we   (desc_we[c]),
        .addr (desc_addr),
        .wdata(desc_host_wdata),
        .rdata(desc_bank_rdata[c])
    );
  end

  // the copy read last, held for the host's data cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_copy <= 1'b0;
    end else if (r2_valid) begin
      read_copy <= r2.copy;
    end else if (desc_host_grant) begin
      read_copy <= host_copy;
    end
  end

  assign desc_rdata = desc_bank_rdata[read_copy];
  assign other_en = desc_bank_rdata[!read_copy].en;
  assign other_be = desc_bank_rdata[!read_copy].be;
  assign other_port = desc_bank_rdata[!read_copy].port;
  assign desc_host_rdata = desc_rdata;

  // a waiting host access holds the arbiter until a bubble reaches the descriptor read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_wait <= '0;
    end else if (!desc_host_valid || desc_host_grant) begin
      host_wait <= '0;
    end else if (!host_hold) begin
      host_wait <= host_wait + 1'b1;
    end
  end

  assign host_hold = (32'(host_wait) >= HOST_WAIT);

  // stage 3: checks
  logic       r3_valid;
  choice_t    r3;
  logic       r3_drop;
  logic       r3_before_start;
  logic       r3_after_stop;
  logic       r3_moving;
  logic       r3_overtaking;
  logic       r3_tmpl_copy;
  strm_work_t r3_work;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r3_valid <= 1'b0;
    end else begin
      r3_valid <= r2_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (r2_valid) begin
      r3 <= r2;
    end
  end

  always_comb begin
    logic [2**PORT_W-1:0] port_waiting;
    r3_before_start = time_lt(r3.ref_time, desc_rdata.start);
    r3_after_stop = (desc_rdata.stop != '0) && time_ge(r3.ref_time, desc_rdata.stop);
    port_waiting = '0;
    port_waiting[CFG.ports-1:0] = tt_below_change;
    r3_moving = r3.leaving && other_en && (!other_be || (other_port != r3.take.port));
    r3_overtaking = r3.arriving && other_en && !other_be && port_waiting[other_port];
    r3_drop = !r3.take.replay && (!desc_rdata.en || (desc_rdata.port != r3.take.port) ||
              (desc_rdata.be != r3.take.be) || r3_before_start || r3_after_stop || r3_moving ||
              r3_overtaking);
    r3_tmpl_copy = tmpl_version[desc_rdata.tmpl[TMPL_IDX_W-1:0]] ^
                   (tmpl_mark[desc_rdata.tmpl[TMPL_IDX_W-1:0]] && commit_active &&
                    r3.after_change);

    r3_work.port = r3.take.port;
    r3_work.be = r3.take.be;
    r3_work.stream = r3.take.stream;
    r3_work.sched = r3.ref_time;
    r3_work.epoch = r3.take.epoch;
    r3_work.slot = r3.take.slot;
    r3_work.copy = r3.copy;
    r3_work.tmpl = desc_rdata.tmpl;
    r3_work.tmpl_copy = r3_tmpl_copy;
    r3_work.ts = desc_rdata.ts;
    r3_work.len_mode = desc_rdata.len_mode;
    r3_work.len_min = desc_rdata.len_min;
    r3_work.len_max = desc_rdata.len_max;
    r3_work.pay_mode = desc_rdata.pay_mode;
    r3_work.pay_word = desc_rdata.pay_word;
    r3_work.inj_kind = desc_rdata.inj_kind;
    r3_work.inj_n = desc_rdata.inj_n;
    r3_work.inj_count = desc_rdata.inj_count;
    r3_work.replay = 1'b0;
    r3_work.rp = '0;

    // a replay request passes with its own attributes and no descriptor field
    if (r3.take.replay) begin
      r3_work = '0;
      r3_work.port = r3.take.port;
      r3_work.sched = r3.ref_time;
      r3_work.epoch = r3.take.epoch;
      r3_work.replay = 1'b1;
      r3_work.rp = r3.take.rp;
    end
  end

  // stage 4: drop or pass
  logic       r4_valid;
  logic       r4_drop;
  strm_work_t r4_work;
  logic       r4_pass;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r4_valid <= 1'b0;
      r4_drop  <= 1'b0;
    end else begin
      r4_valid <= r3_valid;
      r4_drop  <= r3_valid && r3_drop;
    end
  end

  always_ff @(posedge clk) begin
    if (r3_valid) begin
      r4_work <= r3_work;
    end
  end

  assign r4_pass = r4_valid && !r4_drop;
  assign tmpl_take_valid = r4_pass && !r4_work.replay;
  assign tmpl_take_index = r4_work.tmpl;
  assign tmpl_take_copy = r4_work.tmpl_copy;

  always_comb begin
    drop_evt = '0;
    if (r4_valid && r4_drop) begin
      drop_evt[r4_work.port] = 1'b1;
    end
  end

  logic                              work_in_ready;
  logic [$clog2(WORK_DEPTH + 1)-1:0] work_count;

  stg_fifo #(
      .T(strm_work_t),
      .DEPTH(WORK_DEPTH)
  ) u_work_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (r4_pass),
      .in_ready (work_in_ready),
      .in_data  (r4_work),
      .out_valid(work_valid),
      .out_ready(work_ready),
      .out_data (work),
      .count    (work_count)
  );

  logic unused_work;

  assign unused_work = ^{work_in_ready, work_count};

  // a made background job reports at once, so reports of dropped requests wait in a queue
  logic      [CFG.ports-1:0]             be_drop_push;
  logic      [CFG.ports-1:0]             be_drop_valid;
  logic      [CFG.ports-1:0]             be_drop_pop;
  logic      [CFG.ports-1:0][SLOT_W-1:0] be_drop_slot;

  // scheduled times of tt requests held here, oldest first
  logic      [CFG.ports-1:0]             tt_take;
  logic      [CFG.ports-1:0]             tt_leave;
  logic      [CFG.ports-1:0]             tt_pass;
  logic      [CFG.ports-1:0]             request_valid;
  stg_time_t [CFG.ports-1:0]             request_sched;
  logic      [CFG.ports-1:0]             job_valid;
  stg_time_t [CFG.ports-1:0]             job_sched;

  for (genvar p = 0; p < CFG.ports; p++) begin : g_port
    logic [BE_CREDIT_W-1:0] drop_count;
    logic [TT_CREDIT_W-1:0] request_count;
    logic [TT_CREDIT_W-1:0] job_count;
    logic                   drop_in_ready;
    logic                   request_in_ready;
    logic                   job_in_ready;

    logic                   unused_counts;

    assign unused_counts = ^{drop_count, request_count, job_count, drop_in_ready, request_in_ready,
                             job_in_ready};
    assign be_drop_push[p] = r4_valid && r4_drop && r4_work.be && (r4_work.port == p);
    assign be_drop_pop[p] = be_drop_valid[p] && !be_job_made[p];

    stg_fifo #(
        .T(logic [SLOT_W-1:0]),
        .DEPTH(BE_JOB_DEPTH)
    ) u_be_drop_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .flush    (1'b0),
        .in_valid (be_drop_push[p]),
        .in_ready (drop_in_ready),
        .in_data  (r4_work.slot),
        .out_valid(be_drop_valid[p]),
        .out_ready(be_drop_pop[p]),
        .out_data (be_drop_slot[p]),
        .count    (drop_count)
    );

    always_comb begin
      be_done_valid[p] = be_job_made[p] || be_drop_valid[p];
      be_done[p].slot = be_job_made[p] ? be_job_slot[p] : be_drop_slot[p];
      be_done[p].len = be_job_made[p] ? be_job_len[p] : '0;
      be_done[p].dropped = !be_job_made[p];
    end

    assign tt_take[p]  = tt_req_ready[p];
    assign tt_leave[p] = r4_valid && !r4_work.be && (r4_work.port == p);
    assign tt_pass[p]  = tt_leave[p] && !r4_drop;

    stg_fifo #(
        .T(stg_time_t),
        .DEPTH(TT_JOB_DEPTH)
    ) u_request_sched (
        .clk      (clk),
        .rst_n    (rst_n),
        .flush    (1'b0),
        .in_valid (tt_take[p]),
        .in_ready (request_in_ready),
        .in_data  (tt_req[p].sched),
        .out_valid(request_valid[p]),
        .out_ready(tt_leave[p]),
        .out_data (request_sched[p]),
        .count    (request_count)
    );

    stg_fifo #(
        .T(stg_time_t),
        .DEPTH(TT_JOB_DEPTH)
    ) u_job_sched (
        .clk      (clk),
        .rst_n    (rst_n),
        .flush    (1'b0),
        .in_valid (tt_pass[p]),
        .in_ready (job_in_ready),
        .in_data  (r4_work.sched),
        .out_valid(job_valid[p]),
        .out_ready(tt_job_push[p]),
        .out_data (job_sched[p]),
        .count    (job_count)
    );

    always_comb begin
      req_next[p].valid = job_valid[p] || request_valid[p];
      req_next[p].sched = job_valid[p] ? job_sched[p] : request_sched[p];
    end

    // credits
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        tt_credit[p] <= TT_CREDIT_W'(TT_JOB_DEPTH);
        be_credit[p] <= BE_CREDIT_W'(BE_JOB_DEPTH);
      end else begin
        tt_credit[p] <= tt_credit[p] - TT_CREDIT_W'(tt_take[p]) +
                        TT_CREDIT_W'(tt_leave[p] && r4_drop) + TT_CREDIT_W'(tt_job_pop[p]);
        be_credit[p] <= be_credit[p] - BE_CREDIT_W'(be_req_ready[p]) +
                        BE_CREDIT_W'(be_drop_pop[p]) + BE_CREDIT_W'(be_job_pop[p]);
      end
    end

    // TT requests and jobs held, from the take to the drop or the job fifo pop. A step makes every
    // one of them old, and no current request is taken until they are gone, so the port holds
    // old items exactly while it holds any after a step.
    logic [TT_CREDIT_W-1:0] held_count;
    logic [TT_CREDIT_W-1:0] held_next;
    logic                   old_held;

    assign held_count = TT_CREDIT_W'(TT_JOB_DEPTH) - tt_credit[p];
    assign held_next = held_count + TT_CREDIT_W'(tt_take[p]) -
                       TT_CREDIT_W'(tt_leave[p] && r4_drop) - TT_CREDIT_W'(tt_job_pop[p]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        old_held <= 1'b0;
      end else if (step_valid) begin
        old_held <= (held_next != '0);
      end else if (held_next == '0) begin
        old_held <= 1'b0;
      end
    end

    assign old_tt[p] = (old_held || step_valid) && (held_count != '0);

`ifndef SYNTHESIS
    be_drop_no_overflow :
    assert property (@(posedge clk) disable iff (!rst_n) be_drop_push[p] |-> drop_in_ready)
    else $error("stg_strm_req: port %0d drop report queue overflow", p);

    request_sched_no_overflow :
    assert property (@(posedge clk) disable iff (!rst_n) tt_take[p] |-> request_in_ready)
    else $error("stg_strm_req: port %0d request schedule queue overflow", p);

    job_sched_no_overflow :
    assert property (@(posedge clk) disable iff (!rst_n) tt_pass[p] |-> job_in_ready)
    else $error("stg_strm_req: port %0d job schedule queue overflow", p);

    job_sched_order :
    assert property (@(posedge clk) disable iff (!rst_n) tt_job_push[p] |-> job_valid[p])
    else $error("stg_strm_req: port %0d tt job made with no request recorded", p);

    tt_credit_in_range :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(tt_credit[p]) <= TT_JOB_DEPTH)
    else $error("stg_strm_req: port %0d tt credit %0d above depth", p, tt_credit[p]);

    be_credit_in_range :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(be_credit[p]) <= BE_JOB_DEPTH)
    else $error("stg_strm_req: port %0d be credit %0d above depth", p, be_credit[p]);

    // the engine limits its outstanding requests to the pool
    be_credit_never_stops :
    assert property (@(posedge clk) disable iff (!rst_n) be_req_valid[p] |-> be_credit[p] != '0)
    else $error("stg_strm_req: port %0d be request with no pool place", p);

    // the calendar drops its queued requests at a step
    tt_request_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
      tt_req_valid[p] && !tt_req_ready[p] && !step_valid |=> step_valid || (tt_req_valid[p] &&
      $stable(
        tt_req[p]
    )))
    else $error("stg_strm_req: port %0d tt request changed before it was taken", p);

    current_waits_for_rewinds :
    assert property (@(posedge clk) disable iff (!rst_n)
      tt_req_ready[p] && !tt_req_old[p] |-> !rewind_hold)
    else $error("stg_strm_req: port %0d current tt request taken with rewinds pending", p);

    background_waits_for_rewinds :
    assert property (@(posedge clk) disable iff (!rst_n) be_req_ready[p] |-> !rewind_hold)
    else $error("stg_strm_req: port %0d background request taken with rewinds pending", p);

    old_request_in_event_word :
    assert property (@(posedge clk) disable iff (!rst_n) tt_take[p] && tt_req_old[p] |-> step_valid)
    else $error("stg_strm_req: port %0d tt request of an old epoch taken after the step", p);

    current_after_old :
    assert property (@(posedge clk) disable iff (!rst_n)
      tt_take[p] && !tt_req_old[p] |-> !old_tt[p])
    else $error("stg_strm_req: port %0d current tt request taken while old ones are held", p);

    calendar_request_plain :
    assert property (@(posedge clk) disable iff (!rst_n)
      tt_req_valid[p] && !tt_req[p].replay |-> tt_req[p].rp == '0)
    else $error("stg_strm_req: port %0d calendar request with replay attributes", p);

    be_request_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
      be_req_valid[p] && !be_req_ready[p] |=> be_req_valid[p] && $stable(
        be_req[p]
    ))
    else $error("stg_strm_req: port %0d be request changed before it was taken", p);
`endif
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      work_credit <= WORK_CREDIT_W'(WORK_DEPTH);
    end else begin
      work_credit <= work_credit - WORK_CREDIT_W'(grant) + WORK_CREDIT_W'(r4_valid && r4_drop) +
                     WORK_CREDIT_W'(work_valid && work_ready);
    end
  end

  // Time-triggered requests before the change time, from the take on, with the wide compares
  // registered. A background request decided before the change time is counted before the
  // commit check sees the time reach it, so it needs no term here.
  logic             [2*CFG.ports-1:0] held_valid;
  strm_time_split_t [2*CFG.ports-1:0] held_split;
  logic             [2*CFG.ports-1:0] held_below;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_valid <= '0;
      held_split <= '0;
    end else begin
      for (int p = 0; p < CFG.ports; p++) begin
        held_valid[2*p]   <= request_valid[p];
        held_split[2*p]   <= time_split(request_sched[p], commit_time);
        held_valid[2*p+1] <= job_valid[p];
        held_split[2*p+1] <= time_split(job_sched[p], commit_time);
      end
    end
  end

  always_comb begin
    for (int i = 0; i < 2 * CFG.ports; i++) begin
      held_below[i] = !time_reached(held_split[i]);
    end
  end

  assign pre_change_busy = |(held_valid & held_below);

`ifndef SYNTHESIS
  one_request_a_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({tt_req_ready, be_req_ready}))
  else $error("stg_strm_req: more than one request taken in a cycle");

  work_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) r4_pass |-> work_in_ready)
  else $error("stg_strm_req: work queue overflow");

  work_credit_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    32'(work_credit) + 32'(work_count) <= WORK_DEPTH)
  else $error("stg_strm_req: work credit %0d and count %0d above depth", work_credit, work_count);

  one_copy_written :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(desc_we))
  else $error("stg_strm_req: both descriptor copies written at once");

  both_copies_for_background :
  assert property (@(posedge clk) disable iff (!rst_n)
    r2_valid && r2.leaving |-> r2.take.be && !r2.after_change && (&desc_en))
  else $error("stg_strm_req: both copies read for a request that does not need them");

  both_copies_after_change :
  assert property (@(posedge clk) disable iff (!rst_n)
    r2_valid && r2.arriving |-> r2.take.be && r2.after_change && (&desc_en))
  else $error("stg_strm_req: both copies not read for a background request after the change");

  replay_reads_no_descriptor :
  assert property (@(posedge clk) disable iff (!rst_n) r2_valid && r2.take.replay |-> desc_en == '0)
  else $error("stg_strm_req: descriptor read for a replay request");

  replay_never_dropped :
  assert property (@(posedge clk) disable iff (!rst_n)
    r4_valid && r4_work.replay |-> !r4_drop && !r4_work.be)
  else $error("stg_strm_req: replay request of port %0d dropped", r4_work.port);

  host_access_served :
  assert property (@(posedge clk) disable iff (!rst_n)
    desc_host_valid |-> ##[0:HOST_WAIT + 4] desc_host_grant)
  else $error("stg_strm_req: host descriptor access starved");
`endif

endmodule
