module klt_pct_records
  import klt_pkg::*;
#(
    parameter  int unsigned Depth  = 4,
    localparam int unsigned NumPct = NumPctFmt
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic       [NumPct-1:0] push_i,
    input  klt_alarm_t [NumPct-1:0] record_i,
    output logic                    alarm_valid_o,
    output klt_alarm_t              alarm_o,
    output logic       [       1:0] drops_o
);

  // one queue per percentile, drained in turn
  logic [NumPct-1:0] rec_ready;
  logic [NumPct-1:0] rec_valid;
  logic [NumPct-1:0] rec_pop;
  klt_alarm_t [NumPct-1:0] rec_head;
  logic [PctIdxW-1:0] rec_rr_q;

  always_comb begin
    drops_o = '0;
    for (int p = 0; p < NumPct; p++) begin
      if (push_i[p] && !rec_ready[p]) drops_o = drops_o + 1'b1;
    end
  end

  for (genvar p = 0; p < NumPct; p++) begin : g_rec
    klt_fifo #(
        .Width($bits(klt_alarm_t)),
        .Depth(Depth)
    ) u_rec_fifo (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .flush_i     (1'b0),
        .push_valid_i(push_i[p]),
        .push_ready_o(rec_ready[p]),
        .push_data_i (record_i[p]),
        .pop_valid_o (rec_valid[p]),
        .pop_ready_i (rec_pop[p]),
        .pop_data_o  (rec_head[p]),
        .count_o     ()
    );
  end

  always_comb begin
    rec_pop = '0;
    for (int k = NumPct - 1; k >= 0; k--) begin
      int unsigned p;
      p = (int'(rec_rr_q) + k) % NumPct;
      if (rec_valid[p]) rec_pop = NumPct'(1) << p;
    end
  end

  always_comb begin
    alarm_valid_o = 1'b0;
    alarm_o = '0;
    for (int p = 0; p < NumPct; p++) begin
      if (rec_pop[p]) begin
        alarm_valid_o = 1'b1;
        alarm_o = rec_head[p];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_rr_q <= '0;
    end else begin
      for (int p = 0; p < NumPct; p++) begin
        if (rec_pop[p]) rec_rr_q <= (p == NumPct - 1) ? '0 : PctIdxW'(p + 1);
      end
    end
  end

`ifndef SYNTHESIS
  a_one_alarm_out :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(rec_pop));
`endif

endmodule
