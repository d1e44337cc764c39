module stg_strm_job
  import stg_pkg::*;
  import stg_strm_pkg::*;
#(
    parameter stg_pkg::stg_cfg_t CFG = stg_pkg::STG_CFG_FULL,
    parameter int unsigned TT_JOB_DEPTH = 6,
    parameter int unsigned BE_JOB_DEPTH = BE_SLOT_JOBS * CFG.be_slots,
    parameter int unsigned JUMP_BITS_PER_CYCLE = 3,
    localparam int unsigned STREAM_IDX_W = $clog2(CFG.streams),
    localparam int unsigned TMPL_IDX_W = $clog2(CFG.templates),
    localparam int unsigned LIST_ADDR_W = TMPL_IDX_W + 1 + LIST_IDX_W,
    localparam int unsigned PORT_SEL_W = (CFG.ports > 1) ? $clog2(CFG.ports) : 1
) (
    input logic clk,
    input logic rst_n,

    // work from the request stage
    input  logic       work_valid,
    input  strm_work_t work,
    output logic       work_ready,

    // sequence rewind after a flush
    input  logic           [CFG.ports-1:0] rewind_valid,
    input  stg_flush_evt_t [CFG.ports-1:0] rewind,
    output logic           [CFG.ports-1:0] rewind_ready,
    input  logic           [CFG.ports-1:0] tt_rewinds_queued,

    // frame starts, for the launch marks
    input logic            [CFG.ports-1:0] launch_valid,
    input stg_launch_evt_t [CFG.ports-1:0] launch,

    // time step
    input  logic [EPOCH_W-1:0] epoch_cur,
    input  logic               step_valid,
    input  logic               old_held,
    output logic               rewind_pending,

    // commit start, marks the streams whose first job from the new copy starts from the seed
    input logic                   commit_start,
    input logic [CFG.streams-1:0] stream_version,
    input logic [CFG.streams-1:0] stream_mark,

    // modifier definition memory
    input  logic                            moddef_host_valid,
    input  logic                            moddef_host_write,
    input  logic             [TMPL_IDX_W:0] moddef_host_addr,
    input  strm_moddef_row_t                moddef_host_wdata,
    output logic                            moddef_host_grant,
    output strm_moddef_row_t                moddef_host_rdata,

    // list banks
    input  logic                   list_host_valid,
    input  logic                   list_host_write,
    input  logic [  MOD_IDX_W-1:0] list_host_bank,
    input  logic [LIST_ADDR_W-1:0] list_host_addr,
    input  logic [           31:0] list_host_wdata,
    output logic                   list_host_grant,
    output logic [           31:0] list_host_rdata,

    // jobs
    output logic     [CFG.ports-1:0]             tt_job_valid,
    output stg_job_t [CFG.ports-1:0]             tt_job,
    input  logic     [CFG.ports-1:0]             tt_job_ready,
    output logic     [CFG.ports-1:0]             be_job_valid,
    output stg_job_t [CFG.ports-1:0]             be_job,
    input  logic     [CFG.ports-1:0]             be_job_ready,
    output logic     [CFG.ports-1:0]             tt_job_push,
    output logic     [CFG.ports-1:0]             be_job_made,
    output logic     [CFG.ports-1:0][ LEN_W-1:0] be_job_len,
    output logic     [CFG.ports-1:0][SLOT_W-1:0] be_job_slot,

    // background admission and takes
    input  logic         [CFG.ports-1:0][CFG.be_slots-1:0] be_admit,
    output logic         [CFG.ports-1:0]                   be_take_valid,
    output stg_be_take_t [CFG.ports-1:0]                   be_take
);

  // reads of the per-stream memories alternate with their writes
  logic phase;
  logic running;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase   <= 1'b0;
      running <= 1'b0;
    end else begin
      phase   <= !phase;
      running <= 1'b1;
    end
  end

  // stage 0: issue
  logic                  mark_busy;
  logic                  take_rewind;
  logic                  take_work;
  logic [PORT_SEL_W-1:0] rewind_port;
  logic [PORT_SEL_W-1:0] rewind_last;
  logic [  STREAM_W-1:0] s0_stream;
  logic [ CFG.ports-1:0] replay_rewind;
  logic [ CFG.ports-1:0] stream_rewind;
  logic [ CFG.ports-1:0] tt_rewind;
  logic [ CFG.ports-1:0] step_rewind;
  logic                  rewind_any;
  logic                  rewind_eligible;
  logic                  rewind_blocked;
  logic                  tt_queued;

  // A rewind of a replay frame has no stream state and is taken at once. A background rewind
  // needs no launch mark, so only time-triggered rewinds wait for the mark unit.
  for (genvar p = 0; p < CFG.ports; p++) begin : g_rewind_kind
    assign replay_rewind[p] = rewind_valid[p] && rewind[p].replay;
    assign stream_rewind[p] = rewind_valid[p] && !rewind[p].replay;
    assign tt_rewind[p] = stream_rewind[p] && !rewind[p].be;
    assign step_rewind[p] = rewind_valid[p] && !rewind[p].be;
  end

  // Time-triggered rewinds can wait behind background ones in a port's queue, so the queue's own
  // count is used beside the offered heads.
  assign tt_queued = (|tt_rewinds_queued) || (|tt_rewind);

  // Rewinds go round robin across ports, so one port's long rewind keeps no other waiting. The
  // choice leaves out the mark unit, which only gates the chosen port, to keep it off the memory
  // address. A slot lost to a busy mark unit still moves the pointer on, so a time-triggered
  // rewind waiting for it holds back no other port.
  always_comb begin
    logic found;
    rewind_port = '0;
    found = 1'b0;
    for (int p = 0; p < CFG.ports; p++) begin
      if (stream_rewind[p] && (p > 32'(rewind_last)) && !found) begin
        rewind_port = PORT_SEL_W'(p);
        found = 1'b1;
      end
    end
    for (int p = 0; p < CFG.ports; p++) begin
      if (stream_rewind[p] && !found) begin
        rewind_port = PORT_SEL_W'(p);
        found = 1'b1;
      end
    end
  end

  assign rewind_any = |stream_rewind;
  assign rewind_eligible = rewind_any && (rewind[rewind_port].be || !mark_busy);

  // Background and current tt work at the queue head waits for queued tt rewinds while no old
  // tt item is held, because it may have been taken just before a rewind of its stream came. With
  // old items held it takes turns instead, so that old work is never stuck behind it. Background
  // rewinds hold no work. Work of another source that issues ahead of one ends the row's
  // background run, which turns the rewind into a gap.
  logic work_current;
  logic work_hold;
  logic work_open;
  logic work_turn;

  assign work_current = work.be || ((work.epoch == epoch_cur) && !step_valid);
  assign work_hold = work_current && tt_queued && !old_held;
  assign work_open = work_valid && !work_hold;

  // The modifier definitions of the work at the queue head are read in the cycle before it
  // issues, so stage 1 starts from a register. Work and tt rewinds take turns when both wait. A
  // background rewind only takes a slot that no work wants, so a flush costs the other ports no
  // job rate. A hold that starts in between gives the slot to a rewind, and the read is repeated.
  logic moddef_read;
  logic moddef_ready;

  assign moddef_read = running && phase && work_open && (!(|tt_rewind) || work_turn);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      moddef_ready <= 1'b0;
      work_turn <= 1'b0;
      rewind_last <= '0;
    end else begin
      moddef_ready <= moddef_read;
      if (take_rewind) begin
        work_turn   <= 1'b1;
        rewind_last <= rewind_port;
      end else if (take_work) begin
        work_turn <= 1'b0;
      end else if (rewind_blocked) begin
        rewind_last <= rewind_port;
      end
    end
  end

  assign take_work = running && !phase && work_open && moddef_ready;
  assign take_rewind = running && !phase && rewind_eligible && !take_work;
  assign rewind_blocked = running && !phase && rewind_any && !rewind_eligible && !take_work;
  assign work_ready = take_work;
  assign s0_stream = take_work ? work.stream : rewind[rewind_port].stream;

  always_comb begin
    rewind_ready = replay_rewind;
    rewind_ready[rewind_port] = rewind_ready[rewind_port] || take_rewind;
  end

  // pipeline registers
  logic                                  s1_valid;
  logic                                  s1_rewind;
  logic                                  s1_rewind_be;
  logic             [  PORT_W-1:0]       s1_rewind_port;
  strm_work_t                            s1_work;
  stg_seq_state_t                        s1_rewind_state;
  logic                                  s2_valid;
  logic                                  s2_rewind;
  logic                                  s2_rewind_be;
  logic             [  PORT_W-1:0]       s2_rewind_port;
  strm_maker_t                           s2_maker;
  logic                                  s2_mark_known;
  logic             [   SEQ_W-1:0]       s2_mark;
  logic             [         1:0]       s2_restart_kept;
  strm_work_t                            s2_work;
  stg_seq_state_t                        s2_rewind_state;
  stg_seq_state_t                        s2_seq;
  stg_seq_state_t                        s2_start_seq;
  strm_build_t                           s2_build;
  logic                                  s2_seed;
  logic                                  s2_len_restart;
  logic             [    MODS-1:0]       s2_mod_restart;
  logic             [    MODS-1:0][32:0] s2_inc_limit;
  logic             [    MODS-1:0][31:0] s2_addend;
  logic             [    MODS-1:0]       s2_addend_carry;
  logic             [    MODS-1:0]       s2_op_inc;
  logic             [    MODS-1:0]       s2_op_dec;
  logic             [    MODS-1:0]       s2_op_rand;
  logic             [    MODS-1:0]       s2_op_list;
  logic             [    MODS-1:0][32:0] s2_dec_limit;
  strm_moddef_row_t                      s1_moddef;
  strm_moddef_row_t                      s2_moddef;
  logic                                  s3_valid;
  logic                                  s3_rewind;
  logic                                  s3_rewind_be;
  strm_maker_t                           s3_maker;
  logic             [STREAM_W-1:0]       s3_stream;
  logic                                  s3_replay;
  stg_seq_state_t                        s3_next_seq;
  strm_build_t                           s3_next_build;

  // A tt rewind counts as pending from its offer until its row is written in stage 3. Background
  // rewinds hold no request, because the flush itself holds those of their port.
  assign rewind_pending = (|step_rewind) || (|tt_rewinds_queued) ||
                          (s1_valid && s1_rewind && !s1_rewind_be) ||
                          (s2_valid && s2_rewind && !s2_rewind_be) ||
                          (s3_valid && s3_rewind && !s3_rewind_be);

  // memories, left alone by replay work
  stg_seq_state_t                      seq_rdata;
  strm_build_t                         build_rdata;
  strm_maker_t                         maker_rdata;
  strm_moddef_row_t                    moddef_rdata;
  logic                                take_stream_work;
  logic                                s3_write;
  logic             [STREAM_IDX_W-1:0] row_addr;

  assign take_stream_work = take_work && !work.replay;
  assign s3_write = s3_valid && !s3_replay;
  assign row_addr = s3_write ? s3_stream[STREAM_IDX_W-1:0] : s0_stream[STREAM_IDX_W-1:0];

  stg_ram_sp #(
      .WIDTH($bits(stg_seq_state_t)),
      .DEPTH(CFG.streams)
  ) u_seq_ram (
      .clk  (clk),
      .en   (take_stream_work || take_rewind || s3_write),
      .we   (s3_write),
      .addr (row_addr),
      .wdata(s3_next_seq),
      .rdata(seq_rdata)
  );

  // maker of each row, kept apart so the sequence state stays narrow in jobs and records
  stg_ram_sp #(
      .WIDTH($bits(strm_maker_t)),
      .DEPTH(CFG.streams)
  ) u_maker_ram (
      .clk  (clk),
      .en   (take_stream_work || take_rewind || s3_write),
      .we   (s3_write),
      .addr (row_addr),
      .wdata(s3_maker),
      .rdata(maker_rdata)
  );

  stg_ram_sp #(
      .WIDTH($bits(strm_build_t)),
      .DEPTH(CFG.streams)
  ) u_build_ram (
      .clk  (clk),
      .en   (take_stream_work || (s3_write && !s3_rewind)),
      .we   (s3_write),
      .addr (row_addr),
      .wdata(s3_next_build),
      .rdata(build_rdata)
  );

  assign moddef_host_grant = moddef_host_valid && !phase;
  assign moddef_host_rdata = moddef_rdata;

  stg_ram_sp #(
      .WIDTH($bits(strm_moddef_row_t)),
      .DEPTH(2 * CFG.templates)
  ) u_moddef_ram (
      .clk  (clk),
      .en   ((moddef_read && !work.replay) || moddef_host_grant),
      .we   (moddef_host_grant && moddef_host_write),
      .addr (moddef_read ? {work.tmpl[TMPL_IDX_W-1:0], work.tmpl_copy} : moddef_host_addr),
      .wdata(moddef_host_wdata),
      .rdata(moddef_rdata)
  );

  // stage 1: bypass and per-stream flags
  logic [             1:0][CFG.streams-1:0] fresh;
  logic [ CFG.streams-1:0]                  seq_valid;
  logic [ CFG.streams-1:0]                  build_valid;
  logic [STREAM_IDX_W-1:0]                  s1_index;
  logic                                     s1_bypass;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      s1_rewind <= 1'b0;
      s1_rewind_be <= 1'b0;
    end else begin
      s1_valid <= take_rewind || take_work;
      s1_rewind <= take_rewind;
      s1_rewind_be <= take_rewind && rewind[rewind_port].be;
    end
  end

  always_ff @(posedge clk) begin
    s1_moddef <= moddef_rdata;
    if (take_work) begin
      s1_work <= work;
    end else if (take_rewind) begin
      s1_work <= '0;
      s1_work.stream <= rewind[rewind_port].stream;
    end
    s1_rewind_state <= rewind[rewind_port].seq_state;
    s1_rewind_port  <= PORT_W'(rewind_port);
  end

  // state values that restart from the seed are found here, a stage ahead of their use
  logic        s1_fresh_copy;
  logic        s1_seed;
  logic        s1_take_bypass;
  strm_build_t s1_build;

  function automatic logic outside(logic [31:0] value, logic [31:0] low, logic [31:0] high);
    return (value < low) || (value > high);
  endfunction

  function automatic logic mod_outside(logic [31:0] value, logic [2:0] op,
                                       logic [LIST_IDX_W-1:0] last, logic [31:0] low,
                                       logic [31:0] high);
    if (op == MOD_LIST) begin
      return value > 32'(last);
    end
    return outside(value, low, high);
  endfunction

  // max - step and min + step bound the next value, and they are the next value after a restart

  logic [MODS-1:0][32:0] s1_inc_limit;
  logic [MODS-1:0][32:0] s1_dec_limit;

  always_comb begin
    for (int k = 0; k < MODS; k++) begin
      s1_inc_limit[k] = 33'(s1_moddef[k].max) - 33'(s1_moddef[k].step);
      s1_dec_limit[k] = 33'(s1_moddef[k].min) + 33'(s1_moddef[k].step);
    end
  end

  assign s1_fresh_copy = fresh[s1_work.copy][s1_index];
  assign s1_seed = !build_valid[s1_index] || s1_fresh_copy;
  assign s1_take_bypass = s1_bypass && !s3_rewind;
  assign s1_build = s1_take_bypass ? s3_next_build : build_rdata;
  assign s1_index = s1_work.stream[STREAM_IDX_W-1:0];
  // The item ahead, job or rewind, is in stage 2 when this one issues, so the bypass is decided a
  // cycle early. A rewind passes on the row it wrote or kept.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_bypass <= 1'b0;
    end else begin
      s1_bypass <= s2_valid && !s2_work.replay && (s2_work.stream == s0_stream);
    end
  end

  // Each descriptor copy keeps its own fresh bit, because the copy in force may still be unused
  // when the next commit marks its stream again, as when every request since the last commit was
  // dropped before the start time.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_valid <= '0;
      build_valid <= '0;
      fresh <= '0;
    end else begin
      if (commit_start) begin
        fresh[0] <= fresh[0] | (stream_mark & stream_version);
        fresh[1] <= fresh[1] | (stream_mark & ~stream_version);
      end
      if (s1_valid && !s1_work.replay) begin
        seq_valid[s1_index] <= 1'b1;
        if (!s1_rewind) begin
          build_valid[s1_index] <= 1'b1;
          fresh[s1_work.copy][s1_index] <= commit_start && stream_mark[s1_index] &&
                                           (stream_version[s1_index] != s1_work.copy);
        end
      end
    end
  end

  // launch marks, read in the issue slot of a rewind
  logic             mark_known;
  logic [SEQ_W-1:0] mark;

  stg_strm_mark #(
      .CFG(CFG)
  ) u_mark (
      .clk         (clk),
      .rst_n       (rst_n),
      .launch_valid(launch_valid),
      .launch      (launch),
      .clear_valid (s1_valid && !s1_rewind && s1_work.be),
      .clear_stream(s1_work.stream),
      .check_valid (take_rewind && !rewind[rewind_port].be),
      .check_stream(rewind[rewind_port].stream),
      .check_known (mark_known),
      .check_mark  (mark),
      .busy        (mark_busy)
  );

  // The first job on a new descriptor copy restarts the injection counters along with the build
  // state. The sequence number runs on. The job reports the counters it found with the restart
  // bit of its copy set, so a flush of that job puts the counters back for the old copy and hands
  // the restart to the stored row, where the next job on the new copy takes it. A rewind passes
  // the stored row on untouched.
  stg_seq_state_t       s1_stored;
  strm_maker_t          s1_maker;
  stg_seq_state_t       s1_seq;
  stg_seq_state_t       s1_start_seq;
  logic                 s1_inj_restart;
  logic           [1:0] s1_restart_kept;

  always_comb begin
    if (s1_bypass) begin
      s1_stored = s3_next_seq;
    end else if (seq_valid[s1_index]) begin
      s1_stored = seq_rdata;
    end else begin
      s1_stored = '0;
    end

    if (s1_bypass) begin
      s1_maker = s3_maker;
    end else if (seq_valid[s1_index]) begin
      s1_maker = maker_rdata;
    end else begin
      s1_maker = '0;
    end
    s1_inj_restart = !s1_rewind && (s1_fresh_copy || s1_stored.restart[s1_work.copy]);
    s1_seq = s1_stored;
    s1_restart_kept = s1_stored.restart;
    if (!s1_rewind) begin
      s1_seq.restart = '0;
      s1_seq.restart[s1_work.copy] = s1_inj_restart;
      s1_restart_kept[s1_work.copy] = 1'b0;
    end
    s1_start_seq = s1_seq;
    if (s1_inj_restart) begin
      s1_seq.inj_phase = '0;
      s1_seq.inj_done  = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
      s2_rewind <= 1'b0;
      s2_rewind_be <= 1'b0;
      s3_rewind_be <= 1'b0;
    end else begin
      s2_valid <= s1_valid;
      s2_rewind <= s1_rewind;
      s2_rewind_be <= s1_rewind_be;
      s3_rewind_be <= s2_rewind_be;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid) begin
      s2_work <= s1_work;
      s2_rewind_state <= s1_rewind_state;
      s2_rewind_port <= s1_rewind_port;
      s2_maker <= s1_maker;
      s2_moddef <= s1_moddef;
      s2_seed <= s1_seed;
      s2_len_restart <= s1_seed || outside(
          s1_build.len_state, 32'(s1_work.len_min), 32'(s1_work.len_max)
      );
      for (int k = 0; k < MODS; k++) begin
        s2_mod_restart[k] <= s1_seed || mod_outside(
            s1_build.mod_state[k],
            s1_moddef[k].op,
            s1_moddef[k].last,
            s1_moddef[k].min,
            s1_moddef[k].max
        );
        s2_inc_limit[k] <= s1_inc_limit[k];
        s2_op_inc[k] <= (s1_moddef[k].op == MOD_INC);
        s2_addend[k] <= (s1_moddef[k].op == MOD_DEC) ? ~s1_moddef[k].step : s1_moddef[k].step;
        s2_addend_carry[k] <= (s1_moddef[k].op == MOD_DEC);
        s2_op_dec[k] <= (s1_moddef[k].op == MOD_DEC);
        s2_op_rand[k] <= (s1_moddef[k].op == MOD_RAND);
        s2_op_list[k] <= (s1_moddef[k].op == MOD_LIST);
        s2_dec_limit[k] <= s1_dec_limit[k];
      end
      s2_seq <= s1_seq;
      s2_start_seq <= s1_start_seq;
      s2_restart_kept <= s1_restart_kept;
      s2_mark_known <= mark_known;
      s2_mark <= mark;
      s2_build <= s1_build;
    end
  end

  // stage 2: sequence, injection, length and modifier state
  stg_seq_state_t                             next_seq;
  strm_maker_t                                next_maker;
  strm_build_t                                next_build;
  logic           [SEQ_W-1:0]                 frame_seq;
  strm_override_e                             len_override;
  logic                                       bad_fcs;
  logic           [LEN_W-1:0]                 len_base;
  logic                                       len_random;
  logic           [     31:0]                 len_x;
  logic           [     32:0]                 len_range;
  logic           [ MODS-1:0][          31:0] mod_value;
  logic           [ MODS-1:0][LIST_IDX_W-1:0] mod_index;
  logic           [ MODS-1:0][          31:0] mod_x;
  logic           [ MODS-1:0][          32:0] mod_range;

  stg_strm_next u_next (
      .clk         (clk),
      .rst_n       (rst_n),
      .check       (s2_valid && !s2_rewind && !s2_work.replay),
      .work        (s2_work),
      .rewind      (s2_rewind),
      .rewind_state(s2_rewind_state),
      .rewind_be   (s2_rewind_be),
      .rewind_port (s2_rewind_port),
      .maker       (s2_maker),
      .mark_known  (s2_mark_known),
      .mark        (s2_mark),
      .seq         (s2_seq),
      .restart_kept(s2_restart_kept),
      .build       (s2_build),
      .moddef      (s2_moddef),
      .seed        (s2_seed),
      .len_restart (s2_len_restart),
      .mod_restart (s2_mod_restart),
      .inc_limit   (s2_inc_limit),
      .dec_limit   (s2_dec_limit),
      .addend      (s2_addend),
      .addend_carry(s2_addend_carry),
      .op_inc      (s2_op_inc),
      .op_dec      (s2_op_dec),
      .op_rand     (s2_op_rand),
      .op_list     (s2_op_list),
      .next_seq    (next_seq),
      .next_maker  (next_maker),
      .next_build  (next_build),
      .frame_seq   (frame_seq),
      .len_override(len_override),
      .bad_fcs     (bad_fcs),
      .len_base    (len_base),
      .len_random  (len_random),
      .len_x       (len_x),
      .len_range   (len_range),
      .mod_value   (mod_value),
      .mod_index   (mod_index),
      .mod_x       (mod_x),
      .mod_range   (mod_range)
  );

  always_ff @(posedge clk) begin
    if (s2_valid) begin
      s3_maker <= next_maker;
    end
  end

  // stages 3 to 6: list reads, random draws and the job
  logic                  s6_valid;
  stg_job_t              s6_job;
  logic     [PORT_W-1:0] s6_port;
  logic                  s6_seed;

  stg_strm_draw #(
      .CFG(CFG)
  ) u_draw (
      .clk            (clk),
      .rst_n          (rst_n),
      .phase          (phase),
      .s2_valid       (s2_valid),
      .s2_rewind      (s2_rewind),
      .s2_work        (s2_work),
      .s2_seed        (s2_seed),
      .s2_seq         (s2_start_seq),
      .s2_moddef      (s2_moddef),
      .next_seq       (next_seq),
      .next_build     (next_build),
      .frame_seq      (frame_seq),
      .len_override   (len_override),
      .bad_fcs        (bad_fcs),
      .len_base       (len_base),
      .len_random     (len_random),
      .len_x          (len_x),
      .len_range      (len_range),
      .mod_value      (mod_value),
      .mod_index      (mod_index),
      .mod_x          (mod_x),
      .mod_range      (mod_range),
      .s3_valid       (s3_valid),
      .s3_rewind      (s3_rewind),
      .s3_stream      (s3_stream),
      .s3_replay      (s3_replay),
      .s3_next_seq    (s3_next_seq),
      .s3_next_build  (s3_next_build),
      .list_host_valid(list_host_valid),
      .list_host_write(list_host_write),
      .list_host_bank (list_host_bank),
      .list_host_addr (list_host_addr),
      .list_host_wdata(list_host_wdata),
      .list_host_grant(list_host_grant),
      .list_host_rdata(list_host_rdata),
      .s6_valid       (s6_valid),
      .s6_job         (s6_job),
      .s6_port        (s6_port),
      .s6_seed        (s6_seed)
  );

  // stages 7 to 9: prbs start state, the tt job fifos and the be job pools
  stg_strm_out #(
      .CFG                (CFG),
      .TT_JOB_DEPTH       (TT_JOB_DEPTH),
      .BE_JOB_DEPTH       (BE_JOB_DEPTH),
      .JUMP_BITS_PER_CYCLE(JUMP_BITS_PER_CYCLE)
  ) u_out (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (s6_valid),
      .in_job       (s6_job),
      .in_port      (s6_port),
      .in_seed      (s6_seed),
      .tt_job_valid (tt_job_valid),
      .tt_job       (tt_job),
      .tt_job_ready (tt_job_ready),
      .be_job_valid (be_job_valid),
      .be_job       (be_job),
      .be_job_ready (be_job_ready),
      .tt_job_push  (tt_job_push),
      .be_job_made  (be_job_made),
      .be_job_len   (be_job_len),
      .be_job_slot  (be_job_slot),
      .be_admit     (be_admit),
      .be_take_valid(be_take_valid),
      .be_take      (be_take)
  );

`ifndef SYNTHESIS
  // The specification counts every start in the launch mark. The recorded mark leaves out the
  // background starts and forgets the others at each background job. The commit rules hide the
  // difference, so every rewind must find the same gap in this model of the specified mark.
  logic [CFG.streams-1:0]            spec_known;
  logic [      SEQ_W-1:0]            spec_mark         [CFG.streams];
  logic [  CFG.ports-1:0]            spec_start;
  logic [  CFG.ports-1:0]            spec_next_known;
  logic [  CFG.ports-1:0][SEQ_W-1:0] spec_next_mark;
  logic                              s1_spec_known;
  logic [      SEQ_W-1:0]            s1_spec_mark;
  logic                              s2_spec_known;
  logic [      SEQ_W-1:0]            s2_spec_mark;
  logic [      SEQ_W-1:0]            spec_distance;
  logic [      SEQ_W-1:0]            recorded_distance;

  for (genvar p = 0; p < CFG.ports; p++) begin : g_spec_start
    assign spec_start[p] = launch_valid[p] && !launch[p].replay;
  end

  always_comb begin
    for (int p = 0; p < CFG.ports; p++) begin
      logic [STREAM_IDX_W-1:0] index;
      logic [       SEQ_W-1:0] distance;
      index = launch[p].stream[STREAM_IDX_W-1:0];
      spec_next_known[p] = spec_known[index];
      spec_next_mark[p] = spec_mark[index];
      for (int q = 0; q < CFG.ports; q++) begin
        distance = launch[q].seq - spec_next_mark[p];
        if (spec_start[q] && (launch[q].stream == launch[p].stream) &&
            (!spec_next_known[p] || ((distance != '0) && !distance[SEQ_W-1]))) begin
          spec_next_known[p] = 1'b1;
          spec_next_mark[p]  = launch[q].seq;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spec_known <= '0;
    end else begin
      for (int p = 0; p < CFG.ports; p++) begin
        if (spec_start[p]) begin
          spec_known[launch[p].stream[STREAM_IDX_W-1:0]] <= 1'b1;
          spec_mark[launch[p].stream[STREAM_IDX_W-1:0]]  <= spec_next_mark[p];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take_rewind) begin
      s1_spec_known <= spec_known[rewind[rewind_port].stream[STREAM_IDX_W-1:0]];
      s1_spec_mark  <= spec_mark[rewind[rewind_port].stream[STREAM_IDX_W-1:0]];
    end
    if (s1_valid) begin
      s2_spec_known <= s1_spec_known;
      s2_spec_mark  <= s1_spec_mark;
    end
  end

  assign spec_distance = s2_spec_mark - s2_rewind_state.seq;
  assign recorded_distance = s2_mark - s2_rewind_state.seq;

  gap_as_specified :
  assert property (@(posedge clk) disable iff (!rst_n)
    s2_valid && s2_rewind && !s2_rewind_be |->
    (s2_spec_known && !spec_distance[SEQ_W-1]) == (s2_mark_known && !recorded_distance[SEQ_W-1]))
  else
    $error(
        "stg_strm_job: stream %0d row %0d, specified mark %0d, recorded mark %0d",
        s2_work.stream,
        s2_rewind_state.seq,
        s2_spec_mark,
        s2_mark
    );

  // Every issue slot in which no work is open goes to a rewind or moves the round robin on, so a
  // background rewind is taken within one slot a port of such cycles in a row. Work can delay it
  // without a bound, which the job rate keeps to a share of the slots.
  localparam int unsigned BE_REWIND_WAIT = 2 * CFG.ports;
  localparam int unsigned WAIT_W = $clog2(BE_REWIND_WAIT + 1);

  logic [CFG.ports-1:0]             be_rewind;
  logic [CFG.ports-1:0][WAIT_W-1:0] be_rewind_wait;

  for (genvar p = 0; p < CFG.ports; p++) begin : g_be_rewind
    assign be_rewind[p] = stream_rewind[p] && rewind[p].be;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      be_rewind_wait <= '0;
    end else begin
      for (int p = 0; p < CFG.ports; p++) begin
        if (be_rewind[p] && !rewind_ready[p] && !work_open) begin
          be_rewind_wait[p] <= be_rewind_wait[p] + 1'b1;
        end else begin
          be_rewind_wait[p] <= '0;
        end
      end
    end
  end

  for (genvar p = 0; p < CFG.ports; p++) begin : g_port
    rewind_served :
    assert property (@(posedge clk) disable iff (!rst_n)
      rewind_valid[p] && !rewind[p].be |-> ##[0:8*CFG.ports] rewind_ready[p])
    else $error("stg_strm_job: port %0d rewind waited too long", p);

    background_rewind_served :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(be_rewind_wait[p]) < BE_REWIND_WAIT)
    else $error("stg_strm_job: port %0d background rewind waited with no work open", p);

    replay_rewind_at_once :
    assert property (@(posedge clk) disable iff (!rst_n) replay_rewind[p] |-> rewind_ready[p])
    else $error("stg_strm_job: port %0d replay rewind kept waiting", p);

    rewind_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
      rewind_valid[p] && !rewind_ready[p] |=> rewind_valid[p] && $stable(
        rewind[p]
    ))
    else $error("stg_strm_job: port %0d rewind changed before it was taken", p);
  end

  logic [CFG.ports-1:0] launch_be;

  for (genvar p = 0; p < CFG.ports; p++) begin : g_launch_be
    assign launch_be[p] = launch[p].be;
  end

  job_rate :
  assert property (@(posedge clk) disable iff (!rst_n)
    (take_work || take_rewind) |=> !(take_work || take_rewind))
  else $error("stg_strm_job: two issues in consecutive cycles");

  reads_and_writes_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !((take_work || take_rewind) && s3_valid))
  else $error("stg_strm_job: state read and write in one cycle");

  current_work_after_rewinds :
  assert property (@(posedge clk) disable iff (!rst_n)
    take_work && work_current |-> !tt_queued || old_held)
  else $error("stg_strm_job: current work of port %0d taken with rewinds queued", work.port);

  // Old work waits while the mark unit's single port makes a read and a write for each held start
  // (one a port), the writes of two starts in flight and a bubble after an odd last read, and then
  // issues within three cycles, behind one rewind.
  localparam int unsigned MARK_BUSY_MAX = 2 * CFG.ports + 3;
  localparam int unsigned OLD_WORK_WAIT = MARK_BUSY_MAX + 3;

  old_work_served :
  assert property (@(posedge clk) disable iff (!rst_n)
    work_valid && !work_current |-> ##[0:OLD_WORK_WAIT] work_ready)
  else $error("stg_strm_job: old tt work of port %0d kept waiting", work.port);

  // a start recorded after a rewind was looked up could be missed by it
  start_before_rewinds :
  assert property (@(posedge clk) disable iff (!rst_n)
    (|(launch_valid & ~launch_be)) |-> !rewind_pending)
  else $error("stg_strm_job: time-triggered frame started while rewinds were pending");

  issue_one_kind :
  assert property (@(posedge clk) disable iff (!rst_n) !(take_work && take_rewind))
  else $error("stg_strm_job: work and rewind issued together");

  host_slots_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !(moddef_host_grant && moddef_read))
  else $error("stg_strm_job: host access in a datapath slot");

  work_known :
  assert property (@(posedge clk) disable iff (!rst_n) take_work |-> !$isunknown(work.stream))
  else $error("stg_strm_job: unknown stream");
`endif

endmodule
