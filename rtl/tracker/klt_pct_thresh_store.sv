module klt_pct_thresh_store
  import klt_pkg::*;
#(
    parameter  int unsigned NumStreams = 64,
    localparam int unsigned NumPct     = NumPctFmt,
    localparam int unsigned IndexW     = (NumStreams > 1) ? $clog2(NumStreams) : 1,
    localparam int unsigned RowW       = NumPct * $bits(klt_thresh_t),
    localparam int unsigned RamLatency = klt_ram_latency(NumStreams, RowW)
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic                                     re_i,
    input  logic        [    IndexW-1:0]             raddr_i,
    input  logic                                     we_i,
    input  logic        [    IndexW-1:0]             waddr_i,
    input  klt_thresh_t [    NumPct-1:0]             wdata_i,
    input  logic                                     clear_i,
    output logic        [RamLatency+1:0]             pick_next_o,
    output logic        [RamLatency+1:0]             pick_o,
    output klt_thresh_t [RamLatency+1:0][NumPct-1:0] src_o
);

  typedef klt_thresh_t [NumPct-1:0] row_t;
  typedef logic [RamLatency+1:0] pick_t;

  // where a returned row comes from: the write register (bit 0), a write issued since the
  // read (bit k, the newest lowest), or the ram word itself (top bit)
  function automatic pick_t row_pick(
      logic we, logic [IndexW-1:0] waddr, logic [RamLatency:1] hist_valid,
      logic [RamLatency:1][IndexW-1:0] hist_addr, logic word_valid, logic [IndexW-1:0] stream);
    pick_t pick;
    pick = '0;
    pick[RamLatency+1] = word_valid;
    for (int k = RamLatency; k >= 1; k--) begin
      if (hist_valid[k] && hist_addr[k] == stream) pick = pick_t'(1) << k;
    end
    if (we && waddr == stream) pick = pick_t'(1);
    return pick;
  endfunction

  // ram, with a valid bit per stream, written a cycle after the request
  logic [NumStreams-1:0] valid_q;
  logic we_q;
  logic [IndexW-1:0] waddr_q;
  row_t wdata_q;
  logic [RowW-1:0] rdata;

  klt_ram_1r1w #(
      .Depth(NumStreams),
      .Width(RowW)
  ) u_ram (
      .clk_i  (clk_i),
      .we_i   (we_q),
      .waddr_i(waddr_q),
      .wdata_i(RowW'(wdata_q)),
      .re_i   (re_i),
      .raddr_i(raddr_i),
      .rdata_o(rdata)
  );

  // write history, the writes a read in flight can miss
  logic [RamLatency:1] hist_valid_q;
  logic [RamLatency:1][IndexW-1:0] hist_addr_q;
  row_t [RamLatency:1] hist_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      we_q <= 1'b0;
      hist_valid_q <= '0;
      valid_q <= '0;
    end else begin
      we_q <= we_i;
      hist_valid_q <= RamLatency'({hist_valid_q, we_q});
      if (we_q) valid_q[waddr_q] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    waddr_q <= waddr_i;
    wdata_q <= wdata_i;
    hist_addr_q[1] <= waddr_q;
    hist_data_q[1] <= wdata_q;
    for (int k = 2; k <= RamLatency; k++) begin
      hist_addr_q[k] <= hist_addr_q[k-1];
      hist_data_q[k] <= hist_data_q[k-1];
    end
  end

  // reads in flight, with the stream's valid bit at the read
  logic [RamLatency:1] read_word_valid_q;
  logic [RamLatency:1][IndexW-1:0] read_stream_q;
  logic ahead_word_valid;
  logic [IndexW-1:0] ahead_stream;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_word_valid_q <= '0;
      read_stream_q <= '0;
    end else begin
      read_word_valid_q[1] <= valid_q[raddr_i];
      read_stream_q[1] <= raddr_i;
      for (int k = 2; k <= RamLatency; k++) begin
        read_word_valid_q[k] <= read_word_valid_q[k-1];
        read_stream_q[k] <= read_stream_q[k-1];
      end
    end
  end

  if (RamLatency > 1) begin : g_ahead_pipe
    assign ahead_word_valid = read_word_valid_q[RamLatency-1];
    assign ahead_stream = read_stream_q[RamLatency-1];
  end else begin : g_ahead_req
    assign ahead_word_valid = valid_q[raddr_i];
    assign ahead_stream = raddr_i;
  end

  // the forwarding pick is registered in the cycle before the row returns, from the addresses
  // in flight then, to keep the address compare out of the threshold decision
  assign pick_next_o = row_pick(
      we_i,
      waddr_i,
      RamLatency'({
        hist_valid_q, we_q
      }),
      (RamLatency * IndexW)'({
        hist_addr_q, waddr_q
      }),
      ahead_word_valid,
      ahead_stream
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) pick_o <= '0;
    else pick_o <= clear_i ? '0 : pick_next_o;
  end

  always_comb begin
    src_o[0] = wdata_q;
    for (int k = 1; k <= RamLatency; k++) src_o[k] = hist_data_q[k];
    src_o[RamLatency+1] = row_t'(rdata);
  end

`ifndef SYNTHESIS
  // the pick registered a cycle early gives what a decision on the returned row would
  logic clear_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) clear_q <= 1'b0;
    else clear_q <= clear_i;
  end

  a_pick :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !clear_q |-> pick_o == row_pick(
      we_q,
      waddr_q,
      hist_valid_q,
      hist_addr_q,
      read_word_valid_q[RamLatency],
      read_stream_q[RamLatency]
  ));
  a_pick_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(pick_o));
`endif

endmodule
