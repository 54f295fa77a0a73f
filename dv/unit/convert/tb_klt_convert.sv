module tb_klt_convert;
  import klt_pkg::*;

  localparam klt_cfg_t Cfg = KltCfgDefault;
  localparam int NumStreams = Cfg.NumStreams;
  localparam int NumPct = NumPctFmt;
  localparam int ReadLatency = 3;
  localparam int HostLatency = 50;
  localparam real Tolerance = 1.0e-3;
  localparam real ValueMax = 1073741824.0 - 1.0 / 65536.0;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.28 clk = ~clk;

  logic scan_valid;
  logic scan_ready;
  klt_scan_res_t scan;
  logic res_valid;
  klt_conv_res_t res;
  logic host_valid;
  logic host_ready;
  klt_conv_req_t host;
  logic host_rsp_valid;
  klt_conv_val_t host_rsp;
  logic rd_valid;
  logic [11:0] rd_addr;
  logic [ResTagW-1:0] rd_tag;
  logic rd_rvalid;
  logic [ResTagW-1:0] rd_rtag;
  logic [31:0] rd_data;

  klt_convert #(
      .Cfg(Cfg)
  ) dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .scan_valid_i    (scan_valid),
      .scan_ready_o    (scan_ready),
      .scan_i          (scan),
      .res_valid_o     (res_valid),
      .res_o           (res),
      .host_valid_i    (host_valid),
      .host_ready_o    (host_ready),
      .host_i          (host),
      .host_rsp_valid_o(host_rsp_valid),
      .host_rsp_o      (host_rsp),
      .res_rd_valid_i  (rd_valid),
      .res_rd_addr_i   (rd_addr),
      .res_rd_tag_i    (rd_tag),
      .res_rd_rvalid_o (rd_rvalid),
      .res_rd_rtag_o   (rd_rtag),
      .res_rd_data_o   (rd_data)
  );

  int checks = 0;
  int errors = 0;
  longint unsigned cycle = 0;
  int seed = 1;
  string test_name = "basic";
  real worst = 0.0;
  int values_checked = 0;

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors < 40) $display("ERROR @%0d: %s", cycle, what);
    end
  endfunction

  // reference flags and value in ns, in double precision
  typedef struct {
    bit  empty;
    bit  underflow;
    bit  overflow;
    real value;
  } ref_val_t;

  function automatic ref_val_t ref_gmean(klt_stats_t st);
    ref_val_t r = '{default: 0};
    real mean;
    if (st.count == 0) begin
      r.empty = 1'b1;
      return r;
    end
    mean = real'(st.sum_log2) / 262144.0 / real'(st.count);
    if (mean >= 30.0) begin
      r.overflow = 1'b1;
      r.value = ValueMax;
    end else begin
      r.value = 2.0 ** mean;
    end
    return r;
  endfunction

  function automatic ref_val_t ref_pct(bit empty, int bin, klt_rank_t rank, longint unsigned below,
                                       longint unsigned bin_count);
    ref_val_t r = '{default: 0};
    real f;
    real l;
    if (empty) begin
      r.empty = 1'b1;
      return r;
    end
    if (bin == 0) begin
      r.underflow = 1'b1;
      return r;
    end
    if (bin >= 961) begin
      r.overflow = 1'b1;
      r.value = ValueMax;
      return r;
    end
    f = (bin_count == 0) ? 0.0 : (real'(rank) / 16777216.0 - real'(below)) / real'(bin_count);
    if (f < 0.0) f = 0.0;
    if (f > 1.0) f = 1.0;
    l = (real'(bin - 1) + f) / 32.0;
    if (l >= 30.0) begin
      r.overflow = 1'b1;
      r.value = ValueMax;
    end else begin
      r.value = 2.0 ** l;
    end
    return r;
  endfunction

  function automatic void compare(klt_conv_val_t got, ref_val_t want, string what);
    real v = real'(got.value) / 65536.0;
    check(
        got.empty == want.empty && got.underflow == want.underflow && got.overflow == want.overflow,
        $sformatf(
        "%s flags e%0d u%0d o%0d expected e%0d u%0d o%0d",
        what,
        got.empty,
        got.underflow,
        got.overflow,
        want.empty,
        want.underflow,
        want.overflow
        ));
    if (want.empty || want.underflow) begin
      check(got.value == '0, $sformatf("%s value not zero", what));
    end else if (want.overflow) begin
      check(got.value == '1, $sformatf("%s value not saturated", what));
    end else begin
      real rel = (v - want.value) / want.value;
      if (rel < 0.0) rel = -rel;
      if (rel > worst) worst = rel;
      values_checked++;
      check(rel <= Tolerance, $sformatf("%s value %f expected %f", what, v, want.value));
    end
  endfunction

  // stimulus
  function automatic klt_pct_res_t random_pct(longint unsigned count);
    klt_pct_res_t p = '0;
    int bin;
    longint unsigned bin_count;
    longint unsigned below;
    longint unsigned offset;
    case ($urandom % 20)
      0: bin = 0;
      1: bin = 961;
      2: bin = 1;
      3: bin = 960;
      default: bin = 1 + int'($urandom % 960);
    endcase
    bin_count = ($urandom % 10 == 0) ? 0 : 1 + ($urandom % (($urandom % 2) ? 10 : 200000));
    below = ($urandom % 4 == 0) ? 0 : {$urandom} % 1000000;
    // rank inside the bin mostly, at its edges and outside sometimes
    case ($urandom % 8)
      0: offset = 0;
      1: offset = bin_count << QFracW;
      2: offset = (bin_count + 3) << QFracW;
      default: offset = (bin_count == 0) ? 1 : 1 + ({$urandom, $urandom} % (bin_count << QFracW));
    endcase
    p.bin = BinW'(bin);
    p.below = CountW'(below);
    p.bin_count = CountW'(bin_count);
    p.rank = RankW'((below << QFracW) + offset);
    if ($urandom % 16 == 0) p.rank = RankW'(below << QFracW) - RankW'(5);
    p.marker = BinW'($urandom);
    p.miss   = 1'($urandom);
    return p;
  endfunction

  function automatic klt_scan_res_t random_scan(int stream);
    klt_scan_res_t   s = '0;
    longint unsigned count;
    longint unsigned mean;
    s.interval = $urandom;
    s.stream   = StreamW'(stream);
    case ($urandom % 12)
      0: count = 0;
      1: count = 1;
      2: count = 32'hffff_ffff;
      default: count = 1 + ($urandom % 5000000);
    endcase
    s.stats.count = CountW'(count);
    s.stats.neg_count = $urandom;
    s.stats.min_lat = {$urandom, $urandom};
    s.stats.max_lat = {$urandom, $urandom};
    s.stats.sum_lat = {$urandom, $urandom, $urandom};
    // mean log2 in 18-bit fraction units, up to 30, plus the odd inconsistent sum
    mean = {$urandom} % (30 * 262144 + 1);
    if ($urandom % 10 == 0) mean = 30 * 262144;
    s.stats.sum_log2 = count * mean + ((count > 1) ? {$urandom} % count : 0);
    if ($urandom % 25 == 0) s.stats.sum_log2 = {$urandom, $urandom};
    for (int p = 0; p < NumPct; p++) s.pct[p] = random_pct(count);
    return s;
  endfunction

  function automatic klt_conv_req_t random_host();
    klt_conv_req_t h = '0;
    klt_pct_res_t  p = random_pct(1000);
    h.stream = StreamW'($urandom);
    h.pct = PctIdxW'($urandom % NumPct);
    h.empty = ($urandom % 10 == 0);
    h.bin = p.bin;
    h.rank = p.rank;
    h.below = p.below;
    h.bin_count = p.bin_count;
    return h;
  endfunction

  // scoreboards
  klt_scan_res_t sent_scans[$];
  klt_conv_req_t sent_hosts[$];
  longint unsigned host_granted[$];
  int scans_done = 0;
  int hosts_done = 0;
  int host_wait = 0;
  int host_wait_max = 0;
  logic [31:0] rows[NumStreams][16];
  bit row_valid[NumStreams];
  typedef struct {
    longint unsigned due;
    logic [ResTagW-1:0] tag;
    logic [31:0] data;
  } read_t;
  read_t reads[$];
  int reads_done = 0;

  // traffic knobs
  int scan_pct = 30;
  int host_pct = 30;
  int read_pct = 30;
  int scans_left = 0;
  int hosts_left = 0;
  bit scan_pending = 1'b0;
  klt_conv_req_t directed[$];
  bit host_pending = 1'b0;

  function automatic logic [63:0] value_words(klt_conv_val_t v);
    return {v.overflow, v.underflow, v.empty, 15'd0, v.value};
  endfunction

  // handshakes as the design saw them at the clock edge
  logic scan_fire = 1'b0;
  logic host_fire = 1'b0;
  always @(posedge clk) begin
    scan_fire <= scan_valid && scan_ready;
    host_fire <= host_valid && host_ready;
  end

  task automatic tick();
    @(negedge clk);
    cycle++;
    if (!rst_n) return;

    // results, in order
    if (res_valid) begin
      klt_scan_res_t s;
      check(sent_scans.size() > 0, "result without a scan");
      if (sent_scans.size() > 0) begin
        s = sent_scans.pop_front();
        check(res.scan == s, $sformatf("result scan fields, stream %0d", s.stream));
        compare(res.gmean, ref_gmean(s.stats), $sformatf("gmean stream %0d", s.stream));
        for (int p = 0; p < NumPct; p++) begin
          compare(res.pct_value[p], ref_pct(
                  s.stats.count == 0,
                  int'(s.pct[p].bin),
                  s.pct[p].rank,
                  s.pct[p].below,
                  s.pct[p].bin_count
                  ), $sformatf(
                  "pct %0d stream %0d (bin %0d rank %0h below %0d bin count %0d)",
                  p,
                  s.stream,
                  s.pct[p].bin,
                  s.pct[p].rank,
                  s.pct[p].below,
                  s.pct[p].bin_count
                  ));
        end
        scans_done++;
        // the results row as the host reads it, for streams that have one
        if (int'(s.stream) < NumStreams) begin
          rows[s.stream][0] = s.interval;
          rows[s.stream][1] = s.stats.count;
          {rows[s.stream][3], rows[s.stream][2]} = value_words(res.gmean);
          for (int p = 0; p < NumPct; p++) begin
            {rows[s.stream][5+2*p], rows[s.stream][4+2*p]} = value_words(res.pct_value[p]);
            rows[s.stream][10+p] = {s.pct[p].miss, 5'd0, s.pct[p].marker, 6'd0, s.pct[p].bin};
          end
          rows[s.stream][13]  = {1'b1, 25'd0, s.stream};
          rows[s.stream][14]  = '0;
          rows[s.stream][15]  = '0;
          row_valid[s.stream] = 1'b1;
        end
      end
    end
    if (host_rsp_valid) begin
      check(sent_hosts.size() > 0, "host answer without a request");
      if (sent_hosts.size() > 0) begin
        klt_conv_req_t   h = sent_hosts.pop_front();
        longint unsigned granted = host_granted.pop_front();
        check(cycle - granted == HostLatency, $sformatf("host latency %0d", cycle - granted));
        compare(host_rsp, ref_pct(h.empty, int'(h.bin), h.rank, h.below, h.bin_count), "host");
        hosts_done++;
      end
    end
    if (rd_rvalid) begin
      check(reads.size() > 0 && reads[0].due == cycle, "read answer timing");
      if (reads.size() > 0) begin
        read_t r = reads.pop_front();
        check(rd_data == r.data, $sformatf("read data %h expected %h", rd_data, r.data));
        check(rd_rtag == r.tag, $sformatf("read tag %0d expected %0d", rd_rtag, r.tag));
        reads_done++;
      end
    end
    check(reads.size() == 0 || reads[0].due >= cycle, "read answer missing");

    // handshakes of the previous cycle
    if (scan_fire) begin
      sent_scans.push_back(scan);
      scan_pending = 1'b0;
    end
    if (host_fire) begin
      sent_hosts.push_back(host);
      host_granted.push_back(cycle - 1);
      host_pending = 1'b0;
      if (host_wait > host_wait_max) host_wait_max = host_wait;
      host_wait = 0;
    end else if (host_valid) begin
      host_wait++;
    end
  endtask

  // drive the inputs for the cycle that follows the last tick
  task automatic drive();
    if (!scan_pending && scans_left > 0 && int'($urandom % 100) < scan_pct) begin
      scan = random_scan(int'($urandom % (NumStreams + 2)));
      scan_pending = 1'b1;
      scans_left--;
    end
    scan_valid = scan_pending;
    if (!host_pending && directed.size() > 0) begin
      host = directed.pop_front();
      host_pending = 1'b1;
    end else if (!host_pending && hosts_left > 0 && int'($urandom % 100) < host_pct) begin
      host = random_host();
      host_pending = 1'b1;
      hosts_left--;
    end
    host_valid = host_pending;
    rd_valid = int'($urandom % 100) < read_pct;
    rd_addr = 12'($urandom % ((NumStreams + 4) * 16));
    rd_tag = ResTagW'($urandom);
    if (rd_valid) begin
      read_t r;
      int s = int'(rd_addr[11:4]);
      r.due  = cycle + ReadLatency;
      r.tag  = rd_tag;
      r.data = (s < NumStreams && row_valid[s]) ? rows[s][rd_addr[3:0]] : '0;
      reads.push_back(r);
    end
  endtask

  // a host request given as bin, rank, below and bin count, with extra added to the rank
  function automatic void add_edge(bit empty, int bin, longint unsigned rank,
                                   longint unsigned below, longint unsigned bin_count,
                                   longint unsigned extra);
    klt_conv_req_t h = '0;
    h.empty = empty;
    h.bin = BinW'(bin);
    h.rank = RankW'((below << QFracW) + rank + extra);
    h.below = CountW'(below);
    h.bin_count = CountW'(bin_count);
    directed.push_back(h);
  endfunction

  task automatic run_until_done(int limit);
    int n = 0;
    while ((scans_left > 0 || hosts_left > 0 || scan_pending || host_pending || directed.size() > 0 ||
            sent_scans.size() > 0 || sent_hosts.size() > 0) && n < limit) begin
      tick();
      drive();
      n++;
    end
    check(n < limit, "traffic did not drain");
    repeat (10) begin
      tick();
      drive();
    end
  endtask

  task automatic do_reset();
    rst_n = 1'b0;
    scan_valid = 1'b0;
    host_valid = 1'b0;
    rd_valid = 1'b0;
    scan_pending = 1'b0;
    host_pending = 1'b0;
    sent_scans.delete();
    sent_hosts.delete();
    host_granted.delete();
    reads.delete();
    for (int s = 0; s < NumStreams; s++) row_valid[s] = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
  endtask

  initial begin
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    void'($value$plusargs("test=%s", test_name));
    scan = '0;
    host = '0;
    rd_addr = '0;
    rd_tag = '0;
    do_reset();

    case (test_name)
      "basic": begin
        scans_left = 3000;
        hosts_left = 1000;
        run_until_done(200000);
      end
      "arb": begin
        // both requesters always waiting
        scan_pct   = 100;
        host_pct   = 100;
        scans_left = 500;
        hosts_left = 2000;
        run_until_done(100000);
        check(host_wait_max <= 1, $sformatf("host waited %0d cycles", host_wait_max));
      end
      "edges": begin
        // bin edges, the top of the range, clamps and the flags, one request each
        add_edge(1'b0, 1, 0, 0, 5, 0);
        add_edge(1'b0, 1, 1 << QFracW, 0, 1, 0);
        add_edge(1'b0, 960, (1 << QFracW) - 1, 0, 1, 0);
        add_edge(1'b0, 960, 1 << QFracW, 0, 1, 0);
        add_edge(1'b0, 960, (longint'(94393) << QFracW) - 1, 0, 94393, 0);
        add_edge(1'b0, 959, (longint'(94393) << QFracW) - 1, 0, 94393, 0);
        add_edge(1'b0, 321, 0, 7, 3, 0);
        add_edge(1'b0, 321, 3 << QFracW, 7, 3, 5);
        add_edge(1'b0, 500, 12345, 9, 0, 0);
        add_edge(1'b0, 0, 12345, 0, 2, 0);
        add_edge(1'b0, 961, 12345, 0, 2, 0);
        add_edge(1'b0, 1023, 12345, 0, 2, 0);
        add_edge(1'b1, 400, 12345, 0, 2, 0);
        add_edge(1'b0, 700, (longint'(15) << QFracW) / 2, 32'hffff_fff0, 15, 0);
        run_until_done(1000);
        check(hosts_done == 14, $sformatf("edge answers %0d", hosts_done));
        scans_left = 20;
        run_until_done(2000);
      end
      "reads": begin
        scan_pct   = 10;
        host_pct   = 0;
        read_pct   = 90;
        scans_left = 400;
        run_until_done(100000);
      end
      "reset": begin
        scans_left = 200;
        hosts_left = 200;
        repeat (300) begin
          tick();
          drive();
        end
        do_reset();
        // the first access after reset finds no results
        rd_valid = 1'b1;
        rd_addr  = 12'h010;
        rd_tag   = ResTagW'(5);
        begin
          read_t r;
          r.due  = cycle + ReadLatency;
          r.tag  = rd_tag;
          r.data = '0;
          reads.push_back(r);
        end
        scans_left = 500;
        hosts_left = 300;
        run_until_done(100000);
      end
      default: begin
        $display("unknown test %s", test_name);
        errors++;
      end
    endcase

    check(scans_done > 0 && values_checked > 0, "nothing converted");
    $display("scan results %0d, host answers %0d, reads %0d, values %0d", scans_done, hosts_done,
             reads_done, values_checked);
    $display("worst relative error %e (limit %e)", worst, Tolerance);
    $display("%0d checks, %0d errors", checks, errors);
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1);
    end
  end

endmodule
