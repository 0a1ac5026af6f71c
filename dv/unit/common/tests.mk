# Common blocks: SECDED, RAM wrappers and FIFOs

include dv/unit/common/unit.mk

$(call add_tb,tb_secded,tb_secded,$(COMMON_RTL_FILES) \
  dv/unit/common/tb_secded_ref_pkg.sv \
  dv/unit/common/tb_secded.sv)

$(call add_tb,tb_ram,tb_ram,$(COMMON_RTL_FILES) \
  dv/unit/common/tb_secded_ref_pkg.sv \
  dv/unit/common/tb_ram_lane.sv \
  dv/unit/common/tb_ram_secded_lane.sv \
  dv/unit/common/tb_ram.sv)

$(call add_tb,tb_fifo,tb_fifo,$(COMMON_RTL_FILES) \
  dv/unit/common/tb_fifo_lane.sv \
  dv/unit/common/tb_fifo.sv)

$(call add_test,secded_exhaustive,tb_secded,+seed=1)

$(call add_test,ram_backdoor,tb_ram,+seed=1)
$(call add_test,ram_backdoor_seed2,tb_ram,+seed=2)

$(call add_test,fifo_random,tb_fifo,+seed=1 +test=random)
$(call add_test,fifo_random_seed2,tb_fifo,+seed=2 +test=random)
$(call add_test,fifo_stream,tb_fifo,+seed=1 +test=stream)
$(call add_test,fifo_reset,tb_fifo,+seed=1 +test=reset)
