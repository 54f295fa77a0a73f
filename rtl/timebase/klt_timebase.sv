module klt_timebase
  import klt_pkg::*;
  import klt_timebase_pkg::*;
#(
    parameter klt_cfg_t Cfg = KltCfgFull
) (
    input  logic           clk_i,
    input  logic           rst_ni,
    input  logic           pps_i,
    input  klt_tb_cfg_t    cfg_i,
    input  logic           apply_pending_i,
    output klt_tb_out_t    tb_o,
    output klt_tb_status_t status_o
);

  localparam int PpsStages = 2;

  // 2.56 ns in 8.32, rounded
  localparam logic [IncrW-1:0] IncrReset = 40'd10995116278;
  localparam klt_tb_cfg_t CfgReset = '{incr: IncrReset, default: '0};

  // configuration from the register block, registered on entry
  klt_tb_cfg_t cfg_q;
  logic apply_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q   <= CfgReset;
      apply_q <= 1'b0;
    end else begin
      cfg_q   <= cfg_i;
      apply_q <= apply_pending_i;
    end
  end

  // time, increment, steps and slews
  klt_time_t now;
  logic [TimeW-1:TimeFracW] next;
  ahead_t ahead;
  klt_time_t now_prev_q;
  klt_key_t tap;
  logic [31:0] half_incr;
  logic [StepCntW-1:0] step_cnt;
  logic signed [TimeW-1:0] step_offset;
  klt_time_t step_at;
  logic step_restart;
  logic step_in_flight_next;
  logic step_pending;
  logic slew_pending;
  logic slew_active;
  logic [31:0] incr_clamped;
  logic len_switch;

  klt_timebase_clock u_clock (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .cfg_i                (cfg_q),
      .len_switch_i         (len_switch),
      .slew_arm_next_i      (cfg_i.slew_arm),
      .now_o                (now),
      .next_o               (next),
      .ahead_o              (ahead),
      .tap_o                (tap),
      .half_incr_o          (half_incr),
      .step_cnt_o           (step_cnt),
      .step_offset_o        (step_offset),
      .step_at_o            (step_at),
      .step_restart_o       (step_restart),
      .step_in_flight_next_o(step_in_flight_next),
      .step_pending_o       (step_pending),
      .slew_pending_o       (slew_pending),
      .slew_active_o        (slew_active),
      .incr_clamped_o       (incr_clamped)
  );

  // boundary schedule
  logic boundary;
  logic [IntervalW-1:0] interval;
  logic [31:0] skipped;

  klt_timebase_schedule #(
      .Cfg(Cfg)
  ) u_schedule (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .len_i                (cfg_q.interval_len),
      .len_next_i           (cfg_i.interval_len),
      .step_arm_i           (cfg_q.step_arm),
      .step_offset_i        (step_offset),
      .step_at_i            (step_at),
      .now_i                (now[TimeW-1:TimeFracW]),
      .now_prev_i           (now_prev_q),
      .next_i               (next),
      .ahead_i              (ahead),
      .step_restart_i       (step_restart),
      .step_in_flight_next_i(step_in_flight_next),
      .len_switch_o         (len_switch),
      .boundary_o           (boundary),
      .interval_o           (interval),
      .skipped_o            (skipped)
  );

  // pps capture, compensated for the synchronizer by a delayed copy of the time
  logic pps_sync;
  logic pps_prev_q;
  klt_time_t pps_now_q;
  klt_time_t pps_time_q;
  logic [31:0] pps_count_q;

  klt_sync #(
      .Stages(PpsStages)
  ) u_pps_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (pps_i),
      .q_o   (pps_sync)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_prev_q  <= '0;
      pps_now_q   <= '0;
      pps_prev_q  <= 1'b0;
      pps_time_q  <= '0;
      pps_count_q <= '0;
    end else begin
      now_prev_q <= now;
      pps_now_q  <= now_prev_q;
      pps_prev_q <= pps_sync;
      if (pps_sync && !pps_prev_q) begin
        pps_time_q  <= pps_now_q;
        pps_count_q <= pps_count_q + 1'b1;
      end
    end
  end

  // outputs
  assign tb_o.now = now;
  assign tb_o.tap = tap;
  assign tb_o.half_incr = half_incr;
  assign tb_o.step_cnt = step_cnt;
  assign tb_o.boundary = boundary;
  assign tb_o.token.key = tap;
  assign tb_o.token.time_at = now;
  assign tb_o.token.interval = interval;
  assign tb_o.token.apply = apply_q;

  assign status_o.pps_time = pps_time_q;
  assign status_o.pps_count = pps_count_q;
  assign status_o.step_pending = step_pending;
  assign status_o.slew_pending = slew_pending;
  assign status_o.slew_active = slew_active;
  assign status_o.interval = interval;
  assign status_o.boundaries_skipped = skipped;
  assign status_o.incr_clamped = incr_clamped;

`ifndef SYNTHESIS
  a_tap_advances :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      rst_ni
  ) |-> tb_o.tap == $past(
      tb_o.tap
  ) + 32'd2);
`endif

endmodule
