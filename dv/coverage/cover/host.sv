module stg_host_cover (
  input logic clk_host,
  input logic rst_host_n,
  input logic rst_n,
  input logic s_axi_awvalid,
  input logic s_axi_awready,
  input logic s_axi_wvalid,
  input logic s_axi_wready,
  input logic s_axi_bvalid,
  input logic s_axi_bready,
  input logic s_axi_arvalid,
  input logic s_axi_arready,
  input logic s_axi_rvalid,
  input logic s_axi_rready
);

  logic aw_take;
  logic w_take;
  logic b_take;
  logic ar_take;
  logic r_take;
  int   writes_open;
  int   reads_open;

  assign aw_take = s_axi_awvalid && s_axi_awready;
  assign w_take = s_axi_wvalid && s_axi_wready;
  assign b_take = s_axi_bvalid && s_axi_bready;
  assign ar_take = s_axi_arvalid && s_axi_arready;
  assign r_take = s_axi_rvalid && s_axi_rready;

  // accesses accepted and not yet answered, counted from the address handshakes
  always_ff @(posedge clk_host or negedge rst_host_n) begin
    if (!rst_host_n) begin
      writes_open <= 0;
      reads_open <= 0;
    end else begin
      writes_open <= writes_open + int'(aw_take) - int'(b_take);
      reads_open <= reads_open + int'(ar_take) - int'(r_take);
    end
  end

  host_address_before_data :
  cover property (@(posedge clk_host) disable iff (!rst_host_n) aw_take && !s_axi_wvalid);

  host_data_before_address :
  cover property (@(posedge clk_host) disable iff (!rst_host_n) w_take && !s_axi_awvalid);

  host_eight_outstanding :
  cover property (@(posedge clk_host) disable iff (!rst_host_n) writes_open + reads_open >= 8);

  host_write_response_held :
  cover property (@(posedge clk_host) disable iff (!rst_host_n) s_axi_bvalid && !s_axi_bready);

  host_read_response_held :
  cover property (@(posedge clk_host) disable iff (!rst_host_n) s_axi_rvalid && !s_axi_rready);

  // the core reset is sampled in the host domain, which is enough to see it overlap an access
  host_core_reset_with_access :
  cover property (@(posedge clk_host) disable iff (!rst_host_n) !rst_n && (writes_open + reads_open > 0));

  host_host_reset_with_access :
  cover property (@(posedge clk_host) (writes_open + reads_open > 0) ##1 !rst_host_n);

endmodule

module stg_host_core_cover #(
  parameter stg_pkg::stg_cfg_t CFG = stg_pkg::STG_CFG_FULL
) (
  input logic                                 clk,
  input logic                                 rst_n,
  input logic                                 strm_commit_write,
  input logic                                 strm_refuse,
  input logic [2:0]                           strm_reason,
  input logic [CFG.ports-1:0]                 cal_commit_write,
  input logic [CFG.ports-1:0]                 cal_refuse,
  input logic [CFG.ports-1:0][2:0]            cal_reason,
  input stg_pkg::stg_commit_t [CFG.ports-1:0] cal_commit,
  input stg_pkg::stg_commit_t                 strm_commit,
  input logic [CFG.ports-1:0]                 cal_commit_done,
  input logic                                 strm_commit_done,
  input logic                                 ts_event,
  input logic                                 step_done,
  input logic                                 local_write,
  input logic [11:0]                          offset,
  input logic [stg_pkg::REG_DATA_W-1:0]       req_wdata
);
  import stg_regmap_pkg::*;

  logic [11:0] irq_events;
  logic [11:0] irq_clears;

  logic [CFG.ports-1:0] cal_refused_time;
  logic [CFG.ports-1:0] cal_refused_busy;
  logic [CFG.ports-1:0] cal_refused_param;
  logic [CFG.ports-1:0] cal_same_as_stream;
  logic [CFG.ports-1:0] stream_same_as_cal;
  stg_pkg::stg_time_t   last_strm_change;
  logic                 strm_seen;
  stg_pkg::stg_time_t   last_cal_change[CFG.ports];
  logic [CFG.ports-1:0] cal_seen;

  always_comb begin
    for (int p = 0; p < CFG.ports; p++) begin
      cal_refused_time[p] = cal_commit_write[p] && cal_refuse[p] && (cal_reason[p] == CR_TIME);
      cal_refused_busy[p] = cal_commit_write[p] && cal_refuse[p] && (cal_reason[p] == CR_BUSY);
      cal_refused_param[p] = cal_commit_write[p] && cal_refuse[p] && (cal_reason[p] == CR_PARAM);
      cal_same_as_stream[p] = cal_commit[p].valid && strm_seen && (cal_commit[p].change == last_strm_change);
      stream_same_as_cal[p] = strm_commit.valid && cal_seen[p] && (strm_commit.change == last_cal_change[p]);
    end
  end

  // interrupt sources in the bit order of G_IRQ_STATUS
  always_comb begin
    irq_events = '0;
    for (int p = 0; p < CFG.ports; p++) begin
      irq_events[IRQ_CAL_DONE+p] = cal_commit_done[p];
      irq_events[IRQ_CAL_REFUSED+p] = cal_commit_write[p] && cal_refuse[p];
    end
    irq_events[IRQ_STRM_DONE] = strm_commit_done;
    irq_events[IRQ_STRM_REFUSED] = strm_commit_write && strm_refuse;
    irq_events[IRQ_TS] = ts_event;
    irq_events[IRQ_STEP_DONE] = step_done;
    irq_clears = (local_write && offset == 12'(G_IRQ_STATUS)) ? req_wdata[11:0] : '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      strm_seen <= 1'b0;
      cal_seen <= '0;
    end else begin
      if (strm_commit.valid) begin
        strm_seen <= 1'b1;
        last_strm_change <= strm_commit.change;
      end
      for (int p = 0; p < CFG.ports; p++) begin
        if (cal_commit[p].valid) begin
          cal_seen[p] <= 1'b1;
          last_cal_change[p] <= cal_commit[p].change;
        end
      end
    end
  end

  commit_stream_refused_time :
  cover property (@(posedge clk) disable iff (!rst_n)
    strm_commit_write && strm_refuse && (strm_reason == CR_TIME));

  commit_stream_refused_busy :
  cover property (@(posedge clk) disable iff (!rst_n)
    strm_commit_write && strm_refuse && (strm_reason == CR_BUSY));

  commit_calendar_refused_time :
  cover property (@(posedge clk) disable iff (!rst_n) |cal_refused_time);

  commit_calendar_refused_busy :
  cover property (@(posedge clk) disable iff (!rst_n) |cal_refused_busy);

  commit_calendar_refused_param :
  cover property (@(posedge clk) disable iff (!rst_n) |cal_refused_param);

  commit_calendar_and_stream_same_time :
  cover property (@(posedge clk) disable iff (!rst_n) |{cal_same_as_stream, stream_same_as_cal});

  host_interrupt_event_and_clear :
  cover property (@(posedge clk) disable iff (!rst_n) |(irq_events & irq_clears));

endmodule

bind stg_host stg_host_cover u_cover (
  .clk_host(clk_host),
  .rst_host_n(rst_host_n),
  .rst_n(rst_n),
  .s_axi_awvalid(s_axi_awvalid),
  .s_axi_awready(s_axi_awready),
  .s_axi_wvalid(s_axi_wvalid),
  .s_axi_wready(s_axi_wready),
  .s_axi_bvalid(s_axi_bvalid),
  .s_axi_bready(s_axi_bready),
  .s_axi_arvalid(s_axi_arvalid),
  .s_axi_arready(s_axi_arready),
  .s_axi_rvalid(s_axi_rvalid),
  .s_axi_rready(s_axi_rready)
);

bind stg_host_core stg_host_core_cover #(
  .CFG(CFG)
) u_cover (
  .clk(clk),
  .rst_n(rst_n),
  .strm_commit_write(strm_commit_write),
  .strm_refuse(strm_refuse),
  .strm_reason(strm_reason),
  .cal_commit_write(cal_commit_write),
  .cal_refuse(cal_refuse),
  .cal_reason(cal_reason),
  .cal_commit(cal_commit),
  .strm_commit(strm_commit),
  .cal_commit_done(cal_commit_done),
  .strm_commit_done(strm_commit_done),
  .ts_event(ts_event),
  .step_done(step_done),
  .local_write(local_write),
  .offset(offset),
  .req_wdata(req_wdata)
);
