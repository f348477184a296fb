# Hatchel-RSP build and checks

SHELL := /bin/bash

# Design file lists and lint waivers
RTL_LIST := rtl/hr.f
SVA_LIST := rtl/sva/hr_sva.f
RTL_WAIVERS := rtl/hr_lint.vlt
SVA_WAIVERS := rtl/sva/hr_sva_lint.vlt
RTL_SOURCES := $(wildcard rtl/*.f rtl/*.vlt rtl/*/*.sv rtl/*/*.f rtl/*/*.vlt)

# Tops checked by lint and elab
UNIT_TOPS := \
	hr_reset_sync \
	hr_ram_sp \
	hr_ram_1r1w \
	hr_ram_1r1w_mask \
	hr_ram_1r1w_packed \
	hr_fifo \
	hr_fifo_flops \
	hr_fifo_ram \
	hr_skid \
	hr_round_sat \
	hr_crc32_128 \
	hr_log2 \
	hr_div_pipe \
	hr_mul_tree \
	hr_cmul3 \
	hr_square_csa \
	hr_fft_sdf \
	hr_ingress \
	hr_aligner \
	hr_frag_map \
	hr_conditioner \
	hr_range_fft \
	hr_cube_writer \
	hr_doppler \
	hr_cfar \
	hr_angle \
	hr_report \
	hr_mem_port \
	hr_regs \
	hr_frame_seq \
	hr_top

# The reduced build of hr_top, checked by lint and elab beside the full build
REDUCED_TOP := hr_top
REDUCED_PARAMS := RANGE_LEN_MAX=256 KEPT_BINS_MAX=128 DOPPLER_LEN_MAX=64 TX_MAX=4 AZIMUTH_LEN_MAX=64 \
	MAP_CELLS_MAX=8192 LIST_RECORDS_MAX=1024
REDUCED_FLAGS := $(foreach param,$(REDUCED_PARAMS),-G$(param))
REDUCED_SLANG_FLAGS := $(foreach param,$(REDUCED_PARAMS),-G $(param))

BUILD_DIR ?= build
TEST_DIR := $(BUILD_DIR)/test
LOG_DIR ?= $(BUILD_DIR)/log
JOBS ?= $(shell nproc)

VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
VERIBLE_FORMAT ?= verible-verilog-format

.PHONY: ci check lint elab test clean format-check test-runs ci-runs check-runs FORCE

# Run lint, elaboration and tests in one parallel make, then count each
# The longest runs start first, so that no step waits for the last run of the one before it.
ci:
	@rm -f $(LINT_STATUS) $(ELAB_STATUS) $(TEST_STATUS)
	@$(MAKE) --no-print-directory -k -j$(JOBS) ci-runs || true
	@$(MAKE) --no-print-directory -k lint-count elab-count test-count

# Everything that CI runs: lint, elaboration, tests and the proofs side by side, then the mutant table
# The proofs run one at a time on one core from the start. The mutant rows take the tests' results
# as their baseline, so they come last and fill both cores.
check:
	@rm -f $(LINT_STATUS) $(ELAB_STATUS) $(TEST_STATUS) $(FORMAL_STATUS)
	@$(MAKE) --no-print-directory -k -j$(JOBS) check-runs || true
	@$(MAKE) --no-print-directory -k lint-count elab-count test-count formal-count
	@$(MAKE) --no-print-directory mutants

# ---------------------------------------------------------------------------
# Lint and elaboration
#
# Each run is a top, or a top and a parameter set after a colon. Every run writes its own log and
# status under $(LOG_DIR), so the runs go in parallel and the summary reads the status files.

CHECK_RUNS := $(UNIT_TOPS) $(REDUCED_TOP):reduced
run_name = $(subst :,_,$(1))
run_top = $(firstword $(subst :, ,$(1)))
run_verilator_flags = $(if $(findstring :,$(1)),$(REDUCED_FLAGS))
run_slang_flags = $(if $(findstring :,$(1)),$(REDUCED_SLANG_FLAGS))

LINT_STATUS := $(foreach run,$(CHECK_RUNS),$(LOG_DIR)/lint/$(call run_name,$(run)).status)
ELAB_STATUS := $(foreach run,$(CHECK_RUNS),$(LOG_DIR)/elab/$(call run_name,$(run)).status)

.PHONY: lint-runs elab-runs

# Verilator without and with the checkers, then slang with the checkers
define lint_rule
$(LOG_DIR)/lint/$(call run_name,$(1)).status: FORCE
	@mkdir -p $(LOG_DIR)/lint
	@rm -f $$@
	@log=$(LOG_DIR)/lint/$(call run_name,$(1)).log; \
	{ $(VERILATOR) --lint-only --quiet-stats -Wall $(RTL_WAIVERS) -f $(RTL_LIST) \
	    --top-module $(call run_top,$(1)) $(call run_verilator_flags,$(1)) && \
	  $(VERILATOR) --lint-only --quiet-stats -Wall $(RTL_WAIVERS) $(SVA_WAIVERS) -f $(RTL_LIST) -f $(SVA_LIST) \
	    --top-module $(call run_top,$(1)) $(call run_verilator_flags,$(1)) && \
	  $(SLANG) -q -f $(RTL_LIST) -f $(SVA_LIST) --top $(call run_top,$(1)) $(call run_slang_flags,$(1)); } \
	  > $$$$log 2>&1 && echo pass > $$@ || echo fail > $$@; \
	echo "lint: $(1) $$$$(cat $$@)"
endef

# Flatten each top, then fail on latches, loops and bad drivers
# read_slang ties an undriven net to a constant x, which check does not report, so the netlist is
# written out and any net tied to x fails the run.
define elab_rule
$(LOG_DIR)/elab/$(call run_name,$(1)).status: FORCE
	@mkdir -p $(LOG_DIR)/elab
	@rm -f $$@
	@name=$(LOG_DIR)/elab/$(call run_name,$(1)); \
	if ! TMPDIR=/tmp $(YOSYS) -q -l $$$$name.log -p "read_slang -f $(RTL_LIST) --top $(call run_top,$(1)) \
	    $(call run_slang_flags,$(1)); hierarchy -check -top $(call run_top,$(1)); proc; flatten; \
	    select -assert-none t:\$$$$dlatch t:\$$$$adlatch t:\$$$$dlatchsr; check -assert; scc -select; \
	    select -assert-none %; select -clear; opt_clean; write_rtlil $$$$name.il" > /dev/null 2>&1; then \
	  echo fail > $$@; grep -E 'ERROR|Warning' $$$$name.log | head -20; \
	elif grep -E "^  connect .*[0-9]+'[01xz]*x" $$$$name.il; then \
	  echo fail > $$@; echo "elab: $(1) has the nets above undriven or tied to x"; \
	else echo pass > $$@; fi; \
	echo "elab: $(1) $$$$(cat $$@)"
endef

$(foreach run,$(CHECK_RUNS),$(eval $(call lint_rule,$(run))))
$(foreach run,$(CHECK_RUNS),$(eval $(call elab_rule,$(run))))

lint-runs: $(LINT_STATUS)
# Start the two hr_top elaborations first, because each is a long run on one core
elab-runs: $(LOG_DIR)/elab/hr_top.status $(LOG_DIR)/elab/hr_top_reduced.status $(ELAB_STATUS)

# Count the status files of a target's runs, with a pass or a fail of a listed known issue reported
# on its own. The name of a run is its status path below the build folder (unit/variant, top/case,
# lint/<top>), which is how dv/known_issues.txt names it.
define count_status
	@passed=0; failed=0; known=0; \
	for status in $(2); do \
	  name=$${status#$(BUILD_DIR)/}; name=$${name#test/}; name=$${name#log/}; \
	  name=$${name%status}; name=$${name%[./]}; \
	  log=$$(dirname $$status)/run.log; [ "$${status%.status}" = "$$status" ] || log=$${status%.status}.log; \
	  if [ "$$(cat $$status 2> /dev/null)" = pass ]; then passed=$$((passed + 1)); \
	    case " $(KNOWN_ISSUES) " in *" $$name "*) echo "$(1): known issue passed: $$name";; esac; \
	  else \
	    case " $(KNOWN_ISSUES) " in \
	      *" $$name "*) known=$$((known + 1)); echo "$(1): known issue failed: $$name";; \
	      *) failed=$$((failed + 1)); echo "$(1): failed: $$name, see $$log"; \
	         [ $(3) -eq 0 ] || tail -n $(3) $$log 2> /dev/null;; \
	    esac; \
	  fi; \
	done; \
	if [ $$((passed + failed + known)) -eq 0 ]; then echo "$(1): no runs found"; failed=1; fi; \
	echo "$(1): $$passed passed, $$failed failed, $$known known issues"; \
	[ $$failed -eq 0 ]
endef

# Run every top in parallel, then count the status files
define check_summary
	@rm -f $(2)
	@$(MAKE) --no-print-directory -k -j$(JOBS) $(1)-runs || true
	$(call count_status,$(1),$(2),20)
endef

lint:
	$(call check_summary,lint,$(LINT_STATUS))

elab:
	$(call check_summary,elab,$(ELAB_STATUS))

.PHONY: lint-count elab-count test-count formal-count

lint-count:
	$(call count_status,lint,$(LINT_STATUS),20)

elab-count:
	$(call count_status,elab,$(ELAB_STATUS),20)

# ---------------------------------------------------------------------------
# Unit tests
#
# Every dv/unit/<name>/test.mk is a test. It sets TEST_TOP and TEST_CPP, and may set
# TEST_SOURCES (testbench files beside the design lists), TEST_FLAGS (Verilator options),
# TEST_ARGS (run-time arguments) and TEST_VARIANTS. Each variant builds and runs on its own
# with TEST_FLAGS_<variant> added.

# Compile the evaluation code, the runtime and the testbenches at -O1 and the __Slow files at -O0
# The __Slow files hold the constructors and the initial and settle code, which run once, and they
# are about 40 % of the C++ of a build.
VERILATOR_TEST_FLAGS := --cc --exe --build --assert --x-assign unique --x-initial unique \
	--prefix Vtb --build-jobs 2 -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O1 \
	-CFLAGS -I$(CURDIR)/dv/unit/common
RUN_FLAGS := +verilator+rand+reset+2 +verilator+seed+7

# Compile each generated file of a unit test on its own instead of in two groups
# A mutant row then compiles only the file that holds the changed code and takes the others from
# the cache. The angle and fft_core rows took 17 to 49 s less CPU time each, and the larger
# unit builds took up to 15 s more.
UNIT_VERILATOR_FLAGS := --output-groups 0

# Options added to every test build, called with the build's top module as the argument
EXTRA_VERILATOR_FLAGS ?=

# Cache compiled objects when ccache is present
# Every build compiles the same Verilator runtime, which is most of its compile time. Paths are
# hashed relative to the tree, so the mutant copies under build/mutants hit the same entries.
ifneq ($(shell command -v ccache 2> /dev/null),)
TEST_ENV := OBJCACHE=ccache CCACHE_DIR=$(abspath $(TEST_DIR))/ccache CCACHE_BASEDIR=$(CURDIR) \
	CCACHE_NOHASHDIR=1
endif

UNIT_TESTS := $(patsubst dv/unit/%/test.mk,%,$(wildcard dv/unit/*/test.mk))

define load_test
TEST_TOP :=
TEST_CPP :=
TEST_SOURCES :=
TEST_FLAGS :=
TEST_ARGS :=
TEST_VARIANTS := default
include dv/unit/$(1)/test.mk
$(1)_TOP := $$(TEST_TOP)
$(1)_CPP := $$(addprefix dv/unit/$(1)/,$$(TEST_CPP))
$(1)_SOURCES := $$(TEST_SOURCES)
$(1)_FLAGS := $$(TEST_FLAGS)
$(1)_ARGS := $$(TEST_ARGS)
$(1)_VARIANTS := $$(TEST_VARIANTS)
$$(foreach variant,$$(TEST_VARIANTS),$$(eval $(1)_FLAGS_$$(variant) := $$(TEST_FLAGS_$$(variant))))
$$(foreach variant,$$(TEST_VARIANTS),$$(eval TEST_FLAGS_$$(variant) :=))
endef

define test_rules
$(TEST_DIR)/$(1)/$(2)/obj/Vtb: $(RTL_SOURCES) $$($(1)_CPP) $$($(1)_SOURCES) dv/unit/$(1)/test.mk \
		$(wildcard dv/unit/common/*)
	@mkdir -p $(TEST_DIR)/$(1)/$(2)
	@echo "build: $(1)/$(2)"
	@TIMEFORMAT="build: $(1)/$(2) took %0R s, CPU %1U s user %1S s system"; \
	time MAKEFLAGS= $(TEST_ENV) $(VERILATOR) $(VERILATOR_TEST_FLAGS) --Mdir $(TEST_DIR)/$(1)/$(2)/obj -o Vtb \
		--top-module $$($(1)_TOP) $(UNIT_VERILATOR_FLAGS) $$($(1)_FLAGS) $$($(1)_FLAGS_$(2)) \
		$$(call EXTRA_VERILATOR_FLAGS,$$($(1)_TOP)) \
		-f $(RTL_LIST) -f $(SVA_LIST) $$($(1)_SOURCES) $$(abspath $$($(1)_CPP)) \
		> $(TEST_DIR)/$(1)/$(2)/build.log 2>&1 \
		|| { echo "build: $(1)/$(2) FAILED, see $(TEST_DIR)/$(1)/$(2)/build.log"; \
		     grep -E '%(Error|Warning)|error:' $(TEST_DIR)/$(1)/$(2)/build.log | head -20; exit 1; }

$(TEST_DIR)/$(1)/$(2)/status: $(TEST_DIR)/$(1)/$(2)/obj/Vtb FORCE
	@rm -f $$@
	@echo "run: $(1)/$(2)"
	@scripts/run_test.sh $(1)/$(2) $(TEST_DIR)/$(1)/$(2) ./obj/Vtb $(RUN_FLAGS) $$($(1)_ARGS)

TEST_STATUS += $(TEST_DIR)/$(1)/$(2)/status
endef

$(foreach test,$(UNIT_TESTS),$(eval $(call load_test,$(test))))
$(foreach test,$(UNIT_TESTS),$(foreach variant,$($(test)_VARIANTS),\
	$(eval $(call test_rules,$(test),$(variant)))))

# Reference model self-tests, built with the host compiler
MODEL_SOURCES := dv/model/hr_model_arith.cpp dv/model/hr_model.cpp
MODEL_HEADERS := $(wildcard dv/model/*.h)
MODEL_TESTS := arith model
MODEL_SOURCES += dv/model/hr_model_observe.cpp
MODEL_TESTS += observe

$(TEST_DIR)/model/%/selftest: dv/model/selftest_%.cpp $(MODEL_SOURCES) $(MODEL_HEADERS)
	@mkdir -p $(dir $@)
	@echo "build: model/$*"
	@$(CXX) -std=c++17 -O2 -Wall -Wextra -Werror -Idv/model -o $@ $< $(MODEL_SOURCES)

$(TEST_DIR)/model/%/status: $(TEST_DIR)/model/%/selftest FORCE
	@rm -f $@
	@echo "run: model/$*"
	@scripts/run_test.sh model/$* $(dir $@) ./selftest

TEST_STATUS += $(foreach test,$(MODEL_TESTS),$(TEST_DIR)/model/$(test)/status)

# Keep the self-test binaries between runs
.PRECIOUS: $(TEST_DIR)/model/%/selftest

# Top-level cases, which run with the unit tests
include dv/top/top.mk
TEST_STATUS += $(TOP_STATUS)

# Start the two hr_top builds first and list the longest runs ahead of the rest
# Make passes over a case whose harness is still building, so the top-level cases start only after
# every unit test has started, longest first.
LONG_RUNS := $(foreach case,full-steady-short full-doppler full-list sustained-short range-saturation raw-full \
	full-array-short raw-stress full-range,$(TOP_BUILD_DIR)/$(case)/status) \
	$(TOP_BUILD_DIR)/reduced/status $(foreach test,angle/full angle/reduced ingest_chain/default cfar/full \
	cfar/reduced aligner/default range_fft/default fft_core/default doppler/full,$(TEST_DIR)/$(test)/status)

test-runs: $(foreach run,$(LONG_RUNS),$(filter $(run),$(TEST_STATUS))) $(TEST_STATUS)

# Tests that fail on a listed known issue, by name (unit/variant or top/case)
# They still run and report, and a pass among them is printed so that the list can be cut.
KNOWN_ISSUES := $(strip $(shell sed -e 's/#.*//' dv/known_issues.txt 2> /dev/null))

test:
	@rm -f $(TEST_STATUS)
	@$(MAKE) --no-print-directory -k -j$(JOBS) test-runs || true
	$(call count_status,test,$(TEST_STATUS),0)

test-count:
	$(call count_status,test,$(TEST_STATUS),0)

FORCE:

# ---------------------------------------------------------------------------
# Mutants

.PHONY: mutants

# Run every row of dv/mutants/mutants.csv on its own copy under build/mutants with the tests' ccache
mutants:
	@python3 scripts/mutants.py run -j $(JOBS) --known "$(KNOWN_ISSUES)"

# ---------------------------------------------------------------------------
# Formal proofs
#
# Every task of every .sby file is one proof, run from the file's own folder. A task that does
# not end in PASS fails the target, so a counterexample, an error, a time-out or an undecided
# proof never counts as passed.

FORMAL_DIR := $(BUILD_DIR)/formal
FORMAL_FILES := $(wildcard dv/formal/*.sby)
# Allow every proof 3,000 s, because the run time of a proof grows steeply with the machine's load.
# In a make check at a load average of about 45 on eight cores, the aligner's lane bound took
# 1,146 s and its deadline bound passed 1,200 s without a verdict, where it took 599 s on two cores.
FORMAL_TIMEOUT ?= 3000
SBY ?= sby

FORMAL_STATUS := $(FORMAL_DIR)/formal.status

.PHONY: formal

# Run every proof in turn and write pass or fail to the status file
$(FORMAL_STATUS): FORCE
	@mkdir -p $(FORMAL_DIR)
	@rm -f $@
	@failed=0; proofs=0; \
	for file in $(FORMAL_FILES); do \
	  name=$$(basename $$file .sby); \
	  tasks=$$(awk '/^\[tasks\]/ {on = 1; next} /^\[/ {on = 0} on && NF {print $$1}' $$file); \
	  for task in $${tasks:-default}; do \
	    proofs=$$((proofs + 1)); \
	    dir=$(FORMAL_DIR)/$${name}_$$task; \
	    mode=$$(awk -v task=$$task '($$1 == task ":" && $$2 == "mode") || $$1 == "mode" {print $$NF}' $$file); \
	    depth=$$(awk -v task=$$task '($$1 == task ":" && $$2 == "depth") || $$1 == "depth" {print $$NF}' $$file); \
	    [ -n "$$tasks" ] || task=; \
	    start=$$(date +%s); \
	    (cd $$(dirname $$file) && TMPDIR=/tmp timeout $(FORMAL_TIMEOUT) $(SBY) -f -d $(CURDIR)/$$dir \
	      $$(basename $$file) $$task) > $$dir.log 2>&1; \
	    seconds=$$(( $$(date +%s) - start )); \
	    status=$$(cat $$dir/status 2> /dev/null | awk '{print $$1}'); \
	    engine=$$(sed -n 's/.*summary: engine_0 (\(.*\)) returned.*/\1/p' $$dir/logfile.txt 2> /dev/null | head -1); \
	    case $$mode in \
	      prove) reach="proved by induction";; \
	      cover) reach="covered within depth $$depth";; \
	      *) reach="depth $$depth";; \
	    esac; \
	    if [ "$$status" = PASS ]; then result=pass; else result="FAILED ($${status:-no status})"; failed=$$((failed + 1)); fi; \
	    echo "formal: $$name$${task:+/$$task}, $${engine:-no engine}, $$reach, $${seconds} s, $$result"; \
	  done; \
	done; \
	if [ $$proofs -eq 0 ]; then echo "formal: no proofs found"; echo fail > $@; exit 1; fi; \
	if [ $$failed -ne 0 ]; then echo "formal: $$failed of $$proofs proofs failed, logs in $(FORMAL_DIR)"; \
	  echo fail > $@; exit 1; fi; \
	echo "formal: all $$proofs proofs passed"; echo pass > $@

formal: $(FORMAL_STATUS)

formal-count:
	@if [ "$$(cat $(FORMAL_STATUS) 2> /dev/null)" != pass ]; then echo "formal: failed, see above"; exit 1; fi

# ---------------------------------------------------------------------------
# Run order of make ci and make check
#
# The scenes of the top-level cases come first, then the full hr_top elaboration and harness build,
# the proofs and the reduced elaboration, then the tests with the longest first, and the short lint
# and elaboration runs last. Make defers a case whose scenes are still being written until it has
# started every later target, so the scenes must be ready before the walk reaches the tests.

CI_SCENES := $(foreach case,$(TOP_CASES),$(TOP_SCENES)/$(case).stamp)
CI_FIRST := $(CI_SCENES) $(LOG_DIR)/elab/hr_top.status $(TOP_BIN)

ci-runs: $(CI_FIRST) $(LOG_DIR)/elab/hr_top_reduced.status test-runs elab-runs lint-runs
check-runs: $(CI_FIRST) $(FORMAL_STATUS) $(LOG_DIR)/elab/hr_top_reduced.status test-runs elab-runs lint-runs

# ---------------------------------------------------------------------------
# Coverage

.PHONY: coverage

COVERAGE_DIR := $(BUILD_DIR)/coverage
VERILATOR_COVERAGE ?= verilator_coverage

# Line, branch and cover-point counters, written by a final block bound into the top of each build
# The hr_top build compiles without optimization, because gcc spends over 20 minutes at -O1 on
# its coverage registration, a single function of about 33,000 calls.
COVERAGE_VERILATOR_FLAGS = --coverage-line --coverage-user +define+HR_COVERAGE_TOP=$$(1) \
	$$(if $$(filter hr_top,$$(1)),-CFLAGS -O0) \
	dv/coverage/hr_coverage_dump.sv $(CURDIR)/dv/coverage/hr_coverage_dump.cpp

# Every Verilator run of make test writes one file; the model self-tests write none
COVERAGE_DATS = $(patsubst $(BUILD_DIR)/%/status,$(COVERAGE_DIR)/%/coverage.dat,\
	$(filter-out $(TEST_DIR)/model/%,$(TEST_STATUS)))

# Run make test in its own build folder, then merge and check the counts even when a test failed
coverage:
	@rm -f $(COVERAGE_DATS)
	@$(MAKE) --no-print-directory test BUILD_DIR=$(COVERAGE_DIR) JOBS=$(JOBS) \
	  EXTRA_VERILATOR_FLAGS='$(COVERAGE_VERILATOR_FLAGS)'; tests=$$?; \
	VERILATOR_COVERAGE=$(VERILATOR_COVERAGE) $(PYTHON) scripts/coverage.py --merged $(COVERAGE_DIR)/merged.dat \
	  --exclusions dv/coverage_exclusions.txt \
	  --not-reached doc/test_plan.rst $(COVERAGE_DATS) || exit 1; \
	[ $$tests -eq 0 ] || { echo "coverage: figures above are complete, but make test failed"; exit 1; }

# ---------------------------------------------------------------------------
# Synthesis
#
# The stock OpenROAD flow synthesizes the full build on ASAP7 under build/syn. The netlist is
# then timed at the slow corner before placement, on data pins only because resets are not
# buffered yet. SYN_TOP picks one unit as top for a quicker run.

SYN_TOP ?= hr_top
# SYN_BUILD=small synthesizes hr_top at the sizes of the smoke case for the netlist tests, in a
# folder of its own. The default is the full build.
SYN_BUILD ?= full
SMALL_PARAMS := RANGE_LEN_MAX=64 KEPT_BINS_MAX=32 DOPPLER_LEN_MAX=32 TX_MAX=2 AZIMUTH_LEN_MAX=16 \
	MAP_CELLS_MAX=512 LIST_RECORDS_MAX=256
SYN_DIR := $(abspath $(BUILD_DIR))/syn$(if $(filter small,$(SYN_BUILD)),_small)
# Map each kept module on its own with the area script. ABC on the flat full build did not finish,
# and on the angle engine alone it ran out of memory.
SYN_SETTINGS ?= SYNTH_HIERARCHICAL=1 ABC_AREA=1
# Top-level parameters as NAME=VALUE pairs. Give other parameters than those of SYN_BUILD their own
# BUILD_DIR, because the netlist path does not name them.
SYN_PARAMS ?= $(if $(filter small,$(SYN_BUILD)),$(SMALL_PARAMS))
SYN_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	HR_ROOT=$(CURDIR) WORK_HOME=$(SYN_DIR) NUM_CORES=$(JOBS) DESIGN_NAME=$(SYN_TOP) $(SYN_SETTINGS) \
	$(if $(SYN_PARAMS),VERILOG_TOP_PARAMS="$(subst =, ,$(SYN_PARAMS))")

.PHONY: synth
synth:
	@if [ -z "$(FLOW_HOME)" ]; then echo "synth: FLOW_HOME is not set"; exit 1; fi
	@mkdir -p $(SYN_DIR)
	TMPDIR=/tmp $(SYN_FLOW) synth
	TMPDIR=/tmp $(SYN_FLOW) run RUN_SCRIPT=$(CURDIR)/syn/timing.tcl RUN_LOG_NAME_STEM=hr_timing
	python3 scripts/synth_report.py $(SYN_DIR) $(SYN_TOP)

# ---------------------------------------------------------------------------
# Hierarchical timing
#
# hr_top is synthesized with every unit as a black box, which leaves its own glue. Each unit
# instance is then synthesized alone with the parameters that hr_top gives it, buffered and timed
# by syn/timing.tcl, and written out as a timing model under build/hier/<model>. Last, sta times the
# glue netlist at the slow corner with the models in place of the units, so that every path
# between units is timed. A unit is synthesized again only when its own RTL or the flow settings
# are newer than its netlist, and its model is written again after that or a change of the
# timing script. HIER_LAST names the instances built after all others, HIER_ONLY limits a run to the
# instances it names, and HIER_SETTINGS adds flow settings to one instance (instance:setting).
# HIER_ABSENT names instances that the top is timed without, as black boxes, which fails the run.
# HIER_TRACE names glue pins whose paths to every endpoint they reach are each timed and listed.
# HIER_KEEP_GLUE=1 reuses the glue and instance list of an earlier run. Use it to build models in
# several runs side by side, because each run otherwise writes the glue into the same folder.

HIER_DIR := $(abspath $(BUILD_DIR))/hier
HIER_MODULES := hr_reset_sync hr_ingress hr_aligner hr_frag_map hr_conditioner hr_range_fft \
	hr_cube_writer hr_mem_port hr_doppler hr_cfar hr_angle hr_report hr_frame_seq hr_regs hr_top_events
HIER_LAST ?= u_range_fft u_doppler u_angle
HIER_ONLY ?=
HIER_SETTINGS ?=
HIER_ABSENT ?=
HIER_KEEP_GLUE ?=
HIER_TRACE ?= u_frame_seq/abort_next
HIER_GLUE := $(HIER_DIR)/top/results/asap7/hr_top/base/1_2_yosys.v
HIER_ENV = HR_HIER_DIR=$(HIER_DIR) HR_GLUE_NETLIST=$(HIER_GLUE) HR_HIER_MODULES="$(HIER_MODULES)" \
	HR_FILE_LIST=$(RTL_LIST) HR_HIER_ABSENT="$(HIER_ABSENT)" HR_HIER_TRACE="$(HIER_TRACE)"
HIER_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	HR_ROOT=$(CURDIR) NUM_CORES=$(JOBS)
HIER_TIME = /usr/bin/time -f "%e s %M kB" -o
# Name the commit of the sources before synthesis reads them, marked when they differ from it
hier_commit = commit=$$(git rev-parse --short HEAD); \
	[ -z "$$(git status --porcelain -- $(1))" ] || commit="$$commit+modified"

.PHONY: hier-timing hier-models hier-top
hier-timing: hier-models
	@$(MAKE) --no-print-directory hier-top

# Time the glue with the models as they stand, without checking them against the sources
hier-top:
	@echo "hier-timing: hr_top with the unit models"
	@libs=$$($(HIER_FLOW) DESIGN_NAME=hr_top print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p'); \
	$(HIER_ENV) HR_HIER_STEP=top HR_LIB_FILES="$$libs" HR_SDC_FILE=$(CURDIR)/syn/constraint.sdc \
	  $(HIER_TIME) $(HIER_DIR)/top/sta.time sta -no_init -no_splash -exit syn/hier_timing.tcl \
	  > $(HIER_DIR)/top/sta.log 2>&1; status=$$?; \
	if grep -q '^hier-timing:' $(HIER_DIR)/top/sta.log; then sed -n '/^hier-timing:/,$$p' $(HIER_DIR)/top/sta.log; \
	else tail -20 $(HIER_DIR)/top/sta.log; fi; exit $$status

# Synthesize the glue, list the unit instances, then build each missing or stale model
hier-models:
	@if [ -z "$(FLOW_HOME)" ]; then echo "hier-timing: FLOW_HOME is not set"; exit 1; fi
	@mkdir -p $(HIER_DIR)/top
ifeq ($(HIER_KEEP_GLUE),1)
	@[ -f $(HIER_GLUE) ] && [ -f $(HIER_DIR)/instances.txt ] || { echo "hier-timing: no glue to keep"; exit 1; }
	@echo "synth: hr_top glue kept from $$(cat $(HIER_DIR)/top/commit.txt)"
else
	@echo "synth: hr_top glue"
	@$(call hier_commit,rtl/top/hr_top.sv); \
	TMPDIR=/tmp $(HIER_TIME) $(HIER_DIR)/top/synth.time $(HIER_FLOW) WORK_HOME=$(HIER_DIR)/top DESIGN_NAME=hr_top \
	  SYNTH_HIERARCHICAL=0 ABC_AREA=1 SYNTH_BLACKBOXES="$(HIER_MODULES)" $(HIER_GLUE) \
	  > $(HIER_DIR)/top/synth.log 2>&1 || { tail -20 $(HIER_DIR)/top/synth.log; exit 1; }; \
	echo $$commit > $(HIER_DIR)/top/commit.txt
	@$(HIER_ENV) HR_HIER_STEP=list tclsh syn/hier_timing.tcl > $(HIER_DIR)/instances.txt
endif
	@last='$(foreach name,$(HIER_LAST),hr_model_$(name))'; \
	order=$$(awk -v last="$$last" 'BEGIN {split(last, names); for (i in names) late[names[i]] = 1} \
	  !($$1 in late) {print $$1} END {for (i = 1; i in names; i++) print names[i]}' $(HIER_DIR)/instances.txt); \
	for cell in $$order; do \
	  case " $(HIER_ABSENT) " in *" $${cell#hr_model_} "*) echo "model: $$cell left out"; continue;; esac; \
	  read -r cell module params <<< "$$(grep "^$$cell " $(HIER_DIR)/instances.txt)"; \
	  case " $(HIER_ONLY) " in "  " | *" $${cell#hr_model_} "*) ;; *) continue;; esac; \
	  extra=; for entry in $(HIER_SETTINGS); do \
	    [ "$${entry%%:*}" != "$${cell#hr_model_}" ] || extra="$$extra $${entry#*:}"; done; \
	  model=$(HIER_DIR)/$$cell/$$cell.lib; \
	  sources=$$(grep "^$$cell " $(HIER_DIR)/sources.txt | cut -d ' ' -f 2-); \
	  netlist=$(HIER_DIR)/$$cell/results/asap7/$$module/base/1_synth.odb; \
	  flow="$(HIER_FLOW) WORK_HOME=$(HIER_DIR)/$$cell DESIGN_NAME=$$module $(SYN_SETTINGS) $$extra"; \
	  if [ ! -f $$netlist ] || [ -n "$$(find $$sources syn/config.mk syn/constraint.sdc -newer $$netlist)" ]; then \
	    echo "synth: $$cell ($$module $$params$$extra)"; \
	    rm -rf $(HIER_DIR)/$$cell; mkdir -p $(HIER_DIR)/$$cell; \
	    $(call hier_commit,$$sources); \
	    TMPDIR=/tmp $(HIER_TIME) $(HIER_DIR)/$$cell/synth.time $$flow VERILOG_TOP_PARAMS="$$params" synth \
	      > $(HIER_DIR)/$$cell/synth.log 2>&1 || { tail -20 $(HIER_DIR)/$$cell/synth.log; exit 1; }; \
	    echo $$commit > $(HIER_DIR)/$$cell/commit.txt; \
	  elif [ -f $$model ] && [ -f $(HIER_DIR)/$$cell/$$cell.ports ] && [ $$model -nt syn/timing.tcl ] && [ $$model -nt $$netlist ]; then echo "model: $$cell up to date"; continue; fi; \
	  echo "model: $$cell"; \
	  TMPDIR=/tmp $(HIER_TIME) $(HIER_DIR)/$$cell/model.time $$flow run RUN_SCRIPT=$(CURDIR)/syn/timing.tcl \
	    RUN_LOG_NAME_STEM=hr_timing HR_TIMING_MODEL=$$model.tmp HR_MODEL_CELL=$$cell \
	    > $(HIER_DIR)/$$cell/timing.log 2>&1 || { tail -20 $(HIER_DIR)/$$cell/timing.log; exit 1; }; \
	  mv $$model.tmp $$model; \
	done

# ---------------------------------------------------------------------------
# Layout
#
# The same flow places and routes one unit under build/pnr, from synthesis to the final
# reports. The full build is too large for one run, so SYN_TOP picks the unit.

PNR_DIR := $(abspath $(BUILD_DIR))/pnr
PNR_JOBS ?= 3
# SYN_PARAMS sets the top's parameters, and a run with parameters keeps its results under a flow
# variant named after them (LOG2_MAX=4 gives LOG2_MAX4), so a module can be laid out at more than
# one size
PNR_VARIANT = $(if $(SYN_PARAMS),$(subst $(space),_,$(subst =,,$(strip $(SYN_PARAMS)))),base)
PNR_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	HR_ROOT=$(CURDIR) WORK_HOME=$(PNR_DIR) NUM_CORES=$(PNR_JOBS) DESIGN_NAME=$(SYN_TOP) ABC_AREA=1 \
	FLOW_VARIANT=$(PNR_VARIANT) $(if $(SYN_PARAMS),VERILOG_TOP_PARAMS="$(subst =, ,$(SYN_PARAMS))")
PNR_SUMMARY = $(PNR_DIR)/reports/asap7/$(SYN_TOP)/$(PNR_VARIANT)/hr_pnr_floorplan.txt
empty :=
space := $(empty) $(empty)

.PHONY: pnr pnr-floorplan pnr-check
pnr: pnr-check
	TMPDIR=/tmp $(PNR_FLOW) finish
	TMPDIR=/tmp $(PNR_FLOW) run RUN_SCRIPT=$(CURDIR)/syn/pnr_timing.tcl RUN_LOG_NAME_STEM=hr_pnr_timing
	python3 scripts/pnr_report.py $(PNR_DIR) $(SYN_TOP) $(PNR_VARIANT)

# Stop after the floorplan and place the pins on it, to check a unit's size before a full run
pnr-floorplan: pnr-check
	TMPDIR=/tmp $(PNR_FLOW) floorplan
	@rm -f $(PNR_SUMMARY)
	TMPDIR=/tmp $(PNR_FLOW) run RUN_SCRIPT=$(CURDIR)/syn/pnr_pins.tcl RUN_LOG_NAME_STEM=hr_pnr_pins
	@[ -f $(PNR_SUMMARY) ] || { echo "pnr-floorplan: $(SYN_TOP) $(PNR_VARIANT) has no floorplan summary"; exit 1; }
	@sed 's/^/pnr-floorplan: $(SYN_TOP) $(PNR_VARIANT) /' $(PNR_SUMMARY)

pnr-check:
	@if [ -z "$(FLOW_HOME)" ]; then echo "pnr: FLOW_HOME is not set"; exit 1; fi
	@if [ "$(SYN_TOP)" = hr_top ]; then echo "pnr: pick one unit with SYN_TOP=<unit>"; exit 1; fi
	@mkdir -p $(PNR_DIR)

# ---------------------------------------------------------------------------
# Gate-level tests
#
# The unit test of SYN_TOP runs on the netlist that make synth wrote for that top, with the
# platform's cell functions and the macro models of the RAM test. The netlist has the unit's default
# parameters, so only the test variant that sets the same ones runs. Signals inside the unit are
# gone from a netlist, so the testbench ties its internal cover events low and skips their check.
# With GATE_FROM=hr_top the unit is taken from the full-build netlist instead. Hierarchical
# synthesis names every kept module after its instance path, so the modules below the unit's
# instance are cut out by name and the unit's own module is renamed back to the unit name.
#
# SYN_TOP=hr_top runs the top-level case GATE_CASE (smoke by default) with the top-level testbench
# on the hr_top netlist of SYN_BUILD, normally the small build, whose sizes the case fits. The bound
# checkers and cover points of rtl/sva are not built, because the signals they watch are gone from
# the netlist. GATE_FROM=rtl builds the same harness from the RTL without the checkers at the
# same parameters, to compare with. GATE_TOP_UNITS names unit instances (u_regs, u_doppler) whose
# kept modules are cut from the hr_top netlist and run in the RTL of the rest of hr_top, for a
# netlist too large to build whole. These runs are not part of CI.

GATE_UNIT_hr_range_fft := range_fft
GATE_VARIANT_hr_range_fft := default
GATE_INSTANCE_hr_range_fft := u_range_fft
GATE_UNIT_hr_cube_writer := cube_writer
GATE_VARIANT_hr_cube_writer := default
GATE_INSTANCE_hr_cube_writer := u_cube_writer
GATE_UNIT_hr_angle := angle
GATE_VARIANT_hr_angle := full
GATE_UNIT_hr_twiddle_rom := twiddle_rom
GATE_VARIANT_hr_twiddle_rom := default
GATE_UNIT_hr_twiddle_terms_rom := twiddle_terms
GATE_VARIANT_hr_twiddle_terms_rom := default
GATE_CASE ?= smoke
GATE_UNIT_hr_top := top
GATE_VARIANT_hr_top := $(GATE_CASE)

GATE_UNIT = $(GATE_UNIT_$(SYN_TOP))
GATE_VARIANT = $(GATE_VARIANT_$(SYN_TOP))
GATE_FROM ?= $(SYN_TOP)
GATE_TOP_UNITS ?=
GATE_DIR = $(BUILD_DIR)/gate/$(SYN_TOP)_from_$(GATE_FROM)$(if $(filter small,$(SYN_BUILD)),_small)$(subst \
	$(eval) ,,$(addprefix _,$(GATE_TOP_UNITS)))
GATE_NETLIST = $(SYN_DIR)/results/asap7/$(GATE_FROM)/base/1_2_yosys.v
GATE_MODULE = \\$(SYN_TOP)\$$$(GATE_FROM)\.$(GATE_INSTANCE_$(SYN_TOP))
GATE_CELLS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
	$(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
# Verilator's build time grows much faster than the netlist on the cell models, which make every
# cell a module of primitives, UDPs and timing checks. The 184,000-cell range FFT had not left
# Verilator after 15 minutes, and 15,700 and 23,500 cells took 29 s and 70 s to lint. Yosys
# therefore flattens the netlist onto its own gates, with each cell's function taken from the
# platform's Liberty files, and leaves the macros as black boxes for the macro models.
GATE_LIBERTY = $(wildcard $(FLOW_HOME)/platforms/asap7/lib/NLDM/asap7sc7p5t_*_RVT_TT_nldm_2*.lib*)
GATE_MACRO_LIBERTY = $(wildcard $(FLOW_HOME)/platforms/asap7/lib/NLDM/fake*.lib)
GATE_FLATTEN = $(foreach lib,$(GATE_LIBERTY),read_liberty -overwrite -ignore_miss_func $(lib);) \
	$(foreach lib,$(GATE_MACRO_LIBERTY),read_liberty -lib $(lib);) \
	read_verilog $(GATE_DIR)/netlist.v; hierarchy -check -top $(SYN_TOP); flatten; opt_clean; \
	write_verilog -noattr $(GATE_DIR)/netlist_flat.v
GATE_PACKAGES = $(filter %_pkg.sv,$(shell cat $(RTL_LIST)))
# The cell models carry timing checks and UDP tables that Verilator ignores or warns about, and
# the testbench sets parameters that the netlist no longer has.
GATE_VERILATOR_FLAGS := -Wno-fatal -Wno-lint -Wno-style -Wno-PINNOTFOUND -Wno-SPECIFYIGN \
	+define+HR_GATE_LEVEL -CFLAGS -DHR_GATE_LEVEL
# Compile the model unoptimized in many small files. The range FFT's model is 340 MB of C++, and
# gcc at -Os had not finished either of its two default files after 11 minutes.
GATE_VERILATOR_FLAGS += --output-groups 64 -CFLAGS -O0 -MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_SLOW=-O0

# Design, testbench and run arguments of a unit test and of the top-level case
GATE_BUILD_unit = --top-module $($(GATE_UNIT)_TOP) $($(GATE_UNIT)_FLAGS) $($(GATE_UNIT)_FLAGS_$(GATE_VARIANT)) \
	$(GATE_PACKAGES) $(filter dv/%,$($(GATE_UNIT)_SOURCES)) dv/unit/ram/asap7_macro_models.sv \
	$(GATE_DIR)/netlist_flat.v $(abspath $($(GATE_UNIT)_CPP))
GATE_RUN_unit = $($(GATE_UNIT)_ARGS)
GATE_TOP_PARAMS = $(foreach param,$(SYN_PARAMS),-G$(param))
GATE_TOP_NETLIST = $(if $(GATE_TOP_UNITS),-f $(GATE_DIR)/units/rtl.f $(GATE_TOP_PARAMS) \
	$(foreach instance,$(GATE_TOP_UNITS),$(GATE_DIR)/units/$(instance)_flat.v),$(GATE_DIR)/netlist_flat.v)
GATE_TOP_DESIGN = $(if $(filter rtl,$(GATE_FROM)),-f $(RTL_LIST) $(GATE_TOP_PARAMS), \
	$(GATE_VERILATOR_FLAGS) dv/unit/ram/asap7_macro_models.sv $(GATE_TOP_NETLIST))
GATE_BUILD_top = --top-module hr_top -CFLAGS -I$(CURDIR)/dv/model -CFLAGS -I$(CURDIR)/$(TOP_TB_DIR) \
	$(GATE_TOP_DESIGN) $(abspath $(TOP_CPP))
GATE_RUN_top = +case=$(GATE_CASE) +scenes=$(abspath $(TOP_SCENES))
GATE_KIND = $(if $(filter hr_top,$(SYN_TOP)),top,unit)

.PHONY: gate
gate: $(if $(filter hr_top,$(SYN_TOP)),$(TOP_SCENES)/$(GATE_CASE).stamp)
	@if [ -z "$(GATE_UNIT)" ]; then echo "gate: no unit test for SYN_TOP=$(SYN_TOP)"; exit 1; fi
	@mkdir -p $(GATE_DIR)
	@if [ "$(GATE_FROM)" = rtl ]; then \
	  if [ "$(SYN_TOP)" != hr_top ]; then echo "gate: GATE_FROM=rtl is for SYN_TOP=hr_top only"; exit 1; fi; \
	  echo "design: hr_top from the RTL without checkers, parameters $(or $(SYN_PARAMS),of the full build)"; \
	  exit 0; \
	fi; \
	if [ ! -f $(GATE_NETLIST) ]; then \
	  echo "gate: missing netlist $(GATE_NETLIST), run make synth SYN_TOP=$(GATE_FROM) first"; exit 1; fi; \
	if [ -n "$(GATE_TOP_UNITS)" ]; then \
	  if [ "$(SYN_TOP)" != hr_top ]; then echo "gate: GATE_TOP_UNITS is for SYN_TOP=hr_top only"; exit 1; fi; \
	  echo "netlist: $(GATE_TOP_UNITS) from the hr_top netlist, the rest of hr_top from the RTL"; \
	  $(PYTHON) scripts/gate_units.py --netlist $(GATE_NETLIST) --out $(GATE_DIR)/units --rtl-list $(RTL_LIST) \
	    --liberty $(GATE_LIBERTY) --macro-liberty $(GATE_MACRO_LIBERTY) --yosys $(YOSYS) $(GATE_TOP_UNITS); \
	  exit; \
	fi; \
	echo "netlist: $(SYN_TOP) from the $(GATE_FROM) netlist"; \
	if [ "$(GATE_FROM)" = "$(SYN_TOP)" ]; then cp $(GATE_NETLIST) $(GATE_DIR)/netlist.v; \
	else awk -v path='$$$(GATE_FROM).$(GATE_INSTANCE_$(SYN_TOP))' \
	  '/^module / {keep = index($$0, path " ") || index($$0, path ".")} keep {print} /^endmodule/ {keep = 0}' \
	  $(GATE_NETLIST) | sed -e 's/$(GATE_MODULE) /$(SYN_TOP) /g' > $(GATE_DIR)/netlist.v; fi; \
	grep -q "^module $(SYN_TOP) *(" $(GATE_DIR)/netlist.v \
	  || { echo "netlist: no module $(SYN_TOP) in $(GATE_NETLIST)"; exit 1; }; \
	echo "flatten: $(SYN_TOP) onto the Liberty cell functions"; \
	TMPDIR=/tmp $(YOSYS) -q -l $(GATE_DIR)/flatten.log -p "$(GATE_FLATTEN)" > /dev/null \
	  || { echo "flatten: FAILED, see $(GATE_DIR)/flatten.log"; grep ERROR $(GATE_DIR)/flatten.log; exit 1; }
	@echo "build: gate $(GATE_UNIT)/$(GATE_VARIANT) from $(GATE_FROM)"
	@MAKEFLAGS= $(TEST_ENV) $(VERILATOR) $(VERILATOR_TEST_FLAGS) $(if $(filter unit,$(GATE_KIND)),$(GATE_VERILATOR_FLAGS)) \
		--Mdir $(GATE_DIR)/obj -o Vtb $(GATE_BUILD_$(GATE_KIND)) > $(GATE_DIR)/build.log 2>&1 \
		|| { echo "build: gate FAILED, see $(GATE_DIR)/build.log"; \
		     grep -E '%Error|error:' $(GATE_DIR)/build.log | head -20; exit 1; }
	@echo "run: gate $(GATE_UNIT)/$(GATE_VARIANT) from $(GATE_FROM)"
	@scripts/run_test.sh gate/$(GATE_UNIT)/$(GATE_VARIANT) $(GATE_DIR) ./obj/Vtb $(RUN_FLAGS) $(GATE_RUN_$(GATE_KIND))
	@[ "$$(cat $(GATE_DIR)/status)" = pass ]

# ---------------------------------------------------------------------------
# Netlist reset check
#
# Icarus runs the netlist that make synth wrote for SYN_TOP with the platform's cell models, in
# which every flop starts unknown, and the macro models of the RAM test. Every input is held low
# through 16 cycles of reset and after it. Every one-bit output, and every valid, ready or pulse
# vector and the interrupt-set and counter-step vectors, must be known in each of the 32 cycles
# after reset. Other wider outputs are data buses
# and are only counted. The ports are read from the top module alone, because Yosys took 5.8 GB to
# read the whole netlist of the small hr_top build. Not part of CI.

IVERILOG ?= iverilog
VVP ?= vvp
RESET_X_DIR = $(BUILD_DIR)/reset_x/$(SYN_TOP)
RESET_X_NETLIST = $(SYN_DIR)/results/asap7/$(SYN_TOP)/base/1_2_yosys.v

.PHONY: reset-x
reset-x:
	@if [ ! -f $(RESET_X_NETLIST) ]; then \
	  echo "reset-x: missing netlist $(RESET_X_NETLIST), run make synth SYN_TOP=$(SYN_TOP) first"; exit 1; fi
	@mkdir -p $(RESET_X_DIR)
	@echo "ports: $(SYN_TOP)"
	@awk '/^module / {keep = $$2 == "$(SYN_TOP)" || index($$2, "$(SYN_TOP)(") == 1} keep {print} /^endmodule/ {keep = 0}' \
	  $(RESET_X_NETLIST) > $(RESET_X_DIR)/top.v
	@TMPDIR=/tmp $(YOSYS) -q -p "read_verilog -lib $(RESET_X_DIR)/top.v; write_json $(RESET_X_DIR)/ports.json"
	@$(PYTHON) scripts/gate_ports.py $(RESET_X_DIR)/ports.json $(SYN_TOP) > $(RESET_X_DIR)/ports.svh \
	  || { cat $(RESET_X_DIR)/ports.svh; exit 1; }
	@echo "build: reset-x $(SYN_TOP)"
	@$(IVERILOG) -g2012 -o $(RESET_X_DIR)/sim -I $(RESET_X_DIR) -DHR_TOP_NAME='"$(SYN_TOP)"' \
	  -s tb_reset_x dv/gate/tb_reset_x.sv dv/unit/ram/asap7_macro_models.sv $(GATE_CELLS) \
	  $(RESET_X_NETLIST) > $(RESET_X_DIR)/build.log 2>&1 \
	  || { echo "build: reset-x FAILED, see $(RESET_X_DIR)/build.log"; \
	       grep -iE 'error' $(RESET_X_DIR)/build.log | head -20; exit 1; }
	@echo "run: reset-x $(SYN_TOP)"
	@scripts/run_test.sh reset-x/$(SYN_TOP) $(RESET_X_DIR) $(VVP) -n ./sim
	@[ "$$(cat $(RESET_X_DIR)/status)" = pass ]

# ---------------------------------------------------------------------------
# Formatting and cleanup

format-check:
	$(VERIBLE_FORMAT) --verify --inplace $(shell find rtl -name '*.sv' | sort)

clean:
	rm -rf $(TEST_DIR) $(LOG_DIR) $(TOP_BUILD_DIR)
