module klt_pct_snapshot
  import klt_pkg::*;
#(
    parameter int unsigned NumStreams = 64,
    parameter logic [NumPctFmt-1:0][QFracW-1:0] QReset = '0,
    localparam int unsigned NumPct = NumPctFmt
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic                                       swap_i,
    input  logic          [    NumPct-1:0][QFracW-1:0] q_i,
    input  logic                                       capture_i,
    input  klt_bin_t      [NumStreams-1:0][NumPct-1:0] markers_i,
    input  logic                                       rd_valid_i,
    input  logic          [   StreamW-1:0]             rd_stream_i,
    output logic                                       rd_rvalid_o,
    output klt_pct_snap_t                              rd_data_o
);

  localparam int unsigned InFlightW = 4;

  // q of the interval that a swap in flight ends, taken before that swap's own apply
  logic [NumPct-1:0][QFracW-1:0] q_ending_q;
  logic [NumPct-1:0][QFracW-1:0] q_q;
  klt_bin_t [NumStreams-1:0][NumPct-1:0] markers_q;
  logic [InFlightW-1:0] in_flight_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      q_ending_q <= QReset;
      q_q <= QReset;
      markers_q <= '0;
      in_flight_q <= '0;
    end else begin
      if (swap_i) q_ending_q <= q_i;
      if (capture_i) begin
        q_q <= q_ending_q;
        markers_q <= markers_i;
      end
      in_flight_q <= in_flight_q + InFlightW'(swap_i) - InFlightW'(capture_i);
    end
  end

  // a read waits for the capture of every swap presented up to its own cycle
  logic pending_q;
  logic [StreamW-1:0] pending_stream_q;
  logic answer;

  assign answer = pending_q && (in_flight_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= 1'b0;
      pending_stream_q <= '0;
      rd_rvalid_o <= 1'b0;
      rd_data_o <= '0;
    end else begin
      if (rd_valid_i) begin
        pending_q <= 1'b1;
        pending_stream_q <= rd_stream_i;
      end else if (answer) begin
        pending_q <= 1'b0;
      end
      rd_rvalid_o <= answer;
      if (answer) begin
        rd_data_o.q <= q_q;
        rd_data_o.marker <= '0;
        for (int s = 0; s < NumStreams; s++) begin
          if (pending_stream_q == StreamW'(s)) rd_data_o.marker <= markers_q[s];
        end
      end
    end
  end

`ifndef SYNTHESIS
  // one read at a time, and swaps are far enough apart for the in-flight count
  a_one_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_valid_i |-> !pending_q);
  a_in_flight_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_flight_q < InFlightW'(12) && !(capture_i && in_flight_q == '0));
`endif

endmodule
