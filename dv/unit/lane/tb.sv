module tb;

  import stg_pkg::*;
  import stg_lane_pkg::*;
  import stg_regmap_pkg::*;
  import lane_model_pkg::*;

  localparam stg_cfg_t CFG = '{
    ports: 4,
    streams: 4096,
    entries: 8192,
    templates: 64,
    stage_bytes: 16384,
    be_slots: 8,
    ts_depth: 512,
    lookahead_ns: 4000,
    replay_buf_bytes: 32768,
    replay_addr_w: 48,
    replay_burst: 16
  };
  localparam int PORTS = CFG.ports;
  localparam int TEMPLATES = CFG.templates;
  localparam int BUF_LINES = 1 << LINE_W;
  localparam int WATCHDOG_CYCLES = 2_000_000;
  localparam real TARGET_CYCLES_64 = 10.5;
  // A frame goes out one line a cycle. The idle cycles allowed are the two-cycle wait for the
  // checksums and the slots of at most two lines held back for them.
  localparam int WRITE_IDLE_MAX = 4;

  logic                                           clk;
  logic                                           rst_n;

  // unit ports
  stg_reg_req_t                                   reg_req;
  stg_reg_rsp_t                                   reg_rsp;
  logic          [TEMPLATES-1:0]                  tmpl_version;
  logic          [TEMPLATES-1:0]                  tmpl_busy;
  logic          [    PORTS-1:0]                  tt_job_valid;
  stg_job_t      [    PORTS-1:0]                  tt_job;
  logic          [    PORTS-1:0]                  tt_job_ready;
  logic          [    PORTS-1:0]                  be_job_valid;
  stg_job_t      [    PORTS-1:0]                  be_job;
  logic          [    PORTS-1:0]                  be_job_ready;
  stg_next_t     [    PORTS-1:0]                  lane_next;
  logic          [    PORTS-1:0]                  tmpl_release_valid;
  logic          [    PORTS-1:0][   TMPL_W-1:0]  tmpl_release_index;
  logic          [    PORTS-1:0]                  tmpl_release_copy;
  logic          [    PORTS-1:0]                  alloc_valid;
  stg_alloc_t    [    PORTS-1:0]                  alloc;
  logic          [    PORTS-1:0]                  alloc_ready;
  logic          [    PORTS-1:0][     LINE_W-1:0] alloc_start;
  logic          [    PORTS-1:0]                  tt_done;
  logic          [    PORTS-1:0]                  hdr_valid;
  logic          [    PORTS-1:0]                  hdr_first;
  logic          [    PORTS-1:0]                  hdr_last;
  logic          [    PORTS-1:0][     LINE_W-1:0] hdr_index;
  logic          [    PORTS-1:0][LINE_DATA_W-1:0] hdr_data;
  logic          [    PORTS-1:0][ LINE_BYTES-1:0] hdr_head;
  logic          [    PORTS-1:0][ LINE_BYTES-1:0] hdr_keep;
  logic          [    PORTS-1:0][ LINE_WORDS-1:0] hdr_ipv4_words;
  logic          [    PORTS-1:0][ LINE_WORDS-1:0] hdr_udp_words;
  logic          [    PORTS-1:0][ LINE_WORDS-1:0] hdr_pseudo_words;
  logic          [    PORTS-1:0]                  hdr_hold_ipv4;
  logic          [    PORTS-1:0]                  hdr_hold_udp;
  stg_rec_t      [    PORTS-1:0]                  hdr_rec;
  stg_pay_mode_e [    PORTS-1:0]                  hdr_pay_mode;
  logic          [    PORTS-1:0][     PRBS_W-1:0] hdr_prbs;
  logic          [    PORTS-1:0][           31:0] hdr_pay_word;
  logic          [    PORTS-1:0][            3:0] hdr_ipv4_pos;
  logic          [    PORTS-1:0][            3:0] hdr_udp_pos;
  logic          [    PORTS-1:0]                  pay_valid;
  logic          [    PORTS-1:0]                  pay_first;
  logic          [    PORTS-1:0]                  pay_last;
  logic          [    PORTS-1:0][     LINE_W-1:0] pay_index;
  logic          [    PORTS-1:0][LINE_DATA_W-1:0] pay_data;
  logic          [    PORTS-1:0][ LINE_BYTES-1:0] pay_keep;
  logic          [    PORTS-1:0][ LINE_WORDS-1:0] pay_ipv4_words;
  logic          [    PORTS-1:0][ LINE_WORDS-1:0] pay_udp_words;
  logic          [    PORTS-1:0][ LINE_WORDS-1:0] pay_pseudo_words;
  logic          [    PORTS-1:0]                  pay_hold_ipv4;
  logic          [    PORTS-1:0]                  pay_hold_udp;
  stg_rec_t      [    PORTS-1:0]                  pay_rec;
  logic          [    PORTS-1:0][            3:0] pay_ipv4_pos;
  logic          [    PORTS-1:0][            3:0] pay_udp_pos;
  logic          [    PORTS-1:0]                  line_valid;
  stg_line_t     [    PORTS-1:0]                  line;
  logic          [    PORTS-1:0]                  rec_valid;
  stg_rec_t      [    PORTS-1:0]                  rec;
  stg_step_t                                      step;
  logic           [    PORTS-1:0]                 lane_old_tt;
  logic           [    PORTS-1:0]                 lane_flush_valid;
  stg_flush_evt_t [    PORTS-1:0]                 lane_flush;
  logic           [    PORTS-1:0]                 lane_flush_ready;
  logic           [    PORTS-1:0]                 rp_taken;
  logic           [    PORTS-1:0]                 rp_line_valid;
  logic           [    PORTS-1:0][LINE_DATA_W-1:0] rp_line_data;
  logic           [    PORTS-1:0]                 rp_line_last;
  logic           [    PORTS-1:0]                 rp_line_ready;
  logic           [    PORTS-1:0]                 be_done;
  logic           [    PORTS-1:0]                 be_purge;
  logic           [    PORTS-1:0]                 be_idle;

  stg_hdr #(
    .CFG(CFG)
  ) u_hdr (
    .clk(clk),
    .rst_n(rst_n),
    .reg_req(reg_req),
    .reg_rsp(reg_rsp),
    .tmpl_version(tmpl_version),
    .tmpl_busy(tmpl_busy),
    .step(step),
    .tt_job_valid(tt_job_valid),
    .tt_job(tt_job),
    .tt_job_ready(tt_job_ready),
    .be_job_valid(be_job_valid),
    .be_job(be_job),
    .be_job_ready(be_job_ready),
    .lane_next(lane_next),
    .tmpl_release_valid(tmpl_release_valid),
    .tmpl_release_index(tmpl_release_index),
    .tmpl_release_copy(tmpl_release_copy),
    .alloc_valid(alloc_valid),
    .alloc(alloc),
    .alloc_ready(alloc_ready),
    .alloc_start(alloc_start),
    .rp_taken(rp_taken),
    .rp_line_valid(rp_line_valid),
    .rp_line_data(rp_line_data),
    .rp_line_last(rp_line_last),
    .rp_line_ready(rp_line_ready),
    .tt_done(tt_done),
    .be_done(be_done),
    .lane_valid(hdr_valid),
    .lane_first(hdr_first),
    .lane_last(hdr_last),
    .lane_index(hdr_index),
    .lane_data(hdr_data),
    .lane_head(hdr_head),
    .lane_keep(hdr_keep),
    .lane_ipv4_words(hdr_ipv4_words),
    .lane_udp_words(hdr_udp_words),
    .lane_pseudo_words(hdr_pseudo_words),
    .lane_hold_ipv4(hdr_hold_ipv4),
    .lane_hold_udp(hdr_hold_udp),
    .lane_rec(hdr_rec),
    .lane_pay_mode(hdr_pay_mode),
    .lane_prbs(hdr_prbs),
    .lane_pay_word(hdr_pay_word),
    .lane_ipv4_pos(hdr_ipv4_pos),
    .lane_udp_pos(hdr_udp_pos),
    .lane_old_tt(lane_old_tt),
    .lane_flush_valid(lane_flush_valid),
    .lane_flush(lane_flush),
    .lane_flush_ready(lane_flush_ready),
    .be_purge(be_purge),
    .be_idle(be_idle)
  );

  for (genvar p = 0; p < PORTS; p++) begin : g_port
    stg_pay #(
      .CFG(CFG)
    ) u_pay (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(hdr_valid[p]),
      .in_first(hdr_first[p]),
      .in_last(hdr_last[p]),
      .in_index(hdr_index[p]),
      .in_data(hdr_data[p]),
      .in_head(hdr_head[p]),
      .in_keep(hdr_keep[p]),
      .in_ipv4_words(hdr_ipv4_words[p]),
      .in_udp_words(hdr_udp_words[p]),
      .in_pseudo_words(hdr_pseudo_words[p]),
      .in_hold_ipv4(hdr_hold_ipv4[p]),
      .in_hold_udp(hdr_hold_udp[p]),
      .in_rec(hdr_rec[p]),
      .in_pay_mode(hdr_pay_mode[p]),
      .in_prbs(hdr_prbs[p]),
      .in_pay_word(hdr_pay_word[p]),
      .in_ipv4_pos(hdr_ipv4_pos[p]),
      .in_udp_pos(hdr_udp_pos[p]),
      .out_valid(pay_valid[p]),
      .out_first(pay_first[p]),
      .out_last(pay_last[p]),
      .out_index(pay_index[p]),
      .out_data(pay_data[p]),
      .out_keep(pay_keep[p]),
      .out_ipv4_words(pay_ipv4_words[p]),
      .out_udp_words(pay_udp_words[p]),
      .out_pseudo_words(pay_pseudo_words[p]),
      .out_hold_ipv4(pay_hold_ipv4[p]),
      .out_hold_udp(pay_hold_udp[p]),
      .out_rec(pay_rec[p]),
      .out_ipv4_pos(pay_ipv4_pos[p]),
      .out_udp_pos(pay_udp_pos[p])
    );

    stg_csum #(
      .CFG(CFG)
    ) u_csum (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(pay_valid[p]),
      .in_first(pay_first[p]),
      .in_last(pay_last[p]),
      .in_index(pay_index[p]),
      .in_data(pay_data[p]),
      .in_keep(pay_keep[p]),
      .in_ipv4_words(pay_ipv4_words[p]),
      .in_udp_words(pay_udp_words[p]),
      .in_pseudo_words(pay_pseudo_words[p]),
      .in_hold_ipv4(pay_hold_ipv4[p]),
      .in_hold_udp(pay_hold_udp[p]),
      .in_rec(pay_rec[p]),
      .in_ipv4_pos(pay_ipv4_pos[p]),
      .in_udp_pos(pay_udp_pos[p]),
      .line_valid(line_valid[p]),
      .line(line[p]),
      .rec_valid(rec_valid[p]),
      .rec(rec[p]),
      .tt_done(tt_done[p])
    );

    assign be_done[p] = rec_valid[p] && rec[p].be;
  end

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // bookkeeping
  int            errors;
  longint        cycle;

  bit      [7:0] tmem   [TEMPLATES][2] [128];
  layout_t       lmem   [TEMPLATES][2];

  typedef struct {
    stg_job_t job;
    int       start;
    int       lines;
    longint   last_write;
    int       idle;
  } flight_t;

  typedef struct {
    int     port;
    int     be;
    int     lines;
    longint due;
  } release_t;

  stg_job_t                                     src               [PORTS] [2] [        $];
  stg_job_t                                     taken             [PORTS] [2] [        $];
  flight_t                                      flight            [PORTS] [$];
  int                                           release_due       [PORTS] [logic [TMPL_W:0]];
  stg_time_t                                    next_model        [PORTS] [$];
  logic      [      EPOCH_W-1:0]                next_epoch        [PORTS] [$];
  release_t                                     releases          [    $];

  bit        [LINE_DATA_W-1:0]                  stage_mem         [PORTS] [2] [BUF_LINES];
  bit                                           stage_written     [PORTS] [2] [BUF_LINES];
  int                                           used              [PORTS] [2];
  int                                           head              [PORTS] [2];
  int                                           capacity          [    2];
  int                                           grant_percent     [    2];
  int                                           source_percent;
  int                                           release_delay_max;

  int                                           taken_count       [PORTS] [2];
  int                                           granted_count     [PORTS] [2];
  int                                           released_count    [PORTS];
  int                                           discarded_count   [PORTS];
  longint                                       discard_cycle     [PORTS];
  logic      [      EPOCH_W-1:0]                m_epoch;
  int                                           flush_percent;
  int                                           old_built;
  int                                           be_during_step;
  bit                                           step_running;
  int                                           frames_checked;
  int                                           frames_by_class   [    2];
  bit                                           tt_valid_last     [PORTS];
  longint                                       record_cycles     [PORTS] [$];
  longint                                       line_writes       [PORTS];
  int                                           pay_mode_seen     [    8];
  int                                           head_len_seen     [  129];
  int                                           straddle_seen;
  int                                           runt_seen;
  int                                           sig_past_seen;
  int                                           sig_line9_seen;
  int                                           mod_past_seen;
  int                                           udp_over_sig_seen;

  // replay buffer model: frame bytes by tag, and the lines of taken records in order
  typedef struct {
    logic [LINE_DATA_W-1:0] data;
    bit                     last;
  } rp_line_t;

  bytes_t                                       rp_bytes          [PORTS] [logic [SEQ_W-1:0]];
  rp_line_t                                     rp_lines          [PORTS] [$];
  logic      [        SEQ_W-1:0]                rp_tag;
  int                                           rp_percent;
  bit                                           rp_strict;
  int                                           rp_granted        [PORTS];
  int                                           be_discarded      [PORTS];
  int                                           be_purge_grants;
  bit                                           be_asked_last     [PORTS];
  longint                                       be_idle_cycles;
  int                                           rp_discarded      [PORTS];
  int                                           rp_pulled         [PORTS];
  int                                           rp_lines_taken    [PORTS];
  int                                           built_done        [PORTS];
  int                                           rp_frames_checked;
  int                                           rp_old_built;
  int                                           rp_len_seen       [3];
  bit                                           asked_last        [PORTS];
  logic      [        PORTS-1:0]                rp_dropped;

  // A replay job discarded at a step leaves no trace at the ports, so the discard is observed
  // inside the lane and checked against the model.
  for (genvar p = 0; p < PORTS; p++) begin : g_drop_probe
    assign rp_dropped[p] = u_hdr.g_lane[p].u_lane.discard_fire
                           && u_hdr.g_lane[p].u_lane.tt_cand.replay;
  end

  // sink state driven to the unit between clock edges
  logic      [      PORTS-1:0][1:0]             allow_q;
  logic      [      PORTS-1:0][1:0][  LINE_W:0] free_q;
  logic      [      PORTS-1:0][1:0][LINE_W-1:0] head_q;

  function automatic void fail(string message);
    errors++;
    $error("%0t: %s", $time, message);
  endfunction

  // staging sink: grants only what fits, on random cycles
  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      alloc_ready[p] = alloc_valid[p] && allow_q[p][alloc[p].be]
                       && (alloc[p].lines <= free_q[p][alloc[p].be]);
      alloc_start[p] = head_q[p][alloc[p].be];
    end
  end

  function automatic void publish_sink();
    for (int p = 0; p < PORTS; p++) begin
      for (int c = 0; c < 2; c++) begin
        allow_q[p][c] <= ($urandom_range(99) < grant_percent[c]);
        free_q[p][c]  <= (LINE_W + 1)'(capacity[c] - used[p][c]);
        head_q[p][c]  <= LINE_W'(head[p][c]);
      end
    end
  endfunction

  function automatic void check_record(int p, flight_t f);
    stg_job_t job;
    bytes_t   expect_bytes;
    int       c;
    bit       reported;
    job = f.job;
    c   = job.be;
    if (rec[p].be !== job.be || rec[p].start !== LINE_W'(f.start) || rec[p].len !== job.len
        || rec[p].sched !== job.sched || rec[p].stream !== job.stream || rec[p].seq !== job.seq
        || rec[p].seq_state !== job.seq_state || rec[p].epoch !== job.epoch
        || rec[p].bad_fcs !== job.bad_fcs || rec[p].ts_flag !== job.ts_flag
        || rec[p].slot !== job.slot || rec[p].replay !== 1'b0) begin
      fail($sformatf(
           "port %0d: record fields differ from job (stream %0h seq %0h)", p, job.stream, job.seq));
    end
    if (rec[p].sig_en !== lmem[job.tmpl][job.tmpl_copy].flags[FLAG_SIG]
        || rec[p].sig_off !== lmem[job.tmpl][job.tmpl_copy].sig_off[HDR_OFF_W-1:0]) begin
      fail($sformatf("port %0d: record signature position wrong", p));
    end
    expect_bytes = build(job, tmem[job.tmpl][job.tmpl_copy], lmem[job.tmpl][job.tmpl_copy]);
    reported = 1'b0;
    for (int i = 0; i < f.lines; i++) begin
      int address;
      address = (f.start + i) % BUF_LINES;
      if (!stage_written[p][c][address]) begin
        fail($sformatf("port %0d: line %0d of frame (stream %0h) never written", p, i, job.stream));
      end
      for (int j = 0; j < LINE_BYTES; j++) begin
        bit [7:0] want;
        bit [7:0] got;
        want = (16 * i + j < expect_bytes.size()) ? expect_bytes[16*i+j] : 8'h00;
        got  = stage_mem[p][c][address][8*j+:8];
        if (want !== got && !reported) begin
          reported = 1'b1;
          fail($sformatf(
               "port %0d len %0d tmpl %0d/%0d hdr_len %0d mode %0d: byte %0d is %02h, expected %02h",
               p,
               job.len,
               job.tmpl,
               job.tmpl_copy,
               lmem[job.tmpl][job.tmpl_copy].hdr_len,
               job.pay_mode,
               16 * i + j,
               got,
               want
               ));
        end
      end
      stage_written[p][c][address] = 1'b0;
    end
    frames_checked++;
    frames_by_class[c]++;
    pay_mode_seen[job.pay_mode]++;
    head_len_seen[lmem[job.tmpl][job.tmpl_copy].hdr_len]++;
    if (job.len < 64) runt_seen++;
  endfunction

  // a copied replay frame: the record from the job and the bytes exactly as in the buffer
  function automatic void check_replay_record(int p, flight_t f);
    stg_job_t job;
    bytes_t   want_bytes;
    bit       reported;
    job = f.job;
    if (rec[p].be !== 1'b0 || rec[p].start !== LINE_W'(f.start) || rec[p].len !== job.len
        || rec[p].sched !== job.sched || rec[p].stream !== '0 || rec[p].seq !== job.seq
        || rec[p].seq_state !== '0 || rec[p].epoch !== job.epoch
        || rec[p].bad_fcs !== job.bad_fcs || rec[p].ts_flag !== job.ts_flag
        || rec[p].slot !== '0 || rec[p].sig_en !== job.sig_en || rec[p].sig_off !== job.sig_off
        || rec[p].replay !== 1'b1) begin
      fail($sformatf("port %0d: replay record fields differ from job (tag %0h)", p, job.seq));
    end
    if (!rp_bytes[p].exists(job.seq)) begin
      fail($sformatf("port %0d: replay record of unknown tag %0h", p, job.seq));
      return;
    end
    want_bytes = rp_bytes[p][job.seq];
    rp_bytes[p].delete(job.seq);
    reported = 1'b0;
    for (int i = 0; i < f.lines; i++) begin
      int address;
      address = (f.start + i) % BUF_LINES;
      if (!stage_written[p][0][address]) begin
        fail($sformatf("port %0d: line %0d of replay frame %0h never written", p, i, job.seq));
      end
      for (int j = 0; j < LINE_BYTES; j++) begin
        bit [7:0] want;
        bit [7:0] got;
        want = (16 * i + j < want_bytes.size()) ? want_bytes[16*i+j] : 8'h00;
        got  = stage_mem[p][0][address][8*j+:8];
        if (want !== got && !reported) begin
          reported = 1'b1;
          fail($sformatf("port %0d replay len %0d tag %0h: byte %0d is %02h, expected %02h", p,
                         job.len, job.seq, 16 * i + j, got, want));
        end
      end
      stage_written[p][0][address] = 1'b0;
    end
    frames_checked++;
    rp_frames_checked++;
    if (job.len == LEN_RUNT) rp_len_seen[0]++;
    if (job.len == LEN_OVERSIZE) rp_len_seen[1]++;
    if (job.len % 16 == 4) rp_len_seen[2]++;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      publish_sink();
      rp_line_valid <= '0;
      m_epoch = '0;
      for (int p = 0; p < PORTS; p++) begin
        tt_job_valid[p] <= (src[p][0].size() > 0);
        be_job_valid[p] <= (src[p][1].size() > 0);
        if (src[p][0].size() > 0) tt_job[p] <= src[p][0][0];
        if (src[p][1].size() > 0) be_job[p] <= src[p][1][0];
      end
    end else begin
      cycle++;

      // lane_next shows the oldest tt job in the lane, and nothing while old tt work is held
      for (int p = 0; p < PORTS; p++) begin
        bit old;
        old = 1'b0;
        foreach (next_epoch[p][i]) begin
          old |= (next_epoch[p][i] != m_epoch) || step.valid;
        end
        if (lane_old_tt[p] !== old) begin
          fail($sformatf("port %0d: lane_old_tt %0b with %0d tt jobs, old %0b", p, lane_old_tt[p],
                         next_epoch[p].size(), old));
        end
        if (next_model[p].size() == 0 || old) begin
          if (lane_next[p].valid !== 1'b0)
            fail($sformatf("port %0d: lane_next valid with no current tt job", p));
        end else if (lane_next[p].valid !== 1'b1 || lane_next[p].sched !== next_model[p][0]) begin
          fail($sformatf("port %0d: lane_next wrong", p));
        end
      end

      // be_idle: no background job taken and not yet pushed as a record
      for (int p = 0; p < PORTS; p++) begin
        bit held;
        held = (taken[p][1].size() != 0);
        foreach (flight[p][i]) begin
          held |= (flight[p][i].job.be == 1'b1);
        end
        if (be_idle[p] !== !held) begin
          fail($sformatf("port %0d: be_idle %0b with %0d background jobs taken and %0s in build",
                         p, be_idle[p], taken[p][1].size(), held ? "some" : "none"));
        end
        if (be_idle[p] === 1'b1) be_idle_cycles++;
      end

      for (int p = 0; p < PORTS; p++) begin
        // reservations, tt first and no be while a tt job waits
        if (alloc_valid[p] && alloc_ready[p]) begin
          int      c;
          flight_t f;
          c = alloc[p].be;
          // an old tt job that has not asked for lines lets a be job pass
          if (c == 1 && !step_running && (tt_valid_last[p] ||
              taken_count[p][0] != granted_count[p][0] + discarded_count[p] + rp_discarded[p]))
          begin
            fail($sformatf("port %0d: be job started while a tt job was ready", p));
          end
          if (c == 1 && step_running) be_during_step++;
          // while purging, only a background job that asked before is given lines
          if (c == 1 && be_purge[p]) begin
            if (!be_asked_last[p]) begin
              fail($sformatf("port %0d: background job given lines while purging", p));
            end
            be_purge_grants++;
          end
          if (c == 0 && taken[p][0].size() > 0 && taken[p][0][0].epoch != m_epoch) begin
            old_built++;
          end
          if (taken[p][c].size() == 0) begin
            fail($sformatf("port %0d: reservation for class %0d with no job taken", p, c));
          end else begin
            f.job = taken[p][c].pop_front();
            if (c == 0 && rp_taken[p] !== f.job.replay) begin
              fail($sformatf("port %0d: rp_taken %0b at the reservation of a %s job", p,
                             rp_taken[p], f.job.replay ? "replay" : "built"));
            end
            if (f.job.replay) begin
              bytes_t body;
              int     n;
              if (f.job.epoch != m_epoch) begin
                rp_old_built++;
                if (!asked_last[p] && !step.valid) begin
                  fail($sformatf("port %0d: old replay job taken without an earlier request", p));
                end
              end
              if (rp_bytes[p].exists(f.job.seq)) body = rp_bytes[p][f.job.seq];
              n = (int'(f.job.len) - 4 + 15) / 16;
              for (int i = 0; i < n; i++) begin
                rp_line_t l;
                l.data = '0;
                for (int j = 0; j < LINE_BYTES; j++) begin
                  if (16 * i + j < body.size()) l.data[8*j+:8] = body[16*i+j];
                  else l.data[8*j+:8] = 8'($urandom);
                end
                l.last = (i == n - 1);
                rp_lines[p].push_back(l);
              end
              rp_lines_taken[p] += n;
              rp_granted[p]++;
            end
            f.start = alloc_start[p];
            f.lines = (int'(f.job.len) - 4 + 15) / 16;
            f.last_write = -1;
            f.idle = 0;
            if (alloc[p].lines != f.lines) begin
              fail($sformatf(
                   "port %0d: reserved %0d lines for len %0d", p, alloc[p].lines, f.job.len));
            end
            flight[p].push_back(f);
            if (!f.job.replay) release_due[p][{f.job.tmpl, f.job.tmpl_copy}]++;
            used[p][c] += f.lines;
            head[p][c] = (head[p][c] + f.lines) % BUF_LINES;
            granted_count[p][c]++;
          end
        end

        if (rp_taken[p] && !(alloc_valid[p] && alloc_ready[p] && !alloc[p].be)) begin
          fail($sformatf("port %0d: rp_taken outside a time-triggered reservation", p));
        end

        // replay lines pulled
        if (rp_line_valid[p] && rp_line_ready[p]) begin
          if (rp_lines[p].size() == 0) begin
            fail($sformatf("port %0d: replay line pulled that was never offered", p));
          end else begin
            void'(rp_lines[p].pop_front());
          end
          rp_pulled[p]++;
        end

        // replay job discarded at a step, without a report
        if (rp_dropped[p]) begin
          if (taken[p][0].size() == 0) begin
            fail($sformatf("port %0d: replay discard with no tt job waiting", p));
          end else begin
            stg_job_t job;
            job = taken[p][0].pop_front();
            if (!job.replay || (job.epoch == m_epoch && !step.valid)) begin
              fail($sformatf("port %0d: %s job discarded as an old replay job", p,
                             job.replay ? "current replay" : "built"));
            end
            if (lane_flush_valid[p] || rp_taken[p]) begin
              fail($sformatf("port %0d: replay discard reported or taken", p));
            end
            rp_bytes[p].delete(job.seq);
            rp_discarded[p]++;
            void'(next_model[p].pop_back());
            void'(next_epoch[p].pop_back());
          end
        end
        asked_last[p] = alloc_valid[p] && !alloc[p].be && !alloc_ready[p];
        be_asked_last[p] = alloc_valid[p] && alloc[p].be && !alloc_ready[p];

        // job intake
        for (int c = 0; c < 2; c++) begin
          logic valid;
          logic ready;
          valid = c ? be_job_valid[p] : tt_job_valid[p];
          ready = c ? be_job_ready[p] : tt_job_ready[p];
          if (valid && ready) begin
            stg_job_t job;
            job = src[p][c].pop_front();
            taken[p][c].push_back(job);
            taken_count[p][c]++;
            if (c == 0) begin
              next_model[p].push_back(job.sched);
              next_epoch[p].push_back(job.epoch);
            end
          end
        end
        tt_valid_last[p] = tt_job_valid[p];

        // discarded background jobs, while purging and without lines
        if (lane_flush_valid[p] && lane_flush_ready[p] && lane_flush[p].be === 1'b1) begin
          if (!be_purge[p]) begin
            fail($sformatf("port %0d: background job discarded outside a purge", p));
          end
          if (taken[p][1].size() == 0) begin
            fail($sformatf("port %0d: background discard with no background job waiting", p));
          end else begin
            stg_job_t job;
            job = taken[p][1].pop_front();
            if (lane_flush[p].replay !== 1'b0 || lane_flush[p].stream !== job.stream
                || lane_flush[p].len !== job.len || lane_flush[p].seq_state !== job.seq_state) begin
              fail($sformatf("port %0d: background discard of stream %0h reports stream %0h len %0d",
                             p, job.stream, lane_flush[p].stream, lane_flush[p].len));
            end
            release_due[p][{job.tmpl, job.tmpl_copy}]++;
            be_discarded[p]++;
            discard_cycle[p] = cycle;
          end
        end else if (lane_flush_valid[p] && lane_flush_ready[p]) begin
          if (taken[p][0].size() == 0) begin
            fail($sformatf("port %0d: discard with no tt job waiting", p));
          end else begin
            stg_job_t job;
            job = taken[p][0].pop_front();
            if (job.epoch == m_epoch && !step.valid) begin
              fail($sformatf("port %0d: current tt job (stream %0h) discarded", p, job.stream));
            end
            if (job.replay || lane_flush[p].replay !== 1'b0) begin
              fail($sformatf("port %0d: replay job reported as a flushed frame", p));
            end
            if (lane_flush[p].be !== 1'b0) begin
              fail($sformatf("port %0d: discard reported as a background frame", p));
            end
            if (lane_flush[p].stream !== job.stream || lane_flush[p].len !== job.len
                || lane_flush[p].seq_state !== job.seq_state) begin
              fail($sformatf("port %0d: discard of stream %0h reports stream %0h len %0d", p,
                             job.stream, lane_flush[p].stream, lane_flush[p].len));
            end
            release_due[p][{job.tmpl, job.tmpl_copy}]++;
            discarded_count[p]++;
            discard_cycle[p] = cycle;
            void'(next_model[p].pop_back());
            void'(next_epoch[p].pop_back());
          end
        end

        // template release, once per job built or discarded
        if (tmpl_release_valid[p]) begin
          logic [TMPL_W:0] key;
          key = {tmpl_release_index[p], tmpl_release_copy[p]};
          if (!release_due[p].exists(key)) begin
            fail($sformatf("port %0d: release of template %0d copy %0d with no job", p,
                           tmpl_release_index[p], tmpl_release_copy[p]));
          end else begin
            release_due[p][key]--;
            if (release_due[p][key] == 0) begin
              release_due[p].delete(key);
            end
            released_count[p]++;
          end
        end

        // staging writes
        if (line_valid[p]) begin
          int c;
          int offset;
          c = line[p].be;
          line_writes[p]++;
          if (flight[p].size() == 0 || flight[p][0].job.be != c) begin
            fail($sformatf("port %0d: line write outside the frame in build", p));
          end else begin
            offset = (int'(line[p].line) - flight[p][0].start + BUF_LINES) % BUF_LINES;
            if (offset >= flight[p][0].lines) begin
              fail($sformatf("port %0d: line %0d outside reservation", p, line[p].line));
            end else if (stage_written[p][c][line[p].line]) begin
              fail($sformatf("port %0d: line %0d written twice", p, line[p].line));
            end
            if (flight[p][0].last_write >= 0) begin
              flight[p][0].idle += int'(cycle - flight[p][0].last_write - 1);
            end
            flight[p][0].last_write = cycle;
            stage_written[p][c][line[p].line] = 1'b1;
            stage_mem[p][c][line[p].line] = line[p].data;
          end
        end

        // records
        if (rec_valid[p]) begin
          if (flight[p].size() == 0) begin
            fail($sformatf("port %0d: record with no frame in build", p));
          end else begin
            flight_t  f;
            release_t r;
            f = flight[p].pop_front();
            // a discard's release may still wait behind a build's release for a cycle or two
            if (!f.job.replay) built_done[p]++;
            if (released_count[p] - discarded_count[p] - be_discarded[p] +
                int'(cycle - discard_cycle[p] <= 3) < built_done[p]) begin
              fail($sformatf("port %0d: record before its template release", p));
            end
            if (f.job.replay) check_replay_record(p, f);
            else check_record(p, f);
            // replay lines arrive when the source offers them
            if (f.idle > WRITE_IDLE_MAX && (!f.job.replay || rp_strict)) begin
              fail($sformatf(
                   "port %0d: %0d idle cycles inside the writes of a %0d-line frame",
                   p,
                   f.idle,
                   f.lines
                   ));
            end
            record_cycles[p].push_back(cycle);
            if (!f.job.be) begin
              void'(next_model[p].pop_front());
              void'(next_epoch[p].pop_front());
            end
            r.port = p;
            r.be = f.job.be;
            r.lines = f.lines;
            r.due = cycle + $urandom_range(release_delay_max);
            releases.push_back(r);
          end
        end
      end

      // space drains after a random time
      for (int i = releases.size() - 1; i >= 0; i--) begin
        if (releases[i].due <= cycle) begin
          used[releases[i].port][releases[i].be] -= releases[i].lines;
          releases.delete(i);
        end
      end
      publish_sink();
      if (step.valid) m_epoch = step.epoch;
      for (int p = 0; p < PORTS; p++) begin
        lane_flush_ready[p] <= ($urandom_range(99) < flush_percent);
      end

      // replay lines, offered at random and held until pulled
      for (int p = 0; p < PORTS; p++) begin
        logic next_valid;
        if (rp_line_valid[p] && !rp_line_ready[p]) begin
          next_valid = 1'b1;
        end else begin
          next_valid = (rp_lines[p].size() > 0) && ($urandom_range(99) < rp_percent);
        end
        rp_line_valid[p] <= next_valid;
        if (next_valid) begin
          rp_line_data[p] <= rp_lines[p][0].data;
          rp_line_last[p] <= rp_lines[p][0].last;
        end
      end

      // job sources, valid held until taken
      for (int p = 0; p < PORTS; p++) begin
        for (int c = 0; c < 2; c++) begin
          logic valid;
          logic ready;
          logic next_valid;
          valid = c ? be_job_valid[p] : tt_job_valid[p];
          ready = c ? be_job_ready[p] : tt_job_ready[p];
          if (valid && !ready) begin
            next_valid = 1'b1;
          end else begin
            next_valid = (src[p][c].size() > 0) && ($urandom_range(99) < source_percent);
          end
          if (c == 0) begin
            tt_job_valid[p] <= next_valid;
            if (next_valid) tt_job[p] <= src[p][c][0];
          end else begin
            be_job_valid[p] <= next_valid;
            if (next_valid) be_job[p] <= src[p][c][0];
          end
        end
      end
    end
  end

  // register bus
  int reg_outstanding;
  int host_wait_max;

  always @(negedge clk) begin
    if (rst_n) begin
      if (reg_rsp.valid) begin
        if (reg_outstanding == 0) fail("register response with no request");
      end else if (reg_rsp !== '0) begin
        fail("register response bus not zero while idle");
      end
    end
  end

  task automatic reg_access(input bit write, input logic [REG_ADDR_W-1:0] addr,
                            input logic [31:0] wdata, output logic [31:0] rdata, output bit error);
    int waited;
    @(posedge clk);
    reg_req <= '{valid: 1'b1, write: write, addr: addr, wdata: wdata};
    reg_outstanding = 1;
    @(posedge clk);
    reg_req <= '0;
    waited = 0;
    @(negedge clk);
    while (!reg_rsp.valid) begin
      @(negedge clk);
      waited++;
      if (waited > REG_TIMEOUT) begin
        fail($sformatf("register access to %06h not answered in %0d cycles", addr, REG_TIMEOUT));
        break;
      end
    end
    if (waited > host_wait_max) host_wait_max = waited;
    rdata = reg_rsp.rdata;
    error = reg_rsp.error;
    @(posedge clk);
    reg_outstanding = 0;
  endtask

  task automatic reg_write(logic [REG_ADDR_W-1:0] addr, logic [31:0] data, bit expect_error = 1'b0);
    logic [31:0] rdata;
    bit          error;
    reg_access(1'b1, addr, data, rdata, error);
    if (error !== expect_error) begin
      fail($sformatf("write %06h = %08h: error %0d, expected %0d", addr, data, error, expect_error
           ));
    end
  endtask

  task automatic reg_read_check(logic [REG_ADDR_W-1:0] addr, logic [31:0] expect_data,
                                bit expect_error = 1'b0);
    logic [31:0] rdata;
    bit          error;
    reg_access(1'b0, addr, 32'h0, rdata, error);
    if (error !== expect_error) begin
      fail($sformatf("read %06h: error %0d, expected %0d", addr, error, expect_error));
    end else if (!expect_error && rdata !== expect_data) begin
      fail($sformatf("read %06h = %08h, expected %08h", addr, rdata, expect_data));
    end
  endtask

  function automatic logic [REG_ADDR_W-1:0] tmpl_addr(int t, int word);
    return WIN_TMPL_BASE + REG_ADDR_W'(t * TMPL_STRIDE + 4 * word);
  endfunction

  function automatic logic [REG_ADDR_W-1:0] layout_addr(int t, int offset);
    return WIN_LAYOUT_BASE + REG_ADDR_W'(t * LAYOUT_STRIDE + offset);
  endfunction

  function automatic logic [31:0] mod_pos_word(layout_t l, int k);
    return {16'h0, l.mod_en[k], 5'h0, l.mod_width_m1[k], 1'b0, l.mod_off[k]};
  endfunction

  // a template word write whose busy flag is `first` in the cycle the unit takes the request
  // and `next` from the next cycle on
  task automatic reg_busy_edge(int t, bit first, bit next, logic [31:0] data, bit expect_error);
    int waited;
    @(posedge clk);
    reg_req <= '{valid: 1'b1, write: 1'b1, addr: tmpl_addr(t, 3), wdata: data};
    tmpl_busy[t] <= first;
    reg_outstanding = 1;
    @(posedge clk);
    reg_req <= '0;
    tmpl_busy[t] <= next;
    waited = 0;
    @(negedge clk);
    while (!reg_rsp.valid && waited <= REG_TIMEOUT) begin
      @(negedge clk);
      waited++;
    end
    if (!reg_rsp.valid) begin
      fail($sformatf("busy edge write to template %0d not answered", t));
    end else if (reg_rsp.error !== expect_error) begin
      fail($sformatf("busy flag %0b then %0b: write error %0d, expected %0d", first, next,
                     reg_rsp.error, expect_error));
    end
    @(posedge clk);
    reg_outstanding = 0;
    tmpl_busy[t] <= 1'b0;
  endtask

  // writes one template copy through the administrative copy
  task automatic load_copy(int t, int c);
    layout_t l;
    tmpl_version[t] = !c;
    l = lmem[t][c];
    for (int w = 0; w < 32; w++) begin
      reg_write(tmpl_addr(t, w), {
                tmem[t][c][4*w+3], tmem[t][c][4*w+2], tmem[t][c][4*w+1], tmem[t][c][4*w]});
    end
    reg_write(layout_addr(t, L_LAYOUT), {l.sig_off, l.udp_off, l.ipv4_off, l.hdr_len});
    reg_write(layout_addr(t, L_FLAGS), {28'h0, l.flags});
    for (int k = 0; k < MODS; k++) begin
      reg_write(layout_addr(t, L_MOD_POS + 4 * k), mod_pos_word(l, k) | 32'hFFFF_7C80);
    end
  endtask

  task automatic check_copy(int t, int c);
    layout_t l;
    tmpl_version[t] = !c;
    l = lmem[t][c];
    for (int w = 0; w < 32; w++) begin
      reg_read_check(tmpl_addr(t, w), {
                     tmem[t][c][4*w+3], tmem[t][c][4*w+2], tmem[t][c][4*w+1], tmem[t][c][4*w]});
    end
    reg_read_check(layout_addr(t, L_LAYOUT), {l.sig_off, l.udp_off, l.ipv4_off, l.hdr_len});
    reg_read_check(layout_addr(t, L_FLAGS), {28'h0, l.flags});
    for (int k = 0; k < MODS; k++) begin
      reg_read_check(layout_addr(t, L_MOD_POS + 4 * k), mod_pos_word(l, k));
    end
  endtask

  // header length hdr_len with checksum and signature offsets spread over the lines
  function automatic void make_layout(int t, int c, int hdr_len);
    layout_t l;
    l.hdr_len = 8'(hdr_len);
    l.ipv4_off = 8'(2 * $urandom_range(20));
    l.udp_off = l.ipv4_off + 8'd20 + 8'(2 * $urandom_range(4));
    l.sig_off = 8'(2 * $urandom_range(63));
    l.flags = ($urandom_range(3) == 0) ? 4'($urandom) : 4'hF;
    for (int k = 0; k < MODS; k++) begin
      l.mod_en[k] = ($urandom_range(3) != 0);
      l.mod_width_m1[k] = 2'($urandom);
      if ($urandom_range(1)) begin
        l.mod_off[k] = 7'(16 * $urandom_range(1, 7) - $urandom_range(1, 3));
      end else begin
        l.mod_off[k] = 7'($urandom);
      end
    end
    lmem[t][c] = l;
    for (int i = 0; i < 128; i++) begin
      tmem[t][c][i] = 8'($urandom);
    end
  endfunction

  // jobs
  longint sched_ns[PORTS];

  function automatic stg_job_t make_job(int p, bit be, int t, bit c, int len, stg_pay_mode_e mode);
    stg_job_t job;
    job = '0;
    job.stream = STREAM_W'($urandom);
    job.be = be;
    sched_ns[p] += $urandom_range(1, 500);
    job.sched.sec = SEC_W'(sched_ns[p] / 1_000_000_000);
    job.sched.ns = NS_W'(sched_ns[p] % 1_000_000_000);
    job.epoch = m_epoch;
    job.tmpl = TMPL_W'(t);
    job.tmpl_copy = c;
    job.len = LEN_W'(len);
    job.pay_mode = mode;
    job.prbs = PRBS_W'({$urandom} | 32'h1);
    job.pay_word = $urandom;
    for (int k = 0; k < MODS; k++) begin
      job.field[k] = $urandom;
    end
    job.seq = $urandom;
    job.seq_state = {$urandom, $urandom};
    job.bad_fcs = 1'($urandom);
    job.ts_flag = 1'($urandom);
    job.slot = SLOT_W'($urandom);
    return job;
  endfunction

  // a replay job as the job stage passes it, with its frame bytes placed in the buffer model
  function automatic stg_job_t make_replay_job(int p, int len);
    stg_job_t job;
    bytes_t   body;
    job = '0;
    job.replay = 1'b1;
    sched_ns[p] += $urandom_range(1, 500);
    job.sched.sec = SEC_W'(sched_ns[p] / 1_000_000_000);
    job.sched.ns = NS_W'(sched_ns[p] % 1_000_000_000);
    job.epoch = m_epoch;
    job.len = LEN_W'(len);
    job.seq = rp_tag;
    rp_tag++;
    job.bad_fcs = 1'($urandom);
    job.ts_flag = 1'($urandom);
    job.sig_en = 1'($urandom);
    job.sig_off = SIG_OFF_W'(2 * $urandom_range(127));
    body = new[len - 4];
    foreach (body[i]) body[i] = 8'($urandom);
    rp_bytes[p][job.seq] = body;
    return job;
  endfunction

  function automatic int replay_len();
    case ($urandom_range(9))
      0: return LEN_RUNT;
      1: return $urandom_range(300, 1600);
      2: return $urandom_range(LEN_RUNT, LEN_RUNT + 16);
      default: return $urandom_range(LEN_MIN, 200);
    endcase
  endfunction

  function automatic stg_pay_mode_e random_mode();
    return stg_pay_mode_e'($urandom_range(5));
  endfunction

  function automatic void push_job(int p, stg_job_t job);
    layout_t l;
    int      body;
    int      sig_end;
    src[p][job.be].push_back(job);
    if (job.replay) return;
    l = lmem[job.tmpl][job.tmpl_copy];
    body = int'(job.len) - 4;
    for (int k = 0; k < MODS; k++) begin
      int first;
      int last;
      first = int'(l.mod_off[k]);
      last  = first + int'(l.mod_width_m1[k]);
      if (l.mod_en[k] && (first % 16) + int'(l.mod_width_m1[k]) >= 16
          && last < int'(l.hdr_len)) begin
        straddle_seen++;
      end
      if (l.mod_en[k] && last >= int'(l.hdr_len) && first < body) begin
        mod_past_seen++;
      end
    end

    // signature bytes that the payload would cover
    sig_end = int'(l.sig_off) + SIG_BYTES;
    if (l.flags[FLAG_SIG] && sig_end > int'(l.hdr_len) && int'(l.sig_off) < body) begin
      sig_past_seen++;
      if (sig_end > 9 * LINE_BYTES && sig_end <= body) begin
        sig_line9_seen++;
      end
      if (l.flags[FLAG_UDP_CSUM] && l.sig_off >= l.udp_off && sig_end <= body) begin
        udp_over_sig_seen++;
      end
    end
  endfunction

  task automatic wait_idle();
    bit busy;
    int waited;
    waited = 0;
    do begin
      @(posedge clk);
      busy = 1'b0;
      for (int p = 0; p < PORTS; p++) begin
        if (src[p][0].size() || src[p][1].size() || taken[p][0].size() || taken[p][1].size()
            || flight[p].size()) begin
          busy = 1'b1;
        end
      end
      waited++;
    end while (busy && waited < 400_000);
    if (busy) fail("lanes did not drain");
    for (int p = 0; p < PORTS; p++) begin
      if (rp_lines[p].size() != 0 || rp_pulled[p] != rp_lines_taken[p]) begin
        fail($sformatf("port %0d: %0d replay lines taken, %0d pulled, %0d left", p,
                       rp_lines_taken[p], rp_pulled[p], rp_lines[p].size()));
      end
    end
    repeat (20) @(posedge clk);
  endtask

  // phases
  task automatic register_checks();
    // a busy template, marked under a pending commit, refuses writes but serves reads, and the
    // other templates take writes
    tmpl_version[1] = 1'b1;
    reg_write(tmpl_addr(1, 3), 32'hA5A5_0001);
    reg_write(layout_addr(0, L_FLAGS), 32'h2);
    tmpl_busy[1] = 1'b1;
    reg_write(tmpl_addr(1, 3), 32'h5A5A_0002, 1'b1);
    reg_write(layout_addr(1, L_FLAGS), 32'h1, 1'b1);
    reg_read_check(tmpl_addr(1, 3), 32'hA5A5_0001);
    reg_write(tmpl_addr(0, 5), 32'h3C3C_0006);
    reg_write(layout_addr(0, L_FLAGS), 32'h5);
    reg_read_check(tmpl_addr(0, 5), 32'h3C3C_0006);
    reg_read_check(layout_addr(0, L_FLAGS), 32'h5);
    tmpl_busy[1] = 1'b0;

    // the flag is taken in the cycle the write reaches the unit, so a flag that rises one cycle
    // after refuses nothing and one that falls in that cycle refuses nothing either
    reg_busy_edge(1, 1'b0, 1'b1, 32'hA5A5_0007, 1'b0);
    reg_busy_edge(1, 1'b1, 1'b0, 32'h5A5A_0008, 1'b1);
    reg_read_check(tmpl_addr(1, 3), 32'hA5A5_0007);
    reg_write(tmpl_addr(1, 3), 32'hA5A5_0001);

    // jobs on the retired copy refuse writes to that template only
    reg_write(layout_addr(1, L_FLAGS), 32'h3);
    tmpl_busy[1] = 1'b1;
    reg_write(tmpl_addr(1, 3), 32'h5A5A_0003, 1'b1);
    reg_write(layout_addr(1, L_FLAGS), 32'hC, 1'b1);
    reg_write(layout_addr(1, L_LAYOUT), 32'h0000_0040, 1'b1);
    reg_read_check(tmpl_addr(1, 3), 32'hA5A5_0001);
    reg_read_check(layout_addr(1, L_FLAGS), 32'h3);
    reg_write(tmpl_addr(0, 3), 32'h0F0F_0004);
    reg_read_check(tmpl_addr(0, 3), 32'h0F0F_0004);
    tmpl_busy[1] = 1'b0;
    reg_write(tmpl_addr(1, 3), 32'hA5A5_0005);
    reg_read_check(tmpl_addr(1, 3), 32'hA5A5_0005);
    reg_write(tmpl_addr(1, 3), 32'hA5A5_0001);

    // the other copy is separate
    tmpl_version[1] = 1'b0;
    reg_write(tmpl_addr(1, 3), 32'h1234_5678);
    reg_read_check(tmpl_addr(1, 3), 32'h1234_5678);
    tmpl_version[1] = 1'b1;
    reg_read_check(tmpl_addr(1, 3), 32'hA5A5_0001);

    // layout values and unmapped offsets
    reg_write(layout_addr(2, L_LAYOUT), 32'h2A16_0E2A);
    reg_read_check(layout_addr(2, L_LAYOUT), 32'h2A16_0E2A);
    reg_write(layout_addr(2, L_LAYOUT), 32'h2A16_0E81, 1'b1);
    reg_write(layout_addr(2, L_LAYOUT), 32'h2A17_0E2A, 1'b1);
    reg_write(layout_addr(2, L_LAYOUT), 32'h2A16_0F2A, 1'b1);
    reg_write(layout_addr(2, L_LAYOUT), 32'hAA16_0E2A, 1'b1);
    reg_read_check(layout_addr(2, L_LAYOUT), 32'h2A16_0E2A);
    reg_write(layout_addr(2, L_FLAGS), 32'hFFFF_FFFF);
    reg_read_check(layout_addr(2, L_FLAGS), 32'h0000_000F);
    reg_write(layout_addr(2, L_MOD_POS + 12), 32'hFFFF_FFFF);
    reg_read_check(layout_addr(2, L_MOD_POS + 12), 32'h0000_837F);
    reg_read_check(layout_addr(2, L_LAYOUT), 32'h2A16_0E2A);
    reg_write(layout_addr(2, 'h08), 32'h1, 1'b1);
    reg_read_check(layout_addr(2, 'h0C), 32'h0, 1'b1);
    reg_read_check(layout_addr(2, L_MOD_POS + 4 * MODS), 32'h0, 1'b1);
    reg_read_check(layout_addr(2, 'h3C), 32'h0, 1'b1);

    // templates past the configured count
    reg_write(tmpl_addr(TEMPLATES, 0), 32'h1, 1'b1);
    reg_read_check(tmpl_addr(TEMPLATES, 0), 32'h0, 1'b1);
    reg_read_check(layout_addr(TEMPLATES, L_LAYOUT), 32'h0, 1'b1);

    // other windows are left alone
    @(posedge clk);
    reg_req <= '{valid: 1'b1, write: 1'b0, addr: WIN_DESC_BASE, wdata: 32'h0};
    @(posedge clk);
    reg_req <= '0;
    repeat (REG_TIMEOUT + 10) begin
      @(negedge clk);
      if (reg_rsp.valid) fail("answered a request outside its windows");
    end
  endtask

  task automatic load_all();
    for (int t = 0; t < TEMPLATES; t++) begin
      for (int c = 0; c < 2; c++) begin
        make_layout(t, c, 2 * t + c + 1);
        load_copy(t, c);
      end
    end
    for (int t = 0; t < TEMPLATES; t += 7) begin
      check_copy(t, 0);
      check_copy(t, 1);
    end
    for (int t = 0; t < TEMPLATES; t++) begin
      tmpl_version[t] = 1'($urandom);
    end
  endtask

  // every header length 1..128 with lengths 60, 64, 65 and a short random one, every mode
  task automatic header_sweep();
    int n;
    n = 0;
    for (int t = 0; t < TEMPLATES; t++) begin
      for (int c = 0; c < 2; c++) begin
        int lens[4];
        lens = '{LEN_MIN, LEN_MIN + 1, LEN_RUNT, $urandom_range(66, 220)};
        for (int i = 0; i < 4; i++) begin
          push_job(n % PORTS, make_job(
                   n % PORTS, 1'($urandom), t, 1'(c), lens[i], stg_pay_mode_e'(n % 6)));
          n++;
        end
      end
    end
    wait_idle();
  endtask

  task automatic long_frames();
    for (int p = 0; p < PORTS; p++) begin
      push_job(p, make_job(
               p, 1'b0, $urandom_range(TEMPLATES - 2), 1'($urandom), LEN_MAX, random_mode()));
      push_job(p, make_job(
               p, 1'b1, $urandom_range(TEMPLATES - 2), 1'($urandom), LEN_OVERSIZE, random_mode()));
      push_job(p, make_job(
               p, 1'b1, $urandom_range(TEMPLATES - 2), 1'($urandom), LEN_MAX, random_mode()));
      push_job(p, make_job(p, 1'b0, $urandom_range(TEMPLATES - 2), 1'($urandom), 1500, random_mode()
               ));
    end
    wait_idle();
  endtask

  // random traffic against a small be buffer, with host reads and writes to a spare template
  task automatic mixed_traffic(int jobs);
    bit done;
    capacity[1] = 48;
    grant_percent = '{40, 60};
    release_delay_max = 60;
    source_percent = 50;
    for (int i = 0; i < jobs; i++) begin
      int p;
      int len;
      p = $urandom_range(PORTS - 1);
      case ($urandom_range(
        9
      ))
        0: len = LEN_RUNT;
        1: len = $urandom_range(300, 700);
        default: len = $urandom_range(LEN_MIN, 200);
      endcase
      push_job(p, make_job(
               p, 1'($urandom), $urandom_range(TEMPLATES - 2), 1'($urandom), len, random_mode()));
    end
    done = 1'b0;
    fork
      begin
        wait_idle();
        done = 1'b1;
      end
      begin
        int t;
        t = TEMPLATES - 1;
        tmpl_version[t] = 1'b0;
        while (!done) begin
          int          w;
          int          s;
          logic [31:0] value;
          w = $urandom_range(31);
          value = $urandom;
          reg_write(tmpl_addr(t, w), value);
          reg_read_check(tmpl_addr(t, w), value);
          s = $urandom_range(TEMPLATES - 2);
          reg_read_check(tmpl_addr(s, w), {
                         tmem[s][!tmpl_version[s]][4*w+3],
                         tmem[s][!tmpl_version[s]][4*w+2],
                         tmem[s][!tmpl_version[s]][4*w+1],
                         tmem[s][!tmpl_version[s]][4*w]
                         });
        end
      end
    join
    capacity[1] = BUF_LINES;
    grant_percent = '{100, 100};
    release_delay_max = 0;
    source_percent = 100;
  endtask

  // reads administrative template words until the lanes drain
  task automatic host_reads(bit enable);
    bit done;
    done = 1'b0;
    fork
      begin
        wait_idle();
        done = 1'b1;
      end
      begin
        while (enable && !done) begin
          int t;
          int w;
          t = $urandom_range(TEMPLATES - 2);
          w = $urandom_range(31);
          reg_read_check(tmpl_addr(t, w), {
                         tmem[t][!tmpl_version[t]][4*w+3],
                         tmem[t][!tmpl_version[t]][4*w+2],
                         tmem[t][!tmpl_version[t]][4*w+1],
                         tmem[t][!tmpl_version[t]][4*w]
                         });
        end
      end
    join
  endtask

  // 64-byte frames on every port with 42- to 64-byte headers, sink always ready
  task automatic throughput(int frames, int len, output real worst);
    worst = 0.0;
    for (int p = 0; p < PORTS; p++) begin
      record_cycles[p].delete();
      line_writes[p] = 0;
    end
    for (int i = 0; i < frames; i++) begin
      for (int p = 0; p < PORTS; p++) begin
        int k;
        k = $urandom_range(41, 63);
        push_job(p, make_job(p, 1'b0, k / 2, 1'(k % 2), len, random_mode()));
      end
    end
    host_wait_max = 0;
    host_reads(1'b1);
    $display("host answered in at most %0d cycles under full load", host_wait_max);
    for (int p = 0; p < PORTS; p++) begin
      real per_frame;
      int  n;
      int  skip;
      n = record_cycles[p].size();
      skip = (n > 20) ? 4 : 1;
      per_frame = real'(record_cycles[p][n-1] - record_cycles[p][skip]) / real'(n - 1 - skip);
      $display("lane %0d: %0d frames of %0d bytes, %0.2f cycles a frame", p, n, len, per_frame);
      if (per_frame > worst) worst = per_frame;
    end
  endtask

  task automatic empty_header();
    tmpl_version[0] = 1'b1;
    lmem[0][0].hdr_len = 0;
    reg_write(layout_addr(0, L_LAYOUT), {
              lmem[0][0].sig_off, lmem[0][0].udp_off, lmem[0][0].ipv4_off, 8'h00});
    for (int m = 0; m < 6; m++) begin
      push_job(m % PORTS, make_job(m % PORTS, 1'($urandom), 0, 1'b0, LEN_MIN + m, stg_pay_mode_e'(m)
               ));
    end
    wait_idle();
  endtask

  // udp sum of zero, sent as ffff, with a sequence number that cancels the rest of the sum
  task automatic udp_zero_sum();
    int t;
    int c;
    t = TEMPLATES - 2;
    c = 0;
    make_layout(t, c, 96);
    lmem[t][c].flags = 4'hF;
    lmem[t][c].ipv4_off = 8'd14;
    lmem[t][c].udp_off = 8'd34;
    lmem[t][c].sig_off = 8'd42;
    for (int k = 0; k < MODS; k++) begin
      lmem[t][c].mod_en[k] = 1'b0;
    end
    load_copy(t, c);
    for (int i = 0; i < 8; i++) begin
      stg_job_t job;
      bytes_t   frame;
      int       p;
      p = i % PORTS;
      job = make_job(p, 1'($urandom), t, 1'(c), LEN_MIN + 37 * i, random_mode());
      job.seq = '0;
      frame = build(job, tmem[t][c], lmem[t][c]);
      job.seq = {frame[40], frame[41], 16'h0000};
      frame = build(job, tmem[t][c], lmem[t][c]);
      if ({frame[40], frame[41]} != 16'hFFFF) fail("udp zero-sum case not built");
      push_job(p, job);
    end
    wait_idle();
  endtask

  typedef struct {
    int       hdr_len;
    int       ipv4_off;
    int       udp_off;
    int       sig_off;
    bit [3:0] flags;
    bit       mods;
  } placement_t;

  // receiver view of a model frame: every checksum written must verify
  function automatic bit sums_verify(bytes_t frame, layout_t l);
    longint unsigned sum;
    int              ip;
    int              up;
    int              body;
    body = frame.size();
    ip   = int'(l.ipv4_off);
    up   = int'(l.udp_off);
    if (l.flags[FLAG_IPV4]) begin
      sum = 0;
      for (int k = 0; k < 10; k++) begin
        sum += {frame[ip+2*k], frame[ip+2*k+1]};
      end
      if (lane_model_pkg::ones_fold(sum) != 16'hFFFF) return 1'b0;
    end
    if (l.flags[FLAG_UDP_CSUM]) begin
      sum = frame[ip+9];
      for (int k = 0; k < 4; k++) begin
        sum += {frame[ip+12+2*k], frame[ip+13+2*k]};
      end
      sum += {frame[up+4], frame[up+5]};
      for (int pos = up; pos < body; pos += 2) begin
        sum += {frame[pos], (pos + 1 < body) ? frame[pos+1] : 8'h00};
      end
      if (lane_model_pkg::ones_fold(sum) != 16'hFFFF) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Signature, modifiers, lengths and checksums at or past hdr_len, where the payload is written
  // first and must not cover them. The first two rows are the L2 and the IPv4/UDP templates with
  // the signature right after the header.
  task automatic fields_past_header();
    placement_t cases         [8];
    int         lens          [6];
    int         t;
    int         c;
    int         frames_before;
    int         errors_before;
    int         n;
    cases = '{
      '{14, 0, 20, 14, 4'h8, 1'b0},
      '{42, 14, 34, 42, 4'hF, 1'b0},
      '{30, 0, 20, 20, 4'h8, 1'b0},
      '{128, 14, 34, 126, 4'hF, 1'b0},
      '{100, 14, 34, 126, 4'hF, 1'b0},
      '{14, 14, 34, 42, 4'hF, 1'b1},
      '{14, 0, 20, 60, 4'h8, 1'b1},
      '{0, 14, 34, 80, 4'hF, 1'b1}
    };
    lens = '{LEN_RUNT, LEN_MIN, 65, 151, 1518, $urandom_range(152, 400)};
    t = TEMPLATES - 2;
    c = 1;
    frames_before = frames_checked;
    errors_before = errors;
    n = 0;
    foreach (cases[i]) begin
      layout_t l;
      make_layout(t, c, cases[i].hdr_len);
      l = lmem[t][c];
      l.ipv4_off = 8'(cases[i].ipv4_off);
      l.udp_off = 8'(cases[i].udp_off);
      l.sig_off = 8'(cases[i].sig_off);
      l.flags = cases[i].flags;
      l.mod_en = '{default: cases[i].mods};
      l.mod_off = '{14, 30, 31, 63, 100, 127, 95, 16};
      l.mod_width_m1 = '{1, 3, 1, 3, 0, 3, 2, 1};
      lmem[t][c] = l;
      load_copy(t, c);
      for (int m = 0; m < 6; m++) begin
        foreach (lens[k]) begin
          stg_job_t job;
          int       p;
          p   = n % PORTS;
          job = make_job(p, 1'($urandom), t, 1'(c), lens[k], stg_pay_mode_e'(m));
          if (i == 0 && m == 0 && k == 1) begin
            bytes_t frame;
            job.stream = '0;
            job.seq = '0;
            job.be = 1'b0;
            job.ts_flag = 1'b0;
            frame = build(job, tmem[t][c], lmem[t][c]);
            if ({frame[14], frame[15], frame[16], frame[17], frame[18], frame[19], frame[20],
                 frame[21]} != 64'h0005_0000_0000_0000) begin
              fail("model: signature of stream 0, sequence 0 not at bytes 14 to 21");
            end
          end
          if (!sums_verify(build(job, tmem[t][c], lmem[t][c]), lmem[t][c])) begin
            fail($sformatf("model: checksums do not verify, case %0d len %0d", i, lens[k]));
          end
          push_job(p, job);
          n++;
        end
      end
      wait_idle();
    end
    $display("fields past the header: %0d frames, %0d errors", frames_checked - frames_before,
             errors - errors_before);
  endtask

  // A step while tt jobs wait for space: the job that asked is built, the others are discarded
  // and released, and background frames go on.
  task automatic step_sequence(int delay);
    int discards;
    int built;
    int background;
    int waited;
    bit busy;
    discards = 0;
    for (int p = 0; p < PORTS; p++) discards -= discarded_count[p];
    built = old_built;
    background = be_during_step;
    grant_percent = '{0, 80};
    release_delay_max = 10;
    flush_percent = 50;
    for (int i = 0; i < 80; i++) begin
      int p;
      p = i % PORTS;
      if (i % 3 != 1 && i % 5 == 2) begin
        push_job(p, make_replay_job(p, $urandom_range(LEN_RUNT, 300)));
      end else begin
        push_job(p, make_job(p, 1'(i % 3 == 1), $urandom_range(TEMPLATES - 2), 1'($urandom),
                             $urandom_range(LEN_RUNT, 300), random_mode()));
      end
    end
    repeat (delay) @(posedge clk);
    grant_percent[0] = 30;
    repeat (delay) @(posedge clk);
    grant_percent[0] = 0;
    repeat (20) @(posedge clk);

    // event word
    @(negedge clk);
    step.valid = 1'b1;
    step.epoch = m_epoch + 1'b1;
    step_running = 1'b1;
    @(negedge clk);
    step = '0;
    grant_percent[0] = 50;

    // no current tt job reaches a lane that still holds old ones
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
      busy = 1'b0;
      for (int p = 0; p < PORTS; p++) begin
        if (src[p][0].size() != 0 || lane_old_tt[p]) busy = 1'b1;
      end
    end while (busy && waited < 20_000);
    if (busy) fail("old tt jobs still held 20,000 cycles after the step");
    for (int i = 0; i < 20; i++) begin
      int p;
      p = i % PORTS;
      if (i % 4 == 1) begin
        push_job(p, make_replay_job(p, $urandom_range(LEN_RUNT, 300)));
      end else begin
        push_job(p, make_job(p, 1'(i % 4 == 3), $urandom_range(TEMPLATES - 2), 1'($urandom),
                             $urandom_range(LEN_RUNT, 300), random_mode()));
      end
    end
    wait_idle();
    step_running = 1'b0;
    for (int p = 0; p < PORTS; p++) discards += discarded_count[p];
    $display("step: %0d tt jobs discarded, %0d old tt frames built, %0d be frames during the step",
             discards, old_built - built, be_during_step - background);
    if (discards == 0) fail("step: no tt job discarded");
    if (old_built == built) fail("step: no old tt frame with lines built");
    grant_percent = '{100, 100};
    release_delay_max = 0;
    flush_percent = 100;
  endtask

  // A background flush while background jobs wait for space: the jobs that asked for lines are
  // built, the others are discarded and reported, and tt jobs go on. The purge ends on a port
  // once its lane holds no background job and none is offered. With a step inside the purge the
  // old tt discards come first. With grant_waiting the background requests get no lines before
  // the purge and all the lines they ask for in its first cycle, so that each port builds the job
  // that had asked before the new tt jobs reach the lane and take the request over.
  task automatic background_purge(int delay, bit with_step, bit grant_waiting = 1'b0);
    int discards;
    int grants;
    int waited;
    bit busy;
    discards = 0;
    for (int p = 0; p < PORTS; p++) discards -= be_discarded[p];
    grants = be_purge_grants;
    grant_percent = '{60, grant_waiting ? 0 : 15};
    release_delay_max = 30;
    flush_percent = 40;
    source_percent = 70;
    // tt jobs join once the purge runs, so that background requests are still waiting then
    for (int i = 0; i < 120; i++) begin
      push_job(i % PORTS, make_job(i % PORTS, 1'b1, $urandom_range(TEMPLATES - 2), 1'($urandom),
                                   $urandom_range(LEN_RUNT, 300), random_mode()));
    end
    repeat (delay) @(posedge clk);
    @(negedge clk);
    be_purge = '1;
    if (grant_waiting) grant_percent[1] = 100;
    for (int i = 0; i < 40; i++) begin
      push_job(i % PORTS, make_job(i % PORTS, 1'b0, $urandom_range(TEMPLATES - 2), 1'($urandom),
                                   $urandom_range(LEN_RUNT, 300), random_mode()));
    end
    if (with_step) begin
      repeat (3) @(negedge clk);
      step.valid = 1'b1;
      step.epoch = m_epoch + 1'b1;
      step_running = 1'b1;
      @(negedge clk);
      step = '0;
    end

    // each port ends its purge once nothing of its background class is left in the lane
    waited = 0;
    do begin
      @(negedge clk);
      waited++;
      busy = 1'b0;
      for (int p = 0; p < PORTS; p++) begin
        if (be_purge[p] && be_idle[p] && src[p][1].size() == 0 && !be_job_valid[p]) begin
          be_purge[p] = 1'b0;
        end
        busy |= be_purge[p];
      end
    end while (busy && waited < 100_000);
    if (busy) fail("background purge did not end");
    grant_percent = '{100, 100};
    for (int p = 0; p < PORTS; p++) begin
      push_job(p, make_job(p, 1'b1, $urandom_range(TEMPLATES - 2), 1'($urandom),
                           $urandom_range(LEN_RUNT, 300), random_mode()));
    end
    wait_idle();
    step_running = 1'b0;
    for (int p = 0; p < PORTS; p++) discards += be_discarded[p];
    $display("purge: %0d background jobs discarded, %0d that had asked built while purging",
             discards, be_purge_grants - grants);
    if (discards == 0) fail("purge: no background job discarded");
    if (grant_waiting && be_purge_grants - grants != PORTS) begin
      fail($sformatf("purge: %0d waiting background requests granted at the start, %0d expected",
                     be_purge_grants - grants, PORTS));
    end
    grant_percent = '{100, 100};
    release_delay_max = 0;
    flush_percent = 100;
    source_percent = 100;
  endtask

  // reset in mid-traffic, with jobs waiting at the first cycle after it
  function automatic void clear_model();
    for (int p = 0; p < PORTS; p++) begin
      for (int c = 0; c < 2; c++) begin
        src[p][c].delete();
        taken[p][c].delete();
        used[p][c] = 0;
        head[p][c] = 0;
        taken_count[p][c] = 0;
        granted_count[p][c] = 0;
        for (int i = 0; i < BUF_LINES; i++) begin
          stage_written[p][c][i] = 1'b0;
        end
      end
      flight[p].delete();
      release_due[p].delete();
      rp_bytes[p].delete();
      rp_lines[p].delete();
      rp_pulled[p] = 0;
      rp_lines_taken[p] = 0;
      rp_granted[p] = 0;
      rp_discarded[p] = 0;
      built_done[p] = 0;
      asked_last[p] = 1'b0;
      next_model[p].delete();
      next_epoch[p].delete();
      released_count[p] = 0;
      discarded_count[p] = 0;
      discard_cycle[p] = -100;
      tt_valid_last[p]  = 1'b0;
      be_discarded[p] = 0;
      be_asked_last[p] = 1'b0;
    end
    releases.delete();
  endfunction

  task automatic reset_in_traffic(int delay);
    grant_percent = '{80, 80};
    release_delay_max = 10;
    rp_percent = 70;
    for (int i = 0; i < 100; i++) begin
      int p;
      p = i % PORTS;
      if (i % 7 == 3) begin
        push_job(p, make_replay_job(p, replay_len()));
        continue;
      end
      push_job(p, make_job(
               p,
               1'($urandom),
               $urandom_range(
                 TEMPLATES - 2
               ),
               1'($urandom),
               $urandom_range(
                 LEN_RUNT, 400
               ),
               random_mode()
               ));
    end
    repeat (delay) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b0;
    clear_model();
    repeat (5) begin
      @(negedge clk);
      for (int p = 0; p < PORTS; p++) begin
        if (tt_job_ready[p] || be_job_ready[p] || alloc_valid[p] || line_valid[p] || rec_valid[p]
            || tmpl_release_valid[p] || lane_next[p].valid) begin
          fail($sformatf("port %0d: active while in reset", p));
        end
      end
      if (reg_rsp !== '0) fail("register response while in reset");
    end
    for (int i = 0; i < 40; i++) begin
      int p;
      p = i % PORTS;
      if (i % 5 == 4) begin
        push_job(p, make_replay_job(p, replay_len()));
        continue;
      end
      push_job(p, make_job(
               p,
               1'($urandom),
               $urandom_range(
                 TEMPLATES - 2
               ),
               1'($urandom),
               $urandom_range(
                 LEN_RUNT, 400
               ),
               random_mode()
               ));
    end
    @(negedge clk);
    rst_n = 1'b1;
    reg_read_check(tmpl_addr(5, 7), {
                   tmem[5][!tmpl_version[5]][31],
                   tmem[5][!tmpl_version[5]][30],
                   tmem[5][!tmpl_version[5]][29],
                   tmem[5][!tmpl_version[5]][28]
                   });
    wait_idle();
    grant_percent = '{100, 100};
    release_delay_max = 0;
    rp_percent = 100;
  endtask

  // Replay jobs alone, then mixed with built time-triggered and background jobs, against a replay
  // buffer that offers its lines at random and a sink that grants at random. Every length from
  // 60 to 80 and the longest frame are copied.
  task automatic replay_copy();
    int frames_before;
    frames_before = rp_frames_checked;
    grant_percent = '{70, 70};
    release_delay_max = 20;
    source_percent = 80;
    rp_percent = 50;
    for (int len = LEN_RUNT; len <= 80; len++) begin
      push_job(len % PORTS, make_replay_job(len % PORTS, len));
    end
    for (int p = 0; p < PORTS; p++) begin
      push_job(p, make_replay_job(p, LEN_OVERSIZE));
      push_job(p, make_replay_job(p, LEN_MAX));
    end
    wait_idle();
    $display("replay copy alone: %0d frames", rp_frames_checked - frames_before);

    for (int i = 0; i < 500; i++) begin
      int p;
      p = $urandom_range(PORTS - 1);
      rp_percent = 100;
      case ($urandom_range(3))
        0, 1: push_job(p, make_replay_job(p, replay_len()));
        2: begin
          push_job(p, make_job(p, 1'b0, $urandom_range(TEMPLATES - 2), 1'($urandom),
                               $urandom_range(LEN_RUNT, 300), random_mode()));
        end
        default: begin
          push_job(p, make_job(p, 1'b1, $urandom_range(TEMPLATES - 2), 1'($urandom),
                               $urandom_range(LEN_RUNT, 300), random_mode()));
        end
      endcase
    end
    rp_percent = 40;
    fork
      begin
        wait_idle();
      end
      begin
        // the buffer slows down and recovers while frames are copied
        repeat (3000) @(posedge clk);
        rp_percent = 100;
        repeat (3000) @(posedge clk);
        rp_percent = 10;
        repeat (2000) @(posedge clk);
        rp_percent = 70;
      end
    join
    $display("replay mixed with built frames: %0d replay frames", rp_frames_checked - frames_before);
    grant_percent = '{100, 100};
    release_delay_max = 0;
    source_percent = 100;
    rp_percent = 100;
  endtask

  // 64-byte replay frames on every port, buffer and sink always ready
  task automatic replay_throughput(int frames, output real worst);
    worst = 0.0;
    for (int p = 0; p < PORTS; p++) begin
      record_cycles[p].delete();
    end
    for (int i = 0; i < frames; i++) begin
      for (int p = 0; p < PORTS; p++) begin
        push_job(p, make_replay_job(p, LEN_MIN));
      end
    end
    rp_strict = 1'b1;
    wait_idle();
    rp_strict = 1'b0;
    for (int p = 0; p < PORTS; p++) begin
      real per_frame;
      int  n;
      n = record_cycles[p].size();
      per_frame = real'(record_cycles[p][n-1] - record_cycles[p][4]) / real'(n - 5);
      $display("lane %0d: %0d replay frames of %0d bytes, %0.2f cycles a frame", p, n, LEN_MIN,
               per_frame);
      if (per_frame > worst) worst = per_frame;
    end
  endtask

  initial begin
    real worst;
    errors = 0;
    cycle = 0;
    rst_n = 1'b0;
    reg_req = '0;
    tmpl_version = '0;
    tmpl_busy = '0;
    tt_job_valid = '0;
    be_job_valid = '0;
    tt_job = '0;
    be_job = '0;
    step = '0;
    m_epoch = '0;
    be_purge = '0;
    be_purge_grants = 0;
    be_idle_cycles = 0;
    lane_flush_ready = '1;
    flush_percent = 100;
    rp_line_valid = '0;
    rp_line_data = '0;
    rp_line_last = '0;
    rp_tag = 32'h5EED_0000;
    rp_percent = 100;
    rp_strict = 1'b0;
    rp_frames_checked = 0;
    rp_old_built = 0;
    rp_len_seen = '{0, 0, 0};
    step_running = 1'b0;
    old_built = 0;
    be_during_step = 0;
    reg_outstanding = 0;
    capacity = '{BUF_LINES, BUF_LINES};
    grant_percent = '{100, 100};
    source_percent = 100;
    release_delay_max = 0;
    for (int p = 0; p < PORTS; p++) begin
      sched_ns[p] = 64'd1_000_000_000 * p;
      used[p] = '{0, 0};
      head[p] = '{0, 0};
      taken_count[p] = '{0, 0};
      granted_count[p] = '{0, 0};
      released_count[p] = 0;
      discarded_count[p] = 0;
      discard_cycle[p] = -100;
      be_discarded[p] = 0;
      be_asked_last[p] = 1'b0;
      release_due[p].delete();
      tt_valid_last[p] = 1'b0;
      rp_granted[p] = 0;
      rp_discarded[p] = 0;
      rp_pulled[p] = 0;
      rp_lines_taken[p] = 0;
      rp_granted[p] = 0;
      rp_discarded[p] = 0;
      built_done[p] = 0;
      asked_last[p] = 1'b0;
      for (int c = 0; c < 2; c++) begin
        for (int i = 0; i < BUF_LINES; i++) begin
          stage_written[p][c][i] = 1'b0;
        end
      end
    end
    repeat (10) @(posedge clk);
    rst_n = 1'b1;
    repeat (5) @(posedge clk);

    register_checks();
    load_all();
    $display("templates loaded at cycle %0d", cycle);

    grant_percent = '{70, 70};
    release_delay_max = 20;
    source_percent = 80;
    header_sweep();
    $display("header sweep done, %0d frames", frames_checked);
    grant_percent = '{100, 100};
    release_delay_max = 0;
    source_percent = 100;

    long_frames();
    $display("long frames done, %0d frames", frames_checked);

    mixed_traffic(600);
    $display("mixed traffic done, %0d frames", frames_checked);

    empty_header();
    udp_zero_sum();
    fields_past_header();

    replay_copy();

    step_sequence(60);
    step_sequence(5);
    if (be_during_step == 0) fail("no background frame built during a step");
    begin
      int dropped;
      dropped = 0;
      for (int p = 0; p < PORTS; p++) dropped += rp_discarded[p];
      $display("steps: %0d replay jobs discarded, %0d old replay frames copied", dropped,
               rp_old_built);
      if (dropped == 0) fail("no replay job discarded at a step");
    end

    background_purge(40, 1'b0);
    background_purge(200, 1'b1);
    background_purge(3, 1'b0);
    background_purge(40, 1'b0, 1'b1);
    if (be_idle_cycles == 0) fail("be_idle never seen");
    if (be_purge_grants == 0) fail("purge: no background job that had asked was built");

    reset_in_traffic(150);
    reset_in_traffic(7);
    $display("resets in traffic done, %0d frames", frames_checked);

    throughput(120, LEN_MIN, worst);
    if (worst > TARGET_CYCLES_64) begin
      fail($sformatf("64-byte frames take %0.2f cycles, target %0.1f", worst, TARGET_CYCLES_64));
    end
    replay_throughput(120, worst);
    if (worst > TARGET_CYCLES_64) begin
      fail($sformatf("64-byte replay frames take %0.2f cycles, target %0.1f", worst,
                     TARGET_CYCLES_64));
    end
    throughput(6, LEN_MAX, worst);
    $display("9216-byte frames: %0.2f cycles a frame for %0d lines, reservation included", worst,
             (LEN_MAX - 4 + 15) / 16);

    // coverage of the directed points
    for (int m = 0; m < 6; m++) begin
      if (pay_mode_seen[m] == 0) fail($sformatf("payload mode %0d never built", m));
    end
    for (int h = 0; h <= 128; h++) begin
      if (head_len_seen[h] == 0) fail($sformatf("header length %0d never built", h));
    end
    if (straddle_seen == 0) fail("no field straddled a line boundary");
    if (runt_seen == 0) fail("no runt built");
    if (sig_past_seen == 0) fail("no signature past the header");
    if (sig_line9_seen == 0) fail("no signature reaching line 9");
    if (mod_past_seen == 0) fail("no modifier field past the header");
    if (udp_over_sig_seen == 0) fail("no udp checksum over a signature");
    if (frames_by_class[0] == 0 || frames_by_class[1] == 0) fail("a class never built");
    if (rp_len_seen[0] == 0 || rp_len_seen[1] == 0 || rp_len_seen[2] == 0) begin
      fail($sformatf("replay lengths 60, 9600 and 16k+4 copied %0d, %0d and %0d times",
                     rp_len_seen[0], rp_len_seen[1], rp_len_seen[2]));
    end
    for (int p = 0; p < PORTS; p++) begin
      if (release_due[p].size() != 0) begin
        fail($sformatf("port %0d: template never released", p));
      end
    end

    $display("%0d frames compared, %0d errors", frames_checked, errors);
    if (errors == 0) begin
      $display("TEST PASSED");
    end
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $error("watchdog: %0d cycles", WATCHDOG_CYCLES);
    $finish;
  end

endmodule
