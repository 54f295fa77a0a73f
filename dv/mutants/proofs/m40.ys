# klt_parser_position at its default parameters, the faulty copy (gate) against the unchanged unit (gold)
read_slang -D SYNTHESIS --top klt_parser_position gold/rtl/pkg/klt_pkg.sv gold/rtl/parser/klt_parser_pkg.sv gold/rtl/parser/klt_parser_advance.sv gold/rtl/parser/klt_parser_position.sv
prep -flatten -top klt_parser_position
async2sync
opt_clean
rename klt_parser_position gold
design -stash gold

read_slang -D SYNTHESIS --top klt_parser_position gate/rtl/pkg/klt_pkg.sv gate/rtl/parser/klt_parser_pkg.sv gate/rtl/parser/klt_parser_advance.sv gate/rtl/parser/klt_parser_position.sv
prep -flatten -top klt_parser_position
async2sync
opt_clean
rename klt_parser_position gate
design -stash gate

design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple
equiv_induct
equiv_status -assert
