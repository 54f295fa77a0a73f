module tb_klt_binner;
  import klt_pkg::*;

  localparam int unsigned Latency = 23;
  localparam int unsigned PowerW = 1536;
  localparam int unsigned RawOne = 1 << TimeFracW;
  localparam int unsigned ClockPeriod = 2;

  typedef logic [PowerW-1:0] power_t;

  typedef struct {
    longint unsigned due;
    logic valid;
    klt_meas_t meas;
    logic rec_valid;
    klt_record_t rec;
  } expect_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic in_valid;
  klt_meas_t in_meas;
  logic out_valid;
  klt_binned_t out_binned;
  logic rec_valid;
  klt_record_t rec;
  logic rec_out_valid;
  klt_record_t rec_out;

  klt_binner #(
      .Cfg(KltCfgFull)
  ) dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .in_valid_i (in_valid),
      .in_i       (in_meas),
      .out_valid_o(out_valid),
      .out_o      (out_binned),
      .rec_valid_i(rec_valid),
      .rec_i      (rec),
      .rec_valid_o(rec_out_valid),
      .rec_o      (rec_out)
  );

  always #1 clk = !clk;

  int unsigned cycle;
  int unsigned checks;
  int unsigned errors;
  int unsigned binned_count;
  real worst_error;
  longint unsigned worst_value;
  expect_t pending[$];

  // exact reference: floor(32 log2(v / 2^16)) is the top bit of v^32 less 512
  function automatic int unsigned ref_bin(longint unsigned raw);
    power_t power;
    int unsigned top;
    if (raw < RawOne) return BinUnderflow;
    if (raw >= (64'd1 << (Octaves + TimeFracW))) return BinOverflow;
    power = power_t'(raw);
    for (int k = 0; k < 5; k++) power = power * power;
    top = 0;
    for (int unsigned b = 0; b < PowerW; b++) if (power[b]) top = b;
    return 1 + top - 32 * TimeFracW;
  endfunction

  function automatic real ref_log2(longint unsigned raw);
    if (raw < RawOne) return 0.0;
    if (raw >= (64'd1 << (Octaves + TimeFracW))) return real'(Octaves);
    return $ln(real'(raw) / real'(RawOne)) / $ln(2.0);
  endfunction

  // smallest raw value at or above 2^(e + j/32) ns
  function automatic longint unsigned edge_value(int unsigned e, int unsigned j);
    longint unsigned guess;
    guess = longint'(2.0 ** (real'(TimeFracW + e) + real'(j) / 32.0)) - 3;
    while (ref_bin(guess) < 1 + 32 * e + j) guess++;
    return guess;
  endfunction

  function automatic klt_meas_t make_meas(longint unsigned raw, logic bin_en);
    klt_meas_t meas;
    meas = '0;
    meas.bin_en = bin_en;
    meas.stream = StreamW'($urandom);
    meas.latency = klt_lat_t'(raw);
    meas.interval = $urandom;
    meas.key = $urandom;
    meas.ts = {$urandom, $urandom, $urandom};
    meas.msg_idx = $urandom;
    meas.neg_en = !bin_en && $urandom_range(0, 1);
    meas.neg_stream = StreamW'($urandom);
    return meas;
  endfunction

  function automatic klt_record_t make_record();
    klt_record_t record;
    record = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
    return record;
  endfunction

  task automatic check(logic condition, string what);
    checks++;
    if (!condition) begin
      errors++;
      if (errors < 20) $display("ERROR cycle %0d: %s", cycle, what);
    end
  endtask

  // drive one cycle
  task automatic drive(logic valid, klt_meas_t meas, logic record_valid, klt_record_t record);
    in_valid <= valid;
    in_meas <= meas;
    rec_valid <= record_valid;
    rec <= record;
    if (valid || record_valid)
      pending.push_back('{$time + ClockPeriod * (Latency + 1), valid, meas, record_valid, record});
    @(posedge clk);
  endtask

  task automatic send(longint unsigned raw);
    drive(1'b1, make_meas(raw, 1'b1), 1'b1, make_record());
  endtask

  task automatic idle(int unsigned cycles);
    for (int unsigned n = 0; n < cycles; n++) drive(1'b0, 'x, 1'b0, 'x);
  endtask

  // output monitor
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      if (out_valid || rec_out_valid) begin
        expect_t head;
        if (pending.size() == 0) begin
          check(1'b0, "output with nothing sent");
        end else begin
          head = pending.pop_front();
          check(head.due == $time, $sformatf("latency: due at %0d", head.due));
          check(out_valid == head.valid && rec_out_valid == head.rec_valid, "valid mismatch");
          if (head.valid) check_meas(head);
          if (head.rec_valid) check_record(head);
        end
      end
    end
  end

  task automatic check_meas(expect_t head);
    klt_meas_t meas;
    longint unsigned raw;
    int unsigned bin;
    real error;
    meas = head.meas;
    check(
        out_binned.token == meas.token && out_binned.apply == meas.apply
          && out_binned.interval == meas.interval && out_binned.stream == meas.stream
          && out_binned.latency == meas.latency && out_binned.neg_en == meas.neg_en
          && out_binned.neg_stream == meas.neg_stream && out_binned.key == meas.key
          && out_binned.ts == meas.ts && out_binned.msg_idx == meas.msg_idx,
        "fields not passed through");
    if (meas.bin_en && !meas.token) begin
      raw = longint'(meas.latency);
      bin = ref_bin(raw);
      check(out_binned.bin_en, "bin_en lost");
      check(out_binned.bin == klt_bin_t'(bin), $sformatf(
            "latency raw %0d: bin %0d, expected %0d", raw, out_binned.bin, bin));
      error = real'(out_binned.log2) / real'(1 << Log2FracW) - ref_log2(raw);
      if (error < 0.0) error = -error;
      if (error > worst_error) begin
        worst_error = error;
        worst_value = raw;
      end
      check(error <= 2.0 ** -12, $sformatf("latency raw %0d: log2 error %g", raw, error));
      if (raw >= RawOne && (raw & (raw - 1)) == 0)
        check(out_binned.log2 == klt_log2_t'((bin - 1) / 32) << Log2FracW, $sformatf(
              "power of two raw %0d: log2 %h not exact", raw, out_binned.log2));
      binned_count++;
    end else begin
      check(!out_binned.bin_en && out_binned.bin == '0, "unbinned entry carries a bin");
    end
  endtask

  task automatic check_record(expect_t head);
    klt_record_t record;
    record = head.rec;
    if (head.valid && head.meas.bin_en && !head.meas.token)
      record.bin = klt_bin_t'(ref_bin(longint'(head.meas.latency)));
    check(rec_out == record, "record mismatch");
  endtask

  // every power of two, and one raw LSB either side
  task automatic test_powers();
    for (int unsigned e = 0; e < Octaves; e++) begin
      longint unsigned raw;
      raw = 64'd1 << (TimeFracW + e);
      send(raw);
      send(raw - 1);
      send(raw + 1);
    end
    send(64'd1 << (Octaves + TimeFracW));
    send((64'd1 << (Octaves + TimeFracW)) - 1);
    send(0);
    send(1);
  endtask

  // one LSB either side of every sub-bin edge in several octaves
  task automatic test_edges();
    int unsigned octaves[8] = '{0, 1, 3, 9, 15, 21, 27, 29};
    foreach (octaves[o]) begin
      for (int unsigned j = 1; j < 32; j++) begin
        longint unsigned raw;
        raw = edge_value(octaves[o], j);
        check(ref_bin(raw) == 1 + 32 * octaves[o] + j && ref_bin(raw - 1) == 32 * octaves[o] + j,
              "reference edge");
        send(raw - 1);
        send(raw);
        send(raw + 1);
      end
    end
  endtask

  // mantissas just under 2, where the log2 fraction may round up to the next octave
  task automatic test_near_octave();
    for (int unsigned e = 0; e < Octaves; e++) begin
      longint unsigned top;
      real window;
      top = 64'd1 << (TimeFracW + e + 1);
      window = 2.7e-6 * real'(64'd1 << (TimeFracW + e));
      for (int unsigned f = 1; f <= 40; f++) begin
        longint unsigned distance;
        distance = longint'(window * real'(f) / 40.0);
        if (distance == 0) distance = f;
        send(top - distance);
      end
    end
  endtask

  // dense random sweep, log-uniform with full mantissa detail
  task automatic test_sweep(int unsigned count);
    for (int unsigned n = 0; n < count; n++) begin
      longint unsigned raw;
      int unsigned e;
      e   = $urandom_range(0, Octaves + 1);
      raw = {$urandom, $urandom} & ((64'd1 << (TimeFracW + e)) - 1);
      raw = raw | (64'd1 << (TimeFracW + e));
      if ($urandom_range(0, 15) == 0) raw = $urandom_range(0, RawOne - 1);
      if ($urandom_range(0, 3) == 0) idle($urandom_range(1, 3));
      send(raw);
    end
  endtask

  // tokens, negative-only entries, lone records, bubbles
  task automatic test_passthru(int unsigned count);
    for (int unsigned n = 0; n < count; n++) begin
      klt_meas_t   meas;
      int unsigned choice;
      choice = $urandom_range(0, 4);
      meas   = make_meas({$urandom, $urandom} & 64'h3fff_ffff_ffff, choice != 1);
      if (choice == 2) begin
        meas.token  = 1'b1;
        meas.apply  = $urandom_range(0, 1);
        meas.bin_en = 1'b0;
      end
      if (choice == 3) drive(1'b0, 'x, 1'b1, make_record());
      else if (choice == 4) idle(1);
      else drive(1'b1, meas, $urandom_range(0, 1), make_record());
    end
  endtask

  // reset with entries in flight, then an entry in the first cycle after
  task automatic test_reset();
    test_sweep(10);
    rst_n <= 1'b0;
    idle(3);
    pending.delete();
    rst_n <= 1'b1;
    send(64'd1 << (TimeFracW + 10));
    test_sweep(40);
  endtask

  initial begin
    string test;
    int unsigned seed;
    if (!$value$plusargs("test=%s", test)) test = "basic";
    if ($value$plusargs("seed=%d", seed)) process::self().srandom(seed);
    in_valid = 1'b0;
    rec_valid = 1'b0;
    cycle = 0;
    checks = 0;
    errors = 0;
    binned_count = 0;
    worst_error = 0.0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    if (test == "basic" || test == "powers") test_powers();
    if (test == "basic" || test == "edges") test_edges();
    if (test == "near_octave") test_near_octave();
    if (test == "basic" || test == "sweep") test_sweep(test == "sweep" ? 50000 : 5000);
    if (test == "basic" || test == "passthru") test_passthru(2000);
    if (test == "basic" || test == "reset") test_reset();
    idle(Latency + 4);
    check(pending.size() == 0, "entries never came out");

    $display("binned %0d samples, worst log2 error %g (2^%0.2f) at raw %0d", binned_count,
             worst_error, $ln(worst_error) / $ln(2.0), worst_value);
    $display("%0d checks, %0d errors", checks, errors);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else begin
      $display("TEST FAILED");
      $fatal(1);
    end
    $finish;
  end

endmodule
