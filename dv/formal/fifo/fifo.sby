[tasks]
depth1
depth3
depth4
head2
head3
head4
ram4
ram5
ram4_read2
ram5_read2
ram6_read2

[options]
mode prove

[engines]
abc pdr

[script]
depth1: read_slang -D FORMAL -G Depth=1 --top klt_fifo_formal klt_pkg.sv klt_fifo.sv klt_fifo_formal.sv
depth3: read_slang -D FORMAL -G Depth=3 --top klt_fifo_formal klt_pkg.sv klt_fifo.sv klt_fifo_formal.sv
depth4: read_slang -D FORMAL -G Depth=4 --top klt_fifo_formal klt_pkg.sv klt_fifo.sv klt_fifo_formal.sv
head2: read_slang -D FORMAL -G Depth=2 -G RegisteredHead=1 --top klt_fifo_formal klt_pkg.sv klt_fifo.sv klt_fifo_formal.sv
head3: read_slang -D FORMAL -G Depth=3 -G RegisteredHead=1 --top klt_fifo_formal klt_pkg.sv klt_fifo.sv klt_fifo_formal.sv
head4: read_slang -D FORMAL -G Depth=4 -G RegisteredHead=1 --top klt_fifo_formal klt_pkg.sv klt_fifo.sv klt_fifo_formal.sv
ram4: read_slang -D FORMAL -G Depth=4 -G Ram=1 --top klt_fifo_formal klt_pkg.sv klt_fifo.sv klt_ram_1r1w.sv klt_fifo_ram.sv klt_fifo_formal.sv
ram5: read_slang -D FORMAL -G Depth=5 -G Ram=1 --top klt_fifo_formal klt_pkg.sv klt_fifo.sv klt_ram_1r1w.sv klt_fifo_ram.sv klt_fifo_formal.sv
ram4_read2: read_slang -D FORMAL -G Depth=4 -G Ram=1 -G Latency=2 --top klt_fifo_formal klt_pkg.sv klt_fifo.sv klt_ram_1r1w.sv klt_fifo_ram.sv klt_fifo_formal.sv
ram5_read2: read_slang -D FORMAL -G Depth=5 -G Ram=1 -G Latency=2 --top klt_fifo_formal klt_pkg.sv klt_fifo.sv klt_ram_1r1w.sv klt_fifo_ram.sv klt_fifo_formal.sv
ram6_read2: read_slang -D FORMAL -G Depth=6 -G Ram=1 -G Latency=2 --top klt_fifo_formal klt_pkg.sv klt_fifo.sv klt_ram_1r1w.sv klt_fifo_ram.sv klt_fifo_formal.sv
prep -top klt_fifo_formal

[files]
rtl/pkg/klt_pkg.sv
rtl/common/klt_fifo.sv
rtl/common/klt_ram_1r1w.sv
rtl/common/klt_fifo_ram.sv
dv/formal/fifo/klt_fifo_formal.sv
