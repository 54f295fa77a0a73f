module klt_convert_results
  import klt_pkg::*;
#(
    parameter klt_cfg_t Cfg = KltCfgFull
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        res_valid_i,
    input  klt_conv_res_t               res_i,
    input  logic                        rd_valid_i,
    input  logic          [       11:0] rd_addr_i,
    input  logic          [ResTagW-1:0] rd_tag_i,
    output logic                        rd_rvalid_o,
    output logic          [ResTagW-1:0] rd_rtag_o,
    output logic          [       31:0] rd_data_o
);

  localparam int unsigned NumStreams = Cfg.NumStreams;
  localparam int unsigned NumPct = NumPctFmt;
  localparam int unsigned RowWords = 16;
  localparam int unsigned RowW = RowWords * 32;
  localparam int unsigned IndexW = (NumStreams > 1) ? $clog2(NumStreams) : 1;
  localparam int unsigned RamLatency = klt_ram_latency(NumStreams, RowW);
  localparam int unsigned ReadLatency = 3;

  // one row of sixteen words per stream
  logic [RowW-1:0] row;
  logic row_we;
  logic [IndexW-1:0] row_index;
  logic [NumStreams-1:0] row_written_q;

  function automatic logic [63:0] value_words(klt_conv_val_t val);
    return {val.overflow, val.underflow, val.empty, 15'd0, val.value};
  endfunction

  always_comb begin
    row = '0;
    row[0*32+:32] = res_i.scan.interval;
    row[1*32+:32] = res_i.scan.stats.count;
    row[2*32+:64] = value_words(res_i.gmean);
    for (int p = 0; p < NumPct; p++) begin
      row[(4+2*p)*32+:64] = value_words(res_i.pct_value[p]);
      row[(10+p)*32+:32] = {
        res_i.scan.pct[p].miss, 5'd0, res_i.scan.pct[p].marker, 6'd0, res_i.scan.pct[p].bin
      };
    end
    row[13*32+:32] = {1'b1, 25'd0, res_i.scan.stream};
  end

  assign row_we = res_valid_i && (32'(res_i.scan.stream) < NumStreams);
  assign row_index = res_i.scan.stream[IndexW-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) row_written_q <= '0;
    else if (row_we) row_written_q[row_index] <= 1'b1;
  end

  logic [RowW-1:0] ram_rdata;
  logic rd_hit;
  logic [IndexW-1:0] rd_index;

  assign rd_index = rd_addr_i[IndexW+3:4];
  assign rd_hit   = rd_valid_i && (32'(rd_addr_i[11:4]) < NumStreams) && row_written_q[rd_index];

  klt_ram_1r1w #(
      .Depth(NumStreams),
      .Width(RowW)
  ) u_results (
      .clk_i  (clk_i),
      .we_i   (row_we),
      .waddr_i(row_index),
      .wdata_i(row),
      .re_i   (rd_valid_i),
      .raddr_i(rd_index),
      .rdata_o(ram_rdata)
  );

  // a read that meets the write of its row takes the new row
  logic [RamLatency:1] rd_valid_q;
  logic [RamLatency:1] rd_hit_q;
  logic [RamLatency:1] rd_bypass_q;
  logic [RamLatency:1][3:0] rd_word_q;
  logic [RamLatency:1][ResTagW-1:0] rd_tag_q;
  logic [RowW-1:0] bypass_row_q;
  logic [31:0] rd_data;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q <= '0;
      rd_hit_q <= '0;
      rd_bypass_q <= '0;
    end else begin
      rd_valid_q[1] <= rd_valid_i;
      rd_hit_q[1] <= rd_hit || (rd_valid_i && row_we && rd_index == row_index &&
                                32'(rd_addr_i[11:4]) < NumStreams);
      rd_bypass_q[1] <= rd_valid_i && row_we && rd_index == row_index;
      for (int k = 2; k <= RamLatency; k++) begin
        rd_valid_q[k]  <= rd_valid_q[k-1];
        rd_hit_q[k]    <= rd_hit_q[k-1];
        rd_bypass_q[k] <= rd_bypass_q[k-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    rd_word_q[1] <= rd_addr_i[3:0];
    rd_tag_q[1]  <= rd_tag_i;
    for (int k = 2; k <= RamLatency; k++) begin
      rd_word_q[k] <= rd_word_q[k-1];
      rd_tag_q[k]  <= rd_tag_q[k-1];
    end
    if (rd_valid_i && row_we && rd_index == row_index) bypass_row_q <= row;
  end

  always_comb begin
    logic [RowW-1:0] source;
    source  = rd_bypass_q[RamLatency] ? bypass_row_q : ram_rdata;
    rd_data = rd_hit_q[RamLatency] ? source[rd_word_q[RamLatency]*32+:32] : '0;
  end

  // pad to a fixed read latency whatever the ram takes
  logic [ReadLatency-RamLatency:1] out_rvalid_q;
  logic [ReadLatency-RamLatency:1][31:0] out_rdata_q;
  logic [ReadLatency-RamLatency:1][ResTagW-1:0] out_rtag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_rvalid_q <= '0;
      out_rdata_q  <= '0;
      out_rtag_q   <= '0;
    end else begin
      out_rvalid_q[1] <= rd_valid_q[RamLatency];
      out_rdata_q[1]  <= rd_data;
      out_rtag_q[1]   <= rd_tag_q[RamLatency];
      for (int k = 2; k <= ReadLatency - RamLatency; k++) begin
        out_rvalid_q[k] <= out_rvalid_q[k-1];
        out_rdata_q[k]  <= out_rdata_q[k-1];
        out_rtag_q[k]   <= out_rtag_q[k-1];
      end
    end
  end

  assign rd_rvalid_o = out_rvalid_q[ReadLatency-RamLatency];
  assign rd_rtag_o   = out_rtag_q[ReadLatency-RamLatency];
  assign rd_data_o   = out_rdata_q[ReadLatency-RamLatency];

`ifndef SYNTHESIS
  initial begin
    if (RamLatency >= ReadLatency) $error("the results ram is slower than the read latency");
  end

  // every read is answered after the fixed latency
  a_read_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_valid_i |-> ##ReadLatency rd_rvalid_o);
`endif

endmodule
