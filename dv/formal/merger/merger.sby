[tasks]
order
strict

[options]
mode bmc
depth 13

[engines]
smtbmc bitwuzla

[script]
order: read_slang -D FORMAL -G Strict=0 --top klt_merger_formal klt_pkg.sv klt_merger.sv klt_merger_formal.sv
strict: read_slang -D FORMAL -G Strict=1 --top klt_merger_formal klt_pkg.sv klt_merger.sv klt_merger_formal.sv
prep -top klt_merger_formal

[files]
rtl/pkg/klt_pkg.sv
rtl/merger/klt_merger.sv
dv/formal/merger/klt_merger_formal.sv
