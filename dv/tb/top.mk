# Top-level tests of sw_prml_top

TOP_TB_DIR := $(BUILD)/top_tb
TOP_CASES := $(BUILD)/top
TOP_TB_SOURCES := dv/tb/sw_tb_if.sv dv/tb/sw_tb_pkg.sv dv/tb/tb_sw_prml_top.sv \
  dv/tb/sw_tb_dpi.c dv/tb/sw_tb_regtests.c
TOP_TB_FLAGS := -CFLAGS -I$(CURDIR)/sw/include -CFLAGS -I$(CURDIR)/dv/tb
TOP_GEN := PYTHONPATH=dv/model $(PYTHON) dv/model/gen_case.py
TOP_MEASURE := PYTHONPATH=dv/model $(PYTHON) dv/model/measure.py
TOP_RUN := dv/tb/run_top.sh $(TOP_TB_DIR)

.PHONY: top-tb targets

# One build serves every top-level test; it is redone only when a source changes
TOP_TB_BIN := $(TOP_TB_DIR)/obj/Vtb_sw_prml_top
TOP_TB_DEPS := $(TOP_LIST) $(shell grep -v '^+' $(TOP_LIST) 2>/dev/null) $(TOP_TB_SOURCES) \
  $(wildcard rtl/include/*.svh) $(wildcard dv/tb/*.h) sw/include/sw_prml_regs.h

$(TOP_TB_BIN): $(TOP_TB_DEPS)
	VSIM_FLAGS="$(TOP_TB_FLAGS)" dv/scripts/vsim.sh $(TOP_TB_DIR) tb_sw_prml_top $(TOP_LIST) \
	  $(TOP_TB_SOURCES) -- +build_only +name=top_build

top-tb: $(TOP_TB_BIN)

# Register tests through the C header
define top_register_test
UNIT_TESTS += top_$(1)
.PHONY: test-top_$(1)
test-top_$(1): top-tb
	$$(TOP_RUN) top_$(1) +regtest=$(1)
endef

$(foreach test,reg_reset reg_first_access reg_errors reg_switch_rules reg_irq_w1c, \
  $(eval $(call top_register_test,$(test))))

# Generated stream: name, row, scenario, seed, bits, testbench plusargs
define top_stream_test
UNIT_TESTS += $(1)
.PHONY: test-$(1)
test-$(1): top-tb
	$$(TOP_GEN) --scenario $(3) --row $(2) --seed $(4) --bits $(5) --out $$(TOP_CASES)/$(1)
	$$(TOP_RUN) $(1) +case=$$(TOP_CASES)/$(1) $(6)
endef

# Bit-exact streams, d = 2 and d = 1, every decimation
$(eval $(call top_stream_test,top_cd8_clean,CD8,clean,1,12000,+seed=1))
$(eval $(call top_stream_test,top_cd24_noisy,CD24,noisy,2,12000,+seed=2))
$(eval $(call top_stream_test,top_dvd1_noisy,DVD1,noisy,3,12000,+seed=3))
$(eval $(call top_stream_test,top_dvd4_clean,DVD4,clean,4,20000,+seed=4))
$(eval $(call top_stream_test,top_dvd8_noisy,DVD8,noisy,5,20000,+seed=5))
$(eval $(call top_stream_test,top_bd1_clean,BD1,clean,6,20000,+seed=6))
$(eval $(call top_stream_test,top_bd2_noisy,BD2,noisy,7,20000,+seed=7))
$(eval $(call top_stream_test,top_bd4_clean,BD4,clean,8,20000,+seed=8))
$(eval $(call top_stream_test,top_arc_noisy,ARC,noisy,9,20000,+seed=9))

# Input and output corner cases
$(eval $(call top_stream_test,top_pinned,BD4,pinned,10,12000,+seed=10))
$(eval $(call top_stream_test,top_bubbles,DVD8,gaps,11,12000,+seed=11))
$(eval $(call top_stream_test,top_backpressure,ARC,clean,12,20000,+seed=12 +ready_pct=30))
$(eval $(call top_stream_test,top_overflow,ARC,overflow,13,12000,+seed=13))

# Resets and mode switches under traffic
$(eval $(call top_stream_test,top_soft_reset,BD4,soft_reset,14,20000,+seed=14))
$(eval $(call top_stream_test,top_switch_frame,DVD4,switch_frame,15,30000,+seed=15))
$(eval $(call top_stream_test,top_switch_target,BD2,switch_target,16,30000,+seed=16))
$(eval $(call top_stream_test,top_switch_command,BD4,switch_command,17,20000,+seed=17))
$(eval $(call top_stream_test,top_switch_soft_reset,DVD4,switch_soft_reset,18,30000,+seed=18))

# Damaged recordings a few frames after TRACK: a broken sync and one-bit slips on the disc
define top_damage_test
UNIT_TESTS += top_$(1)
.PHONY: test-top_$(1)
test-top_$(1): top-tb
	$$(TOP_GEN) --scenario $(1) --row $(2) --seed $(3) --bits 20000 --out $$(TOP_CASES)/top_$(1)
	PYTHONPATH=dv/model $$(PYTHON) -m sw_model.damage $$(TOP_CASES)/top_$(1)
	$$(TOP_RUN) top_$(1) +case=$$(TOP_CASES)/top_$(1) +seed=$(3)
	$$(TOP_MEASURE) $$(TOP_CASES)/top_$(1)
endef

$(eval $(call top_damage_test,sync_miss,DVD8,25))
$(eval $(call top_damage_test,slip_early,BD4,26))
$(eval $(call top_damage_test,slip_late,BD4,27))

# CD data with an 11T run next to half the syncs; the sync then also matches 11 bits off
UNIT_TESTS += top_sync_run_CD8
.PHONY: test-top_sync_run_CD8
test-top_sync_run_CD8: top-tb
	$(TOP_GEN) --scenario sync_run --row CD8 --seed 30 --bits 30000 --out $(TOP_CASES)/top_sync_run_CD8
	$(TOP_RUN) top_sync_run_CD8 +case=$(TOP_CASES)/top_sync_run_CD8 +seed=30
	$(TOP_MEASURE) $(TOP_CASES)/top_sync_run_CD8

# Committed directed cases, expected beats from the model at test time
define top_committed_test
UNIT_TESTS += top_$(1)
.PHONY: test-top_$(1)
test-top_$(1): top-tb
	rm -rf $$(TOP_CASES)/top_$(1)
	mkdir -p $$(TOP_CASES)
	cp -r dv/tests/cases/top/$(1) $$(TOP_CASES)/top_$(1)
	PYTHONPATH=dv/model $$(PYTHON) -c "from sw_model import top; top.run_case('$$(TOP_CASES)/top_$(1)')"
	$$(TOP_RUN) top_$(1) +case=$$(TOP_CASES)/top_$(1) $(2)
endef

$(eval $(call top_committed_test,full_scale,+seed=24 +ready_pct=50))

# rst_ni in mid-stream, then a fresh case on another format
UNIT_TESTS += top_reset_traffic
.PHONY: test-top_reset_traffic
test-top_reset_traffic: top-tb
	$(TOP_GEN) --scenario clean --row BD4 --seed 19 --bits 12000 --out $(TOP_CASES)/top_reset_traffic_a
	$(TOP_GEN) --scenario clean --row DVD8 --seed 20 --bits 12000 --out $(TOP_CASES)/top_reset_traffic_b
	$(TOP_RUN) top_reset_traffic +case=$(TOP_CASES)/top_reset_traffic_a \
	  +case2=$(TOP_CASES)/top_reset_traffic_b +reset_at=2500 +seed=19

# Random configurations on fixed seeds
$(foreach seed,21 22 23, \
  $(eval $(call top_stream_test,top_random_$(seed),random,random,$(seed),12000,+seed=$(seed))))

# NCO cases: a kick that puts the next instant behind a word's advance, and frame-boundary
# switches checked against the transmitted stream for lost or duplicated bits
TOP_CHECK := PYTHONPATH=dv/model $(PYTHON) dv/model/check_case.py

define top_nco_test
UNIT_TESTS += $(1)
.PHONY: test-$(1)
test-$(1): top-tb
	$$(TOP_GEN) --scenario $(3) --row $(2) --seed $(4) --bits $(5) --out $$(TOP_CASES)/$(1)
	$$(TOP_RUN) $(1) +case=$$(TOP_CASES)/$(1) +seed=$(4) +max_clocks=4000000
	$$(TOP_CHECK) $$(TOP_CASES)/$(1)
endef

$(eval $(call top_nco_test,top_kick_behind_ARC,ARC,kick,31,20000))
$(eval $(call top_nco_test,top_kick_behind_CD1,CD1,kick,32,12000))
$(eval $(call top_nco_test,top_switch_ratio,CD2,switch_ratio,36,30000))

# CD data one transition from the sync; with a tolerance of 1 these seeds framed on it
$(eval $(call top_nco_test,top_cd_sync_alias_37,CD2,switch_ratio,37,30000))
$(eval $(call top_nco_test,top_cd_sync_alias_33,CD2,switch_ratio,33,30000))
$(eval $(call top_nco_test,top_switch_round_trip,ARC,switch_round_trip,34,20000))
$(eval $(call top_nco_test,top_switch_late_arm,DVD4,switch_late_arm,35,30000))
$(eval $(call top_nco_test,top_switch_reset_after,DVD1,switch_reset_after,39,30000))
$(eval $(call top_nco_test,top_switch_reset_before,DVD1,switch_reset_before,40,30000))

# Lock and slip targets, reduced rows in CI and every row under make targets
define top_lock_test
$(1) += top_$(3)_$(2)_$(4)
.PHONY: test-top_$(3)_$(2)_$(4)
test-top_$(3)_$(2)_$(4): top-tb
	$$(TOP_GEN) --scenario $(3) --row $(2) --seed 30 --bits $(5) --out $$(TOP_CASES)/top_$(3)_$(2)_$(4)
	$$(TOP_RUN) top_$(3)_$(2)_$(4) +case=$$(TOP_CASES)/top_$(3)_$(2)_$(4) +seed=30 +max_clocks=400000000
	$$(TOP_MEASURE) $$(TOP_CASES)/top_$(3)_$(2)_$(4)
endef

LOCK_ROWS := CD1 CD8 CD24 DVD1 DVD4 DVD8 BD1 BD2 BD4 ARC
TARGET_TESTS :=
$(eval $(call top_lock_test,UNIT_TESTS,CD8,lock,ci,60000))
$(eval $(call top_lock_test,UNIT_TESTS,DVD8,lock_slow,ci,60000))
$(eval $(call top_lock_test,UNIT_TESTS,BD1,lock_slow,ci,60000))
$(eval $(call top_lock_test,UNIT_TESTS,ARC,lock,ci,60000))
$(foreach row,$(LOCK_ROWS), \
  $(eval $(call top_lock_test,TARGET_TESTS,$(row),lock,full,1000000)) \
  $(eval $(call top_lock_test,TARGET_TESTS,$(row),lock_slow,full,1000000)))

targets: $(addprefix test-,$(TARGET_TESTS)) targets-accuracy

# Accuracy target and asymmetry sweeps on the model, no RTL run
ACCURACY := PYTHONPATH=dv/model $(PYTHON) dv/model/accuracy.py
ACCURACY_DIR := $(BUILD)/accuracy
ACCURACY_ROWS := DVD8 BD4

.PHONY: targets-accuracy accuracy-curve $(addprefix accuracy-sweep-,$(ACCURACY_ROWS))
targets-accuracy: accuracy-curve $(addprefix accuracy-sweep-,$(ACCURACY_ROWS))

accuracy-curve:
	$(ACCURACY) curve --row DVD8 --snr 9.5 10 10.5 11 11.5 --bits 200000 --max-bits 2000000 \
	  --json $(ACCURACY_DIR)/curve_DVD8.json

$(addprefix accuracy-sweep-,$(ACCURACY_ROWS)): accuracy-sweep-%:
	$(ACCURACY) sweep --row $* --snr 11 --bits 200000 --json $(ACCURACY_DIR)/sweep_$*.json

# The lock rows on the model alone and on more seeds, with no RTL run
LOCK_SEEDS ?= 30 31
LOCK_BITS ?= 1000000
MODEL_TARGETS :=

define model_lock_test
MODEL_TARGETS += model-$(2)_$(1)_$(3)
.PHONY: model-$(2)_$(1)_$(3)
model-$(2)_$(1)_$(3):
	$$(TOP_GEN) --scenario $(2) --row $(1) --seed $(3) --bits $$(LOCK_BITS) \
	  --out $$(BUILD)/model_targets/$(2)_$(1)_$(3)
	$$(TOP_MEASURE) $$(BUILD)/model_targets/$(2)_$(1)_$(3)
endef

$(foreach row,$(LOCK_ROWS),$(foreach seed,$(LOCK_SEEDS), \
  $(eval $(call model_lock_test,$(row),lock,$(seed))) \
  $(eval $(call model_lock_test,$(row),lock_slow,$(seed)))))

.PHONY: targets-model
targets-model: $(MODEL_TARGETS)

# Adaptive loops at their limits and ADC codes pinned, beats only
$(eval $(call top_stream_test,top_adapt_limits,BD4,adapt_limits,48,12000,+seed=48))
$(eval $(call top_stream_test,top_vit_pinned,BD4,vit_pinned,51,12000,+seed=51))

# Streams measured against the transmitted bits after the beat check
define top_measured_test
UNIT_TESTS += $(1)
.PHONY: test-$(1)
test-$(1): top-tb
	$$(TOP_GEN) --scenario $(3) --row $(2) --seed $(4) --bits $(5) --out $$(TOP_CASES)/$(1)
	$$(TOP_RUN) $(1) +case=$$(TOP_CASES)/$(1) +seed=$(4) +max_clocks=4000000 $(6)
	$$(TOP_MEASURE) $$(TOP_CASES)/$(1)
endef

# Viterbi detector selected, measured against the transmitted bits
$(eval $(call top_measured_test,top_vit_bd2_clean,BD2,vit_clean,41,20000,+ready_pct=40))
$(eval $(call top_measured_test,top_vit_bd2_noisy,BD2,vit_noisy,42,20000,+ready_pct=40))
$(eval $(call top_measured_test,top_vit_dvd4_clean,DVD4,vit_clean,43,20000,+ready_pct=40))
$(eval $(call top_measured_test,top_vit_dvd4_noisy,DVD4,vit_noisy,44,20000,+ready_pct=40))
$(eval $(call top_measured_test,top_vit_switch_target,BD2,vit_switch_target,45,30000,))
$(eval $(call top_nco_test,top_vit_switch_round_trip,ARC,vit_switch_round_trip,46,20000))
$(eval $(call top_measured_test,top_vit_lock_ARC,ARC,vit_lock,47,60000,))
$(eval $(call top_measured_test,top_adapt_freeze,BD2,adapt_freeze,49,20000,+ready_pct=60))
$(eval $(call top_measured_test,top_vit_soft_reset,BD4,vit_soft_reset,50,20000,))

# Dropouts and bright defects against the defect-recovery target
$(eval $(call top_measured_test,top_dropout_BD2,BD2,dropout,52,20000,))
$(eval $(call top_measured_test,top_dropout_DVD8,DVD8,dropout,53,20000,))
$(eval $(call top_measured_test,top_bright_BD4,BD4,bright,54,20000,))
$(eval $(call top_measured_test,top_defect_sync_DVD8,DVD8,defect_sync,55,20000,))
$(eval $(call top_measured_test,top_defect_long_BD2,BD2,defect_long,56,20000,))
