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

  typedef struct packed {
    logic host_read;
    logic host_write;
    logic copy;
    logic lookup;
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

  function automatic row_t picked_row(pick_t pick, row_t [RamLatency+1:0] src);
    row_t row;
    row = '0;
    for (int k = 0; k <= RamLatency + 1; k++) row |= pick[k] ? src[k] : '0;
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

  // shadow store: host reads and read-modify-writes, the copy and shadow lookups share its port
  logic shadow_re;
  logic [IndexW-1:0] shadow_raddr;
  shadow_read_t shadow_req;
  shadow_read_t [RamLatency:1] shadow_pipe_q;
  shadow_read_t shadow_ret;
  logic ahead_lookup;
  pick_t shadow_pick_next;
  pick_t shadow_pick_q;
  row_t [RamLatency+1:0] shadow_src;
  row_t shadow_row;
  logic ret_write;
  row_t merged_row;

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
  end

  assign shadow_re = copying_q || ((host_read || host_write) && !shadow_req.addr.space);
  assign shadow_raddr = shadow_req.stream;

  logic [RamLatency+1:0][RowW-1:0] shadow_words;

  klt_pct_fwd_store #(
      .Depth     (NumStreams),
      .Width     (RowW),
      .WriteDelay(1)
  ) u_shadow (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .we_i        (ret_write),
      .waddr_i     (shadow_ret.stream),
      .wdata_i     (RowW'(merged_row)),
      .re_i        (shadow_re),
      .raddr_i     (shadow_raddr),
      .pick_next_o (shadow_pick_next),
      .pick_o      (shadow_pick_q),
      .src_o       (shadow_words),
      .rdata_o     (),
      .copy_re_i   (1'b0),
      .copy_raddr_i('0),
      .copy_rdata_o(),
      .peek_addr_i ('0),
      .peek_valid_o(),
      .peek_data_o ()
  );

  assign shadow_src = shadow_words;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_pipe_q <= '0;
    end else begin
      shadow_pipe_q[1] <= shadow_req;
      for (int k = 2; k <= RamLatency; k++) shadow_pipe_q[k] <= shadow_pipe_q[k-1];
    end
  end

  // the returned row, with the writes issued since its read laid over it
  assign shadow_ret = shadow_pipe_q[RamLatency];

  if (RamLatency > 1) begin : g_shadow_next_pipe
    assign ahead_lookup = shadow_pipe_q[RamLatency-1].lookup;
  end else begin : g_shadow_next_req
    assign ahead_lookup = shadow_req.lookup;
  end

  assign shadow_row = picked_row(shadow_pick_q, shadow_src);

  // host write: merge the strobed bytes into its field and write the row a cycle later
  logic [PctIdxW-1:0] ret_pct;
  logic ret_min_word;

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

  // active store: written by the copy, read by every update
  logic active_re;
  pick_t active_pick_q;
  row_t [RamLatency+1:0] active_src;

  assign active_re = lookup_valid_i && !lookup_shadow;

  logic [RamLatency+1:0][RowW-1:0] active_words;

  // a lookup that reads the shadow row leaves this store idle, so its pick is empty
  klt_pct_fwd_store #(
      .Depth     (NumStreams),
      .Width     (RowW),
      .WriteDelay(1)
  ) u_active (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .we_i        (shadow_ret.copy),
      .waddr_i     (shadow_ret.stream),
      .wdata_i     (RowW'(shadow_row)),
      .re_i        (active_re),
      .raddr_i     (lookup_stream_i),
      .pick_next_o (),
      .pick_o      (active_pick_q),
      .src_o       (active_words),
      .rdata_o     (),
      .copy_re_i   (1'b0),
      .copy_raddr_i('0),
      .copy_rdata_o(),
      .peek_addr_i ('0),
      .peek_valid_o(),
      .peek_data_o ()
  );

  assign active_src = active_words;

  // lookups, the row from the active store with the copy writes it missed, or from the shadow
  logic [RamLatency:1] lookup_valid_q;
  pick_t lookup_shadow_pick_q;
  logic [1:0][RamLatency+1:0] lookup_pick_q;
  row_t [1:0][RamLatency+1:0] lookup_src;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_valid_q <= '0;
      lookup_shadow_pick_q <= '0;
    end else begin
      lookup_valid_q <= RamLatency'({lookup_valid_q, active_re});
      lookup_shadow_pick_q <= ahead_lookup ? shadow_pick_next : '0;
    end
  end

  assign lookup_pick_q = {active_pick_q, lookup_shadow_pick_q};
  assign lookup_src = {active_src, shadow_src};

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
  a_pick_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(thresh_pick_o));
  a_copy_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      copying_q |-> ##[0:NumStreams] !copying_q);
`endif

endmodule
