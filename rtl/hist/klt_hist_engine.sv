module klt_hist_engine
  import klt_pkg::*;
  import klt_hist_pkg::*;
#(
    parameter klt_cfg_t Cfg = KltCfgFull
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         in_valid_i,
    input  klt_binned_t                  in_i,
    input  logic           [       31:0] snap_timeout_i,
    input  logic                         probe_valid_i,
    output logic                         probe_ready_o,
    input  klt_probe_t                   probe_i,
    output logic                         hupd_valid_o,
    output klt_hupd_t                    hupd_o,
    output logic                         snap_rd_valid_o,
    output logic           [StreamW-1:0] snap_rd_stream_o,
    input  logic                         snap_rd_rvalid_i,
    input  klt_pct_snap_t                snap_rd_data_i,
    output logic                         scan_valid_o,
    input  logic                         scan_ready_i,
    output klt_scan_res_t                scan_o,
    input  logic                         conv_valid_i,
    input  klt_conv_res_t                conv_i,
    output logic                         snap_valid_o,
    input  logic                         snap_ready_i,
    output klt_snap_beat_t               snap_o,
    input  logic                         live_req_valid_i,
    input  logic           [StreamW-1:0] live_req_stream_i,
    output logic                         live_rsp_valid_o,
    output klt_stats_t                   live_rsp_o,
    output logic                         init_done_o,
    output klt_hist_cnt_t                cnt_o
);

  localparam int unsigned NumStreams = Cfg.NumStreams;
  localparam int unsigned BankDepth = NumStreams * WordsPerStream / 2;
  localparam int unsigned IndexW = $clog2(BankDepth);
  localparam int unsigned RamLatency = klt_ram_latency(BankDepth, WordW);
  localparam int unsigned QueueDepth = Cfg.HistQueueDepth;
  localparam int unsigned QueueCountW = $clog2(QueueDepth + 1);
  localparam int unsigned EntryW = $bits(klt_binned_t);
  localparam int unsigned WriteDepth = RamLatency + 1;
  localparam int unsigned StatsIdxW = (NumStreams > 1) ? $clog2(NumStreams) : 1;
  localparam int unsigned ProbeDepth = 4;
  localparam int unsigned ProbeCountW = $clog2(ProbeDepth + 1);
  localparam int unsigned LiveWait = 16;
  localparam int unsigned LiveWaitW = $clog2(LiveWait + 1);

  typedef logic [IndexW-1:0] index_t;

  // init sweep clears both copies
  logic   init_done_q;
  index_t sweep_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q <= 1'b0;
      sweep_q <= '0;
    end else if (!init_done_q) begin
      sweep_q <= sweep_q + 1'b1;
      if (sweep_q == index_t'(BankDepth - 1)) init_done_q <= 1'b1;
    end
  end

  assign init_done_o = init_done_q;

  // input queue, last entry kept for the token
  logic wanted;
  logic room;
  logic queue_push;
  logic queue_ready;
  logic head_valid;
  logic [EntryW-1:0] head_data;
  klt_binned_t head;
  logic [QueueCountW-1:0] queue_count;
  logic pop;
  logic drop;

  logic bin_ok;
  logic neg_ok;
  klt_binned_t queue_entry;

  // streams beyond the configuration are ignored
  if (NumStreams < MaxStreams) begin : g_stream_check
    assign bin_ok = in_i.bin_en && (in_i.stream < StreamW'(NumStreams));
    assign neg_ok = in_i.neg_en && (in_i.neg_stream < StreamW'(NumStreams));
  end else begin : g_all_streams
    assign bin_ok = in_i.bin_en;
    assign neg_ok = in_i.neg_en;
  end

  assign wanted = in_valid_i && (in_i.token || bin_ok || neg_ok);

  always_comb begin
    queue_entry = in_i;
    queue_entry.bin_en = bin_ok;
    queue_entry.neg_en = neg_ok;
  end
  assign room = in_i.token ? queue_ready : (queue_count < QueueCountW'(QueueDepth - 1));
  assign queue_push = wanted && room;
  assign drop = wanted && !room;

  klt_fifo #(
      .Width(EntryW),
      .Depth(QueueDepth)
  ) u_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(queue_push),
      .push_ready_o(queue_ready),
      .push_data_i (queue_entry),
      .pop_valid_o (head_valid),
      .pop_ready_i (pop),
      .pop_data_o  (head_data),
      .count_o     (queue_count)
  );

  assign head = klt_binned_t'(head_data);

  // issue slot
  klt_hist_op_t op;
  klt_hist_op_t p1_q;
  klt_hist_op_t p2_q;
  logic swap_p3_q;
  logic swap_p4_q;
  logic swap_p5_q;
  logic scan_busy;
  logic swap_blocked;
  logic issue_meas;
  logic issue_swap;
  logic probe_take;
  logic probe_room;
  logic probe_bank_free;
  logic [ProbeCountW-1:0] probe_count_q;
  logic live_pending_q;
  logic live_force;
  logic live_take;
  logic [LiveWaitW-1:0] live_wait_q;
  logic [StreamW-1:0] live_stream_q;
  logic cur_copy_q;

  assign swap_blocked = scan_busy || p1_q.swap || p2_q.swap || swap_p3_q || swap_p4_q || swap_p5_q;
  assign issue_meas = init_done_q && head_valid && !head.token && !live_force;
  assign issue_swap = init_done_q && head_valid && head.token && !swap_blocked;
  assign pop = issue_meas || issue_swap;

  // probes read the bank that the slot's bin update leaves free, and wait only for room in
  // the answer queue
  assign probe_room = (ProbeCountW + 1)'(probe_count_q) + (ProbeCountW + 1)'(p1_q.probe)
      + (ProbeCountW + 1)'(p2_q.probe) < (ProbeCountW + 1)'(ProbeDepth);
  assign probe_bank_free = !(issue_meas && head.bin_en) || (probe_i.word[0] != head.bin[LaneW]);
  assign probe_ready_o = init_done_q && probe_room && probe_bank_free;
  assign probe_take = probe_valid_i && probe_ready_o;

  // a live read takes a slot without a statistics update. After LiveWait cycles without one it
  // holds the queue for a slot, so a response never waits for a gap in the traffic.
  assign live_force = live_pending_q && (live_wait_q == LiveWaitW'(LiveWait));
  assign live_take = init_done_q && live_pending_q && !(issue_meas && (head.bin_en || head.neg_en));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_pending_q <= 1'b0;
      live_stream_q  <= '0;
      live_wait_q    <= '0;
    end else if (live_req_valid_i) begin
      live_pending_q <= 1'b1;
      live_stream_q  <= live_req_stream_i;
      live_wait_q    <= '0;
    end else if (live_take) begin
      live_pending_q <= 1'b0;
    end else if (live_pending_q && !live_force) begin
      live_wait_q <= live_wait_q + 1'b1;
    end
  end

  // a live slot reads both statistics RAMs at the requested stream
  always_comb begin
    op = '0;
    op.upd = issue_meas && head.bin_en;
    op.neg = issue_meas && head.neg_en;
    op.swap = issue_swap;
    op.probe = probe_take;
    op.live = live_take;
    op.copy = cur_copy_q;
    op.apply = head.apply;
    op.interval = head.interval;
    op.stream = live_take ? live_stream_q : head.stream;
    op.word = head.bin[BinW-1:LaneW];
    op.bin = head.bin;
    op.probe_stream = probe_i.stream;
    op.probe_word = probe_i.word;
    op.tag = probe_i.tag;
    op.neg_stream = live_take ? live_stream_q : head.neg_stream;
    op.latency = head.latency[StoredTimeW-1:0];
    op.log2 = head.log2;
    op.key = head.key;
    op.ts = head.ts;
    op.msg_idx = head.msg_idx;
  end

  // copies: interval and times of each
  klt_hist_copy_t [1:0] copy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_copy_q <= 1'b0;
      copy_q <= '0;
    end else if (issue_swap) begin
      cur_copy_q <= !cur_copy_q;
      copy_q[!cur_copy_q].interval <= head.interval;
      copy_q[!cur_copy_q].start_time <= head.ts;
      copy_q[cur_copy_q].end_time <= head.ts;
    end
  end

  // pipeline registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p1_q <= '0;
      p2_q <= '0;
      swap_p3_q <= 1'b0;
      swap_p4_q <= 1'b0;
      swap_p5_q <= 1'b0;
    end else begin
      p1_q <= op;
      p2_q <= p1_q;
      swap_p3_q <= p2_q.swap;
      swap_p4_q <= swap_p3_q;
      swap_p5_q <= swap_p4_q;
    end
  end

  // counter banks: copy c, bank b holds the words of parity b
  klt_hist_word_t bank_rdata[2][2];
  klt_hist_word_t [1:0] scan_rdata;
  logic scan_rd_valid;
  logic scan_rd_bank;
  index_t scan_rd_index;
  logic scan_wr_valid;
  logic scan_wr_bank;
  index_t scan_wr_index;
  index_t op_index;
  index_t probe_index;
  index_t p2_index;
  index_t p2_probe_index;
  klt_hist_word_t new_word;
  logic scan_copy;
  logic [WriteDepth-1:0] write_valid_q;
  logic write_copy_q[WriteDepth];
  logic write_bank_q[WriteDepth];
  index_t write_index_q[WriteDepth];
  klt_hist_word_t write_data_q[WriteDepth];

  assign scan_copy = !cur_copy_q;
  assign op_index = index_t'({op.stream, op.word[WordIdxW-1:1]});
  assign probe_index = index_t'({op.probe_stream, op.probe_word[WordIdxW-1:1]});
  assign p2_index = index_t'({p2_q.stream, p2_q.word[WordIdxW-1:1]});
  assign p2_probe_index = index_t'({p2_q.probe_stream, p2_q.probe_word[WordIdxW-1:1]});

  for (genvar copy = 0; copy < 2; copy++) begin : g_copy
    for (genvar bank = 0; bank < 2; bank++) begin : g_bank
      logic upd_we;
      logic scan_we;
      logic upd_re;
      logic probe_re;
      logic scan_re;
      logic we;
      logic re;
      index_t waddr;
      index_t raddr;
      klt_hist_word_t wdata;

      assign upd_we = write_valid_q[0] && (write_copy_q[0] == 1'(copy))
          && (write_bank_q[0] == 1'(bank));
      assign scan_we = scan_wr_valid && (scan_copy == 1'(copy)) && (scan_wr_bank == 1'(bank));
      assign upd_re = op.upd && (cur_copy_q == 1'(copy)) && (op.word[0] == 1'(bank));
      assign probe_re = op.probe && (cur_copy_q == 1'(copy)) && (op.probe_word[0] == 1'(bank));
      assign scan_re = scan_rd_valid && (scan_copy == 1'(copy)) && (scan_rd_bank == 1'(bank));
      assign we = !init_done_q || upd_we || scan_we;
      assign waddr = !init_done_q ? sweep_q : (upd_we ? write_index_q[0] : scan_wr_index);
      assign wdata = (init_done_q && upd_we) ? write_data_q[0] : '0;
      assign re = upd_re || probe_re || scan_re;
      assign raddr = upd_re ? op_index : (probe_re ? probe_index : scan_rd_index);

      klt_ram_1r1w #(
          .Depth(BankDepth),
          .Width(WordW)
      ) u_ram (
          .clk_i  (clk_i),
          .we_i   (we),
          .waddr_i(waddr),
          .wdata_i(wdata),
          .re_i   (re),
          .raddr_i(raddr),
          .rdata_o(bank_rdata[copy][bank])
      );

`ifndef SYNTHESIS
      a_one_reader :
      assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
          {upd_re, probe_re, scan_re}
      ));
      a_one_writer :
      assert property (@(posedge clk_i) disable iff (!rst_ni) !(upd_we && scan_we));
`endif
    end
  end

  assign scan_rdata[0] = bank_rdata[scan_copy][0];
  assign scan_rdata[1] = bank_rdata[scan_copy][1];

  // read-modify-write: the new word is written one cycle later from a register, and
  // the three writes a read can miss are forwarded, never across copies
  logic [WriteDepth-1:0] match;
  logic [WriteDepth-1:0] probe_match;
  klt_hist_word_t base_word;
  klt_hist_word_t probe_counts;
  logic [LaneW-1:0] lane;
  logic [CountW-1:0] lane_count;

  always_comb begin
    base_word = bank_rdata[p2_q.copy][p2_q.word[0]];
    probe_counts = bank_rdata[p2_q.copy][p2_q.probe_word[0]];
    for (int entry = WriteDepth - 1; entry >= 0; entry--) begin
      match[entry] = write_valid_q[entry] && (write_copy_q[entry] == p2_q.copy)
          && (write_bank_q[entry] == p2_q.word[0]) && (write_index_q[entry] == p2_index);
      probe_match[entry] = write_valid_q[entry] && (write_copy_q[entry] == p2_q.copy)
          && (write_bank_q[entry] == p2_q.probe_word[0])
          && (write_index_q[entry] == p2_probe_index);
      if (match[entry]) base_word = write_data_q[entry];
      if (probe_match[entry]) probe_counts = write_data_q[entry];
    end
  end

  assign lane = p2_q.bin[LaneW-1:0];
  assign lane_count = base_word[lane*CountW+:CountW];

  always_comb begin
    new_word = base_word;
    if (lane_count != '1) new_word[lane*CountW+:CountW] = lane_count + 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_valid_q <= '0;
    end else begin
      write_valid_q <= {write_valid_q[WriteDepth-2:0], p2_q.upd};
    end
  end

  always_ff @(posedge clk_i) begin
    write_copy_q[0]  <= p2_q.copy;
    write_bank_q[0]  <= p2_q.word[0];
    write_index_q[0] <= p2_index;
    write_data_q[0]  <= new_word;
    for (int entry = 1; entry < WriteDepth; entry++) begin
      write_copy_q[entry]  <= write_copy_q[entry-1];
      write_bank_q[entry]  <= write_bank_q[entry-1];
      write_index_q[entry] <= write_index_q[entry-1];
      write_data_q[entry]  <= write_data_q[entry-1];
    end
  end

  // probe answers wait here for a record slot that no update or swap takes. A waiting answer
  // takes the word of every later update to it and is cleared by a swap, because its record
  // goes out after theirs.
  typedef struct packed {
    logic copy;
    logic [StreamW-1:0] stream;
    logic [WordIdxW-1:0] word;
    logic [PctIdxW-1:0] tag;
    klt_hist_word_t counts;
  } probe_answer_t;

  probe_answer_t probe_q[ProbeDepth];
  probe_answer_t probe_next[ProbeDepth+1];
  probe_answer_t probe_entering;
  logic [ProbeCountW:0] probe_total;
  logic record_busy;
  logic probe_emit;

  assign record_busy = p2_q.upd || p2_q.swap;
  assign probe_total = (ProbeCountW + 1)'(probe_count_q) + (ProbeCountW + 1)'(p2_q.probe);
  assign probe_emit  = !record_busy && (probe_total != '0);

  always_comb begin
    probe_entering.copy = p2_q.copy;
    probe_entering.stream = p2_q.probe_stream;
    probe_entering.word = p2_q.probe_word;
    probe_entering.tag = p2_q.tag;
    probe_entering.counts = probe_counts;
    for (int entry = 0; entry <= ProbeDepth; entry++) probe_next[entry] = probe_entering;
    for (int entry = 0; entry < ProbeDepth; entry++) begin
      if (ProbeCountW'(entry) < probe_count_q) probe_next[entry] = probe_q[entry];
    end
    for (int entry = 0; entry <= ProbeDepth; entry++) begin
      if (p2_q.upd && probe_next[entry].copy == p2_q.copy
          && probe_next[entry].stream == p2_q.stream && probe_next[entry].word == p2_q.word) begin
        probe_next[entry].counts = new_word;
      end
      if (p2_q.swap) begin
        probe_next[entry].copy   = !p2_q.copy;
        probe_next[entry].counts = '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      probe_count_q <= '0;
    end else begin
      probe_count_q <= ProbeCountW'(probe_total - (ProbeCountW + 1)'(probe_emit));
    end
  end

  always_ff @(posedge clk_i) begin
    for (int entry = 0; entry < ProbeDepth; entry++) begin
      probe_q[entry] <= probe_emit ? probe_next[entry+1] : probe_next[entry];
    end
  end

  // statistics
  logic [CountW-1:0] count_after;
  logic stats_read;
  logic [StreamW-1:0] stats_stream;
  klt_stats_t scan_stats;
  logic stats_clear;

  klt_hist_stats #(
      .Cfg(Cfg)
  ) u_stats (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .init_i        (!init_done_q),
      .sweep_stream_i(sweep_q[StatsIdxW-1:0]),
      .op_i          (op),
      .count_o       (count_after),
      .live_valid_o  (live_rsp_valid_o),
      .live_o        (live_rsp_o),
      .scan_copy_i   (scan_copy),
      .scan_read_i   (stats_read),
      .scan_stream_i (stats_stream),
      .scan_stats_o  (scan_stats),
      .scan_clear_i  (stats_clear)
  );

  // tracker feed in issue order, probe answers in free record slots
  logic record_valid_q;
  klt_hupd_t record_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_valid_q <= 1'b0;
      hupd_valid_o   <= 1'b0;
    end else begin
      record_valid_q <= record_busy || probe_emit;
      hupd_valid_o   <= record_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    record_q.kind <= p2_q.swap ? HupdSwap : (p2_q.upd ? HupdUpdate : HupdProbe);
    record_q.apply <= p2_q.swap && p2_q.apply;
    record_q.interval <= p2_q.interval;
    record_q.stream <= record_busy ? p2_q.stream : probe_next[0].stream;
    record_q.bin <= p2_q.bin;
    record_q.count <= '0;
    record_q.word <= record_busy ? p2_q.word : probe_next[0].word;
    record_q.probe_tag <= probe_next[0].tag;
    record_q.word_counts <= record_busy ? new_word : probe_next[0].counts;
    record_q.key <= p2_q.key;
    record_q.ts <= p2_q.ts;
    record_q.msg_idx <= p2_q.msg_idx;
    hupd_o <= record_q;
    hupd_o.count <= count_after;
  end

  // exact scan and snapshot of the finished copy
  logic scan_truncated;
  logic [1:0] scan_misses;
  logic [31:0] snap_timeout_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) snap_timeout_q <= '0;
    else snap_timeout_q <= snap_timeout_i;
  end

  klt_hist_scan #(
      .Cfg       (Cfg),
      .RamLatency(RamLatency),
      .IndexW    (IndexW)
  ) u_scan (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (swap_p5_q),
      .copy_i         (copy_q[scan_copy]),
      .busy_o         (scan_busy),
      .rd_valid_o     (scan_rd_valid),
      .rd_bank_o      (scan_rd_bank),
      .rd_index_o     (scan_rd_index),
      .rdata_i        (scan_rdata),
      .wr_valid_o     (scan_wr_valid),
      .wr_bank_o      (scan_wr_bank),
      .wr_index_o     (scan_wr_index),
      .stats_read_o   (stats_read),
      .stats_stream_o (stats_stream),
      .stats_i        (scan_stats),
      .stats_clear_o  (stats_clear),
      .pct_rd_valid_o (snap_rd_valid_o),
      .pct_rd_stream_o(snap_rd_stream_o),
      .pct_rd_rvalid_i(snap_rd_rvalid_i),
      .pct_rd_data_i  (snap_rd_data_i),
      .scan_valid_o   (scan_valid_o),
      .scan_ready_i   (scan_ready_i),
      .scan_o         (scan_o),
      .conv_valid_i   (conv_valid_i),
      .conv_i         (conv_i),
      .snap_valid_o   (snap_valid_o),
      .snap_ready_i   (snap_ready_i),
      .snap_o         (snap_o),
      .snap_timeout_i (snap_timeout_q),
      .truncated_o    (scan_truncated),
      .misses_o       (scan_misses)
  );

  // counter increments
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cnt_o <= '0;
    end else begin
      cnt_o.drop <= drop;
      cnt_o.drop_stream <= bin_ok ? in_i.stream : in_i.neg_stream;
      cnt_o.probes <= probe_take;
      cnt_o.snap_truncated <= scan_truncated;
      cnt_o.marker_miss <= scan_misses;
    end
  end

`ifndef SYNTHESIS
  initial begin
    assert (RamLatency == 2)
    else $fatal(1, "klt_hist_engine expects two-cycle bank reads");
  end

  // tokens always find room, probes never share a slot with a bin update
  a_token_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i && in_i.token |-> queue_ready);
  a_probe_free_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      probe_take && op.upd |-> op.probe_word[0] != op.word[0]);
  a_probe_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      probe_total <= (ProbeCountW + 1)'(ProbeDepth));
  a_live_answered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) live_force && init_done_q |-> live_take);
  a_probe_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      probe_valid_i && !probe_ready_o |=> probe_valid_i);
  a_no_issue_in_sweep :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !init_done_q |-> !pop && !probe_take);
  a_swap_scan_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_swap |-> !scan_busy);
  // a scan reads the tracker's snapshot only after its swap record has been sent
  a_snap_read_after_swap :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      snap_rd_valid_o |-> !(p1_q.swap || p2_q.swap || swap_p3_q));
  a_update_current_copy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      p2_q.upd && scan_busy |-> p2_q.copy == cur_copy_q);
`endif

endmodule
