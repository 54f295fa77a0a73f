module klt_fe_corr #(
    parameter  int unsigned CorrW = 40,
    localparam int unsigned PsW   = 32
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    enable_i,
    input  logic signed [  PsW-1:0] corr_ps_i,
    input  logic                    idle_i,
    output logic                    busy_o,
    output logic signed [CorrW-1:0] corr_o
);

  // ps to 64.16 ns is a multiply by 2^16/1000, done as round(ps * Scale / 2^ScaleShift).
  // The error of Scale stays below 2^-12 of an output LSB for every 32-bit input, and
  // ps * 65.536 is never exactly halfway, so the result equals round(ps * 65.536).
  localparam int unsigned ScaleShift = 40;
  localparam int unsigned ScaleW = 47;
  localparam logic [ScaleW-1:0] Scale = 47'd72057594037928;
  localparam int unsigned CountW = $clog2(ScaleW);
  localparam int unsigned AccW = PsW + 1;

  typedef enum logic [2:0] {
    ConvIdle,
    ConvMultiply,
    ConvRound,
    ConvNegate,
    ConvLoad
  } conv_state_e;

  conv_state_e state_q;
  logic signed [PsW-1:0] source_q;
  logic [PsW-1:0] magnitude_q;
  logic negative_q;
  logic [AccW-1:0] acc_q;
  logic [ScaleW-1:0] low_q;
  logic [CountW-1:0] count_q;
  logic [ScaleW-1:0] scale_q;
  logic [CorrW-1:0] result_q;
  logic signed [CorrW-1:0] corr_q;
  logic [AccW-1:0] acc_sum;
  logic start;

  assign start   = !enable_i && (corr_ps_i != source_q);
  assign acc_sum = acc_q + (scale_q[0] ? AccW'(magnitude_q) : '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ConvIdle;
      source_q <= '0;
      magnitude_q <= '0;
      negative_q <= 1'b0;
      acc_q <= '0;
      low_q <= '0;
      count_q <= '0;
      scale_q <= '0;
      result_q <= '0;
      corr_q <= '0;
    end else if (start) begin
      source_q <= corr_ps_i;
      magnitude_q <= unsigned'(corr_ps_i[PsW-1] ? -corr_ps_i : corr_ps_i);
      negative_q <= corr_ps_i[PsW-1];
      acc_q <= '0;
      low_q <= '0;
      count_q <= '0;
      scale_q <= Scale;
      state_q <= ConvMultiply;
    end else begin
      case (state_q)
        // shift-and-add over the bits of Scale, least significant first
        ConvMultiply: begin
          {acc_q, low_q} <= {1'b0, acc_sum, low_q[ScaleW-1:1]};
          count_q <= count_q + 1'b1;
          scale_q <= scale_q >> 1;
          if (count_q == CountW'(ScaleW - 1)) state_q <= ConvRound;
        end
        ConvRound: begin
          result_q <= {acc_q[CorrW-(ScaleW-ScaleShift)-1:0], low_q[ScaleW-1:ScaleShift]} +
              CorrW'(low_q[ScaleShift-1]);
          state_q <= ConvNegate;
        end
        ConvNegate: begin
          if (negative_q) result_q <= ~result_q + 1'b1;
          state_q <= ConvLoad;
        end
        ConvLoad: begin
          if (idle_i) begin
            corr_q  <= signed'(result_q);
            state_q <= ConvIdle;
          end
        end
        ConvIdle: ;
        default:  ;
      endcase
    end
  end

  assign busy_o = (state_q != ConvIdle);
  assign corr_o = corr_q;

`ifndef SYNTHESIS
  a_product_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == ConvRound |-> acc_q[AccW-1:AccW-2] == '0);
  a_load_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $changed(
      corr_q
  ) |-> $past(
      idle_i && state_q == ConvLoad
  ));
`endif

endmodule
