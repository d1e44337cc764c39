module stg_strm_regs
  import stg_pkg::*;
  import stg_regmap_pkg::*;
  import stg_strm_pkg::*;
#(
    parameter stg_pkg::stg_cfg_t CFG = stg_pkg::STG_CFG_FULL,
    parameter type req_t = stg_pkg::stg_reg_req_t,
    parameter type rsp_t = stg_pkg::stg_reg_rsp_t,
    parameter int unsigned TT_JOB_DEPTH = 6,
    parameter int unsigned BE_JOB_DEPTH = BE_SLOT_JOBS * CFG.be_slots,
    localparam int unsigned STREAM_IDX_W = $clog2(CFG.streams),
    localparam int unsigned TMPL_IDX_W = $clog2(CFG.templates),
    localparam int unsigned LIST_ADDR_W = TMPL_IDX_W + 1 + LIST_IDX_W
) (
    input  logic      clk,
    input  logic      rst_n,
    input  req_t      reg_req,
    output rsp_t      reg_rsp,
    input  stg_time_t tl,

    // commit
    input  stg_commit_t                             strm_commit,
    output logic                                    strm_commit_done,
    input  logic                                    strm_pending,
    input  logic        [CFG.ports-1:0]             tt_req_valid,
    input  stg_tt_req_t [CFG.ports-1:0]             tt_req,
    input  logic                                    pre_change_busy,
    input  logic                                    tmpl_take_valid,
    input  logic        [   TMPL_W-1:0]             tmpl_take_index,
    input  logic                                    tmpl_take_copy,
    input  logic        [CFG.ports-1:0]             tmpl_release_valid,
    input  logic        [CFG.ports-1:0][TMPL_W-1:0] tmpl_release_index,
    input  logic        [CFG.ports-1:0]             tmpl_release_copy,
    input  stg_next_t   [CFG.ports-1:0]             stage_next,
    input  stg_next_t   [CFG.ports-1:0]             lane_next,
    input  stg_next_t   [CFG.ports-1:0]             strm_next,
    input  stg_next_t   [CFG.ports-1:0]             cal_next,
    output logic        [CFG.ports-1:0]             tt_below_change,

    // version bits and marks
    output logic      [  CFG.streams-1:0] stream_version,
    output logic      [  CFG.streams-1:0] stream_mark,
    output logic      [CFG.templates-1:0] tmpl_version,
    output logic      [CFG.templates-1:0] tmpl_mark,
    output logic      [CFG.templates-1:0] tmpl_busy,
    output logic                          commit_active,
    output stg_time_t                     commit_time,
    output stg_time_t                     commit_lead,

    // descriptor memory
    output logic                        desc_host_valid,
    output logic                        desc_host_write,
    output logic       [STREAM_IDX_W:0] desc_host_addr,
    output strm_desc_t                  desc_host_wdata,
    input  logic                        desc_host_grant,
    input  strm_desc_t                  desc_host_rdata,

    // modifier definition memory
    output logic                            moddef_host_valid,
    output logic                            moddef_host_write,
    output logic             [TMPL_IDX_W:0] moddef_host_addr,
    output strm_moddef_row_t                moddef_host_wdata,
    input  logic                            moddef_host_grant,
    input  strm_moddef_row_t                moddef_host_rdata,

    // list banks
    output logic                   list_host_valid,
    output logic                   list_host_write,
    output logic [  MOD_IDX_W-1:0] list_host_bank,
    output logic [LIST_ADDR_W-1:0] list_host_addr,
    output logic [           31:0] list_host_wdata,
    input  logic                   list_host_grant,
    input  logic [           31:0] list_host_rdata
);

  localparam int unsigned DESC_LSB = $clog2(DESC_STRIDE);
  localparam int unsigned MODDEF_LSB = $clog2(MODDEF_STRIDE);
  localparam int unsigned MODDEF_SLOT_LSB = $clog2(MODDEF_SLOT_STRIDE);
  localparam int unsigned LIST_LSB = $clog2(LIST_STRIDE);
  localparam int unsigned LIST_SLOT_LSB = $clog2(LIST_SLOT_STRIDE);
  localparam int unsigned CTRL_OFFSET_W = $clog2(WIN_STRM_CTRL_SIZE);
  localparam int unsigned MARK_COUNT_W = 16;

  // A lane holds at most five jobs between taking one and releasing its template.
  localparam int unsigned LANE_JOBS = 5;
  localparam int unsigned JOBS_MAX = CFG.ports * (TT_JOB_DEPTH + BE_JOB_DEPTH + LANE_JOBS);
  localparam int unsigned JOB_COUNT_W = $clog2(JOBS_MAX + 1);
  localparam int unsigned SOURCES = NEXT_SOURCES;
  localparam int unsigned BUSY_WORDS = (CFG.templates + 31) / 32;
  localparam int unsigned BUSY_WORD_W = (BUSY_WORDS > 1) ? $clog2(BUSY_WORDS) : 1;

  typedef enum logic [2:0] {
    H_IDLE,
    H_READ,
    H_DATA,
    H_WRITE,
    H_REPLY
  } host_state_e;

  typedef enum logic [1:0] {
    T_DESC,
    T_MODDEF,
    T_LIST
  } target_e;

  // decode
  logic [   REG_ADDR_W-1:0] addr;
  logic                     in_ctrl;
  logic                     in_desc;
  logic                     in_moddef;
  logic                     in_list;
  logic [     STREAM_W-1:0] desc_stream;
  logic [  DESC_WORD_W-1:0] desc_word;
  logic [       TMPL_W-1:0] moddef_tmpl;
  logic [    MOD_IDX_W-1:0] moddef_slot;
  logic [MODDEF_WORD_W-1:0] moddef_word;
  logic [       TMPL_W-1:0] list_tmpl;
  logic [    MOD_IDX_W-1:0] list_slot;
  logic [   LIST_IDX_W-1:0] list_index;
  logic [CTRL_OFFSET_W-1:0] ctrl_offset;
  logic [  BUSY_WORD_W-1:0] busy_word;
  logic                     locked;

  assign addr = reg_req.addr;
  assign in_ctrl = (addr & ~(WIN_STRM_CTRL_SIZE - 1'b1)) == WIN_STRM_CTRL_BASE;
  assign in_desc = (addr & ~(WIN_DESC_SIZE - 1'b1)) == WIN_DESC_BASE;
  assign in_moddef = (addr & ~(WIN_MODDEF_SIZE - 1'b1)) == WIN_MODDEF_BASE;
  assign in_list = (addr & ~(WIN_LIST_SIZE - 1'b1)) == WIN_LIST_BASE;
  assign desc_stream = addr[DESC_LSB+:STREAM_W];
  assign desc_word = addr[2+:DESC_WORD_W];
  assign moddef_tmpl = addr[MODDEF_LSB+:TMPL_W];
  assign moddef_slot = addr[MODDEF_SLOT_LSB+:MOD_IDX_W];
  assign moddef_word = addr[2+:MODDEF_WORD_W];
  assign list_tmpl = addr[LIST_LSB+:TMPL_W];
  assign list_slot = addr[LIST_SLOT_LSB+:MOD_IDX_W];
  assign list_index = addr[2+:LIST_IDX_W];
  assign ctrl_offset = addr[CTRL_OFFSET_W-1:0];
  assign busy_word = BUSY_WORD_W'(ctrl_offset[CTRL_OFFSET_W-1:2]);
  assign locked = strm_pending || commit_active;

  // Templates whose writes are refused, marked ones while the commit is pending and those with
  // jobs on their retired copy. Reads of the busy words and the write checks both use this
  // vector in the cycle of the request, so a bit read as clear never refuses a later write.
  logic [CFG.templates-1:0] tmpl_retired_busy;
  logic [BUSY_WORDS*32-1:0] busy_bits;
  logic [   BUSY_WORDS-1:0] busy_any;

  assign tmpl_busy = tmpl_retired_busy | ({CFG.templates{locked}} & tmpl_mark);

  always_comb begin
    busy_bits = '0;
    busy_bits[CFG.templates-1:0] = tmpl_busy;
    for (int k = 0; k < BUSY_WORDS; k++) begin
      busy_any[k] = busy_bits[32*k+:32] != '0;
    end
  end

  // field values that a write refuses
  logic desc_value_refused;
  logic moddef_value_refused;

  assign desc_value_refused   = !desc_value_ok(desc_word, reg_req.wdata[INJ_W-1:0]);
  assign moddef_value_refused = !moddef_value_ok(moddef_word, reg_req.wdata[2:0]);

  // host access state
  host_state_e                          host_state;
  target_e                              target;
  logic                                 host_write;
  logic             [             31:0] host_wdata;
  logic             [  DESC_WORD_W-1:0] host_desc_word;
  logic             [    MOD_IDX_W-1:0] host_slot;
  logic             [MODDEF_WORD_W-1:0] host_moddef_word;
  logic             [   LIST_IDX_W-1:0] host_list_index;
  logic             [   STREAM_IDX_W:0] host_desc_addr;
  logic             [     TMPL_IDX_W:0] host_tmpl_addr;
  logic                                 rsp_error;
  logic             [             31:0] rsp_rdata;
  strm_desc_t                           desc_row;
  strm_moddef_row_t                     moddef_row;

  // marks
  logic             [ MARK_COUNT_W-1:0] stream_mark_count;
  logic             [ MARK_COUNT_W-1:0] tmpl_mark_count;
  logic                                 mark_stream_set;
  logic                                 mark_tmpl_set;
  logic                                 mark_clear;
  logic             [ STREAM_IDX_W-1:0] mark_stream_index;
  logic             [   TMPL_IDX_W-1:0] mark_tmpl_index;

  // commit
  logic                                 compares_known;
  logic                                 commit_ready;
  logic                                 commit_finish;
  logic             [    CFG.ports-1:0] port_past;
  logic                                 change_quiet;

  // request decode, done in the cycle of the request
  logic                                 ctrl_error;
  logic             [             31:0] ctrl_rdata;

  always_comb begin
    ctrl_error = 1'b0;
    ctrl_rdata = '0;
    mark_stream_set = 1'b0;
    mark_tmpl_set = 1'b0;
    mark_clear = 1'b0;
    mark_stream_index = reg_req.wdata[STREAM_IDX_W-1:0];
    mark_tmpl_index = reg_req.wdata[TMPL_IDX_W-1:0];
    case (32'(ctrl_offset))
      M_MARK_STREAM: begin
        if (reg_req.write) begin
          ctrl_error = locked || (32'(reg_req.wdata[STREAM_W-1:0]) >= CFG.streams);
          mark_stream_set = !ctrl_error;
        end
      end
      M_MARK_TEMPLATE: begin
        if (reg_req.write) begin
          ctrl_error = locked || (32'(reg_req.wdata[TMPL_W-1:0]) >= CFG.templates);
          mark_tmpl_set = !ctrl_error;
        end
      end
      M_MARK_CLEAR: begin
        if (reg_req.write) begin
          ctrl_error = locked;
          mark_clear = !ctrl_error;
        end
      end
      M_MARK_COUNT: begin
        ctrl_error = reg_req.write;
        ctrl_rdata = {tmpl_mark_count, stream_mark_count};
      end
      M_TMPL_BUSY_ANY: begin
        ctrl_error = reg_req.write;
        ctrl_rdata = 32'(busy_any);
      end
      default: begin
        ctrl_error = 1'b1;
        if ((32'(ctrl_offset) >= M_TMPL_BUSY) && (32'(ctrl_offset) < M_TMPL_BUSY + 4 * BUSY_WORDS))
        begin
          ctrl_error = reg_req.write;
          ctrl_rdata = busy_bits[32*busy_word+:32];
        end
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_state <= H_IDLE;
      target <= T_DESC;
      host_write <= 1'b0;
      host_wdata <= '0;
      host_desc_word <= '0;
      host_slot <= '0;
      host_moddef_word <= '0;
      host_list_index <= '0;
      host_desc_addr <= '0;
      host_tmpl_addr <= '0;
      rsp_error <= 1'b0;
      rsp_rdata <= '0;
    end else begin
      case (host_state)
        H_IDLE: begin
          if (reg_req.valid) begin
            host_write <= reg_req.write;
            host_wdata <= reg_req.wdata;
            host_desc_word <= desc_word;
            host_slot <= in_list ? list_slot : moddef_slot;
            host_moddef_word <= moddef_word;
            host_list_index <= list_index;
            host_desc_addr <= {
              desc_stream[STREAM_IDX_W-1:0], !stream_version[desc_stream[STREAM_IDX_W-1:0]]
            };
            rsp_error <= 1'b0;
            rsp_rdata <= '0;
            if (in_ctrl) begin
              rsp_error  <= ctrl_error;
              rsp_rdata  <= ctrl_rdata;
              host_state <= H_REPLY;
            end else if (in_desc) begin
              target <= T_DESC;
              if (32'(desc_stream) >= CFG.streams || !desc_word_mapped(
                      desc_word
                  ) || (reg_req.write && ((locked && stream_mark[desc_stream[STREAM_IDX_W-1:0]]) ||
                                          desc_value_refused))) begin
                rsp_error  <= 1'b1;
                host_state <= H_REPLY;
              end else begin
                host_state <= H_READ;
              end
            end else if (in_moddef) begin
              target <= T_MODDEF;
              host_tmpl_addr <= {
                moddef_tmpl[TMPL_IDX_W-1:0], !tmpl_version[moddef_tmpl[TMPL_IDX_W-1:0]]
              };
              if (32'(moddef_tmpl) >= CFG.templates || (reg_req.write && (moddef_value_refused ||
                  tmpl_busy[moddef_tmpl[TMPL_IDX_W-1:0]]))) begin
                rsp_error  <= 1'b1;
                host_state <= H_REPLY;
              end else begin
                host_state <= H_READ;
              end
            end else if (in_list) begin
              target <= T_LIST;
              host_tmpl_addr <= {
                list_tmpl[TMPL_IDX_W-1:0], !tmpl_version[list_tmpl[TMPL_IDX_W-1:0]]
              };
              if (32'(list_tmpl) >= CFG.templates || (reg_req.write &&
                  tmpl_busy[list_tmpl[TMPL_IDX_W-1:0]])) begin
                rsp_error  <= 1'b1;
                host_state <= H_REPLY;
              end else begin
                host_state <= reg_req.write ? H_WRITE : H_READ;
              end
            end
          end
        end

        H_READ: begin
          if ((target == T_DESC && desc_host_grant) || (target == T_MODDEF && moddef_host_grant) ||
              (target == T_LIST && list_host_grant)) begin
            host_state <= H_DATA;
          end
        end

        H_DATA: begin
          case (target)
            T_DESC: rsp_rdata <= desc_read_word(desc_host_rdata, host_desc_word);
            T_MODDEF: rsp_rdata <= moddef_read_word(moddef_host_rdata[host_slot], host_moddef_word);
            default: rsp_rdata <= list_host_rdata;
          endcase
          host_state <= host_write ? H_WRITE : H_REPLY;
        end

        H_WRITE: begin
          if ((target == T_DESC && desc_host_grant) || (target == T_MODDEF && moddef_host_grant) ||
              (target == T_LIST && list_host_grant)) begin
            rsp_rdata  <= '0;
            host_state <= H_REPLY;
          end
        end

        default: begin
          host_state <= H_IDLE;
        end
      endcase
    end
  end

  // modified rows for writes, taken from the row just read
  always_ff @(posedge clk) begin
    if (host_state == H_DATA) begin
      desc_row <= desc_write_word(desc_host_rdata, host_desc_word, host_wdata);
      moddef_row <= moddef_host_rdata;
      moddef_row[host_slot] <= moddef_write_word(
          moddef_host_rdata[host_slot], host_moddef_word, host_wdata
      );
    end
  end

  // memory requests
  assign desc_host_valid = (target == T_DESC) && (host_state == H_READ || host_state == H_WRITE);
  assign desc_host_write = (host_state == H_WRITE);
  assign desc_host_addr = host_desc_addr;
  assign desc_host_wdata = desc_row;
  assign moddef_host_valid = (target == T_MODDEF) &&
                             (host_state == H_READ || host_state == H_WRITE);
  assign moddef_host_write = (host_state == H_WRITE);
  assign moddef_host_addr = host_tmpl_addr;
  assign moddef_host_wdata = moddef_row;
  assign list_host_valid = (target == T_LIST) && (host_state == H_READ || host_state == H_WRITE);
  assign list_host_write = (host_state == H_WRITE);
  assign list_host_bank = host_slot;
  assign list_host_addr = {host_tmpl_addr, host_list_index};
  assign list_host_wdata = host_wdata;

  always_comb begin
    reg_rsp = '0;
    if (host_state == H_REPLY) begin
      reg_rsp.valid = 1'b1;
      reg_rsp.error = rsp_error;
      reg_rsp.rdata = rsp_rdata;
    end
  end

  // the calendar is the last guard band source
  localparam int unsigned CAL_SOURCE = SOURCES - 1;

  // commit readiness, with the wide compares split over two cycles
  logic             [CFG.ports-1:0]              head_valid_q;
  strm_time_split_t [CFG.ports-1:0]              head_split;
  stg_next_t        [CFG.ports-1:0][SOURCES-1:0] tt_bound;
  logic             [CFG.ports-1:0][SOURCES-1:0] bound_valid_q;
  strm_time_split_t [CFG.ports-1:0][SOURCES-1:0] bound_split;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_q <= '0;
      head_split   <= '0;
    end else begin
      for (int p = 0; p < CFG.ports; p++) begin
        head_valid_q[p] <= tt_req_valid[p];
        head_split[p]   <= time_split(tt_req[p].sched, commit_time);
      end
    end
  end

  // A port with an empty request queue is past the change time when its calendar's next request,
  // a lower bound while the queue is empty, is at or after it, or the calendar is idle.
  always_comb begin
    for (int p = 0; p < CFG.ports; p++) begin
      port_past[p] = head_valid_q[p] ? time_reached(head_split[p]) :
          !bound_valid_q[p][CAL_SOURCE] || time_reached(bound_split[p][CAL_SOURCE]);
    end
  end

  // The time and head checks are taken from up to two cycles before. Time only grows and
  // the heads come in order, so a condition seen then still holds, and a request taken since
  // then stood at a head that the checks still show.
  logic             [CFG.ports-1:0] port_past_q;
  strm_time_split_t                 change_split;
  logic                             change_reached_q;
  logic                             pre_change_busy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_past_q <= '0;
      change_split <= '0;
      change_reached_q <= 1'b0;
      pre_change_busy_q <= 1'b1;
    end else begin
      port_past_q <= port_past;
      change_split <= time_split(tl, commit_time);
      change_reached_q <= time_reached(change_split);
      pre_change_busy_q <= pre_change_busy;
    end
  end

  assign change_quiet = commit_active && compares_known && change_reached_q && (&port_past_q) &&
                        !pre_change_busy_q && !(|tt_below_change);

  // Time-triggered frames below the change time that have not started, per port. The first
  // present source, in guard band order, is a lower bound of the next frame to start, so the
  // flag clears for good once every such frame has started or been flushed, until a step. A
  // replaying port whose next header is missing shows time 0 and sets the flag again until the
  // header arrives, which delays the commit and breaks nothing.
  logic [CFG.ports-1:0][SOURCES-1:0] bound_first;
  logic [CFG.ports-1:0][SOURCES-1:0] bound_below_each;
  logic [CFG.ports-1:0]              bound_below;

  always_comb begin
    for (int p = 0; p < CFG.ports; p++) begin
      tt_bound[p] = {cal_next[p], strm_next[p], lane_next[p], stage_next[p]};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bound_valid_q <= '0;
      bound_split   <= '0;
    end else begin
      for (int p = 0; p < CFG.ports; p++) begin
        for (int i = 0; i < SOURCES; i++) begin
          bound_valid_q[p][i] <= tt_bound[p][i].valid;
          bound_split[p][i]   <= time_split(tt_bound[p][i].sched, commit_time);
        end
      end
    end
  end

  always_comb begin
    for (int p = 0; p < CFG.ports; p++) begin
      bound_first[p] = next_first(bound_valid_q[p]);
      for (int i = 0; i < SOURCES; i++) begin
        bound_below_each[p][i] = !time_reached(bound_split[p][i]);
      end
      bound_below[p] = (bound_first[p] & bound_below_each[p]) != '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tt_below_change <= '0;
    end else begin
      tt_below_change <= bound_below;
    end
  end

  // Once the checks hold, only a background request granted before the time reached the change
  // time can still choose a copy that the commit replaces. It reads the template version by the
  // cycle of the check and is taken by the cycle of the flip, so the flip leaves its choice alone
  // and the retired busy flag counts its take.
  assign commit_ready = change_quiet && !commit_finish;

  // The flip follows a cycle after the check, away from the wide compares. Requests decided
  // in that cycle are after the change time, so they already use the new copies.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_finish <= 1'b0;
    end else begin
      commit_finish <= commit_ready;
    end
  end

  // marks, version bits and generation
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_version <= '0;
      stream_mark <= '0;
      tmpl_version <= '0;
      tmpl_mark <= '0;
      stream_mark_count <= '0;
      tmpl_mark_count <= '0;
      commit_active <= 1'b0;
      commit_time <= '0;
      strm_commit_done <= 1'b0;
    end else begin
      strm_commit_done <= 1'b0;

      if (reg_req.valid && in_ctrl && host_state == H_IDLE) begin
        if (mark_stream_set && !stream_mark[mark_stream_index]) begin
          stream_mark[mark_stream_index] <= 1'b1;
          stream_mark_count <= stream_mark_count + 1'b1;
        end
        if (mark_tmpl_set && !tmpl_mark[mark_tmpl_index]) begin
          tmpl_mark[mark_tmpl_index] <= 1'b1;
          tmpl_mark_count <= tmpl_mark_count + 1'b1;
        end
        if (mark_clear) begin
          stream_mark <= '0;
          tmpl_mark <= '0;
          stream_mark_count <= '0;
          tmpl_mark_count <= '0;
        end
      end

      if (strm_commit.valid && !commit_active) begin
        commit_active <= 1'b1;
        commit_time   <= strm_commit.change;
      end else if (commit_finish) begin
        commit_active <= 1'b0;
        stream_version <= stream_version ^ stream_mark;
        tmpl_version <= tmpl_version ^ tmpl_mark;
        stream_mark <= '0;
        tmpl_mark <= '0;
        stream_mark_count <= '0;
        tmpl_mark_count <= '0;
        strm_commit_done <= 1'b1;
      end
    end
  end

  // the compares see a new change time from the third cycle after the request
  logic [1:0] commit_age;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_age <= '0;
    end else if (strm_commit.valid && !commit_active) begin
      commit_age <= '0;
    end else if (commit_age != 2'd2) begin
      commit_age <= commit_age + 1'b1;
    end
  end

  assign compares_known = (commit_age == 2'd2);

  // The change time less the lookahead is formed from the request itself, so the request stage
  // has it in the first cycle of the commit.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_lead <= '0;
    end else if (strm_commit.valid && !commit_active) begin
      commit_lead <= time_sub_ns(strm_commit.change, NS_W'(CFG.lookahead_ns));
    end
  end

  // Jobs per template copy, from the take to the lane release. Each counter compares its own
  // template and copy with the take and the releases, so no decoded vector of every copy is built.
  logic [CFG.templates-1:0][         1:0][JOB_COUNT_W-1:0] job_count;
  logic [    CFG.ports-1:0][TMPL_IDX_W:0]                  release_key;
  logic [     TMPL_IDX_W:0]                                take_key;

  assign take_key = {tmpl_take_index[TMPL_IDX_W-1:0], tmpl_take_copy};

  for (genvar p = 0; p < CFG.ports; p++) begin : g_release_key
    assign release_key[p] = {tmpl_release_index[p][TMPL_IDX_W-1:0], tmpl_release_copy[p]};
  end

  // releases of one template copy in this cycle
  function automatic logic [2:0] releases_of(logic [TMPL_IDX_W:0] key);
    logic [2:0] count;
    count = '0;
    for (int p = 0; p < CFG.ports; p++) begin
      count = count + 3'(tmpl_release_valid[p] && (release_key[p] == key));
    end
    return count;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_count <= '0;
    end else begin
      for (int t = 0; t < CFG.templates; t++) begin
        for (int c = 0; c < 2; c++) begin
          job_count[t][c] <= job_count[t][c] +
                             JOB_COUNT_W'(tmpl_take_valid && (take_key == {TMPL_IDX_W'(t), 1'(c)})) -
                             JOB_COUNT_W'(releases_of({TMPL_IDX_W'(t), 1'(c)}));
        end
      end
    end
  end

  // Templates with jobs on the copy that the host writes. The flag is formed from the version
  // of the next cycle and counts a take of this cycle, because the last take of a copy that the
  // flip retires can come in the cycle of the flip, while a host write can reach that copy in the
  // cycle after it.
  logic [CFG.templates-1:0] retired_copy;

  always_comb begin
    for (int t = 0; t < CFG.templates; t++) begin
      retired_copy[t] = !(tmpl_version[t] ^ (commit_finish && tmpl_mark[t]));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tmpl_retired_busy <= '0;
    end else begin
      for (int t = 0; t < CFG.templates; t++) begin
        tmpl_retired_busy[t] <= (job_count[t][retired_copy[t]] != '0) ||
                                (tmpl_take_valid && (take_key == {TMPL_IDX_W'(t), retired_copy[t]}));
      end
    end
  end

`ifndef SYNTHESIS
  logic [TMPL_IDX_W-1:0] take_tmpl;

  assign take_tmpl = tmpl_take_index[TMPL_IDX_W-1:0];

  job_count_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    tmpl_take_valid |-> 32'(job_count[take_tmpl][tmpl_take_copy]) + 1 <=
                        JOBS_MAX + 32'(releases_of(
      take_key
  )))
  else $error("stg_strm_regs: template %0d copy %0d job count overflow", take_tmpl, tmpl_take_copy);

  for (genvar p = 0; p < CFG.ports; p++) begin : g_release_check
    logic [TMPL_IDX_W-1:0] release_tmpl;

    assign release_tmpl = tmpl_release_index[p][TMPL_IDX_W-1:0];

    release_after_take :
    assert property (@(posedge clk) disable iff (!rst_n)
      tmpl_release_valid[p] |->
      32'(job_count[release_tmpl][tmpl_release_copy[p]]) +
      32'(tmpl_take_valid && (take_key == release_key[p])) >= 32'(releases_of(
        release_key[p]
    )))
    else
      $error(
          "stg_strm_regs: port %0d released template %0d copy %0d with no job",
          p,
          release_tmpl,
          tmpl_release_copy[p]
      );
  end

  logic [CFG.templates-1:0] retired_jobs;

  always_comb begin
    for (int t = 0; t < CFG.templates; t++) begin
      retired_jobs[t] = job_count[t][!tmpl_version[t]] != '0;
    end
  end

  retired_copy_not_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
    tmpl_take_valid |->
    (tmpl_take_copy == tmpl_version[take_tmpl]) || (commit_active && tmpl_mark[take_tmpl]))
  else $error("stg_strm_regs: template %0d taken on its administrative copy", take_tmpl);

  retired_busy_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
    !commit_active |-> (retired_jobs & ~tmpl_retired_busy) == '0)
  else $error("stg_strm_regs: job on a retired template copy not yet in its busy flag");

  // host writes reach only administrative copies that the pending commit leaves alone
  logic [STREAM_IDX_W-1:0] write_stream;
  logic [  TMPL_IDX_W-1:0] write_tmpl;

  assign write_stream = desc_host_addr[STREAM_IDX_W:1];
  assign write_tmpl   = moddef_host_valid ? moddef_host_addr[TMPL_IDX_W:1] :
                        list_host_addr[LIST_ADDR_W-1-:TMPL_IDX_W];

  descriptor_write_to_admin :
  assert property (@(posedge clk) disable iff (!rst_n)
    desc_host_valid && desc_host_write |->
    (desc_host_addr[0] != stream_version[write_stream]) &&
    !(commit_active && stream_mark[write_stream]))
  else $error("stg_strm_regs: descriptor write to stream %0d copy in use", write_stream);

  template_write_to_admin :
  assert property (@(posedge clk) disable iff (!rst_n)
    (moddef_host_valid && moddef_host_write) || (list_host_valid && list_host_write) |->
    !tmpl_busy[write_tmpl] && !(commit_active && tmpl_mark[write_tmpl]))
  else $error("stg_strm_regs: template %0d written while busy", write_tmpl);

  commit_while_active :
  assert property (@(posedge clk) disable iff (!rst_n) strm_commit.valid |-> !commit_active)
  else $error("stg_strm_regs: commit received while one is active");

  one_request_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n)
    reg_req.valid && (in_ctrl || in_desc || in_moddef || in_list) |-> host_state == H_IDLE)
  else $error("stg_strm_regs: request while busy");

  response_is_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) reg_rsp.valid |=> !reg_rsp.valid)
  else $error("stg_strm_regs: response longer than one cycle");
`endif

endmodule
