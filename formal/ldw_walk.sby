# limit 1800 s
[tasks]
step
own

[options]
mode bmc
step: depth 38
own: depth 35
vcd_sim on

[engines]
abc bmc3

[script]
step: read_slang --top ldw_walk_formal -G CHECK_OWN=0 -DSYNTHESIS ldw_pkg.sv ldw_walk_pkg.sv ldw_fifo_flop.sv ldw_fifo_banked.sv ldw_fifo.sv ldw_ram_1p.sv ldw_walk_if.sv ldw_bucket_walk_if.sv ldw_level_if.sv ldw_oid_del_if.sv ldw_rec_if.sv ldw_dlt_if.sv ldw_stp.sv ldw_walk_front.sv ldw_walk_fill.sv ldw_walk_emit.sv ldw_walk_ports.sv ldw_walk_context.sv ldw_walk_formal.sv
own: read_slang --top ldw_walk_formal -G CHECK_STEP=0 -DSYNTHESIS ldw_pkg.sv ldw_walk_pkg.sv ldw_fifo_flop.sv ldw_fifo_banked.sv ldw_fifo.sv ldw_ram_1p.sv ldw_walk_if.sv ldw_bucket_walk_if.sv ldw_level_if.sv ldw_oid_del_if.sv ldw_rec_if.sv ldw_dlt_if.sv ldw_stp.sv ldw_walk_front.sv ldw_walk_fill.sv ldw_walk_emit.sv ldw_walk_ports.sv ldw_walk_context.sv ldw_walk_formal.sv
prep -top ldw_walk_formal
flatten
cutpoint ldw_walk_formal/w:u_context.actions
cutpoint ldw_walk_formal/w:u_context.cover_generation
cutpoint ldw_walk_formal/w:u_context.u_fill.difference
cutpoint ldw_walk_formal/w:u_context.u_emit.changed ldw_walk_formal/w:u_context.u_emit.taken
cutpoint ldw_walk_formal/w:u_context.u_emit.emptied ldw_walk_formal/w:u_context.u_emit.record_changed
cutpoint ldw_walk_formal/w:u_context.u_emit.totals_changed
memory_map
delete -output
opt -full
techmap
opt -fast
select -set cone t:$check %ci*
delete ldw_walk_formal/* @cone %d
opt_clean

[files]
../rtl/common/ldw_pkg.sv
../rtl/walk/ldw_walk_pkg.sv
../rtl/common/ldw_fifo_flop.sv
../rtl/common/ldw_fifo_banked.sv
../rtl/common/ldw_fifo.sv
../rtl/common/ldw_ram_1p.sv
../rtl/common/ldw_walk_if.sv
../rtl/common/ldw_bucket_walk_if.sv
../rtl/common/ldw_level_if.sv
../rtl/common/ldw_oid_del_if.sv
../rtl/common/ldw_rec_if.sv
../rtl/common/ldw_dlt_if.sv
../rtl/stp/ldw_stp.sv
../rtl/walk/ldw_walk_front.sv
../rtl/walk/ldw_walk_fill.sv
../rtl/walk/ldw_walk_emit.sv
../rtl/walk/ldw_walk_ports.sv
../rtl/walk/ldw_walk_context.sv
ldw_walk_formal.sv
