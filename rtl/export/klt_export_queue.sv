module klt_export_queue #(
    parameter  int unsigned Width    = 256,
    parameter  int unsigned Depth    = 64,
    parameter  int unsigned SegDepth = 16,
    localparam int unsigned CountW   = $clog2(Depth + 1)
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              flush_i,
    input  logic              push_valid_i,
    output logic              push_ready_o,
    input  logic [ Width-1:0] push_data_i,
    output logic              pop_valid_o,
    input  logic              pop_ready_i,
    output logic [ Width-1:0] pop_data_o,
    output logic [CountW-1:0] count_o
);

  // flop segments of at most SegDepth entries each keep every array small
  localparam int unsigned NumSeg = (Depth + SegDepth - 1) / SegDepth;
  localparam int unsigned LastDepth = Depth - (NumSeg - 1) * SegDepth;
  localparam int unsigned SegCountW = $clog2(SegDepth + 1);

  logic [NumSeg:0] link_valid;
  logic [NumSeg:0] link_ready;
  logic [NumSeg:0][Width-1:0] link_data;
  logic [NumSeg-1:0][SegCountW-1:0] seg_count;

  assign link_valid[0] = push_valid_i;
  assign push_ready_o = link_ready[0];
  assign link_data[0] = push_data_i;
  assign pop_valid_o = link_valid[NumSeg];
  assign link_ready[NumSeg] = pop_ready_i;
  assign pop_data_o = link_data[NumSeg];

  for (genvar s = 0; s < NumSeg; s++) begin : g_seg
    localparam int unsigned Entries = (s == NumSeg - 1) ? LastDepth : SegDepth;

    logic [$clog2(Entries+1)-1:0] count;

    klt_fifo #(
        .Width(Width),
        .Depth(Entries)
    ) u_fifo (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .flush_i     (flush_i),
        .push_valid_i(link_valid[s]),
        .push_ready_o(link_ready[s]),
        .push_data_i (link_data[s]),
        .pop_valid_o (link_valid[s+1]),
        .pop_ready_i (link_ready[s+1]),
        .pop_data_o  (link_data[s+1]),
        .count_o     (count)
    );

    assign seg_count[s] = SegCountW'(count);
  end

  always_comb begin
    count_o = '0;
    for (int s = 0; s < NumSeg; s++) count_o = count_o + CountW'(seg_count[s]);
  end

`ifndef SYNTHESIS
  a_count_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_o <= CountW'(Depth));
`endif

endmodule
