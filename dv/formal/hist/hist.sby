[tasks]
counts
others

[options]
mode bmc
aigsmt none
counts: depth 12
others: depth 20

[engines]
abc bmc3

[script]
counts: read_slang -D FORMAL -G Checks=1 --top klt_hist_formal klt_pkg.sv klt_fifo.sv klt_fifo_ram.sv klt_ram_1r1w_track.sv klt_hist_pkg.sv klt_hist_stats.sv klt_hist_scan.sv klt_hist_engine.sv klt_hist_formal.sv
others: read_slang -D FORMAL -G Checks=2 --top klt_hist_formal klt_pkg.sv klt_fifo.sv klt_fifo_ram.sv klt_ram_1r1w_track.sv klt_hist_pkg.sv klt_hist_stats.sv klt_hist_scan.sv klt_hist_engine.sv klt_hist_formal.sv
prep -top klt_hist_formal
flatten
# the initialization sweep is skipped: the engine leaves reset initialized, and the RAM model
# clears its words while reset is asserted
connect -port $driver$u_engine.init_done_q AD 1'1
memory_map
opt_clean
splitcells
opt_clean
# dynamic part selects leave undefined bits, which the AIGER writer refuses
techmap
opt -fast
setundef -anyseq

[files]
rtl/pkg/klt_pkg.sv
rtl/common/klt_fifo.sv
rtl/common/klt_fifo_ram.sv
dv/formal/hist/klt_ram_1r1w_track.sv
rtl/hist/klt_hist_pkg.sv
rtl/hist/klt_hist_stats.sv
rtl/hist/klt_hist_scan.sv
rtl/hist/klt_hist_engine.sv
dv/formal/hist/klt_hist_formal.sv
