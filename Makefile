# Boracite-RS build and check targets

SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := help
MAKEFLAGS += --no-builtin-rules

JOBS ?= $(shell nproc)
PYTHON ?= python3

BUILD_DIR := build
RTL_F := rtl/brc.f
TOP := brc_top
MACRO_MODELS := $(sort $(wildcard dv/macros/*.sv))
MACRO_NAMES := $(basename $(notdir $(MACRO_MODELS)))
LINT_WAIVERS := rtl/lint_waivers.vlt

# The macro models share their read port through an include beside them
MACRO_INCDIR := +incdir+dv/macros

# Shipped builds
BUILDS := full one hard hardnc
full_PARAMS := -GSOFT_EN=1 -GCOMBINE_EN=1 -GSOFT_ENGINES=2
one_PARAMS := -GSOFT_EN=1 -GCOMBINE_EN=1 -GSOFT_ENGINES=1
hard_PARAMS := -GSOFT_EN=0 -GCOMBINE_EN=1
hardnc_PARAMS := -GSOFT_EN=0 -GCOMBINE_EN=0

# Full-size synthesis, and the reduced build that is laid out
SYNTH_PARAMS := -GP=8 -GOBUF_SLOTS=64
SYNTH_SDC := syn/$(TOP).sdc
PNR_PARAMS := -GP=2 -GOBUF_SLOTS=8

# Builds that tests may name: the shipped builds and the layout's reduced build
TEST_BUILDS := $(BUILDS) reduced
reduced_PARAMS := $(full_PARAMS) $(PNR_PARAMS)

VERILATOR ?= verilator
SLANG ?= slang

.PHONY: help lint test test-run coverage-report list-tests list-release-tests sim-alt elab synth pnr \
        coverage formal mutants mutants-ci release release-test format clean tool-versions sim-alt-all FORCE

help:
	@echo "Targets:"
	@echo "  lint         Verilator -Wall and slang on every build"
	@echo "  test         the CI tests (TESTS_ONLY=name runs one, of either set)"
	@echo "  release-test the long figure runs that make test leaves out"
	@echo "  release      release-test and every step outside CI, before each release"
	@echo "  sim-alt      one test in the second simulator (TEST=name)"
	@echo "  sim-alt-all  every simulation test in the second simulator"
	@echo "  sim-alt-ci   one test of each testbench and build in the second simulator"
	@echo "  elab         design rule check of every build in synthesis"
	@echo "  synth        full-size synthesis with area and slack reports"
	@echo "  mutants      mutant table run (see scripts/mutants.py)"
	@echo "  mutants-ci   mutant rows of the units in dv/mutants_units.txt"
	@echo "  coverage     all tests, then line and branch coverage of rtl/ and cover points"
	@echo "  coverage-report  coverage from the data of the last test run"
	@echo "  pnr          layout of the reduced build (PNR_PARAMS) with sign-off checks, equivalence"
	@echo "               of the routed netlist, a gate-level test and a reset from unknown state"
	@echo "  formal       formal proofs"
	@echo "  chase        Chase agreement of the soft path at scale, outside CI (CHASE_JOBS processes)"
	@echo "  adapt-figure threshold adaptation at working probe periods on the reference model, outside CI"

# ---------------------------------------------------------------------------
# Lint

LINT_DIR := $(BUILD_DIR)/lint

lint:
	@mkdir -p $(LINT_DIR)
	@status=0; \
	for build in $(BUILDS); do \
	  case $$build in \
	    full) params="$(full_PARAMS)" ;; \
	    one) params="$(one_PARAMS)" ;; \
	    hard) params="$(hard_PARAMS)" ;; \
	    hardnc) params="$(hardnc_PARAMS)" ;; \
	  esac; \
	  echo "lint: Verilator $$build ($$params)"; \
	  if $(VERILATOR) --lint-only -Wall --top-module $(TOP) $$params \
	       $(LINT_WAIVERS) -f $(RTL_F) $(MACRO_INCDIR) $(MACRO_MODELS) \
	       > $(LINT_DIR)/verilator_$$build.log 2>&1; then \
	    echo "lint: Verilator $$build clean"; \
	  else \
	    grep -E '^%(Warning|Error)' $(LINT_DIR)/verilator_$$build.log || cat $(LINT_DIR)/verilator_$$build.log; \
	    echo "lint: Verilator $$build FAILED"; status=1; \
	  fi; \
	  echo "lint: slang $$build"; \
	  if $(SLANG) -q -Werror --top $(TOP) $$params -f $(RTL_F) $(MACRO_MODELS) \
	       > $(LINT_DIR)/slang_$$build.log 2>&1 \
	     && ! grep -qE '(warning|error):' $(LINT_DIR)/slang_$$build.log; then \
	    echo "lint: slang $$build clean"; \
	  else \
	    grep -E '(warning|error):' $(LINT_DIR)/slang_$$build.log || cat $(LINT_DIR)/slang_$$build.log; \
	    echo "lint: slang $$build FAILED"; status=1; \
	  fi; \
	done; \
	exit $$status

# ---------------------------------------------------------------------------
# Tests
#
# Each dv/<area>/<unit>/test.mk adds names to TESTS and sets <name>_TB,
# <name>_TOP, <name>_ARGS, <name>_C and <name>_BUILD. A test passes when its
# binary exits 0 and its log has a line starting with PASS.

SIM_DIR := $(BUILD_DIR)/sim
SIM_LOG_DIR := $(SIM_DIR)/logs
SIM_RESULT_DIR := $(SIM_DIR)/results
KNOWN_ISSUES := dv/known_issues.txt
TEST_TIMEOUT ?= 900

TESTS :=
PYTESTS :=
RELEASE_TESTS :=
RUN_FIRST :=

# Move the registered test $(1) to the release set, and run it in CI as $(1)_short with the
# arguments $(2) in place of its own of the same names
define SHORT_RUN
RELEASE_TESTS += $(1)
TESTS += $(1)_short
$(1)_short_TB := $$($(1)_TB)
$(1)_short_TOP := $$($(1)_TOP)
$(1)_short_C := $$($(1)_C)
$(1)_short_BUILD := $$($(1)_BUILD)
$(1)_short_ARGS := $$(filter-out $(foreach a,$(2),$(firstword $(subst =, ,$(a)))=%),$$($(1)_ARGS)) $(2)
endef

include $(sort $(wildcard dv/*/test.mk dv/*/*/test.mk))

# Python checks run as tests of their own, by <name>_CMD
TESTS += $(PYTESTS)

# Tests named in RELEASE_TESTS are the long figure runs. make test leaves them out, and
# make release-test runs them alone. TESTS_ONLY may name any test.
SUITE ?= ci
ifeq ($(SUITE),release)
SUITE_TESTS := $(filter $(RELEASE_TESTS),$(TESTS))
else
SUITE_TESTS := $(filter-out $(RELEASE_TESTS),$(TESTS))
endif

ifneq ($(TESTS_ONLY),)
RUN_TESTS := $(filter $(TESTS_ONLY),$(TESTS))
else
RUN_TESTS := $(SUITE_TESTS)
endif

# Testbench tasks are not copied into every caller ahead of need, which cuts the
# C++ of the top-level testbench by a fifth
VERILATOR_SIM_FLAGS := --binary --timing --assert -Wno-lint -Wno-style \
                       --timescale 1ns/1ps --x-assign unique --x-initial unique \
                       -fno-inline-funcs-eager --build-jobs $(JOBS) +incdir+rtl/include $(MACRO_INCDIR)

# The simulator joins its C++ into as many files as it has build jobs unless
# SIM_GROUPS is set. The mutant runner sets it, so that a copy recompiles only the
# few files that hold the changed module and takes the rest from the compiler cache.
#
# The top-level testbench is always joined into SIM_TOP_GROUPS files. Joined for two
# build jobs, it gives two files of about 40 MB, and the compiler took over 20 minutes
# of processor time and 3.6 GB of memory on one of them at -O1.
SIM_GROUPS ?=
SIM_TOP_GROUPS ?= 16
sim_groups = $(or $(SIM_GROUPS),$(if $(filter tb_brc_top.%,$(1)),$(SIM_TOP_GROUPS)))

# C++ optimization of each testbench build. Compile time dominates the short
# tests, so their builds use -O0, which takes about a third of the time of -O1.
# The builds with long runs compile their evaluation code at -O1. Set-up code,
# such as the registration of every coverage point, stays at -O0 in all builds.
SIM_O1_BUILDS := tb_brc_top.full tb_brc_top.one tb_brc_interp.full tb_brc_hdd_core.full tb_brc_hdd.full \
                 tb_brc_sched.full tb_brc_sched_soft.full tb_brc_sched_soft.one tb_brc_sel.full tb_brc_sel.one
sim_opt = $(foreach v,OPT_FAST OPT_GLOBAL,-MAKEFLAGS $(v)=$(if $(filter $(1),$(SIM_O1_BUILDS)),-O1,-O0))

# Every test build collects line, branch and cover-point data unless COVERAGE=0.
# Each test writes its points to its own file, and a test that ends in $fatal
# still writes them through dv/coverage_fatal.cpp.
#
# The counters that coverage adds keep the simulator from splitting
# combinational blocks, so it reports loops that are not in the design.
# Lint runs without them and still catches real loops.
COVERAGE ?= 1
ifeq ($(COVERAGE),1)
VERILATOR_SIM_FLAGS += --coverage-line --coverage-user -Wno-UNOPTFLAT -CFLAGS -DVL_USER_FATAL \
                       dv/coverage_off.vlt
COV_C := dv/coverage_fatal.cpp
cov_args = +verilator+coverage+file+$(SIM_LOG_DIR)/$(1).dat
endif

# Compiler cache for the simulator's C++, shared by every build of this tree
# and by the mutant copies below it
ifneq ($(shell command -v ccache 2> /dev/null),)
export OBJCACHE ?= ccache
export CCACHE_DIR ?= $(CURDIR)/$(BUILD_DIR)/ccache
export CCACHE_BASEDIR ?= $(CURDIR)
export CCACHE_NOHASHDIR ?= 1
export CCACHE_SLOPPINESS ?= pch_defines,time_macros,include_file_mtime,include_file_ctime
export CCACHE_MAXSIZE ?= 3G
endif

test_build = $(or $($(1)_BUILD),full)
test_key = $($(1)_TOP).$(call test_build,$(1))
test_seed = $(or $(patsubst +seed=%,%,$(filter +seed=%,$($(1)_ARGS))),1)
RUN_SIM_TESTS := $(filter-out $(PYTESTS),$(RUN_TESTS))
RUN_PY_TESTS := $(filter $(PYTESTS),$(RUN_TESTS))
SIM_KEYS := $(sort $(foreach t,$(RUN_SIM_TESTS),$(call test_key,$(t))))

# -G options of a build that a testbench top declares as parameters
top_file = $(shell grep -rlE '^\s*module\s+$(1)\b' dv rtl 2>/dev/null)
declares_param = $(shell grep -lE '^\s*parameter\b[^;]*\b$(2)\s*=' /dev/null $(call top_file,$(1)))
tb_params = $(foreach p,$($(2)_PARAMS),$(if $(call declares_param,$(1),$(word 1,$(subst =, ,$(p:-G%=%)))),$(p)))

# Compile one testbench build; a failed build is recorded, not fatal, so
# that the other tests still run. The precompiled headers are deleted once
# the simulator links, because they take nine tenths of a build folder's
# disk space, and the compiler cache gives them back when the build is redone.
# The reference model is compiled once, at -O2, and linked into every build that
# calls it, because the soft tests spend much of their time in it and the -O0
# builds would otherwise run it unoptimized. It stays C++, as the simulator's own
# compile of it was.
MODEL_SRC := dv/model/brc_model.c
MODEL_OBJ := $(SIM_DIR)/model/brc_model.o
SIM_CXX ?= c++

$(MODEL_OBJ): $(MODEL_SRC) dv/model/brc_model.h
	@mkdir -p $(@D)
	@$(OBJCACHE) $(SIM_CXX) -x c++ -O2 -c -o $@ $<

sim_sources = $(foreach c,$(1),$(if $(filter $(MODEL_SRC),$(c)),$(CURDIR)/$(MODEL_OBJ),$(c)))

define SIM_BUILD_RULE
$(SIM_DIR)/$(1)/build.status: FORCE $(if $(filter $(MODEL_SRC),$(3)),$(MODEL_OBJ))
	@mkdir -p $(SIM_DIR)/$(1) $(SIM_LOG_DIR)
	@echo "build: $(1)"
	@if [ -z "$(filter $(patsubst .%,%,$(suffix $(1))),$(TEST_BUILDS))" ]; then \
	  echo "build $(patsubst .%,%,$(suffix $(1))) unknown" > $$@; exit 0; fi
	@start=$$$$(date +%s); \
	if $(VERILATOR) $(VERILATOR_SIM_FLAGS) $(call sim_opt,$(1)) \
	     $(if $(call sim_groups,$(1)),--output-groups $(call sim_groups,$(1))) \
	     --top-module $(basename $(1)) \
	     $(call tb_params,$(basename $(1)),$(patsubst .%,%,$(suffix $(1)))) \
	     --Mdir $(SIM_DIR)/$(1) -o sim -f $(2) $(call sim_sources,$(3)) $(COV_C) \
	     $(foreach c,$(3),-CFLAGS -I$(CURDIR)/$(dir $(c))) \
	     > $(SIM_LOG_DIR)/build_$(1).log 2>&1; then \
	  echo ok > $$@; \
	  rm -f $(SIM_DIR)/$(1)/*.gch; \
	  echo "build: $(1) done in $$$$(($$$$(date +%s) - start)) s"; \
	else \
	  echo "build failed, see $(SIM_LOG_DIR)/build_$(1).log" > $$@; \
	  echo "build: $(1) FAILED (see $(SIM_LOG_DIR)/build_$(1).log)"; \
	fi
endef

# Run one test and record PASS or FAIL with a reason
define SIM_RUN_RULE
$(SIM_RESULT_DIR)/$(1): $(SIM_DIR)/$(call test_key,$(1))/build.status FORCE
	@mkdir -p $(SIM_RESULT_DIR) $(SIM_LOG_DIR)
	@log=$(SIM_LOG_DIR)/$(1).log; \
	if [ "$$$$(cat $$<)" != ok ]; then \
	  echo "FAIL $$$$(cat $$<)" > $$@; \
	  echo "ran: $(1) $$$$(cat $$@)"; \
	else \
	  rc=0; start=$$$$(date +%s); \
	  rm -f $(SIM_LOG_DIR)/$(1).dat; \
	  timeout $(TEST_TIMEOUT) $(SIM_DIR)/$(call test_key,$(1))/sim $($(1)_ARGS) $(call cov_args,$(1)) \
	    +verilator+seed+$(call test_seed,$(1)) +verilator+rand+reset+2 \
	    > $$$$log 2>&1 || rc=$$$$?; \
	  if [ $$$$rc -eq 124 ]; then echo "FAIL timeout after $(TEST_TIMEOUT) s" > $$@; \
	  elif [ $$$$rc -ne 0 ]; then echo "FAIL exit code $$$$rc" > $$@; \
	  elif ! grep -qE '^PASS\b' $$$$log; then echo "FAIL no PASS line" > $$@; \
	  else echo "PASS" > $$@; fi; \
	  echo "ran: $(1) $$$$(cat $$@) ($$$$(($$$$(date +%s) - start)) s)"; \
	fi
endef

# Run one Python check; it passes when it exits 0
define PY_RUN_RULE
$(SIM_RESULT_DIR)/$(1): FORCE
	@mkdir -p $(SIM_RESULT_DIR) $(SIM_LOG_DIR)
	@log=$(SIM_LOG_DIR)/$(1).log; \
	rc=0; \
	timeout $(TEST_TIMEOUT) $($(1)_CMD) > $$$$log 2>&1 || rc=$$$$?; \
	if [ $$$$rc -eq 124 ]; then echo "FAIL timeout after $(TEST_TIMEOUT) s" > $$@; \
	elif [ $$$$rc -ne 0 ]; then echo "FAIL exit code $$$$rc" > $$@; \
	else echo "PASS" > $$@; fi; \
	echo "ran: $(1) $$$$(cat $$@)"
endef

$(foreach k,$(SIM_KEYS),$(eval $(call SIM_BUILD_RULE,$(k),$(firstword $(foreach t,$(RUN_SIM_TESTS),$(if $(filter $(k),$(call test_key,$(t))),$($(t)_TB)))),$(sort $(foreach t,$(RUN_SIM_TESTS),$(if $(filter $(k),$(call test_key,$(t))),$($(t)_C)))))))
$(foreach t,$(RUN_SIM_TESTS),$(eval $(call SIM_RUN_RULE,$(t))))
$(foreach t,$(RUN_PY_TESTS),$(eval $(call PY_RUN_RULE,$(t))))

# Start the top-level builds and the runs named in RUN_FIRST ahead of the rest, so that
# the short unit tests fill the end of the run on every core. A test.mk adds its longest
# runs to RUN_FIRST. make test compiles the reference model before, because the builds
# that wait for it would otherwise start after every build that does not.
top_level_tests = $(foreach t,$(1),$(if $(filter tb_brc_top,$($(t)_TOP)),$(t)))
RUN_ORDER := $(foreach t,$(RUN_FIRST),$(filter $(t),$(RUN_TESTS))) \
             $(filter-out $(RUN_FIRST),$(call top_level_tests,$(RUN_TESTS))) \
             $(filter-out $(RUN_FIRST) $(call top_level_tests,$(RUN_TESTS)),$(RUN_TESTS))

test-run: $(addprefix $(SIM_RESULT_DIR)/,$(RUN_ORDER))

test:
	@rm -rf $(SIM_RESULT_DIR)
	@if [ -n "$(TESTS_ONLY)" ] && [ -z "$(RUN_TESTS)" ]; then \
	  echo "test: no test named $(TESTS_ONLY)"; echo "0 passed, 1 failed"; exit 1; fi
	@if [ -z "$(RUN_TESTS)" ]; then echo "test: no test found"; echo "0 passed, 1 failed"; exit 1; fi
	@$(if $(filter $(MODEL_SRC),$(foreach t,$(RUN_SIM_TESTS),$($(t)_C))),$(MAKE) --no-print-directory $(MODEL_OBJ) || true)
	@$(MAKE) --no-print-directory -j $(JOBS) test-run || true
	@passed=0; failed=0; known=""; \
	for t in $(RUN_TESTS); do \
	  result=$$(cat $(SIM_RESULT_DIR)/$$t 2>/dev/null || echo "FAIL no result"); \
	  reason=$$(awk -v name=$$t '$$1 == name { $$1 = ""; sub(/^ /, ""); print; exit }' $(KNOWN_ISSUES) 2>/dev/null || true); \
	  if [ -n "$$reason" ]; then \
	    known="$$known$$(printf '  %-28s %s (known issue: %s)' $$t "$$result" "$$reason")"$$'\n'; \
	    continue; \
	  fi; \
	  printf '%-30s %s\n' $$t "$$result"; \
	  case "$$result" in PASS) passed=$$((passed + 1)) ;; *) failed=$$((failed + 1)) ;; esac; \
	done; \
	if [ -n "$$known" ]; then echo "Known issues, not counted:"; printf '%s' "$$known"; fi; \
	echo "$$passed passed, $$failed failed"; \
	if [ $$failed -gt 0 ] || [ $$passed -eq 0 ]; then exit 1; fi

# One line a test: name, testbench list, top, build, C sources, arguments
list-tests:
	@$(foreach t,$(TESTS),printf '%s\t%s\t%s\t%s\t%s\t%s\n' '$(t)' '$($(t)_TB)' '$($(t)_TOP)' '$(call test_build,$(t))' '$($(t)_C)' '$($(t)_ARGS)';)

# The long figure runs, which make test leaves out
list-release-tests:
	@$(foreach t,$(filter $(RELEASE_TESTS),$(TESTS)),echo '$(t)';)

# ---------------------------------------------------------------------------
# Mutants

mutants:
	$(PYTHON) scripts/mutants.py --run

mutants-ci:
	$(PYTHON) scripts/mutants.py --run --units-file dv/mutants_units.txt --baseline-from $(SIM_DIR)

# ---------------------------------------------------------------------------
# Release
#
# Everything that CI leaves out, run before each release: the long figure runs, every mutant
# row, every test in the second simulator, Chase agreement at scale, the adaptation figure,
# full-size synthesis and the layout. A failed step does not stop the steps after it.

RELEASE_STEPS := release-test mutants sim-alt-all chase adapt-figure synth pnr

release-test:
	@$(MAKE) --no-print-directory test SUITE=release

release:
	@failed=""; \
	for step in $(RELEASE_STEPS); do \
	  echo "release: make $$step"; start=$$(date +%s); \
	  if $(MAKE) --no-print-directory $$step; then \
	    echo "release: make $$step passed in $$(($$(date +%s) - start)) s"; \
	  else \
	    echo "release: make $$step FAILED after $$(($$(date +%s) - start)) s"; failed="$$failed $$step"; \
	  fi; \
	done; \
	if [ -n "$$failed" ]; then echo "release: failed:$$failed"; exit 1; fi; \
	echo "release: every step passed"

# ---------------------------------------------------------------------------
# Coverage
#
# Line and branch coverage of rtl/ and the testbench cover points, from the data
# that the last test run wrote. Exclusions, each with its reason, are in
# COV_EXCLUSIONS. The coverage target runs the tests first; coverage-report only
# reads what the last run of make test left.

COV_DIR := $(BUILD_DIR)/cov
COV_EXCLUSIONS := dv/coverage_exclusions.txt
COV_MIN ?= 90
VERILATOR_COVERAGE ?= verilator_coverage

coverage:
	@rc=0; $(MAKE) --no-print-directory test || rc=$$?; \
	$(MAKE) --no-print-directory coverage-report || rc=1; \
	exit $$rc

coverage-report:
	@if [ "$(COVERAGE)" != 1 ]; then echo "coverage: COVERAGE=0 builds write no data"; exit 1; fi
	@if [ -z "$(RUN_SIM_TESTS)" ]; then echo "coverage: no simulation test found"; exit 1; fi
	@rm -rf $(COV_DIR)
	@mkdir -p $(COV_DIR)
	@dats=""; missing=""; \
	for t in $(RUN_SIM_TESTS); do \
	  if [ -f $(SIM_LOG_DIR)/$$t.dat ]; then dats="$$dats $(SIM_LOG_DIR)/$$t.dat"; else missing="$$missing $$t"; fi; \
	done; \
	if [ -z "$$dats" ]; then echo "coverage: no test wrote coverage data; run make test first"; exit 1; fi; \
	if [ -n "$$missing" ]; then echo "coverage: no data from:$$missing"; fi; \
	echo "coverage: merging $$(echo $$dats | wc -w) data files"; \
	if ! $(VERILATOR_COVERAGE) --write $(COV_DIR)/merged.dat $$dats > $(COV_DIR)/merge.log 2>&1; then \
	  cat $(COV_DIR)/merge.log; echo "coverage: merge FAILED"; exit 1; fi; \
	if ! $(VERILATOR_COVERAGE) --annotate $(COV_DIR)/annotated --annotate-min 1 \
	     $(COV_DIR)/merged.dat > $(COV_DIR)/annotate.log 2>&1; then \
	  cat $(COV_DIR)/annotate.log; echo "coverage: annotation FAILED"; exit 1; fi
	@$(PYTHON) scripts/coverage_report.py --data $(COV_DIR)/merged.dat \
	  --exclusions $(COV_EXCLUSIONS) --results $(SIM_RESULT_DIR) --data-dir $(SIM_LOG_DIR) \
	  --tests "$(RUN_SIM_TESTS)" --known-issues $(KNOWN_ISSUES) --min $(COV_MIN) \
	  --annotated $(COV_DIR)/annotated --build-root $(SIM_DIR) --out $(COV_DIR)/coverage.txt

# ---------------------------------------------------------------------------
# Formal proofs

include dv/formal/formal.mk
include dv/model/adapt.mk

formal: formal-sched formal-sel

# ---------------------------------------------------------------------------
# Formatting

SV_SOURCES := $(shell find rtl dv -name '*.sv' -o -name '*.svh' 2>/dev/null | grep -v '_rom_pkg\.sv$$')

format:
	verible-verilog-format --inplace $(SV_SOURCES)

clean:
	rm -rf $(BUILD_DIR)

FORCE:

# Tool commands and their recipes for elab, synth and sim-alt
include tools/tools.mk
