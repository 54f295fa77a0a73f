module klt_parser_advance #(
    parameter int unsigned Width = 16
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             start_i,
    input  logic [Width-1:0] start_value_i,
    input  logic [Width-1:0] forced_value_i,
    input  logic             forced_i,
    input  logic [Width-1:0] step_i,
    input  logic             advance_i,
    input  logic [Width-1:0] addend_i,
    output logic [Width-1:0] value_o,
    output logic [Width-1:0] ahead_o,
    output logic [Width-1:0] advanced_o
);

  // The value one step ahead is kept beside the value, so an advance adds only the addend to a
  // register. Each instance holds its own forced flag, since the flag selects every bit of both
  // registers.
  logic [Width-1:0] value_q;
  logic [Width-1:0] ahead_q;
  logic [Width-1:0] step_q;
  logic [Width-1:0] forced_q;
  logic [Width-1:0] forced_ahead_q;
  logic forced_pending_q;
  logic [Width-1:0] ahead_next;

  assign advanced_o = forced_pending_q ? forced_q : ahead_q + addend_i;
  assign ahead_next = forced_pending_q ? forced_ahead_q : ahead_q + addend_i + step_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      value_q <= '0;
      ahead_q <= '0;
      step_q <= '0;
      forced_q <= '0;
      forced_ahead_q <= '0;
      forced_pending_q <= 1'b0;
    end else if (start_i) begin
      value_q <= start_value_i;
      ahead_q <= start_value_i + step_i;
      step_q <= step_i;
      forced_q <= forced_value_i;
      forced_ahead_q <= forced_value_i + step_i;
      forced_pending_q <= forced_i;
    end else if (advance_i) begin
      value_q <= advanced_o;
      ahead_q <= ahead_next;
      forced_pending_q <= 1'b0;
    end
  end

  assign value_o = value_q;
  assign ahead_o = ahead_q;

`ifndef SYNTHESIS
  a_ahead_by_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ahead_q == value_q + step_q);
`endif

endmodule
