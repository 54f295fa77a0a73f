module klt_export_formal
  import klt_pkg::*;
#(
    parameter int unsigned MaxBurst = 4,
    parameter int unsigned MaxOutstanding = 4,
    parameter int unsigned MaxSizeLog2 = 3,
    parameter bit SlowRestart = 1'b0
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic             [2:0]               enable_i,
    input  logic             [2:0][AxiAddrW-1:0] base_i,
    input  logic             [2:0][         4:0] size_log2_i,
    input  logic             [2:0][        31:0] consumer_i,
    input  logic                                 rec_valid_i,
    input  logic                                 snap_valid_i,
    input  logic                                 alarm_valid_i,
    input  logic             [7:0]               tag_i,
    input  logic                                 aw_ready_i,
    input  logic                                 w_ready_i,
    input  logic                                 b_valid_i,
    input  logic             [1:0]               b_ring_i,
    input  logic             [1:0]               b_resp_i,
    output klt_axi_req_t                         axi_req_o,
    output klt_ring_status_t [2:0]               status_o,
    output logic                                 snap_ready_o,
    output logic             [2:0]               b_allowed_o
);

  localparam int unsigned NumRings = 3;
  localparam int unsigned PageBytes = 4096;
  localparam int unsigned BeatBytes = 32;
  localparam int unsigned LenQueue = MaxOutstanding + 1;
  localparam int unsigned QueueW = $clog2(LenQueue + 1);
  localparam logic [1:0] RespOkay = 2'b00;

  function automatic klt_cfg_t small_cfg();
    klt_cfg_t cfg;
    cfg = KltCfgFull;
    cfg.RecordFifoDepth = 4;
    cfg.AlarmFifoDepth = 2;
    cfg.AxiMaxBurst = MaxBurst;
    cfg.AxiMaxOutstanding = MaxOutstanding;
    return cfg;
  endfunction

  localparam klt_cfg_t Cfg = small_cfg();

  klt_export_cfg_t cfg;
  klt_record_t rec;
  klt_snap_beat_t snap;
  klt_alarm_t alarm;
  klt_axi_rsp_t rsp;
  logic idle;
  logic [2:0] error;
  klt_export_cnt_t cnt;

  always_comb begin
    cfg = '0;
    for (int r = 0; r < NumRings; r++) begin
      cfg.ring[r].base = base_i[r];
      cfg.ring[r].size_log2 = size_log2_i[r];
      cfg.ring[r].enable = enable_i[r];
      cfg.ring[r].consumer = consumer_i[r];
    end
    cfg.kind_en = '1;
    cfg.outcome_en = '1;
    rec = '0;
    rec.ident[7:0] = tag_i;
    snap = '0;
    snap.data[7:0] = tag_i;
    alarm = '0;
    alarm.ident[7:0] = tag_i;
    rsp = '0;
    rsp.aw_ready = aw_ready_i;
    rsp.w_ready = w_ready_i;
    rsp.b_valid = b_valid_i;
    rsp.b_id = AxiIdW'(b_ring_i);
    rsp.b_resp = b_resp_i;
  end

  klt_export #(
      .Cfg(Cfg)
  ) u_export (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cfg_i        (cfg),
      .rec_valid_i  (rec_valid_i),
      .rec_i        (rec),
      .snap_valid_i (snap_valid_i),
      .snap_ready_o (snap_ready_o),
      .snap_i       (snap),
      .alarm_valid_i(alarm_valid_i),
      .alarm_i      (alarm),
      .axi_req_o    (axi_req_o),
      .axi_rsp_i    (rsp),
      .status_o     (status_o),
      .idle_o       (idle),
      .error_o      (error),
      .cnt_o        (cnt)
  );

  // handshakes
  logic aw_fire;
  logic w_fire;
  logic b_fire;
  logic [1:0] aw_ring;
  logic [4:0] aw_beats;

  assign aw_fire  = axi_req_o.aw_valid && aw_ready_i;
  assign w_fire   = axi_req_o.w_valid && w_ready_i;
  assign b_fire   = b_valid_i && axi_req_o.b_ready;
  assign aw_ring  = axi_req_o.aw.id[1:0];
  assign aw_beats = 5'(axi_req_o.aw.len) + 5'd1;

  // held payloads of the previous cycle
  logic aw_stall_q;
  logic w_stall_q;
  klt_axi_ax_t aw_prev_q;
  klt_axi_w_t w_prev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_stall_q <= 1'b0;
      w_stall_q  <= 1'b0;
    end else begin
      aw_stall_q <= axi_req_o.aw_valid && !aw_ready_i;
      w_stall_q  <= axi_req_o.w_valid && !w_ready_i;
    end
  end

  always_ff @(posedge clk_i) begin
    aw_prev_q <= axi_req_o.aw;
    w_prev_q  <= axi_req_o.w;
  end

  // data bursts against the accepted addresses, in order; data may lead its address by one burst
  logic [LenQueue-1:0][4:0] wlen_q;
  logic [QueueW-1:0] wlen_count_q;
  logic [4:0] beat_q;
  logic w_ahead_q;
  logic [4:0] w_expect;
  logic w_known;
  logic w_last_beat;

  always_comb begin
    w_known = (wlen_count_q != '0) || (axi_req_o.aw_valid && !w_ahead_q);
    w_expect = (wlen_count_q != '0) ? wlen_q[0] : aw_beats;
    w_last_beat = (beat_q + 5'd1 == w_expect);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wlen_count_q <= '0;
      beat_q <= '0;
      w_ahead_q <= 1'b0;
    end else begin
      logic pop_len;
      logic push_len;
      logic lead_done;
      lead_done = w_fire && w_last_beat && (wlen_count_q == '0);
      pop_len   = w_fire && w_last_beat && (wlen_count_q != '0);
      push_len  = aw_fire && !w_ahead_q && !lead_done;
      if (w_fire) beat_q <= w_last_beat ? '0 : beat_q + 5'd1;
      if (aw_fire) w_ahead_q <= 1'b0;
      else if (lead_done) w_ahead_q <= 1'b1;
      for (int i = 0; i < LenQueue; i++) begin
        logic [QueueW-1:0] slot;
        slot = wlen_count_q - QueueW'(pop_len);
        if (pop_len && i < LenQueue - 1) wlen_q[i] <= wlen_q[i+1];
        if (push_len && i == int'(slot)) wlen_q[i] <= aw_beats;
      end
      wlen_count_q <= wlen_count_q + QueueW'(push_len) - QueueW'(pop_len);
    end
  end

  // bursts whose address and data are both done, by ring in completion order
  logic [LenQueue-1:0][1:0] order_q;
  logic [QueueW-1:0] order_count_q;
  logic [QueueW:0] aw_done_q;
  logic [QueueW:0] w_done_q;
  logic [2:0][QueueW-1:0] ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      order_count_q <= '0;
      aw_done_q <= '0;
      w_done_q <= '0;
      ready_q <= '0;
    end else begin
      logic push_order;
      logic pop_order;
      logic [QueueW:0] aw_next;
      logic [QueueW:0] w_next;
      logic [QueueW:0] low;
      push_order = aw_fire;
      pop_order = 1'b0;
      aw_next = aw_done_q + (QueueW + 1)'(aw_fire);
      w_next = w_done_q + (QueueW + 1)'(w_fire && w_last_beat);
      low = (aw_next < w_next) ? aw_next : w_next;
      if (low != '0) pop_order = 1'b1;
      aw_done_q <= aw_next - (pop_order ? (QueueW + 1)'(1) : '0);
      w_done_q  <= w_next - (pop_order ? (QueueW + 1)'(1) : '0);
      for (int i = 0; i < LenQueue; i++) begin
        logic [QueueW-1:0] slot;
        slot = order_count_q - QueueW'(pop_order);
        if (pop_order && i < LenQueue - 1) order_q[i] <= order_q[i+1];
        if (push_order && i == int'(slot)) order_q[i] <= aw_ring;
      end
      order_count_q <= order_count_q + QueueW'(push_order) - QueueW'(pop_order);
      for (int r = 0; r < NumRings; r++) begin
        logic [1:0] done_ring;
        done_ring = (order_count_q != '0) ? order_q[0] : aw_ring;
        ready_q[r] <= ready_q[r] + QueueW'(pop_order && done_ring == 2'(r)) -
            QueueW'(b_fire && b_ring_i == 2'(r));
      end
    end
  end

  for (genvar r = 0; r < NumRings; r++) begin : g_allowed
    assign b_allowed_o[r] = (ready_q[r] != '0);
  end

  // the block registers write responses at its edge, so the ring model takes them a cycle late
  logic b_fire_q;
  logic [1:0] b_ring_q;
  logic [1:0] b_resp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) b_fire_q <= 1'b0;
    else b_fire_q <= b_fire;
  end

  always_ff @(posedge clk_i) begin
    b_ring_q <= b_ring_i;
    b_resp_q <= b_resp_i;
  end

  // ring model: next entry to write, producer and the lengths of outstanding bursts
  logic [2:0][31:0] index_q;
  logic [2:0][31:0] producer_q;
  logic [2:0] flushing_q;
  logic [2:0][LenQueue-1:0][4:0] blen_q;
  logic [2:0][QueueW-1:0] blen_count_q;
  logic [QueueW:0] outstanding_q;

  for (genvar r = 0; r < NumRings; r++) begin : g_ring
    logic issue;
    logic respond;
    logic okay;
    logic drained;

    // a burst counts as outstanding from the cycle its address is presented
    assign drained = (blen_count_q[r] == '0) && !(axi_req_o.aw_valid && aw_ring == 2'(r));
    assign issue = aw_fire && aw_ring == 2'(r);
    assign respond = b_fire_q && b_ring_q == 2'(r);
    assign okay = respond && b_resp_q == RespOkay && !flushing_q[r];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        index_q[r] <= '0;
        producer_q[r] <= '0;
        flushing_q[r] <= 1'b0;
        blen_count_q[r] <= '0;
      end else begin
        if (issue) index_q[r] <= index_q[r] + 32'(aw_beats);
        else if (flushing_q[r] && drained) index_q[r] <= producer_q[r];
        if (okay) producer_q[r] <= producer_q[r] + 32'(blen_q[r][0]);
        if (respond && b_resp_q != RespOkay && !flushing_q[r]) flushing_q[r] <= 1'b1;
        else if (flushing_q[r] && drained) flushing_q[r] <= 1'b0;
        for (int i = 0; i < LenQueue; i++) begin
          logic [QueueW-1:0] slot;
          slot = blen_count_q[r] - QueueW'(respond);
          if (respond && i < LenQueue - 1) blen_q[r][i] <= blen_q[r][i+1];
          if (issue && i == int'(slot)) blen_q[r][i] <= aw_beats;
        end
        blen_count_q[r] <= blen_count_q[r] + QueueW'(issue) - QueueW'(respond);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) outstanding_q <= '0;
    else outstanding_q <= outstanding_q + (QueueW + 1)'(aw_fire) - (QueueW + 1)'(b_fire);
  end

  // checks on the address of a burst
  logic [31:0] ring_size;
  logic [31:0] ring_offset;
  logic [AxiAddrW-1:0] expect_addr;
  logic [12:0] page_end;

  always_comb begin
    ring_size = 32'd1 << size_log2_i[aw_ring];
    ring_offset = index_q[aw_ring] & (ring_size - 32'd1);
    expect_addr = base_i[aw_ring] + AxiAddrW'({ring_offset, 5'b0});
    page_end = 13'(axi_req_o.aw.addr[11:0]) + 13'({aw_beats, 5'b0});
  end

  logic chk_aw_held;
  logic chk_w_held;
  logic chk_len;
  logic chk_page;
  logic chk_ring_end;
  logic chk_space;
  logic chk_addr;
  logic chk_outstanding;
  logic chk_w_known;
  logic chk_w_last;
  logic chk_producer;

  always_comb begin
    chk_aw_held = !aw_stall_q || (axi_req_o.aw_valid && axi_req_o.aw == aw_prev_q);
    chk_w_held = !w_stall_q || (axi_req_o.w_valid && axi_req_o.w == w_prev_q);
    chk_len = !axi_req_o.aw_valid || (axi_req_o.aw.len < 8'(MaxBurst));
    chk_page = !axi_req_o.aw_valid || (page_end <= 13'(PageBytes));
    chk_ring_end = !aw_fire || (ring_offset + 32'(aw_beats) <= ring_size);
    chk_space = !aw_fire || (index_q[aw_ring] + 32'(aw_beats) - consumer_i[aw_ring] <= ring_size);
    chk_addr = !aw_fire || (axi_req_o.aw.addr == expect_addr);
    chk_outstanding = (outstanding_q + (QueueW + 1)'(axi_req_o.aw_valid) <= (QueueW + 1)'(MaxOutstanding));
    chk_w_known = !axi_req_o.w_valid || w_known;
    chk_w_last = !w_fire || (axi_req_o.w.last == w_last_beat);
    chk_producer = 1'b1;
    for (int r = 0; r < NumRings; r++) begin
      if (status_o[r].producer != producer_q[r]) chk_producer = 1'b0;
    end
  end

  // environment: the host and the interconnect
  logic [2:0][AxiAddrW-1:0] base_q;
  logic [2:0][4:0] size_q;
  logic [2:0][31:0] consumer_q;
  logic [2:0] enable_q;
  logic [2:0] flushed_q;
  logic started_q;
  logic env_restart;
  logic env_settings;
  logic env_consumer;
  logic env_response;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) started_q <= 1'b0;
    else started_q <= 1'b1;
  end

  always_ff @(posedge clk_i) begin
    base_q <= base_i;
    size_q <= size_log2_i;
    consumer_q <= consumer_i;
    enable_q <= enable_i;
    flushed_q <= flushing_q;
  end

  always_comb begin
    env_settings = 1'b1;
    env_consumer = 1'b1;
    for (int r = 0; r < NumRings; r++) begin
      logic [31:0] size;
      size = 32'd1 << size_log2_i[r];
      if (base_i[r][4:0] != '0 || size_log2_i[r] > 5'(MaxSizeLog2)) env_settings = 1'b0;
      if (status_o[r].producer - consumer_i[r] > size) env_consumer = 1'b0;

      // The block registers cfg_i also in reset and acts on the last reset cycle's copy, so
      // that cycle is held to the host's rules as well.
      if (base_i[r] != base_q[r] || size_log2_i[r] != size_q[r]) env_settings = 1'b0;
      if (!started_q && 32'd0 - consumer_q[r] > size) env_consumer = 1'b0;
      if (consumer_i[r] - consumer_q[r] > status_o[r].producer - consumer_q[r]) env_consumer = 1'b0;
    end
    env_restart = !SlowRestart || !started_q || ((enable_i & ~enable_q & (flushing_q | flushed_q)) == '0);
    env_response = !b_valid_i || (axi_req_o.b_ready && b_ring_i < 2'd3 && b_allowed_o[b_ring_i]);
  end

`ifdef FORMAL
  logic init_q = 1'b0;

  always_ff @(posedge clk_i) init_q <= 1'b1;

  assume property (@(posedge clk_i) init_q || !rst_ni);
  assume property (@(posedge clk_i) !rst_ni || env_settings);
  assume property (@(posedge clk_i) !rst_ni || env_consumer);
  assume property (@(posedge clk_i) !rst_ni || env_response);
  assume property (@(posedge clk_i) !rst_ni || env_restart);

  assert property (@(posedge clk_i) !rst_ni || chk_aw_held);
  assert property (@(posedge clk_i) !rst_ni || chk_w_held);
  assert property (@(posedge clk_i) !rst_ni || chk_len);
  assert property (@(posedge clk_i) !rst_ni || chk_page);
  assert property (@(posedge clk_i) !rst_ni || chk_ring_end);
  assert property (@(posedge clk_i) !rst_ni || chk_space);
  assert property (@(posedge clk_i) !rst_ni || chk_addr);
  assert property (@(posedge clk_i) !rst_ni || chk_outstanding);
  assert property (@(posedge clk_i) !rst_ni || chk_w_known);
  assert property (@(posedge clk_i) !rst_ni || chk_w_last);
  assert property (@(posedge clk_i) !rst_ni || chk_producer);
`else
  m_settings :
  assume property (@(posedge clk_i) disable iff (!rst_ni) env_settings);
  m_consumer :
  assume property (@(posedge clk_i) disable iff (!rst_ni) env_consumer);
  m_response :
  assume property (@(posedge clk_i) disable iff (!rst_ni) env_response);
  m_restart :
  assume property (@(posedge clk_i) disable iff (!rst_ni) env_restart);

  a_aw_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_req_o.aw_valid && !aw_ready_i |=> axi_req_o.aw_valid && $stable(
      axi_req_o.aw
  ));
  a_w_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_req_o.w_valid && !w_ready_i |=> axi_req_o.w_valid && $stable(
      axi_req_o.w
  ));
  a_len :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_req_o.aw_valid |-> axi_req_o.aw.len < 8'(MaxBurst));
  a_page :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_req_o.aw_valid |-> page_end <= 13'(PageBytes));
  a_ring_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      aw_fire |-> ring_offset + 32'(aw_beats) <= ring_size);
  a_space :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      aw_fire |-> index_q[aw_ring] + 32'(aw_beats) - consumer_i[aw_ring] <= ring_size);
  a_addr :
  assert property (@(posedge clk_i) disable iff (!rst_ni) aw_fire |-> axi_req_o.aw.addr == expect_addr);
  a_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni) chk_outstanding);
  a_w_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) axi_req_o.w_valid |-> w_known);
  a_w_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_fire |-> axi_req_o.w.last == w_last_beat);
  a_producer :
  assert property (@(posedge clk_i) disable iff (!rst_ni) chk_producer);
`endif

endmodule
