module klt_merger
  import klt_pkg::*;
#(
    parameter klt_cfg_t Cfg = KltCfgFull
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  klt_tb_out_t                        tb_i,
    input  logic            [Cfg.NumPorts-1:0] ev_valid_i,
    output logic            [Cfg.NumPorts-1:0] ev_ready_o,
    input  klt_event_t      [Cfg.NumPorts-1:0] ev_i,
    input  klt_key_t        [Cfg.NumPorts-1:0] watermark_i,
    output logic                               out_valid_o,
    output klt_merged_t                        out_o,
    output klt_merger_cnt_t                    cnt_o
);

  localparam int unsigned NumPorts = Cfg.NumPorts;
  localparam int unsigned NumCand = NumPorts + 1;
  localparam int unsigned TokenIdx = NumPorts;
  localparam int unsigned SkewColumns = 2 * Cfg.MergerSkewCycles;
  localparam int unsigned SlotW = $clog2(Cfg.ScrubPeriod);
  localparam int unsigned PortRankW = $clog2(NumPorts + 1);

  // The lag flag trails the parser's event queue by five cycles, and a port's last event can
  // leave the merger two cycles after it lands there, so a port is left out only after four
  // cycles without an event.
  localparam int unsigned QuietCycles = 4;

  // Key a is before key b when a - b is negative. The borrow into the sign is found in byte
  // groups side by side, so that no borrow chain in the release choice spans more than a byte.
  function automatic logic key_lt(klt_key_t a, klt_key_t b);
    logic borrow;
    borrow = 1'b0;
    for (int g = 0; g < KeyW / 8; g++) begin
      logic [7:0] group_a;
      logic [7:0] group_b;
      group_a = a[8*g+:8];
      group_b = b[8*g+:8];
      if (g == KeyW / 8 - 1) begin
        group_a[7] = 1'b0;
        group_b[7] = 1'b0;
      end
      borrow = (group_a < group_b) || ((group_a == group_b) && borrow);
    end
    return a[KeyW-1] ^ b[KeyW-1] ^ borrow;
  endfunction

  // tap - wm lies in (SkewColumns, 2^31) exactly when neither tap nor tap - SkewColumns - 1 is
  // before wm, which keeps a subtract and a compare out of one cycle
  function automatic logic key_lags(klt_key_t tap, klt_key_t tap_skew, klt_key_t wm);
    return !key_lt(tap, wm) && !key_lt(tap_skew, wm);
  endfunction

  logic active_q;

  // head prefetch
  klt_event_t head_q[NumPorts];
  klt_key_t order_key_q[NumPorts];
  klt_event_t next_q[NumPorts];
  logic [1:0] fill_q[NumPorts];
  logic [NumPorts-1:0] head_valid;
  logic [NumPorts-1:0] push;

  // watermarks, one cycle old, and their lag one cycle later
  klt_key_t wm_q[NumPorts];
  klt_key_t tap_q;
  klt_key_t tap_skew_q;
  logic [NumPorts-1:0] lag_q;
  logic [NumPorts-1:0] held_q[QuietCycles-1];
  logic [NumPorts-1:0] quiet;
  logic [NumPorts-1:0] left_out;

  // held boundary token
  logic token_valid_q;
  klt_token_t token_q;
  klt_key_t token_order_key_q;

  // release state
  logic last_valid_q;
  klt_key_t last_q;
  logic [PortRankW-1:0] last_rank_q;
  logic [SlotW-1:0] slot_q;
  logic [IntervalW-1:0] interval_q;
  logic [MsgIdxW-1:0] msg_idx_q;
  logic out_token_q;
  logic out_apply_q;
  logic out_late_q;
  logic [IntervalW-1:0] out_interval_q;
  klt_event_t out_event_q;

  // floor of unreleased keys, a heap with the ports as leaves
  logic [2*NumPorts-1:1] node_valid_q;
  klt_key_t node_key_q[2*NumPorts];
  logic floor_valid;
  klt_key_t floor_key;
  logic floor_past_token;
  logic raise;

  // candidates
  logic [NumCand-1:0] cand_valid;
  klt_key_t cand_key[NumCand];
  logic [NumCand-1:0][NumCand-1:0] precedes;
  logic [NumCand-1:0] is_min;
  logic [NumCand-1:0] eligible;
  logic [NumPorts-1:0] late;
  logic [NumPorts-1:0] late_pick;
  logic [NumCand-1:0] pick;
  logic [NumCand-1:0] in_order_pick;
  logic blank;
  logic any_late;
  logic release_any;
  logic release_in_order;
  logic release_token;
  logic release_event;
  klt_event_t pick_event;
  klt_key_t pick_key;
  klt_key_t in_order_key;
  logic [PortRankW-1:0] in_order_rank;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      tap_q <= '0;
      tap_skew_q <= '0;
    end else begin
      active_q <= 1'b1;
      tap_q <= tb_i.tap;
      tap_skew_q <= tb_i.tap - KeyW'(SkewColumns + 1);
    end
  end

  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    assign head_valid[p] = (fill_q[p] != 2'd0);
    assign ev_ready_o[p] = active_q && (fill_q[p] != 2'd2);
    assign push[p] = ev_valid_i[p] && ev_ready_o[p];
    assign left_out[p] = quiet[p] && lag_q[p];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        fill_q[p] <= 2'd0;
      end else begin
        unique case ({
          pick[p], push[p]
        })
          2'b01:   fill_q[p] <= fill_q[p] + 2'd1;
          2'b10:   fill_q[p] <= fill_q[p] - 2'd1;
          default: fill_q[p] <= fill_q[p];
        endcase
      end
    end

    // A release shifts the second entry forward and a push fills the first free slot. Every
    // push also writes the second entry, where it is unused unless it stays there, so that
    // the release choice does not reach its enables.
    always_ff @(posedge clk_i) begin
      if (pick[p] && fill_q[p] == 2'd2) head_q[p] <= next_q[p];
      if (push[p] && (fill_q[p] == 2'd0 || (fill_q[p] == 2'd1 && pick[p]))) head_q[p] <= ev_i[p];
      if (push[p]) next_q[p] <= ev_i[p];
    end

    // A copy of the head key feeds the pairwise order alone, which halves the load on each key
    // bit ahead of the release choice. It is kept apart so that synthesis does not join it with
    // the head.
    (* keep *)
    always_ff @(posedge clk_i) begin
      if (pick[p] && fill_q[p] == 2'd2) order_key_q[p] <= next_q[p].key;
      if (push[p] && (fill_q[p] == 2'd0 || (fill_q[p] == 2'd1 && pick[p]))) begin
        order_key_q[p] <= ev_i[p].key;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wm_q[p]  <= '0;
        lag_q[p] <= 1'b0;
      end else begin
        wm_q[p]  <= watermark_i[p];
        lag_q[p] <= active_q && key_lags(tap_q, tap_skew_q, wm_q[p]);
      end
    end

    // an equal key is late only behind a higher port already released
    assign late[p] = last_valid_q && head_valid[p] && (key_lt(
        head_q[p].key, last_q
    ) || (head_q[p].key == last_q && PortRankW'(p + 1) < last_rank_q));
  end

  // recent heads
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < QuietCycles - 1; i++) held_q[i] <= '0;
    end else begin
      held_q[0] <= head_valid;
      for (int i = 1; i < QuietCycles - 1; i++) held_q[i] <= held_q[i-1];
    end
  end

  always_comb begin
    quiet = ~head_valid;
    for (int i = 0; i < QuietCycles - 1; i++) quiet = quiet & ~held_q[i];
  end

  // token slot
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      token_valid_q <= 1'b0;
      token_q <= '0;
    end else if (active_q && tb_i.boundary) begin
      token_valid_q <= 1'b1;
      token_q <= tb_i.token;
    end else if (release_token) begin
      token_valid_q <= 1'b0;
    end
  end

  (* keep *)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) token_order_key_q <= '0;
    else if (active_q && tb_i.boundary) token_order_key_q <= tb_i.token.key;
  end

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      cand_valid[p] = head_valid[p];
      cand_key[p]   = head_q[p].key;
    end
    cand_valid[TokenIdx] = token_valid_q;
    cand_key[TokenIdx]   = token_q.key;
  end

  // pairwise order: lower port first on equal keys, the token before any event of its key
  klt_key_t order_key[NumCand];

  always_comb begin
    for (int p = 0; p < NumPorts; p++) order_key[p] = order_key_q[p];
    order_key[TokenIdx] = token_order_key_q;
  end

  always_comb begin
    precedes = '0;
    for (int i = 0; i < NumCand; i++) begin
      precedes[i][i] = 1'b1;
      for (int j = i + 1; j < NumCand; j++) begin
        logic less;
        logic equal;
        less  = key_lt(order_key[i], order_key[j]);
        equal = (order_key[i] == order_key[j]);
        if (j == TokenIdx) begin
          precedes[i][j] = less;
          precedes[j][i] = !less;
        end else begin
          precedes[i][j] = less || equal;
          precedes[j][i] = !less && !equal;
        end
      end
    end
  end

  // a port without a head bounds every candidate by its watermark unless it is left out
  always_comb begin
    for (int i = 0; i < NumCand; i++) begin
      is_min[i]   = cand_valid[i] && &(precedes[i] | ~cand_valid);
      eligible[i] = 1'b1;
      for (int p = 0; p < NumPorts; p++) begin
        logic bound_ok;
        if (i == TokenIdx) bound_ok = !key_lt(wm_q[p], cand_key[i]);
        else bound_ok = key_lt(cand_key[i], wm_q[p]);
        if (p != i && !head_valid[p] && !left_out[p] && !bound_ok) eligible[i] = 1'b0;
      end
    end
  end

  // release choice
  always_comb begin
    late_pick = late & ~(late - NumPorts'(1));
    blank = (slot_q == SlotW'(Cfg.ScrubPeriod - 1));
    any_late = |late;
    in_order_pick = blank ? '0 : is_min & eligible;
    pick = '0;
    if (!blank) begin
      if (any_late) pick[NumPorts-1:0] = late_pick;
      else pick = in_order_pick;
    end

    // the release flags are formed beside the pick, so that the late choice reaches them
    // through one gate
    release_any = (any_late && !blank) || |in_order_pick;
    release_in_order = !any_late && |in_order_pick;
    release_token = !any_late && in_order_pick[TokenIdx];
    release_event = (any_late && !blank) || |in_order_pick[NumPorts-1:0];
  end

  always_comb begin
    pick_event = '0;
    for (int p = 0; p < NumPorts; p++) begin
      if (pick[p]) pick_event = pick_event | head_q[p];
    end
    if (release_token) begin
      pick_event.kind = KindToken;
      pick_event.key  = token_q.key;
      pick_event.ts   = token_q.time_at;
    end
    pick_key = pick_event.key;
  end

  // key and rank of an in-order release, taken apart from the late choice
  always_comb begin
    in_order_key  = '0;
    in_order_rank = '0;
    for (int i = 0; i < NumCand; i++) begin
      if (in_order_pick[i]) in_order_key = in_order_key | cand_key[i];
    end
    for (int p = 0; p < NumPorts; p++) begin
      if (in_order_pick[p]) in_order_rank = PortRankW'(p + 1);
    end
  end

  // floor tree over the heads and the watermarks of empty ports, one level per cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      node_valid_q <= '0;
    end else begin
      for (int p = 0; p < NumPorts; p++) begin
        node_valid_q[NumPorts+p] <= head_valid[p] || (active_q && !left_out[p]);
      end
      for (int n = 1; n < NumPorts; n++) begin
        node_valid_q[n] <= node_valid_q[2*n] || node_valid_q[2*n+1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < NumPorts; p++) begin
      node_key_q[NumPorts+p] <= head_valid[p] ? head_q[p].key : wm_q[p];
    end
    for (int n = 1; n < NumPorts; n++) begin
      if (!node_valid_q[2*n] || (node_valid_q[2*n+1] && key_lt(node_key_q[2*n+1], node_key_q[2*n])))
        node_key_q[n] <= node_key_q[2*n+1];
      else node_key_q[n] <= node_key_q[2*n];
    end
  end

  assign floor_valid = node_valid_q[1];
  assign floor_key = node_key_q[1];

  // last released key, raised to the floor while nothing is released
  // a held token caps the raise, or its own release would lower the key
  assign floor_past_token = token_valid_q && key_lt(token_q.key, floor_key);

  assign raise = floor_valid && (!last_valid_q || key_lt(last_q, floor_key)) && !floor_past_token;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_valid_q <= 1'b0;
      last_q <= '0;
      last_rank_q <= '0;
    end else if (release_in_order) begin
      last_valid_q <= 1'b1;
      last_q <= in_order_key;
      last_rank_q <= in_order_rank;
    end else if (raise) begin
      last_valid_q <= 1'b1;
      last_q <= floor_key;
      last_rank_q <= '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q <= '0;
      interval_q <= '0;
      msg_idx_q <= '0;
    end else begin
      slot_q <= slot_q + 1'b1;
      if (release_token) interval_q <= token_q.interval;
      if (out_valid_o && !out_token_q) msg_idx_q <= msg_idx_q + 1'b1;
    end
  end

  // output register, with the event count kept behind it and off the release path
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_o <= 1'b0;
      cnt_o <= '0;
    end else begin
      out_valid_o <= release_any;
      cnt_o.late <= release_event && any_late;
      cnt_o.skew_excluded <= release_in_order && |left_out;
    end
  end

  always_ff @(posedge clk_i) begin
    if (release_any) begin
      out_token_q <= release_token;
      out_apply_q <= release_token && token_q.apply;
      out_late_q <= any_late;
      out_interval_q <= release_token ? token_q.interval : interval_q;
      out_event_q <= pick_event;
    end
  end

  assign out_o = '{
          token: out_token_q,
          apply: out_apply_q,
          late: out_late_q,
          interval: out_interval_q,
          msg_idx: msg_idx_q,
          event_data: out_event_q
      };

`ifndef SYNTHESIS
  logic last_from_event_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) last_from_event_q <= 1'b0;
    else if (release_event && !any_late) last_from_event_q <= 1'b1;
    else if (release_token || raise) last_from_event_q <= 1'b0;
  end

  initial begin
    if (NumPorts != 2 ** $clog2(NumPorts)) $error("NumPorts must be a power of two");
  end

  // selection
  a_pick_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(pick));
  a_min_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(is_min));
  a_pick_has_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (pick[NumPorts-1:0] & ~head_valid) == '0);
  a_blank_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) blank |-> !release_any);
  a_release_flags :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      release_any == |pick && release_token == pick[TokenIdx] &&
      release_event == |pick[NumPorts-1:0] && release_in_order == (release_any && !any_late));
  a_in_order_key :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      release_in_order |-> in_order_key == pick_key);

  // handshake and prefetch occupancy
  for (genvar p = 0; p < NumPorts; p++) begin : g_port_sva
    a_fill_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni) fill_q[p] <= 2'd2);
    a_order_key_copy :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        head_valid[p] |-> order_key_q[p] == head_q[p].key);
    a_head_in_order :
    assert property (@(posedge clk_i) disable iff (!rst_ni) fill_q[p] == 2'd2 |-> !key_lt(
        next_q[p].key, head_q[p].key
    ));
    a_watermark_monotonic :
    assert property (@(posedge clk_i) disable iff (!rst_ni) active_q |-> !key_lt(
        watermark_i[p], wm_q[p]
    ));
    a_valid_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        ev_valid_i[p] && !ev_ready_o[p] && active_q |=> ev_valid_i[p] && $stable(
        ev_i[p]
    ));
  end
  a_left_out_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (left_out & head_valid) == '0);
  a_token_key_copy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      token_valid_q |-> token_order_key_q == token_q.key);
  a_token_not_lost :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tb_i.boundary |-> !token_valid_q);

  // released order: non-late keys never go back, and nothing of a token's key precedes it
  a_key_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      release_any && !any_late && last_valid_q |-> !key_lt(
      pick_key, last_q
  ));
  a_token_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      release_token && last_valid_q && last_from_event_q |-> key_lt(
      last_q, token_q.key
  ));
  a_floor_monotonic :
  assert property (@(posedge clk_i) disable iff (!rst_ni) last_valid_q && $past(
      last_valid_q
  ) |-> !key_lt(
      last_q, $past(last_q)
  ));
`endif

endmodule
