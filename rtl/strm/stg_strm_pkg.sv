package stg_strm_pkg;

  import stg_pkg::*;
  import stg_regmap_pkg::*;

  localparam int unsigned SEC_HI_W = SEC_W - 32;
  localparam int unsigned INJ_W = 16;
  localparam int unsigned LIST_IDX_W = $clog2(LIST_LEN);
  localparam int unsigned MOD_IDX_W = $clog2(MODS);
  localparam int unsigned DESC_WORD_W = $clog2(DESC_STRIDE) - 2;
  localparam int unsigned MODDEF_WORD_W = $clog2(MODDEF_SLOT_STRIDE) - 2;
  localparam int unsigned STEPS_W = LEN_W + 3;

  // xorshift32 seeds, modifier k of stream s starts from RAND_SEED ^ {s, k}
  localparam logic [31:0] RAND_SEED = 32'h2545_F491;
  localparam logic [3:0] LEN_SEED_INDEX = 4'd8;

  // stream descriptor, one copy
  typedef struct packed {
    logic              en;
    logic              be;
    logic [PORT_W-1:0] port;
    logic              ts;
    logic [TMPL_W-1:0] tmpl;
    logic [1:0]        len_mode;
    logic [LEN_W-1:0]  len_min;
    logic [LEN_W-1:0]  len_max;
    logic [2:0]        pay_mode;
    logic [31:0]       pay_word;
    stg_time_t         start;
    stg_time_t         stop;
    logic [2:0]        inj_kind;
    logic [INJ_W-1:0]  inj_n;
    logic [INJ_W-1:0]  inj_count;
  } strm_desc_t;

  // one modifier slot of a template copy
  typedef struct packed {
    logic [LIST_IDX_W-1:0] last;
    logic [2:0]            op;
    logic [31:0]           step;
    logic [31:0]           min;
    logic [31:0]           max;
  } strm_moddef_t;

  typedef strm_moddef_t [MODS-1:0] strm_moddef_row_t;

  // length set by an injection
  typedef enum logic [1:0] {
    OVERRIDE_NONE,
    OVERRIDE_RUNT,
    OVERRIDE_OVERSIZE
  } strm_override_e;

  // build state row, without the prbs offset
  typedef struct packed {
    logic [31:0]           len_state;
    logic [MODS-1:0][31:0] mod_state;
  } strm_build_t;

  // prbs memory row, a step count and the register order it counts for
  typedef struct packed {
    logic [1:0]        order;
    logic [PRBS_W-1:0] offset;
  } strm_prbs_t;

  // Numbers a flush can hand back, below the row. The pool's jobs, a lane job and the records of
  // the staging buffer are fewer than 300, and every one of them may skip a number.
  localparam int unsigned MAKER_RUN_W = 10;

  // source of the last job that advanced a sequence row, and how many numbers below the row it
  // took in a row, saturating
  typedef struct packed {
    logic [PORT_W-1:0]      port;
    logic                   be;
    logic [MAKER_RUN_W-1:0] run;
  } strm_maker_t;

  // request stage to job stage
  typedef struct packed {
    logic [PORT_W-1:0]   port;
    logic                be;
    logic [STREAM_W-1:0] stream;
    stg_time_t           sched;
    logic [EPOCH_W-1:0]  epoch;
    logic [SLOT_W-1:0]   slot;
    logic                copy;
    logic [TMPL_W-1:0]   tmpl;
    logic                tmpl_copy;
    logic                ts;
    logic [1:0]          len_mode;
    logic [LEN_W-1:0]    len_min;
    logic [LEN_W-1:0]    len_max;
    logic [2:0]          pay_mode;
    logic [31:0]         pay_word;
    logic [2:0]          inj_kind;
    logic [INJ_W-1:0]    inj_n;
    logic [INJ_W-1:0]    inj_count;
    logic                replay;
    stg_rp_attr_t        rp;
  } strm_work_t;

  function automatic logic [31:0] xorshift32(logic [31:0] x);
    logic [31:0] y;
    y = x ^ (x << 13);
    y = y ^ (y >> 17);
    y = y ^ (y << 5);
    return y;
  endfunction

  function automatic logic [31:0] rand_seed(logic [STREAM_W-1:0] stream, logic [3:0] index);
    return RAND_SEED ^ 32'({stream, index});
  endfunction

  // prbs offsets are kept modulo 2^n - 1, the period of the order-n register
  function automatic logic [PRBS_W-1:0] steps_mod(logic [STEPS_W-1:0] steps, logic [1:0] order);
    logic [ 8:0] fold7;
    logic [ 7:0] fold7_again;
    logic [15:0] fold15;
    case (order)
      2'd0: begin
        fold7 = 9'(steps[6:0]) + 9'(steps[13:7]) + 9'(steps[16:14]);
        fold7_again = 8'(fold7[6:0]) + 8'(fold7[8:7]);
        return PRBS_W'(fold7_again[6:0] + 7'(fold7_again[7]));
      end
      2'd1: begin
        fold15 = 16'(steps[14:0]) + 16'(steps[16:15]);
        return PRBS_W'(fold15[14:0] + 15'(fold15[15]));
      end
      default: return PRBS_W'(steps);
    endcase
  endfunction

  // a + b, plus one when it carries out, with both sums formed side by side
  function automatic logic [PRBS_W-1:0] add_mod(logic [PRBS_W-1:0] a, logic [PRBS_W-1:0] b,
                                                logic [1:0] order);
    logic [  PRBS_W:0] sum;
    logic [PRBS_W-1:0] sum_plus;
    logic              carry;
    sum = {1'b0, a} + {1'b0, b};
    sum_plus = a + b + 1'b1;
    case (order)
      2'd0: carry = sum[7];
      2'd1: carry = sum[15];
      2'd2: carry = sum[23];
      default: carry = sum[31];
    endcase
    case (order)
      2'd0: return PRBS_W'(carry ? sum_plus[6:0] : sum[6:0]);
      2'd1: return PRBS_W'(carry ? sum_plus[14:0] : sum[14:0]);
      2'd2: return PRBS_W'(carry ? sum_plus[22:0] : sum[22:0]);
      default: return carry ? sum_plus[30:0] : sum[30:0];
    endcase
  endfunction

  function automatic logic len_ok(logic [31:0] value);
    return (value >= LEN_MIN) && (value <= LEN_MAX);
  endfunction

  // descriptor words as the host sees them
  function automatic logic desc_word_mapped(logic [DESC_WORD_W-1:0] word);
    return 32'(word) <= (D_INJ_COUNT >> 2);
  endfunction

  // field values that a descriptor write refuses; bits outside the fields are ignored
  function automatic logic desc_value_ok(logic [DESC_WORD_W-1:0] word, logic [INJ_W-1:0] value);
    case (32'(word) << 2)
      D_LEN_MODE: return value[1:0] != 2'd3;
      D_LEN_MIN, D_LEN_MAX: return len_ok(32'(value[LEN_W-1:0]));
      D_PAY_MODE: return value[2:0] <= PAY_FIXED;
      D_INJ_CTRL: return value[2:0] <= INJ_SKIP_SEQ;
      D_INJ_N: return value != '0;
      default: return 1'b1;
    endcase
  endfunction

  function automatic logic [31:0] desc_read_word(strm_desc_t desc, logic [DESC_WORD_W-1:0] word);
    logic [31:0] value;
    value = '0;
    case (32'(word) << 2)
      D_CTRL: begin
        value[D_CTRL_EN] = desc.en;
        value[D_CTRL_BE] = desc.be;
        value[D_CTRL_PORT_LSB+:PORT_W] = desc.port;
        value[D_CTRL_TS] = desc.ts;
        value[D_CTRL_TMPL_LSB+:TMPL_W] = desc.tmpl;
      end
      D_LEN_MODE: value[1:0] = desc.len_mode;
      D_LEN_MIN: value[LEN_W-1:0] = desc.len_min;
      D_LEN_MAX: value[LEN_W-1:0] = desc.len_max;
      D_PAY_MODE: value[2:0] = desc.pay_mode;
      D_PAY_WORD: value = desc.pay_word;
      D_START_SEC_HI: value[SEC_HI_W-1:0] = desc.start.sec[SEC_W-1:32];
      D_START_SEC_LO: value = desc.start.sec[31:0];
      D_START_NS: value = desc.start.ns;
      D_STOP_SEC_HI: value[SEC_HI_W-1:0] = desc.stop.sec[SEC_W-1:32];
      D_STOP_SEC_LO: value = desc.stop.sec[31:0];
      D_STOP_NS: value = desc.stop.ns;
      D_INJ_CTRL: value[2:0] = desc.inj_kind;
      D_INJ_N: value[INJ_W-1:0] = desc.inj_n;
      D_INJ_COUNT: value[INJ_W-1:0] = desc.inj_count;
      default: value = '0;
    endcase
    return value;
  endfunction

  function automatic strm_desc_t desc_write_word(strm_desc_t desc, logic [DESC_WORD_W-1:0] word,
                                                 logic [31:0] value);
    strm_desc_t result;
    result = desc;
    case (32'(word) << 2)
      D_CTRL: begin
        result.en   = value[D_CTRL_EN];
        result.be   = value[D_CTRL_BE];
        result.port = value[D_CTRL_PORT_LSB+:PORT_W];
        result.ts   = value[D_CTRL_TS];
        result.tmpl = value[D_CTRL_TMPL_LSB+:TMPL_W];
      end
      D_LEN_MODE: result.len_mode = value[1:0];
      D_LEN_MIN: result.len_min = value[LEN_W-1:0];
      D_LEN_MAX: result.len_max = value[LEN_W-1:0];
      D_PAY_MODE: result.pay_mode = value[2:0];
      D_PAY_WORD: result.pay_word = value;
      D_START_SEC_HI: result.start.sec[SEC_W-1:32] = value[SEC_HI_W-1:0];
      D_START_SEC_LO: result.start.sec[31:0] = value;
      D_START_NS: result.start.ns = value;
      D_STOP_SEC_HI: result.stop.sec[SEC_W-1:32] = value[SEC_HI_W-1:0];
      D_STOP_SEC_LO: result.stop.sec[31:0] = value;
      D_STOP_NS: result.stop.ns = value;
      D_INJ_CTRL: result.inj_kind = value[2:0];
      D_INJ_N: result.inj_n = value[INJ_W-1:0];
      D_INJ_COUNT: result.inj_count = value[INJ_W-1:0];
      default: result = desc;
    endcase
    return result;
  endfunction

  // modifier definition words
  function automatic logic [31:0] moddef_read_word(strm_moddef_t slot,
                                                   logic [MODDEF_WORD_W-1:0] word);
    logic [31:0] value;
    value = '0;
    case (32'(word) << 2)
      F_OP: begin
        value[2:0] = slot.op;
        value[F_OP_LIST_LSB+:LIST_IDX_W] = slot.last;
      end
      F_STEP:  value = slot.step;
      F_MIN:   value = slot.min;
      F_MAX:   value = slot.max;
      default: value = '0;
    endcase
    return value;
  endfunction

  function automatic logic moddef_value_ok(logic [MODDEF_WORD_W-1:0] word, logic [2:0] op);
    return ((32'(word) << 2) != F_OP) || (op <= MOD_LIST);
  endfunction

  function automatic strm_moddef_t moddef_write_word(
      strm_moddef_t slot, logic [MODDEF_WORD_W-1:0] word, logic [31:0] value);
    strm_moddef_t result;
    result = slot;
    case (32'(word) << 2)
      F_OP: begin
        result.op   = value[2:0];
        result.last = value[F_OP_LIST_LSB+:LIST_IDX_W];
      end
      F_STEP:  result.step = value;
      F_MIN:   result.min = value;
      F_MAX:   result.max = value;
      default: result = slot;
    endcase
    return result;
  endfunction

  // wide time compare, split to be registered and joined a cycle later
  typedef struct packed {
    logic sec_above;
    logic sec_equal;
    logic ns_reached;
  } strm_time_split_t;

  function automatic strm_time_split_t time_split(stg_time_t a, stg_time_t b);
    strm_time_split_t split;
    split.sec_above  = a.sec > b.sec;
    split.sec_equal  = a.sec == b.sec;
    split.ns_reached = a.ns >= b.ns;
    return split;
  endfunction

  // a at or after b
  function automatic logic time_reached(strm_time_split_t split);
    return split.sec_above || (split.sec_equal && split.ns_reached);
  endfunction

endpackage
