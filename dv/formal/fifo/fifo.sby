[tasks]
depth1
depth3
depth4
ram4
ram5

[options]
mode prove

[engines]
abc pdr

[script]
depth1: read_slang -D FORMAL -G Depth=1 --top klt_fifo_formal klt_pkg.sv klt_fifo.sv klt_fifo_formal.sv
depth3: read_slang -D FORMAL -G Depth=3 --top klt_fifo_formal klt_pkg.sv klt_fifo.sv klt_fifo_formal.sv
depth4: read_slang -D FORMAL -G Depth=4 --top klt_fifo_formal klt_pkg.sv klt_fifo.sv klt_fifo_formal.sv
ram4: read_slang -D FORMAL -G Depth=4 -G Ram=1 --top klt_fifo_formal klt_pkg.sv klt_fifo.sv klt_ram_1r1w.sv klt_fifo_ram.sv klt_fifo_formal.sv
ram5: read_slang -D FORMAL -G Depth=5 -G Ram=1 --top klt_fifo_formal klt_pkg.sv klt_fifo.sv klt_ram_1r1w.sv klt_fifo_ram.sv klt_fifo_formal.sv
prep -top klt_fifo_formal

[files]
rtl/pkg/klt_pkg.sv
rtl/common/klt_fifo.sv
rtl/common/klt_ram_1r1w.sv
rtl/common/klt_fifo_ram.sv
dv/formal/fifo/klt_fifo_formal.sv
