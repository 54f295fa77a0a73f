module klt_table_walk #(
    parameter int unsigned Rows = 64,
    parameter int unsigned Columns = 4,
    localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1,
    localparam int unsigned ColumnW = (Columns > 1) ? $clog2(Columns) : 1
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               busy_i,
    output logic               init_done_o,
    output logic [   RowW-1:0] init_row_o,
    output logic               scrub_o,
    output logic [   RowW-1:0] scrub_row_o,
    output logic [ColumnW-1:0] scrub_column_o
);

  logic init_done_q;
  logic [RowW-1:0] init_row_q;
  logic [RowW-1:0] scrub_row_q;
  logic [ColumnW-1:0] scrub_column_q;

  // init sweep, one row per cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q <= 1'b0;
      init_row_q  <= '0;
    end else if (!init_done_q) begin
      init_row_q <= init_row_q + 1'b1;
      if (init_row_q == RowW'(Rows - 1)) init_done_q <= 1'b1;
    end
  end

  // scrub walk, one column of a row per idle slot
  assign scrub_o = init_done_q && !busy_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_row_q    <= '0;
      scrub_column_q <= '0;
    end else if (scrub_o) begin
      if (scrub_column_q == ColumnW'(Columns - 1)) begin
        scrub_column_q <= '0;
        scrub_row_q    <= scrub_row_q + 1'b1;
      end else begin
        scrub_column_q <= scrub_column_q + 1'b1;
      end
    end
  end

  assign init_done_o = init_done_q;
  assign init_row_o = init_row_q;
  assign scrub_row_o = scrub_row_q;
  assign scrub_column_o = scrub_column_q;

endmodule
