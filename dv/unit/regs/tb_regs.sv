module tb_regs;
  import klt_pkg::*;
  import tb_regs_owner_pkg::*;

  import "DPI-C" function int hdr_value(
    input string name,
    input int a,
    input int b
  );

`ifdef TB_REDUCED
  localparam klt_cfg_t Cfg = KltCfgReduced;
`else
  localparam klt_cfg_t Cfg = KltCfgFull;
`endif
  localparam int unsigned NumPorts = Cfg.NumPorts;
  localparam int unsigned NumRules = Cfg.NumRules;
  localparam int unsigned NumProfiles = Cfg.NumProfiles;
  localparam int unsigned NumStreams = Cfg.NumStreams;
  localparam logic [1:0] Okay = 2'b00;
  localparam logic [1:0] SlvErr = 2'b10;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  klt_axil_req_t axil_req;
  klt_axil_rsp_t axil_rsp;
  klt_tb_out_t tb_out;
  klt_tb_status_t tb_status;
  klt_tb_cfg_t tb_cfg;
  logic apply_pending;
  logic apply_now;
  klt_port_cfg_t [NumPorts-1:0] port_cfg;
  klt_table_cfg_t table_cfg;
  logic flow_wr_valid;
  logic flow_wr_ready;
  klt_cfg_wr_t flow_wr;
  logic flow_rd_valid;
  logic flow_rd_ready;
  klt_cfg_addr_t flow_rd_addr;
  logic flow_rvalid;
  logic [31:0] flow_rdata;
  logic flow_hold = 1'b0;
  logic trk_wr_valid;
  logic trk_wr_ready;
  klt_cfg_wr_t trk_wr;
  logic trk_rd_valid;
  logic trk_rd_ready;
  klt_cfg_addr_t trk_rd_addr;
  logic trk_rvalid;
  logic [31:0] trk_rdata;
  logic trk_hold = 1'b0;
  klt_export_cfg_t export_cfg;
  logic init_done;
  klt_fe_cnt_t [NumPorts-1:0] fe_cnt;
  klt_fe_cnt_t [PortGroups-1:0][1:0] wide_cnt;
  klt_deal_cnt_t [PortGroups-1:0] deal_cnt;
  logic [PortGroups-1:0] group_mode_req;
  logic [PortGroups-1:0] group_mode;
  klt_parser_cnt_t [NumPorts-1:0] parser_cnt;
  klt_merger_cnt_t merger_cnt;
  klt_feed_cnt_t [MaxChannels-1:0] feed_cnt;
  klt_order_cnt_t order_cnt;
  klt_hist_cnt_t hist_cnt;
  klt_tracker_cnt_t tracker_cnt;
  klt_export_cnt_t export_cnt;
  klt_ring_status_t [2:0] ring_status;
  logic [2:0] ring_error;
  logic dma_idle;
  logic [MaxStreams-1:0][NumPctFmt-1:0] alarm_set;
  logic live_req_valid;
  logic [StreamW-1:0] live_req_stream;
  logic live_rsp_valid;
  klt_stats_t live_rsp;
  logic host_marker_valid;
  logic [StreamW-1:0] host_marker_stream;
  logic [PctIdxW-1:0] host_marker_pct;
  logic host_conv_valid;
  klt_conv_val_t host_conv;
  logic res_rd_valid;
  logic [11:0] res_rd_addr;
  logic [ResTagW-1:0] res_rd_tag;
  logic res_rd_rvalid;
  logic [ResTagW-1:0] res_rd_rtag;
  logic [31:0] res_rd_data;
  logic rst_link_n = 1'b0;
  logic inline_req;
  klt_inline_set_t inline_set;
  logic inline_ack;
  klt_inline_status_t inline_status;
  klt_inline_sent_t inline_sent;
  klt_inline_sent_t sent_drive = '0;
  logic irq;

  always #1 clk = !clk;

  klt_regs #(
      .Cfg(Cfg)
  ) dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .axil_req_i          (axil_req),
      .axil_rsp_o          (axil_rsp),
      .tb_i                (tb_out),
      .tb_status_i         (tb_status),
      .tb_cfg_o            (tb_cfg),
      .apply_pending_o     (apply_pending),
      .apply_now_o         (apply_now),
      .port_cfg_o          (port_cfg),
      .table_cfg_o         (table_cfg),
      .export_cfg_o        (export_cfg),
      .flow_cfg_wr_valid_o (flow_wr_valid),
      .flow_cfg_wr_ready_i (flow_wr_ready),
      .flow_cfg_wr_o       (flow_wr),
      .flow_cfg_rd_valid_o (flow_rd_valid),
      .flow_cfg_rd_ready_i (flow_rd_ready),
      .flow_cfg_rd_addr_o  (flow_rd_addr),
      .flow_cfg_rd_rvalid_i(flow_rvalid),
      .flow_cfg_rd_rdata_i (flow_rdata),
      .trk_cfg_wr_valid_o  (trk_wr_valid),
      .trk_cfg_wr_ready_i  (trk_wr_ready),
      .trk_cfg_wr_o        (trk_wr),
      .trk_cfg_rd_valid_o  (trk_rd_valid),
      .trk_cfg_rd_ready_i  (trk_rd_ready),
      .trk_cfg_rd_addr_o   (trk_rd_addr),
      .trk_cfg_rd_rvalid_i (trk_rvalid),
      .trk_cfg_rd_rdata_i  (trk_rdata),
      .init_done_i         (init_done),
      .group_mode_req_o    (group_mode_req),
      .group_mode_i        (group_mode),
      .fe_cnt_i            (fe_cnt),
      .wide_cnt_i          (wide_cnt),
      .deal_cnt_i          (deal_cnt),
      .parser_cnt_i        (parser_cnt),
      .merger_cnt_i        (merger_cnt),
      .feed_cnt_i          (feed_cnt),
      .order_cnt_i         (order_cnt),
      .hist_cnt_i          (hist_cnt),
      .tracker_cnt_i       (tracker_cnt),
      .export_cnt_i        (export_cnt),
      .ring_status_i       (ring_status),
      .ring_error_i        (ring_error),
      .dma_idle_i          (dma_idle),
      .alarm_set_i         (alarm_set),
      .live_req_valid_o    (live_req_valid),
      .live_req_stream_o   (live_req_stream),
      .live_rsp_valid_i    (live_rsp_valid),
      .live_rsp_i          (live_rsp),
      .host_marker_valid_o (host_marker_valid),
      .host_marker_stream_o(host_marker_stream),
      .host_marker_pct_o   (host_marker_pct),
      .host_conv_valid_i   (host_conv_valid),
      .host_conv_i         (host_conv),
      .res_rd_valid_o      (res_rd_valid),
      .res_rd_addr_o       (res_rd_addr),
      .res_rd_tag_o        (res_rd_tag),
      .res_rd_rvalid_i     (res_rd_rvalid),
      .res_rd_rtag_i       (res_rd_rtag),
      .res_rd_data_i       (res_rd_data),
      .inline_req_o        (inline_req),
      .inline_set_o        (inline_set),
      .inline_ack_i        (inline_ack),
      .inline_status_i     (inline_status),
      .inline_sent_i       (inline_sent),
      .irq_o               (irq)
  );

  // stand-ins for the flow table and the tracker
  tb_regs_owner #(
      .Tracker(1'b0)
  ) flow_owner (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .hold_i         (flow_hold),
      .cfg_wr_valid_i (flow_wr_valid),
      .cfg_wr_ready_o (flow_wr_ready),
      .cfg_wr_i       (flow_wr),
      .cfg_rd_valid_i (flow_rd_valid),
      .cfg_rd_ready_o (flow_rd_ready),
      .cfg_rd_addr_i  (flow_rd_addr),
      .cfg_rd_rvalid_o(flow_rvalid),
      .cfg_rd_rdata_o (flow_rdata)
  );

  tb_regs_owner #(
      .Tracker(1'b1)
  ) trk_owner (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .hold_i         (trk_hold),
      .cfg_wr_valid_i (trk_wr_valid),
      .cfg_wr_ready_o (trk_wr_ready),
      .cfg_wr_i       (trk_wr),
      .cfg_rd_valid_i (trk_rd_valid),
      .cfg_rd_ready_o (trk_rd_ready),
      .cfg_rd_addr_i  (trk_rd_addr),
      .cfg_rd_rvalid_o(trk_rvalid),
      .cfg_rd_rdata_o (trk_rdata)
  );

  // link domain side of the inline host port, on its own reset
  tb_regs_link link (
      .clk_i       (clk),
      .rst_link_ni (rst_link_n),
      .host_req_i  (inline_req),
      .host_set_i  (inline_set),
      .host_ack_o  (inline_ack),
      .status_o    (inline_status),
      .sent_drive_i(sent_drive),
      .sent_o      (inline_sent)
  );

  // check bookkeeping
  int unsigned checks = 0;
  int unsigned errors = 0;
  longint unsigned cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // cycle of the last rising B response and of the last conversion request
  longint unsigned b_rise_cycle = 0;
  longint unsigned conv_pulse_cycle = 0;
  logic b_valid_was = 1'b0;

  always @(posedge clk) begin
    b_valid_was <= axil_rsp.b_valid;
    if (axil_rsp.b_valid && !b_valid_was) b_rise_cycle <= cycle;
    if (host_marker_valid) conv_pulse_cycle <= cycle;
  end

  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) begin
      errors++;
      $display("ERROR at cycle %0d: %s", cycle, message);
    end
  endfunction

  function automatic int unsigned hdr(string name, int a = 0, int b = 0);
    int value;
    value = hdr_value(name, a, b);
    if (value == -1) $fatal(1, "header has no %s", name);
    return int'(value);
  endfunction

  // bus master
  int unsigned max_delay = 2;

  // one process per direction drives the bus, so the channels stay independent
  typedef struct {
    logic [31:0] addr;
    logic [31:0] data;
    logic [3:0]  strb;
  } bus_op_t;

  bus_op_t wr_queue[$];
  bus_op_t rd_queue[$];
  logic [1:0] wr_resp[int unsigned];
  logic [1:0] rd_resp[int unsigned];
  logic [31:0] rd_data[int unsigned];
  int unsigned wr_issued = 0;
  int unsigned wr_done = 0;
  int unsigned rd_issued = 0;
  int unsigned rd_done = 0;
  event wr_kick;
  event rd_kick;

  initial begin : write_master
    bus_op_t op;
    int unsigned aw_delay;
    int unsigned w_delay;
    int unsigned b_delay;
    forever begin
      while (wr_queue.size() == 0) @(wr_kick);
      op = wr_queue.pop_front();
      aw_delay = $urandom_range(0, max_delay);
      w_delay = $urandom_range(0, max_delay);
      b_delay = $urandom_range(0, max_delay);
      fork
        begin
          repeat (aw_delay) @(negedge clk);
          axil_req.aw.addr  = op.addr;
          axil_req.aw.prot  = 3'($urandom);
          axil_req.aw_valid = 1'b1;
          while (!axil_rsp.aw_ready) @(negedge clk);
          @(negedge clk);
          axil_req.aw_valid = 1'b0;
        end
        begin
          repeat (w_delay) @(negedge clk);
          axil_req.w.data  = op.data;
          axil_req.w.strb  = op.strb;
          axil_req.w_valid = 1'b1;
          while (!axil_rsp.w_ready) @(negedge clk);
          @(negedge clk);
          axil_req.w_valid = 1'b0;
        end
      join
      repeat (b_delay) @(negedge clk);
      axil_req.b_ready = 1'b1;
      while (!axil_rsp.b_valid) @(negedge clk);
      wr_resp[wr_done+1] = axil_rsp.b_resp;
      @(negedge clk);
      axil_req.b_ready = 1'b0;
      wr_done++;
    end
  end

  initial begin : read_master
    bus_op_t op;
    int unsigned ar_delay;
    int unsigned r_delay;
    forever begin
      while (rd_queue.size() == 0) @(rd_kick);
      op = rd_queue.pop_front();
      ar_delay = $urandom_range(0, max_delay);
      r_delay = $urandom_range(0, max_delay);
      repeat (ar_delay) @(negedge clk);
      axil_req.ar.addr  = op.addr;
      axil_req.ar.prot  = 3'($urandom);
      axil_req.ar_valid = 1'b1;
      while (!axil_rsp.ar_ready) @(negedge clk);
      @(negedge clk);
      axil_req.ar_valid = 1'b0;
      repeat (r_delay) @(negedge clk);
      axil_req.r_ready = 1'b1;
      while (!axil_rsp.r_valid) @(negedge clk);
      rd_data[rd_done+1] = axil_rsp.r_data;
      rd_resp[rd_done+1] = axil_rsp.r_resp;
      @(negedge clk);
      axil_req.r_ready = 1'b0;
      rd_done++;
    end
  end

  task automatic axil_write(input logic [31:0] addr, input logic [31:0] data,
                            input logic [3:0] strb, output logic [1:0] resp);
    int unsigned ticket;
    wr_queue.push_back('{addr, data, strb});
    ticket = ++wr_issued;
    ->wr_kick;
    wait (wr_done >= ticket);
    resp = wr_resp[ticket];
  endtask

  task automatic axil_read(input logic [31:0] addr, output logic [31:0] data,
                           output logic [1:0] resp);
    int unsigned ticket;
    rd_queue.push_back('{addr, 32'd0, 4'd0});
    ticket = ++rd_issued;
    ->rd_kick;
    wait (rd_done >= ticket);
    data = rd_data[ticket];
    resp = rd_resp[ticket];
  endtask

  task automatic write_ok(input logic [31:0] addr, input logic [31:0] data);
    logic [1:0] resp;
    axil_write(addr, data, 4'hf, resp);
    check(resp == Okay, $sformatf("write 0x%04x answered %0d", addr, resp));
  endtask

  task automatic read_expect(input logic [31:0] addr, input logic [31:0] expected,
                             input string what);
    logic [31:0] data;
    logic [ 1:0] resp;
    axil_read(addr, data, resp);
    check(resp == Okay && data == expected, $sformatf(
          "%s at 0x%04x: read 0x%08x resp %0d, expected 0x%08x", what, addr, data, resp, expected));
  endtask

  // register model, written from the register description
  typedef enum int {
    KindRw,
    KindRo,
    KindW1c,
    KindCmd,
    KindCnt,
    KindSpecial
  } kind_e;

  typedef struct {
    int unsigned addr;
    logic [31:0] reset;
    logic [31:0] wmask;
    kind_e kind;
    int gate;
    bit sign16;
  } reg_t;

  reg_t regs[$];
  logic [31:0] model[int unsigned];
  logic [31:0] model_reset[int unsigned];
  int reg_index[int unsigned];

  // gate: -1 none, 0..7 port n enable blocks the write, 100+k ring k enable blocks it,
  // GateGroups: bit g is blocked by any enabled port of group g
  localparam int GateGroups = 200;

  function automatic void add(int unsigned addr, logic [31:0] reset, logic [31:0] wmask,
                              kind_e kind, int gate = -1, bit sign16 = 1'b0);
    reg_t entry;
    entry.addr   = addr;
    entry.reset  = reset;
    entry.wmask  = wmask;
    entry.kind   = kind;
    entry.gate   = gate;
    entry.sign16 = sign16;
    if (reg_index.exists(addr)) $fatal(1, "address 0x%04x listed twice", addr);
    reg_index[addr] = regs.size();
    regs.push_back(entry);
    model[addr] = reset;
  endfunction

  function automatic logic [31:0] rule_mask(int word);
    case (word)
      0: return 32'h00ff_ff0f;
      1: return 32'h3f3f_0fff;
      5: return 32'h003f_7373;
      6: return 32'h00bf_bfbf;
      default: return 32'hffff_ffff;
    endcase
  endfunction

  function automatic logic [31:0] profile_mask(int word);
    case (word)
      0: return 32'h00f3_07ff;
      1: return 32'hffff_07ff;
      2, 3: return 32'h1f1f_1f1f;
      4: return 32'h0000_1f1f;
      default: return 32'h8007_ffff;
    endcase
  endfunction

  function automatic void build_table();
    regs.delete();
    model.delete();
    reg_index.delete();
    add(hdr("ID"), hdr("ID_VALUE"), 0, KindRo);
    add(hdr("VERSION"), hdr("VERSION_VALUE"), 0, KindRo);
    add(hdr("CAPS"), hdr("CAPS_PORT_GROUPS") | hdr("CAPS_INLINE"
        ) | {4'd0, 4'(NumProfiles), 8'(NumStreams), 8'(NumRules), 8'(NumPorts)}, 0, KindRo);
    add(hdr("CTRL"), 0, 0, KindCmd);
    add(hdr("STATUS"), 0, 0, KindSpecial);
    add(hdr("IRQ_STATUS"), 0, 0, KindSpecial);
    add(hdr("IRQ_ENABLE"), 0, hdr("IRQ_ALL"), KindRw);
    add(hdr("SCRATCH"), 0, '1, KindRw);
    add(hdr("TB_INCR_LO"), hdr("TB_INCR_RESET_LO"), '1, KindRw);
    add(hdr("TB_INCR_HI"), hdr("TB_INCR_RESET_HI"), hdr("TB_INCR_HI_MASK"), KindRw);
    add(hdr("TB_INTERVAL_LO"), hdr("TB_INTERVAL_RESET_LO"), '1, KindRw);
    add(hdr("TB_INTERVAL_HI"), 0, hdr("TB_INTERVAL_HI_MASK"), KindRw);
    for (int word = 0; word < 3; word++) begin
      add(hdr("TB_STEP_OFFSET", word), 0, word == 2 ? hdr("TB_TIME_WORD2_MASK") : '1, KindRw, -1,
          word == 2);
      add(hdr("TB_STEP_AT", word), 0, word == 2 ? hdr("TB_TIME_WORD2_MASK") : '1, KindRw);
      add(hdr("TB_SLEW_AT", word), 0, word == 2 ? hdr("TB_TIME_WORD2_MASK") : '1, KindRw);
      add(hdr("TB_TIME", word), 0, 0, KindSpecial);
      add(hdr("TB_PPS_TIME", word), 0, 0, KindSpecial);
    end
    add(hdr("TB_SLEW_OFFSET"), 0, '1, KindRw);
    add(hdr("TB_SLEW_CYCLES"), 0, '1, KindRw);
    add(hdr("TB_ARM"), 0, 0, KindCmd);
    add(hdr("TB_STATUS"), {
        29'd0, tb_status.slew_active, tb_status.slew_pending, tb_status.step_pending}, 0, KindRo);
    add(hdr("TB_TAP"), 0, 0, KindSpecial);
    add(hdr("TB_PPS_COUNT"), tb_status.pps_count, 0, KindRo);
    add(hdr("TB_STEP_COUNT"), 32'(tb_out.step_cnt), 0, KindRo);
    add(hdr("TB_INTERVAL_NUM"), tb_status.interval, 0, KindRo);
    add(hdr("TB_BOUNDARIES_SKIPPED"), tb_status.boundaries_skipped, 0, KindRo);
    add(hdr("TB_INCR_CLAMPED"), tb_status.incr_clamped, 0, KindRo);
    add(hdr("FEED_AGE_LIMIT"), hdr("FEED_AGE_LIMIT_RESET"), hdr("AGE_LIMIT_MASK"), KindRw);
    add(hdr("ORDER_AGE_LIMIT"), hdr("ORDER_AGE_LIMIT_RESET"), hdr("AGE_LIMIT_MASK"), KindRw);
    add(hdr("ORDER_SALT"), 0, '1, KindRw);
    add(hdr("PCT_Q", 0), hdr("PCT_Q0_RESET"), hdr("PCT_Q_MASK"), KindRw);
    add(hdr("PCT_Q", 1), hdr("PCT_Q1_RESET"), hdr("PCT_Q_MASK"), KindRw);
    add(hdr("PCT_Q", 2), hdr("PCT_Q2_RESET"), hdr("PCT_Q_MASK"), KindRw);
    for (int stream = 0; stream < int'(NumStreams); stream++) begin
      for (int pct = 0; pct < 3; pct++) begin
        add(hdr("THRESH_CTRL", stream, pct), 0, 32'h83ff_03ff, KindRw);
        add(hdr("THRESH_MIN_COUNT", stream, pct), 0, '1, KindRw);
      end
    end
    for (int rule = 0; rule < int'(NumRules); rule++) begin
      for (int word = 0; word < 7; word++) add(hdr("RULE", rule, word), 0, rule_mask(word), KindRw);
    end
    for (int profile = 0; profile < int'(NumProfiles); profile++) begin
      for (int word = 0; word < 5; word++) begin
        add(hdr("PROFILE", profile, word), 0, profile_mask(word), KindRw);
      end
      for (int entry = 0; entry < 8; entry++) begin
        add(hdr("PROFILE", profile, hdr("PROFILE_TYPE_MAP", entry)), 0, profile_mask(8), KindRw);
      end
    end
    for (int port = 0; port < int'(NumPorts); port++) begin
      add(hdr("PORT_CTRL", port), 0, hdr("PORT_CTRL_ENABLE"), KindRw);
      add(hdr("PORT_MAX_LEN", port), hdr("PORT_MAX_LEN_RESET"), hdr("PORT_MAX_LEN_MASK"), KindRw);
      add(hdr("PORT_CORR_PS", port), 0, '1, KindRw, port);
    end
    add(hdr("PORT_GROUP_MODE"), 0, hdr("PORT_GROUP_MASK"), KindRw, GateGroups);
    add(hdr("PORT_GROUP_STATUS"), 32'(group_mode), 0, KindRo);
    add(hdr("INLINE_CTRL"), 0, 0, KindSpecial);
    add(hdr("INLINE_STATUS"), 0, 0, KindSpecial);
    for (int ring = 0; ring < 3; ring++) begin
      add(hdr("RING_BASE_LO", ring), 0, '1, KindRw, 100 + ring);
      add(hdr("RING_BASE_HI", ring), 0, '1, KindRw, 100 + ring);
      add(hdr("RING_SIZE_LOG2", ring), 0, hdr("RING_SIZE_LOG2_MASK"), KindRw, 100 + ring);
      add(hdr("RING_CTRL", ring), 0, hdr("RING_CTRL_ENABLE"), KindRw);
      add(hdr("RING_CONSUMER", ring), 0, '1, KindRw);
      add(hdr("RING_PRODUCER", ring), ring_status[ring].producer, 0, KindRo);
      add(hdr("RING_STATUS", ring), {
          26'd0, ring_status[ring].error_resp, 3'd0, ring_status[ring].stopped}, 0, KindRo);
    end
    add(hdr("EXPORT_KIND_EN"), hdr("EXPORT_KIND_EN_RESET"), 32'hff, KindRw, 100);
    add(hdr("EXPORT_OUTCOME_EN"), hdr("EXPORT_OUTCOME_EN_RESET"), 32'hffff, KindRw, 100);
    add(hdr("EXPORT_SNAP_TIMEOUT"), hdr("EXPORT_SNAP_TIMEOUT_RESET"), '1, KindRw, 101);
    add(hdr("LIVE_REQ"), 0, 0, KindSpecial);
    add(hdr("LIVE_STATUS"), 0, 0, KindRo);
    add(hdr("LIVE_COUNT"), 0, 0, KindRo);
    add(hdr("LIVE_NEG_COUNT"), 0, 0, KindRo);
    for (int word = 0; word < 2; word++) begin
      add(hdr("LIVE_MIN", word), 0, 0, KindRo);
      add(hdr("LIVE_MAX", word), 0, 0, KindRo);
      add(hdr("LIVE_SUM_LOG2", word), 0, 0, KindRo);
    end
    for (int word = 0; word < 3; word++) add(hdr("LIVE_SUM", word), 0, 0, KindRo);
    add(hdr("CONV_REQ"), 0, 0, KindSpecial);
    add(hdr("CONV_STATUS"), 0, 0, KindRo);
    add(hdr("CONV_VALUE_LO"), 0, 0, KindRo);
    add(hdr("CONV_VALUE_HI"), 0, 0, KindRo);
    add(hdr("CONV_FLAGS"), 0, 0, KindRo);
    add(hdr("RES_ADDR"), 0, 0, KindSpecial);
    add(hdr("RES_DATA"), 0, 0, KindSpecial);
    for (int pct = 0; pct < 3; pct++) begin
      for (int half = 0; 32 * half < int'(NumStreams); half++) begin
        add(hdr("ALARM_STATUS", pct, half), 0, 0, KindW1c);
      end
    end
    for (int port = 0; port < int'(NumPorts); port++) begin
      for (int item = 0; item < 9; item++)
      add(hdr("CNT", hdr("CNT_FE", port, item)), 0, 0, KindCnt);
      for (int item = 0; item < 15; item++) begin
        add(hdr("CNT", hdr("CNT_PARSER", port, item)), 0, 0, KindCnt);
      end
      add(hdr("CNT", hdr("CNT_PARSER", port, hdr("CNT_PARSER_DEALT"))), 0, 0, KindCnt);
    end
    for (int group = 0; group < int'(hdr("PORT_GROUPS")); group++) begin
      add(hdr("CNT", hdr("CNT_FE", hdr("PORT_GROUP_PORT", group), hdr("CNT_FE_DEAL_DROP"))), 0, 0,
          KindCnt);
    end
    add(hdr("CNT", hdr("CNT_MERGER_LATE")), 0, 0, KindCnt);
    add(hdr("CNT", hdr("CNT_MERGER_SKEW_EXCLUDED")), 0, 0, KindCnt);
    for (int channel = 0; channel < int'(Cfg.NumChannels); channel++) begin
      for (int item = 0; item < 13; item++) begin
        add(hdr("CNT", hdr("CNT_FEED", channel, item)), 0, 0, KindCnt);
      end
    end
    for (int item = 0; item < 11; item++) add(hdr("CNT", hdr("CNT_ORDER", item)), 0, 0, KindCnt);
    add(hdr("CNT", hdr("CNT_HIST_PROBES")), 0, 0, KindCnt);
    add(hdr("CNT", hdr("CNT_HIST_SNAP_TRUNCATED")), 0, 0, KindCnt);
    for (int stream = 0; stream < int'(NumStreams); stream++) begin
      add(hdr("CNT", hdr("CNT_HIST_DROP", stream)), 0, 0, KindCnt);
    end
    add(hdr("CNT", hdr("CNT_TRACKER_MISS")), 0, 0, KindCnt);
    add(hdr("CNT", hdr("CNT_TRACKER_ALARM")), 0, 0, KindCnt);
    add(hdr("CNT", hdr("CNT_TRACKER_ALARM_DROP")), 0, 0, KindCnt);
    for (int ring = 0; ring < 3; ring++) begin
      add(hdr("CNT", hdr("CNT_EXPORT_DROP", ring)), 0, 0, KindCnt);
      add(hdr("CNT", hdr("CNT_EXPORT_WRITE", ring)), 0, 0, KindCnt);
    end
    for (int port = 0; port < int'(NumPorts); port++) begin
      add(hdr("CNT", hdr("CNT_INLINE_FORWARDED", port)), 0, 0, KindCnt);
    end
  endfunction

  function automatic logic [31:0] expected_read(int unsigned addr);
    reg_t entry;
    logic [31:0] value;
    entry = regs[reg_index[addr]];
    value = model[addr];
    if (entry.sign16) value = {{16{value[15]}}, value[15:0]};
    return value;
  endfunction

  // groups whose four ports are all disabled in the model
  function automatic logic [31:0] groups_disabled();
    logic [31:0] bits;
    bits = '0;
    for (int group = 0; group < int'(hdr("PORT_GROUPS")); group++) begin
      bits[group] = 1'b1;
      for (int lane = 0; lane < int'(hdr("PORT_GROUP_LANES")); lane++) begin
        if (model[hdr("PORT_CTRL", hdr("PORT_GROUP_PORT", group)+lane)][0]) bits[group] = 1'b0;
      end
    end
    return bits;
  endfunction

  function automatic bit write_blocked(reg_t entry);
    if (entry.gate == GateGroups) return 1'b0;
    if (entry.gate >= 100) return model[hdr("RING_CTRL", entry.gate-100)][0];
    if (entry.gate >= 0) return model[hdr("PORT_CTRL", entry.gate)][0];
    return 1'b0;
  endfunction

  function automatic logic [31:0] strobe_bits(logic [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  function automatic void model_write(int unsigned addr, logic [31:0] data, logic [3:0] strb);
    reg_t entry;
    logic [31:0] mask;
    if (!reg_index.exists(addr)) return;
    entry = regs[reg_index[addr]];
    if (entry.kind != KindRw || write_blocked(entry)) return;
    mask = entry.wmask & strobe_bits(strb);
    if (entry.gate == GateGroups) mask &= groups_disabled();
    model[addr] = (model[addr] & ~mask) | (data & mask);
  endfunction

  // reads every register of the given kinds against the model
  task automatic check_all(input bit include_cnt);
    foreach (regs[index]) begin
      if (regs[index].kind == KindRw || regs[index].kind == KindRo ||
          regs[index].kind == KindCmd || regs[index].kind == KindW1c ||
          (include_cnt && regs[index].kind == KindCnt)) begin
        read_expect(regs[index].addr, expected_read(regs[index].addr), "register");
      end
    end
  endtask

  // an address near the mapped ones that no register occupies
  function automatic int unsigned unmapped_addr();
    int unsigned addr;
    do begin
      unique case ($urandom_range(
          0, 9
      ))
        0: addr = $urandom;
        1: addr = $urandom_range(0, 16'hffff) & ~32'h3;
        2: addr = hdr("RULE", $urandom_range(0, NumRules - 1), 7);
        3: addr = hdr("PROFILE", $urandom_range(0, NumProfiles - 1), $urandom_range(5, 7));
        4: addr = hdr("THRESH_CTRL", $urandom_range(0, NumStreams - 1), 3);
        5: addr = hdr("PORT_CTRL", $urandom_range(0, NumPorts - 1)) + 12;
        6: addr = hdr("RING_BASE_LO", $urandom_range(0, 2)) + 4 * $urandom_range(7, 15);
        7: addr = hdr("CNT", $urandom_range(0, 511));
        8: addr = 32'h0001_0000 + 4 * $urandom_range(0, 16'h3fff);
        default: addr = hdr("ALARM_STATUS", 3, $urandom_range(0, 1));
      endcase
    end while (reg_index.exists(
        addr
    ));
    return addr;
  endfunction

  // input drivers
  task automatic idle_inputs();
    axil_req = '0;
    tb_out = '0;
    tb_status = '0;
    tb_status.pps_count = $urandom;
    tb_status.interval = $urandom;
    tb_status.boundaries_skipped = $urandom;
    tb_status.incr_clamped = $urandom;
    tb_status.step_pending = 1'($urandom);
    tb_status.slew_active = 1'($urandom);
    tb_out.step_cnt = 8'($urandom);
    init_done = 1'b0;
    dma_idle = 1'b1;
    fe_cnt = '0;
    wide_cnt = '0;
    deal_cnt = '0;
    group_mode = 2'($urandom);
    parser_cnt = '0;
    merger_cnt = '0;
    feed_cnt = '0;
    order_cnt = '0;
    hist_cnt = '0;
    tracker_cnt = '0;
    export_cnt = '0;
    for (int ring = 0; ring < 3; ring++) begin
      ring_status[ring].producer = $urandom;
      ring_status[ring].stopped = 1'($urandom);
      ring_status[ring].error_resp = 2'($urandom);
    end
    ring_error = '0;
    alarm_set = '0;
    live_rsp_valid = 1'b0;
    live_rsp = '0;
    host_conv_valid = 1'b0;
    host_conv = '0;
    res_rd_rvalid = 1'b0;
    res_rd_rtag = '0;
    res_rd_data = '0;
  endtask

  task automatic do_reset();
    @(negedge clk);
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    check(
        !axil_rsp.aw_ready && !axil_rsp.w_ready && !axil_rsp.ar_ready &&
              !axil_rsp.b_valid && !axil_rsp.r_valid,
        "bus outputs low in reset");
    rst_n = 1'b1;
  endtask

  // tests
  task automatic test_basic();
    logic [31:0] data;
    logic [1:0] resp;
    int unsigned addr;
    logic [3:0] strb;
    reg_t entry;

    model = model_reset;
    check_all(1'b1);
    read_expect(hdr("STATUS"), hdr("STATUS_DMA_IDLE") | hdr("STATUS_PORTS_DISABLED"), "status");

    // random traffic over read/write, read-only and unmapped addresses
    for (int op = 0; op < 3000; op++) begin
      if ($urandom_range(0, 5) == 0) begin
        addr = unmapped_addr();
        if ($urandom_range(0, 1) == 0) begin
          axil_write(addr, $urandom, 4'($urandom), resp);
          check(resp == SlvErr, $sformatf("unmapped write 0x%08x answered %0d", addr, resp));
        end else begin
          axil_read(addr, data, resp);
          check(resp == SlvErr && data == 0, $sformatf(
                "unmapped read 0x%08x gave 0x%08x resp %0d", addr, data, resp));
        end
      end else begin
        do
        entry = regs[$urandom_range(0, regs.size()-1)];
        while (entry.kind != KindRw && entry.kind != KindRo);
        if ($urandom_range(0, 1) == 0) begin
          data = $urandom;
          strb = 4'($urandom);
          axil_write(entry.addr, data, strb, resp);
          check(resp == Okay, $sformatf("write 0x%04x answered %0d", entry.addr, resp));
          model_write(entry.addr, data, strb);
        end else begin
          read_expect(entry.addr, expected_read(entry.addr), "random read");
        end
      end
    end
    check_all(1'b1);

    // every word of the global and time base pages that no register occupies
    for (int unsigned word = 0; word < 32'h400; word += 4) begin
      if (!reg_index.exists(word)) begin
        axil_read(word, data, resp);
        check(resp == SlvErr && data == 0, $sformatf(
              "unmapped read 0x%08x gave 0x%08x resp %0d", word, data, resp));
      end
    end

    // write and read meeting in one cycle
    max_delay = 0;
    fork
      write_ok(hdr("SCRATCH"), 32'h1234_5678);
      read_expect(hdr("SCRATCH"), model[hdr("SCRATCH")], "read beside a write");
    join
    model[hdr("SCRATCH")] = 32'h1234_5678;
    fork
      write_ok(hdr("SCRATCH"), 32'h9abc_def0);
      begin
        @(negedge clk);
        read_expect(hdr("SCRATCH"), 32'h9abc_def0, "read a cycle after a write");
      end
    join
    model[hdr("SCRATCH")] = 32'h9abc_def0;
    max_delay = 2;
    check_all(1'b0);
  endtask

  // the increment map from unit structs to header counter indices
  typedef struct {
    string group;
    int a;
    int b;
  } field_t;

  task automatic drive_field(field_t field, int unsigned value);
    case (field.group)
      "fe": begin
        case (field.b)
          0: fe_cnt[field.a].frame = 1'(value);
          1: fe_cnt[field.a].bytes = 14'(value);
          2: fe_cnt[field.a].crc_err = 1'(value);
          3: fe_cnt[field.a].runt = 1'(value);
          4: fe_cnt[field.a].oversize = 1'(value);
          5: fe_cnt[field.a].err_char = 1'(value);
          6: fe_cnt[field.a].truncated = 1'(value);
          7: fe_cnt[field.a].link_fault = 1'(value);
          default: fe_cnt[field.a].discard = 1'(value);
        endcase
      end
      "wide": begin
        case (field.b)
          0: wide_cnt[field.a/2][field.a%2].frame = 1'(value);
          1: wide_cnt[field.a/2][field.a%2].bytes = 14'(value);
          2: wide_cnt[field.a/2][field.a%2].crc_err = 1'(value);
          3: wide_cnt[field.a/2][field.a%2].runt = 1'(value);
          4: wide_cnt[field.a/2][field.a%2].oversize = 1'(value);
          5: wide_cnt[field.a/2][field.a%2].err_char = 1'(value);
          6: wide_cnt[field.a/2][field.a%2].truncated = 1'(value);
          7: wide_cnt[field.a/2][field.a%2].link_fault = 1'(value);
          default: wide_cnt[field.a/2][field.a%2].discard = 1'(value);
        endcase
      end
      "deal_drop": deal_cnt[field.a].drop = 1'(value);
      "dealt": deal_cnt[field.a/4].dealt[field.a%4] = 1'(value);
      "parser": begin
        case (field.b)
          0: parser_cnt[field.a].non_ip = 1'(value);
          1: parser_cnt[field.a].ip_bad_cksum = 1'(value);
          2: parser_cnt[field.a].ip_fragment = 1'(value);
          3: parser_cnt[field.a].non_udp_tcp = 1'(value);
          4: parser_cnt[field.a].no_rule = 1'(value);
          5: parser_cnt[field.a].messages = 1'(value);
          6: parser_cnt[field.a].framing_err = 1'(value);
          7: parser_cnt[field.a].unmapped = 1'(value);
          8: parser_cnt[field.a].fifo_drop = 1'(value);
          9: parser_cnt[field.a].rollback = 1'(value);
          10: parser_cnt[field.a].tcp_retrans = 1'(value);
          11: parser_cnt[field.a].tcp_gap = 1'(value);
          12: parser_cnt[field.a].tcp_carry_drop = 1'(value);
          13: parser_cnt[field.a].tcp_resync_fail = 1'(value);
          default: parser_cnt[field.a].tcp_stale_wb = 1'(value);
        endcase
      end
      "merger": begin
        if (field.b == 0) merger_cnt.late = 1'(value);
        else merger_cnt.skew_excluded = 1'(value);
      end
      "feed": begin
        case (field.b)
          0: feed_cnt[field.a].stored = 1'(value);
          1: feed_cnt[field.a].ab_measured = 1'(value);
          2: feed_cnt[field.a].a_wins = 1'(value);
          3: feed_cnt[field.a].b_wins = 1'(value);
          4: feed_cnt[field.a].duplicate = 1'(value);
          5: feed_cnt[field.a].stale = 1'(value);
          6: feed_cnt[field.a].gap = 1'(value);
          7: feed_cnt[field.a].missing = 16'(value);
          8: feed_cnt[field.a].late_fill = 1'(value);
          9: feed_cnt[field.a].t2t_measured = 1'(value);
          10: feed_cnt[field.a].t2t_expired = 1'(value);
          11: feed_cnt[field.a].t2t_missing = 1'(value);
          default: feed_cnt[field.a].scrubbed = 1'(value);
        endcase
      end
      "order": begin
        case (field.b)
          0: order_cnt.inserted = 1'(value);
          1: order_cnt.dup_order = 1'(value);
          2: order_cnt.overflow = 1'(value);
          3: order_cnt.ack_measured = 1'(value);
          4: order_cnt.fill_measured = 1'(value);
          5: order_cnt.dup_ack = 1'(value);
          6: order_cnt.subsequent_fill = 1'(value);
          7: order_cnt.unmatched = 1'(value);
          8: order_cnt.expired = 1'(value);
          9: order_cnt.negative = 1'(value);
          default: order_cnt.scrubbed = 1'(value);
        endcase
      end
      "hist": begin
        if (field.b == 0) hist_cnt.probes = 1'(value);
        else hist_cnt.snap_truncated = 1'(value);
      end
      "drop": begin
        hist_cnt.drop = 1'(value);
        hist_cnt.drop_stream = StreamW'(field.a);
      end
      "tracker": begin
        case (field.b)
          0: hist_cnt.marker_miss = 2'(value);
          1: tracker_cnt.alarm = 1'(value);
          default: tracker_cnt.alarm_drop = 1'(value);
        endcase
      end
      "export_drop": export_cnt.ring_drop[field.a] = 1'(value);
      "inline": sent_drive[field.a][field.b] = 1'(value);
      default: export_cnt.ring_write[field.a] = 1'(value);
    endcase
  endtask

  function automatic int unsigned field_index(field_t field);
    case (field.group)
      "fe": return hdr("CNT_FE", field.a, field.b);
      "wide": return hdr("CNT_FE", hdr("PORT_GROUP_PORT", field.a / 2), field.b);
      "deal_drop": return hdr("CNT_FE", hdr("PORT_GROUP_PORT", field.a), hdr("CNT_FE_DEAL_DROP"));
      "dealt": return hdr("CNT_PARSER", field.a, hdr("CNT_PARSER_DEALT"));
      "parser": return hdr("CNT_PARSER", field.a, field.b);
      "merger": return field.b == 0 ? hdr("CNT_MERGER_LATE") : hdr("CNT_MERGER_SKEW_EXCLUDED");
      "feed": return hdr("CNT_FEED", field.a, field.b);
      "order": return hdr("CNT_ORDER", field.b);
      "hist": return field.b == 0 ? hdr("CNT_HIST_PROBES") : hdr("CNT_HIST_SNAP_TRUNCATED");
      "drop": return hdr("CNT_HIST_DROP", field.a);
      "tracker": begin
        case (field.b)
          0: return hdr("CNT_TRACKER_MISS");
          1: return hdr("CNT_TRACKER_ALARM");
          default: return hdr("CNT_TRACKER_ALARM_DROP");
        endcase
      end
      "export_drop": return hdr("CNT_EXPORT_DROP", field.a);
      "inline": return hdr("CNT_INLINE_FORWARDED", field.a);
      default: return hdr("CNT_EXPORT_WRITE", field.a);
    endcase
  endfunction

  function automatic bit field_wide(field_t field);
    return ((field.group == "fe" || field.group == "wide") && field.b == 1) ||
        (field.group == "feed" && field.b == 7);
  endfunction

  task automatic test_counters();
    field_t fields[$];
    field_t field;
    int unsigned index;
    int unsigned prior;
    int unsigned increment;
    int unsigned value;
    longint expected;
    logic [1:0] resp;
    logic [31:0] data;

    model = model_reset;
    for (int port = 0; port < int'(NumPorts); port++) begin
      for (int item = 0; item < 9; item++) fields.push_back('{"fe", port, item});
      for (int item = 0; item < 15; item++) fields.push_back('{"parser", port, item});
      fields.push_back('{"dealt", port, 0});
    end
    for (int group = 0; group < int'(PortGroups); group++)
      fields.push_back('{"deal_drop", group, 0});
    for (int item = 0; item < 2; item++) fields.push_back('{"merger", 0, item});
    for (int channel = 0; channel < int'(Cfg.NumChannels); channel++) begin
      for (int item = 0; item < 13; item++) fields.push_back('{"feed", channel, item});
    end
    for (int item = 0; item < 11; item++) fields.push_back('{"order", 0, item});
    for (int item = 0; item < 2; item++) fields.push_back('{"hist", 0, item});
    for (int stream = 0; stream < int'(NumStreams); stream++)
      fields.push_back('{"drop", stream, 0});
    for (int item = 0; item < 3; item++) fields.push_back('{"tracker", 0, item});
    for (int ring = 0; ring < 3; ring++) begin
      fields.push_back('{"export_drop", ring, 0});
      fields.push_back('{"export_write", ring, 0});
    end
    for (int port = 0; port < int'(NumPorts); port++) fields.push_back('{"inline", port, port % 2});

    // each field is pulsed a number of times given by its position, so a swap shows
    foreach (fields[position]) begin
      field = fields[position];
      index = field_index(field);
      if (field_wide(field)) begin
        @(negedge clk);
        drive_field(field, position + 1);
        @(negedge clk);
        drive_field(field, 0);
      end else if (field.group == "tracker" && field.b == 0) begin
        // marker misses come up to three in one cycle
        for (int left = position + 1; left > 0; left -= 3) begin
          @(negedge clk);
          drive_field(field, (left > 3) ? 3 : left);
        end
        @(negedge clk);
        drive_field(field, 0);
      end else begin
        repeat (position + 1) begin
          @(negedge clk);
          drive_field(field, 1);
        end
        @(negedge clk);
        drive_field(field, 0);
      end
      model[hdr("CNT", index)] = position + 1;
    end
    repeat (2) @(negedge clk);
    check_all(1'b1);

    // a write subtracts, an increment in any cycle around it is kept (clamped at zero)
    max_delay = 0;
    field = '{"fe", 0, 1};
    index = hdr("CNT", hdr("CNT_FE", 0, 1));
    for (int delay = 0; delay <= 6; delay++) begin
      for (int clamp_case = 0; clamp_case < 2; clamp_case++) begin
        longint signed_prior;
        axil_read(index, data, resp);
        prior = data;
        increment = $urandom_range(1, 1000);
        value = clamp_case ? prior + increment + $urandom_range(1, 1000) : $urandom_range(0, prior);
        fork
          begin
            // handshake at the third posedge, subtract at the fourth
            repeat (2) @(negedge clk);
            write_ok(index, value);
          end
          begin
            // an increment shown before the third posedge is counted at the fourth
            repeat (delay) @(negedge clk);
            drive_field(field, increment);
            @(negedge clk);
            drive_field(field, 0);
          end
        join
        repeat (6) @(negedge clk);
        signed_prior = longint'(prior);
        if (delay <= 2) begin
          expected = signed_prior + longint'(increment) - longint'(value);
          if (expected < 0) expected = 0;
        end else begin
          expected = signed_prior - longint'(value);
          if (expected < 0) expected = 0;
          expected = expected + longint'(increment);
        end
        read_expect(index, 32'(expected), $sformatf(
                    "subtract with an increment %0d cycles from the write", delay - 2));
      end
    end

    // byte strobes on a subtract
    write_ok(index, 0);
    axil_read(index, data, resp);
    prior = data;
    axil_write(index, 32'hffff_ff01, 4'b0001, resp);
    read_expect(index, prior >= 1 ? prior - 1 : 0, "strobed subtract");
    max_delay = 2;

    // saturation with the 16-bit missing-message increment
    field = '{"feed", 1, 7};
    index = hdr("CNT", hdr("CNT_FEED", 1, 7));
    axil_read(index, data, resp);
    write_ok(index, data);
    read_expect(index, 0, "cleared by subtracting its value");
    @(negedge clk);
    drive_field(field, 16'hffff);
    repeat (65540) @(negedge clk);
    drive_field(field, 0);
    repeat (2) @(negedge clk);
    read_expect(index, 32'hffff_ffff, "saturated");
    write_ok(index, 5);
    read_expect(index, 32'hffff_fffa, "subtract from saturated");
    write_ok(index, 32'hffff_ffff);
    read_expect(index, 0, "subtract past zero");
  endtask

  // counter model, one counter followed edge by edge from the bus handshakes
  bit cnt_model_on = 1'b0;
  int unsigned cnt_model_addr;
  longint cnt_model_count;
  longint cnt_model_inc;
  longint cnt_model_sub;
  bit cnt_model_sub_due;
  bit cnt_model_aw_seen;
  bit cnt_model_w_seen;
  logic [31:0] cnt_model_aw_addr;
  logic [31:0] cnt_model_w_value;
  bit cnt_model_carried;
  bit cnt_model_watched[$];
  longint cnt_model_samples[$];
  logic [15:0] cnt_model_drive = '0;

  // cases reached, counted from the model alone
  int unsigned seen_read_after_carry = 0;
  int unsigned seen_sub_after_carry = 0;
  int unsigned seen_sub_with_inc = 0;
  int unsigned seen_top_by_inc = 0;
  int unsigned seen_top_at_sub = 0;
  int unsigned seen_floor_with_inc = 0;
  int unsigned seen_reads = 0;

  always @(posedge clk) begin
    longint next;
    longint sub;
    bit carry;
    if (!rst_n || !cnt_model_on) begin
      cnt_model_count = 0;
      cnt_model_inc = 0;
      cnt_model_sub_due = 1'b0;
      cnt_model_aw_seen = 1'b0;
      cnt_model_w_seen = 1'b0;
      cnt_model_carried = 1'b0;
    end else begin
      // count, as the register description gives it
      sub   = cnt_model_sub_due ? cnt_model_sub : 0;
      next  = cnt_model_count + cnt_model_inc - sub;
      carry = ((cnt_model_count & 64'hffff) + cnt_model_inc) >= 64'h1_0000;
      if (cnt_model_sub_due && cnt_model_carried) seen_sub_after_carry++;
      if (cnt_model_sub_due && cnt_model_inc != 0) seen_sub_with_inc++;
      if (next > longint'(32'hffff_ffff)) begin
        next = longint'(32'hffff_ffff);
        if (cnt_model_sub_due) seen_top_at_sub++;
        else seen_top_by_inc++;
      end
      if (next < 0) begin
        next = 0;
        if (cnt_model_inc != 0) seen_floor_with_inc++;
      end
      cnt_model_count = next;
      cnt_model_carried = carry;
      cnt_model_inc = longint'(cnt_model_drive);
      cnt_model_sub_due = 1'b0;

      // a write subtracts at the end of the cycle after its later handshake
      if (axil_req.aw_valid && axil_rsp.aw_ready) begin
        cnt_model_aw_seen = 1'b1;
        cnt_model_aw_addr = axil_req.aw.addr;
      end
      if (axil_req.w_valid && axil_rsp.w_ready) begin
        cnt_model_w_seen  = 1'b1;
        cnt_model_w_value = axil_req.w.data & strobe_bits(axil_req.w.strb);
      end
      if (cnt_model_aw_seen && cnt_model_w_seen) begin
        cnt_model_sub_due = (cnt_model_aw_addr[15:2] == cnt_model_addr[15:2]);
        cnt_model_sub = longint'(cnt_model_w_value);
        cnt_model_aw_seen = 1'b0;
        cnt_model_w_seen = 1'b0;
      end

      // a read samples the count in the cycle after its handshake
      if (axil_req.ar_valid && axil_rsp.ar_ready) begin
        cnt_model_watched.push_back(axil_req.ar.addr[15:2] == cnt_model_addr[15:2]);
        cnt_model_samples.push_back(cnt_model_count);
        if (carry && axil_req.ar.addr[15:2] == cnt_model_addr[15:2]) seen_read_after_carry++;
      end
      if (axil_rsp.r_valid && axil_req.r_ready && cnt_model_watched.size() > 0) begin
        if (cnt_model_watched.pop_front()) begin
          seen_reads++;
          check(axil_rsp.r_resp == Okay && axil_rsp.r_data == 32'(cnt_model_samples[0]), $sformatf(
                "counter read 0x%08x resp %0d, expected 0x%08x",
                axil_rsp.r_data,
                axil_rsp.r_resp,
                cnt_model_samples[0]
                ));
        end
        void'(cnt_model_samples.pop_front());
      end
    end
  end

  function automatic logic [31:0] random_sub_value(bit modest);
    longint count;
    count = cnt_model_count;
    if (modest)
      return $urandom_range(0, 1) ? 32'($urandom_range(0, 3)) : 32'($urandom_range(0, 70000));
    case ($urandom_range(
        0, 7
    ))
      0: return 32'(count);
      1: return 32'(count + longint'($urandom_range(1, 70000)));
      2: return 32'($urandom_range(0, 3));
      3: return 32'($urandom_range(1, 3) * 32'h1_0000);
      4: return 32'(count & 64'hffff) + 32'($urandom_range(0, 2));
      5: return $urandom;
      6: return count > 2 ? 32'($urandom_range(0, 32'(count))) : 32'd1;
      default: return 32'($urandom_range(0, 70000));
    endcase
  endfunction

  function automatic logic [15:0] random_increment();
    int unsigned pick;
    pick = $urandom_range(0, 99);
    if (pick < 35) return 16'd0;
    if (pick < 60) return 16'hffff;
    if (pick < 75) return 16'($urandom);
    return 16'($urandom_range(1, 4));
  endfunction

  // random increments under random reads and subtracts, checked against the counter model
  task automatic test_counters_model();
    field_t field;
    bit driving;
    bit climbing;
    logic [31:0] value;
    logic [3:0] strb;
    logic [1:0] resp;
    logic [31:0] data;

    field = '{"feed", 1, 7};
    cnt_model_addr = hdr("CNT", hdr("CNT_FEED", 1, 7));
    @(negedge clk);
    cnt_model_on = 1'b1;
    driving = 1'b1;

    fork
      begin
        // low counts, then a climb to the top under small subtracts, then down again
        for (int unsigned phase = 0; phase < 3; phase++) begin
          climbing = (phase == 1);
          repeat (climbing ? 90000 : 6000) begin
            @(negedge clk);
            cnt_model_drive = climbing ? 16'hffff : random_increment();
            drive_field(field, cnt_model_drive);
          end
        end
        @(negedge clk);
        cnt_model_drive = '0;
        drive_field(field, 0);
        driving = 1'b0;
      end
      begin
        while (driving) begin
          max_delay = $urandom_range(0, 2);
          if ($urandom_range(0, 99) < 55) begin
            axil_read(cnt_model_addr, data, resp);
          end else begin
            value = random_sub_value(climbing);
            strb  = $urandom_range(0, 9) == 0 ? 4'($urandom) : 4'hf;
            axil_write(cnt_model_addr, value, strb, resp);
            check(resp == Okay, "counter write answered OKAY");
          end
        end
      end
    join
    repeat (4) @(negedge clk);
    axil_read(cnt_model_addr, data, resp);
    repeat (4) @(negedge clk);
    max_delay = 2;

    $display("counter model: %0d reads, %0d after a carry, %0d subtracts after a carry",
             seen_reads, seen_read_after_carry, seen_sub_after_carry);
    $display(
        "counter model: %0d subtracts with an increment, top %0d by increments, %0d at a subtract, floor %0d with an increment",
        seen_sub_with_inc, seen_top_by_inc, seen_top_at_sub, seen_floor_with_inc);
    check(seen_read_after_carry > 0, "a read in the cycle after a carry of the low half");
    check(seen_sub_after_carry > 0, "a subtract in the cycle after a carry of the low half");
    check(seen_sub_with_inc > 0, "a subtract in the same cycle as an increment");
    check(seen_top_by_inc > 0, "saturation by increments");
    check(seen_top_at_sub > 0, "saturation at a subtract");
    check(seen_floor_with_inc > 0, "a subtract past zero with an increment");
    cnt_model_on = 1'b0;
  endtask

  // applied outputs, decoded from the register words by the description
  logic [NumRules-1:0][6:0][31:0] rule_words;
  logic [NumProfiles-1:0][15:0][31:0] profile_words;

  task automatic write_shadow_set(input int touched);
    for (int step = 0; step < touched; step++) begin
      int rule = $urandom_range(0, NumRules - 1);
      int profile = $urandom_range(0, NumProfiles - 1);
      int stream = $urandom_range(0, NumStreams - 1);
      int pct = $urandom_range(0, 2);
      for (int word = 0; word < 7; word++) begin
        rule_words[rule][word] = $urandom & rule_mask(word);
        model[hdr("RULE", rule, word)] = rule_words[rule][word];
        write_ok(hdr("RULE", rule, word), rule_words[rule][word]);
      end
      for (int word = 0; word < 16; word++) begin
        if (word < 5 || word >= 8) begin
          profile_words[profile][word] = $urandom & profile_mask(word);
          model[hdr("PROFILE", profile, word)] = profile_words[profile][word];
          write_ok(hdr("PROFILE", profile, word), profile_words[profile][word]);
        end
      end
      model[hdr("THRESH_CTRL", stream, pct)] = $urandom & 32'h83ff_03ff;
      model[hdr("THRESH_MIN_COUNT", stream, pct)] = $urandom;
      write_ok(hdr("THRESH_CTRL", stream, pct), model[hdr("THRESH_CTRL", stream, pct)]);
      write_ok(hdr("THRESH_MIN_COUNT", stream, pct), model[hdr("THRESH_MIN_COUNT", stream, pct)]);
    end
    for (int pct = 0; pct < 3; pct++) begin
      model[hdr("PCT_Q", pct)] = $urandom & 32'hff_ffff;
      write_ok(hdr("PCT_Q", pct), model[hdr("PCT_Q", pct)]);
    end
    model[hdr("FEED_AGE_LIMIT")] = $urandom & 32'h3f_ffff;
    model[hdr("ORDER_AGE_LIMIT")] = $urandom & 32'h3f_ffff;
    model[hdr("ORDER_SALT")] = $urandom;
    write_ok(hdr("FEED_AGE_LIMIT"), model[hdr("FEED_AGE_LIMIT")]);
    write_ok(hdr("ORDER_AGE_LIMIT"), model[hdr("ORDER_AGE_LIMIT")]);
    write_ok(hdr("ORDER_SALT"), model[hdr("ORDER_SALT")]);
  endtask

  function automatic logic [21:0] age_limit_applied(logic [31:0] limit);
    return (limit > hdr("AGE_LIMIT_MAX")) ? 22'(hdr("AGE_LIMIT_MAX")) : limit[21:0];
  endfunction

  // the table settings are the only applied copy left here
  function automatic bit applied_match();
    bit equal = 1'b1;
    equal &= table_cfg.feed_age_limit == age_limit_applied(model[hdr("FEED_AGE_LIMIT")]);
    equal &= table_cfg.order_age_limit == age_limit_applied(model[hdr("ORDER_AGE_LIMIT")]);
    equal &= table_cfg.order_salt == model[hdr("ORDER_SALT")];
    return equal;
  endfunction

  logic [31:0] applied_model[int unsigned];

  task automatic snapshot_applied();
    applied_model = model;
  endtask

  function automatic bit outputs_are_applied();
    logic [31:0] shadow_model[int unsigned];
    bit equal;
    shadow_model = model;
    model = applied_model;
    equal = applied_match();
    model = shadow_model;
    return equal;
  endfunction

  task automatic pulse_boundary(input bit apply);
    @(negedge clk);
    tb_out.boundary = 1'b1;
    tb_out.token.apply = apply;
    tb_out.token.key = $urandom;
    @(negedge clk);
    tb_out.boundary = 1'b0;
    tb_out.token.apply = 1'b0;
  endtask

  task automatic test_apply();
    bit pulse_seen;
    int pulses;

    model = model_reset;
    for (int rule = 0; rule < int'(NumRules); rule++) rule_words[rule] = '0;
    for (int profile = 0; profile < int'(NumProfiles); profile++) profile_words[profile] = '0;
    snapshot_applied();
    check(outputs_are_applied(), "applied outputs at reset");

    // shadow writes alone change nothing
    write_shadow_set(6);
    check(outputs_are_applied(), "applied outputs before the apply");
    pulse_boundary(1'b0);
    repeat (2) @(negedge clk);
    check(outputs_are_applied(), "boundary without a request applies nothing");

    // request, then a boundary whose token carries apply
    write_ok(hdr("CTRL"), hdr("CTRL_APPLY"));
    check(apply_pending, "apply pending output");
    read_expect(hdr("STATUS"), hdr("STATUS_DMA_IDLE") | hdr("STATUS_PORTS_DISABLED") | hdr(
                "STATUS_APPLY_PENDING"), "status with apply pending");
    pulse_boundary(1'b0);
    check(outputs_are_applied() && apply_pending, "boundary without token apply");
    @(negedge clk);
    tb_out.boundary = 1'b1;
    tb_out.token.apply = 1'b1;
    check(outputs_are_applied(), "outputs unchanged in the boundary cycle");
    @(negedge clk);
    tb_out.boundary = 1'b0;
    tb_out.token.apply = 1'b0;
    snapshot_applied();
    check(outputs_are_applied(), "outputs applied the cycle after the boundary");
    check(!apply_pending, "pending cleared by the boundary");
    read_expect(hdr("IRQ_STATUS"), hdr("IRQ_APPLY_DONE"), "apply done status");
    write_ok(hdr("IRQ_STATUS"), hdr("IRQ_ALL"));

    // a request in the same cycle as an applying boundary stays pending
    write_shadow_set(2);
    max_delay = 0;
    fork
      write_ok(hdr("CTRL"), hdr("CTRL_APPLY"));
      begin
        // the write takes effect in the second cycle, the boundary pulses in the same one
        @(negedge clk);
        tb_out.boundary = 1'b1;
        tb_out.token.apply = 1'b1;
        @(negedge clk);
        tb_out.boundary = 1'b0;
        tb_out.token.apply = 1'b0;
      end
    join
    max_delay = 2;
    snapshot_applied();
    check(outputs_are_applied(), "apply with a same-cycle request");
    check(apply_pending, "same-cycle request left pending");
    pulse_boundary(1'b1);
    check(!apply_pending, "pending cleared by the following boundary");

    // apply-now is refused while a port is enabled
    write_shadow_set(3);
    write_ok(hdr("PORT_CTRL", 3), 1);
    pulses = 0;
    fork
      write_ok(hdr("CTRL"), hdr("CTRL_APPLY_NOW"));
      repeat (12) begin
        @(negedge clk);
        if (apply_now) pulses++;
      end
    join
    check(pulses == 0 && outputs_are_applied(), "apply-now refused with a port enabled");
    write_ok(hdr("PORT_CTRL", 3), 0);
    pulses = 0;
    pulse_seen = 1'b0;
    fork
      write_ok(hdr("CTRL"), hdr("CTRL_APPLY_NOW") | hdr("CTRL_APPLY"));
      repeat (12) begin
        @(negedge clk);
        if (apply_now) begin
          pulses++;
          if (!pulse_seen) begin
            snapshot_applied();
            check(outputs_are_applied(), "outputs applied with the apply-now pulse");
            pulse_seen = 1'b1;
          end
        end
      end
    join
    check(pulses == 1, $sformatf("apply-now pulse count %0d", pulses));
    check(!apply_pending, "apply-now leaves nothing pending");

    // age limits above the largest one apply as the largest
    write_ok(hdr("FEED_AGE_LIMIT"), 32'h0010_0000);
    write_ok(hdr("ORDER_AGE_LIMIT"), 32'h0010_0001);
    write_ok(hdr("CTRL"), hdr("CTRL_APPLY_NOW"));
    repeat (2) @(negedge clk);
    check(table_cfg.feed_age_limit == 22'h10_0000, "age limit of 2^20 applied as written");
    check(table_cfg.order_age_limit == 22'h10_0000, "age limit of 2^20 + 1 applied as 2^20");
    read_expect(hdr("ORDER_AGE_LIMIT"), 32'h0010_0001, "shadow age limit kept as written");
    write_ok(hdr("ORDER_AGE_LIMIT"), 32'h003f_ffff);
    write_ok(hdr("FEED_AGE_LIMIT"), 32'h000f_ffff);
    write_ok(hdr("CTRL"), hdr("CTRL_APPLY_NOW"));
    repeat (2) @(negedge clk);
    check(table_cfg.order_age_limit == 22'h10_0000, "largest age limit field applied as 2^20");
    check(table_cfg.feed_age_limit == 22'h0f_ffff, "age limit below 2^20 applied as written");
    model[hdr("ORDER_AGE_LIMIT")] = 32'h003f_ffff;
    model[hdr("FEED_AGE_LIMIT")]  = 32'h000f_ffff;

    // the rule, profile, percentile and threshold words reached their owners
    check_all(1'b0);
  endtask

  task automatic test_corr();
    model = model_reset;
    write_ok(hdr("PORT_CORR_PS", 2), 32'hffff_fc18);
    read_expect(hdr("PORT_CORR_PS", 2), 32'hffff_fc18, "correction written while disabled");
    check(port_cfg[2].corr_ps == -1000, "correction output");
    write_ok(hdr("PORT_CTRL", 2), 1);
    write_ok(hdr("PORT_CORR_PS", 2), 32'd500);
    read_expect(hdr("PORT_CORR_PS", 2), 32'hffff_fc18, "correction write ignored while enabled");
    check(port_cfg[2].corr_ps == -1000 && port_cfg[2].enable, "correction output kept");
    write_ok(hdr("PORT_MAX_LEN", 2), 9000);
    check(port_cfg[2].max_len == 9000, "max length writable while enabled");
    write_ok(hdr("PORT_CTRL", 2), 0);
    write_ok(hdr("PORT_CORR_PS", 2), 32'd500);
    check(port_cfg[2].corr_ps == 500, "correction written after disable");

    // ring settings follow the same rule
    write_ok(hdr("RING_CTRL", 1), 1);
    write_ok(hdr("RING_BASE_LO", 1), 32'h1000);
    write_ok(hdr("RING_CONSUMER", 1), 32'd7);
    check(
        export_cfg.ring[1].base == 0 && export_cfg.ring[1].consumer == 7 &&
              export_cfg.ring[1].enable,
        "ring base held while enabled");
    write_ok(hdr("EXPORT_SNAP_TIMEOUT"), 32'd10);
    check(export_cfg.snap_timeout == hdr("EXPORT_SNAP_TIMEOUT_RESET"),
          "timeout held while enabled");
    write_ok(hdr("RING_CTRL", 1), 0);
    write_ok(hdr("RING_BASE_LO", 1), 32'h1000);
    write_ok(hdr("EXPORT_SNAP_TIMEOUT"), 32'd10);
    check(export_cfg.ring[1].base == 64'h1000 && export_cfg.snap_timeout == 10,
          "ring settings after disable");
  endtask

  task automatic test_irq();
    int stream;
    int pct;
    logic [31:0] data;
    logic [1:0] resp;
    int pulses;

    model = model_reset;
    check(!irq, "no interrupt at reset");

    // alarms
    stream = $urandom_range(0, NumStreams - 1);
    pct = $urandom_range(0, 2);
    @(negedge clk);
    alarm_set[stream][pct] = 1'b1;
    @(negedge clk);
    alarm_set = '0;
    read_expect(hdr("ALARM_STATUS", pct, stream / 32), 32'(1) << (stream % 32), "alarm status");
    read_expect(hdr("IRQ_STATUS"), hdr("IRQ_ALARM"), "alarm interrupt status");
    check(!irq, "alarm interrupt masked");
    write_ok(hdr("IRQ_ENABLE"), hdr("IRQ_ALARM"));
    repeat (2) @(negedge clk);
    check(irq, "alarm interrupt raised");

    // a set in the same cycle as the clear wins
    max_delay = 0;
    fork
      write_ok(hdr("ALARM_STATUS", pct, stream / 32), 32'hffff_ffff);
      begin
        @(negedge clk);
        alarm_set[stream][pct] = 1'b1;
        @(negedge clk);
        alarm_set = '0;
      end
    join
    max_delay = 2;
    read_expect(hdr("ALARM_STATUS", pct, stream / 32), 32'(1) << (stream % 32),
                "alarm set beside its clear");
    write_ok(hdr("ALARM_STATUS", pct, stream / 32), 32'hffff_ffff);
    read_expect(hdr("ALARM_STATUS", pct, stream / 32), 0, "alarm cleared");
    write_ok(hdr("IRQ_STATUS"), hdr("IRQ_ALARM"));
    repeat (2) @(negedge clk);
    check(!irq, "interrupt cleared");

    // ring errors and pps
    @(negedge clk);
    ring_error = 3'b100;
    @(negedge clk);
    ring_error = '0;
    tb_status.pps_count = tb_status.pps_count + 1;
    repeat (2) @(negedge clk);
    read_expect(hdr("IRQ_STATUS"), (32'h2 << 2) | hdr("IRQ_PPS"), "ring error and pps status");
    write_ok(hdr("IRQ_ENABLE"), hdr("IRQ_PPS"));
    repeat (2) @(negedge clk);
    check(irq, "pps interrupt");
    axil_write(hdr("IRQ_STATUS"), hdr("IRQ_ALL"), 4'b0000, resp);
    read_expect(hdr("IRQ_STATUS"), (32'h2 << 2) | hdr("IRQ_PPS"), "clear with no strobes");
    write_ok(hdr("IRQ_STATUS"), hdr("IRQ_ALL"));
    read_expect(hdr("IRQ_STATUS"), 0, "all cleared");

    // arm pulses
    pulses = 0;
    fork
      write_ok(hdr("TB_ARM"), hdr("TB_ARM_STEP"));
      repeat (10) begin
        @(negedge clk);
        if (tb_cfg.step_arm) pulses++;
        check(!tb_cfg.slew_arm, "no slew arm");
      end
    join
    check(pulses == 1, $sformatf("step arm pulses %0d", pulses));
    read_expect(hdr("TB_ARM"), 0, "arm reads zero");
  endtask

  logic [79:0] now_at[longint unsigned];

  task automatic test_host();
    logic [31:0] data;
    logic [1:0] resp;
    int requests;
    int unsigned value[3];
    int unsigned cycles;
    logic [79:0] seen;
    bit found;

    model = model_reset;

    // live statistics
    requests = 0;
    fork
      write_ok(hdr("LIVE_REQ"), 32'd37);
      repeat (8) begin
        @(negedge clk);
        if (live_req_valid) begin
          requests++;
          check(live_req_stream == 37, "live request stream");
        end
      end
    join
    read_expect(hdr("LIVE_STATUS"), hdr("LIVE_STATUS_BUSY"), "live busy");
    fork
      write_ok(hdr("LIVE_REQ"), 32'd5);
      repeat (8) begin
        @(negedge clk);
        if (live_req_valid) requests++;
      end
    join
    check(requests == 1, "live request refused while busy");
    read_expect(hdr("LIVE_STATUS"), hdr("LIVE_STATUS_BUSY") | hdr("LIVE_STATUS_REFUSED"),
                "live refusal shown while busy");
    read_expect(hdr("LIVE_REQ"), 37, "refused live request leaves the stream");
    @(negedge clk);
    live_rsp.count = 32'd1234;
    live_rsp.neg_count = 32'd9;
    live_rsp.min_lat = 56'h12_3456_789a_bcde;
    live_rsp.max_lat = 56'hfe_dcba_9876_5432;
    live_rsp.sum_lat = {32'h1111_2222, 32'h3333_4444, 32'h5555_6666};
    live_rsp.sum_log2 = {32'h7777_8888, 32'h9999_aaaa};
    live_rsp_valid = 1'b1;
    @(negedge clk);
    live_rsp_valid = 1'b0;
    read_expect(hdr("LIVE_STATUS"), hdr("LIVE_STATUS_DONE") | hdr("LIVE_STATUS_REFUSED"),
                "live refusal kept past the answer");
    read_expect(hdr("LIVE_REQ"), 37, "live stream kept");
    read_expect(hdr("LIVE_COUNT"), 1234, "live count");
    read_expect(hdr("LIVE_NEG_COUNT"), 9, "live negative count");
    read_expect(hdr("LIVE_MIN", 0), 32'h789a_bcde, "live min low");
    read_expect(hdr("LIVE_MIN", 1), 32'h0012_3456, "live min high");
    read_expect(hdr("LIVE_MAX", 1), 32'h00fe_dcba, "live max high");
    read_expect(hdr("LIVE_SUM", 0), 32'h5555_6666, "live sum word 0");
    read_expect(hdr("LIVE_SUM", 2), 32'h1111_2222, "live sum word 2");
    read_expect(hdr("LIVE_SUM_LOG2", 1), 32'h7777_8888, "live log2 sum high");
    read_expect(hdr("IRQ_STATUS"), hdr("IRQ_LIVE_DONE"), "live done interrupt");
    fork
      write_ok(hdr("LIVE_REQ"), 32'd6);
      repeat (8) begin
        @(negedge clk);
        if (live_req_valid) begin
          requests++;
          check(live_req_stream == 6, "next live request stream");
        end
      end
    join
    check(requests == 2, "live request taken after the answer");
    read_expect(hdr("LIVE_STATUS"), hdr("LIVE_STATUS_BUSY"),
                "accepted live request clears the refusal");
    @(negedge clk);
    live_rsp_valid = 1'b1;
    @(negedge clk);
    live_rsp_valid = 1'b0;
    read_expect(hdr("LIVE_STATUS"), hdr("LIVE_STATUS_DONE"), "second live request done");
    write_ok(hdr("IRQ_STATUS"), hdr("IRQ_ALL"));

    // host conversion, percentile 3 is refused
    requests = 0;
    fork
      write_ok(hdr("CONV_REQ"), 32'h0000_0300 | 32'd12);
      repeat (8) begin
        @(negedge clk);
        if (host_marker_valid) requests++;
      end
    join
    check(requests == 0, "conversion of percentile 3 refused");
    fork
      write_ok(hdr("CONV_REQ"), 32'h0000_0200 | 32'd12);
      repeat (8) begin
        @(negedge clk);
        if (host_marker_valid) begin
          requests++;
          check(host_marker_stream == 12 && host_marker_pct == 2, "conversion request fields");
        end
      end
    join
    check(requests == 1, "one conversion request");
    check(conv_pulse_cycle == b_rise_cycle, "request sent in the cycle the write is answered");
    read_expect(hdr("CONV_STATUS"), hdr("CONV_STATUS_BUSY"), "conversion busy");

    // a second request while busy is refused and shows it
    fork
      write_ok(hdr("CONV_REQ"), 32'h0000_0100 | 32'd3);
      repeat (8) begin
        @(negedge clk);
        if (host_marker_valid) requests++;
      end
    join
    check(requests == 1, "second conversion request refused");
    read_expect(hdr("CONV_STATUS"), hdr("CONV_STATUS_BUSY") | hdr("CONV_STATUS_REFUSED"),
                "refusal shown while busy");
    read_expect(hdr("CONV_REQ"), 32'h0000_0200 | 32'd12, "refused request leaves the fields");
    @(negedge clk);
    host_conv.value = 46'h2345_6789_abcd;
    host_conv.overflow = 1'b1;
    host_conv_valid = 1'b1;
    @(negedge clk);
    host_conv_valid = 1'b0;
    read_expect(hdr("CONV_STATUS"), hdr("CONV_STATUS_DONE") | hdr("CONV_STATUS_REFUSED"),
                "refusal kept past the answer");
    read_expect(hdr("CONV_VALUE_LO"), 32'h6789_abcd, "conversion value low");
    read_expect(hdr("CONV_VALUE_HI"), 32'h2345, "conversion value high");
    read_expect(hdr("CONV_FLAGS"), 32'h2, "conversion flags");
    fork
      write_ok(hdr("CONV_REQ"), 32'd7);
      repeat (8) begin
        @(negedge clk);
        if (host_marker_valid) begin
          requests++;
          check(host_marker_stream == 7 && host_marker_pct == 0, "next conversion request fields");
        end
      end
    join
    check(requests == 2, "request taken after the answer");
    read_expect(hdr("CONV_STATUS"), hdr("CONV_STATUS_BUSY"), "accepted request clears the refusal");
    @(negedge clk);
    host_conv = '0;
    host_conv_valid = 1'b1;
    @(negedge clk);
    host_conv_valid = 1'b0;
    read_expect(hdr("CONV_STATUS"), hdr("CONV_STATUS_DONE"), "second conversion done");

    // results window with a slow reply, then a missing one
    write_ok(hdr("RES_ADDR"), 32'd4094);
    for (int word = 0; word < 3; word++) begin
      value[word] = $urandom;
      fork
        begin
          axil_read(hdr("RES_DATA"), data, resp);
          check(resp == Okay && data == value[word], $sformatf("results word %0d", word));
        end
        begin
          @(negedge clk);
          while (!res_rd_valid) @(negedge clk);
          check(res_rd_addr == 12'((4094 + word) % 4096), "results address");
          repeat ($urandom_range(0, 6)) @(negedge clk);
          @(negedge clk);
          res_rd_rvalid = 1'b1;
          res_rd_rtag   = res_rd_tag;
          res_rd_data   = value[word];
          @(negedge clk);
          res_rd_rvalid = 1'b0;
        end
      join
    end
    read_expect(hdr("RES_ADDR"), 1, "results address walked and wrapped");
    cycles = 0;
    fork
      axil_read(hdr("RES_DATA"), data, resp);
      while (!axil_rsp.r_valid) begin
        @(negedge clk);
        cycles++;
      end
    join
    check(resp == SlvErr && data == 0, "results read times out with an error");
    check(cycles >= 64 && cycles < 80, $sformatf("time-out after %0d cycles", cycles));
    read_expect(hdr("RES_ADDR"), 1, "results address kept on a time-out");

    // time read coherence while the time runs fast
    fork
      begin
        for (int read = 0; read < 20; read++) begin
          axil_read(hdr("TB_TIME", 0), data, resp);
          value[0] = data;
          axil_read(hdr("TB_TIME", 1), data, resp);
          value[1] = data;
          axil_read(hdr("TB_TIME", 2), data, resp);
          value[2] = data;
          seen = {value[2][15:0], value[1], value[0]};
          found = 1'b0;
          foreach (now_at[at]) if (now_at[at] == seen) found = 1'b1;
          check(found, $sformatf("time 0x%020x read coherently", seen));
        end
      end
      repeat (2000) begin
        @(negedge clk);
        tb_out.now = tb_out.now + 80'h1_8000_0001;
        now_at[cycle] = tb_out.now;
      end
    join_any
    disable fork;
  endtask

  // a word that comes back after the time-out belongs to no later read
  task automatic test_window();
    logic [31:0] data;
    logic [1:0] resp;
    logic [ResTagW-1:0] late_tag;
    logic [ResTagW-1:0] second_tag;
    logic [31:0] late_word;
    logic [31:0] word;
    int unsigned late_delay;

    model = model_reset;
    for (int round = 0; round < 8; round++) begin
      write_ok(hdr("RES_ADDR"), 32'd100 + 32'(round));
      late_word = $urandom;
      word = ~late_word;
      late_delay = $urandom_range(0, 6);
      fork
        begin
          axil_read(hdr("RES_DATA"), data, resp);
          check(resp == SlvErr && data == 0, "unanswered read ends with an error");
          axil_read(hdr("RES_DATA"), data, resp);
          check(resp == Okay && data == word, $sformatf(
                "read after a time-out got 0x%08x, expected 0x%08x", data, word));
        end
        begin
          // first read: remember its tag and stay silent past the time-out
          @(negedge clk);
          while (!res_rd_valid) @(negedge clk);
          late_tag = res_rd_tag;
          check(res_rd_addr == 12'(100 + round), "first results address");
          @(negedge clk);
          while (!res_rd_valid) @(negedge clk);
          check(res_rd_addr == 12'(100 + round), "address kept after the time-out");
          second_tag = res_rd_tag;
          check(second_tag != late_tag, "a new read gets a new tag");

          // the late word of the first read, then the answer of the second
          repeat (late_delay) @(negedge clk);
          res_rd_rvalid = 1'b1;
          res_rd_rtag   = late_tag;
          res_rd_data   = late_word;
          @(negedge clk);
          res_rd_rvalid = 1'b0;
          repeat ($urandom_range(0, 3)) @(negedge clk);
          res_rd_rvalid = 1'b1;
          res_rd_rtag   = second_tag;
          res_rd_data   = word;
          @(negedge clk);
          res_rd_rvalid = 1'b0;
        end
      join
      read_expect(hdr("RES_ADDR"), 32'd101 + 32'(round), "address advanced by the answered read");
    end
  endtask

  // bus handshake cycles: the later of AW and W, AR, and the rise of R and of apply-now
  bit aw_seen = 1'b0;
  bit w_seen = 1'b0;
  longint unsigned wr_hs_cycle = 0;
  longint unsigned ar_hs_cycle = 0;
  longint unsigned r_rise_cycle = 0;
  longint unsigned now_pulse_cycle = 0;
  logic r_valid_was = 1'b0;

  always @(posedge clk) begin
    bit aw_now;
    bit w_now;
    aw_now = axil_req.aw_valid && axil_rsp.aw_ready;
    w_now  = axil_req.w_valid && axil_rsp.w_ready;
    if ((aw_seen || aw_now) && (w_seen || w_now) && (aw_now || w_now)) begin
      wr_hs_cycle = cycle;
      aw_seen = 1'b0;
      w_seen = 1'b0;
    end else begin
      if (aw_now) aw_seen = 1'b1;
      if (w_now) w_seen = 1'b1;
    end
    if (axil_req.ar_valid && axil_rsp.ar_ready) ar_hs_cycle = cycle;
    r_valid_was <= axil_rsp.r_valid;
    if (axil_rsp.r_valid && !r_valid_was) r_rise_cycle = cycle;
    if (apply_now) now_pulse_cycle = cycle;
  end

  typedef struct {
    int unsigned addr;
    bit tracker;
    klt_cfg_addr_t cfg;
  } owner_reg_t;

  // a random owner register and the owner address the interface gives it
  function automatic owner_reg_t random_owner_reg();
    owner_reg_t  reg_entry;
    int unsigned index;
    int unsigned word;
    int unsigned pct;
    reg_entry.cfg = '0;
    unique case ($urandom_range(
        0, 4
    ))
      0: begin
        index = $urandom_range(0, NumRules - 1);
        word = $urandom_range(0, 6);
        reg_entry.addr = hdr("RULE", index, word);
        reg_entry.tracker = 1'b0;
        reg_entry.cfg.entry = 6'(index);
        reg_entry.cfg.word = 5'(word);
      end
      1: begin
        index = $urandom_range(0, NumProfiles - 1);
        do word = $urandom_range(0, 15); while (word >= 5 && word < 8);
        reg_entry.addr = hdr("PROFILE", index, word);
        reg_entry.tracker = 1'b0;
        reg_entry.cfg.space = 1'b1;
        reg_entry.cfg.entry = 6'(index);
        reg_entry.cfg.word = 5'(word);
      end
      2: begin
        index = $urandom_range(0, NumStreams - 1);
        pct = $urandom_range(0, 2);
        reg_entry.addr = hdr("THRESH_CTRL", index, pct);
        reg_entry.tracker = 1'b1;
        reg_entry.cfg.entry = 6'(index);
        reg_entry.cfg.word = 5'(2 * pct);
      end
      3: begin
        index = $urandom_range(0, NumStreams - 1);
        pct = $urandom_range(0, 2);
        reg_entry.addr = hdr("THRESH_MIN_COUNT", index, pct);
        reg_entry.tracker = 1'b1;
        reg_entry.cfg.entry = 6'(index);
        reg_entry.cfg.word = 5'(2 * pct + 1);
      end
      default: begin
        pct = $urandom_range(0, 2);
        reg_entry.addr = hdr("PCT_Q", pct);
        reg_entry.tracker = 1'b1;
        reg_entry.cfg.space = 1'b1;
        reg_entry.cfg.word = 5'(pct);
      end
    endcase
    return reg_entry;
  endfunction

  function automatic int unsigned owner_log_size(bit tracker);
    return tracker ? trk_owner.log_q.size() : flow_owner.log_q.size();
  endfunction

  task automatic owner_write_checked(owner_reg_t reg_entry, logic [31:0] data, logic [3:0] strb);
    int unsigned log_before;
    logic [1:0] resp;
    log_before = owner_log_size(reg_entry.tracker);
    axil_write(reg_entry.addr, data, strb, resp);
    check(resp == Okay, $sformatf("owner write 0x%04x answered %0d", reg_entry.addr, resp));
    check(b_rise_cycle == wr_hs_cycle + 2, $sformatf(
          "owner write 0x%04x: B %0d cycles after the handshake",
          reg_entry.addr,
          b_rise_cycle - wr_hs_cycle
          ));
    check(owner_log_size(reg_entry.tracker) == log_before + 1, "one owner access per write");
    if (owner_log_size(reg_entry.tracker) == log_before + 1) begin
      tb_regs_owner_access_t entry;
      entry = reg_entry.tracker ? trk_owner.log_q[log_before] : flow_owner.log_q[log_before];
      check(entry.write && entry.addr == reg_entry.cfg && entry.data == data && entry.strb == strb,
            $sformatf(
            "owner write 0x%04x forwarded as %0d %03x %08x %x",
            reg_entry.addr,
            entry.write,
            entry.addr,
            entry.data,
            entry.strb
            ));
      check(entry.cycle == wr_hs_cycle + 1, "owner write takes effect in the usual cycle");
    end
    model_write(reg_entry.addr, data, strb);
  endtask

  task automatic test_owner();
    owner_reg_t reg_entry;
    logic [31:0] data;
    logic [1:0] resp;
    int unsigned flow_before;
    int unsigned trk_before;
    int unsigned done_before;
    longint unsigned local_r_delay;
    logic [31:0] value_x;
    logic [31:0] value_y;
    int unsigned addr;

    model = model_reset;
    read_expect(hdr("SCRATCH"), 0, "local read");
    local_r_delay = r_rise_cycle - ar_hs_cycle;

    // forwarding with byte strobes, every owner register kind
    for (int step = 0; step < 400; step++) begin
      trk_owner.latency = $urandom_range(1, 3);
      reg_entry = random_owner_reg();
      owner_write_checked(reg_entry, $urandom, 4'($urandom));
      if ($urandom_range(0, 3) == 0) begin
        read_expect(reg_entry.addr, expected_read(reg_entry.addr), "owner read-back");
        if (!reg_entry.tracker) begin
          check(r_rise_cycle - ar_hs_cycle == local_r_delay,
                "flow table read as fast as a local one");
        end
      end
    end
    trk_owner.latency = 1;

    // the flow table holds: one write waits in the buffer, the next one holds the bus
    flow_hold = 1'b1;
    reg_entry = random_owner_reg();
    while (reg_entry.tracker) reg_entry = random_owner_reg();
    flow_before = flow_owner.log_q.size();
    axil_write(hdr("RULE", 1, 0), 32'h0000_1501, 4'hf, resp);
    check(resp == Okay && b_rise_cycle == wr_hs_cycle + 2, "buffered write answered at once");
    model_write(hdr("RULE", 1, 0), 32'h0000_1501, 4'hf);
    done_before = wr_done;
    fork
      axil_write(hdr("RULE", 1, 4), 32'h1234_5678, 4'b1100, resp);
      axil_write(hdr("SCRATCH"), 32'h0000_5a5a, 4'hf, resp);
      begin
        repeat (40) @(negedge clk);
        check(wr_done == done_before, "second write held while the buffer is full");
        check(flow_owner.log_q.size() == flow_before, "nothing reaches a holding owner");
        read_expect(hdr("IRQ_ENABLE"), 0, "local read beside a held write");
        flow_hold = 1'b0;
      end
    join
    model_write(hdr("RULE", 1, 4), 32'h1234_5678, 4'b1100);
    model_write(hdr("SCRATCH"), 32'h0000_5a5a, 4'hf);
    check(
        flow_owner.log_q.size() == flow_before + 2 &&
          flow_owner.log_q[flow_before].addr.word == 5'd0 &&
          flow_owner.log_q[flow_before+1].addr.word == 5'd4,
        "held writes reach the owner in order");
    read_expect(hdr("RULE", 1, 0), expected_read(hdr("RULE", 1, 0)), "first held write");
    read_expect(hdr("RULE", 1, 4), expected_read(hdr("RULE", 1, 4)), "second held write");

    // a read behind a held write waits for it and returns the written value
    value_x = $urandom & 32'h00ff_ff0f;
    addr = hdr("RULE", 2, 0);
    flow_hold = 1'b1;
    flow_before = flow_owner.log_q.size();
    write_ok(addr, value_x);
    model_write(addr, value_x, 4'hf);
    fork
      read_expect(addr, value_x, "read behind a held write");
      begin
        repeat (30) @(negedge clk);
        check(rd_done == rd_issued - 1, "read waits for the held write");
        flow_hold = 1'b0;
      end
    join
    check(flow_owner.log_q[flow_before].write && !flow_owner.log_q[flow_before+1].write,
          "write before the read at the owner");

    // a write after a waiting read is answered at once but reaches the owner after it
    value_y = $urandom & 32'h00ff_ff0f;
    flow_hold = 1'b1;
    flow_before = flow_owner.log_q.size();
    fork
      read_expect(addr, value_x, "read ahead of a later write");
      begin
        wait (rd_issued > rd_done && ar_hs_cycle != 0);
        repeat (3) @(negedge clk);
        write_ok(addr, value_y);
        check(b_rise_cycle == wr_hs_cycle + 2, "write behind a waiting read answered at once");
        repeat (10) @(negedge clk);
        flow_hold = 1'b0;
      end
    join
    model_write(addr, value_y, 4'hf);
    check(!flow_owner.log_q[flow_before].write && flow_owner.log_q[flow_before+1].write,
          "read before the later write at the owner");
    read_expect(addr, value_y, "later write");

    // a read and a write whose handshakes tie: the read goes first
    max_delay = 0;
    flow_hold = 1'b1;
    flow_before = flow_owner.log_q.size();
    value_x = $urandom & 32'h00ff_ff0f;
    fork
      write_ok(addr, value_x);
      read_expect(addr, value_y, "read tied with a write");
      begin
        repeat (20) @(negedge clk);
        flow_hold = 1'b0;
      end
    join
    check(ar_hs_cycle == wr_hs_cycle, "read and write handshakes tie");
    check(!flow_owner.log_q[flow_before].write && flow_owner.log_q[flow_before+1].write,
          "tied read before the write at the owner");
    model_write(addr, value_x, 4'hf);
    max_delay   = 2;

    // unused words: SLVERR and no owner access
    flow_before = flow_owner.log_q.size();
    trk_before  = trk_owner.log_q.size();
    for (int step = 0; step < 40; step++) begin
      unique case ($urandom_range(
          0, 2
      ))
        0: addr = hdr("RULE", $urandom_range(0, NumRules - 1), 7);
        1: addr = hdr("PROFILE", $urandom_range(0, NumProfiles - 1), $urandom_range(5, 7));
        default:
        addr = hdr("THRESH_CTRL", $urandom_range(0, NumStreams - 1), 3) + 4 * $urandom_range(0, 1);
      endcase
      axil_write(addr, $urandom, 4'hf, resp);
      check(resp == SlvErr, $sformatf("unused word 0x%04x written with %0d", addr, resp));
      axil_read(addr, data, resp);
      check(resp == SlvErr && data == 0, $sformatf("unused word 0x%04x read with %0d", addr, resp));
    end

    // entries beyond the configuration's counts
    for (int index = NumRules; index < 64; index++) begin
      axil_write(hdr("RULE", index, 0), $urandom, 4'hf, resp);
      check(resp == SlvErr, "rule beyond the count written");
      axil_read(hdr("RULE", index, 6), data, resp);
      check(resp == SlvErr && data == 0, "rule beyond the count read");
    end
    for (int index = NumProfiles; index < 8; index++) begin
      axil_write(hdr("PROFILE", index, 1), $urandom, 4'hf, resp);
      check(resp == SlvErr, "profile beyond the count written");
      axil_read(hdr("PROFILE", index, 9), data, resp);
      check(resp == SlvErr && data == 0, "profile beyond the count read");
    end
    for (int index = NumStreams; index < 64; index++) begin
      axil_write(hdr("THRESH_CTRL", index, 1), $urandom, 4'hf, resp);
      check(resp == SlvErr, "threshold beyond the count written");
      axil_read(hdr("THRESH_MIN_COUNT", index, 2), data, resp);
      check(resp == SlvErr && data == 0, "threshold beyond the count read");
    end
    check(flow_owner.log_q.size() == flow_before && trk_owner.log_q.size() == trk_before,
          "no owner access for an unmapped word");

    // apply and apply-now pulses around owner writes
    write_ok(hdr("CTRL"), hdr("CTRL_APPLY_NOW"));
    repeat (2) @(negedge clk);
    check(now_pulse_cycle == wr_hs_cycle + 2, "apply-now pulse in the cycle after the write");
    write_ok(hdr("CTRL"), hdr("CTRL_APPLY"));
    check(apply_pending, "apply pending");
    pulse_boundary(1'b1);
    check(!apply_pending, "pending cleared by the boundary");
    check_all(1'b0);
  endtask

  // port groups
  task automatic read_counter(input field_t field, output longint unsigned count);
    logic [31:0] data;
    logic [ 1:0] resp;
    axil_read(hdr("CNT", field_index(field)), data, resp);
    check(resp == Okay, $sformatf("counter %0d answered %0d", field_index(field), resp));
    count = longint'(data);
  endtask

  task automatic group_mode_write(input logic [31:0] data, input logic [1:0] expected,
                                  input string what);
    write_ok(hdr("PORT_GROUP_MODE"), data);
    read_expect(hdr("PORT_GROUP_MODE"), 32'(expected), what);
    check(group_mode_req == expected, $sformatf(
          "%s: request 0x%0x, expected 0x%0x", what, group_mode_req, expected));
  endtask

  task automatic test_groups();
    int unsigned mode_addr;
    int unsigned status_addr;
    int unsigned port;
    logic [1:0] other;
    logic [1:0] own;
    logic [1:0] resp;
    logic [31:0] data;
    longint unsigned prior[9];
    longint unsigned after;
    longint unsigned neighbour[9];
    int unsigned lane_bytes;
    int unsigned slot_bytes[2];
    int unsigned step;
    int unsigned sub;
    field_t field;
    field_t lane_field;
    field_t slot_field[2];
    bit seen_b;
    bit seen_r;

    model = model_reset;
    mode_addr = hdr("PORT_GROUP_MODE");
    status_addr = hdr("PORT_GROUP_STATUS");

    // written while every port of the group is disabled
    read_expect(mode_addr, 0, "group mode after reset");
    check(group_mode_req == '0, "no 100G request after reset");
    group_mode_write('1, 2'b11, "both groups requested with all ports disabled");
    group_mode_write(0, 2'b00, "both groups back to 25G");
    axil_write(mode_addr, 32'h3, 4'b0000, resp);
    read_expect(mode_addr, 0, "mode write without strobes");
    axil_write(mode_addr, 32'h2, 4'b0001, resp);
    read_expect(mode_addr, 32'h2, "mode write with the low strobe");
    group_mode_write(0, 2'b00, "both groups back to 25G");

    // one enabled port of a group keeps that group's bit, the other group's bit follows
    max_delay = 0;
    for (int group = 0; group < int'(PortGroups); group++) begin
      for (int lane = 0; lane < int'(GroupLanes); lane++) begin
        port  = hdr("PORT_GROUP_PORT", group) + lane;
        own   = 2'(hdr("PORT_GROUP_BIT", group));
        other = 2'(hdr("PORT_GROUP_BIT", 1 - group));
        write_ok(hdr("PORT_CTRL", port), 1);
        group_mode_write('1, other, $sformatf("set with port %0d enabled", port));
        group_mode_write(0, 2'b00, $sformatf("cleared with port %0d enabled", port));
        write_ok(hdr("PORT_CTRL", port), 0);
        group_mode_write('1, 2'b11, $sformatf("set right after port %0d was disabled", port));
        write_ok(hdr("PORT_CTRL", port), 1);
        group_mode_write(0, own, $sformatf("clear with port %0d enabled", port));
        write_ok(hdr("PORT_CTRL", port), 0);
        group_mode_write(0, 2'b00, $sformatf("clear right after port %0d was disabled", port));
      end
    end
    max_delay = 2;

    // status follows the mode in effect
    for (int value = 0; value < 4; value++) begin
      group_mode = 2'(value);
      read_expect(status_addr, 32'(value), "group status");
    end

    // the read samples the status in the cycle after its address handshake
    @(negedge clk);
    group_mode = 2'b01;
    axil_req.ar.addr = status_addr;
    axil_req.ar_valid = 1'b1;
    check(axil_rsp.ar_ready, "read channel idle");
    @(negedge clk);
    axil_req.ar_valid = 1'b0;
    group_mode = 2'b10;
    @(negedge clk);
    group_mode = 2'b11;
    axil_req.r_ready = 1'b1;
    while (!axil_rsp.r_valid) @(negedge clk);
    check(axil_rsp.r_data == 32'h2 && axil_rsp.r_resp == Okay, $sformatf(
          "status sampled in the cycle after the handshake: 0x%08x", axil_rsp.r_data));
    @(negedge clk);
    axil_req.r_ready = 1'b0;

    // the lane front end and both wide slots of a group in one cycle
    for (int group = 0; group < int'(PortGroups); group++) begin
      port = hdr("PORT_GROUP_PORT", group);
      for (int item = 0; item < 9; item++) begin
        read_counter('{"fe", port, item}, prior[item]);
        read_counter('{"fe", port + 1, item}, neighbour[item]);
      end
      lane_bytes = $urandom_range(64, 16383);
      slot_bytes[0] = $urandom_range(64, 16383);
      slot_bytes[1] = $urandom_range(64, 16383);
      @(negedge clk);
      for (int item = 0; item < 9; item++) begin
        drive_field('{"fe", port, item}, item == 1 ? lane_bytes : 1);
        drive_field('{"wide", 2 * group, item}, item == 1 ? slot_bytes[0] : 1);
        drive_field('{"wide", 2 * group + 1, item}, item == 1 ? slot_bytes[1] : 1);
      end
      @(negedge clk);
      for (int item = 0; item < 9; item++) begin
        drive_field('{"fe", port, item}, 0);
        drive_field('{"wide", 2 * group, item}, 0);
        drive_field('{"wide", 2 * group + 1, item}, 0);
      end

      // then each wide slot alone, in a cycle of its own
      for (int slot = 0; slot < 2; slot++) begin
        @(negedge clk);
        drive_field('{"wide", 2 * group + slot, 0}, 1);
        drive_field('{"wide", 2 * group + slot, 1}, 100 + slot);
        @(negedge clk);
        drive_field('{"wide", 2 * group + slot, 0}, 0);
        drive_field('{"wide", 2 * group + slot, 1}, 0);
      end
      repeat (2) @(negedge clk);
      for (int item = 0; item < 9; item++) begin
        read_counter('{"fe", port, item}, after);
        if (item == 0) begin
          check(after == prior[item] + 5, $sformatf(
                "port %0d frames %0d, expected %0d", port, after, prior[item] + 5));
        end else if (item == 1) begin
          check(after == prior[item] + lane_bytes + slot_bytes[0] + slot_bytes[1] + 201, $sformatf(
                "port %0d bytes %0d, expected %0d",
                port,
                after,
                prior[item] + lane_bytes + slot_bytes[0] + slot_bytes[1] + 201
                ));
        end else begin
          check(after == prior[item] + 3, $sformatf(
                "port %0d item %0d is %0d, expected %0d", port, item, after, prior[item] + 3));
        end
        read_counter('{"fe", port + 1, item}, after);
        check(after == neighbour[item], $sformatf(
              "port %0d item %0d counted the wide front end", port + 1, item));
      end
    end

    // dealer counters of both groups in one cycle
    for (int group = 0; group < int'(PortGroups); group++) begin
      read_counter('{"deal_drop", group, 0}, prior[group]);
    end
    for (int parser = 0; parser < int'(NumPorts); parser++) begin
      read_counter('{"dealt", parser, 0}, neighbour[parser]);
    end
    @(negedge clk);
    deal_cnt[0].drop  = 1'b1;
    deal_cnt[0].dealt = 4'b1111;
    deal_cnt[1].dealt = 4'b0101;
    @(negedge clk);
    deal_cnt[1].drop = 1'b1;
    deal_cnt[0] = '0;
    deal_cnt[1].dealt = 4'b0100;
    @(negedge clk);
    deal_cnt = '0;
    repeat (2) @(negedge clk);
    read_counter('{"deal_drop", 0, 0}, after);
    check(after == prior[0] + 1, "group 0 drops");
    read_counter('{"deal_drop", 1, 0}, after);
    check(after == prior[1] + 1, "group 1 drops");
    for (int parser = 0; parser < int'(NumPorts); parser++) begin
      step = parser < 4 ? 1 : (parser == 4 ? 1 : (parser == 6 ? 2 : 0));
      read_counter('{"dealt", parser, 0}, after);
      check(after == neighbour[parser] + step, $sformatf(
            "frames dealt to parser %0d: %0d, expected %0d", parser, after, neighbour[parser] + step
            ));
    end

    // a subtract meets an increment, since the increments run in every cycle around it
    for (int target = 0; target < 3; target++) begin
      case (target)
        0: field = '{"deal_drop", 1, 0};
        1: field = '{"dealt", 6, 0};
        default: field = '{"wide", 1, 1};
      endcase
      lane_field = '{"fe", hdr("PORT_GROUP_PORT", 0), 1};
      slot_field[0] = '{"wide", 0, 1};
      slot_field[1] = '{"wide", 1, 1};
      step = target == 2 ? 3 * 1000 : 1;
      read_counter(field, prior[0]);
      sub = 32'(prior[0]) + 5 * step;
      fork
        begin
          repeat (60) begin
            @(negedge clk);
            if (target == 2) begin
              drive_field(lane_field, 1000);
              drive_field(slot_field[0], 1000);
              drive_field(slot_field[1], 1000);
            end else begin
              drive_field(field, 1);
            end
          end
          @(negedge clk);
          drive_field(field, 0);
          drive_field(lane_field, 0);
          drive_field(slot_field[0], 0);
          drive_field(slot_field[1], 0);
        end
        begin
          repeat (10) @(negedge clk);
          write_ok(hdr("CNT", field_index(field)), sub);
        end
      join
      repeat (3) @(negedge clk);
      read_counter(field, after);
      check(after == prior[0] + 60 * step - sub, $sformatf(
            "counter %0d after a subtract under increments: %0d, expected %0d",
            field_index(
                field
            ),
            after,
            prior[0] + 60 * step - sub
            ));
    end

    // first cycle after a reset: a mode write and a status read start together
    group_mode_write('1, 2'b11, "both groups requested before the reset");
    group_mode = 2'b01;
    @(negedge clk);
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    check(group_mode_req == '0, "mode request cleared in reset");
    rst_n = 1'b1;
    axil_req.aw.addr = mode_addr;
    axil_req.aw_valid = 1'b1;
    axil_req.w.data = 32'h2;
    axil_req.w.strb = 4'hf;
    axil_req.w_valid = 1'b1;
    axil_req.ar.addr = status_addr;
    axil_req.ar_valid = 1'b1;
    @(negedge clk);
    check(dut.aw_held_q && dut.w_held_q && dut.rd_state_q != 0,
          "mode write and status read accepted in the first cycle after reset");
    axil_req.aw_valid = 1'b0;
    axil_req.w_valid = 1'b0;
    axil_req.ar_valid = 1'b0;
    axil_req.b_ready = 1'b1;
    axil_req.r_ready = 1'b1;
    seen_b = 1'b0;
    seen_r = 1'b0;
    for (int wait_cycle = 0; wait_cycle < 20 && !(seen_b && seen_r); wait_cycle++) begin
      if (axil_rsp.b_valid) begin
        seen_b = 1'b1;
        check(axil_rsp.b_resp == Okay, "first-cycle mode write answered OKAY");
      end
      if (axil_rsp.r_valid) begin
        seen_r = 1'b1;
        data   = axil_rsp.r_data;
        check(data == 32'h1 && axil_rsp.r_resp == Okay, $sformatf(
              "first-cycle status read gave 0x%08x", data));
      end
      @(negedge clk);
    end
    check(seen_b && seen_r, "first-cycle accesses answered");
    axil_req.b_ready = 1'b0;
    axil_req.r_ready = 1'b0;
    check(group_mode_req == 2'b10, "first-cycle mode write reached the groups");
    read_expect(mode_addr, 32'h2, "first-cycle mode write");
  endtask

  task automatic test_reset();
    logic [31:0] data;
    logic [ 1:0] resp;

    model = model_reset;
    write_ok(hdr("SCRATCH"), 32'h5a5a_0001);

    // write interrupted after its address was taken
    @(negedge clk);
    axil_req.aw.addr  = hdr("SCRATCH");
    axil_req.aw_valid = 1'b1;
    @(negedge clk);
    axil_req.aw_valid = 1'b0;
    @(negedge clk);
    rst_n = 1'b0;
    @(negedge clk);
    check(!axil_rsp.aw_ready && !axil_rsp.w_ready && !axil_rsp.b_valid,
          "write side quiet in reset");
    axil_req.w.data  = 32'hdead_beef;
    axil_req.w.strb  = 4'hf;
    axil_req.w_valid = 1'b1;
    repeat (2) @(negedge clk);
    check(!axil_rsp.w_ready, "w not taken in reset");
    axil_req.w_valid = 1'b0;

    // first cycle after the release: a write and a read start together
    rst_n = 1'b1;
    axil_req.aw.addr = hdr("TB_SLEW_CYCLES");
    axil_req.aw_valid = 1'b1;
    axil_req.w.data = 32'h0bad_cafe;
    axil_req.w_valid = 1'b1;
    axil_req.ar.addr = hdr("SCRATCH");
    axil_req.ar_valid = 1'b1;
    @(negedge clk);
    check(dut.aw_held_q && dut.w_held_q && dut.rd_state_q != 0,
          "write and read accepted in the first cycle after reset");
    axil_req.aw_valid = 1'b0;
    axil_req.w_valid  = 1'b0;
    axil_req.ar_valid = 1'b0;
    axil_req.b_ready  = 1'b1;
    axil_req.r_ready  = 1'b1;
    while (!axil_rsp.r_valid) @(negedge clk);
    check(axil_rsp.r_data == 0 && axil_rsp.r_resp == Okay, "scratch back at reset value");
    @(negedge clk);
    axil_req.b_ready = 1'b0;
    axil_req.r_ready = 1'b0;
    model[hdr("TB_SLEW_CYCLES")] = 32'h0bad_cafe;
    check_all(1'b0);

    // read interrupted while its response waits
    write_ok(hdr("SCRATCH"), 32'h1);
    @(negedge clk);
    axil_req.ar.addr  = hdr("SCRATCH");
    axil_req.ar_valid = 1'b1;
    @(negedge clk);
    axil_req.ar_valid = 1'b0;
    repeat (4) @(negedge clk);
    check(axil_rsp.r_valid, "read response waiting");
    do_reset();
    check(!axil_rsp.r_valid, "read response dropped by the reset");
    model[hdr("TB_SLEW_CYCLES")] = 0;
    check_all(1'b0);
  endtask

  `include "regs_inline.svh"

  // run
  string test_name;

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!$value$plusargs("test=%s", test_name)) test_name = "basic";
    idle_inputs();
    build_table();
    model_reset = model;
    link_start();
    do_reset();
    case (test_name)
      "basic": test_basic();
      "counters": test_counters();
      "counters_model": test_counters_model();
      "apply": test_apply();
      "corr": test_corr();
      "irq": test_irq();
      "host": test_host();
      "window": test_window();
      "reset": test_reset();
      "owner": test_owner();
      "groups": test_groups();
      "inline_write": test_inline_write();
      "inline_link_reset": test_inline_link_reset();
      "inline_rst": test_inline_rst();
      "inline_counters": test_inline_counters();
      "inline_irq": test_inline_irq();
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    repeat (4) @(negedge clk);
    $display("%0d checks, %0d errors", checks, errors);
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $fatal(1, "test %s failed", test_name);
    end
    $finish;
  end

  initial begin
    #20000000;
    $display("TEST FAILED");
    $fatal(1, "time-out");
  end

endmodule
