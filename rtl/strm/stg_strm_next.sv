module stg_strm_next
  import stg_pkg::*;
  import stg_strm_pkg::*;
(
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  logic                                          check,
    input  strm_work_t                                    work,
    input  logic                                          rewind,
    input  stg_seq_state_t                                rewind_state,
    input  logic                                          rewind_be,
    input  logic             [PORT_W-1:0]                 rewind_port,
    input  strm_maker_t                                   maker,
    input  logic                                          mark_known,
    input  logic             [ SEQ_W-1:0]                 mark,
    input  stg_seq_state_t                                seq,
    input  logic             [       1:0]                 restart_kept,
    input  strm_build_t                                   build,
    input  strm_moddef_row_t                              moddef,
    input  logic                                          seed,
    input  logic                                          len_restart,
    input  logic             [  MODS-1:0]                 mod_restart,
    input  logic             [  MODS-1:0][          32:0] inc_limit,
    input  logic             [  MODS-1:0][          32:0] dec_limit,
    input  logic             [  MODS-1:0][          31:0] addend,
    input  logic             [  MODS-1:0]                 addend_carry,
    input  logic             [  MODS-1:0]                 op_inc,
    input  logic             [  MODS-1:0]                 op_dec,
    input  logic             [  MODS-1:0]                 op_rand,
    input  logic             [  MODS-1:0]                 op_list,
    output stg_seq_state_t                                next_seq,
    output strm_maker_t                                   next_maker,
    output strm_build_t                                   next_build,
    output logic             [ SEQ_W-1:0]                 frame_seq,
    output strm_override_e                                len_override,
    output logic                                          bad_fcs,
    output logic             [ LEN_W-1:0]                 len_base,
    output logic                                          len_random,
    output logic             [      31:0]                 len_x,
    output logic             [      32:0]                 len_range,
    output logic             [  MODS-1:0][          31:0] mod_value,
    output logic             [  MODS-1:0][LIST_IDX_W-1:0] mod_index,
    output logic             [  MODS-1:0][          31:0] mod_x,
    output logic             [  MODS-1:0][          32:0] mod_range
);

  // next value after a restart, from min + step or max - step
  function automatic logic [31:0] restart_next(logic [32:0] stepped, logic [31:0] start,
                                               logic [31:0] bound, logic up);
    if (stepped[32] || (up ? stepped[31:0] > bound : stepped[31:0] < bound)) begin
      return start;
    end
    return stepped[31:0];
  endfunction

  logic inject;
  logic unused_work;

  // the rest of the work item passes beside this stage; the clock serves the checks alone
  assign unused_work = ^{work, clk, rst_n, check};

  // The step arrives already negated for a decrement, so the one adder of a slot has no
  // multiplexer in front of it.
  logic [MODS-1:0][31:0] stepped;
  logic [MODS-1:0][31:0] inc_restart_next;
  logic [MODS-1:0][31:0] dec_restart_next;

  always_comb begin
    for (int k = 0; k < MODS; k++) begin
      stepped[k] = build.mod_state[k] + addend[k] + 32'(addend_carry[k]);
      inc_restart_next[k] = restart_next(dec_limit[k], moddef[k].min, moddef[k].max, 1'b1);
      dec_restart_next[k] = restart_next(inc_limit[k], moddef[k].max, moddef[k].min, 1'b0);
    end
  end


  logic [      SEQ_W-1:0] rewind_distance;
  logic                   rewind_older;
  logic                   within_run;
  logic [      SEQ_W-1:0] mark_distance;
  logic                   mark_gap;
  logic                   moved_gap;
  logic                   rewind_gap;
  logic                   rewind_applied;
  logic                   same_maker;
  logic [MAKER_RUN_W-1:0] run_after_job;
  logic [  MAKER_RUN_W:0] run_sum;
  logic [            1:0] advance;

  assign rewind_distance = seq.seq - rewind_state.seq;
  assign rewind_older = (rewind_distance != '0) && !rewind_distance[SEQ_W-1];

  // A flushed frame at or below the highest number started for its stream leaves its number as a
  // gap, because a later number has already gone out on another port. The row is compared in
  // place of the frame's own number, which differs only by a skipped number that nobody carries.
  assign mark_distance = mark - rewind_state.seq;
  assign mark_gap = mark_known && !mark_distance[SEQ_W-1];

  // A background rewind gives its number back only if background jobs of the flushing port took
  // every number from it up to the row. Otherwise a commit has moved the stream, and later
  // numbers may already be out, so the flushed one becomes a gap.
  assign within_run = (rewind_distance[SEQ_W-1:MAKER_RUN_W] == '0) &&
      (rewind_distance[MAKER_RUN_W-1:0] <= maker.run);
  assign moved_gap = (maker.port != rewind_port) || !maker.be || (rewind_older && !within_run);
  assign rewind_gap = rewind_be ? moved_gap : mark_gap;
  assign rewind_applied = rewind && rewind_older && !rewind_gap;

  always_comb begin
    logic [15:0] phase_next;
    logic        hit;
    logic        kind_ok;

    phase_next = seq.inj_phase + 1'b1;
    hit = (phase_next >= work.inj_n);
    kind_ok = (work.inj_kind == INJ_BAD_FCS) || (work.inj_kind == INJ_RUNT) ||
              (work.inj_kind == INJ_OVERSIZE) || (work.inj_kind == INJ_SKIP_SEQ);
    inject = hit && kind_ok && ((work.inj_count == '0) || (seq.inj_done < work.inj_count));

    next_seq.restart = restart_kept;
    next_seq.inj_phase = hit ? '0 : phase_next;
    next_seq.inj_done = seq.inj_done + 16'(inject && (seq.inj_done != '1));
    if (inject && work.inj_kind == INJ_SKIP_SEQ) begin
      frame_seq = seq.seq + 1'b1;
      next_seq.seq = seq.seq + SEQ_W'(2);
    end else begin
      frame_seq = seq.seq;
      next_seq.seq = seq.seq + 1'b1;
    end

    // A rewind writes its row only over a later one, so the row of the oldest flushed frame stays
    // whatever order the rewinds come in. Later means ahead by 1 to 2^31 - 1, modulo 2^32. Every
    // rewind, gap or not, hands back the injection restart its frame used.
    if (rewind_applied) begin
      next_seq = rewind_state;
    end else if (rewind) begin
      next_seq = seq;
    end
    if (rewind) begin
      next_seq.restart = restart_kept | rewind_state.restart;
    end

    bad_fcs = inject && (work.inj_kind == INJ_BAD_FCS);
    if (inject && work.inj_kind == INJ_RUNT) begin
      len_override = OVERRIDE_RUNT;
    end else if (inject && work.inj_kind == INJ_OVERSIZE) begin
      len_override = OVERRIDE_OVERSIZE;
    end else begin
      len_override = OVERRIDE_NONE;
    end
  end

  // The run counts the numbers a job takes, two for a skipped one. A rewind that moves the row
  // takes the numbers it hands back off the run, and a time-triggered one that moves the row
  // below the run leaves none of it.
  assign advance = (inject && work.inj_kind == INJ_SKIP_SEQ) ? 2'd2 : 2'd1;
  assign same_maker = (maker.port == work.port) && (maker.be == work.be);
  assign run_sum = {1'b0, maker.run} + (MAKER_RUN_W + 1)'(advance);
  assign run_after_job = run_sum[MAKER_RUN_W] ? '1 : run_sum[MAKER_RUN_W-1:0];

  always_comb begin
    next_maker = maker;
    if (rewind) begin
      if (rewind_applied) begin
        next_maker.run = within_run ? maker.run - rewind_distance[MAKER_RUN_W-1:0] : '0;
      end
    end else begin
      next_maker.port = work.port;
      next_maker.be   = work.be;
      next_maker.run  = same_maker ? run_after_job : MAKER_RUN_W'(advance);
    end
  end

  always_comb begin
    logic [31:0] current;
    logic [31:0] low;
    logic [31:0] high;
    logic [31:0] length;

    // frame length
    current = build.len_state;
    length = '0;
    low = 32'(work.len_min);
    high = 32'(work.len_max);
    len_random = 1'b0;
    len_x = '0;
    len_range = (high >= low) ? 33'(high) - 33'(low) + 1'b1 : 33'd1;
    case (work.len_mode)
      LEN_INCR: begin
        length = len_restart ? low : current;
        len_base = LEN_W'(length);
        next_build.len_state = (length >= high) ? low : length + 1'b1;
      end
      LEN_RAND: begin
        len_random = 1'b1;
        len_x = xorshift32(seed ? rand_seed(work.stream, LEN_SEED_INDEX) : current);
        len_base = work.len_min;
        next_build.len_state = len_x;
      end
      default: begin
        len_base = work.len_min;
        next_build.len_state = seed ? low : current;
      end
    endcase
  end

  always_comb begin
    for (int k = 0; k < MODS; k++) begin
      logic [          31:0] current;
      logic [          31:0] value;
      logic [          31:0] low;
      logic [          31:0] high;
      logic [LIST_IDX_W-1:0] last;

      low = moddef[k].min;
      high = moddef[k].max;
      last = moddef[k].last;
      value = '0;
      current = build.mod_state[k];
      mod_value[k] = '0;
      mod_index[k] = '0;
      mod_x[k] = '0;
      mod_range[k] = (high >= low) ? 33'(high) - 33'(low) + 1'b1 : 33'd1;
      next_build.mod_state[k] = seed ? '0 : current;
      case (1'b1)
        // v + step passes max exactly when v > max - step, so the compare runs beside the add
        op_inc[k]: begin
          mod_value[k] = mod_restart[k] ? low : current;
          if (mod_restart[k]) begin
            next_build.mod_state[k] = inc_restart_next[k];
          end else if (inc_limit[k][32] || current > inc_limit[k][31:0]) begin
            next_build.mod_state[k] = low;
          end else begin
            next_build.mod_state[k] = stepped[k];
          end
        end
        op_dec[k]: begin
          mod_value[k] = mod_restart[k] ? high : current;
          if (mod_restart[k]) begin
            next_build.mod_state[k] = dec_restart_next[k];
          end else if (dec_limit[k][32] || current < dec_limit[k][31:0]) begin
            next_build.mod_state[k] = high;
          end else begin
            next_build.mod_state[k] = stepped[k];
          end
        end
        op_rand[k]: begin
          // a zero state would stay zero, which a slot that changed its operation can leave
          mod_x[k] = xorshift32((seed || current == '0) ? rand_seed(work.stream, 4'(k)) : current);
          next_build.mod_state[k] = mod_x[k];
        end
        op_list[k]: begin
          value = mod_restart[k] ? '0 : current;
          mod_index[k] = LIST_IDX_W'(value);
          next_build.mod_state[k] = (value >= 32'(last)) ? '0 : value + 1'b1;
        end
        default: begin
        end
      endcase
    end
  end

`ifndef SYNTHESIS
  // checked while a job is in this stage
  for (genvar k = 0; k < MODS; k++) begin : g_check
    one_operation :
    assert property (@(posedge clk) disable iff (!rst_n) check |-> $onehot0(
        {op_inc[k], op_dec[k], op_rand[k], op_list[k]}
    ))
    else $error("stg_strm_next: slot %0d has several operations", k);
  end

  // after a rewind the row is never later than the rewind's row
  logic [SEQ_W-1:0] rewound_distance;

  assign rewound_distance = next_seq.seq - rewind_state.seq;

  rewind_keeps_oldest :
  assert property (@(posedge clk) disable iff (!rst_n)
    rewind && !rewind_gap |-> (rewound_distance == '0) || rewound_distance[SEQ_W-1])
  else
    $error(
        "stg_strm_next: rewind row %0d over %0d gave %0d", rewind_state.seq, seq.seq, next_seq.seq
    );

  // the counter stays above every number started
  logic [SEQ_W-1:0] counter_lead;

  assign counter_lead = next_seq.seq - mark;

  rewind_above_mark :
  assert property (@(posedge clk) disable iff (!rst_n)
    rewind && !rewind_be && mark_known |-> (counter_lead != '0) && !counter_lead[SEQ_W-1])
  else $error("stg_strm_next: rewind left counter %0d at or below mark %0d", next_seq.seq, mark);

  sequence_steps :
  assert property (@(posedge clk) disable iff (!rst_n)
    check |-> (next_seq.seq - seq.seq == (frame_seq - seq.seq) + 1) && (frame_seq - seq.seq <= 1))
  else
    $error("stg_strm_next: sequence %0d carried %0d, next %0d", seq.seq, frame_seq, next_seq.seq);
`endif

endmodule
