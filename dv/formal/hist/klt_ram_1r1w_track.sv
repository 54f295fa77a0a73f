// stands in for the RAM wrapper in the histogram proof. Only the address that the harness tracks
// is stored, and every other address reads a free value, so the proof keeps one word per RAM.
module klt_ram_1r1w #(
    parameter  int unsigned Depth   = 64,
    parameter  int unsigned Width   = 32,
    parameter  int unsigned Latency = klt_pkg::klt_ram_latency(Depth, Width),
    localparam int unsigned AddrW   = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] waddr_i,
    input  logic [Width-1:0] wdata_i,
    input  logic             re_i,
    input  logic [AddrW-1:0] raddr_i,
    output logic [Width-1:0] rdata_o
);

  logic [AddrW-1:0] track_addr;
  logic [Width-1:0] track_q;
  logic [Width-1:0] rdata_q;
  logic [Width-1:0] cleared;

  // left undriven on purpose: the proof takes an undriven net as a new free value every cycle
  logic [Width-1:0] other_word;

  // counter banks track the harness word, statistics RAMs its stream
  if (Width == klt_hist_pkg::WordW) begin : g_bank
    assign track_addr = AddrW'(klt_hist_formal.track_index);
  end else begin : g_stream
    assign track_addr = AddrW'(klt_hist_formal.track_stream_q);
  end

  // cleared in reset as the initialization sweep would, with statistics words at their
  // cleared value
  if (Width == $bits(klt_hist_pkg::klt_hist_stats_word_t)) begin : g_stats_clear
    assign cleared = Width'(klt_hist_pkg::StatsCleared);
  end else begin : g_zero_clear
    assign cleared = '0;
  end

  always_ff @(posedge clk_i) begin
    if (!klt_hist_formal.rst_ni) track_q <= cleared;
    else if (we_i && waddr_i == track_addr) track_q <= wdata_i;
    if (re_i) rdata_q <= (raddr_i == track_addr) ? track_q : other_word;
  end

  if (Latency == 1) begin : g_lat1
    assign rdata_o = rdata_q;
  end else begin : g_lat2
    logic [Width-1:0] rdata_d2_q;
    always_ff @(posedge clk_i) rdata_d2_q <= rdata_q;
    assign rdata_o = rdata_d2_q;
  end

endmodule
