module stg_strm_job
  import stg_pkg::*;
  import stg_strm_pkg::*;
#(
    parameter stg_pkg::stg_cfg_t CFG = stg_pkg::STG_CFG_FULL,
    parameter int unsigned TT_JOB_DEPTH = 6,
    parameter int unsigned BE_JOB_DEPTH = 4,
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
    output logic     [CFG.ports-1:0][SLOT_W-1:0] be_job_slot
);

  localparam int unsigned JUMP_CYCLES = (PRBS_W + JUMP_BITS_PER_CYCLE - 1) / JUMP_BITS_PER_CYCLE;
  localparam int unsigned LINE_STAGES = 1 + JUMP_CYCLES;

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

  // rewinds round robin across ports, so one port's long rewind keeps no other waiting
  always_comb begin
    logic found;
    rewind_port = '0;
    found = 1'b0;
    for (int p = 0; p < CFG.ports; p++) begin
      if (rewind_valid[p] && (p > 32'(rewind_last)) && !found) begin
        rewind_port = PORT_SEL_W'(p);
        found = 1'b1;
      end
    end
    for (int p = 0; p < CFG.ports; p++) begin
      if (rewind_valid[p] && !found) begin
        rewind_port = PORT_SEL_W'(p);
        found = 1'b1;
      end
    end
  end

  // Background and current tt work at the queue head waits for queued rewinds while no old tt
  // item is held, because it may have been taken just before a rewind of its stream came. With
  // old items held it takes turns instead, so that old work is never stuck behind it.
  logic work_current;
  logic work_hold;
  logic work_open;
  logic work_turn;

  assign work_current = work.be || ((work.epoch == epoch_cur) && !step_valid);
  assign work_hold = work_current && (|rewind_valid) && !old_held;
  assign work_open = work_valid && !work_hold;

  // The modifier definitions of the work at the queue head are read in the cycle before it
  // issues, so stage 1 starts from a register. Work and rewinds take turns when both wait. A
  // hold that starts in between gives the slot to a rewind, and the read is repeated.
  logic moddef_read;
  logic moddef_ready;

  assign moddef_read = running && phase && work_open && (!(|rewind_valid) || work_turn);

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
      end
    end
  end

  assign take_work   = running && !phase && work_open && moddef_ready;
  assign take_rewind = running && !phase && (|rewind_valid) && !take_work && !mark_busy;
  assign work_ready  = take_work;
  assign s0_stream   = take_rewind ? rewind[rewind_port].stream : work.stream;

  always_comb begin
    rewind_ready = '0;
    rewind_ready[rewind_port] = take_rewind;
  end

  // pipeline registers
  logic                               s1_valid;
  logic                               s1_rewind;
  strm_work_t                         s1_work;
  stg_seq_state_t                     s1_rewind_state;
  logic                               s2_valid;
  logic                               s2_rewind;
  logic                               s2_mark_known;
  logic             [SEQ_W-1:0]       s2_mark;
  logic             [      1:0]       s2_restart_kept;
  strm_work_t                         s2_work;
  stg_seq_state_t                     s2_rewind_state;
  stg_seq_state_t                     s2_seq;
  strm_build_t                        s2_build;
  logic                               s2_seed;
  logic                               s2_len_restart;
  logic             [ MODS-1:0]       s2_mod_restart;
  logic             [ MODS-1:0][32:0] s2_inc_limit;
  logic             [ MODS-1:0][31:0] s2_addend;
  logic             [ MODS-1:0]       s2_addend_carry;
  logic             [ MODS-1:0]       s2_op_inc;
  logic             [ MODS-1:0]       s2_op_dec;
  logic             [ MODS-1:0]       s2_op_rand;
  logic             [ MODS-1:0]       s2_op_list;
  logic             [ MODS-1:0][32:0] s2_dec_limit;
  strm_moddef_row_t                   s1_moddef;
  strm_moddef_row_t                   s2_moddef;
  logic                               s3_valid;
  logic                               s3_rewind;
  strm_work_t                         s3_work;
  stg_seq_state_t                     s3_next_seq;
  strm_build_t                        s3_next_build;

  // a rewind counts as pending from its offer until its row is written in stage 3
  assign rewind_pending = (|rewind_valid) || (s1_valid && s1_rewind) || (s2_valid && s2_rewind) ||
                          (s3_valid && s3_rewind);

  // memories
  stg_seq_state_t   seq_rdata;
  strm_build_t      build_rdata;
  strm_moddef_row_t moddef_rdata;
  strm_prbs_t       prbs_rdata;

  stg_ram_sp #(
      .WIDTH($bits(stg_seq_state_t)),
      .DEPTH(CFG.streams)
  ) u_seq_ram (
      .clk  (clk),
      .en   (take_work || take_rewind || s3_valid),
      .we   (s3_valid),
      .addr (s3_valid ? s3_work.stream[STREAM_IDX_W-1:0] : s0_stream[STREAM_IDX_W-1:0]),
      .wdata(s3_next_seq),
      .rdata(seq_rdata)
  );

  stg_ram_sp #(
      .WIDTH($bits(strm_build_t)),
      .DEPTH(CFG.streams)
  ) u_build_ram (
      .clk  (clk),
      .en   (take_work || (s3_valid && !s3_rewind)),
      .we   (s3_valid),
      .addr (s3_valid ? s3_work.stream[STREAM_IDX_W-1:0] : s0_stream[STREAM_IDX_W-1:0]),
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
      .en   (moddef_read || moddef_host_grant),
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
      s1_valid  <= 1'b0;
      s1_rewind <= 1'b0;
    end else begin
      s1_valid  <= take_rewind || take_work;
      s1_rewind <= take_rewind;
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
      s1_bypass <= s2_valid && (s2_work.stream == s0_stream);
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
      if (s1_valid) begin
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
      .check_valid (take_rewind),
      .check_stream(rewind[rewind_port].stream),
      .check_known (mark_known),
      .check_mark  (mark),
      .busy        (mark_busy)
  );

  // The first job on a new descriptor copy restarts the injection counters along with the build
  // state. The sequence number runs on, and the job reports the restart in its row. A flush of
  // that job hands the restart back to the stored row, where the next job on the copy takes it.
  // A rewind passes the stored row on untouched.
  stg_seq_state_t       s1_stored;
  stg_seq_state_t       s1_seq;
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
    s1_inj_restart = !s1_rewind && (s1_fresh_copy || s1_stored.restart[s1_work.copy]);
    s1_seq = s1_stored;
    s1_restart_kept = s1_stored.restart;
    if (!s1_rewind) begin
      s1_seq.restart = '0;
      s1_seq.restart[s1_work.copy] = s1_inj_restart;
      s1_restart_kept[s1_work.copy] = 1'b0;
    end
    if (s1_inj_restart) begin
      s1_seq.inj_phase = '0;
      s1_seq.inj_done  = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid  <= 1'b0;
      s2_rewind <= 1'b0;
    end else begin
      s2_valid  <= s1_valid;
      s2_rewind <= s1_rewind;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid) begin
      s2_work <= s1_work;
      s2_rewind_state <= s1_rewind_state;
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
      s2_restart_kept <= s1_restart_kept;
      s2_mark_known <= mark_known;
      s2_mark <= mark;
      s2_build <= s1_build;
    end
  end

  // stage 2: sequence, injection, length and modifier state
  stg_seq_state_t                             next_seq;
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
      .check       (s2_valid && !s2_rewind),
      .work        (s2_work),
      .rewind      (s2_rewind),
      .rewind_state(s2_rewind_state),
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

  // stage 3 registers
  logic                             s3_seed;
  logic           [SEQ_W-1:0]       s3_frame_seq;
  stg_seq_state_t                   s3_seq_state;
  strm_override_e                   s3_override;
  logic                             s3_bad_fcs;
  logic           [LEN_W-1:0]       s3_len_base;
  logic                             s3_len_random;
  logic           [     31:0]       s3_len_x;
  logic           [     32:0]       s3_len_range;
  logic           [ MODS-1:0][ 2:0] s3_op;
  logic           [ MODS-1:0][31:0] s3_mod_value;
  logic           [ MODS-1:0][31:0] s3_mod_x;
  logic           [ MODS-1:0][31:0] s3_mod_min;
  logic           [ MODS-1:0][32:0] s3_mod_range;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_valid  <= 1'b0;
      s3_rewind <= 1'b0;
    end else begin
      s3_valid  <= s2_valid;
      s3_rewind <= s2_rewind;
    end
  end

  always_ff @(posedge clk) begin
    if (s2_valid) begin
      s3_work <= s2_work;
      s3_next_seq <= next_seq;
      s3_next_build <= next_build;
      s3_seed <= s2_seed;
      s3_frame_seq <= frame_seq;
      s3_seq_state <= s2_seq;
      s3_override <= len_override;
      s3_bad_fcs <= bad_fcs;
      s3_len_base <= len_base;
      s3_len_random <= len_random;
      s3_len_x <= len_x;
      s3_len_range <= len_range;
      s3_mod_value <= mod_value;
      s3_mod_x <= mod_x;
      s3_mod_range <= mod_range;
      for (int k = 0; k < MODS; k++) begin
        s3_op[k] <= s2_moddef[k].op;
        s3_mod_min[k] <= s2_moddef[k].min;
      end
    end
  end

  // stage 3: list reads and random draws
  logic                  s3_job;
  logic [MODS-1:0][31:0] list_rdata;
  logic [MODS-1:0][31:0] rand_value;
  logic [    31:0]       len_rand_value;

  assign s3_job = s3_valid && !s3_rewind;
  assign list_host_rdata = list_rdata[list_host_bank];

  // list accesses are set up a cycle ahead, so the wide banks are driven by flops alone
  logic [MODS-1:0]                  list_en;
  logic [MODS-1:0]                  list_we;
  logic [MODS-1:0][LIST_ADDR_W-1:0] list_addr;
  logic [    31:0]                  list_wdata;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_en <= '0;
      list_we <= '0;
      list_host_grant <= 1'b0;
    end else begin
      list_host_grant <= phase && list_host_valid;
      for (int k = 0; k < MODS; k++) begin
        if (phase) begin
          list_en[k] <= list_host_valid && (list_host_bank == MOD_IDX_W'(k));
          list_we[k] <= list_host_valid && (list_host_bank == MOD_IDX_W'(k)) && list_host_write;
        end else begin
          list_en[k] <= s2_valid && !s2_rewind;
          list_we[k] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    list_wdata <= list_host_wdata;
    for (int k = 0; k < MODS; k++) begin
      list_addr[k] <= phase ? list_host_addr :
                              {s2_work.tmpl[TMPL_IDX_W-1:0], s2_work.tmpl_copy, mod_index[k]};
    end
  end

  for (genvar k = 0; k < MODS; k++) begin : g_mod
    stg_ram_sp #(
        .WIDTH(32),
        .DEPTH(2 * CFG.templates * LIST_LEN)
    ) u_list_ram (
        .clk  (clk),
        .en   (list_en[k]),
        .we   (list_we[k]),
        .addr (list_addr[k]),
        .wdata(list_wdata),
        .rdata(list_rdata[k])
    );

    stg_strm_rand u_rand (
        .clk     (clk),
        .rst_n   (rst_n),
        .in_valid(s3_job && s3_op[k] == MOD_RAND),
        .x       (s3_mod_x[k]),
        .min     (s3_mod_min[k]),
        .range   (s3_mod_range[k]),
        .value   (rand_value[k])
    );
  end

  // lengths stay below 2^LEN_W, so the upper bits of the draw are zero
  logic unused_len_bits;

  assign unused_len_bits = ^len_rand_value[31:LEN_W];

  stg_strm_rand u_len_rand (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_valid(s3_job && s3_len_random),
      .x       (s3_len_x),
      .min     (32'(s3_work.len_min)),
      .range   (s3_len_range),
      .value   (len_rand_value)
  );

  // stages 4 to 6: wait for list values and draws
  typedef struct packed {
    strm_work_t            work;
    logic                  seed;
    logic [SEQ_W-1:0]      frame_seq;
    stg_seq_state_t        seq_state;
    strm_override_e        len_override;
    logic                  bad_fcs;
    logic [LEN_W-1:0]      len_base;
    logic                  len_random;
    logic [MODS-1:0][2:0]  op;
    logic [MODS-1:0][31:0] mod_value;
  } held_t;

  logic  [     2:0]       held_valid;
  held_t [     2:0]       held;
  logic  [MODS-1:0][31:0] s5_list_value;
  held_t                  s3_held;

  always_comb begin
    s3_held.work = s3_work;
    s3_held.seed = s3_seed;
    s3_held.frame_seq = s3_frame_seq;
    s3_held.seq_state = s3_seq_state;
    s3_held.len_override = s3_override;
    s3_held.bad_fcs = s3_bad_fcs;
    s3_held.len_base = s3_len_base;
    s3_held.len_random = s3_len_random;
    s3_held.op = s3_op;
    s3_held.mod_value = s3_mod_value;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_valid <= '0;
    end else begin
      held_valid <= {held_valid[1:0], s3_job};
    end
  end

  always_ff @(posedge clk) begin
    held <= {held[1:0], s3_held};
    s5_list_value <= list_rdata;
  end

  // stage 6: assemble the job and read the prbs offset
  logic                      s6_valid;
  held_t                     s6;
  stg_job_t                  s6_job;
  logic     [MODS-1:0][31:0] s6_list_value;

  assign s6_valid = held_valid[2];
  assign s6 = held[2];

  always_ff @(posedge clk) begin
    s6_list_value <= s5_list_value;
  end

  always_comb begin
    logic [LEN_W-1:0] length;

    length = s6.len_random ? LEN_W'(len_rand_value) : s6.len_base;
    if (s6.len_override == OVERRIDE_RUNT) begin
      length = LEN_W'(LEN_RUNT);
    end else if (s6.len_override == OVERRIDE_OVERSIZE) begin
      length = LEN_W'(LEN_OVERSIZE);
    end

    s6_job.stream = s6.work.stream;
    s6_job.be = s6.work.be;
    s6_job.sched = s6.work.sched;
    s6_job.epoch = s6.work.epoch;
    s6_job.tmpl = s6.work.tmpl;
    s6_job.tmpl_copy = s6.work.tmpl_copy;
    s6_job.len = length;
    s6_job.pay_mode = stg_pay_mode_e'(s6.work.pay_mode);
    s6_job.prbs = '0;
    s6_job.pay_word = s6.work.pay_word;
    for (int k = 0; k < MODS; k++) begin
      case (s6.op[k])
        MOD_INC, MOD_DEC: s6_job.field[k] = s6.mod_value[k];
        MOD_RAND: s6_job.field[k] = rand_value[k];
        MOD_LIST: s6_job.field[k] = s6_list_value[k];
        default: s6_job.field[k] = '0;
      endcase
    end
    s6_job.seq = s6.frame_seq;
    s6_job.seq_state = s6.seq_state;
    s6_job.bad_fcs = s6.bad_fcs;
    s6_job.ts_flag = s6.work.ts;
    s6_job.slot = s6.work.slot;
  end

  // The prbs memory holds the steps taken since the seed, modulo the register period, instead of
  // the register itself. Back-to-back jobs of one stream then chain only an adder, and the jump
  // to the start state runs after it. It is read two cycles behind the other state, once the
  // length is known. A step count means nothing to a register of another order, so a frame of
  // another order than the one that saved the count starts from the seed.
  logic                      s7_valid;
  logic                      s7_seed;
  logic                      s8_valid;
  logic                      s8_seed;
  logic       [  PRBS_W-1:0] s8_offset;
  logic       [         1:0] s8_order;
  logic                      s8_prbs;
  logic       [  PRBS_W-1:0] s8_steps;
  logic       [STREAM_W-1:0] s8_stream;
  logic                      s9_valid;
  logic       [STREAM_W-1:0] s9_stream;
  strm_prbs_t                s9_saved;

  stg_ram_sp #(
      .WIDTH($bits(strm_prbs_t)),
      .DEPTH(CFG.streams)
  ) u_prbs_ram (
      .clk  (clk),
      .en   (s6_valid || s9_valid),
      .we   (s9_valid),
      .addr (s9_valid ? s9_stream[STREAM_IDX_W-1:0] : s6.work.stream[STREAM_IDX_W-1:0]),
      .wdata(s9_saved),
      .rdata(prbs_rdata)
  );

  // job line from stage 7 to the jump output
  logic     [LINE_STAGES:0]             line_valid;
  stg_job_t [LINE_STAGES:0]             line_job;
  logic     [LINE_STAGES:0][PORT_W-1:0] line_port;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_valid <= '0;
      s7_valid   <= 1'b0;
      s8_valid   <= 1'b0;
      s9_valid   <= 1'b0;
    end else begin
      line_valid <= {line_valid[LINE_STAGES-1:0], s6_valid};
      s7_valid   <= s6_valid;
      s8_valid   <= s7_valid;
      s9_valid   <= s8_valid && (s8_prbs || s8_seed);
    end
  end

  always_ff @(posedge clk) begin
    line_job  <= {line_job[LINE_STAGES-1:0], s6_job};
    line_port <= {line_port[LINE_STAGES-1:0], s6.work.port};
    s7_seed   <= s6.seed;
  end

  // stage 7: offset bypass and steps of this frame
  logic          [STREAM_W-1:0] s7_stream;
  stg_pay_mode_e                s7_pay_mode;
  logic                         s7_prbs;
  logic          [   LEN_W-1:0] s7_payload_bytes;

  assign s7_stream = line_job[0].stream;
  assign s7_pay_mode = line_job[0].pay_mode;
  assign s7_prbs = (s7_pay_mode == PAY_PRBS7) || (s7_pay_mode == PAY_PRBS15) ||
                   (s7_pay_mode == PAY_PRBS23) || (s7_pay_mode == PAY_PRBS31);
  assign s7_payload_bytes = line_job[0].len - LEN_W'(4);

  strm_prbs_t s7_saved;

  assign s7_saved = (s9_valid && s9_stream == s7_stream) ? s9_saved : prbs_rdata;

  always_ff @(posedge clk) begin
    s8_order  <= s7_pay_mode[1:0];
    s8_prbs   <= s7_prbs;
    s8_seed   <= s7_seed;
    s8_stream <= s7_stream;
    s8_steps  <= steps_mod({s7_payload_bytes, 3'b000}, s7_pay_mode[1:0]);
    if (s7_seed || (s7_saved.order != s7_pay_mode[1:0])) begin
      s8_offset <= '0;
    end else begin
      s8_offset <= s7_saved.offset;
    end
  end

  // stage 8: saved offset and jump to the start state
  logic              jump_valid;
  logic [PRBS_W-1:0] jump_state;

  // a seeded job of another payload mode still restarts the saved register
  always_ff @(posedge clk) begin
    s9_stream <= s8_stream;
    s9_saved.order <= s8_order;
    s9_saved.offset <= s8_prbs ? add_mod(s8_offset, s8_steps, s8_order) : '0;
  end

  stg_strm_jump #(
      .BITS_PER_CYCLE(JUMP_BITS_PER_CYCLE)
  ) u_jump (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (s8_valid && s8_prbs),
      .order    (s8_order),
      .offset   (s8_offset),
      .out_valid(jump_valid),
      .state    (jump_state)
  );

  // job out
  logic                  out_valid;
  stg_job_t              out_job;
  logic     [PORT_W-1:0] out_port;

  assign out_valid = line_valid[LINE_STAGES];
  assign out_port  = line_port[LINE_STAGES];

  always_comb begin
    out_job = line_job[LINE_STAGES];
    if (jump_valid) begin
      out_job.prbs = jump_state;
    end
  end

  for (genvar p = 0; p < CFG.ports; p++) begin : g_port
    logic                                tt_push;
    logic                                be_push;
    logic                                tt_in_ready;
    logic                                be_in_ready;
    logic [$clog2(TT_JOB_DEPTH + 1)-1:0] tt_count;
    logic [$clog2(BE_JOB_DEPTH + 1)-1:0] be_count;

    logic                                unused_counts;

    assign unused_counts = ^{tt_count, be_count, tt_in_ready, be_in_ready};
    assign tt_push = out_valid && (out_port == p) && !out_job.be;
    assign be_push = out_valid && (out_port == p) && out_job.be;
    assign tt_job_push[p] = tt_push;
    assign be_job_made[p] = be_push;
    assign be_job_len[p] = out_job.len;
    assign be_job_slot[p] = out_job.slot;

    stg_fifo #(
        .T(stg_job_t),
        .DEPTH(TT_JOB_DEPTH)
    ) u_tt_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .flush    (1'b0),
        .in_valid (tt_push),
        .in_ready (tt_in_ready),
        .in_data  (out_job),
        .out_valid(tt_job_valid[p]),
        .out_ready(tt_job_ready[p]),
        .out_data (tt_job[p]),
        .count    (tt_count)
    );

    stg_fifo #(
        .T(stg_job_t),
        .DEPTH(BE_JOB_DEPTH)
    ) u_be_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .flush    (1'b0),
        .in_valid (be_push),
        .in_ready (be_in_ready),
        .in_data  (out_job),
        .out_valid(be_job_valid[p]),
        .out_ready(be_job_ready[p]),
        .out_data (be_job[p]),
        .count    (be_count)
    );

`ifndef SYNTHESIS
    tt_fifo_no_overflow :
    assert property (@(posedge clk) disable iff (!rst_n) tt_push |-> tt_in_ready)
    else $error("stg_strm_job: port %0d tt job fifo overflow", p);

    be_fifo_no_overflow :
    assert property (@(posedge clk) disable iff (!rst_n) be_push |-> be_in_ready)
    else $error("stg_strm_job: port %0d be job fifo overflow", p);

    rewind_served :
    assert property (@(posedge clk) disable iff (!rst_n)
      rewind_valid[p] |-> ##[0:8*CFG.ports] rewind_ready[p])
    else $error("stg_strm_job: port %0d rewind waited too long", p);

    rewind_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
      rewind_valid[p] && !rewind_ready[p] |=> rewind_valid[p] && $stable(
        rewind[p]
    ))
    else $error("stg_strm_job: port %0d rewind changed before it was taken", p);
`endif
  end

`ifndef SYNTHESIS
  logic [CFG.ports-1:0] launch_be;

  for (genvar p = 0; p < CFG.ports; p++) begin : g_launch_be
    assign launch_be[p] = launch[p].be;
  end

  job_rate :
  assert property (@(posedge clk) disable iff (!rst_n)
    (take_work || take_rewind) |=> !(take_work || take_rewind))
  else $error("stg_strm_job: two issues in consecutive cycles");

  reads_and_writes_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
    !((take_work || take_rewind) && s3_valid) && !(s6_valid && s9_valid))
  else $error("stg_strm_job: state read and write in one cycle");

  current_work_after_rewinds :
  assert property (@(posedge clk) disable iff (!rst_n)
    take_work && work_current |-> !(|rewind_valid) || old_held)
  else $error("stg_strm_job: current work of port %0d taken with rewinds queued", work.port);

  old_work_served :
  assert property (@(posedge clk) disable iff (!rst_n)
    work_valid && !work_current |-> ##[0:7] work_ready)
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
  assert property (@(posedge clk) disable iff (!rst_n)
    !(moddef_host_grant && moddef_read) && !(list_host_grant && s3_job))
  else $error("stg_strm_job: host access in a datapath slot");

  jump_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) jump_valid |-> out_valid)
  else $error("stg_strm_job: jump result without its job");

  work_known :
  assert property (@(posedge clk) disable iff (!rst_n) take_work |-> !$isunknown(work.stream))
  else $error("stg_strm_job: unknown stream");
`endif

endmodule
