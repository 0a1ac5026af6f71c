# limit 120 s
[tasks]
flop
banked

[options]
flop: mode prove
banked: mode bmc
banked: depth 16
vcd_sim on

[engines]
flop: abc pdr
banked: smtbmc bitwuzla

[script]
flop: read_slang --top ldw_fifo_formal -DSYNTHESIS ldw_ram_1p.sv ldw_fifo_flop.sv ldw_fifo_banked.sv ldw_fifo.sv ldw_fifo_formal.sv
banked: read_slang --top ldw_fifo_formal -G BANKED=1 -G DEPTH=8 -G WIDTH=2 -DSYNTHESIS ldw_ram_1p.sv ldw_fifo_flop.sv ldw_fifo_banked.sv ldw_fifo.sv ldw_fifo_formal.sv
prep -top ldw_fifo_formal
flatten
memory_map
opt -fast

[files]
../rtl/common/ldw_ram_1p.sv
../rtl/common/ldw_fifo_flop.sv
../rtl/common/ldw_fifo_banked.sv
../rtl/common/ldw_fifo.sv
ldw_fifo_formal.sv
