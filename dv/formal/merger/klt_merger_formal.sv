module klt_merger_formal
  import klt_pkg::*;
#(
    parameter int unsigned NumPorts = 2,
    parameter int unsigned SkewCycles = 4,
    parameter int unsigned ScrubPeriod = 8,
    parameter bit Strict = 1'b0,
    parameter int unsigned Bound = 8,
    parameter logic [31:0] TapStart = 32'd16,
    parameter logic [31:0] Window = 32'd16
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  klt_key_t                   tap_i,
    input  logic                       boundary_i,
    input  logic        [NumPorts-1:0] ev_valid_i,
    input  klt_key_t    [NumPorts-1:0] ev_key_i,
    input  klt_key_t    [NumPorts-1:0] watermark_i,
    input  logic                       track_i,
    output logic        [NumPorts-1:0] ev_ready_o,
    output logic                       out_valid_o,
    output klt_merged_t                out_o,
    output logic                       tracked_out_o
);

  localparam int unsigned SkewColumns = 2 * SkewCycles;
  localparam int unsigned SeqW = 8;
  localparam int unsigned HeldMax = 4;
  localparam int unsigned OrderRankW = $clog2(NumPorts + 1);

  function automatic klt_cfg_t small_cfg();
    klt_cfg_t cfg;
    cfg = KltCfgFull;
    cfg.NumPorts = NumPorts;
    cfg.MergerSkewCycles = SkewCycles;
    cfg.ScrubPeriod = ScrubPeriod;
    return cfg;
  endfunction

  localparam klt_cfg_t Cfg = small_cfg();

  function automatic logic key_lt(klt_key_t a, klt_key_t b);
    klt_key_t diff;
    diff = a - b;
    return diff[KeyW-1];
  endfunction

  function automatic logic lags(klt_key_t tap, klt_key_t wm);
    klt_key_t diff;
    diff = tap - wm;
    return !diff[KeyW-1] && (diff > KeyW'(SkewColumns));
  endfunction

  function automatic logic in_window(klt_key_t tap, klt_key_t key);
    klt_key_t diff;
    diff = tap - key;
    return diff < Window;
  endfunction

  // order of released items: key, then the token, then ports by number
  function automatic logic item_before(klt_key_t a, logic [OrderRankW-1:0] rank_a, klt_key_t b,
                                       logic [OrderRankW-1:0] rank_b);
    return key_lt(a, b) || (a == b && rank_a < rank_b);
  endfunction

  klt_tb_out_t tb;
  klt_event_t [NumPorts-1:0] ev;
  klt_merger_cnt_t cnt;
  logic [NumPorts-1:0][SeqW-1:0] push_seq_q;
  logic [NumPorts-1:0] push;

  // run length since reset, saturating
  logic [1:0] run_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) run_q <= '0;
    else if (run_q != 2'd3) run_q <= run_q + 1'b1;
  end

  always_comb begin
    tb = '0;
    tb.tap = tap_i;
    tb.boundary = boundary_i;
    tb.token.key = tap_i;
    for (int p = 0; p < NumPorts; p++) begin
      ev[p] = '0;
      ev[p].kind = KindUpdate;
      ev[p].port = PortW'(p);
      ev[p].key = ev_key_i[p];
      ev[p].seq = 64'(push_seq_q[p]);
    end
  end

  klt_merger #(
      .Cfg(Cfg)
  ) u_merger (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .tb_i       (tb),
      .ev_valid_i (ev_valid_i),
      .ev_ready_o (ev_ready_o),
      .ev_i       (ev),
      .watermark_i(watermark_i),
      .out_valid_o(out_valid_o),
      .out_o      (out_o),
      .cnt_o      (cnt)
  );

  assign push = ev_valid_i & ev_ready_o;

  // released item
  logic out_event;
  logic out_ordered;
  klt_key_t out_key;
  logic [PortW-1:0] out_port;
  logic [SeqW-1:0] out_seq;
  logic [OrderRankW-1:0] out_rank;

  assign out_event = out_valid_o && !out_o.token;
  assign out_ordered = out_valid_o && !out_o.late;
  assign out_key = out_o.event_data.key;
  assign out_port = out_o.event_data.port;
  assign out_seq = out_o.event_data.seq[SeqW-1:0];
  assign out_rank = out_o.token ? '0 : OrderRankW'(out_port) + 1'b1;

  // environment history
  logic [NumPorts-1:0] stall_q;
  klt_key_t [NumPorts-1:0] stall_key_q;
  logic [NumPorts-1:0] pushed_q;
  klt_key_t [NumPorts-1:0] pushed_key_q;
  klt_key_t [NumPorts-1:0] wm_d1_q;
  klt_key_t [NumPorts-1:0] wm_d2_q;
  klt_key_t [NumPorts-1:0] wm_d3_q;
  klt_key_t tap_d1_q;
  klt_key_t tap_d2_q;
  klt_key_t tap_d3_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stall_q  <= '0;
      pushed_q <= '0;
    end else begin
      stall_q  <= ev_valid_i & ~ev_ready_o;
      pushed_q <= pushed_q | push;
    end
  end

  always_ff @(posedge clk_i) begin
    stall_key_q <= ev_key_i;
    wm_d1_q <= watermark_i;
    wm_d2_q <= wm_d1_q;
    wm_d3_q <= wm_d2_q;
    tap_d1_q <= tap_i;
    tap_d2_q <= tap_d1_q;
    tap_d3_q <= tap_d2_q;
    for (int p = 0; p < NumPorts; p++) begin
      if (push[p]) pushed_key_q[p] <= ev_key_i[p];
    end
  end

  // events taken and not yet released, per port in order
  logic [NumPorts-1:0][$clog2(HeldMax+1)-1:0] held_count_q;
  klt_key_t [NumPorts-1:0][HeldMax-1:0] held_key_q;
  logic [NumPorts-1:0][SeqW-1:0] out_seq_q;
  logic [NumPorts-1:0] leave;

  // first held event of each port as the merger saw it when choosing the current release
  logic [NumPorts-1:0] first_valid_q;
  klt_key_t [NumPorts-1:0] first_key_q;

  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    assign leave[p] = out_event && out_port == PortW'(p);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        held_count_q[p] <= '0;
        push_seq_q[p] <= '0;
        out_seq_q[p] <= '0;
        first_valid_q[p] <= 1'b0;
      end else begin
        held_count_q[p] <= held_count_q[p] + push[p] - leave[p];
        if (push[p]) push_seq_q[p] <= push_seq_q[p] + 1'b1;
        if (leave[p]) out_seq_q[p] <= out_seq_q[p] + 1'b1;
        first_valid_q[p] <= (held_count_q[p] > (leave[p] ? 1 : 0));
      end
    end

    always_ff @(posedge clk_i) begin
      first_key_q[p] <= leave[p] ? held_key_q[p][1] : held_key_q[p][0];
      for (int i = 0; i < HeldMax; i++) begin
        logic [$clog2(HeldMax+1)-1:0] slot;
        slot = held_count_q[p] - leave[p];
        if (leave[p] && i < HeldMax - 1) held_key_q[p][i] <= held_key_q[p][i+1];
        if (push[p] && i == int'(slot)) held_key_q[p][i] <= ev_key_i[p];
      end
    end
  end

  // last in-order release
  logic last_valid_q;
  klt_key_t last_key_q;
  logic [OrderRankW-1:0] last_rank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_valid_q <= 1'b0;
      last_key_q   <= '0;
      last_rank_q  <= '0;
    end else if (out_ordered) begin
      last_valid_q <= 1'b1;
      last_key_q   <= out_key;
      last_rank_q  <= out_rank;
    end
  end

  // boundary token
  logic token_held_q;
  klt_key_t token_key_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      token_held_q <= 1'b0;
      token_key_q  <= '0;
    end else if (boundary_i && run_q != 2'd0) begin
      token_held_q <= 1'b1;
      token_key_q  <= tap_i;
    end else if (out_valid_o && out_o.token) begin
      token_held_q <= 1'b0;
    end
  end

  // tracked event: one event chosen by track_i, released once and within Bound cycles of
  // every other watermark passing it, late releases not counted
  logic track_seen_q;
  logic track_inside_q;
  logic [PortW-1:0] track_port_q;
  logic [SeqW-1:0] track_seq_q;
  klt_key_t track_key_q;
  logic [$clog2(Bound+2)-1:0] wait_q;
  logic track_out;
  logic track_ready;
  logic [NumPorts-1:0] track_port_push;

  always_comb begin
    track_ready = 1'b1;
    for (int p = 0; p < NumPorts; p++) begin
      if (PortW'(p) != track_port_q && !key_lt(track_key_q, watermark_i[p])) track_ready = 1'b0;
    end
    track_port_push = '0;
    for (int p = 0; p < NumPorts; p++) begin
      if (push[p] && track_port_push == '0) track_port_push[p] = 1'b1;
    end
  end

  assign track_out = out_event && track_inside_q && out_port == track_port_q && out_seq == track_seq_q;
  assign tracked_out_o = track_out;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_seen_q <= 1'b0;
      track_inside_q <= 1'b0;
      track_port_q <= '0;
      track_seq_q <= '0;
      track_key_q <= '0;
      wait_q <= '0;
    end else begin
      if (track_i && !track_seen_q && |push) begin
        track_seen_q   <= 1'b1;
        track_inside_q <= 1'b1;
        for (int p = 0; p < NumPorts; p++) begin
          if (track_port_push[p]) begin
            track_port_q <= PortW'(p);
            track_seq_q  <= push_seq_q[p];
            track_key_q  <= ev_key_i[p];
          end
        end
      end else if (track_out) begin
        track_inside_q <= 1'b0;
      end
      if (!track_inside_q || track_out) wait_q <= '0;
      else if (track_ready && !(out_valid_o && out_o.late) && wait_q <= Bound)
        wait_q <= wait_q + 1'b1;
    end
  end

  // environment: the contract of the parsers and the time base
  logic [NumPorts-1:0] env_held;
  logic [NumPorts-1:0] env_keys_rise;
  logic [NumPorts-1:0] env_wm_rise;
  logic [NumPorts-1:0] env_visible_after_wm;
  logic [NumPorts-1:0] env_window;
  logic [NumPorts-1:0] env_no_lag;
  logic env_tap_step;
  logic env_one_token;

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      env_held[p] = !stall_q[p] || (ev_valid_i[p] && ev_key_i[p] == stall_key_q[p]);
      env_keys_rise[p] = !ev_valid_i[p] || !pushed_q[p] || !key_lt(ev_key_i[p], pushed_key_q[p]);
      env_wm_rise[p] = (run_q == '0) || !key_lt(watermark_i[p], wm_d1_q[p]);
      env_visible_after_wm[p] = !ev_valid_i[p] || stall_q[p] || (run_q == '0) ||
          !key_lt(ev_key_i[p], wm_d1_q[p]);
      env_window[p] = in_window(tap_i, watermark_i[p]) &&
          (!ev_valid_i[p] || in_window(tap_i, ev_key_i[p]));
      env_no_lag[p] = !Strict || !lags(tap_i, watermark_i[p]);
    end
    env_tap_step  = (run_q == '0) || (tap_i == tap_d1_q + 32'd2);
    env_one_token = !boundary_i || !token_held_q;
  end

  // checks
  logic chk_order;
  logic chk_release_rule;
  logic chk_port_order;
  logic chk_token;
  logic chk_track_bound;
  logic chk_no_late;

  always_comb begin
    chk_order = !(out_ordered && last_valid_q) ||
        !item_before(out_key, out_rank, last_key_q, last_rank_q);

    // every other port either holds a later event, has its watermark past the item or lagged
    // when the merger last looked at the skew
    chk_release_rule = 1'b1;
    if (out_ordered && run_q == 2'd3) begin
      for (int p = 0; p < NumPorts; p++) begin
        logic passed;
        if (out_o.token) passed = !key_lt(wm_d2_q[p], out_key);
        else passed = key_lt(out_key, wm_d2_q[p]);
        if (!(out_event && out_port == PortW'(p)) && !passed && !lags(
                tap_d3_q, wm_d3_q[p]
            ) && !(first_valid_q[p] && item_before(
                out_key, out_rank, first_key_q[p], OrderRankW'(p + 1)
            )))
          chk_release_rule = 1'b0;
      end
    end

    chk_port_order = 1'b1;
    if (out_event) begin
      chk_port_order = out_port < PortW'(NumPorts);
      for (int p = 0; p < NumPorts; p++) begin
        if (out_port == PortW'(p) && (held_count_q[p] == '0 || out_seq != out_seq_q[p]))
          chk_port_order = 1'b0;
      end
    end

    chk_token = !(out_valid_o && out_o.token) || (token_held_q && out_key == token_key_q && !out_o.late);
    chk_track_bound = (wait_q <= Bound);
    chk_no_late = !Strict || !(out_valid_o && out_o.late);
  end

`ifdef FORMAL
  logic init_q = 1'b0;

  always_ff @(posedge clk_i) init_q <= 1'b1;

  // tap time is a known count, so the solver works on small key differences
  assume property (@(posedge clk_i) init_q || (!rst_ni && tap_i == TapStart));
  assume property (@(posedge clk_i) !init_q || tap_i == tap_d1_q + 32'd2);
  assume property (@(posedge clk_i) !rst_ni || &env_held);
  assume property (@(posedge clk_i) !rst_ni || &env_keys_rise);
  assume property (@(posedge clk_i) !rst_ni || &env_wm_rise);
  assume property (@(posedge clk_i) !rst_ni || &env_visible_after_wm);
  assume property (@(posedge clk_i) !rst_ni || &env_window);
  assume property (@(posedge clk_i) !rst_ni || &env_no_lag);
  assume property (@(posedge clk_i) !rst_ni || env_one_token);

  assert property (@(posedge clk_i) !rst_ni || chk_order);
  assert property (@(posedge clk_i) !rst_ni || chk_release_rule);
  assert property (@(posedge clk_i) !rst_ni || chk_port_order);
  assert property (@(posedge clk_i) !rst_ni || chk_token);
  assert property (@(posedge clk_i) !rst_ni || chk_track_bound);
  assert property (@(posedge clk_i) !rst_ni || chk_no_late);
`else
  for (genvar p = 0; p < NumPorts; p++) begin : g_env_sva
    m_held :
    assume property (@(posedge clk_i) disable iff (!rst_ni)
        ev_valid_i[p] && !ev_ready_o[p] |=> ev_valid_i[p] && $stable(
        ev_key_i[p]
    ));
    m_keys_rise :
    assume property (@(posedge clk_i) disable iff (!rst_ni) env_keys_rise[p]);
    m_wm_rise :
    assume property (@(posedge clk_i) disable iff (!rst_ni) run_q != '0 |-> !key_lt(
        watermark_i[p], $past(watermark_i[p])
    ));
    m_visible_after_wm :
    assume property (@(posedge clk_i) disable iff (!rst_ni)
        ev_valid_i[p] && !stall_q[p] && run_q != '0 |-> !key_lt(
        ev_key_i[p], $past(watermark_i[p])
    ));
    m_window :
    assume property (@(posedge clk_i) disable iff (!rst_ni) env_window[p]);
    m_no_lag :
    assume property (@(posedge clk_i) disable iff (!rst_ni) env_no_lag[p]);
  end
  m_tap_step :
  assume property (@(posedge clk_i) disable iff (!rst_ni) run_q != '0 |-> tap_i == $past(
      tap_i
  ) + 32'd2);
  m_one_token :
  assume property (@(posedge clk_i) disable iff (!rst_ni) boundary_i |-> !token_held_q);

  a_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_ordered && last_valid_q |-> !item_before(
      out_key, out_rank, last_key_q, last_rank_q
  ));
  a_release_rule :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_ordered && run_q == 2'd3 |-> chk_release_rule);
  a_port_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_event |-> chk_port_order);
  a_token :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o && out_o.token |-> token_held_q && out_key == token_key_q && !out_o.late);
  a_track_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wait_q <= Bound);
  a_no_late :
  assert property (@(posedge clk_i) disable iff (!rst_ni) Strict |-> !(out_valid_o && out_o.late));
`endif

endmodule
