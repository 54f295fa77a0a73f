`timescale 1ps / 1ps

module tb_netsim_reset;
  import klt_pkg::*;

  localparam int unsigned ResetCycles = 16;
  localparam int unsigned WatchCycles = 400;

  logic clk;
  logic rst_n;
  logic rst_link_n;
  logic [MaxPorts-1:0][63:0] xgmii_rxd;
  logic [MaxPorts-1:0][7:0] xgmii_rxc;
  logic [MaxPorts-1:0][63:0] xgmii_txd;
  logic [MaxPorts-1:0][7:0] xgmii_txc;
  klt_axil_req_t axil_req;
  klt_axil_rsp_t axil_rsp;
  klt_axi_req_t axi_req;
  klt_axi_rsp_t axi_rsp;
  logic irq;

  klt_top u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .rst_link_ni(rst_link_n),
      .xgmii_rxd_i(xgmii_rxd),
      .xgmii_rxc_i(xgmii_rxc),
      .xgmii_txd_o(xgmii_txd),
      .xgmii_txc_o(xgmii_txc),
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
    xgmii_rxd  = {(MaxPorts * 8) {8'h07}};
    xgmii_rxc  = '1;
    axil_req   = '0;
    axi_rsp    = '0;
    rst_n      = 1'b0;
    rst_link_n = 1'b0;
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

  localparam logic [31:0] PortGroupMode = 32'h4080;
  localparam logic [31:0] PortGroupStatus = 32'h4084;
  localparam int unsigned AccessLimit = 100;

  // every control output is watched from the release on, through both mode changes
  bit watching = 1'b0;
  int unsigned watched_cycles = 0;
  int unsigned unknown_cycles = 0;
  int unsigned errors = 0;

  always @(negedge clk) begin
    if (watching) begin
      watched_cycles++;
      if ($isunknown(controls)) begin
        unknown_cycles++;
        if (unknown_cycles <= 10) $display("control outputs %b at %0t", controls, $time);
      end
    end
  end

  // every transmit output is watched from the release of the link reset on; no port is
  // enabled, so each sends the Local Fault word
  bit tx_watching = 1'b0;
  int unsigned tx_watched_cycles = 0;
  int unsigned tx_bad_cycles = 0;

  always @(negedge clk) begin
    if (tx_watching) begin
      tx_watched_cycles++;
      for (int port = 0; port < int'(MaxPorts); port++) begin
        if (xgmii_txd[port] !== LocalFaultData || xgmii_txc[port] !== LocalFaultCtrl) begin
          tx_bad_cycles++;
          if (tx_bad_cycles <= 10) begin
            $display("port %0d transmits %h/%h at %0t", port, xgmii_txd[port], xgmii_txc[port],
                     $time);
          end
        end
      end
    end
  end

  // inputs change just after a falling edge, and ready and valid are judged once they have settled
  task automatic write_reg(input logic [31:0] addr, input logic [31:0] data);
    bit aw_done = 1'b0, w_done = 1'b0, b_done = 1'b0;
    int unsigned cycles = 0;
    @(negedge clk);
    axil_req.aw.addr = addr;
    axil_req.aw_valid = 1'b1;
    axil_req.w.data = data;
    axil_req.w.strb = 4'hf;
    axil_req.w_valid = 1'b1;
    axil_req.b_ready = 1'b1;
    while (!b_done && cycles < AccessLimit) begin
      #1;
      if (axil_req.aw_valid && axil_rsp.aw_ready === 1'b1) aw_done = 1'b1;
      if (axil_req.w_valid && axil_rsp.w_ready === 1'b1) w_done = 1'b1;
      if (axil_rsp.b_valid === 1'b1) begin
        b_done = 1'b1;
        if (axil_rsp.b_resp !== 2'b00) begin
          $error("write of 0x%08x to 0x%04x answered %b", data, addr, axil_rsp.b_resp);
          errors++;
        end
      end
      @(negedge clk);
      cycles++;
      if (aw_done) axil_req.aw_valid = 1'b0;
      if (w_done) axil_req.w_valid = 1'b0;
    end
    axil_req = '0;
    if (!b_done) begin
      $error("write to 0x%04x not answered in %0d cycles", addr, AccessLimit);
      errors++;
    end
  endtask

  task automatic read_reg(input logic [31:0] addr, output logic [31:0] data);
    bit ar_done = 1'b0, r_done = 1'b0;
    int unsigned cycles = 0;
    data = 'x;
    @(negedge clk);
    axil_req.ar.addr = addr;
    axil_req.ar_valid = 1'b1;
    axil_req.r_ready = 1'b1;
    while (!r_done && cycles < AccessLimit) begin
      #1;
      if (axil_req.ar_valid && axil_rsp.ar_ready === 1'b1) ar_done = 1'b1;
      if (axil_rsp.r_valid === 1'b1) begin
        r_done = 1'b1;
        data = axil_rsp.r_data;
        if (axil_rsp.r_resp !== 2'b00) begin
          $error("read of 0x%04x answered %b", addr, axil_rsp.r_resp);
          errors++;
        end
      end
      @(negedge clk);
      cycles++;
      if (ar_done) axil_req.ar_valid = 1'b0;
    end
    axil_req = '0;
    if (!r_done) begin
      $error("read of 0x%04x not answered in %0d cycles", addr, AccessLimit);
      errors++;
    end
  endtask

  // both groups to the given mode, then a quiet spell in it
  task automatic change_mode(input logic [1:0] mode);
    logic [31:0] status;
    int unsigned polls = 0;
    write_reg(PortGroupMode, 32'(mode));
    do begin
      read_reg(PortGroupStatus, status);
      polls++;
    end while (status !== 32'(mode) && polls < 50);
    if (status !== 32'(mode)) begin
      $error("PORT_GROUP_STATUS %b after %0d reads, 0x%0x requested", status, polls, mode);
      errors++;
    end else begin
      $display("PORT_GROUP_STATUS 0x%0x after %0d reads", status, polls);
    end
    repeat (WatchCycles) @(negedge clk);
  endtask

  // The link reset is released first and alone, then the block reset, and each is then pulsed
  // again while the other stays released.
  initial begin
    repeat (ResetCycles) @(posedge clk);
    rst_link_n  = 1'b1;
    tx_watching = 1'b1;
    repeat (ResetCycles) @(posedge clk);
    rst_n = 1'b1;
    watching = 1'b1;
    repeat (WatchCycles) @(negedge clk);

    change_mode(2'b11);
    change_mode(2'b00);

    @(negedge clk);
    rst_link_n = 1'b0;
    repeat (ResetCycles) @(negedge clk);
    rst_link_n = 1'b1;
    repeat (WatchCycles) @(negedge clk);
    watching = 1'b0;
    rst_n = 1'b0;
    repeat (ResetCycles) @(negedge clk);
    rst_n = 1'b1;
    watching = 1'b1;
    repeat (WatchCycles) @(negedge clk);
    watching = 1'b0;
    tx_watching = 1'b0;

    if (tx_bad_cycles != 0) begin
      $error("transmit outputs not the Local Fault word in %0d port cycles of %0d cycles",
             tx_bad_cycles, tx_watched_cycles);
    end
    if (unknown_cycles != 0) begin
      $error("control outputs unknown in %0d of %0d cycles after reset", unknown_cycles, watched_cycles);
    end else if (errors == 0 && tx_bad_cycles == 0) begin
      $display("control outputs known in all %0d cycles after reset", watched_cycles);
      $display("transmit outputs known in all %0d cycles after the link reset", tx_watched_cycles);
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
