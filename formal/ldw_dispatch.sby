# limit 120 s
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 12
vcd_sim on

[engines]
smtbmc bitwuzla

[script]
read_slang --top ldw_dispatch_formal -DSYNTHESIS ldw_pkg.sv ldw_secded_pkg.sv ldw_secded_enc.sv ldw_secded_dec.sv ldw_ram_1p.sv ldw_msg_if.sv ldw_table_if.sv ldw_reanchor_if.sv ldw_hazard_if.sv ldw_token_if.sv ldw_rec_if.sv ldw_ecc_if.sv ldw_dispatch_input.sv ldw_dispatch_queue.sv ldw_dispatch_payload.sv ldw_dispatch.sv ldw_dispatch_formal.sv
prep -top ldw_dispatch_formal
flatten
memory_map
delete -output
opt -full
techmap
opt -fast
opt_clean

[files]
../rtl/common/ldw_pkg.sv
../rtl/common/ldw_secded_pkg.sv
../rtl/common/ldw_secded_enc.sv
../rtl/common/ldw_secded_dec.sv
../rtl/common/ldw_msg_if.sv
../rtl/common/ldw_table_if.sv
../rtl/common/ldw_reanchor_if.sv
../rtl/common/ldw_hazard_if.sv
../rtl/common/ldw_token_if.sv
../rtl/common/ldw_rec_if.sv
../rtl/common/ldw_ecc_if.sv
../rtl/common/ldw_ram_1p.sv
../rtl/dispatch/ldw_dispatch_input.sv
../rtl/dispatch/ldw_dispatch_queue.sv
../rtl/dispatch/ldw_dispatch_payload.sv
../rtl/dispatch/ldw_dispatch.sv
ldw_dispatch_formal.sv
