task automatic run_frames();
  drive_frames();
  wait_idle(200000);
endtask

task automatic test_basic();
  hdr_spec_t h;
  bytes_t p;

  // multi-message udp on every header variant
  for (int vlans = 0; vlans <= 2; vlans++) begin
    for (int opts = 0; opts <= 10; opts += 5) begin
      h = model.spec_rule(RuleFeedA);
      h.vlans = vlans;
      h.ip_opts = opts;
      model.add_frame(model.build_frame(h, model.feed_payload(3, 8, 40)), 1, 3);
    end
  end
  model.udp_frame(RuleFeedB, model.feed_payload(6, 8, 12), 1, 3);

  // model.frames that are counted and ignored
  h = model.spec_rule(RuleFeedA);
  h.frag = 1;
  model.add_frame(model.build_frame(h, model.feed_payload(2, 8, 8)), 1, 3);
  h = model.spec_rule(RuleFeedA);
  h.bad_cksum = 1;
  model.add_frame(model.build_frame(h, model.feed_payload(2, 8, 8)), 1, 3);
  h = model.spec_rule(RuleFeedA);
  h.etype = 16'h86dd;
  model.add_frame(model.build_frame(h, model.feed_payload(2, 8, 8)), 1, 3);
  h = model.spec_rule(RuleFeedA);
  h.proto = 1;
  model.add_frame(model.build_frame(h, model.feed_payload(2, 8, 8)), 1, 3);
  h = model.spec_default(17, 7777);
  model.add_frame(model.build_frame(h, model.feed_payload(2, 8, 8)), 1, 3);
  model.udp_frame(RuleNone, model.feed_payload(2, 8, 8), 1, 3);

  // per-packet sequence, fixed size, order rule on udp
  model.udp_frame(RulePacket, model.packet_payload(5), 1, 3);
  p.delete();
  for (int i = 0; i < 7; i++) begin
    p.push_back((i == 3) ? 8'h40 : 8'h41);
    for (int j = 0; j < 9; j++) p.push_back(8'($urandom));
  end
  model.udp_frame(RuleFixed, p, 1, 3);
  model.udp_frame(RuleUdpOrder, model.order_msgs(5, 16, 30), 1, 3);

  // framing model.errors: short length, and a message past the payload end
  p = model.feed_payload(2, 8, 8);
  model.append(p, model.msg_feed(8'h41, 0, 4));
  model.append(p, model.feed_payload(1, 8, 8));
  model.udp_frame(RuleFeedA, p, 1, 3);
  p = model.feed_payload(2, 8, 8);
  model.put16(p, 200);
  for (int i = 0; i < 10; i++) p.push_back(8'h00);
  model.udp_frame(RuleFeedA, p, 1, 3);

  // crc-bad model.frames roll back what they extracted
  model.udp_frame(RuleFeedA, model.feed_payload(4, 8, 20), 0, 3);
  model.udp_frame(RuleFeedA, model.feed_payload(4, 8, 20), 1, 3);
  model.udp_frame(RuleFeedB, model.feed_payload(30, 8, 8), 0, 1);
  model.udp_frame(RuleFeedA, model.feed_payload(1, 20, 20), 1, 1);
  run_frames();
endtask

task automatic test_udp_random();
  int n = 1500;
  for (int i = 0; i < n; i++) begin
    hdr_spec_t h;
    int pick = $urandom_range(0, 19);
    int rule = (pick < 8) ? RuleFeedA : (pick < 12) ? RuleFeedB : (pick < 14) ? RulePacket :
        (pick < 16) ? RuleUdpOrder : (pick < 17) ? RuleFixed : (pick < 18) ? RuleNone : -1;
    int count = $urandom_range(1, 12);
    bytes_t p;
    h = (rule >= 0) ? model.spec_rule(rule) : model.spec_default(17, 4000);
    h.vlans = $urandom_range(0, 2);
    h.ip_opts = ($urandom_range(0, 3) == 0) ? $urandom_range(1, 10) : 0;
    h.bad_cksum = ($urandom_range(0, 40) == 0);
    h.frag = ($urandom_range(0, 40) == 0);
    if (rule == RulePacket) p = model.packet_payload(count);
    else if (rule == RuleUdpOrder) p = model.order_msgs(count, 16, 40);
    else if (rule == RuleFixed) begin
      for (int k = 0; k < 10 * count; k++) p.push_back((k % 10 == 0) ? 8'h41 : 8'($urandom));
    end else p = model.feed_payload(count, 8, 48);
    if ($urandom_range(0, 30) == 0) p.push_back(8'h01);
    model.add_frame(model.build_frame(h, p), $urandom_range(0, 9) != 0, $urandom_range(1, 3
                    ) + count);
  end
  run_frames();
endtask

task automatic test_overflow();
  int total = Cfg.EventFifoDepth + 40;
  hold_ev_ready = 1;
  model.udp_frame(RuleFeedA, model.feed_payload(total, 8, 8), 1, 2);
  while (model.exp_events.size() > Cfg.EventFifoDepth) begin
    expected_t e = model.exp_events.pop_back();
    if (e.ev.kind == KindSeqOnly || e.ev.kind == KindUpdate) model.exp_cnt.fifo_drop++;
  end
  drive_frames();
  repeat (300) @(posedge clk);
  hold_ev_ready = 0;
  wait_idle(20000);
  model.udp_frame(RuleFeedA, model.feed_payload(10, 8, 16), 1, 2);
  run_frames();
endtask

// One frame of one-byte messages, all written before the commit makes any of them visible. The
// queue keeps the first EventFifoDepth events and drops the rest, and every written event counts
// in messages, so released = messages - event drops.
task automatic test_event_overflow();
  localparam int RuleBytes = 9;
  localparam int Messages = 1472;
  klt_profile_t profile = '0;
  bytes_t p;
  int kept;
  int dropped;
  int seen_before;

  profile.first_offset = 4;
  profile.type_field = model.fld(0, 1, 0);
  profile.min_len = 1;
  profile.seq_per_packet = 1;
  profile.pkt_seq_offset = 0;
  profile.pkt_seq_width = 4;
  profile.pkt_seq_big_endian = 1;
  profile.type_map[0] = '{valid: 1, value: 16'h41, kind: KindUpdate};
  model.set_rule(RuleBytes, 17, 5006, model.act(RoleFeed, 2, 0, 0, 0, 0, 12), profile);

  model.put32(p, 32'h0001_2000);
  for (int i = 0; i < Messages; i++) p.push_back(8'h41);
  model.udp_frame(RuleBytes, p, 1, 2);
  model.check(model.exp_events.size() == Messages, $sformatf(
              "model framed %0d messages, expected %0d", model.exp_events.size(), Messages));

  // events past the queue depth are dropped, and still counted as written
  kept = (Messages < int'(Cfg.EventFifoDepth)) ? Messages : int'(Cfg.EventFifoDepth);
  dropped = Messages - kept;
  while (model.exp_events.size() > kept) void'(model.exp_events.pop_back());
  model.exp_cnt.fifo_drop += dropped;
  run_frames();
  model.check(model.got_cnt.messages == Messages, $sformatf(
              "messages %0d, expected %0d events written", model.got_cnt.messages, Messages));
  model.check(model.got_cnt.fifo_drop == dropped, $sformatf(
              "fifo_drop %0d, expected %0d", model.got_cnt.fifo_drop, dropped));
  model.check(ev_seen == model.got_cnt.messages - dropped, $sformatf(
              "%0d events released, messages %0d less %0d event drops",
              ev_seen,
              model.got_cnt.messages,
              dropped
              ));

  // the emptied queue takes a whole frame again
  seen_before = ev_seen;
  p.delete();
  model.put32(p, 32'h0001_2600);
  for (int i = 0; i < 40; i++) p.push_back(8'h41);
  model.udp_frame(RuleBytes, p, 1, 2);
  run_frames();
  model.check(ev_seen - seen_before == 40, $sformatf(
              "%0d events of the second frame released, expected 40", ev_seen - seen_before));
endtask

// one message carried across two segments, cut at every byte
task automatic test_tcp_cut();
  int r = RuleOrderR;
  model.tcp_open(r, 32'h1000, 3);
  for (int len = 16; len <= 70; len += 27) begin
    for (int cut = 1; cut < len; cut++) begin
      int base = model.tcp_stream[r].size();
      model.append(model.tcp_stream[r], model.order_msgs(1, 16, 16));
      model.append(model.tcp_stream[r], model.msg_order(8'h4f, len));
      model.append(model.tcp_stream[r], model.order_msgs(1, 16, 20));
      model.tcp_seg(r, base, base + 16 + cut, 1, 2);
      model.tcp_seg(r, base + 16 + cut, model.tcp_stream[r].size(), 1, 2);
    end
  end

  // three segments: the middle one holds only part of the message
  for (int len = 20; len <= 80; len += 30) begin
    for (int cut = 1; cut < len - 2; cut += 3) begin
      int base = model.tcp_stream[r].size();
      int mid = (len - cut) / 2;
      model.append(model.tcp_stream[r], model.msg_order(8'h41, len));
      model.append(model.tcp_stream[r], model.order_msgs(1, 16, 16));
      model.tcp_seg(r, base, base + cut, 1, 2);
      model.tcp_seg(r, base + cut, base + cut + mid, 1, 2);
      model.tcp_seg(r, base + cut + mid, model.tcp_stream[r].size(), 1, 2);
    end
  end
  run_frames();
endtask

// syn, retransmissions, gaps with resync, sequence wrap
task automatic test_tcp_seq();
  int r = RuleOrderS;
  int base;
  model.tcp_open(r, 32'hffff_ff00, 3);
  model.append(model.tcp_stream[r], model.order_msgs(40, 16, 32));
  model.tcp_seg(r, 0, 100, 1, 3);
  model.tcp_seg(r, 100, 230, 1, 3);
  model.tcp_seg(r, 0, 100, 1, 3);
  model.tcp_seg(r, 180, 300, 1, 3);
  model.tcp_seg(r, 300, 301, 1, 3);
  model.tcp_seg(r, 301, 420, 1, 3);

  // gap, resync accepted on a segment that starts on a message
  base = model.tcp_stream[r].size();
  model.append(model.tcp_stream[r], model.order_msgs(3, 20, 20));
  model.append(model.tcp_stream[r], model.order_msgs(3, 20, 20));
  model.tcp_seg(r, 420, base + 10, 1, 3);
  model.tcp_seg(r, base + 60, base + 120, 1, 3);

  // gap, resync refused: the segment starts in the middle of a message
  base = model.tcp_stream[r].size();
  model.append(model.tcp_stream[r], model.order_msgs(4, 24, 24));
  model.tcp_seg(r, base + 30, base + 96, 1, 3);
  model.tcp_seg(r, base + 96 - 24, base + 96, 1, 3);

  // the lost bytes arrive late and are retransmissions by now
  model.tcp_seg(r, base, base + 30, 1, 3);
  base = model.tcp_stream[r].size();
  model.append(model.tcp_stream[r], model.order_msgs(4, 16, 40));
  model.tcp_seg(r, base, model.tcp_stream[r].size(), 1, 3);

  // framing error in order: the next segment must chain to its end
  base = model.tcp_stream[r].size();
  model.append(model.tcp_stream[r], model.order_msgs(2, 16, 16));
  model.put16(model.tcp_stream[r], 3);
  for (int i = 0; i < 14; i++) model.tcp_stream[r].push_back(8'h00);
  model.tcp_seg(r, base, model.tcp_stream[r].size(), 1, 3);
  base = model.tcp_stream[r].size();
  model.append(model.tcp_stream[r], model.order_msgs(2, 16, 16));
  model.tcp_seg(r, base, model.tcp_stream[r].size(), 1, 3);
  base = model.tcp_stream[r].size();
  model.append(model.tcp_stream[r], model.order_msgs(2, 16, 16));
  model.tcp_seg(r, base, model.tcp_stream[r].size(), 1, 3);

  // a long message held as a full carry, completed by a segment whose first new byte is word aligned
  base = model.tcp_stream[r].size();
  model.append(model.tcp_stream[r], model.msg_order(8'h46, 40));
  model.append(model.tcp_stream[r], model.order_msgs(2, 16, 16));
  model.tcp_seg(r, base, base + 34, 1, 3);
  model.tcp_seg(r, base + 32, model.tcp_stream[r].size(), 1, 3);

  // a new syn drops the carry
  base = model.tcp_stream[r].size();
  model.append(model.tcp_stream[r], model.order_msgs(2, 30, 30));
  model.tcp_seg(r, base, base + 40, 1, 3);
  model.tcp_open(r, 32'h7fff_fff0, 3);
  model.append(model.tcp_stream[r], model.order_msgs(6, 16, 30));
  model.tcp_seg(r, 0, 40, 1, 3);
  run_frames();

  // the rule is redefined: a new generation starts from the first segment it sees
  model.set_rule(r, 6, 6001, model.act(RoleOrder, 0, 0, 0, 9, 1, 22), model.profile_order());
  model.ref_tcp[r] = '{default: 0};
  base = model.tcp_stream[r].size();
  model.append(model.tcp_stream[r], model.order_msgs(3, 16, 30));
  model.tcp_seg(r, base, model.tcp_stream[r].size() - 5, 0, 3);
  model.tcp_seg(r, base, model.tcp_stream[r].size() - 5, 1, 3);
  model.tcp_seg(r, model.tcp_stream[r].size() - 5, model.tcp_stream[r].size(), 1, 3);
  run_frames();
endtask

// back-to-back segments of one session at minimum gap, carry across them, segment n bad
task automatic test_tcp_dr1();
  int r = RuleOrderR;
  int s = RuleSmall;
  model.tcp_open(r, 32'h5000_0000, 2);
  model.tcp_open(s, 32'h0000_0100, 2);
  for (int round = 0; round < 30; round++) begin
    int base = model.tcp_stream[r].size();
    int cut1;
    int cut2;
    model.append(model.tcp_stream[r], model.order_msgs(6, 16, 40));
    cut1 = base + $urandom_range(5, 60);
    cut2 = cut1 + $urandom_range(5, 60);
    if (cut2 > model.tcp_stream[r].size()) cut2 = model.tcp_stream[r].size();
    model.tcp_seg(r, base, cut1, 1, 1);
    model.tcp_seg(r, cut1, cut2, round % 3 != 0, 1);
    if (round % 3 == 0) model.tcp_seg(r, cut1, cut2, 1, 1);
    model.tcp_seg(r, cut2, model.tcp_stream[r].size(), 1, 1);
  end

  // the R, S, R case: 1,460 bytes of six-byte messages, a small frame of another rule, R again
  for (int round = 0; round < 4; round++) begin
    int base = model.tcp_stream[s].size();
    int rb = model.tcp_stream[r].size();
    model.append(model.tcp_stream[s], model.small_msgs(244));
    model.tcp_seg(s, base, base + 1460, 1, 1);
    model.append(model.tcp_stream[r], model.order_msgs(1, 16, 16));
    model.tcp_seg(r, rb, rb + 16, round != 1, 1);
    if (round == 1) model.tcp_seg(r, rb, rb + 16, 1, 1);
    model.tcp_seg(s, base + 1460, model.tcp_stream[s].size(), 1, 1);
    model.udp_frame(RuleFeedA, model.feed_payload(1, 8, 8), 1, 1);
  end
  run_frames();
endtask

task automatic test_tcp_random();
  int tcp_rules[3] = '{RuleOrderR, RuleOrderS, RuleSmall};
  int sent_to[MaxRules];
  foreach (tcp_rules[i]) begin
    model.tcp_open(tcp_rules[i], $urandom, 2);
    sent_to[tcp_rules[i]] = 0;
  end
  for (int i = 0; i < 700; i++) begin
    int r = tcp_rules[$urandom_range(0, 2)];
    int pick = $urandom_range(0, 19);
    int from = sent_to[r];
    int to;
    while (model.tcp_stream[r].size() < from + 240) begin
      if (r == RuleSmall) model.append(model.tcp_stream[r], model.small_msgs(60));
      else model.append(model.tcp_stream[r], model.order_msgs(10, 16, 60));
    end
    to = from + $urandom_range(1, 150);
    if (pick == 0 && from > 40) from = from - $urandom_range(1, 40);
    if (pick == 1) begin
      from = from + $urandom_range(1, 30);
      to   = from + $urandom_range(1, 150);
    end
    if (pick == 2 && from > 0) begin
      to   = from;
      from = from - $urandom_range(1, from < 100 ? from : 100);
    end
    if (pick == 3) to = from;
    if (pick >= 4 && pick <= 5) begin
      model.tcp_seg(r, from, to, 0, $urandom_range(1, 3));
    end
    model.tcp_seg(r, from, to, $urandom_range(0, 19) != 0, 1 + $urandom_range(0, 3
                  ) + (to - from) / 6);
    if (to > sent_to[r]) sent_to[r] = to;
    if ($urandom_range(0, 9) == 0) model.udp_frame(RuleFeedA, model.feed_payload(2, 8, 16), 1, 2);
  end
  run_frames();
endtask

// reset in the middle of a frame, and a frame in the first cycle after it
task automatic test_reset();
  int r = RuleOrderR;
  int keep_events;
  counts_t keep_counts;
  for (int i = 0; i < 20; i++) model.udp_frame(RuleFeedA, model.feed_payload(3, 8, 24), 1, 3);
  model.tcp_open(r, 32'h100, 2);
  model.append(model.tcp_stream[r], model.order_msgs(8, 16, 30));
  model.tcp_seg(r, 0, 60, 1, 2);
  run_frames();
  model.compare_counts("before reset");

  // a frame cut by reset while it arrives and is extracted
  keep_events = model.exp_events.size();
  keep_counts = model.exp_cnt;
  model.udp_frame(RuleFeedA, model.feed_payload(150, 8, 8), 1, 1);
  while (model.exp_events.size() > keep_events) void'(model.exp_events.pop_back());
  model.exp_cnt = keep_counts;
  fork
    drive_frames();
    begin
      repeat (60) @(posedge clk);
      rst_n <= 1'b0;
      in_reset = 1;
    end
  join
  repeat (3) @(posedge clk);
  for (int i = 0; i < MaxRules; i++) begin
    model.table_state[i] = '0;
    model.ref_tcp[i] = '{default: 0};
    model.ref_gen_seen[i] = -1;
  end
  rst_n <= 1'b1;
  in_reset = 0;
  model.got_cnt = model.exp_cnt;

  // traffic from the first cycle after reset
  model.tcp_open(r, 32'h9000, 2);
  model.append(model.tcp_stream[r], model.order_msgs(8, 16, 30));
  model.tcp_seg(r, 0, 70, 1, 2);
  model.tcp_seg(r, 70, model.tcp_stream[r].size(), 1, 2);
  for (int i = 0; i < 20; i++)
    model.udp_frame(RuleFeedB, model.feed_payload(3, 8, 24), i % 5 != 0, 2);
  run_frames();
endtask

// frames that end before their ip length: the fcs is never payload
function automatic bytes_t cut_frame(bytes_t f, int keep);
  bytes_t c;
  for (int i = 0; i < keep; i++) c.push_back(f[i]);
  for (int i = 0; i < 4; i++) c.push_back(8'($urandom));
  return c;
endfunction

task automatic test_short_frame();
  bytes_t p;
  bytes_t f;

  // ip length 40, 40 bytes and the fcs: the udp header ends at byte 41
  for (int i = 0; i < 12; i++) p.push_back(8'($urandom));
  f = model.build_frame(model.spec_rule(RuleFeedA), p);
  model.add_frame(cut_frame(f, 40), 0, 3);
  model.add_frame(cut_frame(f, 40), 1, 3);
  model.add_frame(cut_frame(f, 41), 1, 3);

  // payload start exactly at the fcs: a lookup and no message
  model.add_frame(cut_frame(f, 42), 1, 3);

  // the second message would end in the fcs, which arrives after the word holding the ip end
  p.delete();
  model.append(p, model.msg_feed(8'h41, 1, 8));
  model.append(p, model.msg_feed(8'h41, 2, 14));
  f = model.build_frame(model.spec_rule(RuleFeedA), p);
  model.add_frame(cut_frame(f, 63), 1, 3);
  model.add_frame(cut_frame(f, 64), 1, 3);

  // both messages end before the fcs of a frame shorter than its ip length
  p.delete();
  model.append(p, model.msg_feed(8'h41, 1, 8));
  model.append(p, model.msg_feed(8'h42, 3, 10));
  for (int i = 0; i < 10; i++) p.push_back(8'hff);
  f = model.build_frame(model.spec_rule(RuleFeedA), p);
  model.add_frame(cut_frame(f, 60), 1, 3);

  // the same on a vlan-tagged frame and at minimum gaps, then normal traffic
  for (int i = 0; i < 20; i++) begin
    hdr_spec_t h = model.spec_rule(RuleFeedA);
    h.vlans = i % 3;
    f = model.build_frame(h, model.feed_payload(2, 8, 12));
    model.add_frame(cut_frame(f, 14 + 4 * h.vlans + 20 + 8 + $urandom_range(0, 24) - 4), i % 4 != 0,
                    1);
    model.udp_frame(RuleFeedB, model.feed_payload(3, 8, 16), 1, 1);
  end
  run_frames();
endtask

// throughput of six-byte messages and the latency of one-message frames
task automatic test_perf();
  int r = RuleSmall;
  longint unsigned t0;
  int n0;
  ev_ready_pct = 100;
  model.tcp_open(r, 32'h10, 2);
  model.append(model.tcp_stream[r], model.small_msgs(243));
  model.tcp_seg(r, 0, 1458, 1, 2);
  run_frames();
  $display(
      "perf: %0d six-byte messages in %0d cycles at the event output (%0.2f messages per cycle)",
      ev_seen - 0, int'(last_ev_cycle - first_ev_cycle) + 1,
      real'(ev_seen) / real'(last_ev_cycle - first_ev_cycle + 1));
  latency_sum = 0;
  latency_n = 0;
  latency_max = 0;
  n0 = ev_seen;
  t0 = cycle;
  for (int i = 0; i < 200; i++) model.udp_frame(RuleFeedA, model.feed_payload(1, 16, 16), 1, 3);
  run_frames();
  $display(
      "perf: %0d one-message 64-byte frames, last word to event visible: mean %0.1f, max %0d cycles",
      latency_n, real'(latency_sum) / real'(latency_n), latency_max);
endtask

// messages of up to 700 bytes, so that length fields carry an upper byte and the position jumps
// past the window; tcp segments cut them at random
task automatic test_long_msgs();
  klt_profile_t prof[8];
  int sent_to[8];
  for (int i = 0; i < 8; i++) begin
    klt_profile_t p = '0;
    int w = $urandom_range(2, 8);
    int o = $urandom_range(0, 32 - w);
    p.len_field = model.fld(o, w, $urandom_range(0, 1));
    p.len_adjust = 8'($urandom_range(0, 16) - 8);
    p.seq_field = model.fld(0, 4, 1);
    p.min_len = 8'((o + w > 4) ? o + w : 4);
    p.type_map[0] = '{valid: 1, value: 16'h0, kind: (i < 5) ? KindUpdate : KindOrder};
    prof[i] = p;
    if (i < 5) begin
      model.set_rule(20 + i, 17, 5100 + i, model.act(RoleFeed, 1, 0, 0, 0, 0, 10), p);
    end else begin
      model.set_rule(20 + i, 6, 6100 + i, model.act(RoleOrder, 0, 0, 0, 30 + i, 0, 40), p);
      model.tcp_open(20 + i, $urandom, 2);
      sent_to[i] = 0;
    end
  end
  for (int n = 0; n < 200; n++) begin
    int i = $urandom_range(0, 7);
    if (i < 5) begin
      model.udp_frame(20 + i, len_field_msgs(prof[i], $urandom_range(1, 3), 1, 480),
                      $urandom_range(0, 9) != 0, $urandom_range(1, 8));
    end else begin
      int r = 20 + i;
      int to;
      int left;
      model.append(model.tcp_stream[r], len_field_msgs(prof[i], $urandom_range(1, 2), 0, 700));
      left = model.tcp_stream[r].size() - sent_to[i];
      to = sent_to[i] + $urandom_range(1, (left < 1400) ? left : 1400);
      model.tcp_seg(r, sent_to[i], to, 1, $urandom_range(1, 8));
      sent_to[i] = to;
    end
  end
  run_frames();
endtask

// messages that run past the payload end by fewer bytes than the step, so that the room less
// the step is negative: no length field with a minimum length, and a length field with a
// positive adjustment whose last bytes read FF FF
function automatic bytes_t adjusted_msgs(int count);
  bytes_t q;
  for (int k = 0; k < count; k++) begin
    int len = $urandom_range(4, 20);
    model.put16(q, len - 4);
    for (int i = 2; i < len; i++) q.push_back(8'($urandom));
  end
  return q;
endfunction

task automatic test_fit_sign();
  klt_profile_t fixed;
  klt_profile_t adjusted;
  int r = 22;
  int at;
  fixed = '0;
  fixed.type_field = model.fld(0, 1, 0);
  fixed.min_len = 8;
  fixed.type_map[0] = '{valid: 1, value: 16'h41, kind: KindUpdate};
  adjusted = '0;
  adjusted.len_field = model.fld(0, 2, 1);
  adjusted.len_adjust = 8'sd4;
  adjusted.type_field = model.fld(2, 1, 0);
  adjusted.min_len = 4;
  adjusted.type_map[0] = '{valid: 1, value: 16'h41, kind: KindUpdate};
  model.set_rule(20, 17, 5020, model.act(RoleFeed, 1, 0, 0, 0, 0, 10), fixed);
  model.set_rule(21, 17, 5021, model.act(RoleFeed, 1, 0, 0, 0, 0, 10), adjusted);
  model.set_rule(r, 6, 6020, model.act(RoleOrder, 0, 0, 0, 12, 0, 40), adjusted);

  for (int k = 1; k <= 3; k++) begin
    for (int rest = 0; rest <= 7; rest++) begin
      bytes_t p;
      for (int i = 0; i < 8 * k + rest; i++) p.push_back((i % 8 == 0) ? 8'h41 : 8'($urandom));
      model.udp_frame(20, p, 1, 4);
    end
  end
  for (int tail = 1; tail <= 3; tail++) begin
    for (int n = 0; n < 4; n++) begin
      bytes_t p = adjusted_msgs($urandom_range(1, 4));
      if (tail >= 1) p.push_back(8'hFF);
      if (tail >= 2) p.push_back(8'hFF);
      if (tail >= 3) p.push_back(8'h00);
      model.udp_frame(21, p, 1, 4);
    end
  end

  // a gap makes the next segment resynchronize, and it ends on FF FF 00
  model.tcp_open(r, $urandom, 2);
  model.append(model.tcp_stream[r], adjusted_msgs(3));
  model.tcp_seg(r, 0, model.tcp_stream[r].size(), 1, 4);
  at = model.tcp_stream[r].size();
  model.append(model.tcp_stream[r], adjusted_msgs(2));
  at = model.tcp_stream[r].size();
  model.append(model.tcp_stream[r], adjusted_msgs(2));
  model.tcp_stream[r].push_back(8'hFF);
  model.tcp_stream[r].push_back(8'hFF);
  model.tcp_stream[r].push_back(8'h00);
  model.tcp_seg(r, at, model.tcp_stream[r].size(), 1, 4);
  run_frames();
  model.check(model.exp_cnt.framing == 33 && model.exp_cnt.resync_fail == 1, $sformatf(
              "fit_sign: the model expects %0d framing errors and %0d failed resyncs",
              model.exp_cnt.framing, model.exp_cnt.resync_fail));
endtask

// flow table answers late enough that a frame's window is full when its extraction starts,
// with first offsets, overlaps and carries that move the start position from frame to frame
task automatic test_late_answers();
  int tcp_rules[2] = '{RuleOrderR, RuleSmall};
  int sent_to[MaxRules];
  answer_delay_min = 20;
  answer_delay_max = 60;
  for (int i = 0; i < 200; i++) begin
    int pick = $urandom_range(0, 3);
    int rule = (pick == 0) ? RuleFeedA : (pick == 1) ? RulePacket : (pick == 2) ? RuleUdpOrder :
        RuleFixed;
    int count = $urandom_range(1, 8);
    bytes_t p;
    if (rule == RulePacket) p = model.packet_payload(count);
    else if (rule == RuleUdpOrder) p = model.order_msgs(count, 16, 40);
    else if (rule == RuleFixed) begin
      for (int k = 0; k < 10 * count; k++) p.push_back((k % 10 == 0) ? 8'h41 : 8'($urandom));
    end else p = model.feed_payload(count, 8, 48);
    model.udp_frame(rule, p, 1, 30);
  end
  foreach (tcp_rules[i]) begin
    model.tcp_open(tcp_rules[i], $urandom, 30);
    sent_to[tcp_rules[i]] = 0;
  end
  for (int i = 0; i < 200; i++) begin
    int r = tcp_rules[$urandom_range(0, 1)];
    int from = sent_to[r];
    int to;
    while (model.tcp_stream[r].size() < from + 240) begin
      if (r == RuleSmall) model.append(model.tcp_stream[r], model.small_msgs(60));
      else model.append(model.tcp_stream[r], model.order_msgs(10, 16, 60));
    end
    to = from + $urandom_range(1, 150);
    if ($urandom_range(0, 3) == 0 && from > 63) from = from - $urandom_range(1, 63);
    model.tcp_seg(r, from, to, 1, 30 + (to - from) / 6);
    if (to > sent_to[r]) sent_to[r] = to;
  end
  run_frames();
endtask

// back-to-back frames of six-byte and of one-byte messages: within a frame the messages are
// written on consecutive cycles, one per cycle
task automatic test_rate();
  const int SixFrames = 30;
  const int SixCount = 40;
  const int OneFrames = 12;
  const int OneCount = 100;
  klt_profile_t six;
  klt_profile_t one;
  int expected_runs[$];
  int runs[$];
  int run = 0;
  int total = 0;
  int gap = 0;
  int gap_max = 0;
  longint unsigned first_cycle = 0;
  longint unsigned last_cycle = 0;
  bit done = 0;

  six = model.profile_small();
  six.type_map[0] = '{valid: 1, value: 16'h41, kind: KindUpdate};
  six.type_map[1] = '0;
  one = '0;
  one.len_field = model.fld(0, 0, 0);
  one.type_field = model.fld(0, 1, 0);
  one.min_len = 1;
  one.type_map[0] = '{valid: 1, value: 16'h41, kind: KindUpdate};
  model.set_rule(20, 17, 5010, model.act(RoleFeed, 2, 0, 0, 0, 0, 13), six);
  model.set_rule(21, 17, 5011, model.act(RoleFeed, 2, 0, 0, 0, 0, 14), one);
  ev_ready_pct = 100;

  for (int i = 0; i < SixFrames; i++) begin
    bytes_t p;
    for (int k = 0; k < SixCount; k++) model.append(p, model.msg_small(8'h41));
    model.udp_frame(20, p, 1, 2);
    expected_runs.push_back(SixCount);
  end
  for (int i = 0; i < OneFrames; i++) begin
    bytes_t p;
    for (int k = 0; k < OneCount; k++) p.push_back(8'h41);
    model.udp_frame(21, p, 1, 2);
    expected_runs.push_back(OneCount);
  end

  fork
    begin
      while (!done) begin
        @(posedge clk);
        if (cnt.messages) begin
          if (total == 0) first_cycle = cycle;
          else if (run == 0 && gap > gap_max) gap_max = gap;
          last_cycle = cycle;
          run++;
          total++;
          gap = 0;
        end else begin
          if (run != 0) runs.push_back(run);
          run = 0;
          gap++;
        end
      end
    end
  join_none
  run_frames();
  done = 1;
  #0;

  model.check(runs.size() == expected_runs.size(), $sformatf(
              "rate: %0d runs of consecutive messages for %0d frames", runs.size(),
              expected_runs.size()));
  foreach (runs[i]) begin
    if (i < expected_runs.size())
      model.check(runs[i] == expected_runs[i], $sformatf(
                  "rate: frame %0d wrote %0d messages on consecutive cycles of %0d", i, runs[i],
                  expected_runs[i]));
  end
  $display("rate: %0d messages in %0d cycles (%0.3f per cycle), at most %0d cycles between frames",
           total, int'(last_cycle - first_cycle) + 1,
           real'(total) / real'(last_cycle - first_cycle + 1), gap_max);
endtask

// ten tcp rules in turn with an unmatched frame every eighth frame, which with sixteen descriptors
// falls in one of two slots in turn; that frame is answered but never started, so only its answer
// can release its forwarding pins
task automatic test_fwd_pins();
  int tcp_rules[10];
  int sent_to[MaxRules];
  int turn = 0;
  for (int i = 0; i < 10; i++) begin
    tcp_rules[i] = 9 + i;
    model.set_rule(tcp_rules[i], 6, 6100 + i, model.act(RoleOrder, 0, 0, 0, 20 + i, 0, 40),
                   model.profile_order());
    model.tcp_open(tcp_rules[i], $urandom, 1);
    sent_to[tcp_rules[i]] = 0;
  end
  for (int i = 0; i < 6; i++) model.udp_frame(RuleFeedA, model.feed_payload(1, 8, 8), 1, 1);
  for (int round = 0; round < 60; round++) begin
    for (int k = 0; k < 7; k++) begin
      int r = tcp_rules[turn % 10];
      int from = sent_to[r];
      turn++;
      model.append(model.tcp_stream[r], model.order_msgs($urandom_range(1, 2), 16, 24));
      model.tcp_seg(r, from, model.tcp_stream[r].size(), 1, 1);
      sent_to[r] = model.tcp_stream[r].size();
    end
    model.add_frame(model.build_frame(model.spec_default(17, 7777), model.feed_payload(1, 8, 8)),
                    1, 1);
  end
  run_frames();
endtask

// a 1,518-byte segment of six-byte messages, then one-message frames back to back at line rate;
// every frame that arrives while the segment is extracted must find a descriptor
task automatic test_long_burst();
  int r = RuleSmall;
  ev_ready_pct = 100;
  model.tcp_open(r, 32'h20, 40);
  model.append(model.tcp_stream[r], model.small_msgs(243));
  model.tcp_seg(r, 0, 1458, 1, 2);
  for (int i = 0; i < 24; i++) model.udp_frame(RuleFeedA, model.feed_payload(1, 16, 16), 1, 2 + i % 2);
  run_frames();
endtask

// length fields of every width from 1 to 8 bytes at random offsets, in both byte orders and with
// a length adjustment, over udp and over tcp segments cut at random points
function automatic bytes_t len_field_msgs(klt_profile_t p, int count, bit corrupt,
                                          int max_len = 48);
  bytes_t q;
  int o = int'(p.len_field.offset);
  int w = int'(p.len_field.width);
  int adj = int'(p.len_adjust);
  for (int k = 0; k < count; k++) begin
    int lowest = (int'(p.min_len) > adj) ? int'(p.min_len) : adj;
    int len = $urandom_range(lowest, max_len);
    logic [63:0] value = 64'(len - adj);
    bytes_t m;
    for (int i = 0; i < len; i++) m.push_back(8'($urandom));
    if (corrupt && ($urandom_range(0, 15) == 0)) begin
      if (w > 2) value[8*$urandom_range(2, w-1)+:8] = 8'($urandom_range(1, 255));
      else value = 64'(int'(p.min_len) - adj - 1);
    end
    for (int i = 0; i < w; i++) m[o+i] = p.len_field.big_endian ? value[8*(w-1-i)+:8] : value[8*i+:8];
    model.append(q, m);
  end
  return q;
endfunction

task automatic test_len_fields();
  klt_profile_t prof[10];
  int sent_to[10];
  for (int i = 0; i < 10; i++) begin
    klt_profile_t p = '0;
    int w = (i < 8) ? i + 1 : $urandom_range(3, 8);
    int o = $urandom_range(0, 32 - w);
    p.len_field = model.fld(o, w, $urandom_range(0, 1));
    p.len_adjust = 8'($urandom_range(0, 16) - 8);
    p.seq_field = model.fld(0, 4, 1);
    p.min_len = 8'((o + w > 4) ? o + w : 4);
    p.type_map[0] = '{valid: 1, value: 16'h0, kind: (i < 8) ? KindUpdate : KindOrder};
    prof[i] = p;
    if (i < 8) begin
      model.set_rule(20 + i, 17, 5100 + i, model.act(RoleFeed, 1, 0, 0, 0, 0, 10), p);
    end else begin
      model.set_rule(20 + i, 6, 6100 + i, model.act(RoleOrder, 0, 0, 0, 30 + i, 0, 40), p);
      model.tcp_open(20 + i, $urandom, 2);
      sent_to[i] = 0;
    end
  end
  for (int n = 0; n < 600; n++) begin
    int i = $urandom_range(0, 9);
    if (i < 8) begin
      model.udp_frame(20 + i, len_field_msgs(prof[i], $urandom_range(1, 6), 1),
                      $urandom_range(0, 9) != 0, $urandom_range(1, 8));
    end else begin
      int r = 20 + i;
      int to;
      model.append(model.tcp_stream[r], len_field_msgs(prof[i], $urandom_range(1, 3), 0));
      to = sent_to[i] + $urandom_range(1, model.tcp_stream[r].size() - sent_to[i]);
      model.tcp_seg(r, sent_to[i], to, 1, $urandom_range(1, 8));
      sent_to[i] = to;
    end
  end
  run_frames();
endtask

// udp frames that end inside a long message before their ipv4 total length, with a good fcs, a
// crc error and an /E/: none shows an event, and each counts a rollback
task automatic test_short_ip();
  int early_rounds;
  for (int round = 0; round < 30; round++) begin
    bytes_t p;
    bytes_t f;
    int len = $urandom_range(100, 300);
    int start;
    int keep;
    p = model.feed_payload($urandom_range(0, 2), 8, 16);
    start = p.size();
    model.append(p, model.msg_feed(8'h41, 1, len));
    f = model.build_frame(model.spec_rule(RuleFeedA), p);
    start += f.size() - 4 - p.size();
    keep = start + $urandom_range(37, len - 1);
    if (round % 3 == 2) f[start+$urandom_range(36, keep-start-1)] = 8'hfe;
    model.add_frame(cut_frame(f, keep), round % 3 == 0, 2);
    model.udp_frame(RuleFeedA, model.feed_payload(2, 8, 20), 1, 2);
  end
  run_frames();

  // the cut message counts as an event or as a framing error, depending on when it was decided
  early_rounds = model.got_cnt.messages - model.exp_cnt.messages;
  model.check(early_rounds > 0 && early_rounds <= 30, $sformatf(
              "%0d cut messages decided before the frame end", early_rounds));
  model.check(model.got_cnt.framing <= model.exp_cnt.framing &&
                  model.got_cnt.framing + early_rounds >= model.exp_cnt.framing, $sformatf(
              "framing_err %0d, model %0d", model.got_cnt.framing, model.exp_cnt.framing));
  model.payload_counts_open = 1;
endtask

// a udp message longer than 32 bytes, decided before its frame ends, in a frame that then ends
// with a crc error, an /E/ or a truncation inside that message
task automatic test_bad_end(string ending);
  int early_rounds = 0;
  for (int round = 0; round < 40; round++) begin
    bytes_t p;
    bytes_t f;
    int len = $urandom_range(100, 250);
    int start;
    int cut;
    p = model.feed_payload($urandom_range(0, 2), 8, 16);
    start = p.size();
    model.append(p, model.msg_feed(8'h41, 1, len));
    model.append(p, model.feed_payload($urandom_range(0, 2), 8, 16));
    f = model.build_frame(model.spec_rule(RuleFeedA), p);
    start += f.size() - 4 - p.size();
    case (ending)
      "error_char": f[start+$urandom_range(40, len-1)] = 8'hfe;
      "truncated": begin
        cut = start + $urandom_range(37, len - 1) + 4;
        while (f.size() > cut) void'(f.pop_back());
      end
      default: ;
    endcase
    model.add_frame(f, 0, 2);
    model.udp_frame(RuleFeedA, model.feed_payload(2, 8, 20), 1, 2);
  end
  run_frames();

  // A truncated frame counts its cut message as an event or as a framing error, depending on
  // whether it was decided before the frame ended, so only the bounds are checked.
  if (ending == "truncated") begin
    early_rounds = model.got_cnt.messages - model.exp_cnt.messages;
    model.check(early_rounds > 0 && early_rounds <= 40, $sformatf(
                "%0d cut messages decided before the frame end", early_rounds));
    model.check(model.got_cnt.framing <= model.exp_cnt.framing &&
                    model.got_cnt.framing + early_rounds >= model.exp_cnt.framing, $sformatf(
                "framing_err %0d, model %0d", model.got_cnt.framing, model.exp_cnt.framing));
    model.payload_counts_open = 1;
  end
endtask

// Frames as the dealer presents them in 100G mode: one word per cycle, two idle cycles between
// frames, the port and the eighth-increment offset of group 0 in the start record, and the
// dealer's key holding the watermark. The verdict comes from one cycle after the last word up to
// the cycle before the next first word, or in that first word's cycle itself.
task automatic test_dealer_rate(bit verdict_at_sof);
  const int Frames = 600;
  ev_ready_pct = 100;
  verdict_delay_min = verdict_at_sof ? 3 : 1;
  verdict_delay_max = verdict_at_sof ? 3 : 2;
  model.frame_port = 0;
  model.frame_upper = EighthIncr;
  deal_drive = 1;
  repeat (8) @(posedge clk);
  fork
    forever begin
      repeat (150) @(posedge clk);
      deal_back = (deal_back == 8) ? 1200 : 8;
    end
  join_none
  for (int i = 0; i < Frames; i++) model.udp_frame(RuleFeedA, model.feed_payload(1, 16, 16), 1, 2);
  run_frames();
  disable fork;
  model.check(sof_count == Frames && sof_last - sof_first == longint'(10 * (Frames - 1)),
              $sformatf("dealer rate: %0d first words over %0d cycles", sof_count,
                        sof_last - sof_first));
  model.check(verdict_gap_min == verdict_delay_min && verdict_gap_max == verdict_delay_max,
              $sformatf("verdicts %0d to %0d cycles after the last word", verdict_gap_min,
                        verdict_gap_max));
  model.check(verdict_after_sof == 0 && verdict_in_sof == (verdict_at_sof ? Frames - 1 : 0),
              $sformatf("%0d verdicts in the next first word's cycle, %0d after it", verdict_in_sof,
                        verdict_after_sof));
  model.check(ev_seen == Frames, $sformatf("%0d events of %0d frames", ev_seen, Frames));
  model.check(deal_limited > 0, "the dealer's key never held the watermark");
  $display(
      "dealer rate: %0d frames of 64 bytes in %0d cycles (%0.2f cycles per frame), verdict %0d to %0d cycles after the last word, %0d cycles with the watermark at the dealer's key, last word to event visible mean %0.1f max %0d",
      sof_count, int'(sof_last - sof_first) + 10, real'(sof_last - sof_first) / real'(Frames - 1),
      verdict_gap_min, verdict_gap_max, deal_limited, real'(latency_sum) / real'(latency_n),
      latency_max);
endtask

// TCP segments that end before their IPv4 total length, with a good verdict, between in-order
// segments that cut messages: each is rolled back with the stream state kept, and the same bytes
// sent again whole complete the carried message
task automatic test_tcp_short();
  int r = RuleOrderR;
  int sent = 0;
  int shorts = 0;
  int early;
  model.tcp_open(r, $urandom, 4);
  for (int round = 0; round < 60; round++) begin
    int to;
    int keep;
    bytes_t f;
    hdr_spec_t h;
    bytes_t p;
    while (model.tcp_stream[r].size() < sent + 400) begin
      int len = ($urandom_range(0, 3) == 0) ? $urandom_range(100, 250) : $urandom_range(16, 60);
      model.append(model.tcp_stream[r], model.msg_order(($urandom_range(0, 2) == 0) ? 8'h41 : 8'h4f,
                                                        len));
    end
    to = sent + $urandom_range(40, 400);
    h = model.spec_rule(r);
    h.seq = model.tcp_isn[r] + 32'(sent);
    for (int i = sent; i < to; i++) p.push_back(model.tcp_stream[r][i]);
    f = model.build_frame(h, p);
    keep = 54 + $urandom_range(0, to - sent - 1);
    model.add_frame(cut_frame(f, keep), $urandom_range(0, 4) != 0, $urandom_range(2, 6));
    shorts++;
    model.tcp_seg(r, sent, to, 1, $urandom_range(2, 6));
    sent = to;
  end
  run_frames();

  // A message that runs past the cut counts as an event when it was decided before the frame
  // ended, and as a cut message otherwise, so only the bounds of the count are checked. The
  // position then lies past the new payload end, which adds a framing error.
  early = model.got_cnt.messages - model.exp_cnt.messages;
  model.check(early > 0 && early <= shorts, $sformatf(
              "%0d messages past the cut decided before the frame end", early));
  model.check(model.got_cnt.framing >= model.exp_cnt.framing &&
                  model.got_cnt.framing <= model.exp_cnt.framing + early, $sformatf(
              "framing_err %0d, model %0d", model.got_cnt.framing, model.exp_cnt.framing));
  model.check(model.exp_cnt.rollback >= shorts, $sformatf(
              "model rolls back %0d of %0d short segments", model.exp_cnt.rollback, shorts));
  model.payload_counts_open = 1;
  $display("tcp_short: %0d short segments, %0d messages past the cut decided early", shorts, early);
endtask

// Frames of six-byte messages that keep the payload buffer at its limit, presented only when
// they fit, as a dealer with a full queue would. The time from a frame's first word to its first
// event, and the watermark's age while no event is shown, stay within the bound that the
// merger's skew is derived from: 20 cycles to start, 799 cycles of work in 512 words and 10
// cycles from the last message to the merger.
task automatic test_skew_wait();
  const int Frames = 120;
  const int Bound = 20 + 799 + 10;
  klt_profile_t six;
  six = model.profile_small();
  six.type_map[0] = '{valid: 1, value: 16'h41, kind: KindUpdate};
  six.type_map[1] = '0;
  model.set_rule(20, 17, 5010, model.act(RoleFeed, 2, 0, 0, 0, 0, 13), six);
  ev_ready_pct = 100;
  verdict_delay_min = 1;
  verdict_delay_max = 2;
  model.frame_port = 0;
  model.frame_upper = EighthIncr;
  deal_drive = 1;
  pace_to_buffer = 1;
  repeat (8) @(posedge clk);
  for (int i = 0; i < Frames; i++) begin
    bytes_t p;
    int count = (i % 12 == 11) ? 246 : ((i < 60) ? $urandom_range(3, 60) : 20);
    for (int k = 0; k < count; k++) model.append(p, model.msg_small(8'h41));
    model.udp_frame(20, p, 1, 2);
  end
  run_frames();
  model.check(start_to_event_max < Bound && wm_age_max < Bound, $sformatf(
              "first word to first event at most %0d cycles, watermark age %0d, bound %0d",
              start_to_event_max, wm_age_max, Bound));
  $display(
      "skew_wait: %0d frames, first word to first event at most %0d cycles, watermark %0d cycles behind the tap time at most while no event is shown, bound %0d",
      Frames, start_to_event_max, wm_age_max, Bound);
endtask

// Frames with one idle cycle between them, as the dealer may present them: 1,522-byte frames of
// 36-byte messages, one every 192 cycles, then 72-byte one-message frames, one every 10 cycles.
task automatic test_dealer_long();
  const int Long = 60;
  const int Short = 300;
  longint unsigned long_sof_last;
  ev_ready_pct = 100;
  verdict_delay_min = 1;
  verdict_delay_max = 2;
  model.frame_port = 0;
  model.frame_upper = EighthIncr;
  deal_drive = 1;
  repeat (8) @(posedge clk);
  for (int i = 0; i < Long; i++) model.udp_frame(RuleFeedA, model.feed_payload(41, 36, 36), 1, 1);
  run_frames();
  model.check(sof_count == Long && sof_last - sof_first == longint'(192 * (Long - 1)), $sformatf(
              "long frames: %0d first words over %0d cycles", sof_count, sof_last - sof_first));
  long_sof_last = sof_last;
  sof_count = 0;
  for (int i = 0; i < Short; i++) model.udp_frame(RuleFeedA, model.feed_payload(1, 26, 26), 1, 1);
  run_frames();
  model.check(sof_count == Short && sof_last - sof_first == longint'(10 * (Short - 1)), $sformatf(
              "72-byte frames: %0d first words over %0d cycles", sof_count, sof_last - sof_first));
  model.check(verdict_after_sof == 0, $sformatf("%0d verdicts after the next first word",
                                                verdict_after_sof));
  model.check(ev_seen == 41 * Long + Short, $sformatf("%0d events", ev_seen));
  $display(
      "dealer long: %0d frames of 1,522 bytes every 192 cycles and %0d of 72 bytes every 10 cycles, one idle cycle between frames, verdict %0d to %0d cycles after the last word, no drop",
      Long, Short, verdict_gap_min, verdict_gap_max);
endtask

// Work per frame and per word for backed-up frames of M six-byte messages, which the merger's
// 100G derivation takes as 1.56 cycles per word at most
task automatic test_msg_cost();
  const int Frames = 80;
  int counts[7] = '{3, 4, 6, 7, 8, 20, 246};
  real worst = 0.0;
  klt_profile_t six;
  six = model.profile_small();
  six.type_map[0] = '{valid: 1, value: 16'h41, kind: KindUpdate};
  six.type_map[1] = '0;
  model.set_rule(20, 17, 5010, model.act(RoleFeed, 2, 0, 0, 0, 0, 13), six);
  ev_ready_pct = 100;
  verdict_delay_min = 1;
  verdict_delay_max = 2;
  pace_to_buffer = 1;
  foreach (counts[c]) begin
    int words = (46 + 6 * counts[c] + 7) / 8;
    real per_frame;
    if (words < 8) words = 8;
    for (int i = 0; i < Frames; i++) begin
      bytes_t p;
      for (int k = 0; k < counts[c]; k++) model.append(p, model.msg_small(8'h41));
      model.udp_frame(20, p, 1, 2);
    end
    ev_mark = ev_seen;
    run_frames();
    per_frame = real'(last_ev_cycle - mark_cycle) / real'(Frames - 1);
    if (per_frame / real'(words) > worst) worst = per_frame / real'(words);
    $display("msg_cost: %0d six-byte messages, %0d words: %0.2f cycles per frame, %0.3f per word",
             counts[c], words, per_frame, per_frame / real'(words));
  end
  model.check(worst <= 1.56, $sformatf("%0.3f cycles per word", worst));
endtask

// TCP segments whose write-backs wait at a flow table that is not ready for up to 60 cycles:
// the parser stays busy from each first word until the write-back is accepted
task automatic test_busy_wb();
  int r = RuleOrderS;
  int sent_to = 0;
  model.tcp_open(r, $urandom, 4);
  for (int i = 0; i < 80; i++) begin
    int to;
    model.append(model.tcp_stream[r], model.order_msgs($urandom_range(1, 3), 16, 40));
    to = model.tcp_stream[r].size() - $urandom_range(0, 10);
    if (to <= sent_to) to = model.tcp_stream[r].size();
    model.tcp_seg(r, sent_to, to, $urandom_range(0, 5) != 0, $urandom_range(1, 40));
    sent_to = to;
  end
  fork
    forever begin
      repeat ($urandom_range(5, 60)) @(posedge clk);
      hold_wb_ready = !hold_wb_ready;
    end
  join_none
  drive_frames();
  disable fork;
  hold_wb_ready = 0;
  wait_idle(200000);
  model.check(busy_wb_cycles > 0, "no cycle between a commit and its write-back offer was seen");
  model.check(wb_seen > 60, $sformatf("%0d write-backs", wb_seen));
  $display("busy_wb: %0d write-backs, %0d cycles with a write-back owed and not yet offered",
           wb_seen, busy_wb_cycles);
endtask

task automatic run_test(string name);
  case (name)
    "basic": test_basic();
    "udp_random": test_udp_random();
    "overflow": test_overflow();
    "event_overflow": test_event_overflow();
    "tcp_cut": test_tcp_cut();
    "tcp_seq": test_tcp_seq();
    "tcp_dr1": test_tcp_dr1();
    "tcp_random": test_tcp_random();
    "reset": test_reset();
    "perf": test_perf();
    "rate": test_rate();
    "long_msgs": test_long_msgs();
    "fit_sign": test_fit_sign();
    "late_answers": test_late_answers();
    "short_ip": test_short_ip();
    "short_frame": test_short_frame();
    "fwd_pins": test_fwd_pins();
    "long_burst": test_long_burst();
    "len_fields": test_len_fields();
    "end_crc": test_bad_end("crc");
    "end_error_char": test_bad_end("error_char");
    "end_truncated": test_bad_end("truncated");
    "dealer_rate": test_dealer_rate(0);
    "dealer_verdict_at_sof": test_dealer_rate(1);
    "tcp_short": test_tcp_short();
    "skew_wait": test_skew_wait();
    "dealer_long": test_dealer_long();
    "msg_cost": test_msg_cost();
    "busy_wb": test_busy_wb();
    default: begin
      model.check(0, {"unknown test ", name});
    end
  endcase
endtask
