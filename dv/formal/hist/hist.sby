[tasks]
forward

[options]
mode bmc
depth 25

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL --top klt_hist_formal klt_pkg.sv klt_fifo.sv klt_ram_1r1w_track.sv klt_hist_pkg.sv klt_hist_stats.sv klt_hist_scan.sv klt_hist_engine.sv klt_hist_formal.sv
prep -top klt_hist_formal
flatten
connect -port $driver$u_engine.init_done_q AD 1'1
splitcells
opt_clean

[files]
rtl/pkg/klt_pkg.sv
rtl/common/klt_fifo.sv
dv/formal/hist/klt_ram_1r1w_track.sv
rtl/hist/klt_hist_pkg.sv
rtl/hist/klt_hist_stats.sv
rtl/hist/klt_hist_scan.sv
rtl/hist/klt_hist_engine.sv
dv/formal/hist/klt_hist_formal.sv
