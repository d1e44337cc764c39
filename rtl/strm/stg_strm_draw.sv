module stg_strm_draw
  import stg_pkg::*;
  import stg_strm_pkg::*;
#(
    parameter stg_pkg::stg_cfg_t CFG = stg_pkg::STG_CFG_FULL,
    localparam int unsigned TMPL_IDX_W = $clog2(CFG.templates),
    localparam int unsigned LIST_ADDR_W = TMPL_IDX_W + 1 + LIST_IDX_W
) (
    input logic clk,
    input logic rst_n,
    input logic phase,

    // stage 2
    input logic                                         s2_valid,
    input logic                                         s2_rewind,
    input strm_work_t                                   s2_work,
    input logic                                         s2_seed,
    input stg_seq_state_t                               s2_seq,
    input strm_moddef_row_t                             s2_moddef,
    input stg_seq_state_t                               next_seq,
    input strm_build_t                                  next_build,
    input logic             [SEQ_W-1:0]                 frame_seq,
    input strm_override_e                               len_override,
    input logic                                         bad_fcs,
    input logic             [LEN_W-1:0]                 len_base,
    input logic                                         len_random,
    input logic             [     31:0]                 len_x,
    input logic             [     32:0]                 len_range,
    input logic             [ MODS-1:0][          31:0] mod_value,
    input logic             [ MODS-1:0][LIST_IDX_W-1:0] mod_index,
    input logic             [ MODS-1:0][          31:0] mod_x,
    input logic             [ MODS-1:0][          32:0] mod_range,

    // stage 3 state write
    output logic                          s3_valid,
    output logic                          s3_rewind,
    output logic           [STREAM_W-1:0] s3_stream,
    output logic                          s3_replay,
    output stg_seq_state_t                s3_next_seq,
    output strm_build_t                   s3_next_build,

    // list banks
    input  logic                   list_host_valid,
    input  logic                   list_host_write,
    input  logic [  MOD_IDX_W-1:0] list_host_bank,
    input  logic [LIST_ADDR_W-1:0] list_host_addr,
    input  logic [           31:0] list_host_wdata,
    output logic                   list_host_grant,
    output logic [           31:0] list_host_rdata,

    // assembled job
    output logic                  s6_valid,
    output stg_job_t              s6_job,
    output logic     [PORT_W-1:0] s6_port,
    output logic                  s6_seed
);

  // stage 3 registers
  strm_work_t                       s3_work;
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
  logic                  s3_build;
  logic [MODS-1:0][31:0] list_rdata;
  logic [MODS-1:0][31:0] rand_value;
  logic [    31:0]       len_rand_value;

  assign s3_job = s3_valid && !s3_rewind;
  assign s3_stream = s3_work.stream;
  assign s3_replay = s3_work.replay;
  assign s3_build = s3_job && !s3_work.replay;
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
          list_en[k] <= s2_valid && !s2_rewind && !s2_work.replay;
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
        .in_valid(s3_build && s3_op[k] == MOD_RAND),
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
      .in_valid(s3_build && s3_len_random),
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

  // stage 6: assemble the job
  held_t                  s6;
  logic  [MODS-1:0][31:0] s6_list_value;

  assign s6_valid = held_valid[2];
  assign s6 = held[2];
  assign s6_port = s6.work.port;
  assign s6_seed = s6.seed && !s6.work.replay;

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
    s6_job.replay = 1'b0;
    s6_job.sig_en = 1'b0;
    s6_job.sig_off = '0;

    // a replay job takes its fields from the request and leaves the others zero
    if (s6.work.replay) begin
      s6_job = '0;
      s6_job.sched = s6.work.sched;
      s6_job.epoch = s6.work.epoch;
      s6_job.len = s6.work.rp.len;
      s6_job.seq = s6.work.rp.tag;
      s6_job.bad_fcs = s6.work.rp.bad_fcs;
      s6_job.ts_flag = s6.work.rp.ts_flag;
      s6_job.replay = 1'b1;
      s6_job.sig_en = s6.work.rp.sig_en;
      s6_job.sig_off = s6.work.rp.sig_off;
    end
  end

`ifndef SYNTHESIS
  list_host_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !(list_host_grant && s3_job))
  else $error("stg_strm_draw: host list access in a datapath slot");
`endif

endmodule
