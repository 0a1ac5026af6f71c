# The size guard only decides whether an illegal size is refused, so at a
# legal size the mutated hash must be the same circuit

[gold]
read_slang -DLDW_EQY @ROOT@/rtl/common/ldw_pkg.sv @ROOT@/rtl/level/ldw_level_pkg.sv @ROOT@/rtl/level/ldw_level_hash.sv --top ldw_level_hash
prep -top ldw_level_hash

[gate]
read_slang -DLDW_EQY rtl/common/ldw_pkg.sv rtl/level/ldw_level_pkg.sv rtl/level/ldw_level_hash.sv --top ldw_level_hash
prep -top ldw_level_hash

[strategy sat]
use sat
depth 5
