module klt_ram_1rw #(
    parameter  int unsigned Depth   = 64,
    parameter  int unsigned Width   = 32,
    localparam int unsigned AddrW   = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int unsigned Latency = klt_pkg::klt_ram_latency(Depth, Width)
) (
    input  logic             clk_i,
    input  logic             en_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [Width-1:0] wdata_i,
    output logic [Width-1:0] rdata_o
);

`ifdef KLT_RAM_MACROS
  localparam bit Tiled = (Depth * Width > klt_pkg::RamFlopMaxBits);
`else
  localparam bit Tiled = 1'b0;
`endif

  if (!Tiled) begin : g_flops
    logic [Width-1:0] mem_q[Depth];
    logic [Width-1:0] rdata_q;
    logic [Width-1:0] read_word;

    // an address past a depth that is not a power of two writes nothing and reads zero
    if (Depth == (1 << AddrW)) begin : g_full_range
      assign read_word = mem_q[addr_i];

      always_ff @(posedge clk_i) begin
        if (en_i && we_i) mem_q[addr_i] <= wdata_i;
      end
    end else begin : g_guarded
      always_comb begin
        read_word = '0;
        for (int unsigned entry = 0; entry < Depth; entry++) begin
          if (addr_i == AddrW'(entry)) read_word = mem_q[entry];
        end
      end

      always_ff @(posedge clk_i) begin
        for (int unsigned entry = 0; entry < Depth; entry++) begin
          if (en_i && we_i && addr_i == AddrW'(entry)) mem_q[entry] <= wdata_i;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (en_i && !we_i) rdata_q <= read_word;
    end

    if (Latency == 1) begin : g_lat1
      assign rdata_o = rdata_q;
    end else begin : g_lat2
      logic [Width-1:0] rdata_d2_q;
      always_ff @(posedge clk_i) rdata_d2_q <= rdata_q;
      assign rdata_o = rdata_d2_q;
    end
  end else begin : g_tiles
    // the platform has no one-port register file, so both ports of the 1R1W tiles share the address
    klt_ram_1r1w #(
        .Depth(Depth),
        .Width(Width)
    ) u_ram (
        .clk_i  (clk_i),
        .we_i   (en_i && we_i),
        .waddr_i(addr_i),
        .wdata_i(wdata_i),
        .re_i   (en_i && !we_i),
        .raddr_i(addr_i),
        .rdata_o(rdata_o)
    );
  end

endmodule
