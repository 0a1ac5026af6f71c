# limit 5400 s
[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 66
cover: mode cover
cover: depth 16
vcd_sim on

[engines]
bmc: abc bmc3
cover: smtbmc bitwuzla

[script]
# The RAM stand-ins are black boxes, because read_slang folds their constant
# outputs into the server before a cut point on the wires can free them
read_slang --top ldw_level_formal --blackboxed-module ldw_ram_secded --blackboxed-module ldw_level_records -DSYNTHESIS ldw_pkg.sv ldw_level_if.sv ldw_ecc_if.sv ldw_sweep_if.sv ldw_ram_free.sv ldw_fifo_flop.sv ldw_fifo_banked.sv ldw_fifo.sv ldw_level_pkg.sv ldw_level_hash.sv ldw_level_search.sv ldw_level_set.sv ldw_level_side.sv ldw_level_pool.sv ldw_level_row.sv ldw_level_sweep.sv ldw_level_ecc.sv ldw_level_issue.sv ldw_level_ports.sv ldw_level_respond.sv ldw_level_events.sv ldw_level_result.sv ldw_level_decide.sv ldw_level_records_free.sv ldw_level.sv ldw_level_formal.sv
cutpoint -blackbox
prep -top ldw_level_formal
flatten
memory_map
delete -output
select -set cone t:$check %ci*
delete ldw_level_formal/* @cone %d
opt -full
techmap
opt -fast
opt_clean

[files]
../rtl/common/ldw_pkg.sv
../rtl/common/ldw_level_if.sv
../rtl/common/ldw_ecc_if.sv
../rtl/common/ldw_sweep_if.sv
../rtl/common/ldw_fifo_flop.sv
../rtl/common/ldw_fifo_banked.sv
../rtl/common/ldw_fifo.sv
../rtl/level/ldw_level_pkg.sv
../rtl/level/ldw_level_hash.sv
../rtl/level/ldw_level_search.sv
../rtl/level/ldw_level_set.sv
../rtl/level/ldw_level_side.sv
../rtl/level/ldw_level_pool.sv
../rtl/level/ldw_level_row.sv
../rtl/level/ldw_level_sweep.sv
../rtl/level/ldw_level_ecc.sv
../rtl/level/ldw_level_issue.sv
../rtl/level/ldw_level_ports.sv
../rtl/level/ldw_level_respond.sv
../rtl/level/ldw_level_events.sv
../rtl/level/ldw_level_result.sv
../rtl/level/ldw_level_decide.sv
../rtl/level/ldw_level.sv
ldw_ram_free.sv
ldw_level_records_free.sv
ldw_level_formal.sv
