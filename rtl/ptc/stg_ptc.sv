module stg_ptc #(
    // the clock has no size-dependent state, and CFG is kept for the common unit interface
    /* verilator lint_off UNUSEDPARAM */
    parameter stg_pkg::stg_cfg_t CFG = stg_pkg::STG_CFG_FULL,
    /* verilator lint_on UNUSEDPARAM */
    parameter type req_t = stg_pkg::stg_reg_req_t,
    parameter type rsp_t = stg_pkg::stg_reg_rsp_t
) (
    input  logic                                              clk,
    input  logic                                              rst_n,
    input  req_t                                              reg_req,
    output rsp_t                                              reg_rsp,
    output stg_pkg::stg_time_t                                tl,
    output stg_pkg::stg_time_t                                tl_next,
    output logic                    [stg_pkg::TL_EPOCH_W-1:0] tl_epoch,
    output stg_pkg::stg_pin_t                                 pin,
    output stg_pkg::stg_step_mark_t                           step_mark,
    output stg_pkg::stg_step_t                                step,
    input  logic                                              pps_in,
    output logic                                              pps_out
);

  import stg_pkg::*;
  import stg_regmap_pkg::*;

  localparam int unsigned INC_W = 8 + FRAC_W;
  localparam int unsigned ACC_W = NS_W + FRAC_W;
  localparam int unsigned OFFSET_W = 12;
  localparam int unsigned PPS_SYNC_STAGES = 2;
  localparam int unsigned PIN_DEPTH = LAUNCH_LATENCY + PPS_SYNC_STAGES;
  localparam int unsigned PPB_W = 20;
  localparam int unsigned GAIN_QUARTER_W = 9;
  localparam int unsigned GAIN_HALF_W = 2 * GAIN_QUARTER_W;
  localparam int unsigned PRODUCT_W = PPB_W + 2 * GAIN_HALF_W + 1;
  localparam int unsigned DELTA_W = PRODUCT_W - 32;

  // An update loads the accumulator LOAD_CYCLE edges after it is taken, so the new time is
  // decided 8 cycles after the write. By then the clock has moved LOAD_CYCLE + 1 increments.
  localparam int unsigned LOAD_CYCLE = 6;
  localparam int unsigned LEAD = LOAD_CYCLE + 1;
  localparam int unsigned COUNT_W = 3;

  localparam logic [31:0] PPS_WIDTH_NS = 32'd100_000_000;
  localparam logic [INC_W-1:0] INC_NOMINAL = {INC_NS_NOMINAL, INC_FRAC_NOMINAL};
  localparam int unsigned INC_LEAD_NS_W = ACC_W - FRAC_W + 1;
  localparam logic [ACC_W:0] INC_LEAD_NOMINAL = (ACC_W + 1)'(INC_NOMINAL) * (ACC_W + 1)'(LEAD);
  localparam longint ADJ_DOWN = (-longint'(ADJ_PPB_MAX) * longint'(ADJ_GAIN)) >>> 32;
  localparam longint ADJ_UP = (longint'(ADJ_PPB_MAX) * longint'(ADJ_GAIN)) >>> 32;
  localparam logic [INC_W-1:0] INC_LOW = INC_NOMINAL + INC_W'(ADJ_DOWN);
  localparam logic [INC_W-1:0] INC_HIGH = INC_NOMINAL + INC_W'(ADJ_UP);
  localparam logic [ACC_W:0] ROUND_UP = (ACC_W + 1)'(32'hFFFF_FFFF);
  localparam logic [ACC_W:0] SECOND = (ACC_W + 1)'({NS_PER_SEC, 32'd0});

  typedef enum logic [1:0] {
    APPLY_SET  = 2'd0,
    APPLY_STEP = 2'd1,
    APPLY_INC  = 2'd2
  } apply_kind_e;

  typedef struct packed {
    logic [SEC_W-1:0]  sec;
    logic [NS_W-1:0]   ns;
    logic [FRAC_W-1:0] frac;
  } fine_time_t;

  logic           [             INC_W-1:0] inc;
  logic           [                NS_W:0] inc_wrap_ns;
  logic           [               ACC_W:0] inc_up;
  logic           [               ACC_W:0] inc_lead;
  logic           [               ACC_W:0] inc_lead_next;
  logic           [     INC_LEAD_NS_W-1:0] inc_lead_ns_up;
  logic           [               ACC_W:0] inc_up_wrap;

  fine_time_t                              acc;
  logic           [             SEC_W-1:0] acc_sec_plus_one;
  fine_time_t                              now;
  stg_time_t                               acc_word;
  stg_time_t                               now_word;

  logic           [              FRAC_W:0] acc_frac_sum;
  logic           [              FRAC_W:0] frac_run;
  logic           [              FRAC_W:0] frac_time;
  logic           [            FRAC_W-1:0] inc_frac_now;
  logic           [            FRAC_W-1:0] inc_frac_staged_next;
  logic           [              NS_W-1:0] acc_ns_sum           [             2];
  logic           [                NS_W:0] acc_ns_wrap          [             2];
  logic           [             ACC_W-1:0] acc_sum;
  logic           [               ACC_W:0] acc_wrap;
  logic                                    acc_wraps;
  fine_time_t                              acc_advance;
  logic           [              NS_W-1:0] word_sum_ns;
  logic           [               ACC_W:0] word_wrap;
  logic                                    word_wraps;
  stg_time_t                               word_advance;

  fine_time_t                              pin_line             [     PIN_DEPTH];
  stg_pin_t                                word_line            [LAUNCH_LATENCY];
  logic           [    LAUNCH_LATENCY-2:0] first_line;
  stg_step_mark_t                          mark_staged;
  logic           [             INC_W-1:0] inc_written;

  // register interface
  logic                                    in_window;
  logic           [          OFFSET_W-1:0] offset;
  logic                                    reg_write;
  logic                                    reg_read;
  logic                                    reg_error;
  logic           [                  31:0] reg_rdata;

  stg_time_t                               set_time;
  stg_time_t                               step_offset;
  fine_time_t                              latched;
  logic                                    pps_enable;
  logic           [                  31:0] adj_ppb;

  // update engine
  logic                                    busy;
  apply_kind_e                             apply_kind;
  logic           [           COUNT_W-1:0] apply_count;
  logic                                    step_negative;
  logic                                    load_next;
  logic                                    load;
  logic                                    load_time;
  logic                                    load_inc;
  fine_time_t                              snap;
  logic           [             SEC_W-1:0] lead_sec;
  logic           [             SEC_W-1:0] lead_sec_next;
  logic           [             SEC_W-1:0] offset_sec_next;
  logic           [                NS_W:0] lead_ns;
  logic           [                NS_W:0] lead_ns_pair         [             2];
  logic                                    lead_carry;
  logic           [            FRAC_W-1:0] lead_frac;
  logic           [              FRAC_W:0] lead_frac_sum;
  logic           [                NS_W:0] lead_ns_sum          [             2];
  logic           [             SEC_W-1:0] norm_sec;
  logic           [              NS_W-1:0] norm_ns;
  logic           [            FRAC_W-1:0] norm_frac;
  logic           [             SEC_W-1:0] shifted_sec;
  logic           [             SEC_W-1:0] shifted_sec_carry;
  logic                                    shifted_wraps;
  logic signed    [              NS_W+1:0] shifted_ns;
  logic           [            FRAC_W-1:0] shifted_frac;
  fine_time_t                              target;
  stg_time_t                               target_word;
  logic           [             INC_W-1:0] inc_staged;
  logic           [             INC_W-1:0] inc_ppb;
  logic                                    inc_from_ppb;

  // ppb multiply
  logic signed    [             PPB_W-1:0] ppb;
  logic signed    [PPB_W+GAIN_QUARTER_W:0] partial              [             4];
  logic signed    [   PPB_W+GAIN_HALF_W:0] partial_half         [             2];
  logic signed    [         PRODUCT_W-1:0] product;
  logic signed    [           DELTA_W-1:0] delta;

  // events and pps
  stg_time_t                               event_time;
  logic           [                  31:0] event_count;
  logic           [           EPOCH_W-1:0] epoch;
  logic                                    step_pending;
  logic                                    event_pending;
  logic                                    pps_sync;
  logic                                    pps_sync_prev;
  stg_time_t                               pps_time;
  logic           [                  31:0] pps_count;

  // accumulator loop: sum and sum minus one second side by side
  // The fraction sum is kept one word ahead in a register, so its carry only picks one of the
  // nanosecond sums made for either carry, and no carry chain of the fraction sits in the loop.
  // The increment of the next word and the sum that a set or step loads are both registered a
  // word ahead, so the loop holds one adder of two registers and the load picks after it.
  assign inc_frac_staged_next = (busy && inc_from_ppb) ? inc_ppb[FRAC_W-1:0] :
      inc_staged[FRAC_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inc_frac_now <= INC_FRAC_NOMINAL;
      frac_time <= '0;
    end else begin
      if (load_next && (apply_kind == APPLY_INC)) begin
        inc_frac_now <= inc_frac_staged_next;
      end else if (load_inc) begin
        inc_frac_now <= inc_staged[FRAC_W-1:0];
      end else begin
        inc_frac_now <= inc[FRAC_W-1:0];
      end
      frac_time <= {1'b0, target.frac} + {1'b0, inc[FRAC_W-1:0]};
    end
  end

  assign frac_run = {1'b0, acc_frac_sum[FRAC_W-1:0]} + {1'b0, inc_frac_now};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_frac_sum <= {1'b0, INC_FRAC_NOMINAL} + {1'b0, INC_FRAC_NOMINAL};
    end else if (load_time) begin
      acc_frac_sum <= frac_time;
    end else begin
      acc_frac_sum <= frac_run;
    end
  end

  for (genvar c = 0; c < 2; c++) begin : g_acc_carry
    assign acc_ns_sum[c]  = acc.ns + NS_W'(inc[INC_W-1:FRAC_W]) + NS_W'(c);
    assign acc_ns_wrap[c] = {1'b0, acc.ns} + inc_wrap_ns + (NS_W + 1)'(c);
  end

  assign acc_sum   = {acc_ns_sum[acc_frac_sum[FRAC_W]], acc_frac_sum[FRAC_W-1:0]};
  assign acc_wrap  = {acc_ns_wrap[acc_frac_sum[FRAC_W]], acc_frac_sum[FRAC_W-1:0]};
  assign acc_wraps = !acc_wrap[ACC_W];

  always_comb begin
    if (acc_wraps) begin
      acc_advance.sec = acc_sec_plus_one;
      {acc_advance.ns, acc_advance.frac} = acc_wrap[ACC_W-1:0];
    end else begin
      acc_advance.sec = acc.sec;
      {acc_advance.ns, acc_advance.frac} = acc_sum;
    end
  end

  // word time, the exact time rounded up, from two more adders beside the loop
  assign word_sum_ns = NS_W'(({1'b0, acc.ns, acc.frac} + inc_up) >> FRAC_W);
  assign word_wrap   = {1'b0, acc.ns, acc.frac} + inc_up_wrap;
  assign word_wraps  = !word_wrap[ACC_W];

  always_comb begin
    if (word_wraps) begin
      word_advance.sec = acc_sec_plus_one;
      word_advance.ns  = word_wrap[ACC_W-1:FRAC_W];
    end else begin
      word_advance.sec = acc.sec;
      word_advance.ns  = word_sum_ns;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc <= '{sec: '0, ns: NS_W'(INC_NS_NOMINAL), frac: INC_FRAC_NOMINAL};
      acc_sec_plus_one <= SEC_W'(1);
      acc_word <= '{sec: '0, ns: NS_W'(INC_NS_NOMINAL) + 1'b1};
      now <= '0;
      now_word <= '0;
    end else begin
      now <= acc;
      now_word <= acc_word;
      if (load && (apply_kind != APPLY_INC)) begin
        acc <= target;
        acc_sec_plus_one <= target.sec + 1'b1;
        acc_word <= target_word;
      end else begin
        acc <= acc_advance;
        acc_word <= word_advance;
        if (acc_wraps) begin
          acc_sec_plus_one <= acc_sec_plus_one + 1'b1;
        end
      end
    end
  end

  assign tl = now_word;
  assign tl_next = acc_word;

  // increment and its forms for the second and rounding adders
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inc <= INC_NOMINAL;
      inc_wrap_ns <= (NS_W + 1)'(INC_NS_NOMINAL) - (NS_W + 1)'(NS_PER_SEC);
      inc_up <= (ACC_W + 1)'(INC_NOMINAL) + ROUND_UP;
      inc_up_wrap <= (ACC_W + 1)'(INC_NOMINAL) + ROUND_UP - SECOND;
    end else if (load && (apply_kind == APPLY_INC)) begin
      inc <= inc_staged;
      inc_wrap_ns <= (NS_W + 1)'(inc_staged[INC_W-1:FRAC_W]) - (NS_W + 1)'(NS_PER_SEC);
      inc_up <= (ACC_W + 1)'(inc_staged) + ROUND_UP;
      inc_up_wrap <= (ACC_W + 1)'(inc_staged) + ROUND_UP - SECOND;
    end
  end

  // increment times the lead, steady while an update is applied
  assign inc_lead_next = (ACC_W + 1)'(inc) * (ACC_W + 1)'(LEAD);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inc_lead <= INC_LEAD_NOMINAL;
      inc_lead_ns_up <= INC_LEAD_NS_W'(INC_LEAD_NOMINAL >> FRAC_W) + 1'b1;
    end else begin
      inc_lead <= inc_lead_next;
      inc_lead_ns_up <= INC_LEAD_NS_W'(inc_lead_next >> FRAC_W) + 1'b1;
    end
  end

  // pin time and epoch delay line
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < PIN_DEPTH; i++) begin
        pin_line[i] <= '0;
      end
    end else begin
      pin_line[0] <= now;
      for (int i = 1; i < PIN_DEPTH; i++) begin
        pin_line[i] <= pin_line[i-1];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < LAUNCH_LATENCY; i++) begin
        word_line[i] <= '0;
      end
    end else begin
      word_line[0] <= '{word_time: now_word, epoch: tl_epoch};
      for (int i = 1; i < LAUNCH_LATENCY; i++) begin
        word_line[i] <= word_line[i-1];
      end
    end
  end

  assign pin = word_line[LAUNCH_LATENCY-1];

  // step marks: the first word of a set or step on both time lines
  // The old time is the word time the accumulator would have advanced to without the load. Both
  // times wait in a staging register and move out with the first word's epoch at the pins. The
  // next load comes at least LEAD cycles later, after they have moved.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mark_staged <= '0;
      first_line  <= '0;
      step_mark   <= '0;
    end else begin
      if (load_time) begin
        mark_staged <= '{old_time: word_advance, new_time: target_word};
      end
      first_line <= {first_line[LAUNCH_LATENCY-3:0], step.valid};
      if (first_line[LAUNCH_LATENCY-2]) begin
        step_mark <= mark_staged;
      end
    end
  end

  // register decode
  assign in_window = reg_req.valid
      && (reg_req.addr >= WIN_PTC_BASE)
      && (reg_req.addr < WIN_PTC_BASE + WIN_PTC_SIZE);
  assign offset = reg_req.addr[OFFSET_W-1:0];
  assign reg_write = in_window && reg_req.write;
  assign reg_read = in_window && !reg_req.write;

  always_comb begin
    reg_error   = 1'b0;
    reg_rdata   = '0;
    inc_written = inc;
    if (reg_write) begin
      case (32'(offset))
        P_CTRL: begin
          reg_error = (reg_req.wdata[P_CTRL_SET] && reg_req.wdata[P_CTRL_STEP])
              || (busy && (reg_req.wdata[P_CTRL_SET] || reg_req.wdata[P_CTRL_STEP]));
        end
        P_SET_SEC_HI, P_SET_SEC_LO, P_STEP_SEC_HI, P_STEP_SEC_LO: begin
          reg_error = busy;
        end
        P_SET_NS, P_STEP_NS: begin
          reg_error = busy || (reg_req.wdata >= NS_PER_SEC);
        end
        P_INC_NS: begin
          // only bits [7:0] are named, so a write of 0x102 is taken as 2
          inc_written = {reg_req.wdata[7:0], inc[FRAC_W-1:0]};
          reg_error   = busy || (inc_written < INC_LOW) || (inc_written > INC_HIGH);
        end
        P_INC_FRAC: begin
          inc_written = {inc[INC_W-1:FRAC_W], reg_req.wdata};
          reg_error   = busy || (inc_written < INC_LOW) || (inc_written > INC_HIGH);
        end
        P_ADJ_PPB: begin
          reg_error = busy || ($signed(reg_req.wdata) > ADJ_PPB_MAX) ||
              ($signed(reg_req.wdata) < -ADJ_PPB_MAX);
        end
        default: begin
          reg_error = 1'b1;
        end
      endcase
    end else if (reg_read) begin
      case (32'(offset))
        P_CTRL: reg_rdata[P_CTRL_PPS_EN] = pps_enable;
        P_TIME_SEC_HI: reg_rdata = 32'(latched.sec[SEC_W-1:32]);
        P_TIME_SEC_LO: reg_rdata = latched.sec[31:0];
        P_TIME_NS: reg_rdata = latched.ns;
        P_TIME_FRAC: reg_rdata = latched.frac;
        P_SET_SEC_HI: reg_rdata = 32'(set_time.sec[SEC_W-1:32]);
        P_SET_SEC_LO: reg_rdata = set_time.sec[31:0];
        P_SET_NS: reg_rdata = set_time.ns;
        P_STEP_SEC_HI: reg_rdata = 32'(step_offset.sec[SEC_W-1:32]);
        P_STEP_SEC_LO: reg_rdata = step_offset.sec[31:0];
        P_STEP_NS: reg_rdata = step_offset.ns;
        P_INC_NS: reg_rdata = 32'(inc[INC_W-1:FRAC_W]);
        P_INC_FRAC: reg_rdata = inc[FRAC_W-1:0];
        P_ADJ_PPB: reg_rdata = adj_ppb;
        P_EVENT_SEC_HI: reg_rdata = 32'(event_time.sec[SEC_W-1:32]);
        P_EVENT_SEC_LO: reg_rdata = event_time.sec[31:0];
        P_EVENT_NS: reg_rdata = event_time.ns;
        P_EVENT_COUNT: reg_rdata = event_count;
        P_PPS_SEC_HI: reg_rdata = 32'(pps_time.sec[SEC_W-1:32]);
        P_PPS_SEC_LO: reg_rdata = pps_time.sec[31:0];
        P_PPS_NS: reg_rdata = pps_time.ns;
        P_PPS_COUNT: reg_rdata = pps_count;
        P_LAUNCH_LATENCY: reg_rdata = LAUNCH_LATENCY;
        P_STATUS: reg_rdata = {24'd0, tl_epoch, 3'd0, busy};
        default: reg_error = 1'b1;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_rsp <= '0;
    end else begin
      reg_rsp <= '0;
      if (in_window) begin
        reg_rsp.valid <= 1'b1;
        reg_rsp.error <= reg_error;
        reg_rsp.rdata <= reg_error ? '0 : reg_rdata;
      end
    end
  end

  // host-written registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      set_time <= '0;
      step_offset <= '0;
      latched <= '0;
      pps_enable <= 1'b0;
      adj_ppb <= '0;
    end else if (reg_write && !reg_error) begin
      case (32'(offset))
        P_CTRL: begin
          pps_enable <= reg_req.wdata[P_CTRL_PPS_EN];
          if (reg_req.wdata[P_CTRL_LATCH]) begin
            latched <= pin_line[LAUNCH_LATENCY-1];
          end
        end
        P_SET_SEC_HI: set_time.sec[SEC_W-1:32] <= reg_req.wdata[SEC_W-33:0];
        P_SET_SEC_LO: set_time.sec[31:0] <= reg_req.wdata;
        P_SET_NS: set_time.ns <= reg_req.wdata;
        P_STEP_SEC_HI: step_offset.sec[SEC_W-1:32] <= reg_req.wdata[SEC_W-33:0];
        P_STEP_SEC_LO: step_offset.sec[31:0] <= reg_req.wdata;
        P_STEP_NS: step_offset.ns <= reg_req.wdata;
        P_ADJ_PPB: adj_ppb <= reg_req.wdata;
        default: begin
        end
      endcase
    end
  end

  // update engine: set, step and increment changes, one at a time
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy <= 1'b0;
      apply_kind <= APPLY_SET;
      apply_count <= '0;
      step_negative <= 1'b0;
      inc_from_ppb <= 1'b0;
      snap <= '0;
    end else if (!busy) begin
      if (reg_write && !reg_error) begin
        snap <= acc;
        apply_count <= COUNT_W'(1);
        if ((32'(offset) == P_CTRL) && reg_req.wdata[P_CTRL_SET]) begin
          busy <= 1'b1;
          apply_kind <= APPLY_SET;
        end else if ((32'(offset) == P_CTRL) && reg_req.wdata[P_CTRL_STEP]) begin
          busy <= 1'b1;
          apply_kind <= APPLY_STEP;
          step_negative <= reg_req.wdata[P_CTRL_STEP_NEG];
        end else if ((32'(offset) == P_INC_NS) || (32'(offset) == P_INC_FRAC)
            || (32'(offset) == P_ADJ_PPB)) begin
          busy <= 1'b1;
          apply_kind <= APPLY_INC;
          inc_from_ppb <= (32'(offset) == P_ADJ_PPB);
        end
      end
    end else begin
      apply_count <= apply_count + 1'b1;
      if (load) begin
        busy <= 1'b0;
      end
    end
  end

  // The load word is decided a cycle ahead, so the fraction sum and the other loads take their
  // select from a register.
  assign load_next = busy && (32'(apply_count) == LOAD_CYCLE - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_time <= 1'b0;
      load_inc  <= 1'b0;
    end else begin
      load_time <= load_next && (apply_kind != APPLY_INC);
      load_inc  <= load_next && (apply_kind == APPLY_INC);
    end
  end

  assign load = load_time || load_inc;

  // Step target: snapshot plus LEAD increments, then the signed offset. Each seconds carry or
  // borrow is added a stage ahead of the compare that picks it, so that no carry chain follows a
  // compare.
  assign lead_frac_sum = {1'b0, snap.frac} + {1'b0, inc_lead[FRAC_W-1:0]};

  // the sum for a carry takes the increment plus one from its own register, so the two sums
  // stay apart and the fraction carry only picks one
  assign lead_ns_sum[0] = {1'b0, snap.ns} + (NS_W + 1)'(inc_lead[ACC_W:FRAC_W]);
  assign lead_ns_sum[1] = {1'b0, snap.ns} + (NS_W + 1)'(inc_lead_ns_up);

  // the fraction carry is registered beside both sums and picks one in the next stage
  assign lead_ns = lead_ns_pair[lead_carry];

  assign shifted_wraps = step_negative ? (shifted_ns < 0) : (shifted_ns >= $signed(
      {2'b00, NS_PER_SEC}
  ));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lead_sec <= '0;
      lead_sec_next <= '0;
      offset_sec_next <= '0;
      shifted_sec_carry <= '0;
      lead_ns_pair[0] <= '0;
      lead_ns_pair[1] <= '0;
      lead_carry <= 1'b0;
      lead_frac <= '0;
      norm_sec <= '0;
      norm_ns <= '0;
      norm_frac <= '0;
      shifted_sec <= '0;
      shifted_ns <= '0;
      shifted_frac <= '0;
      target <= '0;
      target_word <= '0;
    end else begin
      lead_sec <= snap.sec;
      lead_sec_next <= snap.sec + 1'b1;
      offset_sec_next <= step_offset.sec + 1'b1;
      lead_ns_pair[0] <= lead_ns_sum[0];
      lead_ns_pair[1] <= lead_ns_sum[1];
      lead_carry <= lead_frac_sum[FRAC_W];
      lead_frac <= lead_frac_sum[FRAC_W-1:0];

      norm_frac <= lead_frac;
      if (lead_ns >= (NS_W + 1)'(NS_PER_SEC)) begin
        norm_ns  <= NS_W'(lead_ns - (NS_W + 1)'(NS_PER_SEC));
        norm_sec <= lead_sec_next;
      end else begin
        norm_ns  <= lead_ns[NS_W-1:0];
        norm_sec <= lead_sec;
      end

      shifted_frac <= norm_frac;
      if (step_negative) begin
        shifted_ns <= $signed({2'b00, norm_ns}) - $signed({2'b00, step_offset.ns});
        shifted_sec <= norm_sec - step_offset.sec;
        shifted_sec_carry <= norm_sec - offset_sec_next;
      end else begin
        shifted_ns <= $signed({2'b00, norm_ns}) + $signed({2'b00, step_offset.ns});
        shifted_sec <= norm_sec + step_offset.sec;
        shifted_sec_carry <= norm_sec + offset_sec_next;
      end

      // an offset below one second wraps the nanoseconds at most once, down for a negative step
      if (apply_kind == APPLY_SET) begin
        target <= '{sec: set_time.sec, ns: set_time.ns, frac: '0};
      end else if (shifted_wraps && step_negative) begin
        target.ns   <= NS_W'(shifted_ns + $signed({2'b00, NS_PER_SEC}));
        target.sec  <= shifted_sec_carry;
        target.frac <= shifted_frac;
      end else if (shifted_wraps) begin
        target.ns   <= NS_W'(shifted_ns - $signed({2'b00, NS_PER_SEC}));
        target.sec  <= shifted_sec_carry;
        target.frac <= shifted_frac;
      end else begin
        target.ns   <= NS_W'(shifted_ns);
        target.sec  <= shifted_sec;
        target.frac <= shifted_frac;
      end

      if (target.frac == '0) begin
        target_word <= '{sec: target.sec, ns: target.ns};
      end else if (target.ns == NS_PER_SEC - 1) begin
        target_word <= '{sec: target.sec + 1'b1, ns: '0};
      end else begin
        target_word <= '{sec: target.sec, ns: target.ns + 1'b1};
      end
    end
  end

  // new increment: nominal plus (ppb * ADJ_GAIN) >>> 32, or a direct write
  assign ppb = PPB_W'($signed(adj_ppb));
  assign inc_ppb = INC_NOMINAL + INC_W'(delta);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int q = 0; q < 4; q++) begin
        partial[q] <= '0;
      end
      for (int h = 0; h < 2; h++) begin
        partial_half[h] <= '0;
      end
      product <= '0;
      delta <= '0;
      inc_staged <= INC_NOMINAL;
    end else begin
      // partial products by quarters of the gain, summed over two stages
      for (int q = 0; q < 4; q++) begin
        partial[q] <= ppb * $signed({1'b0, ADJ_GAIN[q*GAIN_QUARTER_W+:GAIN_QUARTER_W]});
      end
      for (int h = 0; h < 2; h++) begin
        partial_half[h] <= ((PPB_W + GAIN_HALF_W + 1)'(partial[2*h+1]) <<< GAIN_QUARTER_W)
            + (PPB_W + GAIN_HALF_W + 1)'(partial[2*h]);
      end
      product <= (PRODUCT_W'(partial_half[1]) <<< GAIN_HALF_W) + PRODUCT_W'(partial_half[0]);
      delta   <= DELTA_W'(product >>> 32);
      if (!busy && reg_write && !reg_error && (32'(offset) == P_INC_NS)) begin
        inc_staged <= {reg_req.wdata[7:0], inc[FRAC_W-1:0]};
      end else if (!busy && reg_write && !reg_error && (32'(offset) == P_INC_FRAC)) begin
        inc_staged <= {inc[INC_W-1:FRAC_W], reg_req.wdata};
      end else if (busy && inc_from_ppb) begin
        inc_staged <= inc_ppb;
      end
    end
  end

  // event record and step announcement
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_time <= '0;
      event_count <= '0;
      epoch <= '0;
      step_pending <= 1'b0;
      event_pending <= 1'b0;
      step <= '0;
    end else begin
      event_pending <= load;
      step_pending <= load && (apply_kind != APPLY_INC);
      step.valid <= step_pending;
      if (step_pending) begin
        epoch <= epoch + 1'b1;
        step.epoch <= epoch + 1'b1;
      end

      // the accumulator holds the event word in the cycle after the load
      if (event_pending) begin
        event_count <= event_count + 1'b1;
        event_time  <= '{sec: acc.sec, ns: acc.ns};
      end
    end
  end

  // the time-line epoch is the low part of the step epoch, which advances in the cycle in which tl
  // first shows the new time line
  assign tl_epoch = epoch[TL_EPOCH_W-1:0];

  // pps in: the capture takes the pin time of the word during which the
  // first synchronizer stage saw pps_in high, so the two synchronizer
  // cycles are taken back out of the delay line
  stg_sync #(
      .WIDTH (1),
      .STAGES(PPS_SYNC_STAGES)
  ) u_pps_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (pps_in),
      .q    (pps_sync)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pps_sync_prev <= 1'b0;
      pps_time <= '0;
      pps_count <= '0;
    end else begin
      pps_sync_prev <= pps_sync;
      if (pps_sync && !pps_sync_prev) begin
        pps_time  <= '{sec: pin_line[PIN_DEPTH-1].sec, ns: pin_line[PIN_DEPTH-1].ns};
        pps_count <= pps_count + 1'b1;
      end
    end
  end

  // pps out, high while the pin time is in the first 100 ms of a second
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pps_out <= 1'b0;
    end else begin
      pps_out <= pps_enable && (pin_line[LAUNCH_LATENCY-2].ns < PPS_WIDTH_NS);
    end
  end

`ifndef SYNTHESIS
  // values of the cycles before, for the assertions
  logic           [TL_EPOCH_W-1:0] tl_epoch_before;
  logic           [TL_EPOCH_W-1:0] pin_epoch_before;
  stg_step_mark_t                  step_mark_before;
  stg_step_mark_t                  mark_staged_before;
  stg_time_t                       target_word_before [2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tl_epoch_before <= '0;
      pin_epoch_before <= '0;
      step_mark_before <= '0;
      mark_staged_before <= '0;
      target_word_before[0] <= '0;
      target_word_before[1] <= '0;
    end else begin
      tl_epoch_before <= tl_epoch;
      pin_epoch_before <= pin.epoch;
      step_mark_before <= step_mark;
      mark_staged_before <= mark_staged;
      target_word_before[0] <= target_word;
      target_word_before[1] <= target_word_before[0];
    end
  end

  // disable iff reads the reset as data, which the linter reports as a mixed use
  /* verilator lint_off SYNCASYNCNET */
  tl_next_is_next_tl :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> (tl == $past(tl_next)))
  else $error("stg_ptc: tl does not follow tl_next");

  lead_sum_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
    inc_lead_ns_up == INC_LEAD_NS_W'(inc_lead[ACC_W:FRAC_W]) + 1'b1)
  else $error("stg_ptc: lead increment plus one does not match the lead increment");

  load_decided_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
    load == (busy && (32'(apply_count) == LOAD_CYCLE)))
  else $error("stg_ptc: load word decided a cycle ahead does not match the update engine");

  load_kind_decided_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
    load_time == (load && (apply_kind != APPLY_INC)) && load_inc == (load && (apply_kind == APPLY_INC)))
  else $error("stg_ptc: load kind decided a cycle ahead does not match the update engine");

  increment_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
    inc_frac_now == (load_inc ? inc_staged[FRAC_W-1:0] : inc[FRAC_W-1:0]))
  else $error("stg_ptc: increment registered ahead does not match the increment in force");

  load_sum_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
    load_time |-> frac_time == {1'b0, target.frac} + {1'b0, inc[FRAC_W-1:0]})
  else $error("stg_ptc: fraction sum of a set or step registered ahead does not match the target");

  fraction_sum_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
    acc_frac_sum == {1'b0, acc.frac} + {1'b0, inc[FRAC_W-1:0]})
  else $error("stg_ptc: fraction sum kept ahead does not match the accumulator");

  ns_below_second :
  assert property (@(posedge clk) disable iff (!rst_n) acc.ns < NS_PER_SEC)
  else $error("stg_ptc: nanoseconds %0d not normalized", acc.ns);

  word_is_rounded_up :
  assert property (@(posedge clk) disable iff (!rst_n) (acc.frac == '0) ? (acc_word == stg_time_t
'{sec: acc.sec, ns: acc.ns}
  ) : (acc.ns == NS_PER_SEC - 1) ? (acc_word == stg_time_t
'{sec: acc.sec + 1'b1, ns: '0}
  ) : (acc_word == stg_time_t
'{sec: acc.sec, ns: acc.ns + 1'b1}
  ))
  else $error("stg_ptc: word time is not the exact time rounded up");

  seconds_plus_one :
  assert property (@(posedge clk) disable iff (!rst_n) acc_sec_plus_one == acc.sec + 1'b1)
  else $error("stg_ptc: precomputed seconds out of step");

  new_time_with_epoch :
  assert property (@(posedge clk) disable iff (!rst_n) step.valid |-> tl == target_word_before[1])
  else $error("stg_ptc: new epoch without the loaded time");

  epoch_advances_by_one :
  assert property (@(posedge clk) disable iff (!rst_n)
    tl_epoch == tl_epoch_before + TL_EPOCH_W'(step.valid))
  else $error("stg_ptc: time-line epoch moved without a set or step");

  mark_moved_before_next_load :
  assert property (@(posedge clk) disable iff (!rst_n)
    load_time |-> !step_pending && !step.valid && (first_line == '0))
  else $error("stg_ptc: set or step loaded while the previous step mark is on its way");

  mark_with_pin_epoch :
  assert property (@(posedge clk) disable iff (!rst_n)
    (pin.epoch != pin_epoch_before) |->
        (step_mark == mark_staged_before) && (step_mark.new_time == pin.word_time))
  else $error("stg_ptc: step mark does not travel with the pin epoch");

  mark_only_with_pin_epoch :
  assert property (@(posedge clk) disable iff (!rst_n)
    (step_mark != step_mark_before) |-> (pin.epoch != pin_epoch_before))
  else $error("stg_ptc: step mark changed without a new pin epoch");

  step_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) step.valid |=> !step.valid)
  else $error("stg_ptc: step longer than one cycle");

  response_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) reg_rsp.valid |=> !reg_rsp.valid)
  else $error("stg_ptc: response longer than one cycle");

  response_idle_zero :
  assert property (@(posedge clk) disable iff (!rst_n) !reg_rsp.valid |-> (reg_rsp == '0))
  else $error("stg_ptc: response not zero while idle");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
