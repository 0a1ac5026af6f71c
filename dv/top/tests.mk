# Top-level tests against the book model

LDW_TOP_FILES := $(RTL_FILES) $(SVA_FILES) \
  $(filter-out $(RTL_FILES),rtl/common/ldw_pkg.sv rtl/top/ldw_top.sv) \
  dv/common/ldw_tb_axis_if.sv \
  dv/common/ldw_tb_axil_if.sv \
  dv/common/ldw_tb_ctrl_if.sv \
  dv/top/ldw_tb_pkg.sv \
  dv/top/tb_top.sv
LDW_TOP_DEPS := $(wildcard dv/top/*.svh dv/common/*.svh)

# Lint style is held on the RTL by make lint, not on testbench classes.
# Fast-path C++ at -O1 instead of -Os compiles in about two thirds of the CPU time
TBS += tb_ldw_top tb_ldw_top_wide
tb_ldw_top_TOP := tb_top
tb_ldw_top_FILES := $(LDW_TOP_FILES)
tb_ldw_top_FLAGS := -Wno-lint -Wno-style -MAKEFLAGS OPT_FAST=-O1

# All 256 instruments, for the sustained-rate target. CI runs one short test on
# it, so it is compiled at -O0, which takes a fifth of the build CPU of -O1
# and runs about three times as long. The long run has an -O1 build of its own.
WIDE_SIZES := -GINSTR_COUNT=256 -GBUCKET_COUNT=4096 -GLEVEL_COUNT=2048 -GLEVEL_SETS=128 -GOID_ROWS=1024
tb_ldw_top_wide_TOP := tb_top
tb_ldw_top_wide_FILES := $(LDW_TOP_FILES)
tb_ldw_top_wide_FLAGS := -Wno-lint -Wno-style -MAKEFLAGS 'OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0' \
  $(WIDE_SIZES)

# The classes are included into the package, so rebuild when they change
$(BUILD)/tb_ldw_top/tb_ldw_top $(BUILD)/tb_ldw_top_wide/tb_ldw_top_wide: $(LDW_TOP_DEPS)

TOP_TESTS := main_path random_mix random_mass errors registers add_latency reset_traffic bucket_reuse \
  stale_oid cancel_modify stp_policies stp_chain fok_own commit_mid_sweep mass_cancel_race \
  reanchor sweep_target commit_load capacity modify_stp ecc_corrected ecc_fault covered_orders \
  level_full

TESTS += $(TOP_TESTS:%=top_%)
$(foreach t,$(TOP_TESTS),$(eval top_$(t)_TB := tb_ldw_top))
$(foreach t,$(TOP_TESTS),$(eval top_$(t)_ARGS := +seed=1 +test=$(t)))

TESTS += top_random_mix_seed2 top_sustained_rate
top_random_mix_seed2_TB := tb_ldw_top
top_random_mix_seed2_ARGS := +seed=2 +test=random_mix
top_sustained_rate_TB := tb_ldw_top_wide
top_sustained_rate_ARGS := +seed=1 +test=sustained_rate +messages=20000

# Full-length runs, outside CI: make test-top_sustained_rate_long LONG=1
ifdef LONG
TBS += tb_ldw_top_wide_long
tb_ldw_top_wide_long_TOP := tb_top
tb_ldw_top_wide_long_FILES := $(LDW_TOP_FILES)
tb_ldw_top_wide_long_FLAGS := -Wno-lint -Wno-style -MAKEFLAGS OPT_FAST=-O1 $(WIDE_SIZES)
$(BUILD)/tb_ldw_top_wide_long/tb_ldw_top_wide_long: $(LDW_TOP_DEPS)

TESTS += top_sustained_rate_long top_random_mix_long
top_sustained_rate_long_TB := tb_ldw_top_wide_long
top_sustained_rate_long_ARGS := +seed=1 +test=sustained_rate +messages=200000 +max_cycles=4000000
top_random_mix_long_TB := tb_ldw_top
top_random_mix_long_ARGS := +seed=3 +test=random_mix +messages=50000 +max_cycles=8000000
endif

# Covered orders, storage errors and compaction
STORAGE_TESTS := covered_reuse covered_many oid_fault_rewrite oid_lost_entry oid_error_burst \
  status_recovery compaction_idle load_records load_records_same_size damage_status_outside_scope \
  damage_attr_valid damage_link_cut damage_bitmap damage_side_row lost_id_reuse
TESTS += $(STORAGE_TESTS:%=top_%)
$(foreach t,$(STORAGE_TESTS),$(eval top_$(t)_TB := tb_ldw_top))
$(foreach t,$(STORAGE_TESTS),$(eval top_$(t)_ARGS := +seed=1 +test=$(t)))

# Recovery of level records, free lists and lost orders
RECOVERY_TESTS := recover_level_free recover_level_live recover_level_body recover_bitmap \
  recover_side recover_kicks free_list_cut
TESTS += $(RECOVERY_TESTS:%=top_%)
$(foreach t,$(RECOVERY_TESTS),$(eval top_$(t)_TB := tb_ldw_top))
$(foreach t,$(RECOVERY_TESTS),$(eval top_$(t)_ARGS := +seed=1 +test=$(t)))

# Full storage sizes, for the sustained-rate target outside CI:
# make test-top_sustained_rate_full LONG=1
ifdef LONG
TBS += tb_ldw_top_full
tb_ldw_top_full_TOP := tb_top
tb_ldw_top_full_FILES := $(LDW_TOP_FILES)
tb_ldw_top_full_FLAGS := -Wno-lint -Wno-style -MAKEFLAGS OPT_FAST=-O1 -GINSTR_COUNT=256 -GPART_COUNT=1024 \
  -GBUCKET_COUNT=16384 -GLEVEL_COUNT=16384 -GLEVEL_SETS=4096 -GOID_ROWS=16384
$(BUILD)/tb_ldw_top_full/tb_ldw_top_full: $(LDW_TOP_DEPS)

TESTS += top_sustained_rate_full
top_sustained_rate_full_TB := tb_ldw_top_full
top_sustained_rate_full_ARGS := +seed=1 +test=sustained_rate +messages=200000 +max_cycles=8000000
endif

# Constrained-random mix of everything, on three seeds
TESTS += top_random_all_seed1 top_random_all_seed2 top_random_all_seed3
$(foreach s,1 2 3,$(eval top_random_all_seed$(s)_TB := tb_ldw_top))
$(foreach s,1 2 3,$(eval top_random_all_seed$(s)_ARGS := +seed=$(s) +test=random_all))

# Traffic on the tables that a commit changes, across the commit
TESTS += top_commit_boundary
top_commit_boundary_TB := tb_ldw_top
top_commit_boundary_ARGS := +seed=1 +test=commit_boundary
TESTS += top_random_commit_traffic_seed1 top_random_commit_traffic_seed2 \
  top_random_commit_traffic_seed3
$(foreach s,1 2 3,$(eval top_random_commit_traffic_seed$(s)_TB := tb_ldw_top))
$(foreach s,1 2 3,$(eval top_random_commit_traffic_seed$(s)_ARGS := +seed=$(s) +test=random_commit_traffic))

# Directed cases reduced from random failures
TESTS += top_requeue_same_totals
top_requeue_same_totals_TB := tb_ldw_top
top_requeue_same_totals_ARGS := +seed=1 +test=requeue_same_totals
TESTS += top_reanchor_covered
top_reanchor_covered_TB := tb_ldw_top
top_reanchor_covered_ARGS := +seed=1 +test=reanchor_covered
TESTS += top_reanchor_behind_ingress
top_reanchor_behind_ingress_TB := tb_ldw_top
top_reanchor_behind_ingress_ARGS := +seed=1 +test=reanchor_behind_ingress

# Long run, outside CI: make test-top_random_all_long LONG=1
ifdef LONG
TESTS += top_random_all_long
top_random_all_long_TB := tb_ldw_top
top_random_all_long_ARGS := +seed=4 +test=random_all +messages=40000 +max_cycles=20000000
endif

# Scoreboard self-check on hand-made delta streams
TESTS += top_delta_readings
top_delta_readings_TB := tb_ldw_top
top_delta_readings_ARGS := +seed=1 +test=delta_readings

# Level deletes that fault, recovered by a mass cancel of the instrument
CONTAINMENT_TESTS := delete_fault_cancel delete_fault_sweep
TESTS += $(CONTAINMENT_TESTS:%=top_%)
$(foreach t,$(CONTAINMENT_TESTS),$(eval top_$(t)_TB := tb_ldw_top))
$(foreach t,$(CONTAINMENT_TESTS),$(eval top_$(t)_ARGS := +seed=1 +test=$(t)))

# Registers, epochs, configuration and the ports at their limits
PROBE_CFG_TESTS := counter_clear register_map write_strobes error_log sequence_limits \
  framing_positions unknown_instrument field_limits commit_stalled long_backpressure \
  reset_values halted_closed axil_handshakes epoch_wrap reanchor_busy unused_fields \
  counters_at_output reanchor_unknown reset_busy commit_filters_full
TESTS += $(PROBE_CFG_TESTS:%=top_%)
$(foreach t,$(PROBE_CFG_TESTS),$(eval top_$(t)_TB := tb_ldw_top))
$(foreach t,$(PROBE_CFG_TESTS),$(eval top_$(t)_ARGS := +seed=1 +test=$(t)))

# Matching rules: STP through interleaved orders, equal quantities, modify
# priority, IOC and FOK edges, band edges and order-ID reuse
FLOW_TESTS := flow_stp_newest_both flow_stp_oldest flow_stp_decrement flow_skip_crossed \
  flow_equal_quantity flow_modify_priority flow_modify_cross flow_ioc_fok flow_price_limits \
  flow_id_reuse flow_halted flow_scope_mix flow_long_message flow_hole_priority flow_band_wrap
TESTS += $(FLOW_TESTS:%=top_%)
$(foreach t,$(FLOW_TESTS),$(eval top_$(t)_TB := tb_ldw_top))
$(foreach t,$(FLOW_TESTS),$(eval top_$(t)_ARGS := +seed=1 +test=$(t)))

# Mass cancel and compaction while the bucket store is busy
PURGE_LOAD_TESTS := purge_load_scopes purge_load_back_to_back purge_load_merge purge_load_commit \
  purge_load_random
TESTS += $(PURGE_LOAD_TESTS:%=top_%)
$(foreach t,$(PURGE_LOAD_TESTS),$(eval top_$(t)_TB := tb_ldw_top))
$(foreach t,$(PURGE_LOAD_TESTS),$(eval top_$(t)_ARGS := +seed=1 +test=$(t)))

# Order-ID deletes from sweeps and mass cancels, with IDs used again at once
DELETE_LOAD_TESTS := delete_load_sweeps delete_load_reuse delete_load_filled_ids delete_load_reset \
  delete_load_random
TESTS += $(DELETE_LOAD_TESTS:%=top_%)
$(foreach t,$(DELETE_LOAD_TESTS),$(eval top_$(t)_TB := tb_ldw_top))
$(foreach t,$(DELETE_LOAD_TESTS),$(eval top_$(t)_ARGS := +seed=1 +test=$(t)))

# Levels emptied and filled again while other instruments walk and purge
TESTS += top_free_order_steady top_free_order_held top_free_order_random
top_free_order_steady_TB := tb_ldw_top
top_free_order_steady_ARGS := +seed=1 +test=free_order_steady
top_free_order_held_TB := tb_ldw_top
top_free_order_held_ARGS := +seed=2 +test=free_order_held
top_free_order_random_TB := tb_ldw_top
top_free_order_random_ARGS := +seed=3 +test=free_order_random

# Re-anchor order against messages held in the ingress
REANCHOR_ORDER_TESTS := reanchor_order_offsets reanchor_order_rejects reanchor_order_reset
TESTS += $(REANCHOR_ORDER_TESTS:%=top_%)
$(foreach t,$(REANCHOR_ORDER_TESTS),$(eval top_$(t)_TB := tb_ldw_top))
$(foreach t,$(REANCHOR_ORDER_TESTS),$(eval top_$(t)_ARGS := +seed=1 +test=$(t)))

# Bit flips in the dispatch payload store while messages wait for their
# instrument
PAYLOAD_TESTS := payload_add payload_cancel payload_corrected payload_reanchor
TESTS += $(PAYLOAD_TESTS:%=top_%)
$(foreach t,$(PAYLOAD_TESTS),$(eval top_$(t)_TB := tb_ldw_top))
$(foreach t,$(PAYLOAD_TESTS),$(eval top_$(t)_ARGS := +seed=1 +test=$(t)))

# Level creates while two walks and a mass-cancel purge keep the level server busy
TESTS += top_level_age
top_level_age_TB := tb_ldw_top
top_level_age_ARGS := +seed=1 +test=level_age

# Commits written around a re-anchor GO, with messages held in the ingress
COMMIT_ORDER_TESTS := commit_order_open commit_order_close commit_order_before commit_order_waiting
TESTS += $(COMMIT_ORDER_TESTS:%=top_%)
$(foreach t,$(COMMIT_ORDER_TESTS),$(eval top_$(t)_TB := tb_ldw_top))
$(foreach t,$(COMMIT_ORDER_TESTS),$(eval top_$(t)_ARGS := +seed=1 +test=$(t)))

# Shared-word faults and the recovery mass cancel
SHARED_TESTS := shared_hash_two shared_oid_row shared_delete_queue recover_wait recover_clear \
  recover_cycles
TESTS += $(SHARED_TESTS:%=top_%)
$(foreach t,$(SHARED_TESTS),$(eval top_$(t)_TB := tb_ldw_top))
$(foreach t,$(SHARED_TESTS),$(eval top_$(t)_ARGS := +seed=1 +test=$(t)))

# Levels held after an ordinary mass cancel cut their chain
HELD_TESTS := held_emptied held_orders held_compaction held_clear
TESTS += $(HELD_TESTS:%=top_%)
$(foreach t,$(HELD_TESTS),$(eval top_$(t)_TB := tb_ldw_top))
$(foreach t,$(HELD_TESTS),$(eval top_$(t)_ARGS := +seed=1 +test=$(t)))

# Covered orders met with the level pool full, and a commit behind GO under load
COVERED_CROSS_TESTS := cross_covered_full requeue_covered_full commit_after_go_load
TESTS += $(COVERED_CROSS_TESTS:%=top_%)
$(foreach t,$(COVERED_CROSS_TESTS),$(eval top_$(t)_TB := tb_ldw_top))
$(foreach t,$(COVERED_CROSS_TESTS),$(eval top_$(t)_ARGS := +seed=1 +test=$(t)))

# MASS_DONE against the MASS_CANCEL records of its generation, with the report
# stream held while filters close and open
MASS_DONE_TESTS := mass_done_order mass_done_random mass_done_late
TESTS += $(MASS_DONE_TESTS:%=top_%)
$(foreach t,$(MASS_DONE_TESTS),$(eval top_$(t)_TB := tb_ldw_top))
$(foreach t,$(MASS_DONE_TESTS),$(eval top_$(t)_ARGS := +seed=1 +test=$(t)))

# Crossing adds with no filter, a participant filter or another instrument's
# filter open, and back to back with the participant filter open
CROSS_RATE_TESTS := cross_rate_no_filter cross_rate_participant cross_rate_instrument \
  cross_rate_sustained
TESTS += $(CROSS_RATE_TESTS:%=top_%)
$(foreach t,$(CROSS_RATE_TESTS),$(eval top_$(t)_TB := tb_ldw_top))
$(foreach t,$(CROSS_RATE_TESTS),$(eval top_$(t)_ARGS := +seed=1 +test=$(t)))

# A fifth mass cancel that holds the ingress for longer than the usual wait
# for a first record
TESTS += top_fifth_mass_cancel
top_fifth_mass_cancel_TB := tb_ldw_top
top_fifth_mass_cancel_ARGS := +seed=1 +test=fifth_mass_cancel

# Four generations open at once, with records of messages that met their
# covered orders held in the block behind a stalled report stream
TESTS += top_mass_done_hold
top_mass_done_hold_TB := tb_ldw_top
top_mass_done_hold_ARGS := +seed=1 +test=mass_done_hold

# Recovery sweeps over both ends of the instrument range, hash sets shared by
# several instruments, and a recovery under traffic and single-bit errors
SWEEP_TESTS := sweep_span_lost sweep_span_owner sweep_shared_sets sweep_shared_sets_full \
  sweep_under_load sweep_under_load_ecc sweep_under_load_moves
TESTS += $(SWEEP_TESTS:%=top_%)
$(foreach t,$(SWEEP_TESTS),$(eval top_$(t)_TB := tb_ldw_top))
$(foreach t,$(SWEEP_TESTS),$(eval top_$(t)_ARGS := +seed=1 +test=$(t)))

# The same sweeps at the sizes of make pnr, at -O0 because only a few short
# tests run on it
include syn/sizes.mk
PNR_SIZE_FLAGS := $(shell echo $(LDW_PNR_SIZES) | awk '{ for (i = 1; i < NF; i += 2) printf "-G%s=%s ", $$i, $$(i + 1) }')
TBS += tb_ldw_top_pnr
tb_ldw_top_pnr_TOP := tb_top
tb_ldw_top_pnr_FILES := $(LDW_TOP_FILES)
tb_ldw_top_pnr_FLAGS := -Wno-lint -Wno-style -MAKEFLAGS 'OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0' \
  $(PNR_SIZE_FLAGS)
$(BUILD)/tb_ldw_top_pnr/tb_ldw_top_pnr: $(LDW_TOP_DEPS)

SWEEP_PNR_TESTS := sweep_span_lost sweep_span_owner sweep_shared_sets sweep_shared_sets_full
TESTS += $(SWEEP_PNR_TESTS:%=top_%_pnr)
$(foreach t,$(SWEEP_PNR_TESTS),$(eval top_$(t)_pnr_TB := tb_ldw_top_pnr))
$(foreach t,$(SWEEP_PNR_TESTS),$(eval top_$(t)_pnr_ARGS := +seed=1 +test=$(t)))

# Counters read cycle by cycle around their lag
TESTS += top_counter_lag
top_counter_lag_TB := tb_ldw_top
top_counter_lag_ARGS := +seed=1 +test=counter_lag

# The recovery and sweep tests against the model alone, which checks their
# helpers without a design in well under a second each
LOOPBACK_TESTS := $(RECOVERY_TESTS) $(SWEEP_TESTS)
TESTS += $(LOOPBACK_TESTS:%=top_%_loopback)
$(foreach t,$(LOOPBACK_TESTS),$(eval top_$(t)_loopback_TB := tb_ldw_top))
$(foreach t,$(LOOPBACK_TESTS),$(eval top_$(t)_loopback_ARGS := +seed=1 +test=$(t) +loopback))

# A level hash set filled in both banks, at the test sizes and at those of
# make pnr
TESTS += top_hash_set_full top_hash_set_full_pnr
top_hash_set_full_TB := tb_ldw_top
top_hash_set_full_ARGS := +seed=1 +test=hash_set_full
top_hash_set_full_pnr_TB := tb_ldw_top_pnr
top_hash_set_full_pnr_ARGS := +seed=1 +test=hash_set_full
