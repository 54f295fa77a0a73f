# klt_convert at its default parameters, the faulty copy (gate) against the unchanged unit (gold)
# the FIFO and the result memory are unchanged, so they stay black boxes that equiv_struct pairs
read_slang -D SYNTHESIS --keep-hierarchy --top klt_convert gold/rtl/pkg/klt_pkg.sv gold/rtl/common/klt_fifo.sv gold/rtl/common/klt_ram_1r1w.sv gold/rtl/convert/klt_convert_results.sv gold/rtl/convert/klt_convert.sv
hierarchy -top klt_convert
blackbox A:top %n
prep -top klt_convert
memory_map
async2sync
opt_clean
rename klt_convert gold
design -stash gold

read_slang -D SYNTHESIS --keep-hierarchy --top klt_convert gate/rtl/pkg/klt_pkg.sv gate/rtl/common/klt_fifo.sv gate/rtl/common/klt_ram_1r1w.sv gate/rtl/convert/klt_convert_results.sv gate/rtl/convert/klt_convert.sv
hierarchy -top klt_convert
blackbox A:top %n
prep -top klt_convert
memory_map
async2sync
opt_clean
rename klt_convert gate
design -stash gate

design -copy-from gold A:blackbox
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
equiv_struct -icells
equiv_simple
equiv_induct
equiv_status -assert
