module klt_ram_1r1w #(
    parameter  int unsigned Depth   = 64,
    parameter  int unsigned Width   = 32,
    localparam int unsigned AddrW   = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int unsigned Latency = klt_pkg::klt_ram_latency(Depth, Width)
) (
    input  logic             clk_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] waddr_i,
    input  logic [Width-1:0] wdata_i,
    input  logic             re_i,
    input  logic [AddrW-1:0] raddr_i,
    output logic [Width-1:0] rdata_o
);

  logic [Width-1:0] mem_q[Depth];
  logic [Width-1:0] rdata_q;

  // behavioral storage; read of a location written in the same cycle returns the old word
  always_ff @(posedge clk_i) begin
    if (we_i) mem_q[waddr_i] <= wdata_i;
    if (re_i) rdata_q <= mem_q[raddr_i];
  end

  if (Latency == 1) begin : g_lat1
    assign rdata_o = rdata_q;
  end else begin : g_lat2
    logic [Width-1:0] rdata_d2_q;
    always_ff @(posedge clk_i) rdata_d2_q <= rdata_q;
    assign rdata_o = rdata_d2_q;
  end

`ifndef SYNTHESIS
  initial begin
    assert (Depth >= 2)
    else $fatal(1, "klt_ram_1r1w depth %0d", Depth);
  end
`endif

endmodule
