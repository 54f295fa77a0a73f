[tasks]
depth1
depth3
depth4

[options]
mode prove

[engines]
abc pdr

[script]
depth1: read_slang -D FORMAL -G Depth=1 --top klt_fifo_formal klt_pkg.sv klt_fifo.sv klt_fifo_formal.sv
depth3: read_slang -D FORMAL -G Depth=3 --top klt_fifo_formal klt_pkg.sv klt_fifo.sv klt_fifo_formal.sv
depth4: read_slang -D FORMAL -G Depth=4 --top klt_fifo_formal klt_pkg.sv klt_fifo.sv klt_fifo_formal.sv
prep -top klt_fifo_formal

[files]
rtl/pkg/klt_pkg.sv
rtl/common/klt_fifo.sv
dv/formal/fifo/klt_fifo_formal.sv
