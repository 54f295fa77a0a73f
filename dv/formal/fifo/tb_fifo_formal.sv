module tb_fifo_formal #(
    parameter int unsigned Depth          = 3,
    parameter bit          RegisteredHead = 1'b0,
    parameter bit          Ram            = 1'b0,
    parameter int unsigned Latency        = 1
);

  localparam int unsigned Width = 8;
  localparam int unsigned Segments = 40;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic flush = 1'b0;
  logic push_valid = 1'b0;
  logic [Width-1:0] push_data = '0;
  logic pop_ready = 1'b0;
  logic [Width-1:0] track_value = '0;
  logic push_ready;
  logic pop_valid;
  logic [Width-1:0] pop_data;
  logic token_out;

  always #5 clk = !clk;

  klt_fifo_formal #(
      .Width         (Width),
      .Depth         (Depth),
      .RegisteredHead(RegisteredHead),
      .Ram           (Ram),
      .Latency       (Latency)
  ) u_harness (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .flush_i      (flush),
      .push_valid_i (push_valid),
      .push_data_i  (push_data),
      .pop_ready_i  (pop_ready),
      .track_value_i(track_value),
      .push_ready_o (push_ready),
      .pop_valid_o  (pop_valid),
      .pop_data_o   (pop_data),
      .token_out_o  (token_out)
  );

  logic [Width-1:0] model_q[$];
  int unsigned checks = 0;
  int unsigned errors = 0;
  int unsigned tokens = 0;

  function automatic logic [Width-1:0] other_value(logic [Width-1:0] avoid);
    logic [Width-1:0] value;
    value = Width'($urandom());
    if (value == avoid) value = value + 1'b1;
    return value;
  endfunction

  // one cycle of stimulus and reference
  task automatic cycle(int unsigned push_pct, int unsigned pop_pct, inout logic send_token);
    @(negedge clk);
    flush = ($urandom_range(99) < 2);
    push_valid = send_token || ($urandom_range(99) < push_pct);
    push_data = send_token ? track_value : other_value(track_value);
    pop_ready = ($urandom_range(99) < pop_pct);
    #1;
    if (pop_valid && pop_ready) begin
      checks++;
      if (model_q.size() == 0 || pop_data != model_q[0]) begin
        errors++;
        $display("pop %h, expected %h", pop_data, model_q.size() ? model_q[0] : '0);
      end
      if (model_q.size() != 0) void'(model_q.pop_front());
    end
    if (push_valid && push_ready) begin
      model_q.push_back(push_data);
      send_token = 1'b0;
    end
    if (flush) model_q.delete();
  endtask

  always @(posedge clk) begin
    if (rst_n && token_out) tokens++;
  end

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    for (int s = 0; s < Segments; s++) begin
      int unsigned length;
      int unsigned token_at;
      int unsigned push_pct;
      int unsigned pop_pct;
      logic send_token;

      // reset in mid-traffic, tracked value chosen while in reset
      @(negedge clk);
      rst_n = 1'b0;
      push_valid = 1'b0;
      pop_ready = 1'b0;
      flush = 1'b0;
      track_value = Width'($urandom());
      model_q.delete();
      repeat ($urandom_range(1, 3)) @(negedge clk);
      rst_n = 1'b1;

      length = $urandom_range(40, 300);
      token_at = $urandom_range(0, length / 2);
      push_pct = $urandom_range(20, 95);
      pop_pct = $urandom_range(20, 95);
      send_token = 1'b0;
      for (int c = 0; c < length; c++) begin
        if (c == token_at) send_token = 1'b1;
        cycle(push_pct, pop_pct, send_token);
      end
    end

    if (errors == 0 && checks > 0 && tokens > 0) begin
      $display("%0d checks, %0d tracked tokens out", checks, tokens);
      $display("TEST PASSED");
    end else begin
      $display("%0d checks, %0d errors, %0d tracked tokens out", checks, errors, tokens);
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
