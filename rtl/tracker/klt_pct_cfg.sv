module klt_pct_cfg
  import klt_pkg::*;
  import klt_pct_pkg::*;
#(
    parameter klt_cfg_t Cfg = KltCfgFull,
    parameter logic [NumPctFmt-1:0][QFracW-1:0] QReset = '0,
    localparam int unsigned IndexW = (Cfg.NumStreams > 1) ? $clog2(Cfg.NumStreams) : 1,
    localparam int unsigned NumSources = klt_pct_thresh_sources(Cfg.NumStreams)
) (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  klt_tb_out_t                                   tb_i,
    input  logic                                          apply_now_i,
    input  logic                                          cfg_wr_valid_i,
    output logic                                          cfg_wr_ready_o,
    input  klt_cfg_wr_t                                   cfg_wr_i,
    input  logic                                          cfg_rd_valid_i,
    output logic                                          cfg_rd_ready_o,
    input  klt_cfg_addr_t                                 cfg_rd_addr_i,
    output logic                                          cfg_rd_rvalid_o,
    output logic          [          31:0]                cfg_rd_rdata_o,
    input  logic                                          lookup_valid_i,
    input  logic          [    IndexW-1:0]                lookup_stream_i,
    input  logic                                          swap_apply_i,
    output klt_thresh_t   [ NumPctFmt-1:0]                thresh_o,
    output klt_thresh_t   [NumSources-1:0][NumPctFmt-1:0] thresh_src_o,
    output logic          [NumSources-1:0]                thresh_pick_o,
    output logic          [ NumPctFmt-1:0][   QFracW-1:0] q_o,
    output logic          [ NumPctFmt-1:0]                q_change_o
);

  localparam int unsigned NumStreams = Cfg.NumStreams;
  localparam int unsigned NumPct = NumPctFmt;
  localparam int unsigned RowW = NumPct * $bits(klt_thresh_t);
  localparam int unsigned RamLatency = klt_ram_latency(NumStreams, RowW);
  localparam int unsigned LookupDelay = 2;

  typedef klt_thresh_t [NumPct-1:0] row_t;
  typedef logic [RamLatency+1:0] pick_t;
  typedef row_t [RamLatency:1] hist_rows_t;

  typedef struct packed {
    logic host_read;
    logic host_write;
    logic copy;
    logic lookup;
    logic word_valid;
    logic [IndexW-1:0] stream;
    klt_cfg_addr_t addr;
    logic [31:0] data;
    logic [3:0] strb;
    logic [QFracW-1:0] q_word;
  } shadow_read_t;

  // host words of one stream: THRESH_CTRL(s, p) at 2p, THRESH_MIN_COUNT(s, p) at 2p + 1
  function automatic logic [31:0] field_word(klt_thresh_t thresh, logic min_word);
    logic [31:0] data;
    data = '0;
    if (min_word) begin
      data = thresh.min_count;
    end else begin
      data[9:0] = thresh.threshold;
      data[25:16] = thresh.hysteresis;
      data[31] = thresh.enable;
    end
    return data;
  endfunction

  function automatic klt_thresh_t field_write(klt_thresh_t thresh, logic min_word,
                                              logic [31:0] data);
    klt_thresh_t next;
    next = thresh;
    if (min_word) begin
      next.min_count = data;
    end else begin
      next.threshold = data[9:0];
      next.hysteresis = data[25:16];
      next.enable = data[31];
    end
    return next;
  endfunction

  function automatic logic [31:0] merge_bytes(logic [31:0] old, logic [31:0] data,
                                              logic [3:0] strb);
    logic [31:0] merged;
    for (int b = 0; b < 4; b++) merged[8*b+:8] = strb[b] ? data[8*b+:8] : old[8*b+:8];
    return merged;
  endfunction

  function automatic logic stream_mapped(logic [5:0] entry);
    return 32'(entry) < NumStreams;
  endfunction

  function automatic logic pct_mapped(logic [5:0] entry, logic [4:0] word);
    return entry == '0 && 32'(word) < NumPct;
  endfunction

  // where a returned row comes from: the write register (bit 0), a write issued since the
  // read (bit k, the newest lowest), or the ram word itself (top bit)
  function automatic pick_t row_pick(
      logic we, logic [IndexW-1:0] waddr, logic [RamLatency:1] hist_valid,
      logic [RamLatency:1][IndexW-1:0] hist_addr, logic word_valid, logic [IndexW-1:0] stream);
    pick_t pick;
    pick = '0;
    pick[RamLatency+1] = word_valid;
    for (int k = RamLatency; k >= 1; k--) begin
      if (hist_valid[k] && hist_addr[k] == stream) pick = pick_t'(1) << k;
    end
    if (we && waddr == stream) pick = pick_t'(1);
    return pick;
  endfunction

  function automatic row_t picked_row(pick_t pick, row_t wdata, hist_rows_t hist, row_t word);
    row_t row;
    row = pick[0] ? wdata : '0;
    for (int k = 1; k <= RamLatency; k++) row |= pick[k] ? hist[k] : '0;
    row |= pick[RamLatency+1] ? word : '0;
    return row;
  endfunction

  // hold from the applying pulse until the applying swap has started the copy
  logic pulse;
  logic hold_q;
  logic copying_q;
  logic idle;

  assign pulse = tb_i.boundary && tb_i.token.apply;
  assign idle  = !pulse && !hold_q && !copying_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) hold_q <= 1'b0;
    else if (pulse) hold_q <= 1'b1;
    else if (swap_apply_i) hold_q <= 1'b0;
  end

  // host requests, the read first when both arrive together
  logic host_read;
  logic host_write;

  assign cfg_rd_ready_o = idle;
  assign cfg_wr_ready_o = idle && !cfg_rd_valid_i;
  assign host_read = cfg_rd_valid_i && cfg_rd_ready_o;
  assign host_write = cfg_wr_valid_i && cfg_wr_ready_o;

  // percentiles
  logic [NumPct-1:0][QFracW-1:0] q_shadow_q;
  logic [NumPct-1:0][QFracW-1:0] q_active_q;
  logic copy_start;
  logic [QFracW-1:0] q_read;

  assign copy_start = swap_apply_i || apply_now_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      q_shadow_q <= QReset;
      q_active_q <= QReset;
    end else begin
      if (host_write && cfg_wr_i.addr.space && pct_mapped(
              cfg_wr_i.addr.entry, cfg_wr_i.addr.word
          )) begin
        for (int p = 0; p < NumPct; p++) begin
          if (cfg_wr_i.addr.word == 5'(p)) begin
            q_shadow_q[p] <= QFracW'(merge_bytes(32'(q_shadow_q[p]), cfg_wr_i.data, cfg_wr_i.strb));
          end
        end
      end
      if (copy_start) q_active_q <= q_shadow_q;
    end
  end

  always_comb begin
    q_read = '0;
    for (int p = 0; p < NumPct; p++) begin
      if (cfg_rd_addr_i.word == 5'(p) && pct_mapped(cfg_rd_addr_i.entry, cfg_rd_addr_i.word))
        q_read = q_shadow_q[p];
    end
    for (int p = 0; p < NumPct; p++) q_change_o[p] = q_shadow_q[p] != q_active_q[p];
  end

  assign q_o = q_active_q;

  // copy of the shadow rows into the active ram, one stream per cycle. A lookup of a stream
  // not yet copied reads the shadow row itself, which also copies it.
  logic [NumStreams-1:0] requested_q;
  logic lookup_shadow;
  logic [IndexW-1:0] next_stream;
  logic [IndexW-1:0] copy_stream;
  logic copy_last;

  assign lookup_shadow = copying_q && lookup_valid_i && !requested_q[lookup_stream_i];

  always_comb begin
    logic [NumStreams-1:0] left;
    next_stream = '0;
    for (int s = NumStreams - 1; s >= 0; s--) begin
      if (!requested_q[s]) next_stream = IndexW'(s);
    end
    copy_stream = lookup_shadow ? lookup_stream_i : next_stream;
    left = ~requested_q;
    left[copy_stream] = 1'b0;
    copy_last = (left == '0);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copying_q   <= 1'b0;
      requested_q <= '0;
    end else if (copy_start && !copying_q) begin
      copying_q   <= 1'b1;
      requested_q <= '0;
    end else if (copying_q) begin
      requested_q[copy_stream] <= 1'b1;
      if (copy_last) copying_q <= 1'b0;
    end
  end

  // shadow ram: host reads and read-modify-writes, the copy and shadow lookups share its port
  logic [NumStreams-1:0] shadow_valid_q;
  logic shadow_re;
  logic [IndexW-1:0] shadow_raddr;
  logic [RowW-1:0] shadow_rdata;
  shadow_read_t shadow_req;
  shadow_read_t [RamLatency:1] shadow_pipe_q;
  logic shadow_we_q;
  logic [IndexW-1:0] shadow_waddr_q;
  row_t shadow_wdata_q;
  logic [RamLatency:1] shadow_hist_valid_q;
  logic [RamLatency:1][IndexW-1:0] shadow_hist_addr_q;
  row_t [RamLatency:1] shadow_hist_data_q;

  always_comb begin
    shadow_req = '0;
    shadow_req.host_read = host_read;
    shadow_req.host_write = host_write;
    shadow_req.copy = copying_q;
    shadow_req.lookup = lookup_shadow;
    shadow_req.addr = host_read ? cfg_rd_addr_i : cfg_wr_i.addr;
    shadow_req.data = cfg_wr_i.data;
    shadow_req.strb = cfg_wr_i.strb;
    shadow_req.q_word = q_read;
    shadow_req.stream = copying_q ? copy_stream : IndexW'(shadow_req.addr.entry);
    shadow_req.word_valid = shadow_valid_q[shadow_req.stream];
  end

  assign shadow_re = copying_q || ((host_read || host_write) && !shadow_req.addr.space);
  assign shadow_raddr = shadow_req.stream;

  klt_ram_1r1w #(
      .Depth(NumStreams),
      .Width(RowW)
  ) u_shadow_ram (
      .clk_i  (clk_i),
      .we_i   (shadow_we_q),
      .waddr_i(shadow_waddr_q),
      .wdata_i(RowW'(shadow_wdata_q)),
      .re_i   (shadow_re),
      .raddr_i(shadow_raddr),
      .rdata_o(shadow_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_pipe_q <= '0;
    end else begin
      shadow_pipe_q[1] <= shadow_req;
      for (int k = 2; k <= RamLatency; k++) shadow_pipe_q[k] <= shadow_pipe_q[k-1];
    end
  end

  // the returned row, with the writes issued since its read laid over it, oldest first
  // the forwarding pick is registered in the cycle before the row returns, from the addresses
  // in flight then, to keep the address compare out of the threshold decision
  shadow_read_t shadow_ret;
  logic ahead_lookup;
  logic ahead_word_valid;
  logic [IndexW-1:0] ahead_stream;
  pick_t shadow_pick_next;
  pick_t shadow_pick_q;
  row_t shadow_row;
  logic ret_write;

  assign shadow_ret = shadow_pipe_q[RamLatency];

  if (RamLatency > 1) begin : g_shadow_next_pipe
    assign ahead_lookup = shadow_pipe_q[RamLatency-1].lookup;
    assign ahead_word_valid = shadow_pipe_q[RamLatency-1].word_valid;
    assign ahead_stream = shadow_pipe_q[RamLatency-1].stream;
  end else begin : g_shadow_next_req
    assign ahead_lookup = shadow_req.lookup;
    assign ahead_word_valid = shadow_req.word_valid;
    assign ahead_stream = shadow_req.stream;
  end

  assign shadow_pick_next = row_pick(
      ret_write,
      shadow_ret.stream,
      RamLatency'({
        shadow_hist_valid_q, shadow_we_q
      }),
      (RamLatency * IndexW)'({
        shadow_hist_addr_q, shadow_waddr_q
      }),
      ahead_word_valid,
      ahead_stream
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) shadow_pick_q <= '0;
    else shadow_pick_q <= shadow_pick_next;
  end

  assign shadow_row = picked_row(
      shadow_pick_q, shadow_wdata_q, shadow_hist_data_q, row_t'(shadow_rdata)
  );

  // host write: merge the strobed bytes into its field and write the row a cycle later
  logic [PctIdxW-1:0] ret_pct;
  logic ret_min_word;
  row_t merged_row;

  assign ret_write = shadow_ret.host_write && !shadow_ret.addr.space && stream_mapped(
      shadow_ret.addr.entry
  ) && 32'(shadow_ret.addr.word) < 2 * NumPct;
  assign ret_pct = PctIdxW'(shadow_ret.addr.word >> 1);
  assign ret_min_word = shadow_ret.addr.word[0];

  always_comb begin
    merged_row = shadow_row;
    for (int p = 0; p < NumPct; p++) begin
      if (ret_pct == PctIdxW'(p)) begin
        merged_row[p] = field_write(
          shadow_row[p],
          ret_min_word,
          merge_bytes(
            field_word(shadow_row[p], ret_min_word), shadow_ret.data, shadow_ret.strb)
        );
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_we_q <= 1'b0;
      shadow_hist_valid_q <= '0;
      shadow_valid_q <= '0;
    end else begin
      shadow_we_q <= ret_write;
      shadow_hist_valid_q <= RamLatency'({shadow_hist_valid_q, shadow_we_q});
      if (shadow_we_q) shadow_valid_q[shadow_waddr_q] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    shadow_waddr_q <= shadow_ret.stream;
    shadow_wdata_q <= merged_row;
    shadow_hist_addr_q[1] <= shadow_waddr_q;
    shadow_hist_data_q[1] <= shadow_wdata_q;
    for (int k = 2; k <= RamLatency; k++) begin
      shadow_hist_addr_q[k] <= shadow_hist_addr_q[k-1];
      shadow_hist_data_q[k] <= shadow_hist_data_q[k-1];
    end
  end

  // host read answer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_rd_rvalid_o <= 1'b0;
      cfg_rd_rdata_o  <= '0;
    end else begin
      cfg_rd_rvalid_o <= shadow_ret.host_read;
      if (shadow_ret.host_read) begin
        cfg_rd_rdata_o <= '0;
        if (shadow_ret.addr.space) begin
          cfg_rd_rdata_o <= 32'(shadow_ret.q_word);
        end else if (stream_mapped(shadow_ret.addr.entry)) begin
          for (int p = 0; p < NumPct; p++) begin
            if (ret_pct == PctIdxW'(p) && shadow_ret.addr.word[4:3] == '0) begin
              cfg_rd_rdata_o <= field_word(shadow_row[p], ret_min_word);
            end
          end
        end
      end
    end
  end

  // active ram: written by the copy, read by every update
  logic [NumStreams-1:0] active_valid_q;
  logic active_we_q;
  logic [IndexW-1:0] active_waddr_q;
  row_t active_wdata_q;
  logic [RamLatency:1] active_hist_valid_q;
  logic [RamLatency:1][IndexW-1:0] active_hist_addr_q;
  row_t [RamLatency:1] active_hist_data_q;
  logic [RowW-1:0] active_rdata;
  logic active_re;

  assign active_re = lookup_valid_i && !lookup_shadow;

  klt_ram_1r1w #(
      .Depth(NumStreams),
      .Width(RowW)
  ) u_active_ram (
      .clk_i  (clk_i),
      .we_i   (active_we_q),
      .waddr_i(active_waddr_q),
      .wdata_i(RowW'(active_wdata_q)),
      .re_i   (active_re),
      .raddr_i(lookup_stream_i),
      .rdata_o(active_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_we_q <= 1'b0;
      active_hist_valid_q <= '0;
      active_valid_q <= '0;
    end else begin
      active_we_q <= shadow_ret.copy;
      active_hist_valid_q <= RamLatency'({active_hist_valid_q, active_we_q});
      if (active_we_q) active_valid_q[active_waddr_q] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    active_waddr_q <= shadow_ret.stream;
    active_wdata_q <= shadow_row;
    active_hist_addr_q[1] <= active_waddr_q;
    active_hist_data_q[1] <= active_wdata_q;
    for (int k = 2; k <= RamLatency; k++) begin
      active_hist_addr_q[k] <= active_hist_addr_q[k-1];
      active_hist_data_q[k] <= active_hist_data_q[k-1];
    end
  end

  // lookups, the row from the active ram with the copy writes it missed, or from the shadow
  logic [RamLatency:1] lookup_valid_q;
  logic [RamLatency:1] lookup_word_valid_q;
  logic [RamLatency:1][IndexW-1:0] lookup_stream_q;
  logic lookup_word_valid_next;
  logic [IndexW-1:0] lookup_stream_next;
  pick_t active_pick_next;
  logic [1:0][RamLatency+1:0] lookup_pick_q;
  row_t [1:0][RamLatency+1:0] lookup_src;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_valid_q <= '0;
    end else begin
      lookup_valid_q <= RamLatency'({lookup_valid_q, active_re});
    end
  end

  always_ff @(posedge clk_i) begin
    lookup_word_valid_q[1] <= active_valid_q[lookup_stream_i];
    lookup_stream_q[1] <= lookup_stream_i;
    for (int k = 2; k <= RamLatency; k++) begin
      lookup_word_valid_q[k] <= lookup_word_valid_q[k-1];
      lookup_stream_q[k] <= lookup_stream_q[k-1];
    end
  end

  if (RamLatency > 1) begin : g_lookup_next_pipe
    assign lookup_word_valid_next = lookup_word_valid_q[RamLatency-1];
    assign lookup_stream_next = lookup_stream_q[RamLatency-1];
  end else begin : g_lookup_next_req
    assign lookup_word_valid_next = active_valid_q[lookup_stream_i];
    assign lookup_stream_next = lookup_stream_i;
  end

  assign active_pick_next = row_pick(
      shadow_ret.copy,
      shadow_ret.stream,
      RamLatency'({
        active_hist_valid_q, active_we_q
      }),
      (RamLatency * IndexW)'({
        active_hist_addr_q, active_waddr_q
      }),
      lookup_word_valid_next,
      lookup_stream_next
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_pick_q <= '0;
    end else if (ahead_lookup) begin
      lookup_pick_q <= {pick_t'(0), shadow_pick_next};
    end else begin
      lookup_pick_q <= {active_pick_next, pick_t'(0)};
    end
  end

  always_comb begin
    lookup_src[0][0] = shadow_wdata_q;
    lookup_src[1][0] = active_wdata_q;
    for (int k = 1; k <= RamLatency; k++) begin
      lookup_src[0][k] = shadow_hist_data_q[k];
      lookup_src[1][k] = active_hist_data_q[k];
    end
    lookup_src[0][RamLatency+1] = row_t'(shadow_rdata);
    lookup_src[1][RamLatency+1] = row_t'(active_rdata);
  end

  // thresholds reach the pipeline two cycles after the lookup, at either ram latency. The
  // sources go out unselected with their pick, so the decision compares each in parallel.
  if (RamLatency >= LookupDelay) begin : g_direct
    assign thresh_src_o  = lookup_src;
    assign thresh_pick_o = lookup_pick_q;
  end else begin : g_delayed
    row_t [LookupDelay-RamLatency:1] delay_q;
    row_t lookup_row;

    always_comb begin
      lookup_row = '0;
      for (int b = 0; b < 2; b++) begin
        for (int k = 0; k <= RamLatency + 1; k++) begin
          lookup_row |= lookup_pick_q[b][k] ? lookup_src[b][k] : '0;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      delay_q[1] <= lookup_row;
      for (int k = 2; k <= LookupDelay - RamLatency; k++) delay_q[k] <= delay_q[k-1];
    end

    always_comb begin
      thresh_src_o = '0;
      thresh_src_o[0] = delay_q[LookupDelay-RamLatency];
    end
    assign thresh_pick_o = NumSources'(1);
  end

  always_comb begin
    thresh_o = '0;
    for (int k = 0; k < NumSources; k++) thresh_o |= thresh_pick_o[k] ? thresh_src_o[k] : '0;
  end

`ifndef SYNTHESIS
  // one user of the shadow port per cycle, and nothing but the copy while it runs
  a_port_one_user :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {host_read, host_write, copying_q}
  ));
  a_no_host_in_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (pulse || hold_q || copying_q) |-> !host_read && !host_write);
  a_lookup_one_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(lookup_valid_q[RamLatency] && shadow_ret.lookup));
  // the picks registered a cycle early give what a decision on the returned row would
  a_shadow_pick :
  assert property (@(posedge clk_i) disable iff (!rst_ni) shadow_pick_q == row_pick(
      shadow_we_q,
      shadow_waddr_q,
      shadow_hist_valid_q,
      shadow_hist_addr_q,
      shadow_ret.word_valid,
      shadow_ret.stream
  ));
  a_active_pick :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !shadow_ret.lookup |-> lookup_pick_q[1] == row_pick(
      active_we_q,
      active_waddr_q,
      active_hist_valid_q,
      active_hist_addr_q,
      lookup_word_valid_q[RamLatency],
      lookup_stream_q[RamLatency]
  ));
  a_pick_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(thresh_pick_o));
  a_copy_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      copying_q |-> ##[0:NumStreams] !copying_q);
`endif

endmodule
