package stg_pkg;

  // build configuration
  typedef struct packed {
    int unsigned ports;
    int unsigned streams;
    int unsigned entries;
    int unsigned templates;
    int unsigned stage_bytes;
    int unsigned be_slots;
    int unsigned ts_depth;
    int unsigned lookahead_ns;
    int unsigned replay_buf_bytes;
    int unsigned replay_addr_w;
    int unsigned replay_burst;
  } stg_cfg_t;

  localparam stg_cfg_t STG_CFG_FULL = '{
      ports: 4,
      streams: 4096,
      entries: 8192,
      templates: 512,
      stage_bytes: 16384,
      be_slots: 8,
      ts_depth: 512,
      lookahead_ns: 4000,
      replay_buf_bytes: 32768,
      replay_addr_w: 48,
      replay_burst: 16
  };

  localparam stg_cfg_t STG_CFG_REDUCED = '{
      ports: 1,
      streams: 512,
      entries: 1024,
      templates: 512,
      stage_bytes: 16384,
      be_slots: 8,
      ts_depth: 512,
      lookahead_ns: 4000,
      replay_buf_bytes: 32768,
      replay_addr_w: 48,
      replay_burst: 16
  };

  // field widths, sized for the full build
  localparam int unsigned MAX_PORTS = 4;
  localparam int unsigned PORT_W = 2;
  localparam int unsigned STREAM_W = 12;
  localparam int unsigned ENTRY_W = 13;
  localparam int unsigned TMPL_W = 9;
  localparam int unsigned SLOT_W = 3;
  localparam int unsigned LEN_W = 14;
  localparam int unsigned SEQ_W = 32;
  localparam int unsigned EPOCH_W = 8;
  localparam int unsigned LINE_W = 10;
  localparam int unsigned HDR_OFF_W = 7;
  localparam int unsigned MODS = 8;
  localparam int unsigned LIST_LEN = 16;
  localparam int unsigned PRBS_W = 31;
  localparam int unsigned SEQ_STATE_W = 64;
  localparam int unsigned SIG_OFF_W = 8;

  // frame lengths in bytes, destination address through fcs
  localparam int unsigned LEN_MIN = 64;
  localparam int unsigned LEN_MAX = 9216;
  localparam int unsigned LEN_RUNT = 60;
  localparam int unsigned LEN_OVERSIZE = 9600;
  localparam int unsigned HDR_BYTES_MAX = 128;
  localparam int unsigned SIG_BYTES = 20;

  // datapath widths
  localparam int unsigned WIRE_W = 64;
  localparam int unsigned LINE_DATA_W = 128;

  // ptp time: 48-bit seconds and 32-bit nanoseconds below one second
  localparam int unsigned SEC_W = 48;
  localparam int unsigned NS_W = 32;
  localparam int unsigned FRAC_W = 32;
  localparam logic [NS_W-1:0] NS_PER_SEC = 32'd1_000_000_000;

  typedef struct packed {
    logic [SEC_W-1:0] sec;
    logic [NS_W-1:0]  ns;
  } stg_time_t;

  localparam int unsigned TIME_W = $bits(stg_time_t);

  // time-line epoch, advanced in the first word of every set and step
  localparam int unsigned TL_EPOCH_W = 4;

  // time of the word at the 25gmii pins and the epoch of its time line
  typedef struct packed {
    stg_time_t             word_time;
    logic [TL_EPOCH_W-1:0] epoch;
  } stg_pin_t;

  // times of the first word of the latest set or step, on the old and on the new time line
  typedef struct packed {
    stg_time_t old_time;
    stg_time_t new_time;
  } stg_step_mark_t;

  // nominal increment 2.56 ns: 2 ns and 0.56 ns in units of 2^-32 ns
  localparam logic [7:0] INC_NS_NOMINAL = 8'd2;
  localparam logic [FRAC_W-1:0] INC_FRAC_NOMINAL = 32'h8F5C_28F6;

  // frequency adjustment: delta_frac = (ppb * ADJ_GAIN) >>> 32, |ppb| <= ADJ_PPB_MAX
  localparam logic [35:0] ADJ_GAIN = 36'd47_223_664_829;
  localparam int ADJ_PPB_MAX = 500_000;

  // upper bound on the increment over the adjustment range, 41/16 ns a word
  localparam int unsigned INC_BOUND_NUM = 41;
  localparam int unsigned INC_BOUND_SHIFT = 4;

  // cycles from the launch decision for a word to that word at the 25gmii pins
  localparam int unsigned LAUNCH_LATENCY = 4;

  // normalized time arithmetic, for values below one second
  function automatic stg_time_t time_add_ns(stg_time_t t, logic [NS_W-1:0] delta);
    logic      [NS_W:0] sum;
    stg_time_t          result;
    sum = {1'b0, t.ns} + {1'b0, delta};
    if (sum >= {1'b0, NS_PER_SEC}) begin
      result.ns  = NS_W'(sum - {1'b0, NS_PER_SEC});
      result.sec = t.sec + 1'b1;
    end else begin
      result.ns  = sum[NS_W-1:0];
      result.sec = t.sec;
    end
    return result;
  endfunction

  function automatic stg_time_t time_sub_ns(stg_time_t t, logic [NS_W-1:0] delta);
    stg_time_t result;
    if (t.ns >= delta) begin
      result.ns  = t.ns - delta;
      result.sec = t.sec;
    end else begin
      result.ns  = t.ns + NS_PER_SEC - delta;
      result.sec = t.sec - 1'b1;
    end
    return result;
  endfunction

  // normalized times order as plain unsigned numbers
  function automatic logic time_lt(stg_time_t a, stg_time_t b);
    return {a.sec, a.ns} < {b.sec, b.ns};
  endfunction

  function automatic logic time_ge(stg_time_t a, stg_time_t b);
    return !time_lt(a, b);
  endfunction

  // Lead time plus the lookahead, for a lookahead below one second. Both nanosecond sums are
  // formed and the borrow of the second selects, with the seconds increment formed in two halves
  // side by side, because a compare in front of one shared adder was the slower path in synthesis.
  function automatic stg_time_t lookahead_limit(stg_time_t t, logic [NS_W-1:0] lookahead);
    logic      [   NS_W:0] ns_wrap;
    logic      [SEC_W-1:0] sec_inc;
    stg_time_t             result;
    ns_wrap = {1'b0, t.ns} - {1'b0, NS_PER_SEC - lookahead};
    sec_inc[SEC_W/2-1:0] = t.sec[SEC_W/2-1:0] + 1'b1;
    sec_inc[SEC_W-1:SEC_W/2] = (&t.sec[SEC_W/2-1:0]) ? t.sec[SEC_W-1:SEC_W/2] + 1'b1
                                                     : t.sec[SEC_W-1:SEC_W/2];
    if (!ns_wrap[NS_W]) begin
      result.ns  = ns_wrap[NS_W-1:0];
      result.sec = sec_inc;
    end else begin
      result.ns  = t.ns + lookahead;
      result.sec = t.sec;
    end
    return result;
  endfunction

  // register bus, core domain; one request in flight, answered by exactly one unit
  localparam int unsigned REG_ADDR_W = 22;
  localparam int unsigned REG_DATA_W = 32;

  typedef struct packed {
    logic                  valid;
    logic                  write;
    logic [REG_ADDR_W-1:0] addr;
    logic [REG_DATA_W-1:0] wdata;
  } stg_reg_req_t;

  typedef struct packed {
    logic                  valid;
    logic                  error;
    logic [REG_DATA_W-1:0] rdata;
  } stg_reg_rsp_t;

  localparam int unsigned REG_TIMEOUT = 256;

  // commits from the commit engine
  typedef struct packed {
    logic      valid;
    stg_time_t change;
  } stg_commit_t;

  // time step, announced to every unit in the word it takes effect
  typedef struct packed {
    logic               valid;
    logic [EPOCH_W-1:0] epoch;
  } stg_step_t;

  // background job made, for token-bucket accounting
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [LEN_W-1:0]  len;
    logic              dropped;
  } stg_be_done_t;

  // Background jobs held between the job stage and the lane. Every slot owns two places in its
  // port's pool, so a slot whose jobs never fit takes no place of another slot.
  localparam int unsigned BE_SLOT_JOBS = 2;
  localparam int unsigned BE_POOL_JOBS = BE_SLOT_JOBS * STG_CFG_FULL.be_slots;

  // background job that leaves its port's pool for the lane
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [LEN_W-1:0]  len;
  } stg_be_take_t;

  // earliest scheduled time held by one part of a port's tt path
  typedef struct packed {
    logic      valid;
    stg_time_t sched;
  } stg_next_t;

  // capture replay: axi4 read port, records and their fields
  localparam int unsigned RP_ADDR_W_MAX = 48;
  localparam int unsigned RP_DATA_W = 512;
  localparam int unsigned RP_ID_W = PORT_W;
  localparam int unsigned RP_HDR_BYTES = 16;
  localparam int unsigned RP_LEN_MIN = 60;
  localparam int unsigned RP_LEN_MAX = 9600;
  localparam int unsigned RP_TAG_W = 32;

  typedef struct packed {
    logic                 bad_fcs;
    logic                 ts_flag;
    logic                 sig_en;
    logic [SIG_OFF_W-1:0] sig_off;
    logic [LEN_W-1:0]     len;
    logic [RP_TAG_W-1:0]  tag;
  } stg_rp_attr_t;

  // calendar or replay to request stage; rp is zero for a calendar request
  typedef struct packed {
    logic [STREAM_W-1:0] stream;
    stg_time_t           sched;
    logic [EPOCH_W-1:0]  epoch;
    logic                replay;
    stg_rp_attr_t        rp;
  } stg_tt_req_t;

  // background engine to request stage
  typedef struct packed {
    logic [STREAM_W-1:0] stream;
    logic [SLOT_W-1:0]   slot;
  } stg_be_req_t;

  typedef enum logic [1:0] {
    LEN_FIXED = 2'd0,
    LEN_INCR  = 2'd1,
    LEN_RAND  = 2'd2
  } stg_len_mode_e;

  typedef enum logic [2:0] {
    PAY_PRBS7  = 3'd0,
    PAY_PRBS15 = 3'd1,
    PAY_PRBS23 = 3'd2,
    PAY_PRBS31 = 3'd3,
    PAY_INCR   = 3'd4,
    PAY_FIXED  = 3'd5
  } stg_pay_mode_e;

  typedef enum logic [2:0] {
    INJ_NONE     = 3'd0,
    INJ_BAD_FCS  = 3'd1,
    INJ_RUNT     = 3'd2,
    INJ_OVERSIZE = 3'd3,
    INJ_SKIP_SEQ = 3'd4
  } stg_inj_e;

  typedef enum logic [2:0] {
    MOD_NONE = 3'd0,
    MOD_INC  = 3'd1,
    MOD_DEC  = 3'd2,
    MOD_RAND = 3'd3,
    MOD_LIST = 3'd4
  } stg_mod_op_e;

  // Sequence memory row, rewound as a whole by a flush. A frame's row has the restart bit of its
  // descriptor copy set when it restarted the injection counters, and a stored row keeps the
  // restarts that a flush handed back, one bit per copy.
  typedef struct packed {
    logic [1:0]       restart;
    logic [15:0]      inj_done;
    logic [15:0]      inj_phase;
    logic [SEQ_W-1:0] seq;
  } stg_seq_state_t;

  // job stage to lane
  typedef struct packed {
    logic [STREAM_W-1:0]   stream;
    logic                  be;
    stg_time_t             sched;
    logic [EPOCH_W-1:0]    epoch;
    logic [TMPL_W-1:0]     tmpl;
    logic                  tmpl_copy;
    logic [LEN_W-1:0]      len;
    stg_pay_mode_e         pay_mode;
    logic [PRBS_W-1:0]     prbs;
    logic [31:0]           pay_word;
    logic [MODS-1:0][31:0] field;
    logic [SEQ_W-1:0]      seq;
    stg_seq_state_t        seq_state;
    logic                  bad_fcs;
    logic                  ts_flag;
    logic [SLOT_W-1:0]     slot;
    logic                  replay;
    logic                  sig_en;
    logic [SIG_OFF_W-1:0]  sig_off;
  } stg_job_t;

  // lane to staging: space, lines and records
  typedef struct packed {
    logic            be;
    logic [LINE_W:0] lines;
  } stg_alloc_t;

  typedef struct packed {
    logic                   be;
    logic [LINE_W-1:0]      line;
    logic [LINE_DATA_W-1:0] data;
  } stg_line_t;

  typedef struct packed {
    logic                 be;
    logic [LINE_W-1:0]    start;
    logic [LEN_W-1:0]     len;
    stg_time_t            sched;
    logic [STREAM_W-1:0]  stream;
    logic [SEQ_W-1:0]     seq;
    stg_seq_state_t       seq_state;
    logic                 sig_en;
    logic [SIG_OFF_W-1:0] sig_off;
    logic [EPOCH_W-1:0]   epoch;
    logic                 bad_fcs;
    logic                 ts_flag;
    logic [SLOT_W-1:0]    slot;
    logic                 replay;
  } stg_rec_t;

  // staging to mac, in the decision cycle of the preamble word
  typedef struct packed {
    stg_rec_t  rec;
    stg_time_t launch;
    logic      late;
  } stg_launch_t;

  // mac to statistics, one per frame sent
  typedef struct packed {
    logic [PORT_W-1:0]   port;
    logic [STREAM_W-1:0] stream;
    logic [LEN_W-1:0]    len;
    logic                be;
    logic                late;
    logic                ts_flag;
    logic [SEQ_W-1:0]    seq;
    stg_time_t           launch;
    logic                replay;
  } stg_launch_evt_t;

  // staging to statistics and request stage, one per flushed frame
  typedef struct packed {
    logic [STREAM_W-1:0] stream;
    logic [LEN_W-1:0]    len;
    stg_seq_state_t      seq_state;
    logic                replay;
    logic                be;
  } stg_flush_evt_t;

  // signature, at an even template offset, big-endian on the wire
  localparam int unsigned SIG_FLAGS_OFF = 0;
  localparam int unsigned SIG_STREAM_OFF = 2;
  localparam int unsigned SIG_SEQ_OFF = 4;
  localparam int unsigned SIG_TIME_OFF = 8;
  localparam int unsigned SIG_COMP_OFF = 18;
  localparam int unsigned SIG_FLAG_LATE = 15;
  localparam int unsigned SIG_FLAG_BE = 14;
  localparam int unsigned SIG_FLAG_TS = 13;
  localparam logic [3:0] SIG_MAGIC = 4'h5;
  localparam int unsigned SIG_MAGIC_LSB = 0;
  localparam int unsigned SIG_EPOCH_LSB = 4;
  localparam int unsigned SIG_ZERO_LSB = 8;
  localparam int unsigned SIG_ZERO_W = 5;

  // sum of up to eight 16-bit words, and its one's complement fold
  localparam int unsigned SIG_SUM_W = 19;

  function automatic logic [15:0] ones_fold(logic [SIG_SUM_W-1:0] sum);
    logic [16:0] once;
    once = 17'(sum[15:0]) + 17'(sum[SIG_SUM_W-1:16]);
    return once[15:0] + 16'(once[16]);
  endfunction

  // sum, before the fold, of the signature words that the launch patches: the launch time words,
  // the late flag and the epoch
  function automatic logic [SIG_SUM_W-1:0] sig_sum(stg_time_t launch, logic late,
                                                   logic [TL_EPOCH_W-1:0] epoch);
    return SIG_SUM_W'(launch.sec[47:32]) + SIG_SUM_W'(launch.sec[31:16])
        + SIG_SUM_W'(launch.sec[15:0]) + SIG_SUM_W'(launch.ns[31:16])
        + SIG_SUM_W'(launch.ns[15:0]) + (late ? SIG_SUM_W'(16'h8000) : '0)
        + SIG_SUM_W'({epoch, 4'd0});
  endfunction

  // compensation word of a signature: the complement of the folded sum
  function automatic logic [15:0] sig_comp(stg_time_t launch, logic late,
                                           logic [TL_EPOCH_W-1:0] epoch);
    return ~ones_fold(sig_sum(launch, late, epoch));
  endfunction

  // crc-32 of ethernet, reflected, over the low nbytes of a word with byte 0 first
  localparam logic [31:0] CRC32_POLY = 32'hEDB8_8320;
  localparam logic [31:0] CRC32_INIT = 32'hFFFF_FFFF;
  localparam logic [31:0] CRC32_RESIDUE = 32'hDEBB_20E3;

  function automatic logic [31:0] crc32_bytes(logic [31:0] crc, logic [WIRE_W-1:0] data,
                                              int unsigned nbytes);
    logic [31:0] value;
    logic        feedback;
    value = crc;
    for (int unsigned i = 0; i < 8 * nbytes; i++) begin
      feedback = value[0] ^ data[i];
      value = value >> 1;
      if (feedback) begin
        value = value ^ CRC32_POLY;
      end
    end
    return value;
  endfunction

  // 25gmii characters
  localparam logic [7:0] GMII_IDLE = 8'h07;
  localparam logic [7:0] GMII_START = 8'hFB;
  localparam logic [7:0] GMII_TERM = 8'hFD;
  localparam logic [7:0] GMII_ERROR = 8'hFE;
  localparam logic [7:0] GMII_PREAMBLE = 8'h55;
  localparam logic [7:0] GMII_SFD = 8'hD5;

  // The guard band sources of a port are ordered stage, lane, request stage, calendar, and the
  // first present one is a lower bound of the next time-triggered frame. The pick is one-hot and
  // zero when no source is present.
  localparam int unsigned NEXT_SOURCES = 4;

  function automatic logic [NEXT_SOURCES-1:0] next_first(logic [NEXT_SOURCES-1:0] present);
    logic [NEXT_SOURCES-1:0] pick;
    pick = '0;
    for (int i = NEXT_SOURCES - 1; i >= 0; i--) begin
      if (present[i]) begin
        pick = NEXT_SOURCES'(1) << i;
      end
    end
    return pick;
  endfunction

endpackage
