module stg_hdr
  import stg_pkg::*;
  import stg_lane_pkg::*;
#(
    parameter stg_pkg::stg_cfg_t CFG = stg_pkg::STG_CFG_FULL,
    parameter type req_t = stg_pkg::stg_reg_req_t,
    parameter type rsp_t = stg_pkg::stg_reg_rsp_t
) (
    input logic clk,
    input logic rst_n,

    input  req_t                          reg_req,
    output rsp_t                          reg_rsp,
    input  logic      [CFG.templates-1:0] tmpl_version,
    input  logic      [CFG.templates-1:0] tmpl_busy,
    input  stg_step_t                     step,

    input  logic     [CFG.ports-1:0] tt_job_valid,
    input  stg_job_t [CFG.ports-1:0] tt_job,
    output logic     [CFG.ports-1:0] tt_job_ready,
    input  logic     [CFG.ports-1:0] be_job_valid,
    input  stg_job_t [CFG.ports-1:0] be_job,
    output logic     [CFG.ports-1:0] be_job_ready,

    output stg_next_t [CFG.ports-1:0]             lane_next,
    output logic      [CFG.ports-1:0]             tmpl_release_valid,
    output logic      [CFG.ports-1:0][TMPL_W-1:0] tmpl_release_index,
    output logic      [CFG.ports-1:0]             tmpl_release_copy,

    output logic       [CFG.ports-1:0]             alloc_valid,
    output stg_alloc_t [CFG.ports-1:0]             alloc,
    input  logic       [CFG.ports-1:0]             alloc_ready,
    input  logic       [CFG.ports-1:0][LINE_W-1:0] alloc_start,

    // capture replay copy
    output logic [CFG.ports-1:0]                  rp_taken,
    input  logic [CFG.ports-1:0]                  rp_line_valid,
    input  logic [CFG.ports-1:0][LINE_DATA_W-1:0] rp_line_data,
    input  logic [CFG.ports-1:0]                  rp_line_last,
    output logic [CFG.ports-1:0]                  rp_line_ready,

    input logic [CFG.ports-1:0] tt_done,
    input logic [CFG.ports-1:0] be_done,

    output logic          [CFG.ports-1:0]                  lane_valid,
    output logic          [CFG.ports-1:0]                  lane_first,
    output logic          [CFG.ports-1:0]                  lane_last,
    output logic          [CFG.ports-1:0][     LINE_W-1:0] lane_index,
    output logic          [CFG.ports-1:0][LINE_DATA_W-1:0] lane_data,
    output logic          [CFG.ports-1:0][ LINE_BYTES-1:0] lane_head,
    output logic          [CFG.ports-1:0][ LINE_BYTES-1:0] lane_keep,
    output logic          [CFG.ports-1:0][ LINE_WORDS-1:0] lane_ipv4_words,
    output logic          [CFG.ports-1:0][ LINE_WORDS-1:0] lane_udp_words,
    output logic          [CFG.ports-1:0][ LINE_WORDS-1:0] lane_pseudo_words,
    output logic          [CFG.ports-1:0]                  lane_hold_ipv4,
    output logic          [CFG.ports-1:0]                  lane_hold_udp,
    output stg_rec_t      [CFG.ports-1:0]                  lane_rec,
    output stg_pay_mode_e [CFG.ports-1:0]                  lane_pay_mode,
    output logic          [CFG.ports-1:0][     PRBS_W-1:0] lane_prbs,
    output logic          [CFG.ports-1:0][           31:0] lane_pay_word,
    output logic          [CFG.ports-1:0][            3:0] lane_ipv4_pos,
    output logic          [CFG.ports-1:0][            3:0] lane_udp_pos,

    // old time-triggered work and discarded jobs
    output logic           [CFG.ports-1:0] lane_old_tt,
    output logic           [CFG.ports-1:0] lane_flush_valid,
    output stg_flush_evt_t [CFG.ports-1:0] lane_flush,
    input  logic           [CFG.ports-1:0] lane_flush_ready,

    // background flush
    input  logic [CFG.ports-1:0] be_purge,
    output logic [CFG.ports-1:0] be_idle
);

  import stg_regmap_pkg::*;

  localparam int unsigned BANKS = 16;
  localparam int unsigned BANK_W = 32;
  localparam int unsigned ROW_W = BANKS * BANK_W;
  localparam int unsigned TIDX_W = (CFG.templates > 1) ? $clog2(CFG.templates) : 1;
  localparam int unsigned ROW_ADDR_W = TIDX_W + 2;
  localparam int unsigned LAYOUT_ADDR_W = TIDX_W + 1;
  localparam int unsigned BANK_DEPTH = CFG.templates * 4;
  localparam int unsigned LAYOUT_DEPTH = CFG.templates * 2;
  localparam int unsigned LAYOUT_W = $bits(stg_layout_t);
  localparam int unsigned PORT_IDX_W = (CFG.ports > 1) ? $clog2(CFG.ports) : 1;
  localparam int unsigned HOST_WAIT_MAX = 8;
  localparam int unsigned TMPL_SHIFT = $clog2(TMPL_STRIDE);
  localparam int unsigned LAYOUT_SHIFT = $clog2(LAYOUT_STRIDE);

  typedef enum logic [1:0] {
    H_IDLE,
    H_CHECK,
    H_SLOT,
    H_DATA
  } host_state_e;

  typedef enum logic [2:0] {
    K_TMPL_READ,
    K_TMPL_WRITE,
    K_LAYOUT_READ,
    K_LAYOUT_FETCH,
    K_LAYOUT_WRITE
  } host_kind_e;

  typedef enum logic [1:0] {
    R_LAYOUT,
    R_FLAGS,
    R_MOD_POS
  } layout_reg_e;

  // lane fetch requests
  logic           [              CFG.ports-1:0]                 lane_req;
  logic           [              CFG.ports-1:0][ROW_ADDR_W-1:0] lane_row;
  logic           [              CFG.ports-1:0]                 lane_layout;
  logic           [              CFG.ports-1:0]                 lane_grant;
  logic           [              CFG.ports-1:0]                 lane_rvalid;
  logic           [             PORT_IDX_W-1:0]                 rr_next;
  logic           [             PORT_IDX_W-1:0]                 grant_index;
  logic                                                         grant_any;

  // host access
  host_state_e                                                  host_state;
  host_kind_e                                                   host_kind;
  layout_reg_e                                                  host_reg;
  logic           [                        2:0]                 host_mod;
  logic           [                 TIDX_W-1:0]                 host_tmpl;
  logic                                                         host_copy;
  logic                                                         host_busy;
  logic           [                        4:0]                 host_word;
  logic           [             REG_DATA_W-1:0]                 host_wdata;
  stg_layout_t                                                  host_row;
  logic           [$clog2(HOST_WAIT_MAX+1)-1:0]                 host_wait;
  logic                                                         host_turn;
  rsp_t                                                         rsp_q;

  // request decode
  logic                                                         req_tmpl;
  logic                                                         req_layout;
  logic           [             REG_ADDR_W-1:0]                 tmpl_offset;
  logic           [             REG_ADDR_W-1:0]                 layout_offset;
  logic           [             REG_ADDR_W-1:0]                 req_index;
  logic                                                         req_error;
  layout_reg_e                                                  req_reg;
  stg_layout_t                                                  layout_written;

  // memories
  logic           [                  BANKS-1:0]                 bank_en;
  logic                                                         bank_we;
  logic           [             ROW_ADDR_W-1:0]                 bank_addr;
  logic           [                  ROW_W-1:0]                 bank_rdata;
  logic                                                         layout_en;
  logic                                                         layout_we;
  logic           [          LAYOUT_ADDR_W-1:0]                 layout_addr;
  stg_layout_t                                                  layout_rdata;

  // lanes
  stg_hdr_line_t  [              CFG.ports-1:0]                 line;
  stg_hdr_frame_t [              CFG.ports-1:0]                 frame;

  // step epoch
  logic           [                EPOCH_W-1:0]                 epoch_cur;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_cur <= '0;
    end else if (step.valid) begin
      epoch_cur <= step.epoch;
    end
  end

  for (genvar p = 0; p < CFG.ports; p++) begin : g_lane
    stg_hdr_lane #(
        .CFG  (CFG),
        .ROW_W(ROW_W)
    ) u_lane (
        .clk               (clk),
        .rst_n             (rst_n),
        .tt_job_valid      (tt_job_valid[p]),
        .tt_job            (tt_job[p]),
        .tt_job_ready      (tt_job_ready[p]),
        .be_job_valid      (be_job_valid[p]),
        .be_job            (be_job[p]),
        .be_job_ready      (be_job_ready[p]),
        .lane_next         (lane_next[p]),
        .tmpl_release_valid(tmpl_release_valid[p]),
        .tmpl_release_index(tmpl_release_index[p]),
        .tmpl_release_copy (tmpl_release_copy[p]),
        .alloc_valid       (alloc_valid[p]),
        .alloc             (alloc[p]),
        .alloc_ready       (alloc_ready[p]),
        .alloc_start       (alloc_start[p]),
        .mem_req           (lane_req[p]),
        .mem_row           (lane_row[p]),
        .mem_layout        (lane_layout[p]),
        .mem_grant         (lane_grant[p]),
        .mem_rvalid        (lane_rvalid[p]),
        .mem_rdata         (bank_rdata),
        .mem_layout_rdata  (layout_rdata),
        .rp_taken          (rp_taken[p]),
        .rp_line_valid     (rp_line_valid[p]),
        .rp_line_data      (rp_line_data[p]),
        .rp_line_last      (rp_line_last[p]),
        .rp_line_ready     (rp_line_ready[p]),
        .tt_done           (tt_done[p]),
        .be_done           (be_done[p]),
        .line_valid        (lane_valid[p]),
        .line              (line[p]),
        .frame             (frame[p]),
        .epoch_cur         (epoch_cur),
        .step_valid        (step.valid),
        .old_tt            (lane_old_tt[p]),
        .be_purge          (be_purge[p]),
        .be_idle           (be_idle[p]),
        .flush_valid       (lane_flush_valid[p]),
        .flush             (lane_flush[p]),
        .flush_ready       (lane_flush_ready[p])
    );

    assign lane_first[p] = line[p].first;
    assign lane_last[p] = line[p].last;
    assign lane_index[p] = line[p].index;
    assign lane_data[p] = line[p].data;
    assign lane_head[p] = line[p].head;
    assign lane_keep[p] = line[p].keep;
    assign lane_ipv4_words[p] = line[p].ipv4_words;
    assign lane_udp_words[p] = line[p].udp_words;
    assign lane_pseudo_words[p] = line[p].pseudo_words;
    assign lane_hold_ipv4[p] = line[p].hold_ipv4;
    assign lane_hold_udp[p] = line[p].hold_udp;
    assign lane_rec[p] = frame[p].rec;
    assign lane_pay_mode[p] = frame[p].pay.mode;
    assign lane_prbs[p] = frame[p].pay.prbs;
    assign lane_pay_word[p] = frame[p].pay.word;
    assign lane_ipv4_pos[p] = frame[p].csum.ipv4_pos;
    assign lane_udp_pos[p] = frame[p].csum.udp_pos;
  end

  // lanes round robin, host after HOST_WAIT_MAX cycles of lane traffic
  assign host_turn = (host_state == H_SLOT)
                     && ((lane_req == '0) || (32'(host_wait) == HOST_WAIT_MAX));

  always_comb begin
    grant_any   = 1'b0;
    grant_index = '0;
    lane_grant  = '0;
    for (int n = CFG.ports - 1; n >= 0; n--) begin
      logic [PORT_IDX_W-1:0] candidate;
      candidate = PORT_IDX_W'((32'(rr_next) + 32'(n)) % CFG.ports);
      if (lane_req[candidate]) begin
        grant_any   = !host_turn;
        grant_index = candidate;
      end
    end
    if (grant_any) begin
      lane_grant[grant_index] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rr_next <= '0;
      lane_rvalid <= '0;
      host_wait <= '0;
    end else begin
      lane_rvalid <= lane_grant;
      if (grant_any) begin
        rr_next <= (32'(grant_index) == CFG.ports - 1) ? '0 : grant_index + 1'b1;
      end
      if ((host_state != H_SLOT) || host_turn) begin
        host_wait <= '0;
      end else if (32'(host_wait) != HOST_WAIT_MAX) begin
        host_wait <= host_wait + 1'b1;
      end
    end
  end

  // memory ports
  always_comb begin
    bank_en = '0;
    bank_we = 1'b0;
    bank_addr = lane_row[grant_index];
    layout_en = grant_any && lane_layout[grant_index];
    layout_we = 1'b0;
    layout_addr = lane_row[grant_index][ROW_ADDR_W-1:1];
    if (grant_any) begin
      bank_en = '1;
    end
    if (host_turn) begin
      bank_addr   = {host_tmpl, host_copy, host_word[4]};
      layout_addr = {host_tmpl, host_copy};
      if ((host_kind == K_TMPL_READ) || (host_kind == K_TMPL_WRITE)) begin
        bank_en[host_word[3:0]] = 1'b1;
        bank_we = (host_kind == K_TMPL_WRITE);
      end else begin
        layout_en = 1'b1;
        layout_we = (host_kind == K_LAYOUT_WRITE);
      end
    end
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    stg_ram_sp #(
        .WIDTH(BANK_W),
        .DEPTH(BANK_DEPTH)
    ) u_bank (
        .clk  (clk),
        .en   (bank_en[b]),
        .we   (bank_we),
        .addr (bank_addr),
        .wdata(host_wdata),
        .rdata(bank_rdata[b*BANK_W+:BANK_W])
    );
  end

  stg_ram_sp #(
      .WIDTH(LAYOUT_W),
      .DEPTH(LAYOUT_DEPTH)
  ) u_layout (
      .clk  (clk),
      .en   (layout_en),
      .we   (layout_we),
      .addr (layout_addr),
      .wdata(host_row),
      .rdata(layout_rdata)
  );

  // host request decode
  assign req_tmpl = (reg_req.addr >= WIN_TMPL_BASE) && (reg_req.addr < WIN_TMPL_BASE + WIN_TMPL_SIZE);
  assign req_layout = (reg_req.addr >= WIN_LAYOUT_BASE)
                      && (reg_req.addr < WIN_LAYOUT_BASE + WIN_LAYOUT_SIZE);
  assign tmpl_offset = reg_req.addr - WIN_TMPL_BASE;
  assign layout_offset = reg_req.addr - WIN_LAYOUT_BASE;
  assign req_index = req_tmpl ? (tmpl_offset >> TMPL_SHIFT) : (layout_offset >> LAYOUT_SHIFT);

  always_comb begin
    logic [LAYOUT_SHIFT-1:0] reg_offset;
    reg_offset = layout_offset[LAYOUT_SHIFT-1:0];
    req_reg = R_LAYOUT;
    req_error = 32'(req_index) >= CFG.templates;
    if (req_layout) begin
      if (32'(reg_offset) == L_LAYOUT) begin
        req_reg = R_LAYOUT;
        if (reg_req.write) begin
          req_error |= (reg_req.wdata[7:0] > 8'(HDR_BYTES_MAX));
          for (int f = 1; f < 4; f++) begin
            req_error |= reg_req.wdata[8*f+7] || reg_req.wdata[8*f];
          end
        end
      end else if (32'(reg_offset) == L_FLAGS) begin
        req_reg = R_FLAGS;
      end else if ((32'(reg_offset) >= L_MOD_POS) && (32'(reg_offset) < L_MOD_POS + 4 * MODS)) begin
        req_reg = R_MOD_POS;
      end else begin
        req_error = 1'b1;
      end
    end
  end

  // host access sequence. A layout write reads the row first because the memory has no write mask.
  always_comb begin
    layout_written = layout_rdata;
    case (host_reg)
      R_LAYOUT: begin
        layout_written.hdr_len  = host_wdata[7:0];
        layout_written.ipv4_off = host_wdata[15:8];
        layout_written.udp_off  = host_wdata[23:16];
        layout_written.sig_off  = host_wdata[31:24];
      end
      R_FLAGS: layout_written.flags = host_wdata[3:0];
      default: begin
        layout_written.mod_pos[host_mod].en = host_wdata[L_MOD_POS_EN];
        layout_written.mod_pos[host_mod].width_m1 = host_wdata[9:8];
        layout_written.mod_pos[host_mod].offset = host_wdata[HDR_OFF_W-1:0];
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_state <= H_IDLE;
      host_kind <= K_TMPL_READ;
      rsp_q <= '0;
    end else begin
      rsp_q <= '0;
      case (host_state)
        H_IDLE: begin
          if (reg_req.valid && (req_tmpl || req_layout)) begin
            if (req_error) begin
              rsp_q.valid <= 1'b1;
              rsp_q.error <= 1'b1;
            end else begin
              host_state <= reg_req.write ? H_CHECK : H_SLOT;
              if (req_tmpl) begin
                host_kind <= reg_req.write ? K_TMPL_WRITE : K_TMPL_READ;
              end else begin
                host_kind <= reg_req.write ? K_LAYOUT_FETCH : K_LAYOUT_READ;
              end
            end
          end
        end
        // A write tests its template's busy flag a cycle after the decode, from a register, to
        // keep the template select out of the decode path.
        H_CHECK: begin
          if (host_busy) begin
            host_state  <= H_IDLE;
            rsp_q.valid <= 1'b1;
            rsp_q.error <= 1'b1;
          end else begin
            host_state <= H_SLOT;
          end
        end
        H_SLOT: begin
          if (host_turn) begin
            if (host_kind == K_TMPL_WRITE || host_kind == K_LAYOUT_WRITE) begin
              host_state  <= H_IDLE;
              rsp_q.valid <= 1'b1;
            end else begin
              host_state <= H_DATA;
            end
          end
        end
        default: begin
          if (host_kind == K_LAYOUT_FETCH) begin
            host_state <= H_SLOT;
            host_kind  <= K_LAYOUT_WRITE;
          end else begin
            host_state  <= H_IDLE;
            rsp_q.valid <= 1'b1;
            if (host_kind == K_TMPL_READ) begin
              rsp_q.rdata <= bank_rdata[host_word[3:0]*BANK_W+:BANK_W];
            end else begin
              case (host_reg)
                R_LAYOUT:
                rsp_q.rdata <= {
                  layout_rdata.sig_off,
                  layout_rdata.udp_off,
                  layout_rdata.ipv4_off,
                  layout_rdata.hdr_len
                };
                R_FLAGS: rsp_q.rdata <= {28'h0, layout_rdata.flags};
                default: begin
                  rsp_q.rdata[L_MOD_POS_EN] <= layout_rdata.mod_pos[host_mod].en;
                  rsp_q.rdata[9:8] <= layout_rdata.mod_pos[host_mod].width_m1;
                  rsp_q.rdata[HDR_OFF_W-1:0] <= layout_rdata.mod_pos[host_mod].offset;
                end
              endcase
            end
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if ((host_state == H_IDLE) && reg_req.valid) begin
      host_tmpl  <= TIDX_W'(req_index);
      host_copy  <= !tmpl_version[TIDX_W'(req_index)];
      host_busy  <= tmpl_busy[TIDX_W'(req_index)];
      host_word  <= tmpl_offset[6:2];
      host_reg   <= req_reg;
      host_mod   <= 3'(layout_offset[LAYOUT_SHIFT-1:2] - 4'(L_MOD_POS / 4));
      host_wdata <= reg_req.wdata;
    end
    if ((host_state == H_DATA) && (host_kind == K_LAYOUT_FETCH)) begin
      host_row <= layout_written;
    end
  end

  assign reg_rsp = rsp_q;

  // verilog_format: off
`ifndef SYNTHESIS
  one_access_a_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
    $onehot0(lane_grant) && !(grant_any && host_turn))
  else $error("stg_hdr: two template memory accesses in one cycle");

  grant_has_request :
  assert property (@(posedge clk) disable iff (!rst_n)
    (lane_grant & ~lane_req) == '0)
  else $error("stg_hdr: lane granted without a request");

  host_answered :
  assert property (@(posedge clk) disable iff (!rst_n)
    $rose(host_state != H_IDLE) |-> ##[1:REG_TIMEOUT] rsp_q.valid)
  else $error("stg_hdr: host access not answered in time");

  retired_copy_not_written :
  assert property (@(posedge clk) disable iff (!rst_n)
    host_turn && (host_kind == K_TMPL_WRITE || host_kind == K_LAYOUT_WRITE) |-> !host_busy)
  else $error("stg_hdr: write to template %0d while it is busy", host_tmpl);

  response_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
    rsp_q.valid |=> !rsp_q.valid)
  else $error("stg_hdr: response longer than one cycle");

  response_idle_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    !rsp_q.valid |-> rsp_q == '0)
  else $error("stg_hdr: response bus not zero while idle");
`endif
// verilog_format: on

endmodule
