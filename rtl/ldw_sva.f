rtl/common/ldw_fifo_checker.sv
rtl/common/ldw_fifo_banked_checker.sv
rtl/level/ldw_level_checker.sv
rtl/walk/ldw_walk_checker.sv
rtl/oid/ldw_oid_checker.sv
rtl/purge/ldw_purge_checker.sv
