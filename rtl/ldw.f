rtl/common/ldw_secded_pkg.sv
rtl/common/ldw_secded_enc.sv
rtl/common/ldw_secded_dec.sv
rtl/common/ldw_ram_1p.sv
rtl/common/ldw_ram_secded.sv
rtl/common/ldw_fifo_flop.sv
rtl/common/ldw_fifo_banked.sv
rtl/common/ldw_fifo.sv
