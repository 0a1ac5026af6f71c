# Report unit tests

TBS += tb_ldw_report
tb_ldw_report_TOP := tb_ldw_report
tb_ldw_report_FILES := \
  rtl/common/ldw_pkg.sv \
  rtl/common/ldw_rec_if.sv \
  rtl/common/ldw_dlt_if.sv \
  rtl/common/ldw_ram_1p.sv \
  rtl/common/ldw_fifo_flop.sv \
  rtl/common/ldw_fifo_banked.sv \
  rtl/common/ldw_fifo.sv \
  rtl/common/ldw_fifo_checker.sv \
  rtl/common/ldw_fifo_banked_checker.sv \
  rtl/common/ldw_rr_arbiter.sv \
  rtl/common/ldw_rr_arbiter_checker.sv \
  rtl/report/ldw_report_merge.sv \
  rtl/report/ldw_report.sv \
  rtl/report/ldw_report_checker.sv \
  dv/unit/report/tb_ldw_report.sv
# Lint style is held on the RTL by make lint, not on the testbench
tb_ldw_report_FLAGS := -Wno-lint -Wno-style

TESTS += report_order report_order_seed2 report_rate report_reset
report_order_TB := tb_ldw_report
report_order_ARGS := +seed=1
report_order_seed2_TB := tb_ldw_report
report_order_seed2_ARGS := +seed=2 +scenario=report_order
report_rate_TB := tb_ldw_report
report_reset_TB := tb_ldw_report
