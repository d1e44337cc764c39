module stg_strm_out
  import stg_pkg::*;
  import stg_strm_pkg::*;
#(
    parameter stg_pkg::stg_cfg_t CFG = stg_pkg::STG_CFG_FULL,
    parameter int unsigned TT_JOB_DEPTH = 6,
    parameter int unsigned BE_JOB_DEPTH = BE_SLOT_JOBS * CFG.be_slots,
    parameter int unsigned JUMP_BITS_PER_CYCLE = 3,
    localparam int unsigned STREAM_IDX_W = $clog2(CFG.streams)
) (
    input logic clk,
    input logic rst_n,

    // assembled job from stage 6
    input logic                  in_valid,
    input stg_job_t              in_job,
    input logic     [PORT_W-1:0] in_port,
    input logic                  in_seed,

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

  localparam int unsigned JUMP_CYCLES = (PRBS_W + JUMP_BITS_PER_CYCLE - 1) / JUMP_BITS_PER_CYCLE;
  localparam int unsigned LINE_STAGES = 1 + JUMP_CYCLES;

  strm_prbs_t                prbs_rdata;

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
      .en   ((in_valid && !in_job.replay) || s9_valid),
      .we   (s9_valid),
      .addr (s9_valid ? s9_stream[STREAM_IDX_W-1:0] : in_job.stream[STREAM_IDX_W-1:0]),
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
      line_valid <= {line_valid[LINE_STAGES-1:0], in_valid};
      s7_valid   <= in_valid;
      s8_valid   <= s7_valid;
      s9_valid   <= s8_valid && (s8_prbs || s8_seed);
    end
  end

  always_ff @(posedge clk) begin
    line_job  <= {line_job[LINE_STAGES-1:0], in_job};
    line_port <= {line_port[LINE_STAGES-1:0], in_port};
    s7_seed   <= in_seed;
  end

  // stage 7: offset bypass and steps of this frame
  logic          [STREAM_W-1:0] s7_stream;
  stg_pay_mode_e                s7_pay_mode;
  logic                         s7_prbs;
  logic          [   LEN_W-1:0] s7_payload_bytes;

  assign s7_stream = line_job[0].stream;
  assign s7_pay_mode = line_job[0].pay_mode;
  assign s7_prbs = !line_job[0].replay && ((s7_pay_mode == PAY_PRBS7) ||
                   (s7_pay_mode == PAY_PRBS15) || (s7_pay_mode == PAY_PRBS23) ||
                   (s7_pay_mode == PAY_PRBS31));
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
    logic [$clog2(TT_JOB_DEPTH + 1)-1:0] tt_count;

    logic                                unused_counts;

    assign unused_counts = ^{tt_count, tt_in_ready};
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

    // Background job pool. Row i of the age matrix marks the entries older than entry i, and row
    // i of the wait matrix the older entries of its slot or stream. Both rows are written with
    // the entry, and its column is cleared then, so a freed entry leaves stale bits only in rows
    // that the valid mask hides.
    stg_job_t                                          pool_job      [BE_JOB_DEPTH];
    logic         [BE_JOB_DEPTH-1:0]                   pool_valid;
    logic         [BE_JOB_DEPTH-1:0][BE_JOB_DEPTH-1:0] pool_older;
    logic         [BE_JOB_DEPTH-1:0][BE_JOB_DEPTH-1:0] pool_wait;
    logic         [BE_JOB_DEPTH-1:0]                   pool_free;
    logic         [BE_JOB_DEPTH-1:0]                   pool_write;
    logic         [BE_JOB_DEPTH-1:0]                   pool_admitted;
    logic         [BE_JOB_DEPTH-1:0]                   pool_pick;
    logic         [BE_JOB_DEPTH-1:0]                   pool_match;

    // job offered to the lane
    logic                                              offer_valid;
    logic         [BE_JOB_DEPTH-1:0]                   offer_entry;
    stg_be_take_t                                      offer_take;
    stg_be_take_t                                      pick_take;
    logic                                              take;

    assign take = offer_valid && be_job_ready[p];
    assign pool_free = ~pool_valid;

    // lowest free entry
    always_comb begin
      pool_write = '0;
      for (int i = BE_JOB_DEPTH - 1; i >= 0; i--) begin
        if (pool_free[i]) begin
          pool_write = BE_JOB_DEPTH'(be_push) << i;
        end
      end
    end

    // entries of the new job's slot or stream
    always_comb begin
      for (int j = 0; j < BE_JOB_DEPTH; j++) begin
        pool_match[j] = (pool_job[j].slot == out_job.slot) ||
                        (pool_job[j].stream == out_job.stream);
      end
    end

    // admitted entries with nothing older of their slot or stream, and the oldest of them
    always_comb begin
      for (int i = 0; i < BE_JOB_DEPTH; i++) begin
        pool_admitted[i] = pool_valid[i] && !offer_valid && be_admit[p][pool_job[i].slot] &&
                           ((pool_wait[i] & pool_valid) == '0);
      end
      for (int i = 0; i < BE_JOB_DEPTH; i++) begin
        pool_pick[i] = pool_admitted[i] && ((pool_older[i] & pool_admitted) == '0);
      end
    end

    always_comb begin
      pick_take = '0;
      for (int i = 0; i < BE_JOB_DEPTH; i++) begin
        if (pool_pick[i]) begin
          pick_take.slot = pick_take.slot | pool_job[i].slot;
          pick_take.len  = pick_take.len | pool_job[i].len;
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pool_valid  <= '0;
        pool_older  <= '0;
        pool_wait   <= '0;
        offer_valid <= 1'b0;
        offer_entry <= '0;
        offer_take  <= '0;
      end else begin
        pool_valid <= (pool_valid & ~(take ? offer_entry : '0)) | pool_write;
        for (int i = 0; i < BE_JOB_DEPTH; i++) begin
          if (pool_write[i]) begin
            for (int j = 0; j < BE_JOB_DEPTH; j++) begin
              pool_older[i][j] <= pool_valid[j];
              pool_wait[i][j]  <= pool_valid[j] && pool_match[j];
              pool_older[j][i] <= 1'b0;
              pool_wait[j][i]  <= 1'b0;
            end
          end
        end
        if (take) begin
          offer_valid <= 1'b0;
        end else if (pool_pick != '0) begin
          offer_valid <= 1'b1;
          offer_entry <= pool_pick;
          offer_take  <= pick_take;
        end
      end
    end

    always_ff @(posedge clk) begin
      for (int i = 0; i < BE_JOB_DEPTH; i++) begin
        if (pool_write[i]) begin
          pool_job[i] <= out_job;
        end
      end
    end

    // offered job
    always_comb begin
      be_job[p] = '0;
      for (int i = 0; i < BE_JOB_DEPTH; i++) begin
        if (offer_entry[i]) begin
          be_job[p] = be_job[p] | pool_job[i];
        end
      end
    end

    assign be_job_valid[p]  = offer_valid;
    assign be_take_valid[p] = take;
    assign be_take[p]       = offer_take;

`ifndef SYNTHESIS
    tt_fifo_no_overflow :
    assert property (@(posedge clk) disable iff (!rst_n) tt_push |-> tt_in_ready)
    else $error("stg_strm_out: port %0d tt job fifo overflow", p);

    be_pool_no_overflow :
    assert property (@(posedge clk) disable iff (!rst_n) be_push |-> pool_free != '0)
    else $error("stg_strm_out: port %0d be job pool overflow", p);

    offer_one_entry :
    assert property (@(posedge clk) disable iff (!rst_n) offer_valid |-> $onehot(
        offer_entry
    ) && ((offer_entry & pool_valid) == offer_entry))
    else $error("stg_strm_out: port %0d offer of an entry not held", p);

    // The offer of the cycle before is kept in registers of this port, because the coverage
    // build's Verilator compared $stable of this generate block against another port's value.
    logic                            offer_kept_q;
    logic         [BE_JOB_DEPTH-1:0] offer_entry_q;
    stg_be_take_t                    offer_take_q;

    always_ff @(posedge clk) begin
      offer_kept_q  <= offer_valid && !take;
      offer_entry_q <= offer_entry;
      offer_take_q  <= offer_take;
    end

    offer_held :
    assert property (@(posedge clk) disable iff (!rst_n)
      offer_kept_q |-> offer_valid && (offer_entry == offer_entry_q) && (offer_take == offer_take_q))
    else $error("stg_strm_out: port %0d offer changed before its take", p);

    offer_write_apart :
    assert property (@(posedge clk) disable iff (!rst_n) (pool_write & pool_valid) == '0)
    else $error("stg_strm_out: port %0d job written over a held entry", p);

    one_pick :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(pool_pick))
    else $error("stg_strm_out: port %0d picked two jobs", p);

    take_matches_job :
    assert property (@(posedge clk) disable iff (!rst_n)
      take |-> (be_take[p].slot == be_job[p].slot) && (be_take[p].len == be_job[p].len))
    else $error("stg_strm_out: port %0d take record differs from the job", p);

    // one of two held entries is older than the other
    for (genvar i = 0; i < BE_JOB_DEPTH; i++) begin : g_age
      for (genvar j = 0; j < BE_JOB_DEPTH; j++) begin : g_pair
        if (i != j) begin : g_other
          age_order :
          assert property (@(posedge clk) disable iff (!rst_n)
            pool_valid[i] && pool_valid[j] |-> pool_older[i][j] != pool_older[j][i])
          else $error("stg_strm_out: port %0d entries %0d and %0d without an age order", p, i, j);

          offer_oldest_of_slot_and_stream :
          assert property (@(posedge clk) disable iff (!rst_n)
            offer_valid && offer_entry[i] && pool_valid[j] && pool_older[i][j] |->
            (pool_job[j].slot != pool_job[i].slot) && (pool_job[j].stream != pool_job[i].stream))
          else $error("stg_strm_out: port %0d offer of entry %0d passes older entry %0d", p, i, j);
        end
      end
    end
`endif
  end

`ifndef SYNTHESIS
  // a replay job reaches its fifo as it was assembled
  replay_untouched :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && out_job.replay |-> !out_job.be && (out_job.prbs == '0) && !jump_valid)
  else $error("stg_strm_out: replay job of port %0d changed on its way out", out_port);

  prbs_read_and_write_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !(in_valid && s9_valid))
  else $error("stg_strm_out: prbs state read and write in one cycle");

  jump_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) jump_valid |-> out_valid)
  else $error("stg_strm_out: jump result without its job");
`endif

endmodule
