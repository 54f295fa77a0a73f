`timescale 1ps / 1ps

module tb_netsim_reset;
  import klt_pkg::*;

  localparam int unsigned ResetCycles = 16;
  localparam int unsigned WatchCycles = 400;

  logic clk;
  logic rst_n;
  logic [MaxPorts-1:0][63:0] xgmii_rxd;
  logic [MaxPorts-1:0][7:0] xgmii_rxc;
  klt_axil_req_t axil_req;
  klt_axil_rsp_t axil_rsp;
  klt_axi_req_t axi_req;
  klt_axi_rsp_t axi_rsp;
  logic irq;

  klt_top u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .xgmii_rxd_i(xgmii_rxd),
      .xgmii_rxc_i(xgmii_rxc),
      .pps_i      (1'b0),
      .axil_req_i (axil_req),
      .axil_rsp_o (axil_rsp),
      .axi_req_o  (axi_req),
      .axi_rsp_i  (axi_rsp),
      .irq_o      (irq)
  );

  // 390.625 MHz
  initial begin
    clk = 1'b0;
    forever #1280 clk = ~clk;
  end

  // idle lines and quiet hosts; every register starts unknown
  initial begin
    xgmii_rxd = {(MaxPorts * 8) {8'h07}};
    xgmii_rxc = '1;
    axil_req  = '0;
    axi_rsp   = '0;
    rst_n     = 1'b0;
  end

  logic [10:0] controls;
  assign controls = {
    axil_rsp.aw_ready,
    axil_rsp.w_ready,
    axil_rsp.b_valid,
    axil_rsp.ar_ready,
    axil_rsp.r_valid,
    axi_req.aw_valid,
    axi_req.w_valid,
    axi_req.b_ready,
    axi_req.ar_valid,
    axi_req.r_ready,
    irq
  };

  int unsigned unknown_cycles;

  initial begin
    unknown_cycles = 0;
    repeat (ResetCycles) @(posedge clk);
    rst_n = 1'b1;

    repeat (WatchCycles) begin
      @(negedge clk);
      if ($isunknown(controls)) begin
        unknown_cycles++;
        if (unknown_cycles <= 10) $display("control outputs %b at %0t", controls, $time);
      end
    end

    if (unknown_cycles != 0) begin
      $error("control outputs unknown in %0d of %0d cycles after reset", unknown_cycles, WatchCycles);
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
