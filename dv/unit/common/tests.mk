# Common blocks: SECDED, RAM wrappers and FIFOs

COMMON_RTL_FILES := \
  rtl/common/ldw_secded_pkg.sv \
  rtl/common/ldw_secded_enc.sv \
  rtl/common/ldw_secded_dec.sv \
  rtl/common/ldw_ram_1p.sv \
  rtl/common/ldw_ram_secded.sv \
  rtl/common/ldw_fifo_flop.sv \
  rtl/common/ldw_fifo_banked.sv \
  rtl/common/ldw_fifo.sv \
  rtl/common/ldw_fifo_checker.sv \
  rtl/common/ldw_fifo_banked_checker.sv

TBS += tb_secded tb_ram tb_fifo

tb_secded_TOP := tb_secded
tb_secded_FILES := $(COMMON_RTL_FILES) \
  dv/unit/common/tb_secded_ref_pkg.sv \
  dv/unit/common/tb_secded.sv

tb_ram_TOP := tb_ram
tb_ram_FILES := $(COMMON_RTL_FILES) \
  dv/unit/common/tb_secded_ref_pkg.sv \
  dv/unit/common/tb_ram_lane.sv \
  dv/unit/common/tb_ram_secded_lane.sv \
  dv/unit/common/tb_ram.sv

tb_fifo_TOP := tb_fifo
tb_fifo_FILES := $(COMMON_RTL_FILES) \
  dv/unit/common/tb_fifo_lane.sv \
  dv/unit/common/tb_fifo.sv

TESTS += secded_exhaustive
secded_exhaustive_TB := tb_secded
secded_exhaustive_ARGS := +seed=1

TESTS += ram_backdoor ram_backdoor_seed2
ram_backdoor_TB := tb_ram
ram_backdoor_ARGS := +seed=1
ram_backdoor_seed2_TB := tb_ram
ram_backdoor_seed2_ARGS := +seed=2

TESTS += fifo_random fifo_random_seed2 fifo_stream fifo_reset
fifo_random_TB := tb_fifo
fifo_random_ARGS := +seed=1 +test=random
fifo_random_seed2_TB := tb_fifo
fifo_random_seed2_ARGS := +seed=2 +test=random
fifo_stream_TB := tb_fifo
fifo_stream_ARGS := +seed=1 +test=stream
fifo_reset_TB := tb_fifo
fifo_reset_ARGS := +seed=1 +test=reset
