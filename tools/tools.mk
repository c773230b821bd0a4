# Tool commands and the recipes that call them
#
# Included by the top-level Makefile, which provides RTL_F, TOP, BUILDS,
# <build>_PARAMS, SYNTH_PARAMS, MACRO_MODELS, MACRO_NAMES, BUILD_DIR, JOBS and
# the test variables of dv/*/*/test.mk.

GATESYN ?= gatesyn
POPPY ?= poppy
LAYPNR ?= laypnr
EQCHECK ?= eqcheck

ASAP7_DIR = $(FLOW_HOME)/platforms/asap7
ASAP7_LIB_DIR = $(ASAP7_DIR)/lib/NLDM

# Slow-corner RVT standard cells, then the macros
ASAP7_WC_LIBS = \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
ASAP7_MACRO_LIBS = $(foreach m,$(MACRO_NAMES),$(ASAP7_LIB_DIR)/$(m).lib)
ASAP7_DONT_USE = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

GATESYN_BLACKBOXES = $(foreach m,$(MACRO_MODELS),--ours $(m) --blackbox $(basename $(notdir $(m))))

ELAB_DIR = $(BUILD_DIR)/elab
SYNTH_DIR = $(BUILD_DIR)/synth
SIM_ALT_DIR = $(BUILD_DIR)/sim-alt

# Stop with a clear message while files of the design list are missing
define check_design_files
	@missing=""; \
	for f in $$(grep -vE '^\s*(\+|-|//|#|$$)' $(RTL_F)); do \
	  [ -f "$$f" ] || missing="$$missing $$f"; \
	done; \
	if [ -n "$$missing" ]; then \
	  echo "$(1): the design does not elaborate yet, missing:$$missing"; exit 1; \
	fi
endef

# Design rule check of each build: latches, loops, undriven and multiply driven nets
elab:
	$(call check_design_files,elab)
	@mkdir -p $(ELAB_DIR)
	@status=0; \
	for build in $(BUILDS); do \
	  case $$build in \
	    full) params="$(full_PARAMS)" ;; \
	    hard) params="$(hard_PARAMS)" ;; \
	    hardnc) params="$(hardnc_PARAMS)" ;; \
	  esac; \
	  echo "elab: $$build ($$params)"; \
	  if $(GATESYN) lint --top $(TOP) --rules chip --no-latches $$params \
	       $(GATESYN_BLACKBOXES) -f $(RTL_F) > $(ELAB_DIR)/$$build.log 2>&1; then \
	    grep -E '^(Warning|Error)' $(ELAB_DIR)/$$build.log || true; \
	    echo "elab: $$build clean"; \
	  else \
	    grep -E '^(Warning|Error|ERROR)' $(ELAB_DIR)/$$build.log || cat $(ELAB_DIR)/$$build.log; \
	    echo "elab: $$build FAILED (log in $(ELAB_DIR)/$$build.log)"; status=1; \
	  fi; \
	done; \
	exit $$status

# Full-size synthesis at the slow corner
synth:
	@if [ -z "$(FLOW_HOME)" ] || [ ! -d "$(ASAP7_LIB_DIR)" ]; then \
	  echo "synth: FLOW_HOME must point to OpenROAD-flow-scripts with the asap7 platform"; exit 1; fi
	$(call check_design_files,synth)
	@mkdir -p $(SYNTH_DIR)
	@echo "synth: $(TOP) $(SYNTH_PARAMS)"
	@SYNTH_TOP=$(TOP) SYNTH_FILE_LIST=$(RTL_F) SYNTH_SDC=$(SYNTH_SDC) \
	  SYNTH_PARAMS="$(patsubst -G%,%,$(SYNTH_PARAMS))" \
	  SYNTH_LIBS="$(ASAP7_WC_LIBS) $(ASAP7_MACRO_LIBS)" \
	  SYNTH_DONT_USE="$(ASAP7_DONT_USE)" SYNTH_RESETS=rst_ni SYNTH_THREADS=$(JOBS) \
	  SYNTH_OUT_DIR=$(SYNTH_DIR) \
	  $(GATESYN) tools/synth.tcl 2>&1 | tee $(SYNTH_DIR)/synth.log
	@grep -q '^worst_setup_slack_ps ' $(SYNTH_DIR)/summary.txt || \
	  { echo "synth: no slack in $(SYNTH_DIR)/summary.txt"; exit 1; }
	@cat $(SYNTH_DIR)/summary.txt

# One test in the second simulator, four-state from unknown initial values
sim-alt:
	@if [ -z "$(TEST)" ] || [ -z "$($(TEST)_TB)" ]; then \
	  echo "sim-alt: TEST=name must name a test of dv/*/*/test.mk"; exit 1; fi
	@mkdir -p $(SIM_ALT_DIR)/cache
	@top=$($(TEST)_TOP); build=$(or $($(TEST)_BUILD),full); \
	gparams="$(call tb_params,$($(TEST)_TOP),$(or $($(TEST)_BUILD),full))"; \
	seed=$(or $(patsubst +seed=%,%,$(filter +seed=%,$($(TEST)_ARGS))),1); \
	log=$(SIM_ALT_DIR)/$(TEST).log; \
	echo "sim-alt: $(TEST) ($$top, $$build, seed $$seed)"; \
	rc=0; \
	timeout $(TEST_TIMEOUT) $(POPPY) sim -f $($(TEST)_TB) $($(TEST)_C) +incdir+rtl/include \
	  --top $$top $$gparams --seed $$seed --timescale 1ns/1ps --cache $(SIM_ALT_DIR)/cache \
	  $($(TEST)_ARGS) > $$log 2>&1 || rc=$$?; \
	if [ $$rc -ne 0 ]; then echo "sim-alt: $(TEST) FAIL exit code $$rc (log in $$log)"; exit 1; fi; \
	if ! grep -qE '^PASS\b' $$log; then echo "sim-alt: $(TEST) FAIL no PASS line (log in $$log)"; exit 1; fi; \
	echo "sim-alt: $(TEST) PASS"

# Every simulation test in the second simulator, one after another
SIM_ALT_TESTS = $(filter-out $(PYTESTS),$(TESTS))

sim-alt-all:
	@passed=0; failed=0; \
	for t in $(SIM_ALT_TESTS); do \
	  if $(MAKE) --no-print-directory sim-alt TEST=$$t > /dev/null 2>&1; then \
	    printf '%-30s PASS\n' $$t; passed=$$((passed + 1)); \
	  else \
	    printf '%-30s FAIL (log in $(SIM_ALT_DIR)/%s.log)\n' $$t $$t; failed=$$((failed + 1)); \
	  fi; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	if [ $$failed -gt 0 ] || [ $$passed -eq 0 ]; then exit 1; fi

# Versions of the tools that the flow calls
tool-versions:
	@for tool in $(VERILATOR) $(SLANG) $(GATESYN) $(POPPY); do \
	  command -v $$tool > /dev/null || { echo "missing tool: $$tool"; exit 1; }; \
	done
	@$(VERILATOR) --version
	@$(SLANG) --version
	@$(GATESYN) --version
	@$(POPPY) --version
	@$(LAYPNR) -version 2>/dev/null || echo "$(LAYPNR): not found"
	@$(EQCHECK) --version 2>/dev/null || echo "$(EQCHECK): not found"

# Reduced-size layout: synthesis, then the stock flow with laypnr as its OpenROAD
PNR_DIR = $(BUILD_DIR)/pnr
PNR_EXE ?= $(shell command -v $(LAYPNR))

pnr:
	@if [ -z "$(FLOW_HOME)" ] || [ ! -f "$(FLOW_HOME)/Makefile" ]; then \
	  echo "pnr: FLOW_HOME must point to OpenROAD-flow-scripts"; exit 1; fi
	@if [ -z "$(PNR_EXE)" ]; then echo "pnr: $(LAYPNR) not found"; exit 1; fi
	$(call check_design_files,pnr)
	@mkdir -p $(PNR_DIR)/synth
	@echo "pnr: synthesis of $(TOP) $(PNR_PARAMS)"
	@SYNTH_TOP=$(TOP) SYNTH_FILE_LIST=$(RTL_F) SYNTH_SDC=$(SYNTH_SDC) \
	  SYNTH_PARAMS="$(patsubst -G%,%,$(PNR_PARAMS))" \
	  SYNTH_LIBS="$(ASAP7_WC_LIBS) $(ASAP7_MACRO_LIBS)" \
	  SYNTH_DONT_USE="$(ASAP7_DONT_USE)" SYNTH_RESETS=rst_ni SYNTH_THREADS=$(JOBS) \
	  SYNTH_OUT_DIR=$(PNR_DIR)/synth \
	  $(GATESYN) tools/synth.tcl > $(PNR_DIR)/synth/synth.log 2>&1 || \
	  { tail -20 $(PNR_DIR)/synth/synth.log; echo "pnr: synthesis FAILED"; exit 1; }
	@cat $(PNR_DIR)/synth/summary.txt
	@macros="$$(grep -ohE '^\s*fake(ram7|regfile)_[0-9x]+' $(PNR_DIR)/synth/$(TOP).v | sort -u | tr -d ' ' | tr '\n' ' ')"; \
	echo "pnr: macros $${macros:-none}"; \
	echo "pnr: layout (log in $(PNR_DIR)/flow.log)"; \
	$(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(CURDIR)/$(PNR_DIR)/flow \
	  OPENROAD_EXE=$(PNR_EXE) NUM_CORES=$(JOBS) \
	  SYNTH_NETLIST_FILES=$(CURDIR)/$(PNR_DIR)/synth/$(TOP).v BRC_MACROS="$$macros" \
	  > $(PNR_DIR)/flow.log 2>&1 || \
	  { tail -30 $(PNR_DIR)/flow.log; echo "pnr: layout FAILED"; exit 1; }
	@echo "pnr: sign-off checks (routing, DRC, corners) and the equivalence check are not set up yet"; exit 1
