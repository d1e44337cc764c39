module tb;
  import stg_pkg::*;
  import stg_regmap_pkg::*;
  import stg_strm_pkg::*;
  import stg_dv_pkg::time_plus;
  import stg_dv_pkg::time_minus;
  import stg_dv_pkg::time_before;
  import stg_dv_pkg::time_at_or_after;

  localparam stg_cfg_t CFG = STG_CFG_FULL;
  localparam int unsigned PORTS = CFG.ports;
  localparam int unsigned WATCHDOG_CYCLES = 400_000;
  localparam int unsigned USED_STREAMS = 96;
  localparam int unsigned USED_TEMPLATES = 8;
  localparam int unsigned TT_JOB_DEPTH = 6;
  localparam int unsigned BE_JOB_DEPTH = BE_POOL_JOBS;
  // jobs a lane holds before it releases their template
  localparam int unsigned LANE_JOBS = 5;
  localparam int unsigned RATE_WINDOW = 1000;
  localparam int unsigned DISABLED_BASE = 80;
  localparam int unsigned LANE_STREAM = 64;

  // streams of the step tests, three a port, outside the ones used elsewhere
  localparam int unsigned STEP_STREAM_BASE = 128;
  localparam int unsigned STEP_STREAMS = 3;
  localparam int unsigned SOLO_STREAM = STEP_STREAM_BASE + 4 * STEP_STREAMS + 3;
  localparam int unsigned HOLD_STREAM = SOLO_STREAM + 1;
  localparam int unsigned MOVE_STREAM = HOLD_STREAM + 1;
  localparam int unsigned LEAVE_TT_STREAM = MOVE_STREAM + 1;
  // streams of the launch mark checks, one a case
  localparam int unsigned MARK_STREAM = LEAVE_TT_STREAM + 1;
  localparam int unsigned MARK_CASES = 6;
  // streams whose starts only load the mark memory
  localparam int unsigned FILLER_STREAM = MARK_STREAM + MARK_CASES;
  // fewest cycles between frame starts of one port, a 64-byte frame with its gap
  localparam int unsigned START_SPACING = 10;

  // a rewind's row is written in the third cycle after the rewind is taken
  localparam int unsigned REWIND_WRITE_CYCLES = 3;

  logic clk;
  logic rst_n;
  stg_reg_req_t reg_req;
  stg_reg_rsp_t reg_rsp;
  stg_time_t tl;
  logic [NS_W-1:0] tl_inc;
  stg_step_t step;
  stg_commit_t strm_commit;
  logic strm_commit_done;
  logic strm_pending;
  logic [PORTS-1:0] step_busy;
  logic [PORTS-1:0] tt_req_valid;
  stg_tt_req_t [PORTS-1:0] tt_req;
  logic [PORTS-1:0] tt_req_ready;
  logic [PORTS-1:0] be_req_valid;
  stg_be_req_t [PORTS-1:0] be_req;
  logic [PORTS-1:0] be_req_ready;
  logic [PORTS-1:0] be_done_valid;
  stg_be_done_t [PORTS-1:0] be_done;
  logic [PORTS-1:0] tt_job_valid;
  stg_job_t [PORTS-1:0] tt_job;
  logic [PORTS-1:0] tt_job_ready;
  logic [PORTS-1:0] be_job_valid;
  stg_job_t [PORTS-1:0] be_job;
  logic [PORTS-1:0] be_job_ready;
  logic [PORTS-1:0][CFG.be_slots-1:0] be_admit;
  logic [PORTS-1:0] be_take_valid;
  stg_be_take_t [PORTS-1:0] be_take;
  stg_next_t [PORTS-1:0] strm_next;
  stg_next_t [PORTS-1:0] stage_next;
  stg_next_t [PORTS-1:0] lane_next;
  stg_next_t [PORTS-1:0] cal_next;
  logic [CFG.templates-1:0] tmpl_version;
  logic [CFG.templates-1:0] tmpl_busy;
  logic [PORTS-1:0] tmpl_release_valid;
  logic [PORTS-1:0][TMPL_W-1:0] tmpl_release_index;
  logic [PORTS-1:0] tmpl_release_copy;
  logic [PORTS-1:0] drop_evt;
  logic [PORTS-1:0] rewind_valid;
  stg_flush_evt_t [PORTS-1:0] rewind;
  logic [PORTS-1:0] rewind_ready;
  logic [PORTS-1:0] tt_rewinds_queued;
  logic [PORTS-1:0] strm_old_tt;
  logic [PORTS-1:0] launch_evt_valid;
  stg_launch_evt_t [PORTS-1:0] launch_evt;

  initial begin
    clk = 1'b0;
    forever #1.28 clk = ~clk;
  end

  stg_strm #(
    .CFG(CFG),
    .TT_JOB_DEPTH(TT_JOB_DEPTH),
    .BE_JOB_DEPTH(BE_JOB_DEPTH)
  ) u_dut (
    .clk(clk),
    .rst_n(rst_n),
    .reg_req(reg_req),
    .reg_rsp(reg_rsp),
    .tl(tl),
    .step(step),
    .strm_commit(strm_commit),
    .strm_commit_done(strm_commit_done),
    .strm_pending(strm_pending),
    .tt_req_valid(tt_req_valid),
    .tt_req(tt_req),
    .tt_req_ready(tt_req_ready),
    .be_req_valid(be_req_valid),
    .be_req(be_req),
    .be_req_ready(be_req_ready),
    .be_done_valid(be_done_valid),
    .be_done(be_done),
    .tt_job_valid(tt_job_valid),
    .tt_job(tt_job),
    .tt_job_ready(tt_job_ready),
    .be_job_valid(be_job_valid),
    .be_job(be_job),
    .be_job_ready(be_job_ready),
    .strm_next(strm_next),
    .be_admit(be_admit),
    .be_take_valid(be_take_valid),
    .be_take(be_take),
    .stage_next(stage_next),
    .lane_next(lane_next),
    .cal_next(cal_next),
    .tmpl_version(tmpl_version),
    .tmpl_busy(tmpl_busy),
    .tmpl_release_valid(tmpl_release_valid),
    .tmpl_release_index(tmpl_release_index),
    .tmpl_release_copy(tmpl_release_copy),
    .drop_evt(drop_evt),
    .rewind_valid(rewind_valid),
    .rewind(rewind),
    .rewind_ready(rewind_ready),
    .tt_rewinds_queued(tt_rewinds_queued),
    .launch_evt_valid(launch_evt_valid),
    .launch_evt(launch_evt),
    .strm_old_tt(strm_old_tt),
    .step_busy(step_busy)
  );

  int errors;
  longint unsigned cycle;

  // jump-ahead checked on its own over the full offset range
  logic jump_in_valid;
  logic [1:0] jump_order;
  logic [PRBS_W-1:0] jump_offset;
  logic jump_out_valid;
  logic [PRBS_W-1:0] jump_state;

  stg_strm_jump u_jump_check (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(jump_in_valid),
    .order(jump_order),
    .offset(jump_offset),
    .out_valid(jump_out_valid),
    .state(jump_state)
  );

  task automatic fail(string text);
    errors++;
    if (errors <= 20) begin
      $error("%s", text);
    end
  endtask

  // reference model state, written from the stream rules
  strm_desc_t m_desc[CFG.streams][2];
  bit m_version[CFG.streams];
  bit m_mark[CFG.streams];
  bit m_fresh[CFG.streams][2];
  bit m_prbs_initial[CFG.streams];
  int m_prbs_order[CFG.streams];
  bit m_build_valid[CFG.streams];
  bit m_seq_valid[CFG.streams];
  stg_seq_state_t m_seq[CFG.streams];
  bit [1:0] m_restart_back[CFG.streams];
  logic [31:0] m_len_state[CFG.streams];
  logic [31:0] m_mod_state[CFG.streams][MODS];
  logic [PRBS_W-1:0] m_prbs[CFG.streams];
  bit m_tmpl_version[CFG.templates];
  bit m_tmpl_mark[CFG.templates];
  strm_moddef_t m_moddef[CFG.templates][2][MODS];
  logic [31:0] m_list[CFG.templates][2][MODS][LIST_LEN];
  bit m_active;
  stg_time_t m_change;

  stg_job_t exp_tt[PORTS][$];
  bit exp_tt_loose[PORTS][$];
  stg_job_t exp_be[PORTS][$];
  stg_be_done_t exp_done[PORTS][$];
  int exp_drops[PORTS];
  int got_drops[PORTS];
  int tt_jobs_seen[PORTS];
  int be_jobs_seen[PORTS];
  int taken_total;
  int taken_port[PORTS];
  int jobs_total;
  int replay_jobs_seen;
  int replay_old_jobs_seen;
  int replay_rewinds_taken;

  // cover points
  int cover_state_bypass;
  int cover_prbs_bypass;
  int cover_seed;
  int cover_inject[8];
  int cover_op[8];
  int cover_long;
  int cover_prbs[4];
  int cover_len_mode[4];
  int cover_new_copy;
  int cover_leaving_drop;
  int cover_done_held;
  int cover_overtake_drop;

  // time step: the epoch in force, tt items held per port, and the flushed frames' rows
  logic [EPOCH_W-1:0] m_epoch;
  bit m_loose;
  bit check_old;
  stg_tt_req_t held_items[PORTS][$];
  stg_flush_evt_t rewind_queue[PORTS][$];
  int rewind_percent[PORTS];
  bit rewind_after_done[PORTS];
  stg_seq_state_t history[int][$];
  int cover_job_behind_rewind;
  int cover_rewind_behind_job;
  int cover_rewind_written;
  int cover_work_hold;
  int cover_old_next;
  int cover_request_hold;

  // cycles of the latest rewind taken, old tt job read by a lane and request taken per port
  longint last_rewind_take;
  longint last_old_job;
  longint tt_take_cycle[PORTS];
  longint be_take_cycle[PORTS];
  bit rewinds_open;

  // Rewinds of stream frames, as the rewind of a replay frame holds nothing. Only those of
  // time-triggered frames hold requests and work.
  logic [PORTS-1:0] stream_rewinds;
  logic [PORTS-1:0] tt_rewinds;
  logic [PORTS-1:0] be_rewinds;
  logic [PORTS-1:0] step_offers;

  for (genvar p = 0; p < PORTS; p++) begin : g_stream_rewinds
    assign stream_rewinds[p] = rewind_valid[p] && !rewind[p].replay;
    assign tt_rewinds[p] = stream_rewinds[p] && !rewind[p].be;
    assign be_rewinds[p] = stream_rewinds[p] && rewind[p].be;
    assign step_offers[p] = rewind_valid[p] && !rewind[p].be;
  end

  // A background flush holds its port's requests in the engine until its rewinds are taken.
  bit be_flush_hold[PORTS];
  longint last_step_offer;
  int cover_be_rewind_busy;
  int cover_be_rewind_gap;
  int cover_be_rewind_applied;
  int flush_tt_taken;
  int cover_hold_behind_be;
  int cover_be_rewind_contended;
  bit work_open_now;
  bit work_open_last;
  bit tt_offer_last;

  // jobs of two streams kept for the directed injection checks
  bit watching;
  int watch_stream[2];
  stg_job_t watched[2][$];

  // Frame starts sent to the unit, one a port at most every START_SPACING cycles. The model's
  // launch mark is the highest number carried by a started frame of the stream.
  stg_launch_evt_t start_queue[PORTS][$];
  int start_wait[PORTS];
  bit m_start_known[CFG.streams];
  logic [SEQ_W-1:0] m_start_mark[CFG.streams];
  int starts_sent;
  int starts_together;

  // A backward step across the change time, placed in one chosen word near the completion of a
  // stream commit. Word w is the cycle after the edge that drives tl for it, as the unit sees it.
  localparam int unsigned MEET_STREAM = FILLER_STREAM + PORTS;
  localparam int unsigned MEET_TEMPLATE = 12;
  localparam int unsigned MEET_PORT = 1;
  localparam int unsigned MEET_BACK_NS = 10_000;
  // conditions checked two words behind, and a word each for the compare and the done register
  localparam int unsigned MEET_LATENCY_MAX = 4;
  longint anchor_word;
  stg_time_t anchor_tl;
  bit meet_armed;
  longint meet_step_word;
  bit meet_watch;
  longint meet_from_word;
  longint meet_reach_word;
  stg_time_t meet_change;
  int meet_done_count;
  longint meet_done_word;
  int meet_latency;
  bit meet_strict;
  int cover_meet_window;

  // a above b modulo 2^32
  function automatic bit seq_above(logic [SEQ_W-1:0] a, logic [SEQ_W-1:0] b);
    logic [SEQ_W-1:0] distance;
    distance = a - b;
    return (distance != '0) && !distance[SEQ_W-1];
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      launch_evt_valid <= '0;
      launch_evt <= '0;
      start_wait <= '{default: 0};
      for (int s = 0; s < CFG.streams; s++) m_start_known[s] = 1'b0;
    end else begin
      int count;
      count = 0;
      for (int p = 0; p < PORTS; p++) begin
        launch_evt_valid[p] <= 1'b0;
        if (start_wait[p] > 0) begin
          start_wait[p] <= start_wait[p] - 1;
        end else if (start_queue[p].size() > 0) begin
          stg_launch_evt_t e;
          int s;
          e = start_queue[p].pop_front();
          s = int'(e.stream);
          launch_evt_valid[p] <= 1'b1;
          launch_evt[p] <= e;
          start_wait[p] <= START_SPACING - 1;
          if (!e.replay) begin
            if (!m_start_known[s] || seq_above(e.seq, m_start_mark[s])) begin
              m_start_mark[s] = e.seq;
            end
            m_start_known[s] = 1'b1;
          end
          starts_sent++;
          count++;
        end
      end
      if (count == PORTS) starts_together++;
    end
  end

  // a frame start of a job as the egress reports it
  task automatic start_job(int p, stg_job_t job);
    stg_launch_evt_t e;
    e = '0;
    e.port = PORT_W'(p);
    e.stream = job.stream;
    e.len = job.len;
    e.be = job.be;
    e.seq = job.seq;
    e.launch = job.sched;
    start_queue[p].push_back(e);
  endtask

  task automatic wait_starts();
    bit busy;
    do begin
      @(posedge clk);
      busy = 1'b0;
      for (int p = 0; p < PORTS; p++) busy |= (start_queue[p].size() > 0) || launch_evt_valid[p];
    end while (busy);
    repeat (2) @(posedge clk);
  endtask

  // The sequences of the given ports run while their rewinds come with gaps, as the stage's do,
  // and end once every rewind has been offered.
  task automatic rewinds_in_sequence(logic [PORTS-1:0] ports);
    step_busy <= step_busy | ports;
    for (int p = 0; p < PORTS; p++) begin
      if (ports[p]) rewind_percent[p] = 30 + $urandom_range(70);
    end
    for (int p = 0; p < PORTS; p++) begin
      while (ports[p] && rewind_queue[p].size() > 0) @(posedge clk);
    end
    @(posedge clk);
    step_busy <= step_busy & ~ports;
  endtask

  // Row a stream goes on from after a step flushed the given frames. A frame whose number is at
  // or below the launch mark is a gap, and the others rewind to the oldest of them.
  function automatic stg_seq_state_t rewound_row(int s, stg_job_t flushed[$]);
    stg_seq_state_t row;
    row = m_seq[s];
    foreach (flushed[i]) begin
      if (m_start_known[s] && !seq_above(flushed[i].seq, m_start_mark[s])) continue;
      if (seq_above(row.seq, flushed[i].seq_state.seq)) begin
        row = flushed[i].seq_state;
        row.restart = m_seq[s].restart;
      end
    end
    return row;
  endfunction

  function automatic int prbs_order(logic [2:0] mode);
    case (mode)
      3'd0: return 7;
      3'd1: return 15;
      3'd2: return 23;
      default: return 31;
    endcase
  endfunction

  function automatic int prbs_tap(logic [2:0] mode);
    case (mode)
      3'd0: return 6;
      3'd1: return 14;
      3'd2: return 18;
      default: return 28;
    endcase
  endfunction

  // bit-serial register, one step per payload bit
  function automatic logic [PRBS_W-1:0] prbs_run(logic [PRBS_W-1:0] state, int n, int m, int steps);
    logic [31:0] s;
    logic bit_new;
    s = 32'(state);
    for (int i = 0; i < steps; i++) begin
      bit_new = s[n-1] ^ s[m-1];
      s = ((s << 1) | 32'(bit_new)) & ((32'd1 << n) - 1);
    end
    return PRBS_W'(s);
  endfunction

  function automatic logic [31:0] draw(logic [31:0] x, logic [31:0] low, logic [31:0] high);
    logic [63:0] range;
    logic [63:0] product;
    range = (high >= low) ? 64'(high) - 64'(low) + 1 : 64'd1;
    product = 64'(x) * range;
    return low + product[63:32];
  endfunction

  // register matrices built from the step rule, rows as in new[i] = ^(row[i] & old)
  typedef logic [PRBS_W-1:0] matrix_t[PRBS_W];

  function automatic logic [PRBS_W-1:0] mat_apply(matrix_t a, logic [PRBS_W-1:0] v);
    logic [PRBS_W-1:0] r;
    for (int i = 0; i < PRBS_W; i++) r[i] = ^(a[i] & v);
    return r;
  endfunction

  function automatic matrix_t mat_mul(matrix_t a, matrix_t b);
    matrix_t r;
    for (int i = 0; i < PRBS_W; i++) begin
      r[i] = '0;
      for (int j = 0; j < PRBS_W; j++) begin
        if (a[i][j]) r[i] ^= b[j];
      end
    end
    return r;
  endfunction

  function automatic logic [PRBS_W-1:0] prbs_jump(int n, int m, logic [PRBS_W-1:0] offset);
    matrix_t base;
    matrix_t result;
    for (int i = 0; i < PRBS_W; i++) begin
      base[i] = '0;
      result[i] = (i < n) ? PRBS_W'(1) << i : '0;
    end
    base[0] = (PRBS_W'(1) << (n - 1)) | (PRBS_W'(1) << (m - 1));
    for (int i = 1; i < n; i++) base[i] = PRBS_W'(1) << (i - 1);
    for (int b = 0; b < PRBS_W; b++) begin
      if (offset[b]) result = mat_mul(base, result);
      base = mat_mul(base, base);
    end
    return mat_apply(result, PRBS_W'((64'd1 << n) - 1));
  endfunction

  task automatic jump_checks(int count);
    logic [PRBS_W-1:0] want[$];
    int checked;
    checked = 0;
    for (int i = 0; i < count + 20; i++) begin
      @(posedge clk);
      if (jump_out_valid) begin
        if (want.size() == 0) begin
          fail("jump check: result with no input");
        end else if (jump_state !== want[0]) begin
          fail($sformatf("jump check: state %h, want %h", jump_state, want[0]));
          void'(want.pop_front());
        end else begin
          void'(want.pop_front());
          checked++;
        end
      end
      if (i < count) begin
        int o;
        int n;
        logic [PRBS_W-1:0] offset;
        o = $urandom_range(3);
        n = prbs_order(3'(o));
        offset = {$urandom()} & PRBS_W'((64'd1 << n) - 1);
        if (i % 7 == 0) offset = PRBS_W'((64'd1 << n) - 1 - $urandom_range(2));
        if (i % 11 == 0) offset = PRBS_W'($urandom_range(3));
        jump_in_valid <= 1'b1;
        jump_order <= 2'(o);
        jump_offset <= offset;
        want.push_back(prbs_jump(n, prbs_tap(3'(o)), offset));
      end else begin
        jump_in_valid <= 1'b0;
      end
    end
    if (checked != count) begin
      fail($sformatf("jump check: %0d of %0d results", checked, count));
    end
  endtask

  // offset arithmetic against plain remainders
  task automatic offset_checks(int count);
    for (int i = 0; i < count; i++) begin
      int n;
      longint unsigned period;
      logic [PRBS_W-1:0] a;
      logic [PRBS_W-1:0] b;
      logic [PRBS_W-1:0] r;
      logic [STEPS_W-1:0] steps;
      logic [1:0] o;
      o = 2'(i % 4);
      n = prbs_order(3'(o));
      period = (64'd1 << n) - 1;
      a = PRBS_W'(longint'({$urandom()}) % (period + 1));
      b = PRBS_W'(longint'({$urandom()}) % (period + 1));
      if (i % 5 == 0) a = PRBS_W'(period - $urandom_range(1));
      if (i % 3 == 0) b = PRBS_W'(period - $urandom_range(3));
      steps = STEPS_W'($urandom());
      r = add_mod(a, b, o);
      if (longint'(r) > period ||
          longint'(r) % period != (longint'(a) + longint'(b)) % period) begin
        fail($sformatf("add_mod order %0d: %0d + %0d gave %0d", n, a, b, r));
      end
      r = steps_mod(steps, o);
      if (longint'(r) > period || longint'(r) % period != longint'(steps) % period) begin
        fail($sformatf("steps_mod order %0d: %0d gave %0d", n, steps, r));
      end
    end
  endtask

  // xorshift32 as the random source is defined: shift left 13, right 17, left 5
  function automatic logic [31:0] model_xorshift(logic [31:0] x);
    logic [31:0] y;
    y = x;
    y ^= y << 13;
    y ^= y >> 17;
    y ^= y << 5;
    return y;
  endfunction

  // register words from the register map
  function automatic logic [31:0] desc_word(strm_desc_t d, int offset);
    logic [31:0] w;
    w = '0;
    case (offset)
      D_CTRL: begin
        w[D_CTRL_EN] = d.en;
        w[D_CTRL_BE] = d.be;
        w[D_CTRL_PORT_LSB+:2] = d.port;
        w[D_CTRL_TS] = d.ts;
        w[D_CTRL_TMPL_LSB+:9] = d.tmpl;
      end
      D_LEN_MODE: w[1:0] = d.len_mode;
      D_LEN_MIN: w = 32'(d.len_min);
      D_LEN_MAX: w = 32'(d.len_max);
      D_PAY_MODE: w[2:0] = d.pay_mode;
      D_PAY_WORD: w = d.pay_word;
      D_START_SEC_HI: w[15:0] = d.start.sec[47:32];
      D_START_SEC_LO: w = d.start.sec[31:0];
      D_START_NS: w = d.start.ns;
      D_STOP_SEC_HI: w[15:0] = d.stop.sec[47:32];
      D_STOP_SEC_LO: w = d.stop.sec[31:0];
      D_STOP_NS: w = d.stop.ns;
      D_INJ_CTRL: w[2:0] = d.inj_kind;
      D_INJ_N: w[15:0] = d.inj_n;
      D_INJ_COUNT: w[15:0] = d.inj_count;
      default: w = '0;
    endcase
    return w;
  endfunction

  function automatic logic [31:0] moddef_word(strm_moddef_t f, int offset);
    case (offset)
      F_OP: return {20'd0, f.last, 5'd0, f.op};
      F_STEP: return f.step;
      F_MIN: return f.min;
      default: return f.max;
    endcase
  endfunction

  // a copy that the pending commit takes out of use
  function automatic bit replaced_copy(logic [TMPL_W-1:0] tmpl, bit copy);
    return m_tmpl_mark[tmpl] && (copy == m_tmpl_version[tmpl]);
  endfunction

  // A time-triggered frame below the change time waits to start on the port: the first present
  // of the staged frame, the lane's job, the jobs and requests taken here and the calendar's next
  // request is below the change time.
  function automatic bit tt_waiting(int port);
    stg_next_t first;
    first = cal_next[port];
    if (exp_tt[port].size() > 0) first = '{valid: 1'b1, sched: exp_tt[port][0].sched};
    if (lane_next[port].valid) first = lane_next[port];
    if (stage_next[port].valid) first = stage_next[port];
    return first.valid && time_before(first.sched, m_change);
  endfunction

  function automatic bit is_prbs(logic [2:0] mode);
    return mode <= 3'd3;
  endfunction

  // expected outcome of a request, in the order its source handed it over
  task automatic model_take(int port, bit be, logic [STREAM_W-1:0] stream, stg_time_t sched,
                            logic [EPOCH_W-1:0] epoch, logic [SLOT_W-1:0] slot);
    int s;
    bit after;
    bit copy;
    bit restart;
    bit seed;
    bit drop;
    strm_desc_t d;
    stg_time_t ref_time;
    stg_job_t job;
    stg_be_done_t done;
    stg_seq_state_t row;
    stg_seq_state_t start_row;
    logic [1:0] kept;
    bit inj_restart;
    bit inject;
    logic [15:0] phase_next;
    bit hit;
    int length;
    int t;
    bit tcopy;

    s = int'(stream);
    ref_time = be ? tl : sched;
    after = m_active && time_at_or_after(ref_time, m_change);
    copy = m_version[s] ^ (m_mark[s] && after);
    d = m_desc[s][copy];
    taken_total++;
    taken_port[port]++;

    drop = !d.en || (int'(d.port) != port) || (d.be != be) || time_before(ref_time, d.start) ||
      ((d.stop != '0) && time_at_or_after(ref_time, d.stop));

    // in the lookahead before the change time, a background stream that the new copy moves off
    // this port's background class is dropped
    if (be && m_active && m_mark[s] && !after &&
        time_at_or_after(time_plus(tl, NS_W'(CFG.lookahead_ns)), m_change)) begin
      strm_desc_t d_new;
      d_new = m_desc[s][!m_version[s]];
      if (d_new.en && (!d_new.be || int'(d_new.port) != port)) begin
        drop = 1'b1;
        cover_leaving_drop++;
      end
    end

    // from the change time on, a background request of a stream whose old copy is time-triggered
    // is dropped while that copy's port still has a frame below the change time waiting to start
    if (be && m_active && m_mark[s] && after) begin
      strm_desc_t d_old;
      d_old = m_desc[s][m_version[s]];
      if (d_old.en && !d_old.be && tt_waiting(int'(d_old.port))) begin
        drop = 1'b1;
        cover_overtake_drop++;
      end
    end
    if (drop) begin
      exp_drops[port]++;
      if (be) begin
        done = '0;
        done.slot = slot;
        done.dropped = 1'b1;
        exp_done[port].push_back(done);
      end
      return;
    end

    t = int'(d.tmpl);
    tcopy = m_tmpl_version[t] ^ (m_tmpl_mark[t] && after);

    // the first job built from a committed copy restarts, whichever commit is pending by then
    restart = m_fresh[s][copy];
    seed = !m_build_valid[s] || restart;
    cover_seed += int'(seed);
    cover_new_copy += int'(m_mark[s] && after);
    cover_len_mode[d.len_mode]++;
    if (is_prbs(d.pay_mode)) cover_prbs[d.pay_mode[1:0]]++;
    m_build_valid[s] = 1'b1;
    m_fresh[s][copy] = 1'b0;

    // Sequence and injection. A job that may be built among rewinds carries a row that depends on
    // their order, so its row is taken from the unit and the model row is set once they end. A job
    // that restarts the counters counts from zero and reports the counters it found, so that a
    // rewind to its row gives them back to the other copy.
    row = m_seq_valid[s] ? m_seq[s] : '0;
    kept = row.restart;
    kept[copy] = 1'b0;
    inj_restart = restart || row.restart[copy] || m_restart_back[s][copy];
    m_restart_back[s][copy] = 1'b0;
    row.restart = '0;
    row.restart[copy] = inj_restart;
    start_row = row;
    if (inj_restart) begin
      row.inj_phase = 16'd0;
      row.inj_done = 16'd0;
    end
    if (!be && m_loose) begin
      row = m_seq[s];
    end else begin
      m_seq_valid[s] = 1'b1;
      if (!be) history[s].push_back(start_row);
    end
    job = '0;
    job.seq_state = start_row;
    phase_next = row.inj_phase + 1'b1;
    hit = phase_next >= d.inj_n;
    inject = hit && (d.inj_kind >= 3'd1) && (d.inj_kind <= 3'd4) &&
             ((d.inj_count == 0) || (row.inj_done < d.inj_count));
    if (!(!be && m_loose)) begin
      m_seq[s].restart = kept;
      m_seq[s].inj_phase = hit ? 16'd0 : phase_next;
      m_seq[s].inj_done = row.inj_done + 16'((inject && row.inj_done != 16'hFFFF) ? 1 : 0);
      m_seq[s].seq = row.seq + ((inject && d.inj_kind == INJ_SKIP_SEQ) ? 2 : 1);
    end
    if (inject && d.inj_kind == INJ_SKIP_SEQ) begin
      job.seq = row.seq + 1;
    end else begin
      job.seq = row.seq;
    end
    job.bad_fcs = inject && (d.inj_kind == INJ_BAD_FCS);
    if (inject) cover_inject[d.inj_kind]++;

    // length
    case (d.len_mode)
      2'd1: begin
        logic [31:0] l;
        l = m_len_state[s];
        if (seed || l < 32'(d.len_min) || l > 32'(d.len_max)) begin
          l = 32'(d.len_min);
        end
        length = int'(l);
        m_len_state[s] = (l >= 32'(d.len_max)) ? 32'(d.len_min) : l + 1;
      end
      2'd2: begin
        logic [31:0] x;
        x = seed ? (RAND_SEED ^ 32'({stream, 4'd8})) : m_len_state[s];
        x = model_xorshift(x);
        m_len_state[s] = x;
        length = int'(draw(x, 32'(d.len_min), 32'(d.len_max)));
      end
      default: begin
        length = int'(d.len_min);
        if (seed) begin
          m_len_state[s] = 32'(d.len_min);
        end
      end
    endcase
    if (length > 2000) cover_long++;
    if (inject && d.inj_kind == INJ_RUNT) begin
      length = LEN_RUNT;
    end else if (inject && d.inj_kind == INJ_OVERSIZE) begin
      length = LEN_OVERSIZE;
    end

    // field modifiers
    for (int k = 0; k < MODS; k++) begin
      strm_moddef_t f;
      logic [31:0] v;
      logic [32:0] wide;
      f = m_moddef[t][tcopy][k];
      cover_op[f.op]++;
      v = m_mod_state[s][k];
      case (f.op)
        MOD_INC: begin
          if (seed || v < f.min || v > f.max) v = f.min;
          job.field[k] = v;
          wide = 33'(v) + 33'(f.step);
          m_mod_state[s][k] = (wide[32] || wide[31:0] > f.max) ? f.min : wide[31:0];
        end
        MOD_DEC: begin
          if (seed || v < f.min || v > f.max) v = f.max;
          job.field[k] = v;
          wide = 33'(v) - 33'(f.step);
          m_mod_state[s][k] = (wide[32] || wide[31:0] < f.min) ? f.max : wide[31:0];
        end
        MOD_RAND: begin
          v = model_xorshift((seed || v == 0) ? (RAND_SEED ^ 32'({stream, 4'(k)})) : v);
          m_mod_state[s][k] = v;
          job.field[k] = draw(v, f.min, f.max);
        end
        MOD_LIST: begin
          if (seed || v > 32'(f.last)) v = 0;
          job.field[k] = m_list[t][tcopy][k][v[3:0]];
          m_mod_state[s][k] = (v >= 32'(f.last)) ? 32'd0 : v + 1;
        end
        default: begin
          job.field[k] = 0;
          if (seed) m_mod_state[s][k] = 0;
        end
      endcase
    end

    // Payload register, saved after the frame's payload bits. A seed restarts it in any mode, and
    // a register saved by a frame of another order restarts too.
    if (is_prbs(d.pay_mode)) begin
      int n;
      n = prbs_order(d.pay_mode);
      if (seed || m_prbs_initial[s] || m_prbs_order[s] != n) begin
        m_prbs[s] = PRBS_W'((32'd1 << n) - 1);
      end
      m_prbs_initial[s] = 1'b0;
      m_prbs_order[s] = n;
      job.prbs = m_prbs[s];
      m_prbs[s] = prbs_run(m_prbs[s], n, prbs_tap(d.pay_mode), 8 * (length - 4));
    end else begin
      if (seed) m_prbs_initial[s] = 1'b1;
      job.prbs = '0;
    end

    job.stream = stream;
    job.be = be;
    job.sched = sched;
    job.epoch = be ? '0 : epoch;
    job.tmpl = d.tmpl;
    job.tmpl_copy = tcopy;
    job.len = LEN_W'(length);
    job.pay_mode = stg_pay_mode_e'(d.pay_mode);
    job.pay_word = d.pay_word;
    job.ts_flag = d.ts;
    job.slot = be ? slot : '0;
    if (be) begin
      exp_be[port].push_back(job);
      done.slot = slot;
      done.len = LEN_W'(length);
      done.dropped = 1'b0;
      exp_done[port].push_back(done);
    end else begin
      exp_tt[port].push_back(job);
      exp_tt_loose[port].push_back(m_loose);
    end
  endtask

  // A replay request becomes a job with the request's own attributes and touches no stream,
  // descriptor or template.
  task automatic model_replay_take(int port, stg_tt_req_t r);
    stg_job_t job;
    taken_total++;
    taken_port[port]++;
    job = '0;
    job.sched = r.sched;
    job.epoch = r.epoch;
    job.len = r.rp.len;
    job.seq = r.rp.tag;
    job.bad_fcs = r.rp.bad_fcs;
    job.ts_flag = r.rp.ts_flag;
    job.replay = 1'b1;
    job.sig_en = r.rp.sig_en;
    job.sig_off = r.rp.sig_off;
    exp_tt[port].push_back(job);
    exp_tt_loose[port].push_back(m_loose);
  endtask

  // Background pool model. The first pool_jobs entries of exp_be are the jobs made and not yet
  // taken, oldest first. With no job offered, the pool offers in the next cycle the oldest job
  // whose slot is admitted and that has no older job of its slot or stream in the pool.
  int pool_jobs[PORTS];
  int be_outstanding[PORTS];
  int slot_outstanding[PORTS][CFG.be_slots];
  bit offer_seen[PORTS];
  bit offer_taken[PORTS];
  stg_job_t offer_job[PORTS];
  bit pick_due[PORTS];
  stg_job_t pick_job[PORTS];
  int admit_percent;
  logic [PORTS-1:0][CFG.be_slots-1:0] admit_mask;
  int pool_picks;
  int pool_passes;
  logic [STREAM_W+SLOT_W-1:0] take_log[PORTS][$];

  function automatic int oldest_admitted(int p);
    for (int i = 0; i < pool_jobs[p] && i < exp_be[p].size(); i++) begin
      bit blocked;
      blocked = !be_admit[p][exp_be[p][i].slot];
      for (int j = 0; j < i; j++) begin
        blocked |= (exp_be[p][j].slot == exp_be[p][i].slot) ||
                   (exp_be[p][j].stream == exp_be[p][i].stream);
      end
      if (!blocked) return i;
    end
    return -1;
  endfunction

  task automatic pool_checks(int p);
    if (be_take_valid[p] !== (be_job_valid[p] && be_job_ready[p])) begin
      fail($sformatf("port %0d: be_take_valid %0b with job valid %0b ready %0b", p,
                     be_take_valid[p], be_job_valid[p], be_job_ready[p]));
    end
    if (offer_seen[p] && !offer_taken[p]) begin
      if (!be_job_valid[p] || be_job[p] !== offer_job[p]) begin
        fail($sformatf("port %0d: offered be job changed before its take", p));
      end
    end else if (offer_seen[p]) begin
      if (be_job_valid[p]) fail($sformatf("port %0d: be job offered in the cycle after a take", p));
    end else if (pick_due[p]) begin
      if (!be_job_valid[p] || be_job[p] !== pick_job[p]) begin
        fail($sformatf(
             "port %0d: offer %0b stream %0d slot %0d, want oldest admitted stream %0d slot %0d", p,
             be_job_valid[p], be_job[p].stream, be_job[p].slot, pick_job[p].stream,
             pick_job[p].slot));
      end
    end else if (be_job_valid[p]) begin
      fail($sformatf("port %0d: be job of stream %0d offered with none admitted", p,
                     be_job[p].stream));
    end
    pick_due[p] = 1'b0;
    if (!be_job_valid[p]) begin
      int i;
      i = oldest_admitted(p);
      if (i >= 0) begin
        pick_due[p] = 1'b1;
        pick_job[p] = exp_be[p][i];
        pool_picks++;
        if (i > 0) pool_passes++;
      end
    end
    offer_seen[p] = be_job_valid[p];
    offer_taken[p] = be_job_valid[p] && be_job_ready[p];
    offer_job[p] = be_job[p];
  endtask

  task automatic pool_clear();
    for (int p = 0; p < PORTS; p++) begin
      pool_jobs[p] = 0;
      be_outstanding[p] = 0;
      slot_outstanding[p] = '{default: 0};
      offer_seen[p] = 1'b0;
      offer_taken[p] = 1'b0;
      pick_due[p] = 1'b0;
      take_log[p].delete();
    end
  endtask

  task automatic compare_job(int port, bit be, stg_job_t got);
    stg_job_t want;
    string where;
    if (be) begin
      int found;
      found = -1;
      for (int i = 0; i < exp_be[port].size() && found < 0; i++) begin
        if (exp_be[port][i].stream == got.stream) found = i;
      end
      if (found < 0) begin
        fail($sformatf("port %0d: unexpected be job for stream %0d", port, got.stream));
        return;
      end
      if (found >= pool_jobs[port]) begin
        fail($sformatf("port %0d: be job of stream %0d taken before it was made", port,
                       got.stream));
      end
      for (int i = 0; i < found; i++) begin
        if (exp_be[port][i].slot == got.slot) begin
          fail($sformatf("port %0d: be job of slot %0d passed an older job of its slot", port,
                         got.slot));
          break;
        end
      end
      want = exp_be[port][found];
      exp_be[port].delete(found);
      if (!be_take_valid[port] || be_take[port].slot !== want.slot ||
          be_take[port].len !== want.len) begin
        fail($sformatf("port %0d: take report %0b slot %0d len %0d, want slot %0d len %0d", port,
                       be_take_valid[port], be_take[port].slot, be_take[port].len, want.slot,
                       want.len));
      end
    end else begin
      if (exp_tt[port].size() == 0) begin
        fail($sformatf("port %0d: unexpected tt job for stream %0d", port, got.stream));
        return;
      end
      want = exp_tt[port].pop_front();
      if (exp_tt_loose[port].pop_front() && !want.replay) begin
        want.seq = got.seq;
        want.seq_state = got.seq_state;
        want.bad_fcs = got.bad_fcs;
      end
    end
    if (got !== want) begin
      where = $sformatf(
        "port %0d %s job stream %0d (want %0d) seq %0d (want %0d)",
        port,
        be ? "be" : "tt",
        got.stream,
        want.stream,
        got.seq,
        want.seq
      );
      if (got.len !== want.len) where = {where, $sformatf(" len %0d/%0d", got.len, want.len)};
      if (got.prbs !== want.prbs) where = {where, $sformatf(" prbs %h/%h", got.prbs, want.prbs)};
      if (got.field !== want.field)
        where = {where, $sformatf(" field %h/%h", got.field, want.field)};
      if (got.seq_state !== want.seq_state) where = {where, " seq_state"};
      if (got.tmpl_copy !== want.tmpl_copy) where = {where, " tmpl_copy"};
      if (got.bad_fcs !== want.bad_fcs) where = {where, " bad_fcs"};
      if (got.sched !== want.sched) where = {where, " sched"};
      if (got.pay_word !== want.pay_word || got.pay_mode !== want.pay_mode)
        where = {where, " payload"};
      if (got.ts_flag !== want.ts_flag || got.slot !== want.slot || got.tmpl !== want.tmpl)
        where = {where, " flags"};
      if (got.replay !== want.replay || got.sig_en !== want.sig_en || got.sig_off !== want.sig_off)
        where = {where, " replay"};
      fail(where);
    end
  endtask

  // admission, each bit drawn on its own
  always @(posedge clk) begin
    for (int p = 0; p < PORTS; p++) begin
      for (int s = 0; s < CFG.be_slots; s++) begin
        be_admit[p][s] <= admit_mask[p][s] && ($urandom_range(99) < admit_percent);
      end
    end
  end

  // request sources
  stg_tt_req_t tt_queue[PORTS][$];
  stg_be_req_t be_queue[PORTS][$];
  int valid_percent;
  int tt_ready_percent[PORTS];
  int be_ready_percent[PORTS];
  logic [TMPL_W:0] release_queue[PORTS][$];
  int release_delay[PORTS][$];

  // Valid bits are gathered over the port loop and written once. Verilator keeps only the last of
  // several nonblocking writes to bits of a vector that other processes also write.
  logic [PORTS-1:0] tt_valid_next;
  logic [PORTS-1:0] be_valid_next;
  logic [PORTS-1:0] rewind_valid_next;

  // The stage's count of time-triggered rewinds, queued or offered, seen a cycle after a push.
  // Rows held back with no chance of an offer stand for frames still staged, which the count
  // leaves out. Background rewinds ahead of them are offered in order while rewind_in_order is
  // set.
  stg_flush_evt_t offer_next[PORTS];
  bit rewind_in_order[PORTS];
  logic [PORTS-1:0] tt_queued_next;

  always @(posedge clk) begin
    if (!rst_n) begin
      tt_req_valid <= '0;
      be_req_valid <= '0;
      tt_job_ready <= '0;
      be_job_ready <= '0;
      tmpl_release_valid <= '0;
      tmpl_release_index <= '0;
      tmpl_release_copy <= '0;
      tl <= '{sec: 48'd5, ns: 32'd0};
    end else begin
      cycle++;

      // the word that ends at this edge
      anchor_word = longint'(cycle) - 1;
      anchor_tl = tl;
      if (strm_commit_done) begin
        meet_done_count++;
        meet_done_word = anchor_word;
      end
      if (meet_watch && meet_reach_word < 0 && anchor_word > meet_from_word &&
          time_at_or_after(tl, meet_change)) begin
        meet_reach_word = anchor_word;
      end

      // A placed step. Its event word carries the stepped time, and the calendars show that time
      // plus the lookahead until they restart.
      if (meet_armed && longint'(cycle) == meet_step_word) begin
        stg_time_t stepped;
        stepped = time_minus(time_plus(tl, tl_inc), MEET_BACK_NS);
        tl <= stepped;
        step <= '{valid: 1'b1, epoch: m_epoch + 1'b1};
        step_busy <= '1;
        stage_next <= '0;
        cal_next <= {PORTS{
          stg_next_t'{valid: 1'b1, sched: time_plus(stepped, CFG.lookahead_ns)}
        }};
      end else begin
        tl <= time_plus(tl, tl_inc);
      end
      if (meet_armed && longint'(cycle) == meet_step_word + 1) begin
        step <= '0;
        meet_armed = 1'b0;
      end
      if (u_dut.u_job.s1_valid && u_dut.u_job.s1_bypass && !u_dut.u_job.s1_rewind) begin
        cover_state_bypass++;
      end
      if (u_dut.u_job.u_out.s7_valid && u_dut.u_job.u_out.s9_valid &&
          u_dut.u_job.u_out.s9_stream == u_dut.u_job.u_out.s7_stream) begin
        cover_prbs_bypass++;
      end
      if (u_dut.u_job.s1_valid && u_dut.u_job.s1_bypass) begin
        if (!u_dut.u_job.s1_rewind && u_dut.u_job.s3_rewind) cover_job_behind_rewind++;
        if (u_dut.u_job.s1_rewind && !u_dut.u_job.s3_rewind) cover_rewind_behind_job++;
      end
      if (u_dut.u_job.s2_valid && u_dut.u_job.s2_rewind && u_dut.u_job.u_next.rewind_older) begin
        cover_rewind_written++;
      end
      if (u_dut.u_job.work_valid && u_dut.u_job.work_hold) begin
        cover_work_hold++;
        if (!(|tt_rewinds) && (|tt_rewinds_queued)) cover_hold_behind_be++;
      end

      // A background rewind takes only an issue slot that no work wants, one whose work was open
      // in this cycle and the one before, unless that slot was a time-triggered rewind's turn.
      work_open_now = u_dut.u_job.work_valid && !u_dut.u_job.work_hold;
      if (work_open_now && (|be_rewinds)) cover_be_rewind_contended++;
      if ((|(be_rewinds & rewind_ready)) && work_open_now && work_open_last && !tt_offer_last) begin
        fail("background rewind taken in an issue slot that work wanted");
      end
      work_open_last = work_open_now;
      tt_offer_last = |tt_rewinds;

      // Background and current tt requests of every port wait while a rewind of any port is
      // offered or not yet written, or an old tt item is held.
      rewinds_open = (|step_offers) || (|tt_rewinds_queued) || (|strm_old_tt) ||
                     (longint'(cycle) - last_rewind_take <= REWIND_WRITE_CYCLES);
      if (rewinds_open && ((|(tt_req_valid & ~tt_req_ready)) || (|(be_req_valid & ~be_req_ready))))
      begin
        cover_request_hold++;
      end
      if (|(tt_rewinds & rewind_ready)) begin
        last_rewind_take = longint'(cycle);
      end

      // Background rewinds raise no request hold, need no launch mark and are taken while the
      // mark unit records starts.
      if ((|step_offers) || (|tt_rewinds_queued)) last_step_offer = longint'(cycle);
      if (u_dut.rewind_pending &&
          longint'(cycle) - last_step_offer > REWIND_WRITE_CYCLES + 1) begin
        fail("request hold raised with only background rewinds in flight");
      end
      if ((|(be_rewinds & rewind_ready)) && u_dut.u_job.mark_busy) cover_be_rewind_busy++;
      if (u_dut.u_job.s2_valid && u_dut.u_job.s2_rewind && u_dut.u_job.s2_rewind_be) begin
        if (u_dut.u_job.u_next.rewind_gap) cover_be_rewind_gap++;
        else if (u_dut.u_job.u_next.rewind_older) cover_be_rewind_applied++;
      end
      for (int p = 0; p < PORTS; p++) begin
        if ((|be_rewinds) && !be_rewinds[p] && tt_req_valid[p] && tt_req_ready[p] &&
            tt_req[p].epoch == m_epoch && !step.valid) begin
          flush_tt_taken++;
        end
      end
      if (u_dut.tmpl_take_valid && u_dut.u_req.r4_work.replay) begin
        fail($sformatf("port %0d: replay request counted as a template job",
                       u_dut.u_req.r4_work.port));
      end

      // old tt items: flagged exactly while held, and never shown in strm_next
      for (int p = 0; p < PORTS; p++) begin
        bit old;
        old = 1'b0;
        foreach (held_items[p][i]) begin
          old |= (held_items[p][i].epoch != m_epoch) || step.valid;
        end
        if (check_old && strm_old_tt[p] !== old) begin
          fail($sformatf("port %0d: strm_old_tt %0b with %0d tt items held, old %0b", p,
                         strm_old_tt[p], held_items[p].size(), old));
        end
        if (strm_old_tt[p] && strm_next[p].valid) begin
          fail($sformatf("port %0d: strm_next valid while old tt items are held", p));
        end
        if (check_old && !old && held_items[p].size() > 0 && (strm_next[p].valid !== 1'b1 ||
            strm_next[p].sched !== held_items[p][0].sched)) begin
          fail($sformatf("port %0d: strm_next does not show the first current tt item", p));
        end
        if (check_old && old && held_items[p].size() > 0) cover_old_next++;
      end

      // Background and current tt work that reached the job stage before the hold began waits
      // there for queued rewinds, unless old tt work may be queued behind it.
      if (u_dut.u_job.take_work && (u_dut.u_job.work.be ||
          (u_dut.u_job.work.epoch == m_epoch && !step.valid)) &&
          ((|tt_rewinds) || (|tt_rewinds_queued)) && !(|strm_old_tt)) begin
        fail($sformatf("port %0d: current work taken by the job stage with rewinds queued",
                       u_dut.u_job.work.port));
      end

      // the model sees the commit in the cycle the unit does
      if (strm_commit.valid) begin
        m_active = 1'b1;
        m_change = strm_commit.change;
        for (int s = 0; s < CFG.streams; s++) begin
          m_fresh[s][!m_version[s]] |= m_mark[s];
        end
      end

      // Commit done flips the marked copies. A time-triggered job on a replaced copy is below the
      // change time and must have left the job queue, while background and lane jobs may remain.
      if (strm_commit_done) begin
        if (!m_active) begin
          fail("commit done with no commit active");
        end
        for (int p = 0; p < PORTS; p++) begin
          for (int i = 0; i < tt_queue[p].size(); i++) begin
            if (time_before(tt_queue[p][i].sched, m_change)) begin
              fail($sformatf(
                   "commit done with port %0d request at %0d.%09d queued",
                   p,
                   tt_queue[p][i].sched.sec,
                   tt_queue[p][i].sched.ns
                   ));
              break;
            end
          end
          for (int i = 0; i < exp_tt[p].size(); i++) begin
            if (replaced_copy(exp_tt[p][i].tmpl, exp_tt[p][i].tmpl_copy)) begin
              fail($sformatf("commit done with a port %0d tt job on a replaced template copy", p));
              break;
            end
          end
        end
        for (int s = 0; s < CFG.streams; s++) begin
          m_version[s] ^= m_mark[s];
          m_mark[s] = 1'b0;
        end
        for (int t = 0; t < CFG.templates; t++) begin
          m_tmpl_version[t] ^= m_tmpl_mark[t];
          m_tmpl_mark[t] = 1'b0;
        end
        m_active = 1'b0;
      end

      tt_valid_next = tt_req_valid;
      be_valid_next = be_req_valid;
      rewind_valid_next = rewind_valid;
      for (int p = 0; p < PORTS; p++) begin
        offer_next[p] = rewind[p];
        pool_checks(p);

        // the engine's count of outstanding requests, from the take to the pool take or drop
        be_outstanding[p] += int'(be_req_valid[p] && be_req_ready[p]) -
                             int'(be_job_valid[p] && be_job_ready[p]) -
                             int'(be_done_valid[p] && be_done[p].dropped);
        if (be_outstanding[p] < 0 || be_outstanding[p] > BE_JOB_DEPTH) begin
          fail($sformatf("port %0d: %0d background requests outstanding", p, be_outstanding[p]));
        end

        // the engine's own limit, two a slot from the request to the pool take or drop
        if (be_job_valid[p] && be_job_ready[p]) slot_outstanding[p][be_job[p].slot]--;
        if (be_done_valid[p] && be_done[p].dropped) slot_outstanding[p][be_done[p].slot]--;
        for (int s = 0; s < CFG.be_slots; s++) begin
          if (slot_outstanding[p][s] < 0) begin
            fail($sformatf("port %0d: slot %0d left the pool more often than requested", p, s));
          end
        end

        // requests handed over this cycle
        if (tt_req_valid[p] && tt_req_ready[p]) begin
          if (tt_req[p].epoch == m_epoch && !step.valid) begin
            if (rewinds_open) begin
              fail($sformatf("port %0d: current tt request taken with rewinds open", p));
            end
            if (tt_take_cycle[p] == 0) tt_take_cycle[p] = longint'(cycle);
          end
          if (tt_req[p].replay) begin
            model_replay_take(p, tt_req[p]);
          end else begin
            model_take(p, 1'b0, tt_req[p].stream, tt_req[p].sched, tt_req[p].epoch, '0);
          end
          void'(tt_queue[p].pop_front());
          if (check_old) held_items[p].push_back(tt_req[p]);
        end
        if (be_req_valid[p] && be_req_ready[p]) begin
          if (rewinds_open) begin
            fail($sformatf("port %0d: background request taken with rewinds open", p));
          end
          if (be_take_cycle[p] == 0) be_take_cycle[p] = longint'(cycle);
          model_take(p, 1'b1, be_req[p].stream, tl, '0, be_req[p].slot);
          void'(be_queue[p].pop_front());
        end
        if ((tt_req_valid[p] && tt_req_ready[p]) || !tt_req_valid[p]) begin
          if (tt_queue[p].size() > 0 && $urandom_range(99) < valid_percent) begin
            tt_valid_next[p] = 1'b1;
            tt_req[p] <= tt_queue[p][0];
          end else begin
            tt_valid_next[p] = 1'b0;
          end
        end
        if ((be_req_valid[p] && be_req_ready[p]) || !be_req_valid[p]) begin
          if (be_queue[p].size() > 0 && $urandom_range(99) < valid_percent &&
              !be_flush_hold[p] && be_outstanding[p] < BE_JOB_DEPTH &&
              slot_outstanding[p][be_queue[p][0].slot] < BE_SLOT_JOBS) begin
            be_valid_next[p] = 1'b1;
            be_req[p] <= be_queue[p][0];
            slot_outstanding[p][be_queue[p][0].slot]++;
          end else begin
            be_valid_next[p] = 1'b0;
          end
        end

        // jobs taken by the lane
        if (tt_job_valid[p] && tt_job_ready[p]) begin
          bit flushed;

          // a job of the step window is flushed in the lane or the stage, and its row comes back
          // as a rewind
          flushed = exp_tt_loose[p].size() > 0 && exp_tt_loose[p][0];
          if (tt_job[p].epoch != m_epoch) last_old_job = longint'(cycle);
          compare_job(p, 1'b0, tt_job[p]);
          if (check_old) begin
            void'(held_items[p].pop_front());
            if (flushed) begin
              stg_flush_evt_t f;
              f.stream = tt_job[p].stream;
              f.len = tt_job[p].len;
              f.seq_state = tt_job[p].seq_state;
              f.replay = tt_job[p].replay;
              f.be = 1'b0;
              rewind_queue[p].push_back(f);
            end
          end
          for (int w = 0; w < 2; w++) begin
            if (watching && int'(tt_job[p].stream) == watch_stream[w]) begin
              watched[w].push_back(tt_job[p]);
            end
          end
          tt_jobs_seen[p]++;
          jobs_total++;

          // a replay job is copied from the capture, so no template is released for it
          if (tt_job[p].replay) begin
            replay_jobs_seen++;
            if (tt_job[p].epoch != m_epoch) replay_old_jobs_seen++;
          end else begin
            release_queue[p].push_back({tt_job[p].tmpl, tt_job[p].tmpl_copy});
            release_delay[p].push_back(int'(cycle) + $urandom_range(30));
          end
        end
        if (be_job_valid[p] && be_job_ready[p]) begin
          compare_job(p, 1'b1, be_job[p]);
          pool_jobs[p]--;
          take_log[p].push_back({be_job[p].stream, be_job[p].slot});
          for (int w = 0; w < 2; w++) begin
            if (watching && int'(be_job[p].stream) == watch_stream[w]) begin
              watched[w].push_back(be_job[p]);
            end
          end
          be_jobs_seen[p]++;
          jobs_total++;
          release_queue[p].push_back({be_job[p].tmpl, be_job[p].tmpl_copy});
          release_delay[p].push_back(int'(cycle) + $urandom_range(30));
        end
        tt_job_ready[p] <= ($urandom_range(99) < tt_ready_percent[p]) &&
                           (release_queue[p].size() <= LANE_JOBS - 2);
        be_job_ready[p] <= ($urandom_range(99) < be_ready_percent[p]) &&
                           (release_queue[p].size() <= LANE_JOBS - 2);

        // template lines read, one release a cycle per lane
        tmpl_release_valid[p] <= 1'b0;
        if (release_queue[p].size() > 0 && release_delay[p][0] <= int'(cycle)) begin
          tmpl_release_valid[p] <= 1'b1;
          {tmpl_release_index[p], tmpl_release_copy[p]} <= release_queue[p].pop_front();
          void'(release_delay[p].pop_front());
        end

        // events
        if (drop_evt[p]) begin
          got_drops[p]++;
        end
        if (be_done_valid[p] && !be_done[p].dropped) pool_jobs[p]++;
        if (be_done_valid[p]) begin
          int found;
          found = -1;
          for (int i = 0; i < exp_done[p].size(); i++) begin
            if (found < 0 && exp_done[p][i] == be_done[p]) begin
              found = i;
            end
          end
          if (found < 0) begin
            fail($sformatf(
                 "port %0d: unexpected be_done slot %0d len %0d dropped %0d",
                 p,
                 be_done[p].slot,
                 be_done[p].len,
                 be_done[p].dropped
                 ));
          end else begin
            exp_done[p].delete(found);
          end
        end

        // a flushed frame hands its injection restart back to the stream
        if (rewind_valid[p] && rewind_ready[p]) begin
          if (rewind[p].replay) begin
            replay_rewinds_taken++;
          end else begin
            m_restart_back[rewind[p].stream] |= rewind[p].seq_state.restart;
          end
        end

        // rewinds in any order, with gaps until the port's sequence has ended
        if (!rewind_valid[p] || rewind_ready[p]) begin
          if (rewind_queue[p].size() > 0 &&
              (rewind_after_done[p] || $urandom_range(99) < rewind_percent[p])) begin
            int i;
            i = rewind_in_order[p] ? 0 : $urandom_range(rewind_queue[p].size() - 1);
            rewind_valid_next[p] = 1'b1;
            rewind[p] <= rewind_queue[p][i];
            offer_next[p] = rewind_queue[p][i];
            rewind_queue[p].delete(i);
          end else begin
            rewind_valid_next[p] = 1'b0;
          end
        end
      end

      // event word: the calendars drop their queued requests
      if (step.valid) begin
        m_epoch = step.epoch;
        for (int p = 0; p < PORTS; p++) begin
          tt_queue[p].delete();
          tt_valid_next[p] = 1'b0;
        end
      end
      tt_req_valid <= tt_valid_next;
      be_req_valid <= be_valid_next;
      rewind_valid <= rewind_valid_next;
      for (int p = 0; p < PORTS; p++) begin
        tt_queued_next[p] = rewind_valid_next[p] && !offer_next[p].be && !offer_next[p].replay;
        for (int i = 0; i < rewind_queue[p].size(); i++) begin
          tt_queued_next[p] |= (rewind_percent[p] > 0 || rewind_after_done[p]) &&
                               !rewind_queue[p][i].be && !rewind_queue[p][i].replay;
        end
      end
      tt_rewinds_queued <= tt_queued_next;

    end
  end

  // host access
  task automatic host(bit write, logic [REG_ADDR_W-1:0] addr, logic [31:0] wdata,
                      output logic [31:0] rdata, output bit error, input bit now = 1'b0);
    int waited;
    if (!now) @(posedge clk);
    reg_req.valid <= 1'b1;
    reg_req.write <= write;
    reg_req.addr <= addr;
    reg_req.wdata <= wdata;
    @(posedge clk);
    reg_req.valid <= 1'b0;
    waited = 0;
    while (!reg_rsp.valid) begin
      @(posedge clk);
      waited++;
      if (waited > REG_TIMEOUT) begin
        fail($sformatf("register access %h not answered in %0d cycles", addr, REG_TIMEOUT));
        error = 1'b1;
        rdata = '0;
        return;
      end
    end
    rdata = reg_rsp.rdata;
    error = reg_rsp.error;
  endtask

  task automatic host_write(logic [REG_ADDR_W-1:0] addr, logic [31:0] wdata, bit expect_error = 0);
    logic [31:0] rdata;
    bit error;
    host(1'b1, addr, wdata, rdata, error);
    if (error != expect_error) begin
      fail($sformatf("write %h = %h answered error %0d, want %0d", addr, wdata, error, expect_error
           ));
    end
  endtask

  task automatic host_read(logic [REG_ADDR_W-1:0] addr, output logic [31:0] rdata,
                           input bit expect_error = 0, input bit now = 0);
    bit error;
    host(1'b0, addr, '0, rdata, error, now);
    if (error != expect_error) begin
      fail($sformatf("read %h answered error %0d, want %0d", addr, error, expect_error));
    end
  endtask

  function automatic logic [REG_ADDR_W-1:0] desc_addr(int s, int offset);
    return REG_ADDR_W'(WIN_DESC_BASE + s * DESC_STRIDE + offset);
  endfunction

  // the host writes the administrative copy, which the model mirrors
  task automatic write_desc(int s, strm_desc_t d);
    int copy;
    copy = !m_version[s];
    for (int w = 0; w <= int'(D_INJ_COUNT >> 2); w++) begin
      host_write(desc_addr(s, w * 4), desc_word(d, w * 4));
    end
    m_desc[s][copy] = d;
  endtask

  task automatic write_moddef(int t, int k, strm_moddef_t f);
    int copy;
    logic [REG_ADDR_W-1:0] base;
    copy = !m_tmpl_version[t];
    base = REG_ADDR_W'(WIN_MODDEF_BASE + t * MODDEF_STRIDE + k * MODDEF_SLOT_STRIDE);
    for (int w = 0; w < 4; w++) begin
      host_write(base + REG_ADDR_W'(w * 4), moddef_word(f, w * 4));
    end
    m_moddef[t][copy][k] = f;
  endtask

  task automatic write_list(int t, int k, int i, logic [31:0] value);
    int copy;
    copy = !m_tmpl_version[t];
    host_write(REG_ADDR_W'(WIN_LIST_BASE + t * LIST_STRIDE + k * LIST_SLOT_STRIDE + i * 4), value);
    m_list[t][copy][k][i] = value;
  endtask

  task automatic mark_stream(int s);
    host_write(REG_ADDR_W'(WIN_STRM_CTRL_BASE + M_MARK_STREAM), 32'(s));
    m_mark[s] = 1'b1;
  endtask

  task automatic mark_template(int t);
    host_write(REG_ADDR_W'(WIN_STRM_CTRL_BASE + M_MARK_TEMPLATE), 32'(t));
    m_tmpl_mark[t] = 1'b1;
  endtask

  // commit 10 ns ahead, with the time base sped up so that the change time is soon reached
  task automatic commit_soon();
    tl_inc = 32'd1000;
    commit(time_plus(tl, 32'd10));
    tl_inc = 32'd3;
  endtask

  // commit at the given change time and wait for it to finish
  task automatic commit(stg_time_t change, int limit = 20_000);
    int waited;
    @(posedge clk);
    strm_pending <= 1'b1;
    strm_commit.valid <= 1'b1;
    strm_commit.change <= change;
    @(posedge clk);
    strm_commit.valid <= 1'b0;
    wait (m_active);
    waited = 0;
    while (m_active) begin
      @(posedge clk);
      waited++;
      if (waited > limit) begin
        fail("stream commit did not finish");
        return;
      end
    end
    strm_pending <= 1'b0;
  endtask

  function automatic strm_desc_t random_desc(int s);
    strm_desc_t d;
    d = '0;
    d.en = 1'b1;
    d.port = PORT_W'(s % PORTS);
    d.be = ((s / PORTS) % 4) == 3;
    d.ts = 1'($urandom_range(1));
    d.tmpl = TMPL_W'(s % USED_TEMPLATES);
    d.len_mode = 2'($urandom_range(2));
    d.len_min = LEN_W'($urandom_range(64, 200));
    d.len_max = LEN_W'(int'(d.len_min) + $urandom_range(0, 120));
    if ($urandom_range(9) == 0) begin
      d.len_max = LEN_W'($urandom_range(64, 70));
    end
    d.pay_mode = 3'($urandom_range(5));
    d.pay_word = $urandom();
    d.inj_n = 16'd1;
    if (s % 8 == 1) begin
      d.inj_kind = 3'(1 + (s / 8) % 4);
      d.inj_n = 16'($urandom_range(1, 4));
      d.inj_count = 16'($urandom_range(0, 3));
    end
    return d;
  endfunction

  function automatic strm_moddef_t random_moddef();
    strm_moddef_t f;
    f.op = 3'($urandom_range(4));
    f.last = 4'($urandom_range(15));
    f.step = ($urandom_range(3) == 0) ? $urandom() : 32'($urandom_range(1, 9));
    f.min = ($urandom_range(3) == 0) ? 32'd0 : $urandom_range(0, 1000);
    f.max = ($urandom_range(3) == 0) ? 32'hFFFF_FFFF : f.min + $urandom_range(0, 5000);
    if ($urandom_range(15) == 0) begin
      f.max = f.min - 1;
    end
    return f;
  endfunction

  // wait until every expected job and event has arrived
  task automatic drain(string phase, int limit = 20_000);
    int waited;
    bit busy;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
      busy = 1'b0;
      for (int p = 0; p < PORTS; p++) begin
        if (tt_queue[p].size() != 0 || be_queue[p].size() != 0 || exp_tt[p].size() != 0 ||
            exp_be[p].size() != 0 || exp_done[p].size() != 0 || release_queue[p].size() != 0 ||
            tt_req_valid[p] || be_req_valid[p] || rewind_queue[p].size() != 0 ||
            rewind_valid[p]) begin
          busy = 1'b1;
        end
      end
    end while (busy && waited < limit);
    repeat (40) @(posedge clk);
    for (int p = 0; p < PORTS; p++) begin
      if (exp_tt[p].size() != 0 || exp_be[p].size() != 0 || exp_done[p].size() != 0) begin
        fail($sformatf(
             "%s: port %0d still expects %0d tt, %0d be jobs, %0d be_done",
             phase,
             p,
             exp_tt[p].size(),
             exp_be[p].size(),
             exp_done[p].size()
             ));
      end
      if (got_drops[p] != exp_drops[p]) begin
        fail($sformatf(
             "%s: port %0d dropped %0d requests, want %0d", phase, p, got_drops[p], exp_drops[p]));
      end
    end
  endtask

  task automatic set_ready(int percent);
    for (int p = 0; p < PORTS; p++) begin
      tt_ready_percent[p] = percent;
      be_ready_percent[p] = percent;
    end
  endtask

  stg_time_t sched_next[PORTS];

  function automatic stg_tt_req_t tt_request(int p, int s, int gap_max);
    stg_tt_req_t r;
    sched_next[p] = time_plus(sched_next[p], NS_W'($urandom_range(1, gap_max)));
    r.stream = STREAM_W'(s);
    r.sched = sched_next[p];
    r.epoch = m_epoch;
    r.replay = 1'b0;
    r.rp = '0;
    return r;
  endfunction

  // A replay request names any stream, enabled or not, so that a descriptor check or a state
  // update would show in the jobs of that stream.
  function automatic stg_tt_req_t replay_request(int p, int gap_max);
    stg_tt_req_t r;
    sched_next[p] = time_plus(sched_next[p], NS_W'($urandom_range(1, gap_max)));
    r = '0;
    r.stream = STREAM_W'($urandom_range(USED_STREAMS - 1));
    r.sched = sched_next[p];
    r.epoch = m_epoch;
    r.replay = 1'b1;
    r.rp.bad_fcs = 1'($urandom());
    r.rp.ts_flag = 1'($urandom());
    r.rp.sig_en = 1'($urandom());
    r.rp.sig_off = SIG_OFF_W'(2 * $urandom_range(127));
    r.rp.len = LEN_W'($urandom_range(RP_LEN_MIN, RP_LEN_MAX));
    r.rp.tag = RP_TAG_W'($urandom());
    return r;
  endfunction

  function automatic stg_be_req_t be_request(int s);
    stg_be_req_t r;
    r.stream = STREAM_W'(s);
    r.slot = SLOT_W'($urandom_range(7));
    return r;
  endfunction

  // streams of one port and class among the used ones
  function automatic int pick_stream(int p, bit be);
    int s;
    do begin
      s = $urandom_range(DISABLED_BASE - 1);
    end while ((s % PORTS) != p || (((s / PORTS) % 4) == 3) != be || s == LANE_STREAM ||
               s == LANE_STREAM + 1);
    return s;
  endfunction

  // phases
  task automatic configure();
    strm_desc_t d;
    for (int t = 0; t < USED_TEMPLATES; t++) begin
      for (int k = 0; k < MODS; k++) begin
        write_moddef(t, k, random_moddef());
        for (int i = 0; i < LIST_LEN; i++) begin
          write_list(t, k, i, $urandom());
        end
      end
      mark_template(t);
    end

    // edge cases: full 32-bit random range, wrap by overflow and by underflow, empty range
    write_moddef(0, 7,
                 '{op: MOD_RAND, last: 4'd0, step: 32'd0, min: 32'd0, max: 32'hFFFF_FFFF});
    write_moddef(
      1, 6, '{op: MOD_INC, last: 4'd0, step: 32'h9000_0000, min: 32'd0, max: 32'hFFFF_FFFF});
    write_moddef(
      2, 5, '{op: MOD_DEC, last: 4'd0, step: 32'h9000_0000, min: 32'd0, max: 32'hFFFF_FFFF});
    write_moddef(3, 4, '{op: MOD_RAND, last: 4'd0, step: 32'd0, min: 32'd50, max: 32'd10});
    for (int s = 0; s < USED_STREAMS; s++) begin
      d = random_desc(s);
      if (s >= DISABLED_BASE) begin
        d.en = 1'b0;
      end
      if (s == LANE_STREAM || s == LANE_STREAM + 1) begin
        d.be = 1'b0;
        d.port = PORT_W'(1);
        d.pay_mode = 3'($urandom_range(3));
        d.len_mode = 2'd2;
        d.len_min = 14'd64;
        d.len_max = 14'd9216;
      end
      write_desc(s, d);
      mark_stream(s);
    end
    commit_soon();
  endtask

  task automatic random_traffic(int count);
    valid_percent = 70;
    set_ready(60);
    for (int i = 0; i < count; i++) begin
      for (int p = 0; p < PORTS; p++) begin
        int s;
        int kind;
        kind = $urandom_range(19);
        if (kind == 0) begin
          s = DISABLED_BASE + $urandom_range(USED_STREAMS - DISABLED_BASE - 1);
        end else if (kind == 1) begin
          s = pick_stream((p + 1) % PORTS, 1'b0);
        end else if (kind == 2) begin
          s = pick_stream(p, 1'b1);
        end else begin
          s = pick_stream(p, 1'b0);
        end
        tt_queue[p].push_back(tt_request(p, s, 400));
        if ($urandom_range(2) == 0) begin
          kind = $urandom_range(9);
          if (kind == 0) begin
            s = pick_stream(p, 1'b0);
          end else if (kind == 1) begin
            s = pick_stream((p + 1) % PORTS, 1'b1);
          end else begin
            s = pick_stream(p, 1'b1);
          end
          be_queue[p].push_back(be_request(s));
        end
      end
    end
    drain("random traffic", 200_000);
  endtask

  // start and stop windows of tt streams, and be windows far from the test time
  task automatic window_drops();
    strm_desc_t d;
    int s_tt;
    int s_be;
    int earlier;
    s_tt = 2;
    s_be = 15;
    d = m_desc[s_tt][m_version[s_tt]];
    d.start = time_plus(tl, 32'd100_000);
    d.stop = time_plus(tl, 32'd200_000);
    write_desc(s_tt, d);
    mark_stream(s_tt);
    d = m_desc[s_be][m_version[s_be]];
    d.start = '{sec: 48'd1000, ns: 32'd0};
    write_desc(s_be, d);
    mark_stream(s_be);
    commit_soon();
    earlier = exp_drops[2] + exp_drops[3];
    sched_next[2] = tl;
    valid_percent = 100;
    set_ready(100);
    for (int i = 0; i < 12; i++) begin
      tt_queue[2].push_back(tt_request(2, s_tt, 40_000));
      be_queue[3].push_back(be_request(s_be));
    end
    drain("window drops");
    if (exp_drops[2] + exp_drops[3] - earlier < 12 + 2) begin
      fail($sformatf("window drops: only %0d drops", exp_drops[2] + exp_drops[3] - earlier));
    end
    d = m_desc[s_be][m_version[s_be]];
    d.start = '0;
    d.stop = '{sec: 48'd0, ns: 32'd1};
    write_desc(s_be, d);
    mark_stream(s_be);
    commit_soon();
    earlier = exp_drops[3];
    for (int i = 0; i < 6; i++) begin
      be_queue[3].push_back(be_request(s_be));
    end
    drain("be stop");
    if (exp_drops[3] - earlier != 6) begin
      fail("be requests past their stop time were not all dropped");
    end
  endtask

  // one stream back to back, and pairs that meet in the bypass at one and two slots
  task automatic bypass_traffic();
    valid_percent = 100;
    set_ready(100);
    for (int i = 0; i < 60; i++) begin
      tt_queue[1].push_back(tt_request(1, LANE_STREAM, 50));
    end
    drain("same stream back to back", 200_000);
    for (int i = 0; i < 60; i++) begin
      tt_queue[1].push_back(tt_request(1, (i % 3 == 2) ? LANE_STREAM + 1 : LANE_STREAM, 50));
    end
    for (int i = 0; i < 40; i++) begin
      tt_queue[0].push_back(tt_request(0, pick_stream(0, 1'b0), 50));
      tt_queue[1].push_back(tt_request(1, (i % 2) ? LANE_STREAM + 1 : LANE_STREAM, 50));
    end
    drain("stream pairs", 400_000);
  endtask

  task automatic request_rate();
    int  taken;
    int  start;
    int  start_port[PORTS];
    real rate;
    valid_percent = 100;
    set_ready(100);
    for (int p = 0; p < PORTS; p++) begin
      for (int i = 0; i < RATE_WINDOW + 600; i++) begin
        tt_queue[p].push_back(tt_request(p, DISABLED_BASE + p, 10));
      end
    end
    repeat (100) @(posedge clk);
    start = taken_total;
    start_port = taken_port;
    repeat (RATE_WINDOW) @(posedge clk);
    taken = taken_total - start;
    rate = real'(taken) / real'(RATE_WINDOW);
    $display("request rate: %0d requests in %0d cycles (%.3f a cycle)", taken, RATE_WINDOW, rate);
    if (rate < 0.99) begin
      fail($sformatf("request rate %.3f below one a cycle", rate));
    end

    // every port always has a request, so round robin gives each a quarter of the takes
    for (int p = 0; p < PORTS; p++) begin
      if (taken_port[p] - start_port[p] < taken / PORTS - 2) begin
        fail($sformatf("round robin: port %0d took %0d of %0d requests", p,
                       taken_port[p] - start_port[p], taken));
      end
    end

    // descriptor accesses while the request stage is saturated
    for (int i = 0; i < 8; i++) begin
      logic [31:0] rdata;
      write_desc(i + 44, m_desc[i+44][m_version[i+44]]);
      host_read(desc_addr(i + 44, D_PAY_WORD), rdata);
      if (rdata != m_desc[i+44][!m_version[i+44]].pay_word) begin
        fail($sformatf("PAY_WORD read %h under load", rdata));
      end
    end
    if (tt_queue[0].size() == 0) begin
      fail("request rate: traffic ended before the host accesses");
    end
    drain("request rate");
  endtask

  task automatic job_rate();
    int made;
    int start;
    real rate;
    logic [31:0] rdata;
    valid_percent = 100;
    set_ready(100);
    for (int p = 0; p < PORTS; p++) begin
      for (int i = 0; i < RATE_WINDOW / 2; i++) begin
        tt_queue[p].push_back(tt_request(p, pick_stream(p, 1'b0), 10));
      end
    end
    repeat (100) @(posedge clk);
    start = jobs_total;
    fork
      repeat (RATE_WINDOW) @(posedge clk);
      begin
        // host accesses under full load still answer in time and leave the datapath alone
        for (int i = 0; i < 4; i++) begin
          strm_moddef_t f;
          logic [31:0] value;
          f = random_moddef();
          value = $urandom();
          write_moddef(i, i, f);
          write_list(i + 1, 7 - i, i, value);
          write_desc(i + 40, m_desc[i+40][m_version[i+40]]);
          host_read(
            REG_ADDR_W'(WIN_MODDEF_BASE + i * MODDEF_STRIDE + i * MODDEF_SLOT_STRIDE + F_MAX),
            rdata);
          if (rdata != f.max) fail($sformatf("F_MAX read %h under load, want %h", rdata, f.max));
          host_read(
            REG_ADDR_W'(WIN_LIST_BASE + (i + 1) * LIST_STRIDE + (7 - i) * LIST_SLOT_STRIDE + i * 4),
            rdata);
          if (rdata != value) fail($sformatf("list read %h under load, want %h", rdata, value));
          host_read(desc_addr(i, D_LEN_MIN), rdata);
        end
      end
    join
    made = jobs_total - start;
    rate = real'(made) / real'(RATE_WINDOW);
    $display("job rate: %0d jobs in %0d cycles (%.3f a cycle)", made, RATE_WINDOW, rate);
    if (rate < 0.49) begin
      fail($sformatf("job rate %.3f below one every two cycles", rate));
    end
    drain("job rate", 100_000);
  endtask

  task automatic blocked_port();
    int earlier[PORTS];
    int start_cycle;
    int others;
    valid_percent = 100;
    set_ready(100);
    tt_ready_percent[0] = 0;
    for (int p = 0; p < PORTS; p++) begin
      earlier[p] = tt_jobs_seen[p];
      for (int i = 0; i < 300; i++) begin
        tt_queue[p].push_back(tt_request(p, pick_stream(p, 1'b0), 10));
      end
    end
    start_cycle = int'(cycle);
    repeat (1200) @(posedge clk);
    if (tt_jobs_seen[0] != earlier[0]) begin
      fail("blocked port took jobs");
    end
    if (!tt_job_valid[0] || !tt_req_valid[0]) begin
      fail("blocked port: no job waiting or no request held back");
    end
    // the other ports share the job stage, so together they keep its full rate
    others = 0;
    for (int p = 1; p < PORTS; p++) begin
      $display("blocked port 0: port %0d made %0d jobs in %0d cycles", p,
               tt_jobs_seen[p] - earlier[p], int'(cycle) - start_cycle);
      others += tt_jobs_seen[p] - earlier[p];
      if (tt_jobs_seen[p] - earlier[p] < 150) begin
        fail(
          $sformatf(
          "port %0d stalled behind the blocked port 0 (%0d jobs)", p, tt_jobs_seen[p] - earlier[p]
          ));
      end
    end
    if (real'(others) / real'(int'(cycle) - start_cycle) < 0.45) begin
      fail($sformatf(
           "ports 1 to 3 made %0d jobs in %0d cycles behind the blocked port",
           others,
           int'(cycle) - start_cycle
           ));
    end
    tt_ready_percent[0] = 100;
    drain("blocked port");
  endtask

  // a commit must wait for queued requests scheduled earlier its change time
  task automatic commit_with_queue();
    strm_desc_t d;
    stg_time_t change;
    int s;
    int waited;
    bit done_seen;
    valid_percent = 100;
    set_ready(100);
    tt_ready_percent[2] = 0;

    // a stream whose requests are taken, since the window case leaves stream 2 dropping its own
    do begin
      s = pick_stream(2, 1'b0);
    end while (!m_desc[s][m_version[s]].en || m_desc[s][m_version[s]].be ||
               m_desc[s][m_version[s]].port != PORT_W'(2) || m_desc[s][m_version[s]].start != '0 ||
               m_desc[s][m_version[s]].stop != '0);
    sched_next[2] = tl;
    for (int i = 0; i < 40; i++) begin
      tt_queue[2].push_back(tt_request(2, s, 60));
    end
    change = time_plus(sched_next[2], 32'd1);
    repeat (200) @(posedge clk);

    d = m_desc[s][m_version[s]];
    d.pay_word = ~d.pay_word;
    d.len_mode = 2'd1;
    write_desc(s, d);
    mark_stream(s);
    for (int k = 0; k < MODS; k++) begin
      write_moddef(int'(d.tmpl), k, random_moddef());
      for (int i = 0; i < LIST_LEN; i++) begin
        write_list(int'(d.tmpl), k, i, $urandom());
      end
    end
    mark_template(int'(d.tmpl));

    // the old copies are locked while the commit is pending
    fork
      commit(change, 60_000);
      begin
        @(posedge clk);
        @(posedge clk);
        host_write(desc_addr(s, D_PAY_WORD), 32'h1234_5678, 1'b1);
        host_write(REG_ADDR_W'(WIN_MODDEF_BASE + d.tmpl * MODDEF_STRIDE + F_MIN), 32'd1, 1'b1);
        host_write(REG_ADDR_W'(WIN_LIST_BASE + d.tmpl * LIST_STRIDE), 32'd1, 1'b1);
        host_write(REG_ADDR_W'(WIN_STRM_CTRL_BASE + M_MARK_CLEAR), 32'd0, 1'b1);
        host_write(REG_ADDR_W'(WIN_STRM_CTRL_BASE + M_MARK_STREAM), 32'd3, 1'b1);
        tl_inc = 32'd100;
        waited = 0;
        done_seen = 1'b0;
        while (waited < 800) begin
          @(posedge clk);
          waited++;
          if (strm_commit_done) begin
            done_seen = 1'b1;
          end
        end
        if (done_seen) begin
          fail("commit finished while requests before the change time were queued");
        end
        if (tt_queue[2].size() > 0 && time_before(tt_queue[2][0].sched, change)) begin
          cover_done_held++;
        end
        if (time_before(tl, time_plus(change, 32'(CFG.lookahead_ns)))) begin
          fail("commit test did not move the time past the lookahead");
        end
        for (int i = 0; i < 20; i++) begin
          tt_queue[2].push_back(tt_request(2, s, 60));
        end
        tt_ready_percent[2] = 60;
      end
    join
    tl_inc = 32'd3;
    drain("commit with queue");
  endtask

  // background requests use the new copies once the time at the request stage reaches the
  // change time; tt requests after the change time stand at every port so the commit can end
  // in the first cycle the time allows
  task automatic commit_with_background();
    strm_desc_t d;
    stg_time_t change;
    int s_be;
    valid_percent = 100;
    set_ready(100);
    s_be = pick_stream(3, 1'b1);
    d = m_desc[s_be][m_version[s_be]];
    d.pay_word = ~d.pay_word;
    d.len_min = 14'd64;
    d.len_max = 14'd64;
    d.len_mode = 2'd0;
    write_desc(s_be, d);
    mark_stream(s_be);
    change = time_plus(tl, 32'(CFG.lookahead_ns + 300));
    for (int i = 0; i < 2000; i++) begin
      be_queue[3].push_back(be_request(s_be));
    end
    fork
      commit(change, 20_000);
      begin
        // requests after the change time exist only once the commit is known
        wait (m_active);
        for (int p = 0; p < PORTS; p++) begin
          sched_next[p] = time_plus(change, 32'd10);
          for (int i = 0; i < 400; i++) begin
            tt_queue[p].push_back(tt_request(p, pick_stream(p, 1'b0), 20));
          end
        end
      end
    join
    // the request on the port stays until it is taken
    while (be_queue[3].size() > (be_req_valid[3] ? 1 : 0)) void'(be_queue[3].pop_back());
    drain("commit with background", 100_000);
  endtask

  // a background request whose copy was chosen just before the change time is still in the
  // request stage when every other condition of the commit holds
  task automatic commit_be_race();
    strm_desc_t d;
    stg_time_t change;
    int s_be;
    s_be = pick_stream(3, 1'b1);
    for (int k = 0; k < 5; k++) begin
      valid_percent = 100;
      set_ready(100);
      drain("before the race");
      d = m_desc[s_be][m_version[s_be]];
      d.pay_word = d.pay_word + 1;
      write_desc(s_be, d);
      mark_stream(s_be);
      change = time_plus(tl, 32'(CFG.lookahead_ns + 300));
      for (int p = 0; p < PORTS; p++) tt_ready_percent[p] = 0;
      fork
        commit(change, 20_000);
        begin
          wait (m_active);
          for (int p = 0; p < PORTS; p++) begin
            sched_next[p] = time_plus(change, 32'd10);
            for (int i = 0; i < TT_JOB_DEPTH + 4; i++) begin
              tt_queue[p].push_back(tt_request(p, pick_stream(p, 1'b0), 20));
            end
          end
          while (time_before(time_plus(tl, tl_inc * 32'(k + 1)), change)) @(posedge clk);
          be_queue[3].push_back(be_request(s_be));
          be_queue[3].push_back(be_request(s_be));
        end
      join
      set_ready(100);
      drain("background request at the change time");
    end
  endtask

  // Background jobs of a stream that the commit leaves alone can wait at their lane for as long
  // as the guard band holds them back, and the commit must not wait for them.
  task automatic commit_past_held_background();
    strm_desc_t d;
    int s_be;
    int s_tt;
    valid_percent = 100;
    set_ready(100);
    drain("before held background");
    be_ready_percent[3] = 0;
    s_be = -1;
    for (int s = 3; s < DISABLED_BASE && s_be < 0; s += PORTS) begin
      if (m_desc[s][m_version[s]].en && m_desc[s][m_version[s]].be &&
          m_desc[s][m_version[s]].port == PORT_W'(3) && m_desc[s][m_version[s]].start == '0 &&
          m_desc[s][m_version[s]].stop == '0) begin
        s_be = s;
      end
    end
    do begin
      s_tt = pick_stream(1, 1'b0);
    end while (m_desc[s_tt][m_version[s_tt]].tmpl == m_desc[s_be][m_version[s_be]].tmpl);
    for (int i = 0; i < BE_JOB_DEPTH + 2; i++) begin
      be_queue[3].push_back(be_request(s_be));
    end
    repeat (200) @(posedge clk);
    if (!be_job_valid[3]) begin
      fail("held background: no job waiting at the lane");
    end

    d = m_desc[s_tt][m_version[s_tt]];
    d.pay_word = ~d.pay_word;
    write_desc(s_tt, d);
    mark_stream(s_tt);
    commit(time_plus(tl, 32'(CFG.lookahead_ns + 300)), 20_000);

    // a commit held past the limit ends once the lane reads the jobs
    be_ready_percent[3] = 100;
    for (int i = 0; i < 20_000 && m_active; i++) begin
      @(posedge clk);
    end
    strm_pending <= 1'b0;
    drain("held background");
  endtask

  // jobs of one template copy not yet read by their lane
  function automatic bit jobs_on_copy(int t, bit copy);
    for (int p = 0; p < PORTS; p++) begin
      for (int i = 0; i < exp_be[p].size(); i++) begin
        if (int'(exp_be[p][i].tmpl) == t && exp_be[p][i].tmpl_copy == copy) return 1'b1;
      end
      for (int i = 0; i < release_queue[p].size(); i++) begin
        if (int'(release_queue[p][i][TMPL_W:1]) == t && release_queue[p][i][0] == copy) begin
          return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  // Background jobs of a marked template wait at their lane. The commit ends without them, and
  // the template's retired copy refuses writes until the lane has read the last of them.
  task automatic commit_on_held_template();
    stg_time_t change;
    stg_time_t limit;
    int s_be;
    int t;
    int t_other;
    int waited;
    logic [REG_ADDR_W-1:0] moddef_step;
    logic [REG_ADDR_W-1:0] list_value;
    valid_percent = 100;
    set_ready(100);
    drain("before held template");
    be_ready_percent[3] = 0;
    s_be = -1;
    for (int s = 3; s < DISABLED_BASE && s_be < 0; s += PORTS) begin
      if (m_desc[s][m_version[s]].en && m_desc[s][m_version[s]].be &&
          m_desc[s][m_version[s]].port == PORT_W'(3) && m_desc[s][m_version[s]].start == '0 &&
          m_desc[s][m_version[s]].stop == '0) begin
        s_be = s;
      end
    end
    t = int'(m_desc[s_be][m_version[s_be]].tmpl);
    t_other = (t + 1) % USED_TEMPLATES;
    moddef_step =
        REG_ADDR_W'(WIN_MODDEF_BASE + t * MODDEF_STRIDE + 2 * MODDEF_SLOT_STRIDE + F_STEP);
    list_value = REG_ADDR_W'(WIN_LIST_BASE + t * LIST_STRIDE + 2 * LIST_SLOT_STRIDE + 4 * 3);
    for (int i = 0; i < BE_JOB_DEPTH + 2; i++) begin
      be_queue[3].push_back(be_request(s_be));
    end
    repeat (200) @(posedge clk);
    if (!be_job_valid[3] || !jobs_on_copy(t, m_tmpl_version[t])) begin
      fail("held template: no job waiting at the lane");
    end

    // the administrative copy has no job and takes writes
    write_moddef(t, 2, random_moddef());
    write_list(t, 2, 3, $urandom());
    mark_template(t);
    change = time_plus(tl, 32'(CFG.lookahead_ns + 300));
    limit = time_plus(change, 32'(CFG.lookahead_ns + 300));
    commit(change, 20_000);
    if (time_at_or_after(tl, limit)) begin
      fail($sformatf("held template: commit done at %0d.%09d, change time %0d.%09d", tl.sec, tl.ns,
                     change.sec, change.ns));
    end

    // the copy just retired still feeds the held jobs
    if (!jobs_on_copy(t, !m_tmpl_version[t])) begin
      fail("held template: the held jobs left before the writes");
    end
    check_busy_regs(t, 1'b1, "held template");
    check_busy_regs(t_other, 1'b0, "held template, other");
    host_write(moddef_step, $urandom(), 1'b1);
    host_write(list_value, $urandom(), 1'b1);
    write_list(t_other, 1, 2, $urandom());
    repeat (100) @(posedge clk);
    host_write(moddef_step, $urandom(), 1'b1);
    host_write(list_value, $urandom(), 1'b1);

    // once the lane has read them, the retired copy is the administrative copy again
    be_ready_percent[3] = 100;
    waited = 0;
    while (jobs_on_copy(t, !m_tmpl_version[t]) && waited < 20_000) begin
      @(posedge clk);
      waited++;
    end
    if (jobs_on_copy(t, !m_tmpl_version[t])) begin
      fail("held template: the lane did not read the held jobs");
    end
    repeat (10) @(posedge clk);
    check_busy_regs(t, 1'b0, "held template read");
    write_moddef(t, 2, random_moddef());
    write_list(t, 2, 3, $urandom());
    drain("held template");
  endtask

  // Template busy flags against the model: marked under a pending commit, or with jobs on the
  // retired copy as the lane had released them BUSY_LAG cycles before. Skipped in the cycle of
  // done, which the model sees a cycle after the unit.
  localparam int unsigned BUSY_LAG = 2;
  bit busy_watch;
  bit busy_jobs[BUSY_LAG+1][USED_TEMPLATES][2];
  int busy_checked;
  int busy_retired_seen;
  int busy_marked_seen;

  always @(negedge clk) begin
    bit now_jobs[USED_TEMPLATES][2];
    bit locked;
    bit want;
    for (int t = 0; t < USED_TEMPLATES; t++) begin
      now_jobs[t][0] = 1'b0;
      now_jobs[t][1] = 1'b0;
    end
    for (int p = 0; p < PORTS; p++) begin
      for (int i = 0; i < exp_tt[p].size(); i++) begin
        if (int'(exp_tt[p][i].tmpl) < USED_TEMPLATES) begin
          now_jobs[exp_tt[p][i].tmpl][exp_tt[p][i].tmpl_copy] = 1'b1;
        end
      end
      for (int i = 0; i < exp_be[p].size(); i++) begin
        if (int'(exp_be[p][i].tmpl) < USED_TEMPLATES) begin
          now_jobs[exp_be[p][i].tmpl][exp_be[p][i].tmpl_copy] = 1'b1;
        end
      end
      for (int i = 0; i < release_queue[p].size(); i++) begin
        if (int'(release_queue[p][i][TMPL_W:1]) < USED_TEMPLATES) begin
          now_jobs[release_queue[p][i][TMPL_W:1]][release_queue[p][i][0]] = 1'b1;
        end
      end
    end
    for (int d = BUSY_LAG; d > 0; d--) begin
      for (int t = 0; t < USED_TEMPLATES; t++) begin
        busy_jobs[d][t][0] = busy_jobs[d-1][t][0];
        busy_jobs[d][t][1] = busy_jobs[d-1][t][1];
      end
    end
    for (int t = 0; t < USED_TEMPLATES; t++) begin
      busy_jobs[0][t][0] = now_jobs[t][0];
      busy_jobs[0][t][1] = now_jobs[t][1];
    end

    if (rst_n && busy_watch && !strm_commit_done) begin
      locked = strm_pending || m_active;
      for (int t = 0; t < USED_TEMPLATES; t++) begin
        want = (locked && m_tmpl_mark[t]) || busy_jobs[BUSY_LAG][t][!m_tmpl_version[t]];
        if (tmpl_busy[t] !== want) begin
          fail($sformatf("template %0d busy %0b, want %0b (marked %0b, locked %0b)", t,
                         tmpl_busy[t], want, m_tmpl_mark[t], locked));
        end
        if (want && !(locked && m_tmpl_mark[t])) busy_retired_seen++;
        if (locked && m_tmpl_mark[t]) busy_marked_seen++;
      end
      if (tmpl_busy[CFG.templates-1:USED_TEMPLATES] !== '0) begin
        fail("a template that no test uses reads busy");
      end
      busy_checked++;
    end
  end

  // the busy word and summary of template t as the host reads them
  task automatic check_busy_regs(int t, bit want, string phase);
    logic [31:0] rdata;
    logic [31:0] word;
    logic [REG_ADDR_W-1:0] base;
    base = REG_ADDR_W'(WIN_STRM_CTRL_BASE);
    host_read(base + REG_ADDR_W'(M_TMPL_BUSY + 4 * (t / 32)), rdata);
    if (rdata[t%32] !== want) begin
      fail($sformatf("%s: M_TMPL_BUSY bit of template %0d reads %0b, want %0b", phase, t,
                     rdata[t%32], want));
    end
    word = rdata;
    host_read(base + REG_ADDR_W'(M_TMPL_BUSY_ANY), rdata);
    if (rdata[t/32] !== (word != '0)) begin
      fail($sformatf("%s: M_TMPL_BUSY_ANY bit %0d reads %0b with the word at %h", phase, t / 32,
                     rdata[t/32], word));
    end
  endtask

  // Under a pending commit, writes to the marked stream and template are refused, and writes to
  // others reach their administrative copies, which a later commit puts in force.
  task automatic commit_unmarked_writes();
    strm_desc_t d;
    strm_desc_t d_other;
    strm_moddef_t f_other;
    stg_time_t change;
    int s;
    int s_other;
    int t;
    int t_other;
    int p_other;
    int seen;
    logic [31:0] rdata;
    valid_percent = 100;
    set_ready(100);
    drain("before unmarked writes");
    s = pick_stream(1, 1'b0);
    t = int'(m_desc[s][m_version[s]].tmpl);
    s_other = -1;
    while (s_other < 0) begin
      int c;
      c = pick_stream($urandom_range(PORTS - 1), 1'b0);
      if (c != s && int'(m_desc[c][m_version[c]].tmpl) != t && m_desc[c][m_version[c]].en &&
          m_desc[c][m_version[c]].start == '0 && m_desc[c][m_version[c]].stop == '0) begin
        s_other = c;
      end
    end
    t_other = int'(m_desc[s_other][m_version[s_other]].tmpl);
    p_other = int'(m_desc[s_other][m_version[s_other]].port);
    check_busy_regs(t, 1'b0, "before the commit");

    d = m_desc[s][m_version[s]];
    d.pay_word = ~d.pay_word;
    write_desc(s, d);
    mark_stream(s);
    write_moddef(t, 3, random_moddef());
    mark_template(t);

    // keep the commit pending behind a held request before the change time
    tt_ready_percent[2] = 0;
    sched_next[2] = tl;
    for (int i = 0; i < 8; i++) begin
      tt_queue[2].push_back(tt_request(2, pick_stream(2, 1'b0), 60));
    end
    change = time_plus(sched_next[2], 32'd1);
    for (int i = 0; i < 6; i++) begin
      tt_queue[p_other].push_back(tt_request(p_other, s_other, 60));
    end
    repeat (100) @(posedge clk);
    fork
      commit(change, 60_000);
      begin
        wait (m_active);
        check_busy_regs(t, 1'b1, "marked under the commit");
        host_write(desc_addr(s, D_PAY_WORD), 32'h0BAD_0001, 1'b1);
        host_write(REG_ADDR_W'(WIN_MODDEF_BASE + t * MODDEF_STRIDE + F_STEP), 32'd7, 1'b1);
        host_write(REG_ADDR_W'(WIN_LIST_BASE + t * LIST_STRIDE + 4), 32'd7, 1'b1);
        host_write(REG_ADDR_W'(WIN_STRM_CTRL_BASE + M_MARK_TEMPLATE), 32'(t_other), 1'b1);
        host_write(REG_ADDR_W'(WIN_STRM_CTRL_BASE + M_MARK_CLEAR), 32'd0, 1'b1);

        // the unmarked stream and template take writes and keep running on their own copies
        check_busy_regs(t_other, 1'b0, "unmarked under the commit");
        d_other = m_desc[s_other][m_version[s_other]];
        d_other.pay_word = ~d_other.pay_word;
        d_other.len_mode = 2'd1;
        write_desc(s_other, d_other);
        host_read(desc_addr(s_other, D_PAY_WORD), rdata);
        if (rdata !== d_other.pay_word) begin
          fail($sformatf("unmarked descriptor written under the commit reads %h", rdata));
        end
        f_other = random_moddef();
        write_moddef(t_other, 4, f_other);
        write_list(t_other, 4, 1, $urandom());
        for (int i = 0; i < 6; i++) begin
          tt_queue[p_other].push_back(tt_request(p_other, s_other, 60));
        end
        if (!m_active) begin
          fail("unmarked writes: the commit ended before the writes");
        end
        tl_inc = 32'd100;
        repeat (400) @(posedge clk);
        tt_ready_percent[2] = 100;
      end
    join
    tl_inc = 32'd3;
    drain("unmarked writes under a commit");
    check_busy_regs(t_other, 1'b0, "unmarked after the commit");

    // a later commit puts the writes in force
    mark_stream(s_other);
    mark_template(t_other);
    commit_soon();
    seen = tt_jobs_seen[p_other];
    if (time_before(sched_next[p_other], tl)) sched_next[p_other] = tl;
    for (int i = 0; i < 10; i++) begin
      tt_queue[p_other].push_back(tt_request(p_other, s_other, 60));
    end
    drain("writes put in force");
    if (tt_jobs_seen[p_other] - seen < 10) begin
      fail($sformatf("unmarked writes: %0d jobs after the later commit, want 10",
                     tt_jobs_seen[p_other] - seen));
    end
  endtask

  // with no request at a port's head, the commit waits for the lookahead to pass the change time
  // With every calendar idle the commit completes once the time reaches T, checked two words
  // behind, with a word each for the check and the done register. The time advances 3 ns a word,
  // and the word in which it reaches T can start up to a word after T.
  task automatic commit_idle(stg_time_t change);
    stg_time_t limit;
    stg_time_t done_tl;
    int waited;
    limit = time_plus(change, 32'(3 * (MEET_LATENCY_MAX + 2)));
    done_tl = '0;
    write_desc(5, m_desc[5][m_version[5]]);
    mark_stream(5);
    fork
      commit(change, 10_000);
      begin
        wait (m_active);
        waited = 0;
        while (m_active) begin
          @(posedge clk);
          waited++;
          if (strm_commit_done) done_tl = tl;
        end
        if (time_before(done_tl, change) || time_at_or_after(done_tl, limit)) begin
          fail($sformatf(
               "idle commit finished at %0d.%09d, want from %0d.%09d and before %0d.%09d",
               done_tl.sec,
               done_tl.ns,
               change.sec,
               change.ns,
               limit.sec,
               limit.ns
               ));
        end
      end
    join
  endtask

  // change time plus lookahead in the next second
  task automatic commit_idle_at_second();
    stg_time_t change;
    tl_inc = 32'd1_000_000;
    while (tl.ns < NS_PER_SEC - 32'd3_000_000) @(posedge clk);
    tl_inc = 32'd1000;
    while (tl.ns < NS_PER_SEC - 32'(3 * CFG.lookahead_ns)) @(posedge clk);
    tl_inc = 32'd3;
    @(posedge clk);
    change = '{sec: tl.sec, ns: NS_PER_SEC - 32'(CFG.lookahead_ns / 2)};
    commit_idle(change);
  endtask

  // core reset in mid-traffic: state restarts, descriptors survive in memory
  task automatic reset_in_traffic();
    logic [31:0] rdata;
    valid_percent = 80;
    set_ready(70);
    for (int p = 0; p < PORTS; p++) begin
      for (int i = 0; i < 100; i++) begin
        tt_queue[p].push_back(tt_request(p, pick_stream(p, 1'b0), 50));
      end
    end
    repeat (150) @(posedge clk);
    core_reset();
  endtask

  // A step sequence cut by a core reset, with rewinds queued and old jobs held. The unit comes
  // out of reset in epoch 0 with no old item and every sequence number at zero.
  task automatic step_reset(int delay);
    valid_percent = 100;
    set_ready(50);
    check_old = 1'b1;
    m_loose = 1'b1;
    tt_ready_percent[2] = 0;
    for (int p = 0; p < PORTS; p++) begin
      for (int n = 0; n < 16; n++) begin
        tt_queue[p].push_back(tt_request(p, step_stream(p, $urandom_range(STEP_STREAMS - 1)), 20));
      end
    end
    repeat (30) @(posedge clk);
    step_event();
    m_loose = 1'b0;
    rewind_percent = '{default: 60};
    repeat (delay) @(posedge clk);
    if (strm_old_tt == '0) fail("step reset: no old item held when the reset came");
    core_reset();
  endtask

  task automatic core_reset();
    logic [31:0] rdata;
    rst_n <= 1'b0;
    @(posedge clk);

    // nothing is accepted while in reset
    valid_percent = 100;
    for (int p = 0; p < PORTS; p++) begin
      tt_queue[p].push_back(tt_request(p, pick_stream(p, 1'b0), 50));
      be_queue[p].push_back(be_request(pick_stream(p, 1'b1)));
    end
    force tt_req_valid = '1;
    force be_req_valid = '1;
    rewind_valid <= '1;
    repeat (3) begin
      @(posedge clk);
      if (tt_req_ready != '0 || be_req_ready != '0 || rewind_ready != '0 || reg_rsp.valid) begin
        fail("a port accepted a transfer in reset");
      end
      for (int p = 0; p < PORTS; p++) begin
        if (strm_old_tt[p] || strm_next[p].valid) fail("old items or a next time shown in reset");
      end
    end
    release tt_req_valid;
    release be_req_valid;
    tt_req_valid <= '0;
    be_req_valid <= '0;
    rewind_valid <= '0;
    @(posedge clk);
    for (int p = 0; p < PORTS; p++) begin
      tt_queue[p].delete();
      be_queue[p].delete();
      exp_tt[p].delete();
      exp_tt_loose[p].delete();
      held_items[p].delete();
      rewind_queue[p].delete();
      exp_be[p].delete();
      exp_done[p].delete();
      release_queue[p].delete();
      release_delay[p].delete();
      exp_drops[p] = 0;
      got_drops[p] = 0;
    end
    pool_clear();
    for (int s = 0; s < CFG.streams; s++) begin
      m_version[s] = 1'b0;
      m_mark[s] = 1'b0;
      m_fresh[s] = '{1'b0, 1'b0};
      m_restart_back[s] = '0;
      m_prbs_initial[s] = 1'b0;
      m_build_valid[s] = 1'b0;
      m_seq_valid[s] = 1'b0;
    end
    for (int t = 0; t < CFG.templates; t++) begin
      m_tmpl_version[t] = 1'b0;
      m_tmpl_mark[t] = 1'b0;
    end
    m_active = 1'b0;
    m_epoch = '0;
    m_loose = 1'b0;
    check_old = 1'b0;
    rewind_percent = '{default: 100};
    rewind_after_done = '{default: 1'b0};
    step <= '0;
    strm_pending <= 1'b0;
    tt_req_valid <= '0;
    be_req_valid <= '0;
    rst_n <= 1'b1;

    // an access in the first cycle after reset
    host_read(REG_ADDR_W'(WIN_STRM_CTRL_BASE + M_MARK_COUNT), rdata, 1'b0, 1'b1);
    if (rdata != 0) fail($sformatf("mark count %h after reset", rdata));
    if (tmpl_version != '0 || tt_job_valid != '0 || be_job_valid != '0 || tt_req_ready != '0 ||
        strm_old_tt != '0) begin
      fail("state left over after reset");
    end
    configure();
    random_traffic(60);
  endtask

  // a rewind row later than the stored one is ignored, an earlier one is written
  task automatic rewind_check();
    int s;
    stg_seq_state_t stored;
    stg_seq_state_t value;
    valid_percent = 100;
    set_ready(100);
    s = pick_stream(3, 1'b0);
    tt_queue[3].push_back(tt_request(3, s, 10));
    drain("rewind before");
    stored = m_seq[s];
    value.seq = stored.seq + 32'($urandom_range(1, 1000));
    value.inj_phase = 16'($urandom());
    value.inj_done = 16'($urandom());
    value.restart = '0;
    rewind_queue[3].push_back('{stream: STREAM_W'(s), len: '0, seq_state: value,
                                replay: 1'b0, be: 1'b0});
    drain("later rewind");
    tt_queue[3].push_back(tt_request(3, s, 10));
    drain("after a later rewind");
    stored = m_seq[s];
    value.seq = stored.seq - 32'($urandom_range(1, 32'h7FFF_FFFF));
    rewind_queue[3].push_back('{stream: STREAM_W'(s), len: '0, seq_state: value,
                                replay: 1'b0, be: 1'b0});
    drain("earlier rewind");
    m_seq[s] = value;
    for (int i = 0; i < 3; i++) begin
      tt_queue[3].push_back(tt_request(3, s, 10));
    end
    drain("after an earlier rewind");
  endtask

  function automatic int step_stream(int p, int i);
    return STEP_STREAM_BASE + PORTS * i + p;
  endfunction

  // Injection that changes the length is left out, because the payload state of later frames
  // would then depend on the order of old jobs and rewinds.
  task automatic step_setup();
    strm_desc_t d;
    for (int p = 0; p < PORTS; p++) begin
      for (int i = 0; i <= STEP_STREAMS; i++) begin
        int s;
        s = (i == STEP_STREAMS) ? ((p == 3) ? SOLO_STREAM : (p == 0) ? HOLD_STREAM : -1) :
                                  step_stream(p, i);
        if (s < 0) continue;
        d = random_desc(s);
        d.port = PORT_W'(p);
        d.be = 1'b0;
        d.start = '0;
        d.stop = '0;
        d.inj_kind = INJ_NONE;
        d.inj_n = 16'd1;
        d.inj_count = 16'd0;
        if (i == 0) begin
          d.inj_kind = INJ_SKIP_SEQ;
          d.inj_n = 16'd3;
        end else if (i == 1) begin
          d.inj_kind = INJ_BAD_FCS;
          d.inj_n = 16'd2;
          d.inj_count = 16'd5;
        end
        write_desc(s, d);
        mark_stream(s);
      end
    end
    commit_soon();
  endtask

  // returns after the edge that follows the event word, when no old request is offered any more
  task automatic step_event();
    @(posedge clk);
    step <= '{valid: 1'b1, epoch: m_epoch + 1'b1};
    @(posedge clk);
    step <= '0;
    @(posedge clk);
  endtask

  // Per port, the stage ends its sequence once no old item is held and then keeps its leftover
  // rewinds valid without gaps, after which the calendar sends current requests again.
  task automatic wait_sequence_end(int per_port, int limit = 20_000);
    bit open[PORTS];
    int waited;
    bit busy;
    open = '{default: 1'b1};
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
      busy = 1'b0;
      for (int p = 0; p < PORTS; p++) begin
        bit old;
        old = 1'b0;
        foreach (held_items[p][i]) old |= (held_items[p][i].epoch != m_epoch);
        if (open[p] && !old) begin
          open[p] = 1'b0;
          rewind_after_done[p] = 1'b1;
          for (int n = 0; n < per_port; n++) begin
            tt_queue[p].push_back(
              tt_request(p, step_stream(p, $urandom_range(STEP_STREAMS - 1)), 20));
          end
        end
        busy |= open[p];
      end
    end while (busy && waited < limit);
    if (busy) fail("step: old tt items still held at the end of the wait");
  endtask

  // One step with frames of every stream staged, jobs in flight and one port's lane stalled. The
  // rewinds come back in random order, and every stream must go on from its oldest flushed frame.
  task automatic step_rewind(int stall_port, int gap);
    int base[int];
    stg_seq_state_t expect_row[int];
    valid_percent = 100;
    set_ready(100);
    check_old = 1'b1;
    for (int p = 0; p < PORTS; p++) begin
      for (int i = 0; i < STEP_STREAMS; i++) begin
        int s;
        s = step_stream(p, i);
        base[s] = history.exists(s) ? history[s].size() : 0;
      end
      for (int n = 0; n < 6 + $urandom_range(8); n++) begin
        tt_queue[p].push_back(tt_request(p, step_stream(p, $urandom_range(STEP_STREAMS - 1)), 20));
      end
    end
    drain("step, frames built before");

    // frames from a random point on are still staged and will be flushed
    foreach (base[s]) begin
      int n;
      int cut;
      n = history.exists(s) ? history[s].size() : 0;
      cut = $urandom_range(base[s], n);
      expect_row[s] = (cut < n) ? history[s][cut] : m_seq[s];
      for (int i = cut; i < n; i++) begin
        rewind_queue[s % PORTS].push_back(
          '{stream: STREAM_W'(s), len: '0, seq_state: history[s][i], replay: 1'b0, be: 1'b0});
      end
    end
    rewind_percent = '{default: 0};

    // requests in flight at the step; their jobs are old and come back as rewinds
    m_loose = 1'b1;
    for (int p = 0; p < PORTS; p++) begin
      tt_ready_percent[p] = (p == stall_port) ? 0 : 60;
      for (int n = 0; n < 24; n++) begin
        tt_queue[p].push_back(tt_request(p, step_stream(p, $urandom_range(STEP_STREAMS - 1)), 20));
      end
    end
    repeat (gap) @(posedge clk);
    step_event();
    m_loose = 1'b0;
    for (int p = 0; p < PORTS; p++) begin
      rewind_percent[p] = 30 + $urandom_range(70);
    end
    foreach (expect_row[s]) begin
      m_seq[s] = expect_row[s];
    end
    repeat (40) @(posedge clk);
    tt_ready_percent[stall_port] = 60;
    wait_sequence_end(6);
    drain("step rewind", 40_000);
    for (int p = 0; p < PORTS; p++) begin
      rewind_after_done[p] = 1'b0;
    end
    set_ready(100);
    check_old = 1'b0;
  endtask

  // Old jobs of one stream meet its rewinds in the job stage, behind a work queue kept full by
  // the other ports, so the state bypass is used in both directions.
  task automatic step_same_stream();
    stg_seq_state_t expect_row;
    int n;
    valid_percent = 100;
    set_ready(100);
    check_old = 1'b1;
    for (int i = 0; i < 4; i++) tt_queue[3].push_back(tt_request(3, SOLO_STREAM, 20));
    drain("same stream, frames built before");
    n = history[SOLO_STREAM].size();
    expect_row = history[SOLO_STREAM][n-4];
    for (int i = n - 4; i < n; i++) begin
      rewind_queue[3].push_back('{stream: STREAM_W'(SOLO_STREAM), len: '0,
                                  seq_state: history[SOLO_STREAM][i], replay: 1'b0, be: 1'b0});
    end
    rewind_percent = '{default: 0};
    m_loose = 1'b1;
    for (int p = 0; p < PORTS; p++) begin
      for (int i = 0; i < 12; i++) begin
        tt_queue[p].push_back(tt_request(p, (p == 3) ? SOLO_STREAM :
                                         step_stream(p, $urandom_range(STEP_STREAMS - 1)), 20));
      end
    end
    repeat (10 + $urandom_range(6)) @(posedge clk);
    step_event();
    m_loose = 1'b0;
    rewind_percent = '{default: 100};
    m_seq[SOLO_STREAM] = expect_row;
    wait_sequence_end(0);
    for (int i = 0; i < 3; i++) tt_queue[3].push_back(tt_request(3, SOLO_STREAM, 20));
    drain("same stream rewind");
    rewind_after_done = '{default: 1'b0};
    check_old = 1'b0;
  endtask

  // Replay requests between the calendar requests of every port pass in order with their own
  // attributes. They read no descriptor, drop nothing and leave every stream as it was, so the
  // calendar jobs around them still match the model.
  task automatic replay_interleave();
    int seen;
    int sent;
    valid_percent = 80;
    set_ready(70);
    seen = replay_jobs_seen;
    sent = 0;
    for (int n = 0; n < 30; n++) begin
      for (int p = 0; p < PORTS; p++) begin
        if ($urandom_range(1) == 0) begin
          tt_queue[p].push_back(replay_request(p, 40));
          sent++;
        end else begin
          tt_queue[p].push_back(tt_request(p, pick_stream(p, 1'b0), 40));
        end
      end
    end
    drain("replay between calendar requests");
    if (replay_jobs_seen - seen != sent) begin
      fail($sformatf("replay between calendar requests: %0d replay jobs, want %0d",
                     replay_jobs_seen - seen, sent));
    end
    valid_percent = 100;
    set_ready(100);
  endtask

  // A replay start that names a stream with a number far above its own, and a replay rewind of
  // that stream with an older row and both restart bits, change neither its counter nor its
  // launch mark. The stream's own rewind of a lower number is then written, because no start of
  // the stream carries a number at or above it.
  task automatic replay_events();
    int s;
    int rewinds_before;
    stg_launch_evt_t e;
    stg_seq_state_t stored;
    stg_seq_state_t value;
    valid_percent = 100;
    set_ready(100);
    s = pick_stream(3, 1'b0);
    tt_queue[3].push_back(tt_request(3, s, 10));
    drain("replay events, before");
    stored = m_seq[s];

    e = '0;
    e.port = PORT_W'(1);
    e.stream = STREAM_W'(s);
    e.len = LEN_W'(64);
    e.seq = stored.seq + 32'd1000;
    e.launch = tl;
    e.replay = 1'b1;
    start_queue[1].push_back(e);
    wait_starts();

    // offered in consecutive cycles, so one of them meets the job stage's issue slot
    rewinds_before = replay_rewinds_taken;
    rewind_percent[3] = 100;
    for (int i = 0; i < 4; i++) begin
      value = stored;
      value.seq = stored.seq - 32'(7 + i);
      value.restart = 2'b11;
      rewind_queue[3].push_back('{stream: STREAM_W'(s), len: LEN_W'(64), seq_state: value,
                                  replay: 1'b1, be: 1'b0});
    end
    drain("replay rewind");
    if (replay_rewinds_taken - rewinds_before != 4) begin
      fail($sformatf("replay events: %0d replay rewinds taken, want 4",
                     replay_rewinds_taken - rewinds_before));
    end
    tt_queue[3].push_back(tt_request(3, s, 10));
    drain("after a replay start and rewind");

    stored = m_seq[s];
    value = stored;
    value.seq = stored.seq - 32'd3;
    value.restart = '0;
    rewind_queue[3].push_back('{stream: STREAM_W'(s), len: LEN_W'(64), seq_state: value,
                                replay: 1'b0, be: 1'b0});
    drain("own rewind after a replay start");
    if (!m_start_known[s] || seq_above(value.seq, m_start_mark[s])) m_seq[s] = value;
    for (int i = 0; i < 2; i++) tt_queue[3].push_back(tt_request(3, s, 10));
    drain("after the own rewind");
  endtask

  // Replay requests of every port are in flight at a step, beside old jobs of one stream. The
  // old replay requests still taken become jobs of the old epoch, held and shown as old like
  // calendar items, and their flushes come back as replay rewinds that touch no stream. The
  // stream goes on from its oldest flushed frame, and the ports replay again after the sequence.
  task automatic replay_step();
    stg_seq_state_t expect_row;
    int n;
    int old_before;
    int rewinds_before;
    valid_percent = 100;
    set_ready(100);
    check_old = 1'b1;
    for (int i = 0; i < 4; i++) tt_queue[3].push_back(tt_request(3, SOLO_STREAM, 20));
    drain("replay step, frames built before");
    n = history[SOLO_STREAM].size();
    expect_row = history[SOLO_STREAM][n-4];
    for (int i = n - 4; i < n; i++) begin
      rewind_queue[3].push_back('{stream: STREAM_W'(SOLO_STREAM), len: '0,
                                  seq_state: history[SOLO_STREAM][i], replay: 1'b0, be: 1'b0});
    end
    rewind_percent = '{default: 0};
    old_before = replay_old_jobs_seen;
    rewinds_before = replay_rewinds_taken;
    m_loose = 1'b1;
    for (int p = 0; p < PORTS; p++) begin
      tt_ready_percent[p] = 40;
      for (int i = 0; i < 12; i++) begin
        if (p == 3 && i % 3 == 0) begin
          tt_queue[p].push_back(tt_request(3, SOLO_STREAM, 20));
        end else begin
          tt_queue[p].push_back(replay_request(p, 20));
        end
      end
    end
    repeat (10 + $urandom_range(6)) @(posedge clk);
    step_event();
    m_loose = 1'b0;
    rewind_percent = '{default: 100};
    m_seq[SOLO_STREAM] = expect_row;
    set_ready(100);
    wait_sequence_end(0);
    for (int p = 0; p < PORTS; p++) begin
      for (int i = 0; i < 3; i++) tt_queue[p].push_back(replay_request(p, 20));
    end
    for (int i = 0; i < 3; i++) tt_queue[3].push_back(tt_request(3, SOLO_STREAM, 20));
    drain("replay step");
    rewind_after_done = '{default: 1'b0};
    check_old = 1'b0;
    if (replay_old_jobs_seen == old_before || replay_rewinds_taken == rewinds_before) begin
      fail($sformatf("replay step: %0d old replay jobs, %0d replay rewinds",
                     replay_old_jobs_seen - old_before, replay_rewinds_taken - rewinds_before));
    end
  endtask

  // A replaying port shows the unknown next time (valid, time 0) while its next record header is
  // missing. A stream commit waits for it past the change time and completes once the header is
  // known.
  task automatic replay_unknown_next();
    stg_time_t change;
    int s;
    valid_percent = 100;
    set_ready(100);
    drain("unknown next time, before");
    s = pick_stream(2, 1'b0);
    mark_stream(s);
    cal_next[1] <= '{valid: 1'b1, sched: '0};
    change = time_plus(tl, 32'(CFG.lookahead_ns + 500));
    tl_inc = 32'd20;
    fork
      commit(change, 40_000);
      begin
        wait (m_active);
        while (time_before(tl, time_plus(change, 32'd2000))) @(posedge clk);
        if (!m_active) fail("unknown next time: commit done while the next time was unknown");
        cal_next[1] <= '{valid: 1'b1, sched: time_plus(change, 32'd5000)};
      end
    join
    cal_next[1] <= '0;
    tl_inc = 32'd3;
    drain("unknown next time");
  endtask

  // sequence numbers that run across 2^32, preset by a rewind
  task automatic step_wrap();
    for (int p = 0; p < PORTS; p += 2) begin
      int s;
      stg_seq_state_t row;
      s = step_stream(p, 0);
      row.seq = 32'hFFFF_FFF8 - 32'($urandom_range(4));
      row.inj_phase = 16'd1;
      row.inj_done = 16'd0;
      row.restart = '0;
      rewind_after_done[p] = 1'b1;
      rewind_queue[p].push_back('{stream: STREAM_W'(s), len: '0, seq_state: row,
                                  replay: 1'b0, be: 1'b0});
      drain("wrap preset");
      rewind_after_done[p] = 1'b0;
      m_seq[s] = row;
      m_seq_valid[s] = 1'b1;
    end
  endtask

  function automatic bit old_items_held();
    for (int p = 0; p < PORTS; p++) begin
      for (int i = 0; i < held_items[p].size(); i++) begin
        if (held_items[p][i].epoch != m_epoch) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Rewinds queued on port 0 alone hold a current tt request of port 1 and a background request
  // of port 2 until the last rewind is written. Both are taken in the next two cycles.
  task automatic hold_across_ports();
    stg_seq_state_t row;
    stg_seq_state_t oldest;
    longint offered;
    longint first;
    longint last;
    valid_percent = 100;
    set_ready(100);
    check_old = 1'b1;
    tt_queue[0].push_back(tt_request(0, HOLD_STREAM, 20));
    drain("hold across ports, frame built before");
    row = m_seq[HOLD_STREAM];
    for (int k = 1; k <= 40; k++) begin
      oldest.seq = row.seq - 32'(k);
      oldest.inj_phase = 16'($urandom());
      oldest.inj_done = 16'($urandom());
      oldest.restart = '0;
      rewind_queue[0].push_back('{stream: STREAM_W'(HOLD_STREAM), len: '0, seq_state: oldest,
                                  replay: 1'b0, be: 1'b0});
    end
    rewind_after_done[0] = 1'b1;
    do @(posedge clk); while (!rewind_valid[0]);
    tt_take_cycle[1] = 0;
    be_take_cycle[2] = 0;
    offered = longint'(cycle);
    tt_queue[1].push_back(tt_request(1, pick_stream(1, 1'b0), 20));
    be_queue[2].push_back(be_request(pick_stream(2, 1'b1)));
    while (rewind_queue[0].size() > 0 || rewind_valid[0]) @(posedge clk);
    repeat (20) @(posedge clk);
    first = (tt_take_cycle[1] < be_take_cycle[2]) ? tt_take_cycle[1] : be_take_cycle[2];
    last = (tt_take_cycle[1] > be_take_cycle[2]) ? tt_take_cycle[1] : be_take_cycle[2];
    if (last_rewind_take - offered < 40 || first != last_rewind_take + REWIND_WRITE_CYCLES + 1 ||
        last != first + 1) begin
      fail($sformatf("hold across ports: offered at %0d, last rewind %0d, taken at %0d and %0d",
                     offered, last_rewind_take, tt_take_cycle[1], be_take_cycle[2]));
    end
    m_seq[HOLD_STREAM] = oldest;
    for (int n = 0; n < 2; n++) tt_queue[0].push_back(tt_request(0, HOLD_STREAM, 20));
    drain("hold across ports");
    rewind_after_done[0] = 1'b0;
    check_old = 1'b0;
  endtask

  // A step sequence still running on one port holds current and background requests of every
  // port, because a lane discard of that port reaches its rewind queue a few cycles late.
  task automatic hold_sequence_busy();
    longint released;
    valid_percent = 100;
    set_ready(100);
    step_busy[PORTS-1] <= 1'b1;
    tt_take_cycle[1] = 0;
    be_take_cycle[2] = 0;
    tt_queue[1].push_back(tt_request(1, pick_stream(1, 1'b0), 20));
    be_queue[2].push_back(be_request(pick_stream(2, 1'b1)));
    repeat (60) @(posedge clk);
    if (tt_take_cycle[1] != 0 || be_take_cycle[2] != 0) begin
      fail($sformatf("sequence busy: requests taken at %0d and %0d while a sequence ran",
                     tt_take_cycle[1], be_take_cycle[2]));
    end
    step_busy[PORTS-1] <= 1'b0;
    released = longint'(cycle);
    drain("sequence busy");
    if (tt_take_cycle[1] < released || be_take_cycle[2] < released) begin
      fail($sformatf("sequence busy: released at %0d, taken at %0d and %0d", released,
                     tt_take_cycle[1], be_take_cycle[2]));
    end
  endtask

  // Work taken just before port 0's rewinds are offered is still queued for the job stage when
  // they come, and waits there for them. A frame of the rewound stream taken in that window
  // therefore carries the oldest row.
  task automatic hold_work_in_flight();
    stg_seq_state_t row;
    stg_seq_state_t oldest;
    int taken_before;
    valid_percent = 100;
    set_ready(100);
    check_old = 1'b1;
    tt_queue[0].push_back(tt_request(0, HOLD_STREAM, 20));
    drain("work in flight, frame built before");
    row = m_seq[HOLD_STREAM];
    for (int k = 1; k <= 40; k++) begin
      oldest.seq = row.seq - 32'(k);
      oldest.inj_phase = 16'($urandom());
      oldest.inj_done = 16'($urandom());
      oldest.restart = '0;
      rewind_queue[0].push_back('{stream: STREAM_W'(HOLD_STREAM), len: '0, seq_state: oldest,
                                  replay: 1'b0, be: 1'b0});
    end
    rewind_percent[0] = 0;
    m_seq[HOLD_STREAM] = oldest;
    taken_before = taken_port[1];
    for (int n = 0; n < 16; n++) begin
      tt_queue[1].push_back(tt_request(1, pick_stream(1, 1'b0), 20));
      be_queue[2].push_back(be_request(pick_stream(2, 1'b1)));
    end
    while (taken_port[1] < taken_before + 6) @(posedge clk);
    tt_queue[0].push_back(tt_request(0, HOLD_STREAM, 20));
    while (tt_queue[0].size() > 0) @(posedge clk);
    rewind_after_done[0] = 1'b1;
    drain("work in flight");
    rewind_after_done[0] = 1'b0;
    rewind_percent[0] = 100;
    check_old = 1'b0;
  endtask

  // A commit moves a stream from port 0 to port 1 and completes during a step sequence. Port 1
  // offers requests of the stream from the new copy right after the event word, while port 0's
  // lane still holds back old jobs of the stream. They wait until port 0's old jobs are gone and
  // every rewind is written, and port 1 then goes on from the oldest flushed frame. With staged
  // set, the last three frames built before are flushed too.
  task automatic step_moved_stream(bit staged);
    strm_desc_t d;
    stg_time_t change;
    stg_seq_state_t expect_row;
    int n;
    int got;
    valid_percent = 100;
    set_ready(100);
    check_old = 1'b1;
    d = random_desc(MOVE_STREAM);
    d.port = PORT_W'(0);
    d.be = 1'b0;
    d.start = '0;
    d.stop = '0;
    d.inj_kind = INJ_NONE;
    d.inj_n = 16'd1;
    d.inj_count = 16'd0;
    write_desc(MOVE_STREAM, d);
    mark_stream(MOVE_STREAM);
    commit_soon();
    for (int i = 0; i < 4; i++) tt_queue[0].push_back(tt_request(0, MOVE_STREAM, 20));
    drain("moved stream, frames built before");
    n = history[MOVE_STREAM].size();
    expect_row = m_seq[MOVE_STREAM];
    rewind_percent[0] = 0;
    if (staged) begin
      expect_row = history[MOVE_STREAM][n-3];
      for (int i = n - 3; i < n; i++) begin
        rewind_queue[0].push_back('{stream: STREAM_W'(MOVE_STREAM), len: '0,
                                    seq_state: history[MOVE_STREAM][i], replay: 1'b0, be: 1'b0});
      end
    end

    d.port = PORT_W'(1);
    write_desc(MOVE_STREAM, d);
    mark_stream(MOVE_STREAM);
    change = time_plus(tl, 32'(CFG.lookahead_ns + 300));
    watching = 1'b1;
    watch_stream = '{MOVE_STREAM, -1};
    watched[0].delete();
    tt_ready_percent[0] = 0;
    tt_take_cycle[1] = 0;
    fork
      commit(change, 60_000);
      begin
        wait (m_active);
        m_loose = 1'b1;
        for (int i = 0; i < 10; i++) tt_queue[0].push_back(tt_request(0, MOVE_STREAM, 20));
        repeat (30) @(posedge clk);
        step_event();
        m_loose = 1'b0;
        m_seq[MOVE_STREAM] = expect_row;
        rewind_after_done[0] = 1'b1;
        sched_next[1] = time_plus(change, 32'd10);
        for (int i = 0; i < 4; i++) tt_queue[1].push_back(tt_request(1, MOVE_STREAM, 20));
        repeat (150) @(posedge clk);
        if (tt_take_cycle[1] != 0) fail("moved stream: port 1 taken while port 0 held old jobs");
        tl_inc = 32'd100;
        tt_ready_percent[0] = 60;
      end
    join
    tl_inc = 32'd3;
    drain("moved stream", 40_000);
    if (tt_take_cycle[1] <= last_old_job) begin
      fail($sformatf("moved stream: port 1 taken at %0d, last old job read at %0d",
                     tt_take_cycle[1], last_old_job));
    end
    got = 0;
    for (int i = 0; i < watched[0].size(); i++) begin
      if (watched[0][i].epoch == m_epoch) begin
        if (watched[0][i].seq != expect_row.seq + 32'(got)) begin
          fail($sformatf("moved stream: frame %0d on port 1 carries %0d, want %0d", got,
                         watched[0][i].seq, expect_row.seq + 32'(got)));
        end
        got++;
      end
    end
    if (got != 4) fail($sformatf("moved stream: %0d frames on port 1, want 4", got));
    watching = 1'b0;
    rewind_after_done[0] = 1'b0;
    rewind_percent = '{default: 100};
    check_old = 1'b0;
  endtask

  // Every port has 264 rewinds queued at a step, with old jobs of every port in flight. Old work
  // takes turns with the rewinds and reaches the lanes within the sequence bound, while current
  // and background requests wait for the last rewind and then go on from the oldest rows.
  task automatic rewind_overload();
    stg_seq_state_t oldest[PORTS];
    longint step_cycle;
    int left;
    valid_percent = 100;
    set_ready(100);
    check_old = 1'b1;
    for (int p = 0; p < PORTS; p++) tt_queue[p].push_back(tt_request(p, step_stream(p, 2), 20));
    drain("overload, frames built before");
    for (int p = 0; p < PORTS; p++) begin
      stg_seq_state_t row;
      row = m_seq[step_stream(p, 2)];
      for (int k = 1; k <= 264; k++) begin
        oldest[p].seq = row.seq - 32'(k);
        oldest[p].inj_phase = 16'($urandom());
        oldest[p].inj_done = 16'($urandom());
        oldest[p].restart = '0;
        rewind_queue[p].push_back('{stream: STREAM_W'(step_stream(p, 2)), len: '0,
                                    seq_state: oldest[p], replay: 1'b0, be: 1'b0});
      end
    end
    rewind_percent = '{default: 0};
    m_loose = 1'b1;
    for (int p = 0; p < PORTS; p++) begin
      tt_ready_percent[p] = 30;
      for (int n = 0; n < 24; n++) tt_queue[p].push_back(tt_request(p, step_stream(p, 2), 20));
    end
    repeat (12) @(posedge clk);
    step_event();
    step_cycle = longint'(cycle);
    m_loose = 1'b0;
    rewind_after_done = '{default: 1'b1};
    tt_take_cycle = '{default: 0};
    be_take_cycle = '{default: 0};
    for (int p = 0; p < PORTS; p++) begin
      m_seq[step_stream(p, 2)] = oldest[p];
      for (int n = 0; n < 4; n++) tt_queue[p].push_back(tt_request(p, step_stream(p, 2), 20));
      be_queue[p].push_back(be_request(pick_stream(p, 1'b1)));
    end
    while (old_items_held() && longint'(cycle) - step_cycle <= 2000) @(posedge clk);
    left = 0;
    for (int p = 0; p < PORTS; p++) left += rewind_queue[p].size();
    $display("rewind overload: old work read by the lanes %0d cycles after the step, %0d rewinds left",
             last_old_job - step_cycle, left);
    if (old_items_held()) fail("rewind overload: old tt work still held 2000 cycles after the step");
    if (left < 4 * 150) fail("rewind overload: rewinds ran out before the old work was done");
    while (rewind_queue[0].size() + rewind_queue[1].size() + rewind_queue[2].size() +
           rewind_queue[3].size() > 0 || (|rewind_valid)) @(posedge clk);
    drain("rewind overload", 40_000);
    for (int p = 0; p < PORTS; p++) begin
      if (tt_take_cycle[p] <= last_rewind_take + REWIND_WRITE_CYCLES ||
          be_take_cycle[p] <= last_rewind_take + REWIND_WRITE_CYCLES) begin
        fail($sformatf("rewind overload: port %0d taken at %0d and %0d, last rewind at %0d", p,
                       tt_take_cycle[p], be_take_cycle[p], last_rewind_take));
      end
    end
    rewind_after_done = '{default: 1'b0};
    check_old = 1'b0;
  endtask

  // Starts of other streams on every port at once, so the starts under test wait their turn at
  // the mark memory.
  task automatic filler_starts(int count, logic [PORTS-1:0] ports);
    for (int i = 0; i < count; i++) begin
      for (int p = 0; p < PORTS; p++) begin
        stg_job_t job;
        if (!ports[p]) continue;
        job = '0;
        job.stream = STREAM_W'(FILLER_STREAM + p);
        job.len = LEN_W'(64);
        job.seq = 32'($urandom());
        start_job(p, job);
      end
    end
  endtask

  // The jobs of the watched stream built after the step, checked against the launch mark: none
  // carries a number that was started, and each is above the mark.
  task automatic check_after_step(string name, int s, int want);
    int got;
    got = 0;
    for (int i = 0; i < watched[0].size(); i++) begin
      stg_job_t job;
      job = watched[0][i];
      if (job.epoch != m_epoch) continue;
      got++;
      if (m_start_known[s] && !seq_above(job.seq, m_start_mark[s])) begin
        fail($sformatf("%s: frame %0d after the step carries %h, at or below the mark %h", name,
                       got, job.seq, m_start_mark[s]));
      end
    end
    if (got != want) fail($sformatf("%s: %0d frames after the step, want %0d", name, got, want));
  endtask

  // A commit moves a stream to another port while its last old frames wait on the old one. The
  // new port starts its first new frames, or all of them, the last beside the last old start,
  // and a step then flushes the rest on both ports. The old frames are gaps, and the stream goes
  // on from its oldest new frame not started. With wrap the numbers cross 2^32 between the two
  // ports. With swap the stream moves from port 1 to port 0, so a start of a higher number is
  // recorded first and the lower one beside it meets that write. With skip every second frame
  // skips a number.
  task automatic mark_move_step(int s, bit wrap, int old_started, int new_started, bit swap,
                                bit skip);
    strm_desc_t d;
    stg_time_t change;
    stg_seq_state_t row;
    stg_job_t old_jobs[$];
    stg_job_t new_jobs[$];
    stg_job_t flushed[$];
    string name;
    int old_port;
    int new_port;
    name = $sformatf("mark move, %0d and %0d started%s%s%s", old_started, new_started,
                     wrap ? ", wrap" : "", swap ? ", swap" : "", skip ? ", skip" : "");
    old_port = swap ? 1 : 0;
    new_port = 1 - old_port;
    valid_percent = 100;
    set_ready(100);
    d = random_desc(s);
    d.en = 1'b1;
    d.port = PORT_W'(old_port);
    d.be = 1'b0;
    d.start = '0;
    d.stop = '0;
    d.inj_kind = skip ? INJ_SKIP_SEQ : INJ_NONE;
    d.inj_n = skip ? 16'd2 : 16'd1;
    d.inj_count = 16'd0;
    write_desc(s, d);
    mark_stream(s);
    commit_soon();

    // numbers just below 2^32, preset by a rewind
    if (wrap) begin
      row = '0;
      row.seq = 32'hFFFF_FFFC;
      rewind_after_done[old_port] = 1'b1;
      rewind_queue[old_port].push_back('{stream: STREAM_W'(s), len: '0, seq_state: row,
                                         replay: 1'b0, be: 1'b0});
      drain({name, ", preset"});
      rewind_after_done[old_port] = 1'b0;
      m_seq[s] = row;
      m_seq_valid[s] = 1'b1;
    end

    watching = 1'b1;
    watch_stream = '{s, -1};
    watched[0].delete();
    sched_next[old_port] = tl;
    for (int i = 0; i < 4; i++) tt_queue[old_port].push_back(tt_request(old_port, s, 20));
    drain({name, ", old frames"});
    old_jobs = watched[0];

    d.port = PORT_W'(new_port);
    write_desc(s, d);
    mark_stream(s);
    change = time_plus(tl, 32'(CFG.lookahead_ns + 20_000));
    fork
      commit(change, 60_000);
      begin
        wait (m_active);
        sched_next[new_port] = time_plus(change, 32'd10);
        for (int i = 0; i < 4; i++) tt_queue[new_port].push_back(tt_request(new_port, s, 20));
        while (watched[0].size() < 8) @(posedge clk);
        for (int i = 4; i < 8; i++) new_jobs.push_back(watched[0][i]);

        // starts of other streams on every port first, and the old port's late ones padded so
        // that the last old and new starts are recorded in the same cycle
        filler_starts(2, '1);
        filler_starts(new_started - old_started, PORTS'(1) << old_port);
        for (int i = 0; i < old_started; i++) start_job(old_port, old_jobs[i]);
        for (int i = 0; i < new_started; i++) start_job(new_port, new_jobs[i]);
        wait_starts();
        if (!m_start_known[s] || m_start_mark[s] !== new_jobs[new_started-1].seq) begin
          fail($sformatf("%s: model mark %h, want %h", name, m_start_mark[s],
                         new_jobs[new_started-1].seq));
        end

        step_event();
        step_busy <= step_busy | 4'b0011;
        for (int i = old_started; i < 4; i++) flushed.push_back(old_jobs[i]);
        for (int i = new_started; i < 4; i++) flushed.push_back(new_jobs[i]);
        row = rewound_row(s, flushed);
        if ((new_started == 4) ? (row !== m_seq[s]) :
            (row.seq !== new_jobs[new_started].seq_state.seq)) begin
          fail($sformatf("%s: model goes on from %h", name, row.seq));
        end
        foreach (flushed[i]) begin
          rewind_queue[(i < 4 - old_started) ? old_port : new_port].push_back(
            '{stream: STREAM_W'(s), len: '0, seq_state: flushed[i].seq_state,
              replay: 1'b0, be: 1'b0});
        end
        m_seq[s] = row;
        for (int i = 0; i < 3; i++) tt_queue[new_port].push_back(tt_request(new_port, s, 20));
        rewinds_in_sequence(4'b0011);
        while (watched[0].size() < 11) @(posedge clk);
        tl_inc = 32'd100;
      end
    join
    tl_inc = 32'd3;
    drain(name, 40_000);
    check_after_step(name, s, 3);
    watching = 1'b0;
    rewind_percent = '{default: 100};
  endtask

  // A step flushes the first frame of a newly committed descriptor copy together with the last
  // old frame before it. The next frame of the new copy restarts injection. With old_after, an
  // old frame is built first and goes on from the restored counters.
  task automatic injection_restart_step(int s, bit old_after);
    strm_desc_t d;
    stg_time_t change;
    stg_seq_state_t row;
    stg_job_t flushed[$];
    stg_job_t after[$];
    logic [SEQ_W-1:0] first;
    string name;
    string want;
    string seen;
    name = old_after ? "injection restart step, old frame first" : "injection restart step";
    valid_percent = 100;
    set_ready(100);
    d = random_desc(s);
    d.en = 1'b1;
    d.port = PORT_W'(2);
    d.be = 1'b0;
    d.start = '0;
    d.stop = '0;
    d.inj_kind = INJ_BAD_FCS;
    d.inj_n = 16'd3;
    d.inj_count = 16'd0;
    write_desc(s, d);
    mark_stream(s);
    commit_soon();

    // four frames of the first copy, all started
    watching = 1'b1;
    watch_stream = '{s, -1};
    watched[0].delete();
    sched_next[2] = tl;
    for (int i = 0; i < 4; i++) tt_queue[2].push_back(tt_request(2, s, 20));
    drain({name, ", first copy"});
    first = watched[0][0].seq;
    for (int i = 0; i < 4; i++) start_job(2, watched[0][i]);

    // The new copy injects every second frame, once. Two old and two new frames are built, the
    // first old one starts, and the step flushes the other three.
    d.inj_n = 16'd2;
    d.inj_count = 16'd1;
    write_desc(s, d);
    mark_stream(s);
    change = time_plus(tl, 32'(CFG.lookahead_ns + 20_000));
    fork
      commit(change, 60_000);
      begin
        wait (m_active);
        sched_next[2] = time_plus(tl, 32'(CFG.lookahead_ns));
        for (int i = 0; i < 2; i++) tt_queue[2].push_back(tt_request(2, s, 20));
        sched_next[2] = time_plus(change, 32'd10);
        for (int i = 0; i < 2; i++) tt_queue[2].push_back(tt_request(2, s, 20));
        while (watched[0].size() < 8) @(posedge clk);
        start_job(2, watched[0][4]);
        wait_starts();
        if (watched[0][6].seq_state.restart == '0) begin
          fail({name, ": the first new frame reports no restart"});
        end

        step_event();
        step_busy <= step_busy | 4'b0100;
        flushed = '{watched[0][5], watched[0][6], watched[0][7]};
        row = rewound_row(s, flushed);
        foreach (flushed[i]) begin
          rewind_queue[2].push_back('{stream: STREAM_W'(s), len: '0,
                                      seq_state: flushed[i].seq_state, replay: 1'b0, be: 1'b0});
        end
        m_seq[s] = row;
        if (old_after) begin
          sched_next[2] = time_plus(tl, 32'(CFG.lookahead_ns));
          tt_queue[2].push_back(tt_request(2, s, 20));
        end
        sched_next[2] = time_plus(change, 32'd10);
        for (int i = 0; i < 4; i++) tt_queue[2].push_back(tt_request(2, s, 20));
        rewinds_in_sequence(4'b0100);
        while (watched[0].size() < (old_after ? 13 : 12)) @(posedge clk);
        tl_inc = 32'd100;
      end
    join
    tl_inc = 32'd3;
    drain(name, 40_000);
    watching = 1'b0;
    rewind_percent = '{default: 100};

    // Frames 1 to 4 inject at the third. Frame 5 starts and frame 6 injects, then frames 7 and 8
    // are the new copy's first two. After the step frame 6 is rebuilt from its own counters, and
    // the new copy starts its schedule again, injecting at its second frame only.
    for (int i = 0; i < watched[0].size(); i++) begin
      if (watched[0][i].epoch == m_epoch) after.push_back(watched[0][i]);
    end
    want = old_after ? "1 0 1 0 0" : "0 1 0 0";
    seen = "";
    foreach (after[i]) begin
      seen = {seen, (i == 0) ? "" : " ", after[i].bad_fcs ? "1" : "0"};
      if (after[i].seq !== first + 32'(5 + i)) begin
        fail($sformatf("%s: frame %0d after the step carries %0d, want %0d", name, i,
                       after[i].seq - first, 5 + i));
      end
    end
    if (seen != want) fail($sformatf("%s: bad FCS at %s, want %s", name, seen, want));
    if (after.size() > 1 && after[old_after ? 1 : 0].seq_state.restart == '0) begin
      fail({name, ": the first new frame after the step did not restart its counters"});
    end
    check_after_step(name, s, old_after ? 5 : 4);
  endtask

  // positions (from 1) of the jobs that carry a skipped sequence number
  function automatic string skip_positions(int w);
    string text;
    text = "";
    for (int j = 1; j < watched[w].size(); j++) begin
      if (watched[w][j].seq - watched[w][j-1].seq == 2) begin
        text = {text, $sformatf(" %0d", j + 1)};
      end else if (watched[w][j].seq - watched[w][j-1].seq != 1) begin
        text = {text, $sformatf(" gap@%0d", j + 1)};
      end
    end
    return text;
  endfunction

  // A commit moves the start time of a stream past its change time, so its requests up to the
  // start are dropped and its copy stays unused. The next commit of the stream changes the
  // payload mode at a later change time. The first job from the unused copy, taken before or
  // after that commit starts, restarts the build state, and so does the first job after it.
  task automatic first_use_under_next_commit();
    strm_desc_t d;
    stg_time_t change;
    stg_time_t start;
    int s;
    int seeds_before;
    s = pick_stream(0, 1'b0);
    valid_percent = 100;
    set_ready(100);
    for (int k = 0; k < 12; k++) begin
      drain("before the first use");

      // running state, away from the seed
      d = m_desc[s][m_version[s]];
      d.en = 1'b1;
      d.start = '0;
      d.stop = '0;
      d.pay_mode = 3'd3;
      d.len_mode = 2'd1;
      d.len_max = LEN_W'(int'(d.len_min) + 40);
      write_desc(s, d);
      mark_stream(s);
      commit_soon();
      sched_next[0] = tl;
      for (int i = 0; i < 3; i++) begin
        tt_queue[0].push_back(tt_request(0, s, 50));
      end
      drain("state before the start moves");

      // start time ahead of the change time
      change = time_plus(tl, 32'd1000);
      start = time_plus(change, 32'd2000);
      d.start = start;
      write_desc(s, d);
      mark_stream(s);
      sched_next[0] = change;
      fork
        commit(change);
        begin
          wait (m_active);
          for (int i = 0; i < 3; i++) begin
            tt_queue[0].push_back(tt_request(0, s, 400));
          end
        end
      join
      drain("requests before the start time");

      // next commit of the stream, met by the first request from the unused copy
      d.pay_mode = 3'd4;
      write_desc(s, d);
      mark_stream(s);
      sched_next[0] = start;
      change = time_plus(start, 32'd3000);
      seeds_before = cover_seed;
      if (k < 8) begin
        tt_queue[0].push_back(tt_request(0, s, 50));
        repeat (k) @(posedge clk);
      end
      fork
        commit(change);
        begin
          if (k >= 8) begin
            wait (m_active);
            repeat (k - 8) @(posedge clk);
            tt_queue[0].push_back(tt_request(0, s, 50));
          end
          tt_queue[0].push_back(tt_request(0, s, 50));
          sched_next[0] = change;
          tt_queue[0].push_back(tt_request(0, s, 50));
          tt_queue[0].push_back(tt_request(0, s, 50));
        end
      join
      drain("first use under the next commit");
      if (cover_seed - seeds_before != 2) begin
        fail($sformatf("first use under the next commit: %0d restarts, want 2",
                       cover_seed - seeds_before));
      end
    end
  endtask

  // A commit moves a prbs stream to another port in incrementing byte mode. The first job from
  // the new copy is built before a job of the old copy, which then starts its payload register
  // from the initial state.
  task automatic prbs_after_other_mode();
    strm_desc_t d;
    strm_desc_t moved;
    stg_time_t change;
    int s;
    s = pick_stream(0, 1'b0);
    valid_percent = 100;
    set_ready(100);
    drain("before the port move");
    d = m_desc[s][m_version[s]];
    d.en = 1'b1;
    d.start = '0;
    d.stop = '0;
    d.pay_mode = 3'd3;
    write_desc(s, d);
    mark_stream(s);
    commit_soon();
    sched_next[0] = tl;
    for (int i = 0; i < 3; i++) begin
      tt_queue[0].push_back(tt_request(0, s, 50));
    end
    drain("prbs state before the port move");

    moved = d;
    moved.port = PORT_W'(1);
    moved.pay_mode = 3'd4;
    write_desc(s, moved);
    mark_stream(s);
    change = time_plus(tl, 32'd3000);
    fork
      commit(change);
      begin
        wait (m_active);
        sched_next[1] = change;
        tt_queue[1].push_back(tt_request(1, s, 50));
        while (tt_queue[1].size() > 0) @(posedge clk);
        repeat (20) @(posedge clk);
        sched_next[0] = tl;
        tt_queue[0].push_back(tt_request(0, s, 50));
        tt_queue[0].push_back(tt_request(0, s, 50));
      end
    join
    drain("old copy after the new one");

    write_desc(s, d);
    mark_stream(s);
    commit_soon();
  endtask

  // A commit moves a prbs-7 stream to another port as prbs-15. Two jobs of the new copy are built
  // before a job of the old copy, which starts from the prbs-7 initial state because the saved
  // count was made for order 15. The next job of the new copy starts from the prbs-15 initial
  // state for the same reason.
  task automatic prbs_order_after_move();
    strm_desc_t d;
    strm_desc_t moved;
    stg_time_t change;
    int s;
    int seeds_before;
    s = pick_stream(0, 1'b0);
    valid_percent = 100;
    set_ready(100);
    drain("before the order change");
    d = m_desc[s][m_version[s]];
    d.en = 1'b1;
    d.start = '0;
    d.stop = '0;
    d.pay_mode = 3'd0;
    d.len_mode = 2'd0;
    d.len_min = 14'd100;
    d.inj_kind = INJ_NONE;
    write_desc(s, d);
    mark_stream(s);
    commit_soon();
    sched_next[0] = tl;
    for (int i = 0; i < 3; i++) begin
      tt_queue[0].push_back(tt_request(0, s, 50));
    end
    drain("prbs-7 state before the move");

    moved = d;
    moved.port = PORT_W'(1);
    moved.pay_mode = 3'd1;
    write_desc(s, moved);
    mark_stream(s);
    change = time_plus(tl, 32'd3000);
    seeds_before = cover_seed;
    watching = 1'b1;
    watch_stream[0] = s;
    watch_stream[1] = -1;
    watched[0].delete();
    fork
      commit(change);
      begin
        wait (m_active);
        sched_next[1] = change;
        tt_queue[1].push_back(tt_request(1, s, 50));
        tt_queue[1].push_back(tt_request(1, s, 50));
        while (tt_queue[1].size() > 0) @(posedge clk);
        repeat (60) @(posedge clk);
        sched_next[0] = tl;
        tt_queue[0].push_back(tt_request(0, s, 50));
        while (tt_queue[0].size() > 0) @(posedge clk);
        repeat (60) @(posedge clk);
        tt_queue[1].push_back(tt_request(1, s, 50));
      end
    join
    drain("old prbs-7 job after new prbs-15 jobs");
    watching = 1'b0;
    if (watched[0].size() != 4) begin
      fail($sformatf("order change: %0d jobs of stream %0d, want 4", watched[0].size(), s));
    end else begin
      if (watched[0][2].prbs !== PRBS_W'(7'h7F)) begin
        fail($sformatf("order change: old prbs-7 job starts from %h, want the initial state",
                       watched[0][2].prbs));
      end
      if (watched[0][3].prbs !== PRBS_W'(15'h7FFF)) begin
        fail($sformatf("order change: prbs-15 job after it starts from %h, want the initial state",
                       watched[0][3].prbs));
      end
    end
    if (cover_seed - seeds_before != 1) begin
      fail($sformatf("order change: %0d restarts, want 1", cover_seed - seeds_before));
    end

    write_desc(s, d);
    mark_stream(s);
    commit_soon();
  endtask

  // Numbers of the watched stream in the order of the jobs' reference times, which for a stream
  // that changes class or port near the change time is the order of its frames on the wire. Time
  // triggered jobs of an earlier epoch were flushed.
  task automatic check_reference_order(string phase, int min_jobs);
    stg_job_t jobs[$];
    jobs = watched[0].find(j) with (j.be || j.epoch == m_epoch);
    jobs.sort(j) with ({j.sched.sec, j.sched.ns});
    if (jobs.size() < min_jobs) begin
      fail($sformatf("%s: %0d jobs of stream %0d, want at least %0d", phase, jobs.size(),
                     watch_stream[0], min_jobs));
    end
    for (int i = 1; i < jobs.size(); i++) begin
      if (jobs[i].seq != jobs[i-1].seq + 32'd1) begin
        fail($sformatf("%s: %s job at %0d.%09d carries %0d after %0d", phase,
                       jobs[i].be ? "be" : "tt", jobs[i].sched.sec, jobs[i].sched.ns, jobs[i].seq,
                       jobs[i-1].seq));
        break;
      end
    end
  endtask

  // A background stream of port 2 is committed to the time-triggered class or to another port
  // while its slot keeps asking. Requests of the new copy come from a lookahead before the change
  // time, as a calendar sends them, or from the change time on for background on another port.
  // The stream's numbers must rise by one in the order of the reference times, so background
  // requests of the old copy in the lookahead before the change time are dropped. A change that
  // keeps the stream in port 2's background class drops nothing. With a step, every time-triggered
  // job of the new copy made by then is flushed, the counter is rewound to the first of them, and
  // the calendar sends the requests again. With starts, the background frames and the first
  // time-triggered frame start before the step.
  task automatic leave_background(int new_port, bit new_be, bit with_step = 1'b0,
                                  bit with_starts = 1'b0);
    strm_desc_t d;
    strm_desc_t moved;
    stg_time_t change;
    stg_time_t sched;
    int s;
    int drops_before;
    s = pick_stream(2, 1'b1);
    valid_percent = 100;
    set_ready(100);
    drain("before the class change");
    d = m_desc[s][m_version[s]];
    d.en = 1'b1;
    d.be = 1'b1;
    d.port = PORT_W'(2);
    d.start = '0;
    d.stop = '0;
    d.len_mode = 2'd0;
    d.len_min = 14'd64;
    d.inj_kind = INJ_NONE;
    write_desc(s, d);
    mark_stream(s);
    commit_soon();

    moved = d;
    moved.port = PORT_W'(new_port);
    moved.be = new_be;
    moved.pay_mode = 3'd4;
    write_desc(s, moved);
    mark_stream(s);
    change = time_plus(tl, 32'(CFG.lookahead_ns + 900));
    drops_before = cover_leaving_drop;
    watching = 1'b1;
    watch_stream[0] = s;
    watch_stream[1] = -1;
    watched[0].delete();
    fork
      commit(change);
      begin
        // the slot of port 2 asks from before the lookahead until past the change time
        while (time_before(tl, time_plus(change, 32'd400))) begin
          if (be_queue[2].size() < 2) be_queue[2].push_back(be_request(s));
          @(posedge clk);
        end
      end
      begin
        wait (m_active);
        if (new_be) begin
          while (time_before(tl, time_minus(change, 32'd200))) @(posedge clk);
          while (time_before(tl, time_plus(change, 32'd400))) begin
            if (be_queue[new_port].size() < 2) be_queue[new_port].push_back(be_request(s));
            @(posedge clk);
          end
        end else begin
          // as the calendar does, a request leaves once the lookahead passes its time
          sched = change;
          for (int i = 0; i < 8; i++) begin
            while (time_before(time_plus(tl, 32'(CFG.lookahead_ns)), sched)) @(posedge clk);
            tt_queue[new_port].push_back('{stream: STREAM_W'(s), sched: sched, epoch: m_epoch, replay: 1'b0, rp: '0});
            sched = time_plus(sched, 32'd60);
          end
          if (with_step) leave_background_step(s, new_port, change, with_starts);
        end
      end
    join
    drain("background class change", 40_000);
    watching = 1'b0;
    check_reference_order($sformatf("background to %s on port %0d", new_be ? "be" : "tt",
                                    new_port), 8);
    if ((cover_leaving_drop == drops_before) != (new_be && new_port == 2)) begin
      fail($sformatf("background to %s on port %0d: %0d requests dropped before the change time",
                     new_be ? "be" : "tt", new_port, cover_leaving_drop - drops_before));
    end

    write_desc(s, d);
    mark_stream(s);
    commit_soon();
  endtask

  // A time-triggered stream of port 1 is committed to background on port 1 or on another port
  // while an old-copy frame below the change time still waits to start on port 1, as a late frame
  // behind a jumbo frame does. The staged frame is shown on the stage bound of port 1 for the same
  // port and on its lane bound for another port, with the calendar's next request past the change
  // time behind it. Background requests of the new copy are dropped until the frame starts, and
  // the commit is not done before then. A frame of port 0 waiting below the change time then holds
  // the commit but drops nothing. The stream's numbers rise by one in build order.
  task automatic leave_time_triggered(int new_port);
    localparam int unsigned OLD_PORT = 1;
    localparam int unsigned OTHER_PORT = 0;
    localparam int unsigned REQUESTS = 6;
    strm_desc_t d;
    strm_desc_t moved;
    stg_time_t change;
    stg_time_t sched;
    stg_next_t waiting;
    string phase;
    int s;
    int drops_before;
    int be_jobs;
    int tt_jobs;
    s = LEAVE_TT_STREAM;
    phase = $sformatf("time-triggered to be on port %0d", new_port);
    valid_percent = 100;
    set_ready(100);
    drain({"before ", phase});
    d = random_desc(s);
    d.en = 1'b1;
    d.be = 1'b0;
    d.port = PORT_W'(OLD_PORT);
    d.start = '0;
    d.stop = '0;
    d.len_mode = 2'd0;
    d.len_min = 14'd64;
    d.inj_kind = INJ_NONE;
    write_desc(s, d);
    mark_stream(s);
    commit_soon();

    moved = d;
    moved.be = 1'b1;
    moved.port = PORT_W'(new_port);
    moved.pay_mode = 3'd4;
    write_desc(s, moved);
    mark_stream(s);
    change = time_plus(tl, 32'(CFG.lookahead_ns + 900));
    watching = 1'b1;
    watch_stream = '{s, -1};
    watched[0].delete();
    fork
      commit(change, 60_000);
      begin
        wait (m_active);

        // old-copy frames below the change time, the last of them left waiting to start
        sched = time_minus(change, 32'd600);
        for (int i = 0; i < 4; i++) begin
          tt_queue[OLD_PORT].push_back('{stream: STREAM_W'(s), sched: sched, epoch: m_epoch, replay: 1'b0, rp: '0});
          sched = time_plus(sched, 32'd100);
        end
        while (tt_queue[OLD_PORT].size() > 0 || tt_req_valid[OLD_PORT] ||
               exp_tt[OLD_PORT].size() > 0) begin
          @(posedge clk);
        end
        waiting = '{valid: 1'b1, sched: sched};
        if (new_port == OLD_PORT) stage_next[OLD_PORT] <= waiting;
        else lane_next[OLD_PORT] <= waiting;
        cal_next[OLD_PORT] <= '{valid: 1'b1, sched: time_plus(change, 32'(CFG.lookahead_ns))};

        // new-copy requests once the time passes the change time
        while (time_before(tl, time_plus(change, 32'd30))) @(posedge clk);
        drops_before = got_drops[new_port];
        for (int i = 0; i < REQUESTS; i++) be_queue[new_port].push_back(be_request(s));
        while (be_queue[new_port].size() > 0 || be_req_valid[new_port]) @(posedge clk);
        repeat (10) @(posedge clk);
        if (got_drops[new_port] - drops_before != REQUESTS) begin
          fail($sformatf("%s: %0d of %0d requests dropped while an old frame waited", phase,
                         got_drops[new_port] - drops_before, REQUESTS));
        end

        // every other condition of the commit holds well before this point
        while (time_before(tl, time_plus(change, 32'(CFG.lookahead_ns + 300)))) @(posedge clk);
        if (!m_active) begin
          fail($sformatf("%s: commit done while an old frame below the change time waited",
                         phase));
        end

        // the old frame starts, and a frame of another port waits below the change time
        stage_next[OTHER_PORT] <= '{valid: 1'b1, sched: time_minus(change, 32'd50)};
        stage_next[OLD_PORT] <= '0;
        lane_next[OLD_PORT] <= '0;
        repeat (8) @(posedge clk);
        for (int i = 0; i < REQUESTS; i++) be_queue[new_port].push_back(be_request(s));
        while (be_queue[new_port].size() > 0 || be_req_valid[new_port]) @(posedge clk);
        repeat (40) @(posedge clk);
        if (!m_active) begin
          fail($sformatf("%s: commit done while a port 0 frame below the change time waited",
                         phase));
        end

        // the last waiting frame starts, and the commit ends within a few cycles
        stage_next[OTHER_PORT] <= '0;
        repeat (40) @(posedge clk);
        if (m_active) begin
          fail($sformatf("%s: commit not done 40 cycles after the waiting frames started", phase));
        end
        cal_next[OLD_PORT] <= '0;
        for (int i = 0; i < REQUESTS; i++) be_queue[new_port].push_back(be_request(s));
      end
    join
    drain(phase, 40_000);
    watching = 1'b0;

    // build order
    be_jobs = 0;
    tt_jobs = 0;
    foreach (watched[0][i]) begin
      if (watched[0][i].be) be_jobs++;
      else tt_jobs++;
      if (i > 0 && watched[0][i].seq != watched[0][i-1].seq + 32'd1) begin
        fail($sformatf("%s: %s job carries %0d after %0d", phase, watched[0][i].be ? "be" : "tt",
                       watched[0][i].seq, watched[0][i-1].seq));
        break;
      end
      if (i > 0 && watched[0][i-1].be && !watched[0][i].be) begin
        fail($sformatf("%s: old-copy job built after a new-copy job", phase));
        break;
      end
    end
    if (tt_jobs != 4 || be_jobs != 2 * REQUESTS) begin
      fail($sformatf("%s: %0d tt and %0d be jobs, want 4 and %0d", phase, tt_jobs, be_jobs,
                     2 * REQUESTS));
    end

    write_desc(s, d);
    mark_stream(s);
    commit_soon();
  endtask

  // Flush every time-triggered job of the stream made so far, as a step does, and send the
  // requests again once the rewinds are written.
  // The specification counts background starts in the launch mark as well. Every background
  // frame of the stream was built before its time-triggered ones, so with starts the flushed
  // frames are no gaps and the stream goes on from the first time-triggered frame not started.
  task automatic leave_background_step(int s, int port, stg_time_t change, bit with_starts);
    stg_flush_evt_t flushed[$];
    stg_job_t flushed_jobs[$];
    stg_seq_state_t row;
    stg_time_t sched;
    int started;
    while (tt_queue[port].size() > 0 || tt_req_valid[port] || exp_tt[port].size() > 0) begin
      @(posedge clk);
    end
    started = -1;
    if (with_starts) begin
      for (int i = 0; i < watched[0].size(); i++) begin
        if (watched[0][i].be) begin
          start_job(2, watched[0][i]);
        end else if (started < 0) begin
          started = i;
          start_job(port, watched[0][i]);
        end
      end
      wait_starts();
      if (started < 0 || !watched[0][0].be || !m_start_known[s]) begin
        fail("background to tt with starts: no background and time-triggered starts");
        return;
      end
    end
    step_busy[port] <= 1'b1;
    step_event();
    for (int i = 0; i < watched[0].size(); i++) begin
      if (!watched[0][i].be && i != started) begin
        flushed_jobs.push_back(watched[0][i]);
        flushed.push_back('{stream: STREAM_W'(s), len: watched[0][i].len,
                            seq_state: watched[0][i].seq_state, replay: 1'b0, be: 1'b0});
      end
    end
    if (flushed.size() == 0) begin
      fail("background to tt with a step: no job of the new copy before the step");
      return;
    end
    row = rewound_row(s, flushed_jobs);
    if (row.seq !== flushed[0].seq_state.seq) begin
      fail($sformatf("background to tt with a step: model goes on from %0d, not %0d", row.seq,
                     flushed[0].seq_state.seq));
    end
    m_seq[s] = flushed[0].seq_state;

    // the frame that started stays in the stream's order
    if (started >= 0) watched[0][started].epoch = m_epoch;
    flushed.shuffle();
    foreach (flushed[i]) rewind_queue[port].push_back(flushed[i]);
    while (rewind_queue[port].size() > 0 || rewind_valid[port]) @(posedge clk);
    repeat (REWIND_WRITE_CYCLES + 2) @(posedge clk);
    step_busy[port] <= 1'b0;
    if (time_at_or_after(tl, change)) begin
      fail("background to tt with a step: the step came after the change time");
    end
    sched = change;
    for (int i = 0; i < 8; i++) begin
      if (!with_starts || i > 0) begin
        tt_queue[port].push_back('{stream: STREAM_W'(s), sched: sched, epoch: m_epoch,
                                   replay: 1'b0, rp: '0});
      end
      sched = time_plus(sched, 32'd60);
    end
  endtask

  // A skip stream with its injection count used up is committed again unchanged, so its
  // counters restart and the skips come back. A second skip stream, not marked in that commit,
  // keeps its phase across it.
  task automatic injection_restart();
    strm_desc_t d_marked;
    strm_desc_t d_kept;
    string want;
    string seen;

    watch_stream[0] = pick_stream(2, 1'b0);
    do begin
      watch_stream[1] = pick_stream(2, 1'b0);
    end while (watch_stream[1] == watch_stream[0]);
    d_marked = m_desc[watch_stream[0]][m_version[watch_stream[0]]];
    d_marked.en = 1'b1;
    d_marked.start = '0;
    d_marked.stop = '0;
    d_marked.inj_kind = INJ_SKIP_SEQ;
    d_marked.inj_n = 16'd2;
    d_marked.inj_count = 16'd5;
    d_kept = m_desc[watch_stream[1]][m_version[watch_stream[1]]];
    d_kept.en = 1'b1;
    d_kept.start = '0;
    d_kept.stop = '0;
    d_kept.inj_kind = INJ_SKIP_SEQ;
    d_kept.inj_n = 16'd3;
    d_kept.inj_count = 16'd0;

    // both streams start their counters from the first commit
    write_desc(watch_stream[0], d_marked);
    mark_stream(watch_stream[0]);
    write_desc(watch_stream[1], d_kept);
    mark_stream(watch_stream[1]);
    commit_soon();

    watched[0].delete();
    watched[1].delete();
    watching = 1'b1;
    valid_percent = 100;
    set_ready(100);
    sched_next[2] = tl;
    for (int i = 0; i < 12; i++) begin
      tt_queue[2].push_back(tt_request(2, watch_stream[0], 30));
      if (i < 4) begin
        tt_queue[2].push_back(tt_request(2, watch_stream[1], 30));
      end
    end
    drain("injection count used up");

    // the unchanged descriptor committed again, the second stream not marked
    write_desc(watch_stream[0], d_marked);
    mark_stream(watch_stream[0]);
    commit_soon();

    sched_next[2] = tl;
    for (int i = 0; i < 6; i++) begin
      tt_queue[2].push_back(tt_request(2, watch_stream[0], 30));
      if (i < 5) begin
        tt_queue[2].push_back(tt_request(2, watch_stream[1], 30));
      end
    end
    drain("injection restart");
    watching = 1'b0;

    if (watched[0].size() != 18 || watched[1].size() != 9) begin
      fail($sformatf(
           "injection restart: %0d and %0d jobs seen, want 18 and 9",
           watched[0].size(),
           watched[1].size()
           ));
      return;
    end
    want = " 2 4 6 8 10 14 16 18";
    seen = skip_positions(0);
    if (seen != want) begin
      fail($sformatf("marked stream %0d skipped at%s, want%s", watch_stream[0], seen, want));
    end
    want = " 3 6 9";
    seen = skip_positions(1);
    if (seen != want) begin
      fail($sformatf("unmarked stream %0d skipped at%s, want%s", watch_stream[1], seen, want));
    end

    // The state reported for a rewind holds the counters in force before each frame. The first
    // frame of a copy restarts them, and reports that restart beside the counters it found, which
    // after twelve frames at every second one are five injections and a phase of zero.
    if (watched[0][0].seq_state.restart == '0 || watched[1][0].seq_state.restart == '0) begin
      fail("injection counters did not restart with the first commit");
    end
    if (watched[0][12].seq_state.restart == '0 || watched[0][12].seq_state.inj_phase != 0 ||
        watched[0][12].seq_state.inj_done != 5) begin
      fail($sformatf(
           "marked stream reports restart %b, phase %0d, %0d injections after its commit",
           watched[0][12].seq_state.restart,
           watched[0][12].seq_state.inj_phase,
           watched[0][12].seq_state.inj_done
           ));
    end
    if (watched[1][4].seq_state.inj_phase != 1 || watched[1][4].seq_state.inj_done != 1) begin
      fail($sformatf(
           "unmarked stream reports phase %0d, %0d injections after the commit",
           watched[1][4].seq_state.inj_phase,
           watched[1][4].seq_state.inj_done
           ));
    end
  endtask

  task automatic register_checks();
    logic [31:0] rdata;
    strm_desc_t d;
    int s;
    s = 7;
    d = m_desc[s][!m_version[s]];
    host_write(desc_addr(s, D_LEN_MIN), 32'd63, 1'b1);
    host_write(desc_addr(s, D_LEN_MAX), 32'd9217, 1'b1);
    host_write(desc_addr(s, D_LEN_MAX), 32'd9216);
    host_read(desc_addr(s, D_LEN_MAX), rdata);
    if (rdata != 32'd9216) fail($sformatf("LEN_MAX read %0d", rdata));
    host_write(desc_addr(s, D_PAY_WORD), 32'hA5A5_0001);
    host_read(desc_addr(s, D_PAY_WORD), rdata);
    if (rdata != 32'hA5A5_0001) fail($sformatf("PAY_WORD read %h", rdata));
    host_read(desc_addr(s, 'h3C), rdata, 1'b1);
    // an index past the build in the named field, which the full build's streams and templates fill
    if (CFG.streams < (1 << STREAM_W)) begin
      host_write(REG_ADDR_W'(WIN_STRM_CTRL_BASE + M_MARK_STREAM), 32'(CFG.streams), 1'b1);
    end
    if (CFG.templates < (1 << TMPL_W)) begin
      host_write(REG_ADDR_W'(WIN_STRM_CTRL_BASE + M_MARK_TEMPLATE), 32'(CFG.templates), 1'b1);
    end
    host_write(REG_ADDR_W'(WIN_STRM_CTRL_BASE + M_MARK_STREAM), 32'd9);
    host_write(REG_ADDR_W'(WIN_STRM_CTRL_BASE + M_MARK_STREAM), 32'd9);
    host_write(REG_ADDR_W'(WIN_STRM_CTRL_BASE + M_MARK_TEMPLATE), 32'd3);
    host_read(REG_ADDR_W'(WIN_STRM_CTRL_BASE + M_MARK_COUNT), rdata);
    if (rdata != {16'd1, 16'd1}) fail($sformatf("mark count %h", rdata));
    host_write(REG_ADDR_W'(WIN_STRM_CTRL_BASE + M_MARK_CLEAR), 32'd0);
    host_read(REG_ADDR_W'(WIN_STRM_CTRL_BASE + M_MARK_COUNT), rdata);
    if (rdata != 32'd0) fail($sformatf("mark count after clear %h", rdata));
    host_read(REG_ADDR_W'(WIN_STRM_CTRL_BASE + 'h14), rdata, 1'b1);
    host_read(REG_ADDR_W'(WIN_STRM_CTRL_BASE + 'h7C), rdata, 1'b1);
    host_write(REG_ADDR_W'(WIN_STRM_CTRL_BASE + M_TMPL_BUSY_ANY), 32'd0, 1'b1);
    host_write(REG_ADDR_W'(WIN_STRM_CTRL_BASE + M_TMPL_BUSY + 4), 32'd0, 1'b1);
    host_read(REG_ADDR_W'(WIN_STRM_CTRL_BASE + M_TMPL_BUSY + 4 * (CFG.templates / 32) - 4), rdata);
    if (rdata != 32'd0) fail($sformatf("last busy word %h with no template busy", rdata));
    host_read(REG_ADDR_W'(WIN_STRM_CTRL_BASE + M_TMPL_BUSY + 4 * (CFG.templates / 32)), rdata,
              1'b1);
    host_write(REG_ADDR_W'(WIN_MODDEF_BASE + 2 * MODDEF_STRIDE + MODDEF_SLOT_STRIDE + F_STEP),
               32'h0BAD_F00D);
    host_read(REG_ADDR_W'(WIN_MODDEF_BASE + 2 * MODDEF_STRIDE + MODDEF_SLOT_STRIDE + F_STEP),
              rdata);
    if (rdata != 32'h0BAD_F00D) fail($sformatf("F_STEP read %h", rdata));
    host_write(REG_ADDR_W'(WIN_LIST_BASE + 5 * LIST_STRIDE + 7 * LIST_SLOT_STRIDE + 15 * 4),
               32'hFEED_0005);
    host_read(REG_ADDR_W'(WIN_LIST_BASE + 5 * LIST_STRIDE + 7 * LIST_SLOT_STRIDE + 15 * 4), rdata);
    if (rdata != 32'hFEED_0005) fail($sformatf("list read %h", rdata));
    // restore the model of what was written
    d.len_max = 14'd9216;
    d.pay_word = 32'hA5A5_0001;
    m_desc[s][!m_version[s]] = d;
    m_moddef[2][!m_tmpl_version[2]][1].step = 32'h0BAD_F00D;
    m_list[5][!m_tmpl_version[5]][7][15] = 32'hFEED_0005;
  endtask

  // Refused field values answer an error and leave the stored word as it was. The unnamed bits
  // of a word are ignored, so only the field decides. A stream and template beyond the traffic
  // streams keep the model out of it.
  typedef struct {
    int offset;
    logic [31:0] mask;
    logic [31:0] start;
    logic [31:0] refused[$];
    logic [31:0] legal[$];
  } field_case_t;

  task automatic refused_values();
    field_case_t cases[$];
    field_case_t c;
    logic [REG_ADDR_W-1:0] addr;
    logic [31:0] rdata;
    logic [31:0] pay_word;
    int s;
    int t;
    s = USED_STREAMS + 3;
    t = USED_TEMPLATES + 2;

    c.offset = D_LEN_MODE;
    c.mask = 32'h0000_0003;
    c.start = 32'd1;
    c.refused = '{32'd3, 32'hFFFF_FFFF};
    c.legal = '{32'd0, 32'd2, 32'hFFFF_FFF2};
    cases.push_back(c);
    c.offset = D_LEN_MIN;
    c.mask = 32'h0000_3FFF;
    c.start = 32'd100;
    c.refused = '{32'd0, 32'd63, 32'd9217, 32'h0000_3FFF, 32'h0001_003F};
    c.legal = '{32'd64, 32'd9216, 32'h0000_4040};
    cases.push_back(c);
    c.offset = D_LEN_MAX;
    c.start = 32'd200;
    c.legal = '{32'd9216, 32'd64, 32'h0001_2400};
    cases.push_back(c);
    c.offset = D_PAY_MODE;
    c.mask = 32'h0000_0007;
    c.start = 32'd2;
    c.refused = '{32'd6, 32'd7, 32'hFFFF_FFFE};
    c.legal = '{32'd0, 32'd5, 32'hFFFF_FFFD};
    cases.push_back(c);
    c.offset = D_INJ_CTRL;
    c.start = 32'd1;
    c.refused = '{32'd5, 32'd6, 32'd7, 32'h0000_0105};
    c.legal = '{32'd0, 32'd4};
    cases.push_back(c);
    c.offset = D_INJ_N;
    c.mask = 32'h0000_FFFF;
    c.start = 32'd3;
    c.refused = '{32'd0, 32'h0001_0000, 32'hABCD_0000};
    c.legal = '{32'd1, 32'hFFFF, 32'h0007_0002};
    cases.push_back(c);
    c.offset = D_INJ_COUNT;
    c.start = 32'd9;
    c.refused.delete();
    c.legal = '{32'd0, 32'hFFFF};
    cases.push_back(c);
    c.offset = -1;
    c.mask = 32'h0000_0F07;
    c.start = 32'h0000_0A03;
    c.refused = '{32'd5, 32'd6, 32'd7, 32'h0000_0F05, 32'hFFFF_FFFF};
    c.legal = '{32'h0000_0F00, 32'h0000_0004, 32'h0000_0F04, 32'hFFFF_F0F1};
    cases.push_back(c);

    pay_word = 32'h5EED_0099;
    host_write(desc_addr(s, D_PAY_WORD), pay_word);
    foreach (cases[i]) begin
      c = cases[i];
      if (c.offset < 0) begin
        addr = REG_ADDR_W'(WIN_MODDEF_BASE + t * MODDEF_STRIDE + 3 * MODDEF_SLOT_STRIDE + F_OP);
      end else begin
        addr = desc_addr(s, c.offset);
      end
      host_write(addr, c.start);
      foreach (c.refused[j]) begin
        host_write(addr, c.refused[j], 1'b1);
        host_read(addr, rdata);
        if (rdata !== (c.start & c.mask)) begin
          fail($sformatf(
               "refused write %h to %h changed the word to %h, want %h",
               c.refused[j],
               addr,
               rdata,
               c.start & c.mask
               ));
        end
      end
      foreach (c.legal[j]) begin
        host_write(addr, c.legal[j]);
        host_read(addr, rdata);
        if (rdata !== (c.legal[j] & c.mask)) begin
          fail($sformatf(
               "legal write %h to %h read back %h, want %h",
               c.legal[j],
               addr,
               rdata,
               c.legal[j] & c.mask
               ));
        end
      end
    end
    host_read(desc_addr(s, D_PAY_WORD), rdata);
    if (rdata !== pay_word) begin
      fail($sformatf("refused writes changed PAY_WORD of the same row to %h", rdata));
    end
  endtask

  // nanoseconds from b to a
  function automatic longint ns_between(stg_time_t a, stg_time_t b);
    return longint'(stg_dv_pkg::ns_count(a) - stg_dv_pkg::ns_count(b));
  endfunction

  // modifier 0 counts up by the given step, the others are off
  function automatic strm_moddef_t meet_moddef(int k, logic [31:0] step_value);
    strm_moddef_t f;
    f = '0;
    if (k == 0) begin
      f.op = MOD_INC;
      f.step = step_value;
      f.max = 32'hFFFF_FFFF;
    end
    return f;
  endfunction

  // both copies of the template and the descriptor of the stream that meets the steps
  task automatic commit_step_setup();
    strm_desc_t d;
    valid_percent = 100;
    set_ready(100);
    drain("before the commit and step setup");
    d = random_desc(MEET_STREAM);
    d.en = 1'b1;
    d.port = PORT_W'(MEET_PORT);
    d.be = 1'b0;
    d.tmpl = TMPL_W'(MEET_TEMPLATE);
    d.start = '0;
    d.stop = '0;
    d.len_mode = 2'd0;
    d.len_min = 14'd64;
    d.pay_mode = 3'(PAY_FIXED);
    d.inj_kind = INJ_NONE;
    d.inj_n = 16'd1;
    d.inj_count = 16'd0;
    for (int copy = 0; copy < 2; copy++) begin
      d.pay_word = 32'hA000_0000 + 32'(copy);
      for (int k = 0; k < MODS; k++) write_moddef(MEET_TEMPLATE, k, meet_moddef(k, d.pay_word));
      mark_template(MEET_TEMPLATE);
      write_desc(MEET_STREAM, d);
      mark_stream(MEET_STREAM);
      commit_soon();
    end
  endtask

  // A stream commit with change time T meets a backward step of 10 us, which puts the time below
  // T again. The step is placed in word c - ahead, where c is the word in which the commit
  // completes without a step. Ahead 1 and 2 are the two words in which the commit still
  // completes, and 0 or less is at or after c. Three old-copy frames below T have started, and
  // three new-copy frames after T are staged and flushed by the step. After the step three frames
  // below T and two after it are sent in the new time line. Without a step the case measures the
  // completion word that the steps are placed from.
  // Frames of stream s on port p, the first below of them before the change time and the rest
  // after it, spacing ns apart on each side. Each request leaves once the lookahead reaches it,
  // as the calendar sends it, and the port's calendar then shows its later entry again until the
  // requests have been taken.
  task automatic send_around_change(int p, int s, stg_time_t change, stg_time_t later_entry,
                                    int below, int frames, int spacing);
    stg_time_t sched;
    for (int i = 0; i < frames; i++) begin
      sched = (i < below) ? time_minus(change, 32'(600 - spacing * i)) :
                            time_plus(change, 32'(100 + spacing * (i - below)));
      cal_next[p] <= '{valid: 1'b1, sched: sched};
      while (time_before(time_plus(tl, 32'(CFG.lookahead_ns)), sched)) @(posedge clk);
      tt_queue[p].push_back('{stream: STREAM_W'(s), sched: sched, epoch: m_epoch, replay: 1'b0,
                              rp: '0});
    end
    cal_next[p] <= '{valid: 1'b1, sched: later_entry};
    while (tt_queue[p].size() > 0 || tt_req_valid[p] || exp_tt[p].size() > 0) @(posedge clk);
  endtask

  task automatic commit_meets_step(bit with_step, int ahead);
    localparam int unsigned OLD_FRAMES = 3;
    localparam int unsigned NEW_FRAMES = 3;
    localparam int unsigned LATER_FRAMES = 5;
    localparam int unsigned LATER_BELOW = 3;
    int s;
    int p;
    int t;
    string name;
    string where;
    strm_desc_t d;
    stg_time_t change;
    stg_time_t sched;
    stg_time_t later_entry;
    stg_job_t flushed[$];
    stg_flush_evt_t events[$];
    stg_seq_state_t row;
    longint first_word;
    longint step_word;
    longint done_word;
    bit completes;
    bit old_tcopy;
    logic [31:0] old_word;
    logic [31:0] new_word;
    logic [31:0] rdata;
    logic [31:0] marks;
    int waited;
    s = MEET_STREAM;
    p = MEET_PORT;
    t = MEET_TEMPLATE;
    name = with_step ? $sformatf("commit meets a step %0d words before done", ahead) :
                       "commit without a step";
    valid_percent = 100;
    set_ready(100);
    drain({name, ", before"});

    // new copies, told apart by the fixed payload word and the modifier step
    old_word = m_desc[s][m_version[s]].pay_word;
    new_word = old_word + 32'h0001_0000;
    old_tcopy = m_tmpl_version[t];
    d = m_desc[s][m_version[s]];
    d.pay_word = new_word;
    write_desc(s, d);
    mark_stream(s);
    write_moddef(t, 0, meet_moddef(0, new_word));
    mark_template(t);

    change = time_plus(tl, 32'(CFG.lookahead_ns + 1200));
    later_entry = time_plus(change, 32'd5000);
    watching = 1'b1;
    watch_stream = '{s, -1};
    watched[0].delete();
    meet_change = change;
    meet_done_count = 0;
    meet_watch = 1'b0;
    completes = 1'b1;
    first_word = 0;
    step_word = 0;
    fork
      commit(change, 60_000);
      begin
        wait (m_active);
        tl_inc = 32'd20;

        // Frames below and after T, each sent once the lookahead reaches it. Every calendar's
        // next entry after them is past T, and the staged frames below T start before T.
        cal_next <= {PORTS{stg_next_t'{valid: 1'b1, sched: later_entry}}};
        send_around_change(p, s, change, later_entry, OLD_FRAMES, OLD_FRAMES + NEW_FRAMES, 150);
        stage_next[p] <= '{valid: 1'b1, sched: watched[0][0].sched};
        for (int i = 0; i < OLD_FRAMES; i++) start_job(p, watched[0][i]);
        wait_starts();
        stage_next[p] <= '{valid: 1'b1, sched: watched[0][OLD_FRAMES].sched};

        // 3 ns words from here, so the first word at or after T is known ahead
        while (time_before(tl, time_minus(change, 32'd300))) @(posedge clk);
        tl_inc = 32'd3;
        repeat (2) @(posedge clk);
        if (!time_before(anchor_tl, time_minus(change, 32'd150))) begin
          fail($sformatf("%s: old frames started too late, time %0d.%09d", name, anchor_tl.sec,
                         anchor_tl.ns));
        end
        first_word = anchor_word + (ns_between(change, anchor_tl) + 2) / 3;
        meet_from_word = anchor_word;
        meet_reach_word = -1;
        meet_watch = 1'b1;

        if (!with_step) begin
          waited = 0;
          while (meet_done_count == 0 && waited < 2_000) begin
            @(posedge clk);
            waited++;
          end
          if (meet_reach_word != first_word) begin
            fail($sformatf("%s: time reached T in word %0d, predicted %0d", name,
                           meet_reach_word, first_word));
          end
          meet_latency = int'(meet_done_word - first_word);
          if (meet_done_count != 1 || meet_latency < 0) begin
            fail($sformatf("%s: %0d completions, the last %0d words after the time reached T",
                           name, meet_done_count, meet_latency));
          end
          if (meet_strict && meet_latency > MEET_LATENCY_MAX) begin
            fail($sformatf("%s: completion %0d words after every condition held, want at most %0d",
                           name, meet_latency, MEET_LATENCY_MAX));
          end
          $display("commit meets step: no step, completion %0d words after the time reached T",
                   meet_latency);
        end else begin
          step_word = first_word + meet_latency - ahead;
          done_word = first_word + meet_latency;
          if (step_word <= anchor_word + 2) begin
            fail($sformatf("%s: step word %0d already passed", name, step_word));
          end

          // Completion in the reference word when the step is one of the two words before it or
          // later, or when a word at or after T came before the step. Otherwise the commit waits
          // until the new time line reaches T.
          completes = (ahead <= 2) || (step_word > first_word);
          meet_step_word = step_word;
          meet_armed = 1'b1;
          meet_from_word = step_word;
          meet_reach_word = -1;
          meet_watch = 1'b1;
          while (anchor_word <= step_word + 4 || anchor_word <= done_word + 4) @(posedge clk);
          tl_inc = 32'd40;
          if (ahead >= 1 && ahead <= 2 && meet_done_count == 1 &&
              meet_done_word - step_word >= 1 && meet_done_word - step_word <= 2) begin
            cover_meet_window++;
          end
          if (ahead <= 0) where = "at or after the completion word";
          else if (ahead <= 2) where = "in one of the two words before completion";
          else if (step_word > first_word) where = "after the time reached T";
          else where = "before the time reached T";
          $display("commit meets step: step in word %0d of completion, %s, completions %0d",
                   -ahead, where, meet_done_count);
          if (completes && meet_done_count == 0) begin
            fail($sformatf("%s: no completion, with the time past T for %0d words before the step",
                           name, step_word - first_word));
          end else if (completes && (meet_done_count != 1 || meet_done_word != done_word)) begin
            fail($sformatf("%s: %0d completions, the last in word %0d of completion, want one in 0",
                           name, meet_done_count, meet_done_word - done_word));
          end
          if (!completes && meet_done_count != 0) begin
            fail($sformatf("%s: commit completed in word %0d with the time below T", name,
                           meet_done_word - done_word));
          end

          // the new-copy frames after T are staged and flushed, and rewound in any order
          for (int i = OLD_FRAMES; i < OLD_FRAMES + NEW_FRAMES; i++) begin
            flushed.push_back(watched[0][i]);
          end
          row = rewound_row(s, flushed);
          if (row.seq !== flushed[0].seq_state.seq) begin
            fail($sformatf("%s: model goes on from %0d, not %0d", name, row.seq,
                           flushed[0].seq_state.seq));
          end
          foreach (flushed[i]) begin
            events.push_back('{stream: STREAM_W'(s), len: flushed[i].len,
                               seq_state: flushed[i].seq_state, replay: 1'b0, be: 1'b0});
          end
          events.shuffle();
          foreach (events[i]) rewind_queue[p].push_back(events[i]);
          m_seq[s] = row;
          rewinds_in_sequence('1);

          // a pending commit keeps its marks, its template locked and the old version bit
          if (!completes) begin
            marks = '0;
            for (int i = 0; i < CFG.streams; i++) marks[15:0] += 16'(m_mark[i]);
            for (int i = 0; i < CFG.templates; i++) marks[31:16] += 16'(m_tmpl_mark[i]);
            host_read(REG_ADDR_W'(WIN_STRM_CTRL_BASE + M_MARK_COUNT), rdata);
            if (rdata !== marks || marks == '0) begin
              fail($sformatf("%s: M_MARK_COUNT %h after the step, want %h", name, rdata, marks));
            end
            check_busy_regs(t, 1'b1, {name, ", pending after the step"});
            if (tmpl_version[t] !== old_tcopy || !m_active) begin
              fail($sformatf("%s: template version %0b while pending, want %0b", name,
                             tmpl_version[t], old_tcopy));
            end
          end

          // The calendars restart in the new time line, below T and after it, and the frames
          // below T start in their words.
          begin
            stg_next_t [PORTS-1:0] restart;
            restart = cal_next;
            for (int q = 0; q < PORTS; q++) begin
              if (q != p) restart[q] = '{valid: 1'b1, sched: later_entry};
            end
            cal_next <= restart;
          end
          send_around_change(p, s, change, later_entry, LATER_BELOW, LATER_FRAMES, 200);
          for (int i = 0; i < LATER_BELOW; i++) begin
            stg_job_t job;
            job = watched[0][OLD_FRAMES + NEW_FRAMES + i];
            stage_next[p] <= '{valid: 1'b1, sched: job.sched};
            while (time_before(tl, job.sched)) @(posedge clk);
            if (!completes && !m_active) begin
              fail($sformatf("%s: commit completed with a frame below T waiting", name));
            end
            start_job(p, job);
          end
          sched = watched[0][OLD_FRAMES + NEW_FRAMES + LATER_BELOW].sched;
          stage_next[p] <= '{valid: 1'b1, sched: sched};
        end
      end
    join
    tl_inc = 32'd3;
    wait_starts();
    drain(name, 40_000);
    watching = 1'b0;
    meet_watch = 1'b0;
    cal_next <= '0;
    stage_next <= '0;
    rewind_percent = '{default: 100};

    // a commit that waited completes within its latency of the new time line reaching T
    if (with_step && !completes) begin
      if (meet_done_count != 1 || meet_reach_word < 0 || meet_done_word < meet_reach_word ||
          meet_done_word > meet_reach_word + meet_latency) begin
        fail($sformatf("%s: %0d completions, the last %0d words after the time reached T again",
                       name, meet_done_count, meet_done_word - meet_reach_word));
      end else begin
        $display("commit meets step: completion %0d words after the time reached T again",
                 meet_done_word - meet_reach_word);
      end
    end

    // completion reported once, version bits flipped and marks cleared
    if (m_active || tmpl_version[t] !== !old_tcopy || m_tmpl_version[t] !== !old_tcopy) begin
      fail($sformatf("%s: template version %0b after the commit, want %0b", name,
                     tmpl_version[t], !old_tcopy));
    end
    host_read(REG_ADDR_W'(WIN_STRM_CTRL_BASE + M_MARK_COUNT), rdata);
    if (rdata !== '0) fail($sformatf("%s: M_MARK_COUNT %h after the commit", name, rdata));
    check_busy_regs(t, 1'b0, {name, ", after the commit"});

    // Copies and numbers frame by frame. The frames sent are the old ones and those after the
    // step, whose numbers go on from the last old frame, so none is lost or sent twice.
    if (watched[0].size() != OLD_FRAMES + NEW_FRAMES + (with_step ? LATER_FRAMES : 0)) begin
      fail($sformatf("%s: %0d jobs of the stream", name, watched[0].size()));
    end
    for (int i = 0; i < watched[0].size(); i++) begin
      stg_job_t job;
      bit want_new;
      logic [31:0] want_seq;
      job = watched[0][i];
      if (i < OLD_FRAMES) want_new = 1'b0;
      else if (i < OLD_FRAMES + NEW_FRAMES) want_new = 1'b1;
      else want_new = completes || time_at_or_after(job.sched, change);
      if (job.pay_word !== (want_new ? new_word : old_word) ||
          job.tmpl_copy !== (want_new ? !old_tcopy : old_tcopy)) begin
        fail($sformatf("%s: job %0d at %0d.%09d built from the %s copy, want the %s", name, i,
                       job.sched.sec, job.sched.ns, (job.pay_word == new_word) ? "new" : "old",
                       want_new ? "new" : "old"));
      end
      if (i > 0) begin
        want_seq = (i == OLD_FRAMES + NEW_FRAMES) ? watched[0][OLD_FRAMES-1].seq + 1 :
                                                    watched[0][i-1].seq + 1;
        if (job.seq !== want_seq) begin
          fail($sformatf("%s: job %0d carries %0d, want %0d", name, i, job.seq, want_seq));
        end
      end
    end
  endtask

  // The step swept over ten words around the completion, and once before the time reaches T.
  task automatic commit_step_sweep();
    commit_step_setup();
    meet_strict = 1'b0;
    commit_meets_step(1'b0, 0);
    for (int ahead = -6; ahead <= 3; ahead++) commit_meets_step(1'b1, ahead);
    commit_meets_step(1'b1, meet_latency + 3);
    $display("commit meets step: %0d steps in the two words before completion, cycle %0d",
             cover_meet_window, cycle);
    if (cover_meet_window != 2) begin
      fail($sformatf("commit meets step: %0d of 2 steps fell in the two words before completion",
                     cover_meet_window));
    end
  endtask

  // streams of the old copy step cases, used by no other case, so their counters start at zero
  localparam int unsigned OLD_COPY_STREAM = MEET_STREAM + 1;
  localparam int unsigned OLD_COPY_PORT = 1;

  // Numbers carried by the first frames of a stream from a zero counter with skipped sequence
  // injection, as the error injection rules give them: frames N, 2N and so on skip one number
  // until count frames have been injected, or for ever with a count of zero.
  function automatic void skip_numbers(int frames, int n, int count, ref logic [SEQ_W-1:0] want[$]);
    logic [SEQ_W-1:0] counter;
    int injected;
    counter = '0;
    injected = 0;
    want.delete();
    for (int k = 1; k <= frames; k++) begin
      if (k % n == 0 && (count == 0 || injected < count)) begin
        want.push_back(counter + 1);
        counter += 2;
        injected++;
      end else begin
        want.push_back(counter);
        counter += 1;
      end
    end
  endfunction

  // A stream commit gives a stream with skipped sequence injection a new copy without injection.
  // Every old-copy frame below T has started, and a step flushes only the four new-copy frames
  // after T. The old copy's next frames below T are then built again and go on with its own
  // injection schedule, as if the new-copy frames had never been built: a count that is used up
  // stays used up, and an every-Nth schedule runs on.
  task automatic old_copy_after_new_copy_step(int s, int count);
    localparam int unsigned OLD_FRAMES = 7;
    localparam int unsigned NEW_FRAMES = 4;
    localparam int unsigned AGAIN = 3;
    localparam int unsigned EVERY = 2;
    localparam int unsigned OLD_LEN = 100;
    localparam int unsigned NEW_LEN = 200;
    int p;
    strm_desc_t d;
    stg_time_t change;
    stg_seq_state_t row;
    stg_job_t flushed[$];
    stg_job_t old_jobs[$];
    logic [SEQ_W-1:0] want[$];
    string name;
    name = $sformatf("old copy after a new-copy step, count %0d", count);
    p = OLD_COPY_PORT;
    valid_percent = 100;
    set_ready(100);
    d = random_desc(s);
    d.en = 1'b1;
    d.port = PORT_W'(p);
    d.be = 1'b0;
    d.start = '0;
    d.stop = '0;
    d.len_mode = 2'd0;
    d.len_min = LEN_W'(OLD_LEN);
    d.len_max = LEN_W'(OLD_LEN);
    d.inj_kind = INJ_SKIP_SEQ;
    d.inj_n = 16'(EVERY);
    d.inj_count = 16'(count);
    write_desc(s, d);
    mark_stream(s);
    commit_soon();

    // the old copy's frames, all started
    watching = 1'b1;
    watch_stream = '{s, -1};
    watched[0].delete();
    sched_next[p] = tl;
    for (int i = 0; i < OLD_FRAMES; i++) tt_queue[p].push_back(tt_request(p, s, 20));
    drain({name, ", old copy"});
    for (int i = 0; i < OLD_FRAMES; i++) start_job(p, watched[0][i]);
    wait_starts();

    // the new copy changes the length and injects nothing
    d.len_min = LEN_W'(NEW_LEN);
    d.len_max = LEN_W'(NEW_LEN);
    d.inj_kind = INJ_NONE;
    d.inj_n = 16'd1;
    d.inj_count = 16'd0;
    write_desc(s, d);
    mark_stream(s);
    change = time_plus(tl, 32'(CFG.lookahead_ns + 20_000));
    fork
      commit(change, 60_000);
      begin
        wait (m_active);
        sched_next[p] = time_plus(change, 32'd10);
        for (int i = 0; i < NEW_FRAMES; i++) tt_queue[p].push_back(tt_request(p, s, 20));
        while (watched[0].size() < OLD_FRAMES + NEW_FRAMES) @(posedge clk);

        step_event();
        step_busy <= step_busy | (PORTS'(1) << p);
        for (int i = OLD_FRAMES; i < OLD_FRAMES + NEW_FRAMES; i++) flushed.push_back(watched[0][i]);
        row = rewound_row(s, flushed);
        foreach (flushed[i]) begin
          rewind_queue[p].push_back('{stream: STREAM_W'(s), len: flushed[i].len,
                                      seq_state: flushed[i].seq_state, replay: 1'b0, be: 1'b0});
        end
        m_seq[s] = row;
        sched_next[p] = time_plus(tl, 32'(CFG.lookahead_ns));
        for (int i = 0; i < AGAIN; i++) tt_queue[p].push_back(tt_request(p, s, 20));
        rewinds_in_sequence(PORTS'(1) << p);
        while (watched[0].size() < OLD_FRAMES + NEW_FRAMES + AGAIN) @(posedge clk);
        tl_inc = 32'd100;
      end
    join
    tl_inc = 32'd3;
    drain(name, 40_000);
    watching = 1'b0;
    rewind_percent = '{default: 100};

    // the old copy's frames before and after the step, against the rule from a zero counter
    for (int i = 0; i < watched[0].size(); i++) begin
      if (watched[0][i].len == LEN_W'(OLD_LEN)) old_jobs.push_back(watched[0][i]);
    end
    skip_numbers(OLD_FRAMES + AGAIN, EVERY, count, want);
    if (old_jobs.size() != OLD_FRAMES + AGAIN) begin
      fail($sformatf("%s: %0d old-copy frames, want %0d", name, old_jobs.size(),
                     OLD_FRAMES + AGAIN));
    end
    for (int i = 0; i < old_jobs.size() && i < want.size(); i++) begin
      if (old_jobs[i].seq !== want[i]) begin
        fail($sformatf("%s: old-copy frame %0d carries %0d, want %0d", name, i + 1,
                       old_jobs[i].seq, want[i]));
      end
    end
    for (int i = OLD_FRAMES; i < OLD_FRAMES + NEW_FRAMES && i < watched[0].size(); i++) begin
      if (watched[0][i].len !== LEN_W'(NEW_LEN)) begin
        fail($sformatf("%s: frame %0d after the change time is %0d bytes, want the new copy's %0d",
                       name, i + 1, watched[0][i].len, NEW_LEN));
      end
    end
    check_after_step(name, s, AGAIN);
  endtask

  // The mark registers check their index field alone, and ignore the bits above it.
  task automatic mark_upper_bits();
    logic [31:0] rdata;
    host_write(REG_ADDR_W'(WIN_STRM_CTRL_BASE + M_MARK_STREAM), 32'hFFFF_F000 | 32'd9);
    host_write(REG_ADDR_W'(WIN_STRM_CTRL_BASE + M_MARK_STREAM), 32'h0000_1000 | 32'd9);
    host_write(REG_ADDR_W'(WIN_STRM_CTRL_BASE + M_MARK_STREAM),
               32'h8000_0000 | 32'(CFG.streams - 1));
    host_write(REG_ADDR_W'(WIN_STRM_CTRL_BASE + M_MARK_TEMPLATE), 32'hFFFF_FE00 | 32'd3);
    host_write(REG_ADDR_W'(WIN_STRM_CTRL_BASE + M_MARK_TEMPLATE), 32'h0000_0200 | 32'd3);
    host_read(REG_ADDR_W'(WIN_STRM_CTRL_BASE + M_MARK_COUNT), rdata);
    if (rdata != {16'd1, 16'd2}) begin
      fail($sformatf("mark count %h after marks with upper bits, want %h", rdata, {16'd1, 16'd2}));
    end
    host_write(REG_ADDR_W'(WIN_STRM_CTRL_BASE + M_MARK_CLEAR), 32'hFFFF_FFFF);
    host_read(REG_ADDR_W'(WIN_STRM_CTRL_BASE + M_MARK_COUNT), rdata);
    if (rdata != 32'd0) fail($sformatf("mark count %h after the clear", rdata));
  endtask

  // longest wait of old work at the head of the job stage's queue, from its first cycle there
  int old_wait_now;
  int old_wait_max;

  always @(posedge clk) begin
    if (!rst_n) begin
      old_wait_now = 0;
    end else if (u_dut.u_job.work_valid && !u_dut.u_job.work_current) begin
      if (u_dut.u_job.work_ready) begin
        if (old_wait_now > old_wait_max) old_wait_max = old_wait_now;
        old_wait_now = 0;
      end else begin
        old_wait_now++;
      end
    end else begin
      old_wait_now = 0;
    end
  end

  // Every port starts a frame in the word before a step's event word and offers a rewind from the
  // word after it, while the work queue is full of work that the step makes old. Old work then
  // waits while the mark unit records the four starts, until a rewind issues ahead of it.
  task automatic old_work_behind_marks();
    valid_percent = 100;
    set_ready(100);
    check_old = 1'b1;
    wait_starts();
    repeat (START_SPACING) @(posedge clk);
    old_wait_max = 0;

    // requests in flight at the step; their jobs are old and come back as rewinds
    rewind_percent = '{default: 0};
    m_loose = 1'b1;
    for (int p = 0; p < PORTS; p++) begin
      for (int n = 0; n < 16; n++) begin
        tt_queue[p].push_back(tt_request(p, step_stream(p, $urandom_range(STEP_STREAMS - 1)), 20));
      end
    end
    repeat (12) @(posedge clk);

    filler_starts(1, '1);
    @(posedge clk);
    step <= '{valid: 1'b1, epoch: m_epoch + 1'b1};
    for (int p = 0; p < PORTS; p++) begin
      int s;
      stg_seq_state_t row;
      s = step_stream(p, 0);
      row = m_seq_valid[s] ? m_seq[s] : '0;
      rewind_after_done[p] = 1'b1;
      rewind_queue[p].push_back('{stream: STREAM_W'(s), len: '0, seq_state: row,
                                  replay: 1'b0, be: 1'b0});
    end
    @(posedge clk);
    step <= '0;
    @(posedge clk);
    m_loose = 1'b0;
    wait_sequence_end(4);
    drain("old work behind the marks", 40_000);
    rewind_after_done = '{default: 1'b0};
    rewind_percent = '{default: 100};
    check_old = 1'b0;
    $display("old work behind the marks: longest wait %0d cycles", old_wait_max);
    if (old_wait_max < 8) begin
      fail($sformatf("old work behind the marks: longest wait %0d cycles, want 8 or more",
                     old_wait_max));
    end
  endtask

  // The completion word against the conditions, and steps after every condition held, four words
  // before the completion and halfway to it.
  // background streams of a port that no commit, window or move drops
  function automatic int plain_be_stream(int p, int skip);
    for (int s = p; s < DISABLED_BASE; s += PORTS) begin
      strm_desc_t d;
      d = m_desc[s][m_version[s]];
      if (d.en && d.be && int'(d.port) == p && d.start == '0 && d.stop == '0 && !m_mark[s]) begin
        if (skip == 0) return s;
        skip--;
      end
    end
    return -1;
  endfunction

  task automatic pool_request(int p, int s, int slot);
    be_queue[p].push_back('{stream: STREAM_W'(s), slot: SLOT_W'(slot)});
  endtask

  task automatic wait_pool(int p, int made, int taken, string phase);
    int waited;
    waited = 0;
    while ((pool_jobs[p] + take_log[p].size() < made || take_log[p].size() < taken) &&
           waited < 5000) begin
      @(posedge clk);
      waited++;
    end
    if (waited == 5000) begin
      fail($sformatf("%s: %0d jobs made and %0d taken, want %0d and %0d", phase,
                     pool_jobs[p] + take_log[p].size(), take_log[p].size(), made, taken));
    end
  endtask

  // takes of the port so far, as stream and slot, against the order the pool rules give
  task automatic check_takes(int p, int streams[$], int slots[$], string phase);
    if (take_log[p].size() != streams.size()) begin
      fail($sformatf("%s: %0d jobs taken, want %0d", phase, take_log[p].size(), streams.size()));
    end
    for (int i = 0; i < take_log[p].size() && i < streams.size(); i++) begin
      if (take_log[p][i] != {STREAM_W'(streams[i]), SLOT_W'(slots[i])}) begin
        fail($sformatf("%s: take %0d is stream %0d slot %0d, want stream %0d slot %0d", phase, i,
                       take_log[p][i][SLOT_W+:STREAM_W], take_log[p][i][SLOT_W-1:0], streams[i],
                       slots[i]));
      end
    end
  endtask

  // Directed pool cases on one port, each with the take order that the pool rules give. A slot
  // that is not admitted must hold back no other slot, which a single job fifo cannot do.
  task automatic pool_admission();
    int port;
    int a;
    int b;
    int c;
    port = 2;
    valid_percent = 100;
    set_ready(100);
    drain("before the pool cases");
    a = plain_be_stream(port, 0);
    b = plain_be_stream(port, 1);
    c = plain_be_stream(port, 2);
    if (a < 0 || b < 0 || c < 0) begin
      fail("pool cases: fewer than three background streams on the port");
      return;
    end

    // a slot held back, then admitted
    take_log[port].delete();
    admit_mask[port] = 8'b0000_1000;
    pool_request(port, a, 5);
    pool_request(port, b, 3);
    pool_request(port, c, 3);
    wait_pool(port, 3, 2, "slot held back");
    repeat (100) @(posedge clk);
    check_takes(port, '{b, c}, '{3, 3}, "slot held back");
    admit_mask[port] = '1;
    wait_pool(port, 3, 3, "slot held back");
    check_takes(port, '{b, c, a}, '{3, 3, 5}, "slot held back, then admitted");
    drain("slot held back");

    // a stream's job in an admitted slot waits for its older job in another slot
    take_log[port].delete();
    admit_mask[port] = 8'b0100_1000;
    pool_request(port, a, 5);
    pool_request(port, a, 3);
    pool_request(port, b, 6);
    wait_pool(port, 3, 1, "stream order");
    repeat (100) @(posedge clk);
    check_takes(port, '{b}, '{6}, "stream order");
    admit_mask[port] = '1;
    wait_pool(port, 3, 3, "stream order");
    check_takes(port, '{b, a, a}, '{6, 5, 3}, "stream order, then admitted");
    drain("stream order");

    // jobs of one slot in job order, other slots not admitted
    take_log[port].delete();
    admit_mask[port] = '0;
    pool_request(port, a, 1);
    pool_request(port, b, 2);
    pool_request(port, c, 1);
    wait_pool(port, 3, 0, "slot order");
    repeat (20) @(posedge clk);
    begin
      int none[$];
      check_takes(port, none, none, "nothing admitted");
    end
    admit_mask[port] = 8'b0000_0010;
    wait_pool(port, 3, 2, "slot order");
    repeat (100) @(posedge clk);
    check_takes(port, '{a, c}, '{1, 1}, "slot order");
    admit_mask[port] = 8'b0000_0100;
    wait_pool(port, 3, 3, "slot order");
    check_takes(port, '{a, c, b}, '{1, 1, 2}, "slot order, then the other slot");
    admit_mask[port] = '1;
    drain("slot order");

    // oldest first, whatever the slot numbers, with the lane stalling its takes
    take_log[port].delete();
    admit_mask[port] = '0;
    be_ready_percent[port] = 30;
    pool_request(port, a, 4);
    pool_request(port, b, 0);
    pool_request(port, c, 7);
    pool_request(port, a, 0);
    wait_pool(port, 4, 0, "oldest first");
    admit_mask[port] = '1;
    wait_pool(port, 4, 4, "oldest first");
    check_takes(port, '{a, b, c, a}, '{4, 0, 7, 0}, "oldest first");
    set_ready(100);
    drain("oldest first");
  endtask

  // Random admission on every port, with the lane stalling. Only streams whose copy in force
  // was written are requested, since the cases before may leave the other copy unwritten.
  task automatic pool_random_admit();
    int passes;
    passes = pool_passes;
    valid_percent = 100;
    set_ready(40);
    admit_percent = 20;
    for (int p = 0; p < PORTS; p++) begin
      int streams[$];
      for (int s = p; s < DISABLED_BASE; s += PORTS) begin
        if (m_desc[s][m_version[s]].en && m_desc[s][m_version[s]].be) streams.push_back(s);
      end
      if (streams.size() < 2) begin
        fail($sformatf("random admission: %0d background streams on port %0d", streams.size(), p));
        continue;
      end
      for (int i = 0; i < 300; i++) begin
        be_queue[p].push_back(be_request(streams[$urandom_range(streams.size() - 1)]));
      end
    end
    drain("random admission", 200_000);
    admit_percent = 100;
    $display("pool: %0d picks, %0d past an older job", pool_picks, pool_passes);
    if (pool_passes == passes) fail("random admission: no job passed an older one");
  endtask

  // A background flush of port 2 hands back the numbers of four jobs of one stream while the
  // other ports start frames, which keeps the mark unit busy, and send requests that must not be
  // held. The rewinds are applied while the stream's last job was a background job of port 2
  // (mode 0). After a commit has moved the stream to background on port 1 (mode 1) or to the
  // time-triggered class of port 2 (mode 2) and a job of the new copy was made, they are gaps and
  // the row is kept. The port's requests wait in the engine until its last rewind is taken, and
  // the next job of the stream follows at once. In mode 3 a third commit brings the stream back
  // to port 2's background class and one job is made there, so the four old numbers lie below
  // another maker's run and stay gaps, while the new job's number is handed back. Mode 4 is mode
  // 0 with every frame skipping a number. Mode 5 flushes twenty jobs while the other ports keep
  // the job stage busy, whose work must not wait for the background rewinds.
  task automatic background_flush(int mode);
    localparam int unsigned FLUSH_PORT = 2;
    int jobs;
    int flushed;
    int gaps;
    int contended_before;
    stg_job_t back_job;
    strm_desc_t d;
    strm_desc_t moved;
    stg_job_t old_jobs[$];
    stg_seq_state_t want;
    int s;
    int new_port;
    int busy_before;
    int gap_before;
    int applied_before;
    int tt_before;
    string name;
    name = $sformatf("background flush, mode %0d", mode);
    s = pick_stream(FLUSH_PORT, 1'b1);
    new_port = (mode == 1) ? 1 : FLUSH_PORT;
    jobs = (mode == 5) ? 24 : 6;
    flushed = (mode == 5) ? 20 : 4;
    valid_percent = 100;
    set_ready(100);
    admit_percent = 100;
    admit_mask = '1;
    drain({name, ", before"});
    d = m_desc[s][m_version[s]];
    d.en = 1'b1;
    d.be = 1'b1;
    d.port = PORT_W'(FLUSH_PORT);
    d.start = '0;
    d.stop = '0;
    d.len_mode = 2'd0;
    d.len_min = 14'd64;
    d.inj_kind = (mode == 4) ? INJ_SKIP_SEQ : INJ_NONE;
    d.inj_n = 16'd1;
    d.inj_count = 16'd0;
    write_desc(s, d);
    mark_stream(s);
    commit_soon();

    // jobs of the old copy, the last of which the flush discards
    watching = 1'b1;
    watch_stream[0] = s;
    watch_stream[1] = -1;
    watched[0].delete();
    for (int i = 0; i < jobs; i++) be_queue[FLUSH_PORT].push_back(be_request(s));
    drain({name, ", old copy"});
    old_jobs = watched[0];
    if (old_jobs.size() != jobs) begin
      fail($sformatf("%s: %0d jobs of stream %0d, want %0d", name, old_jobs.size(), s, jobs));
      watching = 1'b0;
      return;
    end

    // a commit moves the stream, and the new copy makes a job
    if (mode >= 1 && mode <= 3) begin
      moved = d;
      moved.port = PORT_W'(new_port);
      moved.be = (mode == 1);
      write_desc(s, moved);
      mark_stream(s);
      commit_soon();
      if (mode == 1) begin
        be_queue[new_port].push_back(be_request(s));
      end else begin
        if (time_before(sched_next[new_port], tl)) sched_next[new_port] = tl;
        tt_queue[new_port].push_back(tt_request(new_port, s, 20));
      end
      drain({name, ", new copy"});
    end
    if (mode == 3) begin
      write_desc(s, d);
      mark_stream(s);
      commit_soon();
      watched[0].delete();
      be_queue[FLUSH_PORT].push_back(be_request(s));
      drain({name, ", back to background"});
      if (watched[0].size() != 1) begin
        fail($sformatf("%s: %0d jobs back in the background class", name, watched[0].size()));
        watching = 1'b0;
        return;
      end
      back_job = watched[0][0];
    end
    if (mode == 1 || mode == 2) begin
      want = m_seq[s];
    end else if (mode == 3) begin
      want = back_job.seq_state;
      want.restart = m_seq[s].restart;
    end else begin
      want = old_jobs[jobs-flushed].seq_state;
      want.restart = m_seq[s].restart;
    end

    // the flush, with the other ports starting frames and sending requests
    busy_before = cover_be_rewind_busy;
    gap_before = cover_be_rewind_gap;
    applied_before = cover_be_rewind_applied;
    tt_before = flush_tt_taken;
    contended_before = cover_be_rewind_contended;
    be_flush_hold[FLUSH_PORT] = 1'b1;
    filler_starts(40, 4'b1011);
    for (int p = 0; p < PORTS; p++) begin
      if (p == FLUSH_PORT) continue;
      for (int n = 0; n < ((mode == 5) ? 90 : 30); n++) begin
        tt_queue[p].push_back(tt_request(p, pick_stream(p, 1'b0), 20));
      end
    end
    repeat (30) @(posedge clk);
    for (int i = jobs - flushed; i < jobs; i++) begin
      rewind_queue[FLUSH_PORT].push_back('{stream: STREAM_W'(s), len: old_jobs[i].len,
                                           seq_state: old_jobs[i].seq_state, replay: 1'b0,
                                           be: 1'b1});
    end
    if (mode == 3) begin
      rewind_queue[FLUSH_PORT].push_back('{stream: STREAM_W'(s), len: back_job.len,
                                           seq_state: back_job.seq_state, replay: 1'b0,
                                           be: 1'b1});
    end
    rewind_percent[FLUSH_PORT] = (mode == 5) ? 100 : 60;
    m_seq[s] = want;
    while (rewind_queue[FLUSH_PORT].size() > 0 || rewind_valid[FLUSH_PORT]) @(posedge clk);
    be_flush_hold[FLUSH_PORT] = 1'b0;
    rewind_percent[FLUSH_PORT] = 100;

    // the stream goes on from the row the flush left
    watched[0].delete();
    if (mode == 0 || mode >= 3) begin
      be_queue[FLUSH_PORT].push_back(be_request(s));
      be_queue[FLUSH_PORT].push_back(be_request(s));
    end else if (mode == 1) begin
      be_queue[new_port].push_back(be_request(s));
    end else begin
      if (time_before(sched_next[new_port], tl)) sched_next[new_port] = tl;
      tt_queue[new_port].push_back(tt_request(new_port, s, 20));
    end
    drain({name, ", after"});
    wait_starts();
    watching = 1'b0;
    // with a skip in every frame the next one carries the number after the row
    if (watched[0].size() == 0 || watched[0][0].seq != want.seq + 32'(mode == 4)) begin
      fail($sformatf("%s: next job carries %0d, want %0d", name,
                     (watched[0].size() == 0) ? 0 : watched[0][0].seq, want.seq + 32'(mode == 4)));
    end

    // in mode 5 the work leaves the rewinds few slots, which need not meet a busy mark unit
    if (mode != 5 && cover_be_rewind_busy == busy_before) begin
      fail($sformatf("%s: no background rewind taken while the mark unit was busy", name));
    end
    if (flush_tt_taken == tt_before) begin
      fail($sformatf("%s: no tt request of another port taken during the flush", name));
    end
    gaps = (mode == 1 || mode == 2 || mode == 3) ? 4 : 0;
    if (gaps == 0 && (cover_be_rewind_gap != gap_before ||
                      cover_be_rewind_applied == applied_before)) begin
      fail($sformatf("%s: %0d rewinds applied and %0d gaps, want gaps none", name,
                     cover_be_rewind_applied - applied_before, cover_be_rewind_gap - gap_before));
    end
    if (gaps != 0 && (cover_be_rewind_gap - gap_before != gaps ||
                      cover_be_rewind_applied - applied_before != int'(mode == 3))) begin
      fail($sformatf("%s: %0d gaps and %0d rewinds applied, want %0d gaps and %0d applied", name,
                     cover_be_rewind_gap - gap_before, cover_be_rewind_applied - applied_before,
                     gaps, int'(mode == 3)));
    end
    if (mode == 5 && cover_be_rewind_contended == contended_before) begin
      fail($sformatf("%s: no background rewind offered while work was open", name));
    end
    $display("%s: stream %0d goes on at %0d", name, s, want.seq);

    write_desc(s, d);
    mark_stream(s);
    commit_soon();
  endtask

  // Port 2's rewind queue holds twelve background rewinds of one stream and, behind them, two
  // time-triggered rewinds of another, offered in that order. Current requests and work of every
  // port, the rewound stream's own among them, wait until the time-triggered rewinds are written,
  // and both streams go on from their oldest flushed rows.
  task automatic tt_rewind_behind_background();
    localparam int unsigned FLUSH_PORT = 2;
    localparam int unsigned BE_JOBS = 12;
    localparam int unsigned TT_JOBS = 4;
    localparam int unsigned TT_FLUSHED = 2;
    strm_desc_t d_be;
    strm_desc_t d_tt;
    stg_job_t be_jobs[$];
    stg_job_t tt_jobs[$];
    stg_job_t tt_flushed[$];
    stg_seq_state_t want_be;
    stg_seq_state_t want_tt;
    int x;
    int y;
    int held_before;
    string name;
    name = "tt rewind behind background rewinds";
    x = pick_stream(FLUSH_PORT, 1'b1);
    y = pick_stream(FLUSH_PORT, 1'b0);
    valid_percent = 100;
    set_ready(100);
    admit_percent = 100;
    admit_mask = '1;
    drain({name, ", before"});
    d_be = m_desc[x][m_version[x]];
    d_be.en = 1'b1;
    d_be.be = 1'b1;
    d_be.port = PORT_W'(FLUSH_PORT);
    d_be.start = '0;
    d_be.stop = '0;
    d_be.inj_kind = INJ_NONE;
    d_tt = m_desc[y][m_version[y]];
    d_tt.en = 1'b1;
    d_tt.be = 1'b0;
    d_tt.port = PORT_W'(FLUSH_PORT);
    d_tt.start = '0;
    d_tt.stop = '0;
    d_tt.inj_kind = INJ_NONE;
    write_desc(x, d_be);
    write_desc(y, d_tt);
    mark_stream(x);
    mark_stream(y);
    commit_soon();

    watching = 1'b1;
    watch_stream[0] = x;
    watch_stream[1] = y;
    watched[0].delete();
    watched[1].delete();
    for (int i = 0; i < BE_JOBS; i++) be_queue[FLUSH_PORT].push_back(be_request(x));
    if (time_before(sched_next[FLUSH_PORT], tl)) sched_next[FLUSH_PORT] = tl;
    for (int i = 0; i < TT_JOBS; i++) tt_queue[FLUSH_PORT].push_back(tt_request(FLUSH_PORT, y, 20));
    drain({name, ", jobs"});
    be_jobs = watched[0];
    tt_jobs = watched[1];
    if (be_jobs.size() != BE_JOBS || tt_jobs.size() != TT_JOBS) begin
      fail($sformatf("%s: %0d and %0d jobs, want %0d and %0d", name, be_jobs.size(),
                     tt_jobs.size(), BE_JOBS, TT_JOBS));
      watching = 1'b0;
      return;
    end
    for (int i = TT_JOBS - TT_FLUSHED; i < TT_JOBS; i++) tt_flushed.push_back(tt_jobs[i]);
    want_tt = rewound_row(y, tt_flushed);
    want_be = be_jobs[0].seq_state;
    want_be.restart = m_seq[x].restart;

    // work of the other ports in flight when the rewinds are queued
    held_before = cover_hold_behind_be;
    be_flush_hold[FLUSH_PORT] = 1'b1;
    for (int p = 0; p < PORTS; p++) begin
      if (p == FLUSH_PORT) continue;
      if (time_before(sched_next[p], tl)) sched_next[p] = tl;
      for (int n = 0; n < 20; n++) tt_queue[p].push_back(tt_request(p, pick_stream(p, 1'b0), 20));
    end
    repeat (6) @(posedge clk);
    rewind_in_order[FLUSH_PORT] = 1'b1;
    rewind_percent[FLUSH_PORT] = 50;
    foreach (be_jobs[i]) begin
      rewind_queue[FLUSH_PORT].push_back('{stream: STREAM_W'(x), len: be_jobs[i].len,
                                           seq_state: be_jobs[i].seq_state, replay: 1'b0,
                                           be: 1'b1});
    end
    foreach (tt_flushed[i]) begin
      rewind_queue[FLUSH_PORT].push_back('{stream: STREAM_W'(y), len: tt_flushed[i].len,
                                           seq_state: tt_flushed[i].seq_state, replay: 1'b0,
                                           be: 1'b0});
    end
    m_seq[x] = want_be;
    m_seq[y] = want_tt;
    watched[0].delete();
    watched[1].delete();
    for (int i = 0; i < 3; i++) tt_queue[FLUSH_PORT].push_back(tt_request(FLUSH_PORT, y, 20));
    while (rewind_queue[FLUSH_PORT].size() > 0 || rewind_valid[FLUSH_PORT]) @(posedge clk);
    be_flush_hold[FLUSH_PORT] = 1'b0;
    rewind_in_order[FLUSH_PORT] = 1'b0;
    rewind_percent[FLUSH_PORT] = 100;
    be_queue[FLUSH_PORT].push_back(be_request(x));
    drain({name, ", after"});
    watching = 1'b0;
    if (watched[1].size() == 0 || watched[1][0].seq != want_tt.seq) begin
      fail($sformatf("%s: next tt job carries %0d, want %0d", name,
                     (watched[1].size() == 0) ? 0 : watched[1][0].seq, want_tt.seq));
    end
    if (watched[0].size() == 0 || watched[0][0].seq != want_be.seq) begin
      fail($sformatf("%s: next background job carries %0d, want %0d", name,
                     (watched[0].size() == 0) ? 0 : watched[0][0].seq, want_be.seq));
    end
    if (cover_hold_behind_be == held_before) begin
      fail($sformatf("%s: no current work held behind background rewinds", name));
    end
    $display("%s: streams %0d and %0d go on at %0d and %0d", name, x, y, want_be.seq,
             want_tt.seq);
  endtask

  task automatic commit_latency();
    commit_step_setup();
    meet_strict = 1'b1;
    commit_meets_step(1'b0, 0);
    commit_meets_step(1'b1, 4);
    if (meet_latency > 8) commit_meets_step(1'b1, meet_latency / 2);
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    errors = 0;
    cycle = 0;
    rst_n = 1'b0;
    reg_req = '0;
    strm_commit = '0;
    strm_pending = 1'b0;
    step = '0;
    step_busy = '0;
    stage_next = '0;
    lane_next = '0;
    cal_next = '0;
    rewind_valid = '0;
    rewind = '0;
    tt_rewinds_queued = '0;
    rewind_in_order = '{default: 1'b0};
    m_epoch = '0;
    m_loose = 1'b0;
    check_old = 1'b0;
    rewind_percent = '{default: 100};
    rewind_after_done = '{default: 1'b0};
    last_rewind_take = -100;
    last_step_offer = -100;
    meet_armed = 1'b0;
    meet_watch = 1'b0;
    meet_step_word = -1;
    meet_strict = 1'b0;
    meet_latency = 0;
    cover_meet_window = 0;
    last_old_job = 0;
    tl_inc = 32'd3;
    valid_percent = 0;
    set_ready(0);
    admit_percent = 100;
    admit_mask = '1;
    pool_clear();
    m_active = 1'b0;
    watching = 1'b0;
    for (int p = 0; p < PORTS; p++) begin
      sched_next[p] = '{sec: 48'd5, ns: 32'd0};
    end
    repeat (5) @(posedge clk);

    // control state must be known while the reset is held
    #1;
    if ($isunknown({u_dut.u_job.s1_valid, u_dut.u_job.s1_rewind, u_dut.u_job.s2_valid,
                    u_dut.u_job.s2_rewind, u_dut.u_req.r1_valid, u_dut.u_req.last_port})) begin
      fail("job or request stage control state unknown in reset");
    end
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    jump_in_valid = 1'b0;
    jump_order = '0;
    jump_offset = '0;
    repeat (5) @(posedge clk);

`ifdef STRM_COMMIT_LATENCY_ALONE
    commit_latency();
`else
    jump_checks(300);
    offset_checks(4000);
    configure();
    register_checks();
    refused_values();
    random_traffic(300);
    window_drops();
    bypass_traffic();
    request_rate();
    job_rate();
    blocked_port();
    busy_watch = 1'b1;
    commit_with_queue();
    commit_with_background();
    commit_be_race();
    commit_past_held_background();
    commit_on_held_template();
    commit_unmarked_writes();
    busy_watch = 1'b0;
    commit_idle(time_plus(tl, 32'd2000));
    commit_idle_at_second();
    rewind_check();
    injection_restart();
    first_use_under_next_commit();
    prbs_after_other_mode();
    prbs_order_after_move();
    leave_background(2, 1'b0);
    leave_background(3, 1'b0);
    leave_background(1, 1'b1);
    leave_background(2, 1'b1);
    leave_background(2, 1'b0, 1'b1);
    leave_time_triggered(1);
    leave_time_triggered(3);
    step_setup();
    step_wrap();
    step_rewind(0, 8);
    step_rewind(2, 30);
    step_same_stream();
    step_same_stream();
    step_same_stream();
    step_rewind(1, 3);
    hold_across_ports();
    hold_sequence_busy();
    hold_work_in_flight();
    step_moved_stream(1'b1);
    step_moved_stream(1'b0);
    rewind_overload();
    mark_move_step(MARK_STREAM, 1'b0, 2, 2, 1'b0, 1'b0);
    mark_move_step(MARK_STREAM + 1, 1'b1, 2, 2, 1'b0, 1'b0);
    mark_move_step(MARK_STREAM + 2, 1'b0, 2, 4, 1'b1, 1'b1);
    mark_move_step(MARK_STREAM + 3, 1'b0, 1, 1, 1'b1, 1'b0);
    injection_restart_step(MARK_STREAM + 4, 1'b0);
    injection_restart_step(MARK_STREAM + 5, 1'b1);
    random_traffic(100);
    step_reset(20);
    reset_in_traffic();

    // cases added later run last, so the random draws of the cases above stay as they were
    leave_background(2, 1'b0, 1'b1, 1'b1);
    leave_background(3, 1'b0, 1'b1, 1'b1);
    replay_interleave();
    replay_events();
    step_setup();
    replay_step();
    replay_unknown_next();
    commit_step_sweep();
    old_copy_after_new_copy_step(OLD_COPY_STREAM, 2);
    old_copy_after_new_copy_step(OLD_COPY_STREAM + 1, 0);
    mark_upper_bits();
    step_setup();
    old_work_behind_marks();
    pool_admission();
    pool_random_admit();
    background_flush(0);
    background_flush(1);
    background_flush(2);
    background_flush(0);
    background_flush(3);
    background_flush(4);
    background_flush(5);
    tt_rewind_behind_background();
`endif

    $display("requests %0d, jobs %0d, drops %0d %0d %0d %0d", taken_total, jobs_total,
             got_drops[0], got_drops[1], got_drops[2], got_drops[3]);
    $display("covered: state bypass %0d, prbs bypass %0d, seeds %0d, new copies %0d, long %0d",
             cover_state_bypass, cover_prbs_bypass, cover_seed, cover_new_copy, cover_long);
    $display("covered: injections %p, modifier ops %p, prbs orders %p, length modes %p",
             cover_inject, cover_op, cover_prbs, cover_len_mode);
    $display("covered: job behind rewind %0d, rewind behind job %0d, rewinds written %0d",
             cover_job_behind_rewind, cover_rewind_behind_job, cover_rewind_written);
    $display("covered: held work %0d, old items %0d, held requests %0d", cover_work_hold,
             cover_old_next, cover_request_hold);
    $display("covered: busy checks %0d, retired busy %0d, marked busy %0d", busy_checked,
             busy_retired_seen, busy_marked_seen);
    $display("covered: background rewinds while marks busy %0d, gaps %0d, applied %0d",
             cover_be_rewind_busy, cover_be_rewind_gap, cover_be_rewind_applied);
    $display("covered: work held behind background rewinds %0d, background rewinds beside work %0d",
             cover_hold_behind_be, cover_be_rewind_contended);
    $display("covered: replay jobs %0d, old replay jobs %0d, replay rewinds %0d", replay_jobs_seen,
             replay_old_jobs_seen, replay_rewinds_taken);
`ifndef STRM_COMMIT_LATENCY_ALONE
    if (replay_jobs_seen == 0 || replay_old_jobs_seen == 0 || replay_rewinds_taken == 0) begin
      fail("a replay cover point was not reached");
    end
    if (busy_retired_seen == 0 || busy_marked_seen == 0) begin
      fail("a template busy cover point was not reached");
    end
    if (cover_state_bypass == 0 || cover_prbs_bypass == 0 || cover_seed == 0 ||
        cover_new_copy == 0 || cover_long == 0 || cover_done_held == 0 || cover_leaving_drop == 0 ||
        cover_job_behind_rewind == 0 || cover_rewind_behind_job == 0 ||
        cover_rewind_written == 0 || cover_work_hold == 0 || cover_old_next == 0 ||
        cover_request_hold == 0 || cover_overtake_drop == 0) begin
      fail("a cover point was not reached");
    end
    for (int i = 1; i <= 4; i++) begin
      if (cover_inject[i] == 0 || cover_op[i] == 0 || cover_prbs[i-1] == 0) begin
        fail($sformatf("cover point %0d of injection, modifier or prbs not reached", i));
      end
    end
`endif
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

  initial begin
    #(2.56 * WATCHDOG_CYCLES);
    $error("watchdog: test did not finish in %0d cycles", WATCHDOG_CYCLES);
    $finish;
  end

endmodule
