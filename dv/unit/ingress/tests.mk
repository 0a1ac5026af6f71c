# Ingress unit tests, at 16 instruments and 64 participants

include dv/unit/common/unit.mk

INGRESS_TB_FILES := \
  rtl/common/ldw_pkg.sv \
  rtl/common/ldw_msg_if.sv \
  rtl/common/ldw_fifo_flop.sv \
  rtl/common/ldw_fifo_checker.sv \
  rtl/ingress/ldw_ingress.sv \
  rtl/ingress/ldw_ingress_checker.sv \
  dv/unit/ingress/tb_ldw_ingress.sv

$(call add_tb,tb_ldw_ingress,tb_ldw_ingress,$(INGRESS_TB_FILES),$(UNIT_TB_FLAGS))

$(call add_test,ingress_fields,tb_ldw_ingress)
$(call add_test,ingress_framing,tb_ldw_ingress)
$(call add_test,ingress_sequence,tb_ldw_ingress)
$(call add_test,ingress_latency,tb_ldw_ingress)
$(call add_test,ingress_clear,tb_ldw_ingress)
$(call add_test,ingress_random,tb_ldw_ingress,+seed=1)
$(call add_test,ingress_random_seed2,tb_ldw_ingress,+seed=2 +scenario=ingress_random)
