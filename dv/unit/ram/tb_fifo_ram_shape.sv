module tb_fifo_ram_shape #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 256
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        run_i,
    output int unsigned checks_o,
    output int unsigned errors_o
);

  localparam int unsigned CountW = $clog2(Depth + 1);
  localparam int unsigned TagW = 8;
  localparam int unsigned PhaseCycles = 300;
  localparam int unsigned Words = (Width + 31) / 32;

  logic flush;
  logic push_valid;
  logic pop_ready;
  logic [Width-1:0] push_data;
  logic push_ready;
  logic pop_valid;
  logic [Width-1:0] pop_data;
  logic [CountW-1:0] count;
  logic ref_push_ready;
  logic ref_pop_valid;
  logic [TagW-1:0] ref_pop_data;
  logic [CountW-1:0] ref_count;
  logic head_push_ready;
  logic head_pop_valid;
  logic [TagW-1:0] head_pop_data;
  logic [CountW-1:0] head_count;
  logic [Width-1:0] model[$];
  logic [32*Words-1:0] random_bits;
  int unsigned push_percent;
  int unsigned pop_percent;
  int unsigned phase_left;
  int unsigned pops;
  int unsigned full_seen;

  klt_fifo_ram #(
      .Width(Width),
      .Depth(Depth)
  ) dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (flush),
      .push_valid_i(push_valid),
      .push_ready_o(push_ready),
      .push_data_i (push_data),
      .pop_valid_o (pop_valid),
      .pop_ready_i (pop_ready),
      .pop_data_o  (pop_data),
      .count_o     (count)
  );

  // both flop forms in lockstep, narrow so that they stay within the flop limit
  klt_fifo #(
      .Width(TagW),
      .Depth(Depth)
  ) u_reference (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (flush),
      .push_valid_i(push_valid),
      .push_ready_o(ref_push_ready),
      .push_data_i (push_data[TagW-1:0]),
      .pop_valid_o (ref_pop_valid),
      .pop_ready_i (pop_ready),
      .pop_data_o  (ref_pop_data),
      .count_o     (ref_count)
  );

  klt_fifo #(
      .Width         (TagW),
      .Depth         (Depth),
      .RegisteredHead(1'b1)
  ) u_head_reference (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (flush),
      .push_valid_i(push_valid),
      .push_ready_o(head_push_ready),
      .push_data_i (push_data[TagW-1:0]),
      .pop_valid_o (head_pop_valid),
      .pop_ready_i (pop_ready),
      .pop_data_o  (head_pop_data),
      .count_o     (head_count)
  );

  function automatic int unsigned pick_percent();
    case ($urandom_range(
        5
    ))
      0: return 0;
      1: return 25;
      2: return 50;
      3: return 90;
      default: return 100;
    endcase
  endfunction

  initial begin
    checks_o = 0;
    errors_o = 0;
    pops = 0;
    full_seen = 0;
  end

  // stimulus, changed away from the clock edge
  initial begin
    flush = 1'b0;
    push_valid = 1'b0;
    pop_ready = 1'b0;
    push_data = '0;
    phase_left = 0;
    forever begin
      @(negedge clk_i);
      if (phase_left == 0) begin
        push_percent = pick_percent();
        pop_percent  = pick_percent();
        phase_left   = $urandom_range(PhaseCycles);
      end else begin
        phase_left--;
      end
      flush = run_i && ($urandom_range(999) == 0);
      push_valid = run_i && ($urandom_range(99) < push_percent);
      pop_ready = run_i && ($urandom_range(99) < pop_percent);
      for (int unsigned word = 0; word < Words; word++) random_bits[32*word+:32] = $urandom();
      push_data = random_bits[Width-1:0];
    end
  end

  // queue model and lockstep comparison
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      model.delete();
    end else begin
      checks_o <= checks_o + 1;
      if (count != CountW'(model.size()) || count != ref_count || count != head_count) begin
        errors_o <= errors_o + 1;
        $display("%m: count %0d, model %0d, flop FIFO %0d, registered head %0d", count,
                 model.size(), ref_count, head_count);
      end
      if (push_ready != ref_push_ready || push_ready != head_push_ready ||
          push_ready != (model.size() != Depth)) begin
        errors_o <= errors_o + 1;
        $display("%m: push_ready %0b, flop FIFO %0b, registered head %0b", push_ready,
                 ref_push_ready, head_push_ready);
      end
      if (pop_valid != ref_pop_valid || pop_valid != head_pop_valid ||
          pop_valid != (model.size() != 0)) begin
        errors_o <= errors_o + 1;
        $display("%m: pop_valid %0b, flop FIFO %0b, registered head %0b", pop_valid, ref_pop_valid,
                 head_pop_valid);
      end

      if (pop_valid && pop_ready) begin
        pops <= pops + 1;
        if (model.size() == 0 || pop_data != model[0] || ref_pop_data != pop_data[TagW-1:0] ||
            head_pop_data != pop_data[TagW-1:0]) begin
          errors_o <= errors_o + 1;
          $display("%m: pop data %h, expected %h, flop FIFO %h, registered head %h", pop_data,
                   (model.size() != 0) ? model[0] : '0, ref_pop_data, head_pop_data);
        end
      end
      if (!push_ready) full_seen <= full_seen + 1;

      if (flush) begin
        model.delete();
      end else begin
        if (pop_valid && pop_ready && model.size() != 0) void'(model.pop_front());
        if (push_valid && push_ready) model.push_back(push_data);
      end
    end
  end

endmodule
