module tb_ram_shape #(
    parameter int unsigned Depth   = 64,
    parameter int unsigned Width   = 32,
    parameter bit          OnePort = 1'b0
) (
    input  logic        clk_i,
    input  logic        run_i,
    output int unsigned checks_o,
    output int unsigned errors_o
);

  localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned Latency = klt_pkg::klt_ram_latency(Depth, Width);

  logic we;
  logic re;
  logic [AddrW-1:0] waddr;
  logic [AddrW-1:0] raddr;
  logic [Width-1:0] wdata;
  logic [Width-1:0] rdata;
  logic [Width-1:0] model[Depth];
  logic [Depth-1:0] written;
  logic [Width-1:0] expect_data[$];
  logic expect_valid[$];

  if (OnePort) begin : g_1rw
    klt_ram_1rw #(
        .Depth(Depth),
        .Width(Width)
    ) dut (
        .clk_i  (clk_i),
        .en_i   (we || re),
        .we_i   (we),
        .addr_i (we ? waddr : raddr),
        .wdata_i(wdata),
        .rdata_o(rdata)
    );
  end else begin : g_1r1w
    klt_ram_1r1w #(
        .Depth(Depth),
        .Width(Width)
    ) dut (
        .clk_i  (clk_i),
        .we_i   (we),
        .waddr_i(waddr),
        .wdata_i(wdata),
        .re_i   (re),
        .raddr_i(raddr),
        .rdata_o(rdata)
    );
  end

  function automatic logic [Width-1:0] random_word();
    logic [Width-1:0] value;
    for (int i = 0; i < Width; i += 32) value[i+:32] = $urandom;
    return value;
  endfunction

  initial begin
    checks_o = 0;
    errors_o = 0;
    written = '0;
    we = 1'b0;
    re = 1'b0;
    waddr = '0;
    raddr = '0;
    wdata = '0;
    for (int i = 0; i < Latency; i++) begin
      expect_valid.push_back(1'b0);
      expect_data.push_back('0);
    end
  end

  // drive after the rising edge, compare the read issued Latency cycles ago
  always @(posedge clk_i) begin
    logic [Width-1:0] want;
    logic valid;
    #1;
    valid = expect_valid.pop_front();
    want  = expect_data.pop_front();
    if (valid) begin
      checks_o++;
      if (rdata !== want) begin
        errors_o++;
        if (errors_o < 5)
          $display("ERROR ram %0dx%0d: read %h expected %h", Depth, Width, rdata, want);
      end
    end

    we = run_i && ($urandom_range(0, 2) != 0);
    re = run_i && ($urandom_range(0, 2) != 0) && !(OnePort && we);
    waddr = AddrW'($urandom_range(0, Depth - 1));
    raddr = AddrW'($urandom_range(0, Depth - 1));
    if ($urandom_range(0, 3) == 0) raddr = waddr;
    wdata = random_word();

    // same-cycle read of the written word is undefined, so it is not compared
    expect_valid.push_back(re && written[raddr] && !(we && waddr == raddr));
    expect_data.push_back(model[raddr]);
    if (we) begin
      model[waddr]   = wdata;
      written[waddr] = 1'b1;
    end
  end

endmodule
