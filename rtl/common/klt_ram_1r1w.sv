module klt_ram_1r1w #(
    parameter  int unsigned Depth   = 64,
    parameter  int unsigned Width   = 32,
    parameter  int unsigned Latency = klt_pkg::klt_ram_latency(Depth, Width),
    localparam int unsigned AddrW   = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] waddr_i,
    input  logic [Width-1:0] wdata_i,
    input  logic             re_i,
    input  logic [AddrW-1:0] raddr_i,
    output logic [Width-1:0] rdata_o
);

`ifdef KLT_RAM_MACROS
  localparam bit Tiled = (Depth * Width > klt_pkg::RamFlopMaxBits);
`else
  localparam bit Tiled = 1'b0;
`endif

  // A latency other than the size's own is meant for proofs at small sizes, on the flops.
  if (Latency < 1 || Latency > 2 || (Tiled && Latency != 2)) begin : g_bad_latency
    $error("klt_ram_1r1w of %0d x %0d bits cannot read in %0d cycles", Depth, Width, Latency);
  end

  if (!Tiled) begin : g_flops
    logic [Width-1:0] mem_q[Depth];
    logic [Width-1:0] rdata_q;
    logic [Width-1:0] read_word;

    // an address past a depth that is not a power of two writes nothing and reads zero
    if (Depth == (1 << AddrW)) begin : g_full_range
      assign read_word = mem_q[raddr_i];

      always_ff @(posedge clk_i) begin
        if (we_i) mem_q[waddr_i] <= wdata_i;
      end
    end else begin : g_guarded
      always_comb begin
        read_word = '0;
        for (int unsigned entry = 0; entry < Depth; entry++) begin
          if (raddr_i == AddrW'(entry)) read_word = mem_q[entry];
        end
      end

      always_ff @(posedge clk_i) begin
        for (int unsigned entry = 0; entry < Depth; entry++) begin
          if (we_i && waddr_i == AddrW'(entry)) mem_q[entry] <= wdata_i;
        end
      end
    end

    // a read of a location written in the same cycle returns the old word
    always_ff @(posedge clk_i) begin
      if (re_i) rdata_q <= read_word;
    end

    if (Latency == 1) begin : g_lat1
      assign rdata_o = rdata_q;
    end else begin : g_lat2
      logic [Width-1:0] rdata_d2_q;
      always_ff @(posedge clk_i) rdata_d2_q <= rdata_q;
      assign rdata_o = rdata_d2_q;
    end
  end
`ifdef KLT_RAM_MACROS
  if (Tiled) begin : g_tiles
    // register-file tiles: 32x46 for shallow arrays, 64x64, else 128x64
    localparam int unsigned TileDepth = (Depth <= 32) ? 32 : ((Depth <= 64) ? 64 : 128);
    localparam int unsigned TileWidth = (TileDepth == 32) ? 46 : 64;
    localparam int unsigned TileAddrW = $clog2(TileDepth);
    localparam int unsigned Rows = (Depth + TileDepth - 1) / TileDepth;
    localparam int unsigned Cols = (Width + TileWidth - 1) / TileWidth;
    localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned PadW = Cols * TileWidth;

    logic [TileAddrW-1:0] tile_waddr;
    logic [TileAddrW-1:0] tile_raddr;
    logic [RowW-1:0] write_row;
    logic [RowW-1:0] read_row;
    logic [RowW-1:0] read_row_q;
    logic [PadW-1:0] wdata_pad;
    logic [Rows-1:0][PadW-1:0] row_rdata;
    logic [PadW-1:0] row_word;
    logic [Width-1:0] rdata_q;

    if (Rows > 1) begin : g_rows
      assign tile_waddr = waddr_i[TileAddrW-1:0];
      assign tile_raddr = raddr_i[TileAddrW-1:0];
      assign write_row  = waddr_i[AddrW-1:TileAddrW];
      assign read_row   = raddr_i[AddrW-1:TileAddrW];
    end else begin : g_one_row
      assign tile_waddr = TileAddrW'(waddr_i);
      assign tile_raddr = TileAddrW'(raddr_i);
      assign write_row  = '0;
      assign read_row   = '0;
    end

    assign wdata_pad = PadW'(wdata_i);

    for (genvar r = 0; r < Rows; r++) begin : g_row
      logic row_we;
      logic row_re;

      assign row_we = we_i && (write_row == RowW'(r));
      assign row_re = re_i && (read_row == RowW'(r));

      for (genvar c = 0; c < Cols; c++) begin : g_col
        if (TileDepth == 128) begin : g_128x64
          fakeregfile_128x64 u_macro (
              .rclk     (clk_i),
              .wclk     (clk_i),
              .ren_in   (row_re),
              .raddr_in (tile_raddr),
              .rdata_out(row_rdata[r][c*TileWidth+:TileWidth]),
              .wen_in   (row_we),
              .waddr_in (tile_waddr),
              .wdata_in (wdata_pad[c*TileWidth+:TileWidth]),
              .wmask_in ('1)
          );
        end else if (TileDepth == 64) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (clk_i),
              .wclk     (clk_i),
              .ren_in   (row_re),
              .raddr_in (tile_raddr),
              .rdata_out(row_rdata[r][c*TileWidth+:TileWidth]),
              .wen_in   (row_we),
              .waddr_in (tile_waddr),
              .wdata_in (wdata_pad[c*TileWidth+:TileWidth]),
              .wmask_in ('1)
          );
        end else begin : g_32x46
          fakeregfile_32x46 u_macro (
              .rclk     (clk_i),
              .wclk     (clk_i),
              .ren_in   (row_re),
              .raddr_in (tile_raddr),
              .rdata_out(row_rdata[r][c*TileWidth+:TileWidth]),
              .wen_in   (row_we),
              .waddr_in (tile_waddr),
              .wdata_in (wdata_pad[c*TileWidth+:TileWidth]),
              .wmask_in ('1)
          );
        end
      end
    end

    // row select, with a row count that is not a power of two decoded row by row
    if (Rows == 1) begin : g_no_mux
      assign row_word = row_rdata[0];
    end else if (Rows == (1 << RowW)) begin : g_full_mux
      assign row_word = row_rdata[read_row_q];
    end else begin : g_guarded_mux
      always_comb begin
        row_word = '0;
        for (int unsigned row = 0; row < Rows; row++) begin
          row_word |= row_rdata[row] & {PadW{read_row_q == RowW'(row)}};
        end
      end
    end

    // the row mux is registered, which gives the second cycle of read latency
    always_ff @(posedge clk_i) begin
      if (re_i) read_row_q <= read_row;
      rdata_q <= row_word[Width-1:0];
    end

    assign rdata_o = rdata_q;
  end
`endif

`ifndef SYNTHESIS
  initial begin
    assert (Depth >= 2)
    else $fatal(1, "klt_ram_1r1w depth %0d", Depth);
  end
`endif

endmodule
