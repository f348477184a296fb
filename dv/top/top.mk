# Top-level tests of hr_top
#
# The root Makefile includes this file. One harness binary serves every case, and each case runs in
# its own folder with its scenes from scenes.py. `make test-top` runs every case except the frame
# latency, which `make latency` runs alone because it takes minutes.

TOP_TB_DIR := dv/top
TOP_BUILD_DIR := $(BUILD_DIR)/top
TOP_SCENES := $(TOP_BUILD_DIR)/scenes
TOP_BIN := $(TOP_BUILD_DIR)/obj/Vtb

TOP_CASES := smoke backpressure review-1 review-2 review-3 review-4 ingress-faults mem-error
TOP_CASES += adc-interference raw-capture raw-full skew range-saturation raw-stress skid-full raw-frames
TOP_SLOW_CASES := latency
TOP_CASES += abort-ingest abort-post abort-overlap reset-traffic chirp-gap stalled-mmic desc-change list-overflow write-error seq-regs random reduced
TOP_CASES += full-array-short full-range full-doppler full-list full-steady-short sustained-short
TOP_CASES += review-8
TOP_CASES += random-1 random-2 random-3 saturation-edge chirp-deadline raw-back-to-back random-31
TOP_CASES += write-error-decerr raw-error
TOP_CASES += response-errors abort-phases abort-after-header mem-throttle post-stall
TOP_CASES += late-faults cutoff-example raw-frame-order raw-frame-order-full
TOP_CASES += abort-window
TOP_CASES += header-checks desc-limits stray-responses read-interleave
TOP_CASES += abort-memory-post abort-memory-output abort-memory-ingest read-interleave-long
TOP_CASES += abort-burst
TOP_CASES += reduced-corners write-hold
TOP_CASES += timer-close-1024 abort-read-stall same-cycle-headers
TOP_CASES += one-beat-fragment overflow-count stray-read-waiting
TOP_SLOW_CASES += latency-rows full-array full-steady sustained full-cube

# Accuracy runs at three input noise levels, 24 dB apart at the ends, each with one scene through the design
ACCURACY_NOISE := 4 16 64
ACCURACY_RTL_CASES := accuracy-rtl accuracy-rtl-noise16 accuracy-rtl-noise64 accuracy-rtl-strong
TOP_SLOW_CASES += $(ACCURACY_RTL_CASES) detection-rtl
TOP_FULL_SCENES := full-array full-array-short full-range full-doppler full-list post-stall full-steady full-steady-short \
	sustained sustained-short latency-rows full-cube

TOP_CPP := $(wildcard $(TOP_TB_DIR)/*.cpp) dv/model/hr_model.cpp dv/model/hr_model_arith.cpp
TOP_HEADERS := $(wildcard $(TOP_TB_DIR)/*.h) dv/model/hr_model.h dv/model/hr_model_arith.h \
	$(wildcard dv/unit/common/*)
TOP_CPP += dv/model/hr_model_observe.cpp
TOP_HEADERS += dv/model/hr_model_observe.h

# The design comes from the file lists; TOP_DESIGN and TOP_DESIGN_DEPS can name other sources
# The port probe hands the memory port's requester handshakes to the testbench through DPI, the
# header probe the headers that the aligner takes, its context opens and its map writes, and the reset
# probe the edge from which the flops of the units hold their reset.
TOP_PROBES := $(TOP_TB_DIR)/tb_port_probe.sv $(TOP_TB_DIR)/tb_header_probe.sv $(TOP_TB_DIR)/tb_reset_probe.sv
TOP_DESIGN ?= -f $(RTL_LIST) -f $(SVA_LIST) $(TOP_PROBES)
TOP_DESIGN_DEPS ?= $(RTL_SOURCES) $(TOP_PROBES)

PYTHON ?= python3

# Split the model's functions at 2,000 statements
# The evaluation functions of hr_top reach 13,000 lines, and gcc's alias analysis at -O1 takes
# time that grows faster than the size of a function.
TOP_VERILATOR_FLAGS := --output-split-cfuncs 2000

# The makefile that includes this one, for the parallel runs
TOP_MAKEFILE := $(firstword $(MAKEFILE_LIST))

.PHONY: test-top test-top-runs latency random random-stress
.PHONY: full sustained accuracy detection

$(TOP_BIN): $(TOP_DESIGN_DEPS) $(TOP_CPP) $(TOP_HEADERS) $(TOP_TB_DIR)/top.mk
	@mkdir -p $(TOP_BUILD_DIR)
	@echo "build: top"
	@TIMEFORMAT="build: top took %0R s, CPU %1U s user %1S s system"; \
	time MAKEFLAGS= $(TEST_ENV) $(VERILATOR) $(VERILATOR_TEST_FLAGS) --Mdir $(TOP_BUILD_DIR)/obj -o Vtb \
		--top-module hr_top $(TOP_VERILATOR_FLAGS) $(call EXTRA_VERILATOR_FLAGS,hr_top) -CFLAGS -I$(CURDIR)/dv/model -CFLAGS -I$(CURDIR)/$(TOP_TB_DIR) \
		$(TOP_DESIGN) $(abspath $(TOP_CPP)) > $(TOP_BUILD_DIR)/build.log 2>&1 \
		|| { echo "build: top FAILED, see $(TOP_BUILD_DIR)/build.log"; \
		     grep -E '%(Error|Warning)|error:' $(TOP_BUILD_DIR)/build.log | head -20; exit 1; }

# The reduced build of hr_top, which runs the cases that name it in TOP_BIN_<case>
TOP_REDUCED_BIN := $(TOP_BUILD_DIR)/obj_reduced/Vtb
TOP_BIN_reduced := $(TOP_REDUCED_BIN)
TOP_BIN_reduced-corners := $(TOP_REDUCED_BIN)
TOP_BIN_stray-read-waiting := $(TOP_REDUCED_BIN)

$(TOP_REDUCED_BIN): $(TOP_DESIGN_DEPS) $(TOP_CPP) $(TOP_HEADERS) $(TOP_TB_DIR)/top.mk
	@mkdir -p $(TOP_BUILD_DIR)
	@echo "build: top reduced"
	@TIMEFORMAT="build: top reduced took %0R s, CPU %1U s user %1S s system"; \
	time MAKEFLAGS= $(TEST_ENV) $(VERILATOR) $(VERILATOR_TEST_FLAGS) --Mdir $(TOP_BUILD_DIR)/obj_reduced -o Vtb \
		--top-module hr_top $(REDUCED_FLAGS) $(TOP_VERILATOR_FLAGS) $(call EXTRA_VERILATOR_FLAGS,hr_top) -CFLAGS -I$(CURDIR)/dv/model -CFLAGS -I$(CURDIR)/$(TOP_TB_DIR) \
		$(TOP_DESIGN) $(abspath $(TOP_CPP)) > $(TOP_BUILD_DIR)/build_reduced.log 2>&1 \
		|| { echo "build: top reduced FAILED, see $(TOP_BUILD_DIR)/build_reduced.log"; \
		     grep -E '%(Error|Warning)|error:' $(TOP_BUILD_DIR)/build_reduced.log | head -20; exit 1; }

# Scenes of one case, generated here and never committed
$(TOP_SCENES)/%.stamp: $(TOP_TB_DIR)/scenes.py
	@mkdir -p $(TOP_SCENES)
	@echo "scenes: $*"
	@$(PYTHON) $(TOP_TB_DIR)/scenes.py --case $* --out $(TOP_SCENES) > $(TOP_SCENES)/$*.log 2>&1 \
		|| { echo "scenes: $* FAILED, see $(TOP_SCENES)/$*.log"; tail -5 $(TOP_SCENES)/$*.log; exit 1; }
	@touch $@

# Scenes of the full-size and target cases
$(TOP_FULL_SCENES:%=$(TOP_SCENES)/%.stamp): $(TOP_SCENES)/%.stamp: $(TOP_TB_DIR)/scenes_full.py $(TOP_TB_DIR)/scenes.py
	@mkdir -p $(TOP_SCENES)
	@echo "scenes: $*"
	@$(PYTHON) $(TOP_TB_DIR)/scenes_full.py --case $* --out $(TOP_SCENES) > $(TOP_SCENES)/$*.log 2>&1 \
		|| { echo "scenes: $* FAILED, see $(TOP_SCENES)/$*.log"; tail -5 $(TOP_SCENES)/$*.log; exit 1; }
	@touch $@
$(ACCURACY_RTL_CASES:%=$(TOP_SCENES)/%.stamp) $(TOP_SCENES)/detection-rtl.stamp: $(TOP_SCENES)/%.stamp: \
		$(TOP_TB_DIR)/accuracy.py $(TOP_TB_DIR)/scenes_full.py
	@mkdir -p $(TOP_SCENES)
	@echo "scenes: $*"
	@$(PYTHON) -m pip install --quiet numpy scipy
	@$(PYTHON) $(TOP_TB_DIR)/accuracy.py scene --case $* --out $(TOP_SCENES) > $(TOP_SCENES)/$*.log 2>&1 \
		|| { echo "scenes: $* FAILED, see $(TOP_SCENES)/$*.log"; tail -5 $(TOP_SCENES)/$*.log; exit 1; }
	@touch $@

define top_case_rule
$(TOP_BUILD_DIR)/$(1)/status: $(or $(TOP_BIN_$(1)),$(TOP_BIN)) $(TOP_SCENES)/$(1).stamp FORCE
	@rm -f $$@
	@mkdir -p $(TOP_BUILD_DIR)/$(1)
	@echo "run: top/$(1)"
	@scripts/run_test.sh top/$(1) $(TOP_BUILD_DIR)/$(1) \
		$(abspath $(or $(TOP_BIN_$(1)),$(TOP_BIN))) $(RUN_FLAGS) +case=$(1) +scenes=$(abspath $(TOP_SCENES))
endef

# Seeds of `make random`, FIRST_SEED to SEEDS, each run as the case random-<seed>
FIRST_SEED ?= 1
SEEDS ?= 10
TOP_RANDOM_CASES := $(addprefix random-,$(shell seq $(FIRST_SEED) $(SEEDS)))

# Seeds of `make random-stress`, run as the case random-stress-<seed>
TOP_STRESS_CASES := $(addprefix random-stress-,$(shell seq $(FIRST_SEED) $(SEEDS)))

$(foreach case,$(sort $(TOP_CASES) $(TOP_SLOW_CASES) $(TOP_RANDOM_CASES) $(TOP_STRESS_CASES)),$(eval $(call top_case_rule,$(case))))

TOP_STATUS := $(foreach case,$(TOP_CASES),$(TOP_BUILD_DIR)/$(case)/status)

test-top-runs: $(TOP_STATUS)

test-top:
	@rm -f $(TOP_STATUS)
	@$(MAKE) --no-print-directory -f $(TOP_MAKEFILE) -k -j$(JOBS) test-top-runs || true
	$(call count_status,top,$(TOP_STATUS),0)

# Random case on seeds FIRST_SEED to SEEDS
TOP_RANDOM_STATUS := $(foreach case,$(TOP_RANDOM_CASES),$(TOP_BUILD_DIR)/$(case)/status)

random:
	@rm -f $(TOP_RANDOM_STATUS)
	@$(MAKE) --no-print-directory -f $(TOP_MAKEFILE) -k -j$(JOBS) $(TOP_RANDOM_STATUS) || true
	$(call count_status,random,$(TOP_RANDOM_STATUS),1)

# Random stress case on seeds FIRST_SEED to SEEDS
TOP_STRESS_STATUS := $(foreach case,$(TOP_STRESS_CASES),$(TOP_BUILD_DIR)/$(case)/status)

random-stress:
	@rm -f $(TOP_STRESS_STATUS)
	@$(MAKE) --no-print-directory -f $(TOP_MAKEFILE) -k -j$(JOBS) $(TOP_STRESS_STATUS) || true
	$(call count_status,random-stress,$(TOP_STRESS_STATUS),1)

latency: $(TOP_BUILD_DIR)/latency/status $(TOP_BUILD_DIR)/latency-rows/status
	@[ "$$(cat $(TOP_BUILD_DIR)/latency/status)" = pass ] && [ "$$(cat $(TOP_BUILD_DIR)/latency-rows/status)" = pass ]

# Full-size frames and the measured targets, each outside make test
FULL_CASES := full-array full-steady full-cube

full: $(FULL_CASES:%=$(TOP_BUILD_DIR)/%/status)
	@failed=0; \
	for case in $(FULL_CASES); do \
	  if [ "$$(cat $(TOP_BUILD_DIR)/$$case/status 2> /dev/null)" != pass ]; then echo "full: $$case failed"; failed=1; fi; \
	done; \
	[ $$failed -eq 0 ]

sustained: $(TOP_BUILD_DIR)/sustained/status
	@grep -E "sustained:|tready|window|covered" $(TOP_BUILD_DIR)/sustained/run.log | tail -8
	@[ "$$(cat $(TOP_BUILD_DIR)/sustained/status)" = pass ]

# The model gives the fixed-point side of every scene, and one scene of each noise level and of the detection
# run also goes through the design. Each part reports on its own before the verdict.
ACCURACY_RTL_STATUS := $(ACCURACY_RTL_CASES:%=$(TOP_BUILD_DIR)/%/status)

accuracy: $(TOP_BIN) $(ACCURACY_RTL_STATUS)
	@$(PYTHON) -m pip install --quiet numpy scipy
	@failed=0; \
	$(PYTHON) $(TOP_TB_DIR)/accuracy.py accuracy --out $(TOP_BUILD_DIR)/accuracy --harness $(abspath $(TOP_BIN)) \
		--noise $(ACCURACY_NOISE) --min-span 24 $(ACCURACY_ARGS) || failed=1; \
	for status in $(ACCURACY_RTL_STATUS); do \
	  if [ "$$(cat $$status 2> /dev/null)" != pass ]; then echo "accuracy: $$(basename $$(dirname $$status)) failed"; failed=1; fi; \
	done; \
	[ $$failed -eq 0 ]

detection: $(TOP_BIN) $(TOP_BUILD_DIR)/detection-rtl/status
	@$(PYTHON) -m pip install --quiet numpy scipy
	@failed=0; \
	$(PYTHON) $(TOP_TB_DIR)/accuracy.py detection --out $(TOP_BUILD_DIR)/detection --harness $(abspath $(TOP_BIN)) \
		|| failed=1; \
	if [ "$$(cat $(TOP_BUILD_DIR)/detection-rtl/status 2> /dev/null)" != pass ]; then \
	  echo "detection: detection-rtl failed"; failed=1; fi; \
	[ $$failed -eq 0 ]
