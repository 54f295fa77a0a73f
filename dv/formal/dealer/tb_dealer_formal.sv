module tb_dealer_formal
  import klt_pkg::*;
#(
    parameter int unsigned DealBufBytes = 1024,
    parameter int unsigned PayloadBufDepth = 512
);

  localparam int unsigned Words = DealBufBytes / 8;
  localparam int unsigned Segments = 120;
  localparam int unsigned SegmentCycles = 1500;
  localparam int unsigned SampleWindow = 30;
  localparam int unsigned CountW = 16;
  localparam int unsigned LengthW = 12;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  klt_key_t tap = 32'h7fff_ff00;
  logic [13:0] max_len = 14'd64;
  logic mode_req = 1'b0;
  logic [GroupLanes-1:0] fe_busy = '0;
  klt_fwide_t blocks = '0;
  klt_fstart_t start_record = '0;
  logic [1:0] verdict_valid = '0;
  klt_fverdict_t [1:0] verdicts = '0;
  logic wide_busy = 1'b0;
  logic [GroupLanes-1:0] parser_busy = '0;
  logic [GroupLanes-1:0][15:0] parser_level = '0;
  logic [CountW-1:0] watch_frame = '0;
  logic [LengthW-1:0] watch_word = '0;
  logic mode;
  logic [GroupLanes-1:0] word_valid;
  klt_fword_t [GroupLanes-1:0] words;
  logic [GroupLanes-1:0] verdict_shown;
  klt_deal_wm_t [GroupLanes-1:0] wm;
  klt_deal_cnt_t cnt;

  always #5 clk = !clk;

  klt_dealer_formal #(
      .DealBufBytes   (DealBufBytes),
      .PayloadBufDepth(PayloadBufDepth),
      .CountW         (CountW),
      .LengthW        (LengthW)
  ) u_harness (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .tap_i               (tap),
      .max_len_i           (max_len),
      .mode_req_i          (mode_req),
      .fe_busy_i           (fe_busy),
      .wide_blocks_i       (blocks),
      .wide_start_i        (start_record),
      .wide_verdict_valid_i(verdict_valid),
      .wide_verdict_i      (verdicts),
      .wide_busy_i         (wide_busy),
      .parser_busy_i       (parser_busy),
      .parser_level_i      (parser_level),
      .start_len_i         (14'h3fff),
      .start_mode_i        (1'b0),
      .watch_frame_i       (watch_frame),
      .watch_word_i        (watch_word),
      .mode_o              (mode),
      .word_valid_o        (word_valid),
      .word_o              (words),
      .verdict_valid_o     (verdict_shown),
      .wm_o                (wm),
      .cnt_o               (cnt)
  );

  // generator state
  logic [13:0] len_history[SampleWindow];
  int unsigned cycle_count;
  logic open;
  int unsigned frame_words;
  int unsigned frame_done;
  logic [7:0] header[88];
  klt_key_t last_key;
  int unsigned verdict_due[$];
  int unsigned verdict_eof[$];
  int unsigned last_due;
  int unsigned start_pct;
  int unsigned tcp_pct;
  int unsigned level_pct;
  int unsigned long_pct;
  logic one_session;
  logic flood;
  logic [7:0] session[88];
  logic generate_on;

  // coverage of the stimulus
  int unsigned cover_watch_placed;
  int unsigned cover_watch_dropped;
  int unsigned cover_watch_verdict;
  int unsigned cover_drops;
  int unsigned cover_parser_dealt[GroupLanes];
  int unsigned cover_tcp;
  int unsigned cover_nearly_full;
  int unsigned cover_wrap;
  int unsigned cover_two_verdicts;
  int unsigned cover_late_verdict;
  int unsigned cover_owed_two;
  int unsigned cover_slots_full;
  int unsigned cover_len_change;
  int unsigned cover_mode_up;
  int unsigned cover_mode_down;
  int unsigned cover_end_and_start;

  function automatic int unsigned cap_words();
    logic [13:0] peak;
    peak = max_len;
    for (int index = 0; index < SampleWindow - 1; index++) begin
      if (len_history[index] > peak) peak = len_history[index];
    end
    return int'(peak[13:3]) + 1;
  endfunction

  // Ethernet, optional VLAN tags, IPv4 and TCP or UDP, or random bytes
  task automatic make_header(int unsigned length);
    int unsigned ip;
    int unsigned ihl;
    for (int k = 0; k < 88; k++) header[k] = one_session ? session[k] : 8'($urandom());
    if ($urandom_range(99) < tcp_pct) begin
      ip = 14;
      if ($urandom_range(3) == 0) begin
        {header[12], header[13]} = 16'h8100;
        ip = 18;
        if ($urandom_range(2) == 0) begin
          {header[16], header[17]} = 16'h88a8;
          ip = 22;
        end
      end
      {header[ip-2], header[ip-1]} = 16'h0800;
      ihl = ($urandom_range(3) == 0) ? $urandom_range(6, 15) : 5;
      header[ip] = 8'(8'h40 | ihl);
      header[ip+6] = ($urandom_range(9) == 0) ? 8'h20 : 8'h00;
      header[ip+7] = 8'h00;
      header[ip+9] = ($urandom_range(5) == 0) ? 8'd17 : 8'd6;
      // few hosts and ports, so sessions repeat
      if (!one_session) begin
        header[ip+15] = 8'($urandom_range(3));
        header[ip+19] = 8'($urandom_range(3));
      end
    end
  endtask

  function automatic klt_fword_t block_of(int unsigned index, int unsigned length);
    klt_fword_t word;
    word = '0;
    word.ts = {$urandom(), $urandom(), 16'($urandom())};
    for (int k = 0; k < 8; k++) begin
      word.data[8*k+:8] = (8 * index + k < 88) ? header[8*index+k] : 8'($urandom());
    end
    word.sof = index == 0;
    word.eof = index == length - 1;
    word.nbytes = word.eof ? 4'($urandom_range(1, 8)) : 4'd8;
    return word;
  endfunction

  // one cycle of wide input
  task automatic drive_cycle();
    int unsigned verdict_count;
    logic started;
    logic ended;
    blocks = '0;
    start_record = '0;
    started = 1'b0;
    ended = 1'b0;
    for (int lane = 0; lane < GroupLanes; lane++) begin
      if (!open && generate_on && !started && $urandom_range(99) < start_pct) begin
        int unsigned cap;
        cap = cap_words();
        open = 1'b1;
        started = 1'b1;
        frame_done = 0;
        if (flood) frame_words = 1;
        else if ($urandom_range(99) < long_pct) frame_words = $urandom_range(1, cap);
        else frame_words = $urandom_range(1, (cap < 3) ? cap : 3);
        make_header(frame_words);
        start_record.ts  = {$urandom(), $urandom(), 16'($urandom())};
        start_record.key = tap - 32'(2 * $urandom_range(0, 49));
        if ($urandom_range(1) == 1) start_record.key = start_record.key + 1'b1;
        if ($signed(start_record.key - last_key) < 0) start_record.key = last_key;
        last_key = start_record.key;
        start_record.step_cnt = 8'($urandom());
        start_record.upper_offset = $urandom();
        if (ended) cover_end_and_start++;
      end
      if (open) begin
        blocks.valid[lane] = 1'b1;
        blocks.block[lane] = block_of(frame_done, frame_words);
        frame_done++;
        if (frame_done == frame_words) begin
          int unsigned due;
          open  = 1'b0;
          ended = 1'b1;
          due   = cycle_count + $urandom_range(1, 12);
          if (due < last_due) due = last_due;
          last_due = due;
          verdict_due.push_back(due);
          verdict_eof.push_back(cycle_count);
        end
      end
    end

    // verdicts in frame order, at most two a cycle
    verdict_valid = '0;
    verdicts = '0;
    verdict_count = 0;
    while (verdict_due.size() != 0 && verdict_due[0] <= cycle_count && verdict_count < 2) begin
      if (verdict_eof[0] + 12 == cycle_count) cover_late_verdict++;
      verdict_valid[verdict_count] = 1'b1;
      verdicts[verdict_count] = klt_fverdict_t'($urandom());
      verdict_count++;
      void'(verdict_due.pop_front());
      void'(verdict_eof.pop_front());
    end
    if (verdict_count == 2) cover_two_verdicts++;
  endtask

  // one cycle of every input
  task automatic cycle();
    @(negedge clk);
    cycle_count++;
    tap = tap + 32'd2;
    for (int index = SampleWindow - 2; index > 0; index--)
      len_history[index] = len_history[index-1];
    len_history[0] = max_len;
    if (!flood && $urandom_range(999) < 3) begin
      max_len = ($urandom_range(3) == 0) ? 14'($urandom_range(16, 2 * DealBufBytes)) :
          14'($urandom_range(40, DealBufBytes / 2));
      if (open) cover_len_change++;
    end
    if ($urandom_range(999) < 2) mode_req = !mode_req;
    generate_on = mode && mode_req;
    fe_busy = ($urandom_range(99) < 5) ? GroupLanes'($urandom()) : '0;
    parser_busy = ($urandom_range(99) < 5) ? GroupLanes'($urandom()) : '0;
    for (int parser = 0; parser < GroupLanes; parser++) begin
      if ($urandom_range(99) < 5) begin
        parser_level[parser] = ($urandom_range(99) < level_pct) ?
            16'($urandom_range(PayloadBufDepth / 2, PayloadBufDepth)) : 16'($urandom_range(0, 8));
      end
    end
    drive_cycle();
    wide_busy = generate_on || open || verdict_due.size() != 0 || $urandom_range(99) < 3;
  endtask

  // observation
  logic mode_last;
  logic tcp_last;

  always @(posedge clk) begin
    if (rst_n) begin
      if (cnt.drop) cover_drops++;
      for (int parser = 0; parser < GroupLanes; parser++) begin
        if (cnt.dealt[parser]) cover_parser_dealt[parser]++;
        if (u_harness.written[parser] - u_harness.out_words_q[parser] + 4 >= CountW'(Words)) begin
          cover_nearly_full++;
        end
        if (u_harness.out_words_q[parser] == CountW'(Words + 1) && word_valid[parser]) cover_wrap++;
        if (u_harness.is_watch_parser[parser] && verdict_shown[parser] &&
            u_harness.out_verdicts_q[parser] == u_harness.watch_ahead_q) begin
          cover_watch_verdict++;
        end
      end
      if (u_harness.watch_decision) begin
        if (cnt.drop) cover_watch_dropped++;
        else cover_watch_placed++;
      end
      if (u_harness.u_dealer.decision_valid_q && u_harness.u_dealer.decision_q.placed &&
          tcp_last) begin
        cover_tcp++;
      end
      if (u_harness.u_dealer.g_buffer[0].u_buffer.verdicts_owed_q == 2'd2 ||
          u_harness.u_dealer.g_buffer[1].u_buffer.verdicts_owed_q == 2'd2 ||
          u_harness.u_dealer.g_buffer[2].u_buffer.verdicts_owed_q == 2'd2 ||
          u_harness.u_dealer.g_buffer[3].u_buffer.verdicts_owed_q == 2'd2) begin
        cover_owed_two++;
      end
      for (int parser = 0; parser < GroupLanes; parser++) begin
        if (u_harness.u_dealer.class_valid_q &&
            int'(u_harness.u_dealer.slots[parser]) == PayloadBufDepth / 8) begin
          cover_slots_full++;
        end
      end
      if (mode && !mode_last) cover_mode_up++;
      if (!mode && mode_last) cover_mode_down++;
    end
    mode_last <= mode;
    tcp_last  <= u_harness.u_dealer.class_tcp_q;
  end

  initial begin
    int unsigned seed;
    int unsigned missing;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    for (int index = 0; index < SampleWindow; index++) len_history[index] = 14'h3fff;

    for (int segment = 0; segment < Segments; segment++) begin
      // reset in mid-traffic, watched frame chosen while in reset
      @(negedge clk);
      rst_n = 1'b0;
      blocks = '0;
      verdict_valid = '0;
      wide_busy = 1'b0;
      open = 1'b0;
      verdict_due.delete();
      verdict_eof.delete();
      last_due = 0;
      last_key = tap - 32'd98;
      mode_req = 1'b1;
      watch_frame = CountW'($urandom_range(0, 40));
      watch_word = LengthW'(($urandom_range(1) == 0) ? 0 : $urandom_range(0, 20));
      start_pct = $urandom_range(10, 90);
      tcp_pct = $urandom_range(0, 90);
      level_pct = $urandom_range(0, 30);
      long_pct = $urandom_range(10, 90);
      one_session = $urandom_range(3) == 0;
      // one session of one-word frames at one a cycle, which fills a parser's start queue
      flood = $urandom_range(9) == 0;
      if (flood) begin
        one_session = 1'b1;
        tcp_pct = 100;
        start_pct = 95;
      end
      for (int k = 0; k < 88; k++) session[k] = 8'($urandom());
      for (int index = 0; index < SampleWindow; index++) len_history[index] = 14'h3fff;
      max_len = flood ? 14'($urandom_range(8, 15)) : 14'($urandom_range(40, DealBufBytes / 2));
      repeat ($urandom_range(1, 3)) @(negedge clk);
      rst_n = 1'b1;
      generate_on = 1'b0;
      for (int c = 0; c < SegmentCycles; c++) cycle();
    end

    missing = 0;
    if (cover_watch_placed == 0) missing++;
    if (cover_watch_dropped == 0) missing++;
    if (cover_watch_verdict == 0) missing++;
    if (cover_drops == 0) missing++;
    for (int parser = 0; parser < GroupLanes; parser++) begin
      if (cover_parser_dealt[parser] == 0) missing++;
    end
    if (cover_tcp == 0) missing++;
    if (cover_nearly_full == 0) missing++;
    if (cover_wrap == 0) missing++;
    if (cover_two_verdicts == 0) missing++;
    if (cover_late_verdict == 0) missing++;
    if (cover_owed_two == 0) missing++;
    if (cover_slots_full == 0) missing++;
    if (cover_len_change == 0) missing++;
    if (cover_mode_up == 0) missing++;
    if (cover_mode_down == 0) missing++;
    if (cover_end_and_start == 0) missing++;
    $display("watched frames placed %0d, dropped %0d, verdicts checked %0d", cover_watch_placed,
             cover_watch_dropped, cover_watch_verdict);
    $display("drops %0d, dealt %0d %0d %0d %0d, tcp placed %0d", cover_drops, cover_parser_dealt[0],
             cover_parser_dealt[1], cover_parser_dealt[2], cover_parser_dealt[3], cover_tcp);
    $display("buffer within 4 words of full %0d, ring wraps %0d, start queue full %0d",
             cover_nearly_full, cover_wrap, cover_slots_full);
    $display("two verdicts in a cycle %0d, verdicts 12 cycles late %0d, two verdicts owed %0d",
             cover_two_verdicts, cover_late_verdict, cover_owed_two);
    $display("max_len changed in a frame %0d, frame end and start in a cycle %0d",
             cover_len_change, cover_end_and_start);
    $display("mode changes up %0d, down %0d", cover_mode_up, cover_mode_down);
    if (missing == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d cover points not reached", missing);
    $finish;
  end

endmodule
