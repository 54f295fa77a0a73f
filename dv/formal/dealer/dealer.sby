[tasks]
deliver
room
hint
wrap

[options]
deliver: mode bmc
deliver: depth 14
room: mode bmc
room: depth 16
hint: mode bmc
hint: depth 15
wrap: mode cover
wrap: depth 13

[engines]
smtbmc bitwuzla

[script]
# the proof package holds words of more than 256 bits in RAM, so the small banks and start
# queues of both ring sizes read in two cycles as at the shipped size
!sed 's/RamFlopMaxBits = 4096;/RamFlopMaxBits = 256;/' klt_pkg.sv > klt_pkg_proof.sv
!grep -q 'RamFlopMaxBits = 256;' klt_pkg_proof.sv
deliver: read_slang -D FORMAL -G Narrow=1 -G CountW=8 -G Checks=1 --top klt_dealer_formal klt_pkg_proof.sv klt_fifo.sv klt_fifo_ram.sv klt_ram_1r1w.sv klt_dealer_header.sv klt_dealer_classify.sv klt_dealer_verdicts.sv klt_dealer_buffer.sv klt_port_dealer.sv klt_dealer_formal.sv
# the ring checks run on a ring of 8 words, which wraps within the depth
room: read_slang -D FORMAL -G DealBufBytes=64 -G Narrow=1 -G CountW=8 -G Checks=2 --top klt_dealer_formal klt_pkg_proof.sv klt_fifo.sv klt_fifo_ram.sv klt_ram_1r1w.sv klt_dealer_header.sv klt_dealer_classify.sv klt_dealer_verdicts.sv klt_dealer_buffer.sv klt_port_dealer.sv klt_dealer_formal.sv
wrap: read_slang -D FORMAL -G DealBufBytes=64 -G Narrow=1 -G CountW=8 -G Checks=4 --top klt_dealer_formal klt_pkg_proof.sv klt_fifo.sv klt_fifo_ram.sv klt_ram_1r1w.sv klt_dealer_header.sv klt_dealer_classify.sv klt_dealer_verdicts.sv klt_dealer_buffer.sv klt_port_dealer.sv klt_dealer_formal.sv
hint: read_slang -D FORMAL -G Narrow=1 -G CountW=8 -G Checks=3 --top klt_dealer_formal klt_pkg_proof.sv klt_fifo.sv klt_fifo_ram.sv klt_ram_1r1w.sv klt_dealer_header.sv klt_dealer_classify.sv klt_dealer_verdicts.sv klt_dealer_buffer.sv klt_port_dealer.sv klt_dealer_formal.sv
prep -top klt_dealer_formal
flatten
# start state: reset followed by 34 idle cycles, with the max_len history full of start_len_i
# and the mode taken
!for index in $(seq 0 31); do echo "connect -port \$driver\$u_dealer.max_len_q[$index] AD start_len_i[13:3]"; done > start_state.ys
!for index in 0 1 2 3; do echo "connect -port \$driver\$u_dealer.group_peak_q[$index] AD start_len_i[13:3]"; done >> start_state.ys
script start_state.ys
connect -port $driver$u_dealer.reserve_q AD start_reserve
connect -port $driver$u_dealer.mode_q AD start_mode_i
# The header decode is cut: the TCP flag and hash of the eleven header words become free in
# every cycle, so every classification of every frame is covered.
cutpoint w:u_dealer.u_classify.lane_tcp w:u_dealer.u_classify.lane_hash
opt -full

[files]
rtl/pkg/klt_pkg.sv
rtl/common/klt_fifo.sv
rtl/common/klt_fifo_ram.sv
rtl/common/klt_ram_1r1w.sv
rtl/dealer/klt_dealer_header.sv
rtl/dealer/klt_dealer_classify.sv
rtl/dealer/klt_dealer_verdicts.sv
rtl/dealer/klt_dealer_buffer.sv
rtl/dealer/klt_port_dealer.sv
dv/formal/dealer/klt_dealer_formal.sv
