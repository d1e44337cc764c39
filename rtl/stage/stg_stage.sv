// the port number only labels the assertions
/* verilator lint_off UNUSEDPARAM */
module stg_stage #(
  parameter stg_pkg::stg_cfg_t CFG = stg_pkg::STG_CFG_FULL,
  parameter int unsigned PORT = 0
) (
  /* verilator lint_on UNUSEDPARAM */
  input  logic                            clk,
  input  logic                            rst_n,
  // space, lines and records from the lane
  input  logic                            alloc_valid,
  input  stg_pkg::stg_alloc_t             alloc,
  output logic                            alloc_ready,
  output logic [stg_pkg::LINE_W-1:0]      alloc_start,
  input  logic                            line_valid,
  input  stg_pkg::stg_line_t              line,
  input  logic                            rec_valid,
  input  stg_pkg::stg_rec_t               rec,
  // time
  input  stg_pkg::stg_time_t              tl,
  input  stg_pkg::stg_time_t              tl_next,
  /* verilator lint_off UNUSEDSIGNAL */
  // the step flush is not built yet, so the step is only carried
  input  stg_pkg::stg_step_t              step,
  /* verilator lint_on UNUSEDSIGNAL */
  // launch and words to the mac
  output logic                            launch_valid,
  output stg_pkg::stg_launch_t            launch,
  output logic                            word_valid,
  output logic [stg_pkg::WIRE_W-1:0]      word,
  input  logic                            mac_start_ok,
  // guard band
  output stg_pkg::stg_next_t              stage_next,
  output logic                            be_head_valid,
  output logic [stg_pkg::LEN_W-1:0]       be_head_len,
  output logic [stg_pkg::SLOT_W-1:0]      be_head_slot,
  input  logic                            be_grant,
  // step flush and rewind
  output logic                            flush_evt_valid,
  output stg_pkg::stg_flush_evt_t         flush_evt,
  output logic                            rewind_valid,
  output stg_pkg::stg_flush_evt_t         rewind
);

  import stg_pkg::*;

  localparam int unsigned LINES = CFG.stage_bytes / (LINE_DATA_W / 8);

  logic      tt_alloc_ready;
  logic      be_alloc_ready;
  logic [LINE_W-1:0] tt_alloc_start;
  logic [LINE_W-1:0] be_alloc_start;

  logic      tt_head_valid;
  stg_rec_t  tt_head;
  logic      tt_primed;
  logic      tt_queue_valid;
  stg_time_t tt_queue_sched;
  logic      tt_start;
  logic      tt_word_valid;
  logic [WIRE_W-1:0] tt_word;

  logic      be_valid;
  stg_rec_t  be_head;
  logic      be_primed;
  logic      be_start;
  logic      be_word_valid;
  logic [WIRE_W-1:0] be_word;

  logic      tt_due;
  logic      tt_late;

  // tt buffer
  stg_stage_buf #(
    .LINES(LINES)
  ) u_tt (
    .clk(clk),
    .rst_n(rst_n),
    .alloc_valid(alloc_valid && !alloc.be),
    .alloc_lines(alloc.lines),
    .alloc_ready(tt_alloc_ready),
    .alloc_start(tt_alloc_start),
    .line_valid(line_valid && !line.be),
    .line_addr(line.line),
    .line_data(line.data),
    .rec_valid(rec_valid && !rec.be),
    .rec(rec),
    .head_valid(tt_head_valid),
    .head(tt_head),
    .head_primed(tt_primed),
    .queue_valid(tt_queue_valid),
    .queue_sched(tt_queue_sched),
    .start(tt_start),
    .word_valid(tt_word_valid),
    .word(tt_word)
  );

  // be buffer
  /* verilator lint_off PINCONNECTEMPTY */
  stg_stage_buf #(
    .LINES(LINES)
  ) u_be (
    .clk(clk),
    .rst_n(rst_n),
    .alloc_valid(alloc_valid && alloc.be),
    .alloc_lines(alloc.lines),
    .alloc_ready(be_alloc_ready),
    .alloc_start(be_alloc_start),
    .line_valid(line_valid && line.be),
    .line_addr(line.line),
    .line_data(line.data),
    .rec_valid(rec_valid && rec.be),
    .rec(rec),
    .head_valid(be_valid),
    .head(be_head),
    .head_primed(be_primed),
    .queue_valid(),
    .queue_sched(),
    .start(be_start),
    .word_valid(be_word_valid),
    .word(be_word)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign alloc_ready = alloc.be ? be_alloc_ready : tt_alloc_ready;
  assign alloc_start = alloc.be ? be_alloc_start : tt_alloc_start;

  // launch decision for the word at tl
  assign tt_due = tt_head_valid && time_lt(tt_head.sched, tl_next);
  assign tt_late = time_lt(tt_head.sched, tl);
  assign tt_start = tt_due && tt_primed && mac_start_ok;
  assign be_start = !tt_due && be_valid && be_primed && mac_start_ok && be_grant;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      launch_valid <= 1'b0;
    end else begin
      launch_valid <= tt_start || be_start;
    end
  end

  always_ff @(posedge clk) begin
    if (tt_start || be_start) begin
      launch.rec <= tt_due ? tt_head : be_head;
      launch.launch <= tl;
      launch.late <= tt_due && tt_late;
    end
  end

  assign word_valid = tt_word_valid || be_word_valid;
  assign word = tt_word_valid ? tt_word : be_word;

  // guard band inputs
  assign stage_next.valid = tt_queue_valid;
  assign stage_next.sched = tt_queue_sched;
  assign be_head_valid = be_valid;
  assign be_head_len = be_head.len;
  assign be_head_slot = be_head.slot;

  // the step flush is not built, so nothing is flushed or rewound
  assign flush_evt_valid = 1'b0;
  assign flush_evt = '0;
  assign rewind_valid = 1'b0;
  assign rewind = '0;

`ifndef SYNTHESIS
  // disable iff reads the reset as data, which the linter reports as a mixed use
  /* verilator lint_off SYNCASYNCNET */
  port_in_range :
  assert property (@(posedge clk) PORT < CFG.ports)
  else $error("stg_stage: PORT %0d outside the build", PORT);

  buffer_lines_match :
  assert property (@(posedge clk) LINES == (1 << LINE_W))
  else $error("stg_stage: %0d lines per buffer, line field holds %0d", LINES, 1 << LINE_W);

  one_buffer_streams :
  assert property (@(posedge clk) disable iff (!rst_n) !(tt_word_valid && be_word_valid))
  else $error("stg_stage: both buffers stream at once");

  one_start :
  assert property (@(posedge clk) disable iff (!rst_n) !(tt_start && be_start))
  else $error("stg_stage: two frames started in one word");

  be_not_over_due_tt :
  assert property (@(posedge clk) disable iff (!rst_n) be_start |-> !tt_due)
  else $error("stg_stage: background frame started over a due frame");

  logic launched_on_time;
  logic within_word;
  logic alloc_waits;
  logic alloc_kept;
  stg_alloc_t alloc_last;

  always_ff @(posedge clk) alloc_last <= alloc;

  assign alloc_waits = alloc_valid && !alloc_ready;
  // a time-triggered request may replace a waiting background one, never the reverse
  assign alloc_kept = alloc_valid && ((alloc == alloc_last) || (!alloc.be && alloc_last.be));
  assign launched_on_time = launch_valid && !launch.rec.be && !launch.late;
  assign within_word = time_ge(launch.rec.sched, launch.launch);

  alloc_stable :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_waits |=> alloc_kept)
  else $error("stg_stage: space request changed before it was granted");

  late_only_when_past :
  assert property (@(posedge clk) disable iff (!rst_n) launched_on_time |-> within_word)
  else $error("stg_stage: on-time launch before its scheduled word");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
