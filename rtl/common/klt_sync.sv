module klt_sync #(
    parameter int unsigned Stages = 2,
    parameter logic ResetValue = 1'b0
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic d_i,
    output logic q_o
);

  logic [Stages-1:0] sync_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) sync_q <= {Stages{ResetValue}};
    else sync_q <= {sync_q[Stages-2:0], d_i};
  end

  assign q_o = sync_q[Stages-1];

endmodule
