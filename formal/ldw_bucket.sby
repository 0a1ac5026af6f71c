# limit 2400 s
[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 16
cover: mode cover
cover: depth 12
vcd_sim on

[engines]
bmc: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang --top ldw_bucket_formal -DSYNTHESIS ldw_pkg.sv ldw_secded_pkg.sv ldw_secded_enc.sv ldw_secded_dec.sv ldw_ram_1p.sv ldw_ram_secded.sv ldw_fifo_flop.sv ldw_fifo_banked.sv ldw_fifo.sv ldw_ecc_if.sv ldw_bucket_if.sv ldw_bucket_walk_if.sv ldw_bucket_arbiter.sv ldw_bucket_pending.sv ldw_bucket_freelist.sv ldw_bucket_ecc.sv ldw_bucket_walk_request.sv ldw_bucket_client_request.sv ldw_bucket_respond.sv ldw_bucket.sv ldw_bucket_formal.sv
prep -top ldw_bucket_formal
flatten
cutpoint ldw_bucket_formal/w:u_bucket.ecc_room
cutpoint ldw_bucket_formal/w:u_bucket.u_link_ram.decoded_*
memory_map
delete -output
opt -full
techmap
opt -fast
select -set cone t:$check %ci*
delete ldw_bucket_formal/* @cone %d
opt_clean

[files]
../rtl/common/ldw_pkg.sv
../rtl/common/ldw_secded_pkg.sv
../rtl/common/ldw_secded_enc.sv
../rtl/common/ldw_secded_dec.sv
../rtl/common/ldw_ram_1p.sv
../rtl/common/ldw_ram_secded.sv
../rtl/common/ldw_fifo_flop.sv
../rtl/common/ldw_fifo_banked.sv
../rtl/common/ldw_fifo.sv
../rtl/common/ldw_ecc_if.sv
../rtl/common/ldw_bucket_if.sv
../rtl/common/ldw_bucket_walk_if.sv
../rtl/bucket/ldw_bucket_arbiter.sv
../rtl/bucket/ldw_bucket_pending.sv
../rtl/bucket/ldw_bucket_freelist.sv
../rtl/bucket/ldw_bucket_ecc.sv
../rtl/bucket/ldw_bucket_walk_request.sv
../rtl/bucket/ldw_bucket_client_request.sv
../rtl/bucket/ldw_bucket_respond.sv
../rtl/bucket/ldw_bucket.sv
ldw_bucket_formal.sv
