module klt_regs_counters
  import klt_pkg::*;
  import klt_regs_pkg::*;
#(
    parameter klt_cfg_t Cfg = KltCfgFull
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  klt_fe_cnt_t      [Cfg.NumPorts-1:0]      fe_cnt_i,
    input  klt_fe_cnt_t      [  PortGroups-1:0][1:0] wide_cnt_i,
    input  klt_deal_cnt_t    [  PortGroups-1:0]      deal_cnt_i,
    input  klt_parser_cnt_t  [Cfg.NumPorts-1:0]      parser_cnt_i,
    input  klt_merger_cnt_t                          merger_cnt_i,
    input  klt_feed_cnt_t    [ MaxChannels-1:0]      feed_cnt_i,
    input  klt_order_cnt_t                           order_cnt_i,
    input  klt_hist_cnt_t                            hist_cnt_i,
    input  klt_tracker_cnt_t                         tracker_cnt_i,
    input  klt_export_cnt_t                          export_cnt_i,
    input  klt_inline_sent_t                         inline_sent_i,
    input  logic             [     CntRows-1:0]      wr_row_i,
    input  logic             [     CntCols-1:0]      wr_col_i,
    input  logic             [             3:0]      wr_strb_i,
    input  logic             [            31:0]      wr_value_i,
    input  logic             [     CntIdxW-1:0]      wr_index_i,
    output logic                                     wr_hit_o,
    input  logic             [     CntIdxW-1:0]      rd_index_i,
    output logic                                     rd_hit_o,
    output logic             [            31:0]      rd_data_o
);

  localparam int unsigned IncW = 16;
  localparam int unsigned LowW = 16;
  localparam int unsigned HighW = 16;
  localparam int unsigned FeBase = 0;
  localparam int unsigned ParserBase = 128;
  localparam int unsigned MergerBase = 256;
  localparam int unsigned FeedBase = 272;
  localparam int unsigned OrderBase = 336;
  localparam int unsigned HistBase = 352;
  localparam int unsigned DropBase = 384;
  localparam int unsigned TrackerBase = 448;
  localparam int unsigned ExportDropBase = 456;
  localparam int unsigned ExportWriteBase = 460;
  localparam int unsigned InlineBase = 464;
  localparam int unsigned FeItems = 9;
  localparam int unsigned ParserItems = 15;
  localparam int unsigned DealDropItem = 9;
  localparam int unsigned DealtItem = 15;
  localparam int unsigned FeedItems = 13;
  localparam int unsigned OrderItems = 11;

  function automatic logic [NumCounters-1:0] present_map();
    logic [NumCounters-1:0] map;
    map = '0;
    for (int unsigned port = 0; port < Cfg.NumPorts; port++) begin
      for (int unsigned item = 0; item < FeItems; item++) map[FeBase+16*port+item] = 1'b1;
      for (int unsigned item = 0; item < ParserItems; item++) map[ParserBase+16*port+item] = 1'b1;
      map[ParserBase+16*port+DealtItem] = 1'b1;
      if (port % GroupLanes == 0) map[FeBase+16*port+DealDropItem] = 1'b1;
    end
    map[MergerBase+:2] = '1;
    for (int unsigned channel = 0; channel < Cfg.NumChannels; channel++) begin
      for (int unsigned item = 0; item < FeedItems; item++) map[FeedBase+16*channel+item] = 1'b1;
    end
    map[OrderBase+:OrderItems] = '1;
    map[HistBase+:2] = '1;
    for (int unsigned stream = 0; stream < Cfg.NumStreams; stream++) map[DropBase+stream] = 1'b1;
    map[TrackerBase+:3] = '1;
    map[ExportDropBase+:3] = '1;
    map[ExportWriteBase+:3] = '1;
    for (int unsigned port = 0; port < Cfg.NumPorts; port++) map[InlineBase+port] = 1'b1;
    return map;
  endfunction

  localparam logic [NumCounters-1:0] Present = present_map();

  klt_fe_cnt_t [Cfg.NumPorts-1:0] fe_q;
  klt_fe_cnt_t [PortGroups-1:0][1:0] wide_q;
  klt_deal_cnt_t [PortGroups-1:0] deal_q;
  klt_fe_cnt_t [Cfg.NumPorts-1:0][2:0] fe_parts;
  klt_parser_cnt_t [Cfg.NumPorts-1:0] parser_q;
  klt_merger_cnt_t merger_q;
  klt_feed_cnt_t [MaxChannels-1:0] feed_q;
  klt_order_cnt_t order_q;
  klt_hist_cnt_t hist_q;
  klt_tracker_cnt_t tracker_q;
  klt_export_cnt_t export_q;
  logic [NumCounters-1:0][IncW-1:0] inc;
  logic [NumCounters-1:0][LowW-1:0] count_low;
  logic [NumCounters-1:0][HighW-1:0] count_high;
  logic [NumCounters-1:0] count_carry;
  logic [LowW-1:0] rd_low_q;
  logic [HighW-1:0] rd_high_q;
  logic rd_carry_q;
  logic [CntRows-1:0][31:0] sub_value_q;

  // increments are registered once to keep the unit outputs off the adders
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fe_q <= '0;
      wide_q <= '0;
      deal_q <= '0;
      parser_q <= '0;
      merger_q <= '0;
      feed_q <= '0;
      order_q <= '0;
      hist_q <= '0;
      tracker_q <= '0;
      export_q <= '0;
    end else begin
      fe_q <= fe_cnt_i;
      wide_q <= wide_cnt_i;
      deal_q <= deal_cnt_i;
      parser_q <= parser_cnt_i;
      merger_q <= merger_cnt_i;
      feed_q <= feed_cnt_i;
      order_q <= order_cnt_i;
      hist_q <= hist_cnt_i;
      tracker_q <= tracker_cnt_i;
      export_q <= export_cnt_i;
    end
  end

  // Port 4g counts its lane front end and both slots of the group's wide front end. Only one
  // side sees traffic, but all three are added so that no increment can be lost.
  always_comb begin
    fe_parts = '0;
    for (int unsigned port = 0; port < Cfg.NumPorts; port++) begin
      fe_parts[port][0] = fe_q[port];
      if (port % GroupLanes == 0) begin
        fe_parts[port][1] = wide_q[port/GroupLanes][0];
        fe_parts[port][2] = wide_q[port/GroupLanes][1];
      end
    end
  end

  // increment map
  always_comb begin
    inc = '0;
    for (int unsigned port = 0; port < Cfg.NumPorts; port++) begin
      for (int unsigned part = 0; part < 3; part++) begin
        inc[FeBase+16*port+0] += IncW'(fe_parts[port][part].frame);
        inc[FeBase+16*port+1] += IncW'(fe_parts[port][part].bytes);
        inc[FeBase+16*port+2] += IncW'(fe_parts[port][part].crc_err);
        inc[FeBase+16*port+3] += IncW'(fe_parts[port][part].runt);
        inc[FeBase+16*port+4] += IncW'(fe_parts[port][part].oversize);
        inc[FeBase+16*port+5] += IncW'(fe_parts[port][part].err_char);
        inc[FeBase+16*port+6] += IncW'(fe_parts[port][part].truncated);
        inc[FeBase+16*port+7] += IncW'(fe_parts[port][part].link_fault);
        inc[FeBase+16*port+8] += IncW'(fe_parts[port][part].discard);
      end
      if (port % GroupLanes == 0) begin
        inc[FeBase+16*port+DealDropItem] = IncW'(deal_q[port/GroupLanes].drop);
      end
      inc[ParserBase+16*port+DealtItem] = IncW'(deal_q[port/GroupLanes].dealt[port%GroupLanes]);

      inc[ParserBase+16*port+0] = IncW'(parser_q[port].non_ip);
      inc[ParserBase+16*port+1] = IncW'(parser_q[port].ip_bad_cksum);
      inc[ParserBase+16*port+2] = IncW'(parser_q[port].ip_fragment);
      inc[ParserBase+16*port+3] = IncW'(parser_q[port].non_udp_tcp);
      inc[ParserBase+16*port+4] = IncW'(parser_q[port].no_rule);
      inc[ParserBase+16*port+5] = IncW'(parser_q[port].messages);
      inc[ParserBase+16*port+6] = IncW'(parser_q[port].framing_err);
      inc[ParserBase+16*port+7] = IncW'(parser_q[port].unmapped);
      inc[ParserBase+16*port+8] = IncW'(parser_q[port].fifo_drop);
      inc[ParserBase+16*port+9] = IncW'(parser_q[port].rollback);
      inc[ParserBase+16*port+10] = IncW'(parser_q[port].tcp_retrans);
      inc[ParserBase+16*port+11] = IncW'(parser_q[port].tcp_gap);
      inc[ParserBase+16*port+12] = IncW'(parser_q[port].tcp_carry_drop);
      inc[ParserBase+16*port+13] = IncW'(parser_q[port].tcp_resync_fail);
      inc[ParserBase+16*port+14] = IncW'(parser_q[port].tcp_stale_wb);
    end

    inc[MergerBase+0] = IncW'(merger_q.late);
    inc[MergerBase+1] = IncW'(merger_q.skew_excluded);

    for (int unsigned channel = 0; channel < Cfg.NumChannels; channel++) begin
      inc[FeedBase+16*channel+0]  = IncW'(feed_q[channel].stored);
      inc[FeedBase+16*channel+1]  = IncW'(feed_q[channel].ab_measured);
      inc[FeedBase+16*channel+2]  = IncW'(feed_q[channel].a_wins);
      inc[FeedBase+16*channel+3]  = IncW'(feed_q[channel].b_wins);
      inc[FeedBase+16*channel+4]  = IncW'(feed_q[channel].duplicate);
      inc[FeedBase+16*channel+5]  = IncW'(feed_q[channel].stale);
      inc[FeedBase+16*channel+6]  = IncW'(feed_q[channel].gap);
      inc[FeedBase+16*channel+7]  = feed_q[channel].missing;
      inc[FeedBase+16*channel+8]  = IncW'(feed_q[channel].late_fill);
      inc[FeedBase+16*channel+9]  = IncW'(feed_q[channel].t2t_measured);
      inc[FeedBase+16*channel+10] = IncW'(feed_q[channel].t2t_expired);
      inc[FeedBase+16*channel+11] = IncW'(feed_q[channel].t2t_missing);
      inc[FeedBase+16*channel+12] = IncW'(feed_q[channel].scrubbed);
    end

    inc[OrderBase+0]  = IncW'(order_q.inserted);
    inc[OrderBase+1]  = IncW'(order_q.dup_order);
    inc[OrderBase+2]  = IncW'(order_q.overflow);
    inc[OrderBase+3]  = IncW'(order_q.ack_measured);
    inc[OrderBase+4]  = IncW'(order_q.fill_measured);
    inc[OrderBase+5]  = IncW'(order_q.dup_ack);
    inc[OrderBase+6]  = IncW'(order_q.subsequent_fill);
    inc[OrderBase+7]  = IncW'(order_q.unmatched);
    inc[OrderBase+8]  = IncW'(order_q.expired);
    inc[OrderBase+9]  = IncW'(order_q.negative);
    inc[OrderBase+10] = IncW'(order_q.scrubbed);

    inc[HistBase+0]   = IncW'(hist_q.probes);
    inc[HistBase+1]   = IncW'(hist_q.snap_truncated);
    for (int unsigned stream = 0; stream < Cfg.NumStreams; stream++) begin
      inc[DropBase+stream] = IncW'(hist_q.drop && (hist_q.drop_stream == StreamW'(stream)));
    end

    inc[TrackerBase+0] = IncW'(hist_q.marker_miss);
    inc[TrackerBase+1] = IncW'(tracker_q.alarm);
    inc[TrackerBase+2] = IncW'(tracker_q.alarm_drop);

    for (int unsigned ring = 0; ring < 3; ring++) begin
      inc[ExportDropBase+ring]  = IncW'(export_q.ring_drop[ring]);
      inc[ExportWriteBase+ring] = IncW'(export_q.ring_write[ring]);
    end

    // The forwarded-frame bits skip the input register, since they come from synchronizer
    // flops, so an /S/ sent in cycle c is counted in cycle c + 3.
    for (int unsigned port = 0; port < Cfg.NumPorts; port++) begin
      inc[InlineBase+port] = IncW'(inline_sent_i[port][0]) + IncW'(inline_sent_i[port][1]);
    end
  end

  logic unused_inc;
  assign unused_inc = ^inc;

  // The written value is copied into the row of the counter at the handshake. A single copy fed
  // every counter, and its fanout set the worst path of the block.
  for (genvar row = 0; row < CntRows; row++) begin : g_sub_value
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) sub_value_q[row] <= '0;
      else if (wr_row_i[row]) sub_value_q[row] <= wr_value_i;
    end
  end

  // counter bank, each with its own byte enables for a host write in the next cycle
  for (genvar index = 0; index < NumCounters; index++) begin : g_counter
    if (Present[index]) begin : g_present
      logic [3:0] sub_q;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) sub_q <= '0;
        else sub_q <= {4{wr_row_i[index/CntCols] && wr_col_i[index%CntCols]}} & wr_strb_i;
      end

      klt_sat_counter #(
          .Width(32),
          .IncW (IncW)
      ) u_counter (
          .clk_i      (clk_i),
          .rst_ni     (rst_ni),
          .inc_i      (inc[index]),
          .sub_i      (sub_q),
          .sub_value_i(sub_value_q[index/CntCols]),
          .low_o      (count_low[index]),
          .high_o     (count_high[index]),
          .carry_o    (count_carry[index])
      );
    end else begin : g_absent
      assign count_low[index]   = '0;
      assign count_high[index]  = '0;
      assign count_carry[index] = 1'b0;
    end
  end

  assign wr_hit_o = Present[wr_index_i];

  // The read mux takes both halves and the pending carry, and the carry is added to the high
  // half after the mux, so the counters need no adder of their own for a read.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_hit_o   <= 1'b0;
      rd_low_q   <= '0;
      rd_high_q  <= '0;
      rd_carry_q <= 1'b0;
    end else begin
      rd_hit_o   <= Present[rd_index_i];
      rd_low_q   <= count_low[rd_index_i];
      rd_high_q  <= count_high[rd_index_i];
      rd_carry_q <= count_carry[rd_index_i];
    end
  end

  assign rd_data_o = {rd_high_q + HighW'(rd_carry_q), rd_low_q};

`ifndef SYNTHESIS
  // a pending carry never lifts the high half past its largest value
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(rd_carry_q && (&rd_high_q)));
`endif

endmodule
