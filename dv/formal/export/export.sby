[tasks]
any_restart
slow_restart

[options]
mode bmc
any_restart: depth 11
slow_restart: depth 11

[engines]
smtbmc bitwuzla

[script]
any_restart: read_slang -D FORMAL -G SlowRestart=0 --top klt_export_formal klt_pkg.sv klt_fifo.sv klt_ram_1r1w.sv klt_fifo_ram.sv klt_export.sv klt_export_formal.sv
slow_restart: read_slang -D FORMAL -G SlowRestart=1 --top klt_export_formal klt_pkg.sv klt_fifo.sv klt_ram_1r1w.sv klt_fifo_ram.sv klt_export.sv klt_export_formal.sv
prep -top klt_export_formal

[files]
rtl/pkg/klt_pkg.sv
rtl/common/klt_fifo.sv
rtl/common/klt_ram_1r1w.sv
rtl/common/klt_fifo_ram.sv
rtl/export/klt_export.sv
dv/formal/export/klt_export_formal.sv
