module klt_pct_marker
  import klt_pkg::*;
  import klt_pct_pkg::*;
#(
    parameter  int unsigned NumStreams = 64,
    localparam int unsigned NumPct     = NumPctFmt,
    localparam int unsigned IndexW     = (NumStreams > 1) ? $clog2(NumStreams) : 1,
    localparam int unsigned RowW       = NumPct * $bits(klt_pct_window_t)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic apply_now_i,
    input logic [NumPct-1:0] q_change_i,
    input logic read_valid_i,
    input logic [IndexW-1:0] read_stream_i,
    input logic [IndexW-1:0] look_stream_i,
    input logic update_i,
    input logic probe_i,
    input logic swap_i,
    input logic [NumPct-1:0] swap_replace_i,
    input logic [IndexW-1:0] stream_i,
    input klt_bin_t bin_i,
    input klt_pct_word_t word_i,
    input logic [PctIdxW-1:0] tag_i,
    input klt_pct_count_t sum_i,
    input klt_pct_count_t sum_less_i,
    input klt_pct_lanes_t counts_i,
    input klt_pct_rank_t [NumPct-1:0] rank_i,
    output klt_pct_window_t [NumPct-1:0] state_o,
    output klt_pct_word_t [NumPct-1:0] window_o,
    output logic [NumPct-1:0] replace_o,
    output klt_pct_word_t [NumStreams-1:0][NumPct-1:0] windows_o,
    output logic [NumStreams-1:0][NumPct-1:0] placed_o,
    output logic [NumStreams-1:0][WordsPerStream-1:0] occupied_o,
    output klt_pct_word_t [NumPct-1:0] prev_window_o,
    input logic host_read_valid_i,
    input logic [IndexW-1:0] host_read_stream_i,
    output klt_pct_row_t host_row_o,
    output logic stop_o,
    output logic go_o,
    output logic [IndexW-1:0] answer_stream_o,
    output logic [PctIdxW-1:0] answer_tag_o,
    output logic answer_up_o
);

  typedef klt_pct_count_t count_t;
  typedef klt_pct_word_t word_t;
  typedef klt_pct_lane_t lane_t;
  typedef klt_pct_rank_t rank_t;
  typedef klt_pct_window_t window_state_t;
  typedef klt_pct_row_t row_t;

  word_t [NumStreams-1:0][NumPct-1:0] window_q;
  logic [NumStreams-1:0][NumPct-1:0] placed_q;
  logic [NumStreams-1:0][WordsPerStream-1:0] occupied_q;
  logic [NumPct-1:0] replace_now;
  logic [NumPct-1:0] replace;
  logic restart;
  logic [RowW-1:0] ram_rdata;
  row_t s4_read;
  window_state_t [NumPct-1:0] s4_state;
  word_t [NumPct-1:0] s4_window;
  logic [NumPct-1:0] s4_place;
  logic [NumPct-1:0] s4_take;
  logic s4_update;
  logic s4_probe;
  logic s4_write;
  logic [IndexW-1:0] s4_stream;
  logic [PctIdxW-1:0] s4_tag;
  logic [NumPct-1:0] s4_skip;

  assign s4_update = update_i;
  assign s4_probe = probe_i;
  assign s4_write = s4_update || s4_probe;
  assign s4_stream = stream_i;
  assign s4_tag = tag_i;

  // a new percentile fraction drops the marker, and the next sample places it again
  always_comb begin
    for (int p = 0; p < NumPct; p++) begin
      replace_now[p] = apply_now_i && q_change_i[p];
      replace[p] = replace_now[p] || (swap_i && swap_replace_i[p]);
    end
  end

  // window rows, with a copy for the host lane because the main lane reads in every cycle
  // at full load
  logic [RowW-1:0] host_rdata;

  klt_pct_fwd_store #(
      .Depth     (NumStreams),
      .Width     (RowW),
      .WriteDelay(0),
      .Copy      (1'b1)
  ) u_rows (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (restart),
      .we_i        (s4_write),
      .waddr_i     (s4_stream),
      .wdata_i     (RowW'(s4_state)),
      .re_i        (read_valid_i),
      .raddr_i     (read_stream_i),
      .pick_next_o (),
      .pick_o      (),
      .src_o       (),
      .rdata_o     (ram_rdata),
      .copy_re_i   (host_read_valid_i),
      .copy_raddr_i(host_read_stream_i),
      .copy_rdata_o(host_rdata),
      .peek_addr_i ('0),
      .peek_valid_o(),
      .peek_data_o ()
  );

  assign host_row_o = row_t'(host_rdata);

  // stage 3, the stream's flop state is found a cycle early, to keep the wide muxes out of
  // stage 4
  logic same_prev_q;
  word_t [NumPct-1:0] look_window_q;
  logic [NumPct-1:0] look_placed_q;
  logic [WordsPerStream-1:0] look_occupied_q;
  logic [IndexW-1:0] s3_stream;

  assign s3_stream = look_stream_i;

  always_ff @(posedge clk_i) begin
    same_prev_q <= s4_write && (s4_stream == s3_stream);
    look_window_q <= window_q[s3_stream];
    look_placed_q <= placed_q[s3_stream];
    look_occupied_q <= occupied_q[s3_stream];
  end

  // what the previous cycle changed after that read
  logic restart_q;
  logic [NumPct-1:0] replaced_q;
  logic prev_update_q;
  word_t prev_word_q;
  word_t [NumPct-1:0] prev_window_q;
  logic [NumPct-1:0] prev_placed_q;
  logic same_prev;
  word_t [NumPct-1:0] cur_window;
  logic [NumPct-1:0] cur_placed;

  assign restart = apply_now_i || swap_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restart_q  <= 1'b0;
      replaced_q <= '0;
    end else begin
      restart_q  <= restart;
      replaced_q <= replace;
    end
  end

  always_ff @(posedge clk_i) begin
    prev_update_q <= s4_update;
    prev_word_q   <= bin_i[BinW-1:LaneW];
    prev_window_q <= s4_window;
    prev_placed_q <= cur_placed | s4_place;
  end

  assign same_prev = same_prev_q;

  assign s4_read   = row_t'(ram_rdata);

  always_comb begin
    for (int p = 0; p < NumPct; p++) begin
      cur_window[p] = same_prev ? prev_window_q[p] : look_window_q[p];
      cur_placed[p] = (same_prev ? prev_placed_q[p] : look_placed_q[p]) && !replaced_q[p];
    end
  end

  // Every word a taken answer or update passes over must be empty in this interval. The
  // compares are made against both candidate windows and picked after, to keep them off the
  // window select.
  logic [NumPct-1:0] word_above;
  logic [NumPct-1:0] word_below;
  logic [NumPct-1:0] bin_below;
  logic [NumPct-1:0] bin_inside;

  function automatic logic passed_empty(word_t window, word_t word,
                                        logic [WordsPerStream-1:0] occupied);
    logic [WordsPerStream-1:0] between;
    for (int k = 0; k < WordsPerStream; k++) begin
      between[k] = (word_t'(k) > window && word_t'(k) < word) ||
          (word_t'(k) < window && word_t'(k) > word);
    end
    return (occupied & between) == '0;
  endfunction

  always_comb begin
    word_t bin_word;
    logic [WordsPerStream-1:0] prev_occupied;
    bin_word = bin_i[BinW-1:LaneW];
    prev_occupied = look_occupied_q;
    if (prev_update_q) prev_occupied[prev_word_q] = 1'b1;
    for (int p = 0; p < NumPct; p++) begin
      if (same_prev) begin
        s4_skip[p] = passed_empty(prev_window_q[p], word_i, prev_occupied);
        word_above[p] = word_i > prev_window_q[p];
        word_below[p] = word_i < prev_window_q[p];
        bin_below[p] = bin_word < prev_window_q[p];
        bin_inside[p] = bin_word == prev_window_q[p];
      end else begin
        s4_skip[p] = passed_empty(look_window_q[p], word_i, look_occupied_q);
        word_above[p] = word_i > look_window_q[p];
        word_below[p] = word_i < look_window_q[p];
        bin_below[p] = bin_word < look_window_q[p];
        bin_inside[p] = bin_word == look_window_q[p];
      end
      if (restart_q) s4_skip[p] = 1'b1;
    end
  end

  // the two shifted counts of every percentile, so the tag picks after the adds
  window_state_t [NumPct-1:0] s4_base;
  count_t [NumPct-1:0] shift_up_end;
  count_t [NumPct-1:0] shift_down_below;

  always_comb begin
    s4_base = s4_read;
    for (int p = 0; p < NumPct; p++) begin
      shift_up_end[p] = klt_pct_add(s4_base[p].below_end, sum_i, 1'b0);
      shift_down_below[p] = klt_pct_add(s4_base[p].below, ~sum_i, 1'b1);
    end
  end

  always_comb begin
    word_t bin_word;
    lane_t bin_lane;
    bin_word = bin_i[BinW-1:LaneW];
    bin_lane = bin_i[LaneW-1:0];
    for (int p = 0; p < NumPct; p++) begin
      rank_t  rank;
      logic   rank_nz;
      logic   beyond_up;
      logic   beyond_down;
      logic   beyond_down_after;
      logic   pass_up;
      logic   pass_down;
      logic   jump_up;
      logic   jump_down;
      count_t below_up;
      count_t below_end_up;
      count_t whole_less;
      rank = rank_i[p];
      rank_nz = (rank.whole != '0) || (rank.frac != '0);
      s4_state[p] = s4_base[p];
      s4_window[p] = cur_window[p];
      s4_place[p] = s4_update && !cur_placed[p];
      s4_take[p] = 1'b0;

      // the percentile lies above the window, or below it
      beyond_up = klt_pct_less(s4_base[p].below_end, rank.whole) ||
          (s4_base[p].below_end == rank.whole && rank.frac != '0);
      beyond_down = rank_nz && (klt_pct_less(rank.whole, s4_base[p].below) ||
                                (s4_base[p].below == rank.whole && rank.frac == '0));
      pass_up = s4_skip[p] && word_above[p];
      pass_down = s4_skip[p] && word_below[p];

      // an update below the window raises the count below by one before the compare. The rank
      // is lowered by one instead, to keep the add off the read data.
      below_up = klt_pct_add(s4_base[p].below, '0, 1'b1);
      below_end_up = klt_pct_add(s4_base[p].below_end, '0, 1'b1);
      whole_less = klt_pct_add(rank.whole, '1, 1'b0);
      beyond_down_after = rank_nz && (!klt_pct_less(s4_base[p].below, rank.whole) ||
                                      (s4_base[p].below == whole_less && rank.frac == '0));
      jump_up = cur_placed[p] && pass_up && beyond_up;
      jump_down = cur_placed[p] && pass_down && beyond_down_after;

      if (s4_place[p]) begin
        // the stream's only sample, so the window is exact at its word
        s4_state[p] = '0;
        s4_state[p].lanes[bin_lane] = CountW'(1);
        s4_state[p].below_end = CountW'(1);
        s4_window[p] = bin_word;
      end else if (s4_update && (jump_up || jump_down)) begin
        // the update's own word is the next occupied one toward the percentile, so the window
        // moves there at once, counted from the word the engine sends with the update
        if (jump_down) begin
          s4_state[p].below = klt_pct_add(s4_base[p].below, ~sum_less_i, 1'b1);
          s4_state[p].below_end = below_up;
        end else begin
          s4_state[p].below = s4_base[p].below_end;
          s4_state[p].below_end = klt_pct_add(s4_base[p].below_end, sum_i, 1'b0);
        end
        s4_state[p].lanes = counts_i;
        s4_window[p] = bin_word;
      end else if (s4_update) begin
        if (bin_below[p]) begin
          s4_state[p].below = below_up;
          s4_state[p].below_end = below_end_up;
        end else if (bin_inside[p]) begin
          s4_state[p].lanes[bin_lane] = klt_pct_add(s4_base[p].lanes[bin_lane], '0, 1'b1);
          s4_state[p].below_end = below_end_up;
        end
      end else if (s4_probe && s4_tag == PctIdxW'(p)) begin
        // only the next occupied word toward the percentile is taken, the rest of a run is dropped
        s4_take[p] = cur_placed[p] && ((pass_up && beyond_up) || (pass_down && beyond_down));
        if (s4_take[p] && pass_down) begin
          s4_state[p].below_end = s4_base[p].below;
          s4_state[p].below = shift_down_below[p];
        end else if (s4_take[p]) begin
          s4_state[p].below = s4_base[p].below_end;
          s4_state[p].below_end = shift_up_end[p];
        end
        if (s4_take[p]) begin
          s4_state[p].lanes = counts_i;
          s4_window[p] = word_i;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_q   <= '0;
      placed_q   <= '0;
      occupied_q <= '0;
    end else begin
      if (restart) occupied_q <= '0;
      else if (s4_update) occupied_q[s4_stream][bin_i[BinW-1:LaneW]] <= 1'b1;
      if (s4_write) window_q[s4_stream] <= s4_window;
      for (int p = 0; p < NumPct; p++) begin
        if (replace[p]) begin
          for (int s = 0; s < NumStreams; s++) placed_q[s][p] <= 1'b0;
        end else if (s4_place[p]) begin
          placed_q[s4_stream][p] <= 1'b1;
        end
      end
    end
  end

  // stage 5, whether a taken answer leaves the percentile still beyond the window
  logic s5_answer_q;
  logic s5_take_q;
  logic s5_down_q;
  logic [IndexW-1:0] s5_stream_q;
  logic [PctIdxW-1:0] s5_tag_q;
  count_t s5_below_q;
  count_t s5_below_end_q;
  rank_t s5_rank_q;
  logic s5_stop;
  logic s5_go;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) s5_answer_q <= 1'b0;
    else s5_answer_q <= s4_probe;
  end

  always_ff @(posedge clk_i) begin
    int unsigned p;
    p = 32'(s4_tag) % NumPct;
    s5_take_q <= s4_take[p];
    s5_down_q <= word_below[p];
    s5_stream_q <= s4_stream;
    s5_tag_q <= s4_tag;
    s5_below_q <= shift_down_below[p];
    s5_below_end_q <= shift_up_end[p];
    s5_rank_q <= rank_i[p];
  end

  always_comb begin
    logic still;
    if (s5_down_q) begin
      still = (s5_rank_q.whole != '0 || s5_rank_q.frac != '0) &&
          ((s5_below_q > s5_rank_q.whole) ||
          (s5_below_q == s5_rank_q.whole && s5_rank_q.frac == '0));
    end else begin
      still = (s5_below_end_q < s5_rank_q.whole) ||
          (s5_below_end_q == s5_rank_q.whole && s5_rank_q.frac != '0);
    end
    s5_stop = s5_answer_q && (!s5_take_q || !still);
    s5_go   = s5_answer_q && s5_take_q && still;
  end

  assign state_o = s4_state;
  assign window_o = s4_window;
  assign replace_o = replace;
  assign windows_o = window_q;
  assign placed_o = placed_q;
  assign occupied_o = occupied_q;
  assign prev_window_o = prev_window_q;
  assign stop_o = s5_stop;
  assign go_o = s5_go;
  assign answer_stream_o = s5_stream_q;
  assign answer_tag_o = s5_tag_q;
  assign answer_up_o = !s5_down_q;

`ifndef SYNTHESIS
  // the early reads of the flop state give what a direct read would
  logic [WordsPerStream-1:0] cur_occupied;

  always_comb begin
    cur_occupied = look_occupied_q;
    if (same_prev && prev_update_q) cur_occupied[prev_word_q] = 1'b1;
    if (restart_q) cur_occupied = '0;
  end

  a_flops_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (s4_write || swap_i) |-> cur_window == window_q[s4_stream] && cur_placed == placed_q[s4_stream] &&
      cur_occupied == occupied_q[s4_stream]);

  // the compares picked after the window select give the same results as before it
  for (genvar p = 0; p < NumPct; p++) begin : g_compares
    a_compares :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        word_above[p] == (word_i > cur_window[p]) && word_below[p] == (word_i < cur_window[p]) &&
        bin_inside[p] == (bin_i[BinW-1:LaneW] == cur_window[p]));
  end

`endif

endmodule
