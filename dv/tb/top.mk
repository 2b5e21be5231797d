# Top-level tests of sw_prml_top

TOP_TB_DIR := $(BUILD)/top_tb
TOP_CASES := $(BUILD)/top
TOP_TB_SOURCES := dv/tb/sw_tb_if.sv dv/tb/sw_tb_pkg.sv dv/tb/tb_sw_prml_top.sv \
  dv/tb/sw_hold_exit_check.sv dv/tb/sw_tb_dpi.c dv/tb/sw_tb_regtests.c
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

# MODE_STATUS read every 64 clocks across a frame-boundary switch, IN_FLIGHT held to the end
UNIT_TESTS += top_reg_in_flight
.PHONY: test-top_reg_in_flight
test-top_reg_in_flight: top-tb
	$(TOP_GEN) --scenario switch_frame --row DVD8 --seed 15 --bits 12000 --out $(TOP_CASES)/top_reg_in_flight
	PYTHONPATH=dv/model $(PYTHON) dv/model/switch_reads.py $(TOP_CASES)/top_reg_in_flight
	$(TOP_RUN) top_reg_in_flight +case=$(TOP_CASES)/top_reg_in_flight +reads +seed=15

# Every stream test ends with a read-back of the monitor, the counters and IRQ_STATUS
# against the model (+reads), whatever detector or monitor setting the case uses.

# Generated stream: name, row, scenario, seed, bits, testbench plusargs
define top_stream_test
UNIT_TESTS += $(1)
.PHONY: test-$(1)
test-$(1): top-tb
	$$(TOP_GEN) --scenario $(3) --row $(2) --seed $(4) --bits $(5) --out $$(TOP_CASES)/$(1)
	$$(TOP_RUN) $(1) +case=$$(TOP_CASES)/$(1) +reads $(6)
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
	$$(TOP_RUN) top_$(1) +case=$$(TOP_CASES)/top_$(1) +reads +seed=$(3)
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
	$(TOP_RUN) top_sync_run_CD8 +case=$(TOP_CASES)/top_sync_run_CD8 +reads +seed=30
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
	$$(TOP_RUN) top_$(1) +case=$$(TOP_CASES)/top_$(1) +reads $(2)
endef

$(eval $(call top_committed_test,full_scale,+seed=24 +ready_pct=50))

# rst_ni in mid-stream, then a fresh case on another format
UNIT_TESTS += top_reset_traffic
.PHONY: test-top_reset_traffic
test-top_reset_traffic: top-tb
	$(TOP_GEN) --scenario clean --row BD4 --seed 19 --bits 12000 --out $(TOP_CASES)/top_reset_traffic_a
	$(TOP_GEN) --scenario clean --row DVD8 --seed 20 --bits 12000 --out $(TOP_CASES)/top_reset_traffic_b
	$(TOP_RUN) top_reset_traffic +case=$(TOP_CASES)/top_reset_traffic_a +reads \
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
	$$(TOP_RUN) $(1) +case=$$(TOP_CASES)/$(1) +reads +seed=$(4) +max_clocks=4000000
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
	$$(TOP_RUN) top_$(3)_$(2)_$(4) +case=$$(TOP_CASES)/top_$(3)_$(2)_$(4) +reads +seed=30 +max_clocks=400000000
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

.PHONY: targets-accuracy accuracy-curve accuracy-curve-BD4 accuracy-curve-ARC \
  $(addprefix accuracy-sweep-,$(ACCURACY_ROWS))
targets-accuracy: accuracy-curve accuracy-curve-BD4 accuracy-curve-ARC \
  $(addprefix accuracy-sweep-,$(ACCURACY_ROWS))

accuracy-curve:
	$(ACCURACY) curve --row DVD8 --snr 9.5 10 10.5 11 11.5 --bits 200000 --max-bits 2000000 \
	  --json $(ACCURACY_DIR)/curve_DVD8.json

# Operating points of PR(a,b,a)
accuracy-curve-BD4:
	$(ACCURACY) curve --row BD4 --snr 9.5 10 10.5 --bits 200000 --max-bits 2000000 \
	  --json $(ACCURACY_DIR)/curve_BD4.json

accuracy-curve-ARC:
	$(ACCURACY) curve --row ARC --snr 11 11.5 12 --bits 200000 --max-bits 2000000 \
	  --json $(ACCURACY_DIR)/curve_ARC.json

$(addprefix accuracy-sweep-,$(ACCURACY_ROWS)): accuracy-sweep-%:
	$(ACCURACY) sweep --row $* --snr 11 --bits 200000 --json $(ACCURACY_DIR)/sweep_$*.json

# Lock time of every row and sign over ten seeds, and the silent-failure sweep, on the model.
# SWEEP_SIZE is the number of seeds per sweep point and SWEEP_GRID full or reduced.
SWEEP_DIR := $(BUILD)/sweep
SWEEP_SIZE ?= 1
SWEEP_GRID ?= full
LOCK_SWEEP_SEEDS ?= 30 31 32 33 34 35 36 37 38 39

.PHONY: targets-lock-seeds targets-lock-seeds-no-reinit targets-lock-seeds-archive targets-sweep
targets: targets-lock-seeds targets-lock-seeds-no-reinit targets-lock-seeds-archive targets-sweep

targets-lock-seeds:
	mkdir -p $(SWEEP_DIR)
	PYTHONPATH=dv/model $(PYTHON) dv/model/lock_seeds.py --seeds $(LOCK_SWEEP_SEEDS) \
	  --json $(SWEEP_DIR)/lock_seeds.json

# The same streams without the lock-quality check's re-inits, which the lock table keeps apart
targets-lock-seeds-no-reinit:
	mkdir -p $(SWEEP_DIR)
	PYTHONPATH=dv/model $(PYTHON) dv/model/lock_seeds.py --seeds $(LOCK_SWEEP_SEEDS) --no-reinit \
	  --json $(SWEEP_DIR)/lock_seeds_no_reinit.json

# The archive row from both signs over 200 seeds, at the lock streams' 26 dB and with white
# ADC noise of 0.5 code and long runs at about +/-272 units, where the acquisition gains
# matter most
ARCHIVE_LOCK_SEEDS ?= $(shell seq 0 199)
targets-lock-seeds-archive:
	mkdir -p $(SWEEP_DIR)
	PYTHONPATH=dv/model $(PYTHON) dv/model/lock_seeds.py --rows ARC --seeds $(ARCHIVE_LOCK_SEEDS) \
	  --bits 8000 --jobs 2 --json $(SWEEP_DIR)/lock_seeds_archive_26db.json
	PYTHONPATH=dv/model $(PYTHON) dv/model/lock_seeds.py --rows ARC --seeds $(ARCHIVE_LOCK_SEEDS) \
	  --bits 8000 --adc-noise 0.5 --amplitude 0.53125 --jobs 2 \
	  --json $(SWEEP_DIR)/lock_seeds_archive.json

targets-sweep:
	mkdir -p $(SWEEP_DIR)
	PYTHONPATH=dv/model $(PYTHON) dv/model/silent_sweep.py --size $(SWEEP_SIZE) --grid $(SWEEP_GRID) \
	  --json $(SWEEP_DIR)/silent_sweep.json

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

# Noise against a loop or detector fault at an unflagged wrong bit of a million-bit stream
NOISE_CHECK := PYTHONPATH=dv/model $(PYTHON) dv/model/noise_check.py

define noise_check_test
.PHONY: model-noise-$(1)_$(2)_$(3)
model-noise-$(1)_$(2)_$(3):
	$$(NOISE_CHECK) --scenario $(1) --row $(2) --seed $(3) --bits $$(LOCK_BITS) --bit $(4) \
	  --json $$(BUILD)/model_targets/noise_$(1)_$(2)_$(3).json
endef

$(eval $(call noise_check_test,lock,ARC,30,513303))
$(eval $(call noise_check_test,lock,ARC,31,900243))
$(eval $(call noise_check_test,lock_slow,ARC,31,321625))

# Adaptive loops at their limits and ADC codes pinned, beats only
$(eval $(call top_stream_test,top_adapt_limits,BD4,adapt_limits,48,12000,+seed=48))
$(eval $(call top_stream_test,top_vit_pinned,BD4,vit_pinned,51,12000,+seed=51))

# Streams measured against the transmitted bits after the beat check
define top_measured_test
$(if $(7),$(7),UNIT_TESTS) += $(1)
.PHONY: test-$(1)
test-$(1): top-tb
	$$(TOP_GEN) --scenario $(3) --row $(2) --seed $(4) --bits $(5) --out $$(TOP_CASES)/$(1)
	$$(TOP_RUN) $(1) +case=$$(TOP_CASES)/$(1) +reads +seed=$(4) +max_clocks=4000000 $(6)
	$$(TOP_MEASURE) $$(TOP_CASES)/$(1)
endef

# Other data on the lock scenario: 20,000-bit streams that a sweep of seeds on the model found
# locking late at the recommended settings
$(eval $(call top_measured_test,top_lock_short_BD2_30,BD2,lock,30,20000,))
$(eval $(call top_measured_test,top_lock_short_BD4_35,BD4,lock,35,20000,))
$(eval $(call top_measured_test,top_lock_short_ARC_33,ARC,lock,33,20000,))

# ADC noise of 0.4 codes from +2 %, where a lock window that only just passed let the loop
# into a TRACK that it lost at the first loss window
$(eval $(call top_measured_test,top_lock_noise_ARC_97,ARC,lock_noise,97,4000,))

# The same noise on a seed whose lock windows failed back to FREQ_ACQ, and whose TRACK was
# lost again about 320 bits later, while the acquisition loop rang at KI_ACQ 5
$(eval $(call top_measured_test,top_lock_noise_ARC_154,ARC,lock_noise,154,8000,))
# A seed on which stage 1 at FD1_SHIFT 16 hands over one step (0.4 %) fast twice, beyond the
# acquisition pull-in
$(eval $(call top_measured_test,top_lock_noise_ARC_263,ARC,lock_noise,263,8000,))

# Relock after four broken syncs in a row, and lock with marks 0.3 bit short (0.2 on ARC)
$(eval $(call top_measured_test,top_syncs_missed_BD2,BD2,syncs_missed,3,22000,))
$(eval $(call top_measured_test,top_marks_short_BD2,BD2,marks_short,3,8000,))
$(eval $(call top_measured_test,top_marks_short_ARC,ARC,marks_short,3,12000,))
$(eval $(call top_measured_test,top_marks_short_ARC_4,ARC,marks_short,4,12000,))

# Streams of make targets-lock-seeds under make targets: the slowest seed of every row and
# sign, and nine more
$(eval $(call top_measured_test,top_lock_short_CD1_37,CD1,lock,37,20000,,LOCK_WORST_TESTS))
$(eval $(call top_measured_test,top_lock_slow_short_CD1_32,CD1,lock_slow,32,20000,,LOCK_WORST_TESTS))
$(eval $(call top_measured_test,top_lock_short_CD8_37,CD8,lock,37,20000,,LOCK_WORST_TESTS))
$(eval $(call top_measured_test,top_lock_slow_short_CD8_35,CD8,lock_slow,35,20000,,LOCK_WORST_TESTS))
$(eval $(call top_measured_test,top_lock_short_CD24_37,CD24,lock,37,20000,,LOCK_WORST_TESTS))
$(eval $(call top_measured_test,top_lock_slow_short_CD24_38,CD24,lock_slow,38,20000,,LOCK_WORST_TESTS))
$(eval $(call top_measured_test,top_lock_short_DVD1_31,DVD1,lock,31,20000,,LOCK_WORST_TESTS))
$(eval $(call top_measured_test,top_lock_slow_short_DVD1_31,DVD1,lock_slow,31,20000,,LOCK_WORST_TESTS))
$(eval $(call top_measured_test,top_lock_short_DVD4_35,DVD4,lock,35,20000,,LOCK_WORST_TESTS))
$(eval $(call top_measured_test,top_lock_slow_short_DVD4_32,DVD4,lock_slow,32,20000,,LOCK_WORST_TESTS))
$(eval $(call top_measured_test,top_lock_short_DVD8_36,DVD8,lock,36,20000,,LOCK_WORST_TESTS))
$(eval $(call top_measured_test,top_lock_slow_short_DVD8_35,DVD8,lock_slow,35,20000,,LOCK_WORST_TESTS))
$(eval $(call top_measured_test,top_lock_short_BD1_30,BD1,lock,30,20000,,LOCK_WORST_TESTS))
$(eval $(call top_measured_test,top_lock_slow_short_BD1_35,BD1,lock_slow,35,20000,,LOCK_WORST_TESTS))
$(eval $(call top_measured_test,top_lock_slow_short_BD2_37,BD2,lock_slow,37,20000,,LOCK_WORST_TESTS))
$(eval $(call top_measured_test,top_lock_short_BD4_39,BD4,lock,39,20000,,LOCK_WORST_TESTS))
$(eval $(call top_measured_test,top_lock_slow_short_BD4_34,BD4,lock_slow,34,20000,,LOCK_WORST_TESTS))
$(eval $(call top_measured_test,top_lock_slow_short_ARC_35,ARC,lock_slow,35,20000,,LOCK_WORST_TESTS))
$(eval $(call top_measured_test,top_lock_slow_short_CD1_37,CD1,lock_slow,37,20000,,LOCK_WORST_TESTS))
$(eval $(call top_measured_test,top_lock_short_CD8_30,CD8,lock,30,20000,,LOCK_WORST_TESTS))
$(eval $(call top_measured_test,top_lock_slow_short_CD8_34,CD8,lock_slow,34,20000,,LOCK_WORST_TESTS))
$(eval $(call top_measured_test,top_lock_short_CD24_31,CD24,lock,31,20000,,LOCK_WORST_TESTS))
$(eval $(call top_measured_test,top_lock_short_DVD1_32,DVD1,lock,32,20000,,LOCK_WORST_TESTS))
$(eval $(call top_measured_test,top_lock_slow_short_DVD1_39,DVD1,lock_slow,39,20000,,LOCK_WORST_TESTS))
$(eval $(call top_measured_test,top_lock_short_DVD4_30,DVD4,lock,30,20000,,LOCK_WORST_TESTS))
$(eval $(call top_measured_test,top_lock_short_DVD8_32,DVD8,lock,32,20000,,LOCK_WORST_TESTS))
$(eval $(call top_measured_test,top_lock_slow_short_DVD8_30,DVD8,lock_slow,30,20000,,LOCK_WORST_TESTS))
$(eval $(call top_measured_test,top_lock_short_ARC_39,ARC,lock,39,20000,,LOCK_WORST_TESTS))
targets: $(addprefix test-,$(LOCK_WORST_TESTS))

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
# Short defects in a locked stream at 0.5 code of noise, which only the word test sees
$(eval $(call top_measured_test,top_defect_short_BD2,BD2,short_dropout,121,11000,))
$(eval $(call top_measured_test,top_dropout_short_BD2,BD2,short_dropouts,120,11500,))
$(eval $(call top_measured_test,top_bright_short_BD4,BD4,short_bright,120,11500,))

# Short defects with abrupt edges in locked streams from a 2 % offset: the 9-bit dropout at
# bit 12,251 from -2 % as a drive reported it, and drawn streams of dropouts (4 to 12 bits)
# and of lifts or mixed defects (4 to 30 bits), 700 to 1,500 bits apart
$(eval $(call top_measured_test,top_abrupt_dropout_9_BD4,BD4,abrupt_dropout_9,4,16000,))
$(eval $(call top_measured_test,top_abrupt_dropout_BD4_thr_n05_301,BD4,abrupt_draw_dropout_n05,301,20000,))
$(eval $(call top_measured_test,top_abrupt_lift_BD4_thr_n05_302,BD4,abrupt_draw_lift_n05,302,20000,))
$(eval $(call top_measured_test,top_abrupt_mixed_CD8_thr_n05_301,CD8,abrupt_draw_mixed_n05,301,20000,))
$(eval $(call top_measured_test,top_abrupt_dropout_ARC_thr_n05_303,ARC,abrupt_draw_dropout_n05,303,20000,))
$(eval $(call top_measured_test,top_abrupt_mixed_BD2_vit_n15_302,BD2,abrupt_draw_mixed_n15_vit,302,20000,))
$(eval $(call top_measured_test,top_abrupt_mixed_DVD4_vit_n05_303,DVD4,abrupt_draw_mixed_n05_vit,303,20000,))

# Defects beside a sync and a 500-bit dropout at the bits of a drive's report, also held to
# the resume target: a dropout ending 18 or 23 bits into a sync, two short dropouts the
# second 83 bits after a sync, and a 500-bit dropout in mid-frame at the recommended hold limit
$(eval $(call top_measured_test,top_abrupt_sync_end_ARC_vit,ARC,abrupt_sync_end_vit,1,13000,))
$(eval $(call top_measured_test,top_abrupt_after_sync_BD4_vit,BD4,abrupt_after_sync_vit,1,13000,))
$(eval $(call top_measured_test,top_abrupt_sync_end_263_BD4,BD4,abrupt_sync_end_263,2,13000,))
$(eval $(call top_measured_test,top_abrupt_hold_500_DVD8,DVD8,abrupt_hold_500,2,13000,))

# A train of twelve dropouts 100 to 500 bits apart from bit 9,501 on DVD4 from -2 %, Viterbi
# selected, the first seven as a drive reported them
$(eval $(call top_measured_test,top_abrupt_train_12_DVD4_vit,DVD4,abrupt_train_12_vit,8,15000,))
# Twenty lifts 700 to 1,500 bits apart on BD4 from +2 %, threshold detector, with the 8-bit
# one of the report over bits 23,119 to 23,126
$(eval $(call top_measured_test,top_abrupt_lift_20_BD4,BD4,abrupt_lift_20,41,36000,))

# Clean streams from the first clock after DP_RESET is released, which must count no defect
$(eval $(call top_measured_test,top_reset_clean_DVD8_thr_n06_3,DVD8,reset_clean_minus_n06,3,8000,))
$(eval $(call top_measured_test,top_reset_clean_BD4_thr_n05_3,BD4,reset_clean_plus_n05,3,8000,))
$(eval $(call top_measured_test,top_reset_clean_CD24_thr_n15_7,CD24,reset_clean_minus_n15,7,8000,))

# Short defects of a drive's report that the word test misses, one drawn stream each.
# CD24 -2 %, Viterbi, 1.5 codes: the 11-bit lift over the space run 10,816 to 10,826 lands on samples 236 to 247 (24 and 381 at the edges, S about 6), unflagged, wrong bits 10,816 and 10,827
# ARC -2 %, threshold, 0.5 code: the 4-bit dropout over 13,301 to 13,304 gives samples 106 -90 3 127 (S about 3), unflagged, wrong bits 13,302 and 13,304
# ARC +2 %, Viterbi, 1.5 codes, ramps of 8: the 4-bit dropout over 7,931 to 7,934 gives samples -28 -12 17 43 14 (S about 1), unflagged, 6 wrong bits from 7,929
$(eval $(call top_measured_test,top_short_bright_CD24_vit_B,CD24,space_lift_8to11_minus_n15_vit,6,20000,))
$(eval $(call top_measured_test,top_short_dropout_ARC_C,ARC,short_draw_dropout_minus_n05_abrupt,14,20000,))
$(eval $(call top_measured_test,top_short_dropout_ARC_vit_ramp_C,ARC,short_draw_dropout_plus_n15_ramp_vit,44,20000,))
# The same draw at seed 22: neither the word test nor the residual bursts see the 4-bit dropout over 8,852 to 8,855, and bits 8,854 and 8,855 leave wrong and unflagged
$(eval $(call top_measured_test,top_short_dropout_ARC_C_22,ARC,short_draw_dropout_minus_n05_abrupt,22,20000,))

# A command switch to a recommended entry of the same row on a clean stream, which must count no defect
# DVD4 -2 %, threshold, 0.5 code, SWITCH_NOW at bit 4,230: the word of bits 4,224 to 4,227 built from the restarted front end carries 30 22 -59 -185 (S about -5) and starts a defect
$(eval $(call top_measured_test,top_switch_clean_DVD4,DVD4,switch_clean_minus_n05,95,12000,))

# The same with a command switch to the row's own recommended entry at bit 4,351, after
# lock and framing; the bit words built from the restarted front end must start no defect
$(eval $(call top_measured_test,top_switch_now_clean_DVD4_thr_n05_14,DVD4,switch_now_clean_minus_n05,14,6000,))

# A held sync at d = 0 after a missed one, resolved in a holding word: a dropout 110 bits
# after the held sync's first bit holds the framer's words from before the resolution while
# the loop is told of the defect late, and one 40 bits after it holds the resolving word
# once each word carries the loop state that held for it
$(eval $(call top_measured_test,top_held_sync_hold_110_BD2,BD2,held_sync_hold_110,1,14000,))
$(eval $(call top_measured_test,top_held_sync_hold_40_BD2,BD2,held_sync_hold_40,1,14000,))

# The wider draws outside CI, under make targets-short: sixteen defects on every row of the
# report with either detector and noise, twenty lifts on BD4 and twenty dropouts on ARC
$(eval $(call top_measured_test,top_abrupt_dropout_9_BD4_vit,BD4,abrupt_dropout_9_vit,4,16000,,ABRUPT_TESTS))
$(eval $(call top_measured_test,top_abrupt_mixed_BD1_thr_n05_201,BD1,abrupt_draw_mixed_n05,201,30000,,ABRUPT_TESTS))
$(eval $(call top_measured_test,top_abrupt_mixed_BD1_thr_n15_202,BD1,abrupt_draw_mixed_n15,202,30000,,ABRUPT_TESTS))
$(eval $(call top_measured_test,top_abrupt_mixed_BD1_vit_n05_203,BD1,abrupt_draw_mixed_n05_vit,203,30000,,ABRUPT_TESTS))
$(eval $(call top_measured_test,top_abrupt_mixed_BD1_vit_n15_204,BD1,abrupt_draw_mixed_n15_vit,204,30000,,ABRUPT_TESTS))
$(eval $(call top_measured_test,top_abrupt_mixed_BD2_thr_n05_205,BD2,abrupt_draw_mixed_n05,205,30000,,ABRUPT_TESTS))
$(eval $(call top_measured_test,top_abrupt_mixed_BD2_thr_n15_206,BD2,abrupt_draw_mixed_n15,206,30000,,ABRUPT_TESTS))
$(eval $(call top_measured_test,top_abrupt_mixed_BD2_vit_n05_207,BD2,abrupt_draw_mixed_n05_vit,207,30000,,ABRUPT_TESTS))
$(eval $(call top_measured_test,top_abrupt_mixed_BD2_vit_n15_208,BD2,abrupt_draw_mixed_n15_vit,208,30000,,ABRUPT_TESTS))
$(eval $(call top_measured_test,top_abrupt_mixed_BD4_thr_n05_209,BD4,abrupt_draw_mixed_n05,209,30000,,ABRUPT_TESTS))
$(eval $(call top_measured_test,top_abrupt_mixed_BD4_thr_n15_210,BD4,abrupt_draw_mixed_n15,210,30000,,ABRUPT_TESTS))
$(eval $(call top_measured_test,top_abrupt_mixed_BD4_vit_n05_211,BD4,abrupt_draw_mixed_n05_vit,211,30000,,ABRUPT_TESTS))
$(eval $(call top_measured_test,top_abrupt_mixed_BD4_vit_n15_212,BD4,abrupt_draw_mixed_n15_vit,212,30000,,ABRUPT_TESTS))
$(eval $(call top_measured_test,top_abrupt_mixed_DVD4_thr_n05_213,DVD4,abrupt_draw_mixed_n05,213,30000,,ABRUPT_TESTS))
$(eval $(call top_measured_test,top_abrupt_mixed_DVD4_thr_n15_214,DVD4,abrupt_draw_mixed_n15,214,30000,,ABRUPT_TESTS))
$(eval $(call top_measured_test,top_abrupt_mixed_DVD4_vit_n05_215,DVD4,abrupt_draw_mixed_n05_vit,215,30000,,ABRUPT_TESTS))
$(eval $(call top_measured_test,top_abrupt_mixed_DVD4_vit_n15_216,DVD4,abrupt_draw_mixed_n15_vit,216,30000,,ABRUPT_TESTS))
$(eval $(call top_measured_test,top_abrupt_mixed_DVD8_thr_n05_217,DVD8,abrupt_draw_mixed_n05,217,30000,,ABRUPT_TESTS))
$(eval $(call top_measured_test,top_abrupt_mixed_DVD8_thr_n15_218,DVD8,abrupt_draw_mixed_n15,218,30000,,ABRUPT_TESTS))
$(eval $(call top_measured_test,top_abrupt_mixed_DVD8_vit_n05_219,DVD8,abrupt_draw_mixed_n05_vit,219,30000,,ABRUPT_TESTS))
$(eval $(call top_measured_test,top_abrupt_mixed_DVD8_vit_n15_220,DVD8,abrupt_draw_mixed_n15_vit,220,30000,,ABRUPT_TESTS))
$(eval $(call top_measured_test,top_abrupt_mixed_CD8_thr_n05_221,CD8,abrupt_draw_mixed_n05,221,30000,,ABRUPT_TESTS))
$(eval $(call top_measured_test,top_abrupt_mixed_CD8_thr_n15_222,CD8,abrupt_draw_mixed_n15,222,30000,,ABRUPT_TESTS))
$(eval $(call top_measured_test,top_abrupt_mixed_CD8_vit_n05_223,CD8,abrupt_draw_mixed_n05_vit,223,30000,,ABRUPT_TESTS))
$(eval $(call top_measured_test,top_abrupt_mixed_CD8_vit_n15_224,CD8,abrupt_draw_mixed_n15_vit,224,30000,,ABRUPT_TESTS))
$(eval $(call top_measured_test,top_abrupt_mixed_CD24_thr_n05_225,CD24,abrupt_draw_mixed_n05,225,30000,,ABRUPT_TESTS))
$(eval $(call top_measured_test,top_abrupt_mixed_CD24_thr_n15_226,CD24,abrupt_draw_mixed_n15,226,30000,,ABRUPT_TESTS))
$(eval $(call top_measured_test,top_abrupt_mixed_CD24_vit_n05_227,CD24,abrupt_draw_mixed_n05_vit,227,30000,,ABRUPT_TESTS))
$(eval $(call top_measured_test,top_abrupt_mixed_CD24_vit_n15_228,CD24,abrupt_draw_mixed_n15_vit,228,30000,,ABRUPT_TESTS))
$(eval $(call top_measured_test,top_abrupt_lift_BD4_thr_n05_241,BD4,abrupt_draw_lift_n05,241,36000,,ABRUPT_TESTS))
$(eval $(call top_measured_test,top_abrupt_lift_BD4_thr_n15_242,BD4,abrupt_draw_lift_n15,242,36000,,ABRUPT_TESTS))
$(eval $(call top_measured_test,top_abrupt_lift_BD4_vit_n05_243,BD4,abrupt_draw_lift_n05_vit,243,36000,,ABRUPT_TESTS))
$(eval $(call top_measured_test,top_abrupt_lift_BD4_vit_n15_244,BD4,abrupt_draw_lift_n15_vit,244,36000,,ABRUPT_TESTS))
$(eval $(call top_measured_test,top_abrupt_dropout_ARC_thr_n05_251,ARC,abrupt_draw_dropout_n05,251,36000,,ABRUPT_TESTS))
$(eval $(call top_measured_test,top_abrupt_dropout_ARC_thr_n05_252,ARC,abrupt_draw_dropout_n05,252,36000,,ABRUPT_TESTS))
$(eval $(call top_measured_test,top_abrupt_dropout_ARC_thr_n15_253,ARC,abrupt_draw_dropout_n15,253,36000,,ABRUPT_TESTS))
$(eval $(call top_measured_test,top_abrupt_dropout_ARC_thr_n15_254,ARC,abrupt_draw_dropout_n15,254,36000,,ABRUPT_TESTS))
$(eval $(call top_measured_test,top_abrupt_dropout_ARC_vit_n05_255,ARC,abrupt_draw_dropout_n05_vit,255,36000,,ABRUPT_TESTS))
$(eval $(call top_measured_test,top_abrupt_dropout_ARC_vit_n05_256,ARC,abrupt_draw_dropout_n05_vit,256,36000,,ABRUPT_TESTS))
$(eval $(call top_measured_test,top_abrupt_dropout_ARC_vit_n15_257,ARC,abrupt_draw_dropout_n15_vit,257,36000,,ABRUPT_TESTS))
$(eval $(call top_measured_test,top_abrupt_dropout_ARC_vit_n15_258,ARC,abrupt_draw_dropout_n15_vit,258,36000,,ABRUPT_TESTS))

# Trains of short defects 100 to 500 bits apart, as a scratch leaves them: one stream on
# each of seven rows with either detector
$(eval $(call top_measured_test,top_abrupt_train_BD1_thr_n05_261,BD1,abrupt_draw_train_n05,261,16000,,ABRUPT_TRAIN_TESTS))
$(eval $(call top_measured_test,top_abrupt_train_BD2_thr_n05_262,BD2,abrupt_draw_train_n05,262,16000,,ABRUPT_TRAIN_TESTS))
$(eval $(call top_measured_test,top_abrupt_train_BD4_thr_n05_263,BD4,abrupt_draw_train_n05,263,16000,,ABRUPT_TRAIN_TESTS))
$(eval $(call top_measured_test,top_abrupt_train_DVD4_thr_n05_264,DVD4,abrupt_draw_train_n05,264,16000,,ABRUPT_TRAIN_TESTS))
$(eval $(call top_measured_test,top_abrupt_train_DVD8_thr_n05_265,DVD8,abrupt_draw_train_n05,265,16000,,ABRUPT_TRAIN_TESTS))
$(eval $(call top_measured_test,top_abrupt_train_CD8_thr_n05_266,CD8,abrupt_draw_train_n05,266,16000,,ABRUPT_TRAIN_TESTS))
$(eval $(call top_measured_test,top_abrupt_train_CD24_thr_n05_267,CD24,abrupt_draw_train_n05,267,16000,,ABRUPT_TRAIN_TESTS))
$(eval $(call top_measured_test,top_abrupt_train_BD1_vit_n05_271,BD1,abrupt_draw_train_n05_vit,271,16000,,ABRUPT_TRAIN_TESTS))
$(eval $(call top_measured_test,top_abrupt_train_BD2_vit_n05_272,BD2,abrupt_draw_train_n05_vit,272,16000,,ABRUPT_TRAIN_TESTS))
$(eval $(call top_measured_test,top_abrupt_train_BD4_vit_n05_273,BD4,abrupt_draw_train_n05_vit,273,16000,,ABRUPT_TRAIN_TESTS))
$(eval $(call top_measured_test,top_abrupt_train_DVD4_vit_n05_274,DVD4,abrupt_draw_train_n05_vit,274,16000,,ABRUPT_TRAIN_TESTS))
$(eval $(call top_measured_test,top_abrupt_train_DVD8_vit_n05_275,DVD8,abrupt_draw_train_n05_vit,275,16000,,ABRUPT_TRAIN_TESTS))
$(eval $(call top_measured_test,top_abrupt_train_CD8_vit_n05_276,CD8,abrupt_draw_train_n05_vit,276,16000,,ABRUPT_TRAIN_TESTS))
$(eval $(call top_measured_test,top_abrupt_train_CD24_vit_n05_277,CD24,abrupt_draw_train_n05_vit,277,16000,,ABRUPT_TRAIN_TESTS))

.PHONY: targets-short
targets-short: top-tb
	dv/scripts/run_suite.sh $(ABRUPT_TESTS) $(ABRUPT_TRAIN_TESTS)

targets: targets-short

# Bits from each defect's end to the first unflagged bit on the model, and what erases the
# bits after the post-guard, for the short-defect streams of make test and make targets-short
# (outside CI)
RESUME_TESTS := top_defect_short_BD2 top_dropout_short_BD2 top_bright_short_BD4 \
  $(filter top_abrupt_%,$(UNIT_TESTS)) $(ABRUPT_TESTS) $(ABRUPT_TRAIN_TESTS)

.PHONY: resume-short
resume-short:
	cd dv/model && $(PYTHON) defect_sweep.py --resume $(RESUME_TESTS)

# Quality monitor programmed, error injection and switch pairs
TOP_MONITOR := PYTHONPATH=dv/model $(PYTHON) dv/model/monitor_case.py
TOP_INJECT := PYTHONPATH=dv/model $(PYTHON) dv/model/inject.py
TOP_SWITCH := PYTHONPATH=dv/model $(PYTHON) dv/model/switch_case.py

# Monitor programming on a generated stream: list, name, row, scenario, seed, bits,
# monitor options, testbench plusargs, and "measure" to measure the case's targets
define top_monitor_test
$(1) += $(2)
.PHONY: test-$(2)
test-$(2): top-tb
	$$(TOP_GEN) --scenario $(4) --row $(3) --seed $(5) --bits $(6) --out $$(TOP_CASES)/$(2) --no-expect
	$$(TOP_MONITOR) $$(TOP_CASES)/$(2) $(7)
	$$(TOP_RUN) $(2) +case=$$(TOP_CASES)/$(2) +seed=$(5) +reads $(8)
	$(if $(9),$$(TOP_MEASURE) $$(TOP_CASES)/$(2))
endef

$(eval $(call top_monitor_test,UNIT_TESTS,top_qmon_hist_clean,DVD4,clean,41,20000, \
  --qm-ctrl 0x0807 --tap 4 --pre 300 --arm 0.1 --soft 0.6,))
$(eval $(call top_monitor_test,UNIT_TESTS,top_qmon_hist_noisy,CD24,noisy,42,20000, \
  --qm-ctrl 0x0605 --clear 0.4 --jitter-edge 0 --tap 2 --pre 512 --arm 0.5 --soft 0.7, \
  +ready_pct=50))

# Jitter on a noisy d = 1 stream, restarted with a new window mid-stream and then cleared.
# The CLEAR falls between two phase errors in adjacent clocks, so the monitor must see each
# error in exactly the clock of the model.
$(eval $(call top_monitor_test,UNIT_TESTS,top_qmon_jitter_noisy,ARC,noisy,57,20000, \
  --qm-ctrl 0x0304 --restart 0.3 --restart-ctrl 0x0308 --clear 0.7 --jitter-edge 0 1,))

# A capture still armed at the end, whose window reads are refused, and one ended by STOP
$(eval $(call top_monitor_test,UNIT_TESTS,top_qmon_window_busy,BD4,clean,43,12000, \
  --qm-ctrl 0x0006 --tap 2 --trigger 3 --pre 100 --arm 0.3,))
$(eval $(call top_monitor_test,UNIT_TESTS,top_qmon_stop,DVD8,clean,44,12000, \
  --tap 1 --trigger 1 --pre 900 --arm 0.2 --stop 0.5,))

# A tap-0 capture running across a soft reset, which must take no ADC word while it lasts
$(eval $(call top_monitor_test,UNIT_TESTS,top_qmon_tap0_soft_reset,BD4,soft_reset,14,6000, \
  --tap 0 --trigger 0 --pre 0 --arm 0.3 --stop 0.5,))

# Capture of each tap with each trigger. A soft trigger late in the stream stands behind
# every event trigger, so a capture whose event never comes still completes.
CAPTURE_0 := clean BD4
CAPTURE_1 := dropout DVD8
CAPTURE_2 := dropout DVD8
CAPTURE_3 := slip_early BD4
capture_scenario = $(word 1,$(CAPTURE_$(1)))
capture_row = $(word 2,$(CAPTURE_$(1)))

define top_capture_test
$(1) += top_qmon_tap$(2)_trigger$(3)
.PHONY: test-top_qmon_tap$(2)_trigger$(3)
test-top_qmon_tap$(2)_trigger$(3): top-tb
	$$(TOP_GEN) --scenario $(call capture_scenario,$(3)) --row $(call capture_row,$(3)) --seed 4$(2)$(3) \
	  --bits 20000 --out $$(TOP_CASES)/top_qmon_tap$(2)_trigger$(3) --no-expect
	$$(TOP_MONITOR) $$(TOP_CASES)/top_qmon_tap$(2)_trigger$(3) --tap $(2) --trigger $(3) --pre 768 \
	  --arm 0.2 --soft $(if $(filter 0,$(3)),0.5,0.9)
	$$(TOP_RUN) top_qmon_tap$(2)_trigger$(3) +case=$$(TOP_CASES)/top_qmon_tap$(2)_trigger$(3) +seed=4$(2)$(3) +reads
endef

$(foreach pair,0_0 1_1 3_3 4_2, \
  $(eval $(call top_capture_test,UNIT_TESTS,$(word 1,$(subst _, ,$(pair))),$(word 2,$(subst _, ,$(pair))))))
$(foreach tap,0 1 2 3 4,$(foreach trigger,0 1 2 3, \
  $(if $(filter $(tap)_$(trigger),0_0 1_1 3_3 4_2),, \
    $(eval $(call top_capture_test,TARGET_TESTS,$(tap),$(trigger))))))

# Error injection: the damage must reach its counter, status bit and interrupt, and where
# the specification flags it, no damaged bit may leave unflagged (measure.py)
$(eval $(call top_monitor_test,UNIT_TESTS,top_err_pinned,BD4,pinned,10,12000,,))
$(eval $(call top_monitor_test,UNIT_TESTS,top_err_overflow,ARC,overflow,13,12000,,,measure))
$(eval $(call top_monitor_test,UNIT_TESTS,top_err_dropout,DVD8,dropout,43,20000, \
  --tap 4 --trigger 1 --pre 512 --arm 0.1 --soft 0.9 --defect-targets,,measure))

define top_inject_test
UNIT_TESTS += top_err_$(1)
.PHONY: test-top_err_$(1)
test-top_err_$(1): top-tb
	$$(TOP_GEN) --scenario clean --row $(2) --seed $(3) --bits 20000 --out $$(TOP_CASES)/top_err_$(1) --no-expect
	$$(TOP_MONITOR) $$(TOP_CASES)/top_err_$(1)
	$$(TOP_INJECT) $$(TOP_CASES)/top_err_$(1) --seed $(3) $(4)
	$$(TOP_RUN) top_err_$(1) +case=$$(TOP_CASES)/top_err_$(1) +seed=$(3) +reads
	$(if $(5),$$(TOP_MEASURE) $$(TOP_CASES)/top_err_$(1))
endef

$(eval $(call top_inject_test,clip,BD4,44,--kind clip --count 40,))
$(eval $(call top_inject_test,flip,DVD4,45,--kind flip --count 12 --span 2,))
$(eval $(call top_inject_test,stuck_valid,DVD8,46,--kind stuck_valid --clocks 3000,measure))

define top_damage_reads_test
UNIT_TESTS += top_err_$(1)
.PHONY: test-top_err_$(1)
test-top_err_$(1): top-tb
	$$(TOP_GEN) --scenario $(1) --row $(2) --seed $(3) --bits 20000 --out $$(TOP_CASES)/top_err_$(1) --no-expect
	$$(TOP_MONITOR) $$(TOP_CASES)/top_err_$(1) --tap 4 --trigger 3 --pre 512 --arm 0.1 --soft 0.9
	PYTHONPATH=dv/model $$(PYTHON) -m sw_model.damage $$(TOP_CASES)/top_err_$(1)
	$$(TOP_RUN) top_err_$(1) +case=$$(TOP_CASES)/top_err_$(1) +seed=$(3) +reads
	$$(TOP_MEASURE) $$(TOP_CASES)/top_err_$(1)
endef

$(eval $(call top_damage_reads_test,sync_miss,DVD8,47))
$(eval $(call top_damage_reads_test,slip_early,BD4,48))

# A soft reset under traffic with the capture armed in the first clock after it ends
$(eval $(call top_monitor_test,UNIT_TESTS,top_soft_reset_first_access,BD4,soft_reset,49,20000, \
  --tap 4 --pre 1000 --arm-after-reset --soft 0.95,+ready_pct=50))

# Frame-boundary switches there and back between two rows of one decimation, or between
# the two targets on one row, with the Viterbi detector feeding the framer
define top_switch_pair_test
$(1) += top_switch_pair_$(2)_$(3)
.PHONY: test-top_switch_pair_$(2)_$(3)
test-top_switch_pair_$(2)_$(3): top-tb
	$$(TOP_SWITCH) --row $(2) --other $(3) --seed $(4) --bits 30000 --out $$(TOP_CASES)/top_switch_pair_$(2)_$(3)
	$$(TOP_RUN) top_switch_pair_$(2)_$(3) +case=$$(TOP_CASES)/top_switch_pair_$(2)_$(3) +seed=$(4) \
	  +ready_pct=60 +reads +max_clocks=4000000
	$$(TOP_CHECK) $$(TOP_CASES)/top_switch_pair_$(2)_$(3)
endef

SWITCH_PAIRS_CI := BD4_DVD8 CD24_BD2 ARC_ARC
SWITCH_PAIRS := CD8_DVD1 CD1_CD8 CD1_DVD1 CD24_DVD4 DVD4_BD2 DVD8_ARC BD4_ARC \
  CD1_CD1 CD8_CD8 CD24_CD24 DVD1_DVD1 DVD4_DVD4 DVD8_DVD8 BD1_BD1 BD2_BD2 BD4_BD4
$(foreach pair,$(SWITCH_PAIRS_CI), \
  $(eval $(call top_switch_pair_test,UNIT_TESTS,$(word 1,$(subst _, ,$(pair))),$(word 2,$(subst _, ,$(pair))),51)))
$(foreach pair,$(SWITCH_PAIRS), \
  $(eval $(call top_switch_pair_test,TARGET_TESTS,$(word 1,$(subst _, ,$(pair))),$(word 2,$(subst _, ,$(pair))),52)))

# The rule further up took its list when it was read
targets: $(addprefix test-,$(filter top_qmon_% top_switch_pair_%,$(TARGET_TESTS)))

# Defect-recovery target: a dropout of 500 bits in the middle of the stream at the highest
# and lowest rate of every format, after lock, on the RTL
DEFECT_TARGET_ROWS := CD1:60 CD24:61 DVD1:62 DVD8:63 BD1:64 BD4:65 ARC:66
DEFECT_TARGET_TESTS :=

define top_defect_target
DEFECT_TARGET_TESTS += top_defect_target_$(1)
.PHONY: test-top_defect_target_$(1)
test-top_defect_target_$(1): top-tb
	$$(TOP_GEN) --scenario dropout --row $(1) --seed $(2) --bits 16000 --out $$(TOP_CASES)/top_defect_target_$(1)
	$$(TOP_RUN) top_defect_target_$(1) +case=$$(TOP_CASES)/top_defect_target_$(1) +reads +seed=$(2) +max_clocks=4000000
	$$(TOP_MEASURE) $$(TOP_CASES)/top_defect_target_$(1)
endef

$(foreach pair,$(DEFECT_TARGET_ROWS), \
  $(eval $(call top_defect_target,$(word 1,$(subst :, ,$(pair))),$(word 2,$(subst :, ,$(pair))))))

.PHONY: targets-defect
targets-defect: $(addprefix test-,$(DEFECT_TARGET_TESTS))

targets: targets-defect

# A dropout during acquisition, and two dropouts the second of which starts inside the
# post-guard of the first, with a hold limit that covers both and at the recommended one
$(eval $(call top_measured_test,top_defect_acquire_BD2,BD2,defect_acquire,70,12000,))
$(eval $(call top_measured_test,top_defect_back_DVD8,DVD8,defect_back,71,20000,))
$(eval $(call top_measured_test,top_defect_back_expire_DVD8,DVD8,defect_back_expire,71,20000,))

# Asymmetry streams with the baseline loop on, the limit equalizer on and bypassed
$(eval $(call top_measured_test,top_asym_pos_limit_BD2,BD2,asym_pos_limit,72,20000,))
$(eval $(call top_measured_test,top_asym_neg_bypass_BD2,BD2,asym_neg_bypass,73,20000,))
$(eval $(call top_measured_test,top_asym_dc_step_limit_BD4,BD4,asym_dc_step_limit,74,20000,))
$(eval $(call top_measured_test,top_asym_pos_bypass_ARC,ARC,asym_pos_bypass,75,20000,))
$(eval $(call top_measured_test,top_asym_neg_limit_ARC,ARC,asym_neg_limit,76,20000,))
$(eval $(call top_measured_test,top_asym_dc_step_bypass_ARC,ARC,asym_dc_step_bypass,77,20000,))

# The same streams at the asymmetry page's recommended baseline shift, and on a d = 2 row
ASYM_SAFE_SHIFT := 8
$(eval $(call top_measured_test,top_asym_pos_limit_BD2_shift$(ASYM_SAFE_SHIFT),BD2,asym_pos_limit_shift$(ASYM_SAFE_SHIFT),72,20000,))
$(eval $(call top_measured_test,top_asym_neg_bypass_BD2_shift$(ASYM_SAFE_SHIFT),BD2,asym_neg_bypass_shift$(ASYM_SAFE_SHIFT),73,20000,))
$(eval $(call top_measured_test,top_asym_dc_step_limit_BD4_shift$(ASYM_SAFE_SHIFT),BD4,asym_dc_step_limit_shift$(ASYM_SAFE_SHIFT),74,20000,))
$(eval $(call top_measured_test,top_asym_pos_bypass_ARC_shift$(ASYM_SAFE_SHIFT),ARC,asym_pos_bypass_shift$(ASYM_SAFE_SHIFT),75,20000,))
$(eval $(call top_measured_test,top_asym_neg_limit_ARC_shift$(ASYM_SAFE_SHIFT),ARC,asym_neg_limit_shift$(ASYM_SAFE_SHIFT),76,20000,))
$(eval $(call top_measured_test,top_asym_dc_step_bypass_ARC_shift$(ASYM_SAFE_SHIFT),ARC,asym_dc_step_bypass_shift$(ASYM_SAFE_SHIFT),77,20000,))
$(eval $(call top_measured_test,top_asym_pos_bypass_DVD8_shift$(ASYM_SAFE_SHIFT),DVD8,asym_pos_bypass_shift$(ASYM_SAFE_SHIFT),78,20000,))
$(eval $(call top_measured_test,top_asym_neg_bypass_DVD8_shift$(ASYM_SAFE_SHIFT),DVD8,asym_neg_bypass_shift$(ASYM_SAFE_SHIFT),79,20000,))
$(eval $(call top_measured_test,top_asym_dc_step_bypass_DVD8_shift$(ASYM_SAFE_SHIFT),DVD8,asym_dc_step_bypass_shift$(ASYM_SAFE_SHIFT),80,20000,))

# The archive DC step over 200,000 bits at the recommended shift, long enough for the
# timing loop to relock on the partly removed offset (outside CI)
ASYM_LONG_TEST := top_asym_dc_step_bypass_ARC_shift$(ASYM_SAFE_SHIFT)_long
TARGET_TESTS += $(ASYM_LONG_TEST)
.PHONY: test-$(ASYM_LONG_TEST)
test-$(ASYM_LONG_TEST): top-tb
	$(TOP_GEN) --scenario asym_dc_step_bypass_shift$(ASYM_SAFE_SHIFT) --row ARC --seed 77 --bits 200000 \
	  --out $(TOP_CASES)/$(ASYM_LONG_TEST)
	$(TOP_RUN) $(ASYM_LONG_TEST) +case=$(TOP_CASES)/$(ASYM_LONG_TEST) +reads +seed=77 +max_clocks=4000000
	$(TOP_MEASURE) $(TOP_CASES)/$(ASYM_LONG_TEST)

targets: test-$(ASYM_LONG_TEST)

# The same nine streams with the crossing term of the baseline loop at the asymmetry page's
# recommended shifts (BASELINE_SHIFT 8, CROSS_SHIFT 7)
$(eval $(call top_measured_test,top_asym_pos_limit_BD2_cross,BD2,asym_pos_limit_cross,72,20000,))
$(eval $(call top_measured_test,top_asym_neg_bypass_BD2_cross,BD2,asym_neg_bypass_cross,73,20000,))
$(eval $(call top_measured_test,top_asym_dc_step_limit_BD4_cross,BD4,asym_dc_step_limit_cross,74,20000,))
$(eval $(call top_measured_test,top_asym_pos_bypass_ARC_cross,ARC,asym_pos_bypass_cross,75,20000,))
$(eval $(call top_measured_test,top_asym_neg_limit_ARC_cross,ARC,asym_neg_limit_cross,76,20000,))
$(eval $(call top_measured_test,top_asym_dc_step_bypass_ARC_cross,ARC,asym_dc_step_bypass_cross,77,20000,))
$(eval $(call top_measured_test,top_asym_pos_bypass_DVD8_cross,DVD8,asym_pos_bypass_cross,78,20000,))
$(eval $(call top_measured_test,top_asym_neg_bypass_DVD8_cross,DVD8,asym_neg_bypass_cross,79,20000,))
$(eval $(call top_measured_test,top_asym_dc_step_bypass_DVD8_cross,DVD8,asym_dc_step_bypass_cross,80,20000,))

# The DC step over 200,000 bits on the archive row and 400,000 on DVD8 with the crossing
# term, where the loop without it relocks with unflagged errors (outside CI)
define top_asym_long_test
TARGET_TESTS += $(1)
.PHONY: test-$(1)
test-$(1): top-tb
	$$(TOP_GEN) --scenario asym_dc_step_bypass_cross --row $(2) --seed $(3) --bits $(4) \
	  --out $$(TOP_CASES)/$(1)
	$$(TOP_RUN) $(1) +case=$$(TOP_CASES)/$(1) +reads +seed=$(3) +max_clocks=4000000
	$$(TOP_MEASURE) $$(TOP_CASES)/$(1)

targets: test-$(1)
endef

$(eval $(call top_asym_long_test,top_asym_dc_step_bypass_ARC_cross_long,ARC,77,200000))
$(eval $(call top_asym_long_test,top_asym_dc_step_bypass_DVD8_cross_long,DVD8,80,400000))

# Framing faults after frame confirmation: a phase jump that slips the loop, frames
# longer or shorter than the window reaches, and a CD sync's neighbour match
$(eval $(call top_measured_test,top_frame_jump_dropout_BD4,BD4,frame_jump_dropout,122,12000,))
$(eval $(call top_measured_test,top_frame_long_dropout_BD4,BD4,frame_long_dropout,123,12000,))
$(eval $(call top_measured_test,top_frame_long_short_BD4,BD4,frame_long_short,121,13000,))
$(eval $(call top_measured_test,top_frame_short_run_CD24,CD24,frame_short_run,124,8000,))
$(eval $(call top_measured_test,top_frame_long_run_CD24,CD24,frame_long_run,125,8000,))

# DVD data one transition from the sync; with a tolerance of 1 this seed framed on it
$(eval $(call top_measured_test,top_dvd_sync_alias_85,DVD8,clean_frames,85,20000,))

# Silent-failure cases of the lock-quality check: a copy of the sync in the data as the
# first match in TRACK, which must leave erased, and a 500-bit dropout centred on a sync of
# each format, which the flywheel must bridge with output resuming within 300 bits
$(eval $(call top_measured_test,top_false_match_BD4,BD4,false_match,90,20000,))
$(eval $(call top_measured_test,top_false_match_ARC,ARC,false_match,91,20000,))
$(eval $(call top_measured_test,top_dropout_sync_CD24,CD24,dropout_sync,92,20000,))
$(eval $(call top_measured_test,top_dropout_sync_DVD8,DVD8,dropout_sync,93,20000,))
$(eval $(call top_measured_test,top_dropout_sync_BD4,BD4,dropout_sync,94,20000,))
$(eval $(call top_measured_test,top_dropout_sync_ARC,ARC,dropout_sync,95,20000,))

# A rate step of 1 % in TRACK and, 40 bits after it, twelve 34-bit dropouts 384 bits apart,
# so that every loss window of the timing loop touches a defect or its guards
$(eval $(call top_measured_test,top_train_DVD4,DVD4,train_10,3,18000,))
# The 0.3 % step: seed 3 ends inside a frame still open, and seed 7 relocks and frames
# again 4 bits away while the erasures are still inside the train's guards
$(eval $(call top_measured_test,top_train_3_DVD4_3,DVD4,train_3,3,18000,))
$(eval $(call top_measured_test,top_train_3_DVD4_7,DVD4,train_3,7,18000,))

# The same trains on the model alone, at three steps and twelve seeds each
.PHONY: targets-train
targets-train:
	status=0; for step in 3 6 10; do for seed in $$(seq 1 12); do \
	  case=$(TOP_CASES)/train_$${step}_$${seed}; \
	  $(TOP_GEN) --scenario train_$$step --row DVD4 --seed $$seed --bits 18000 --out $$case; \
	  $(TOP_MEASURE) $$case || status=1; \
	done; done; exit $$status

targets: targets-train

# Operating point of each target row: the Viterbi detector at the SNR where it reaches a BER
# of 1e-4 with ideal timing, from +2 % with 0.5 % modulation, and a 500-bit dropout there
$(eval $(call top_measured_test,top_op_lock_DVD8,DVD8,op_lock,110,20000,))
$(eval $(call top_measured_test,top_op_lock_BD4,BD4,op_lock,111,20000,))
$(eval $(call top_measured_test,top_op_lock_ARC,ARC,op_lock,112,20000,))
$(eval $(call top_measured_test,top_op_bd4_14db,BD4,op_14db,113,20000,))
$(eval $(call top_measured_test,top_op_dropout_DVD8,DVD8,op_dropout,114,20000,))
$(eval $(call top_measured_test,top_op_dropout_BD4,BD4,op_dropout,115,20000,))
$(eval $(call top_measured_test,top_op_dropout_ARC,ARC,op_dropout,116,20000,))
# A DC step of 40 sample units at the DVD8 operating point, where the raw spaces fall below
# the minimum run and the timing loop flags a slicing offset
$(eval $(call top_measured_test,top_op_dc_step_DVD8,DVD8,sweep_dc_0,100,20000,))

# Streams of make targets-sweep that fail it, as sweep_<condition>_<step> cases
$(eval $(call top_measured_test,top_sweep_CD1_zero_p3_100,CD1,sweep_zero_p3,100,20000,,SWEEP_TESTS))
$(eval $(call top_measured_test,top_sweep_CD1_plus_p3_100,CD1,sweep_plus_p3,100,20000,,SWEEP_TESTS))
$(eval $(call top_measured_test,top_sweep_CD1_minus_p3_100,CD1,sweep_minus_p3,100,20000,,SWEEP_TESTS))
$(eval $(call top_measured_test,top_sweep_CD1_dc_p3_100,CD1,sweep_dc_p3,100,20000,,SWEEP_TESTS))
$(eval $(call top_measured_test,top_sweep_CD8_zero_0_100,CD8,sweep_zero_0,100,20000,,SWEEP_TESTS))
$(eval $(call top_measured_test,top_sweep_CD8_plus_0_100,CD8,sweep_plus_0,100,20000,,SWEEP_TESTS))
$(eval $(call top_measured_test,top_sweep_CD8_long_0_100,CD8,sweep_long_0,100,20000,,SWEEP_TESTS))
$(eval $(call top_measured_test,top_sweep_CD8_short_0_100,CD8,sweep_short_0,100,20000,,SWEEP_TESTS))
$(eval $(call top_measured_test,top_sweep_CD8_dc_0_100,CD8,sweep_dc_0,100,20000,,SWEEP_TESTS))
$(eval $(call top_measured_test,top_sweep_CD24_short_p3_100,CD24,sweep_short_p3,100,20000,,SWEEP_TESTS))
$(eval $(call top_measured_test,top_sweep_CD24_dc_p3_100,CD24,sweep_dc_p3,100,20000,,SWEEP_TESTS))
$(eval $(call top_measured_test,top_sweep_DVD1_minus_p3_100,DVD1,sweep_minus_p3,100,20000,,SWEEP_TESTS))
$(eval $(call top_measured_test,top_sweep_DVD4_short_p3_100,DVD4,sweep_short_p3,100,20000,,SWEEP_TESTS))
$(eval $(call top_measured_test,top_sweep_DVD8_dropout_p3_100,DVD8,sweep_dropout_p3,100,20000,,SWEEP_TESTS))
$(eval $(call top_measured_test,top_sweep_DVD8_bright_p3_100,DVD8,sweep_bright_p3,100,20000,,SWEEP_TESTS))
$(eval $(call top_measured_test,top_sweep_BD1_long_0_100,BD1,sweep_long_0,100,20000,,SWEEP_TESTS))
$(eval $(call top_measured_test,top_sweep_BD2_plus_p3_100,BD2,sweep_plus_p3,100,20000,,SWEEP_TESTS))
$(eval $(call top_measured_test,top_sweep_BD2_minus_p3_100,BD2,sweep_minus_p3,100,20000,,SWEEP_TESTS))
$(eval $(call top_measured_test,top_sweep_BD2_minus_p6_100,BD2,sweep_minus_p6,100,20000,,SWEEP_TESTS))
$(eval $(call top_measured_test,top_sweep_BD2_long_0_100,BD2,sweep_long_0,100,20000,,SWEEP_TESTS))
$(eval $(call top_measured_test,top_sweep_BD2_short_0_100,BD2,sweep_short_0,100,20000,,SWEEP_TESTS))
$(eval $(call top_measured_test,top_sweep_BD2_dc_p3_100,BD2,sweep_dc_p3,100,20000,,SWEEP_TESTS))
$(eval $(call top_measured_test,top_sweep_BD2_dropout_p3_100,BD2,sweep_dropout_p3,100,20000,,SWEEP_TESTS))
$(eval $(call top_measured_test,top_sweep_BD2_bright_p3_100,BD2,sweep_bright_p3,100,20000,,SWEEP_TESTS))
$(eval $(call top_measured_test,top_sweep_BD2_long_clean_100,BD2,sweep_long_clean,100,20000,,SWEEP_TESTS))
$(eval $(call top_measured_test,top_sweep_BD4_zero_p6_100,BD4,sweep_zero_p6,100,20000,,SWEEP_TESTS))
$(eval $(call top_measured_test,top_sweep_BD4_dropout_p3_100,BD4,sweep_dropout_p3,100,20000,,SWEEP_TESTS))
$(eval $(call top_measured_test,top_sweep_BD4_bright_p3_100,BD4,sweep_bright_p3,100,20000,,SWEEP_TESTS))
$(eval $(call top_measured_test,top_sweep_ARC_dc_p3_100,ARC,sweep_dc_p3,100,20000,,SWEEP_TESTS))
$(eval $(call top_measured_test,top_sweep_ARC_long_clean_100,ARC,sweep_long_clean,100,20000,,SWEEP_TESTS))
$(eval $(call top_measured_test,top_sweep_ARC_dc_clean_100,ARC,sweep_dc_clean,100,20000,,SWEEP_TESTS))
$(eval $(call top_measured_test,top_sweep_CD8_zero_0_101,CD8,sweep_zero_0,101,20000,,SWEEP_TESTS))
$(eval $(call top_measured_test,top_sweep_CD8_plus_0_101,CD8,sweep_plus_0,101,20000,,SWEEP_TESTS))
$(eval $(call top_measured_test,top_sweep_CD8_plus_0_102,CD8,sweep_plus_0,102,20000,,SWEEP_TESTS))
$(eval $(call top_measured_test,top_sweep_CD8_minus_0_101,CD8,sweep_minus_0,101,20000,,SWEEP_TESTS))
$(eval $(call top_measured_test,top_sweep_CD8_minus_0_102,CD8,sweep_minus_0,102,20000,,SWEEP_TESTS))
$(eval $(call top_measured_test,top_sweep_CD8_long_0_101,CD8,sweep_long_0,101,20000,,SWEEP_TESTS))
$(eval $(call top_measured_test,top_sweep_CD8_long_0_102,CD8,sweep_long_0,102,20000,,SWEEP_TESTS))
$(eval $(call top_measured_test,top_sweep_CD8_short_0_101,CD8,sweep_short_0,101,20000,,SWEEP_TESTS))
$(eval $(call top_measured_test,top_sweep_CD8_short_0_102,CD8,sweep_short_0,102,20000,,SWEEP_TESTS))
$(eval $(call top_measured_test,top_sweep_CD8_dc_0_101,CD8,sweep_dc_0,101,20000,,SWEEP_TESTS))
$(eval $(call top_measured_test,top_sweep_CD8_dropout_0_101,CD8,sweep_dropout_0,101,20000,,SWEEP_TESTS))
$(eval $(call top_measured_test,top_sweep_CD8_bright_0_101,CD8,sweep_bright_0,101,20000,,SWEEP_TESTS))
$(eval $(call top_measured_test,top_sweep_CD8_bright_0_102,CD8,sweep_bright_0,102,20000,,SWEEP_TESTS))
$(eval $(call top_measured_test,top_sweep_CD24_minus_p6_101,CD24,sweep_minus_p6,101,20000,,SWEEP_TESTS))
$(eval $(call top_measured_test,top_sweep_BD1_minus_p6_101,BD1,sweep_minus_p6,101,20000,,SWEEP_TESTS))
$(eval $(call top_measured_test,top_sweep_BD2_plus_0_102,BD2,sweep_plus_0,102,20000,,SWEEP_TESTS))
$(eval $(call top_measured_test,top_sweep_BD2_long_0_102,BD2,sweep_long_0,102,20000,,SWEEP_TESTS))
$(eval $(call top_measured_test,top_sweep_BD4_zero_p6_102,BD4,sweep_zero_p6,102,20000,,SWEEP_TESTS))
targets: $(addprefix test-,$(SWEEP_TESTS))

# Lock-quality faults with either detector: the archive baseline frozen 20 units off after
# a step, and a DC step of 40 units on DVD8 that the baseline loop must take
$(eval $(call top_measured_test,top_lqc_baseline20_thr,ARC,lqc_baseline20_thr,117,20000,))
$(eval $(call top_measured_test,top_lqc_baseline20_vit,ARC,lqc_baseline20_vit,117,20000,))
$(eval $(call top_measured_test,top_lqc_dc_step_thr,DVD8,lqc_dc_step_thr,118,20000,))
$(eval $(call top_measured_test,top_lqc_dc_step_vit,DVD8,lqc_dc_step_vit,118,20000,))

# The crossing-term asymmetry streams again with the Viterbi detector selected
$(eval $(call top_measured_test,top_asym_pos_limit_BD2_vit,BD2,asym_pos_limit_vit,72,20000,))
$(eval $(call top_measured_test,top_asym_neg_bypass_BD2_vit,BD2,asym_neg_bypass_vit,73,20000,))
$(eval $(call top_measured_test,top_asym_dc_step_limit_BD4_vit,BD4,asym_dc_step_limit_vit,74,20000,))
$(eval $(call top_measured_test,top_asym_pos_bypass_ARC_vit,ARC,asym_pos_bypass_vit,75,20000,))
$(eval $(call top_measured_test,top_asym_neg_limit_ARC_vit,ARC,asym_neg_limit_vit,76,20000,))
$(eval $(call top_measured_test,top_asym_dc_step_bypass_ARC_vit,ARC,asym_dc_step_bypass_vit,77,20000,))
$(eval $(call top_measured_test,top_asym_pos_bypass_DVD8_vit,DVD8,asym_pos_bypass_vit,78,20000,))
$(eval $(call top_measured_test,top_asym_neg_bypass_DVD8_vit,DVD8,asym_neg_bypass_vit,79,20000,))
$(eval $(call top_measured_test,top_asym_dc_step_bypass_DVD8_vit,DVD8,asym_dc_step_bypass_vit,80,20000,))

# Timing-loop gains and loss test written far outside their safe region, which the registers
# clamp; before the clamp this stream left unflagged wrong bits in TRACK
$(eval $(call top_measured_test,top_tl_unsafe_CD1,CD1,tl_unsafe,1,12000,))
