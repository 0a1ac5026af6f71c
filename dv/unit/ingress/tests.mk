# Ingress unit tests, at 16 instruments and 64 participants

TBS += tb_ldw_ingress
tb_ldw_ingress_TOP := tb_ldw_ingress
tb_ldw_ingress_FILES := \
  rtl/common/ldw_pkg.sv \
  rtl/common/ldw_msg_if.sv \
  rtl/common/ldw_fifo_flop.sv \
  rtl/common/ldw_fifo_checker.sv \
  rtl/ingress/ldw_ingress.sv \
  rtl/ingress/ldw_ingress_checker.sv \
  dv/unit/ingress/tb_ldw_ingress.sv
# Lint style is held on the RTL by make lint, not on the testbench
tb_ldw_ingress_FLAGS := -Wno-lint -Wno-style

TESTS += ingress_fields ingress_framing ingress_sequence ingress_latency ingress_clear
TESTS += ingress_random ingress_random_seed2
ingress_fields_TB := tb_ldw_ingress
ingress_framing_TB := tb_ldw_ingress
ingress_sequence_TB := tb_ldw_ingress
ingress_latency_TB := tb_ldw_ingress
ingress_clear_TB := tb_ldw_ingress
ingress_random_TB := tb_ldw_ingress
ingress_random_ARGS := +seed=1
ingress_random_seed2_TB := tb_ldw_ingress
ingress_random_seed2_ARGS := +seed=2 +scenario=ingress_random
