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
SIM_ALT_CACHE ?= $(SIM_ALT_DIR)/cache

sim-alt:
	@if [ -z "$(TEST)" ] || [ -z "$($(TEST)_TB)" ]; then \
	  echo "sim-alt: TEST=name must name a test of dv/*/*/test.mk"; exit 1; fi
	@mkdir -p $(SIM_ALT_CACHE)
	@top=$($(TEST)_TOP); build=$(or $($(TEST)_BUILD),full); \
	gparams="$(call tb_params,$($(TEST)_TOP),$(or $($(TEST)_BUILD),full))"; \
	seed=$(or $(patsubst +seed=%,%,$(filter +seed=%,$($(TEST)_ARGS))),1); \
	log=$(SIM_ALT_DIR)/$(TEST).log; \
	echo "sim-alt: $(TEST) ($$top, $$build, seed $$seed)"; \
	rc=0; \
	timeout $(TEST_TIMEOUT) $(POPPY) sim -f $($(TEST)_TB) $($(TEST)_C) +incdir+rtl/include \
	  --top $$top $$gparams --seed $$seed --timescale 1ns/1ps --cache $(SIM_ALT_CACHE) \
	  $($(TEST)_ARGS) > $$log 2>&1 || rc=$$?; \
	if [ $$rc -ne 0 ]; then echo "sim-alt: $(TEST) FAIL exit code $$rc (log in $$log)"; exit 1; fi; \
	if ! grep -qE '^PASS\b' $$log; then echo "sim-alt: $(TEST) FAIL no PASS line (log in $$log)"; exit 1; fi; \
	echo "sim-alt: $(TEST) PASS"

# Every simulation test in the second simulator, JOBS at a time. Each test keeps
# its own compile cache, so parallel runs never write one cache together.
SIM_ALT_TESTS = $(filter-out $(PYTESTS),$(TESTS))
SIM_ALT_RESULT_DIR = $(SIM_ALT_DIR)/results

$(SIM_ALT_RESULT_DIR)/%: FORCE
	@mkdir -p $(SIM_ALT_RESULT_DIR)
	@if $(MAKE) --no-print-directory sim-alt TEST=$* SIM_ALT_CACHE=$(SIM_ALT_DIR)/cache/$* \
	     > /dev/null 2>&1; then echo PASS > $@; else echo FAIL > $@; fi; \
	echo "sim-alt: $* $$(cat $@)"

sim-alt-run: $(addprefix $(SIM_ALT_RESULT_DIR)/,$(SIM_ALT_TESTS))

sim-alt-all:
	@rm -rf $(SIM_ALT_RESULT_DIR)
	@$(MAKE) --no-print-directory -j $(JOBS) sim-alt-run
	@passed=0; failed=0; \
	for t in $(SIM_ALT_TESTS); do \
	  result=$$(cat $(SIM_ALT_RESULT_DIR)/$$t 2>/dev/null || echo "FAIL no result"); \
	  case "$$result" in \
	    PASS) printf '%-30s PASS\n' $$t; passed=$$((passed + 1)) ;; \
	    *) printf '%-30s %s (log in $(SIM_ALT_DIR)/%s.log)\n' $$t "$$result" $$t; failed=$$((failed + 1)) ;; \
	  esac; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	if [ $$failed -gt 0 ] || [ $$passed -eq 0 ]; then exit 1; fi

# One test of each testbench and build, and the top-level scenarios of each
# feature, for the check of every landing
SIM_ALT_KEYS = $(sort $(foreach t,$(SIM_ALT_TESTS),$(call test_key,$(t))))
SIM_ALT_CI_EXTRA = top_soft_latency top_enc_loop top_combine_two_reads top_reg_reset_first \
                   top_mixed_apply
SIM_ALT_CI_TESTS = $(sort $(foreach k,$(SIM_ALT_KEYS),$(firstword $(foreach t,$(SIM_ALT_TESTS),$(if $(filter $(k),$(call test_key,$(t))),$(t))))) \
  $(filter $(SIM_ALT_CI_EXTRA),$(SIM_ALT_TESTS)))

sim-alt-ci:
	@$(MAKE) --no-print-directory sim-alt-all SIM_ALT_TESTS="$(SIM_ALT_CI_TESTS)"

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

# Reduced-size layout: synthesis, the stock flow with laypnr as its OpenROAD,
# sign-off figures, equivalence of the routed netlist, a gate-level test and a
# reset from unknown state. Each step stops the target when it fails.
PNR_DIR = $(BUILD_DIR)/pnr
PNR_EXE ?= $(shell command -v $(LAYPNR))
PNR_FLOW_DIR = $(PNR_DIR)/flow
PNR_RESULTS = $(PNR_FLOW_DIR)/results/asap7/$(TOP)/base
PNR_NETLIST = $(PNR_DIR)/synth/$(TOP).v
PNR_EQ_DIR = $(PNR_DIR)/eq
PNR_GLS_DIR = $(PNR_DIR)/gls
PNR_TEST ?= hard_b2b
PNR_RESET_TB = dv/gate/tb_reset_x.sv
PNR_TIMEOUT ?= 3600

# Parameters of the layout build, for the netlist header and the testbench
PNR_GLS_PARAMS = $(full_PARAMS) $(PNR_PARAMS)
empty :=
space := $(empty) $(empty)
comma := ,
PNR_PARAM_DECLS = $(subst ~, ,$(subst $(space),$(comma)$(space),$(strip \
  $(foreach p,$(patsubst -G%,%,$(PNR_GLS_PARAMS)),parameter~$(p)))))

PNR_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(CURDIR)/$(PNR_FLOW_DIR) \
  OPENROAD_EXE=$(PNR_EXE) NUM_CORES=$(JOBS) \
  SYNTH_NETLIST_FILES=$(CURDIR)/$(PNR_NETLIST) BRC_MACROS="$$(cat $(PNR_DIR)/synth/macros.txt)"

ASAP7_CELL_MODELS = $(sort $(wildcard $(ASAP7_DIR)/verilog/stdcell/*RVT*.v)) $(ASAP7_DIR)/verilog/stdcell/empty.v

.PHONY: sim-alt-ci pnr pnr-synth pnr-layout pnr-signoff pnr-eqcheck pnr-gls pnr-reset

pnr:
	@start=$$(date +%s); \
	for step in pnr-synth pnr-layout pnr-signoff pnr-eqcheck pnr-gls pnr-reset; do \
	  t0=$$(date +%s); \
	  $(MAKE) --no-print-directory $$step || { echo "pnr: $$step FAILED"; exit 1; }; \
	  echo "pnr: $$step took $$(( $$(date +%s) - t0 )) s"; \
	done; \
	echo "pnr: all steps passed in $$(( $$(date +%s) - start )) s"

# Check that the flow and the tools are there
define pnr_check_setup
	@if [ -z "$(FLOW_HOME)" ] || [ ! -f "$(FLOW_HOME)/Makefile" ]; then \
	  echo "$(1): FLOW_HOME must point to OpenROAD-flow-scripts"; exit 1; fi
	@for tool in $(GATESYN) $(LAYPNR) $(EQCHECK) $(POPPY); do \
	  command -v $$tool > /dev/null || { echo "$(1): $$tool not found"; exit 1; }; \
	done
endef

# Synthesis of the reduced build, with the stages that guide the equivalence check
pnr-synth:
	$(call pnr_check_setup,pnr-synth)
	$(call check_design_files,pnr-synth)
	@rm -rf $(PNR_DIR)/synth $(PNR_EQ_DIR)/in/stages
	@mkdir -p $(PNR_DIR)/synth $(PNR_EQ_DIR)/in
	@echo "pnr-synth: $(TOP) $(PNR_PARAMS)"
	@SYNTH_TOP=$(TOP) SYNTH_FILE_LIST=$(RTL_F) SYNTH_SDC=$(SYNTH_SDC) \
	  SYNTH_PARAMS="$(patsubst -G%,%,$(PNR_PARAMS))" \
	  SYNTH_LIBS="$(ASAP7_WC_LIBS) $(ASAP7_MACRO_LIBS)" \
	  SYNTH_DONT_USE="$(ASAP7_DONT_USE)" SYNTH_RESETS=rst_ni SYNTH_THREADS=$(JOBS) \
	  SYNTH_OUT_DIR=$(PNR_DIR)/synth SYNTH_STAGES_DIR=$(PNR_EQ_DIR)/in/stages \
	  $(GATESYN) tools/synth.tcl > $(PNR_DIR)/synth/synth.log 2>&1 || \
	  { tail -20 $(PNR_DIR)/synth/synth.log; echo "pnr-synth: FAILED"; exit 1; }
	@grep -E '^Note: \[FLOW-040\]' $(PNR_DIR)/synth/synth.log || true
	@cat $(PNR_DIR)/synth/summary.txt
	@grep -ohE '^\s*fake(ram7|regfile)_[0-9x]+' $(PNR_NETLIST) | tr -d ' ' | sort -u | tr '\n' ' ' \
	  > $(PNR_DIR)/synth/macros.txt
	@echo "pnr-synth: macros $$(cat $(PNR_DIR)/synth/macros.txt)"

# Floorplan to detailed route and final report, from a clean work folder
pnr-layout:
	$(call pnr_check_setup,pnr-layout)
	@[ -f $(PNR_NETLIST) ] || { echo "pnr-layout: no netlist, run make pnr-synth"; exit 1; }
	@rm -rf $(PNR_FLOW_DIR)
	@echo "pnr-layout: OpenROAD-flow-scripts with $(PNR_EXE) (log in $(PNR_DIR)/flow.log)"
	@$(PNR_FLOW) 2>&1 | tee $(PNR_DIR)/flow.log | \
	  sed -unE 's/^Running [a-z_0-9]+\.tcl, stage (.*)/pnr-layout: stage \1/p' || \
	  { grep -hE '^\[ERROR' $(PNR_DIR)/flow.log | tail -5; tail -5 $(PNR_DIR)/flow.log; \
	    echo "pnr-layout: FAILED"; exit 1; }
	@grep -hE 'IFP-0100|DRT-9910' $(PNR_FLOW_DIR)/logs/asap7/$(TOP)/base/*.log || true
	@grep -hE 'DRT-0199' $(PNR_FLOW_DIR)/logs/asap7/$(TOP)/base/5_2_route.log | tail -1 || true
	@[ -f $(PNR_RESULTS)/6_final.v ] || { echo "pnr-layout: no 6_final.v"; exit 1; }
	@echo "pnr-layout: done"

# Routing and timing at every corner, from the final layout
pnr-signoff:
	$(call pnr_check_setup,pnr-signoff)
	@[ -f $(PNR_RESULTS)/6_final.odb ] || { echo "pnr-signoff: no final layout, run make pnr-layout"; exit 1; }
	@rm -f $(PNR_DIR)/signoff.txt
	@$(PNR_FLOW) run RUN_SCRIPT=$(CURDIR)/syn/signoff.tcl RUN_LOG_NAME_STEM=signoff \
	  BRC_SIGNOFF_FILE=$(CURDIR)/$(PNR_DIR)/signoff.txt > $(PNR_DIR)/signoff.log 2>&1 || \
	  { tail -20 $(PNR_DIR)/signoff.log; echo "pnr-signoff: FAILED to run"; exit 1; }
	@[ -f $(PNR_DIR)/signoff.txt ] || { tail -20 $(PNR_DIR)/signoff.log; echo "pnr-signoff: no figures"; exit 1; }
	@cat $(PNR_DIR)/signoff.txt
	@awk '{ got[$$1] = 1 } \
	  $$1 == "unrouted_nets" && $$2 != 0 { print "pnr-signoff: " $$2 " nets unrouted"; bad = 1 } \
	  $$1 == "drc_violations" && $$2 != 0 { print "pnr-signoff: " $$2 " router violations"; bad = 1 } \
	  $$1 == "final_drc_violations" && $$2 != 0 { print "pnr-signoff: " $$2 " violations in the final layout"; bad = 1 } \
	  $$1 ~ /_ws_ps_/ { seen++; if ($$2 + 0 < 0) { print "pnr-signoff: " $$1 " is negative"; bad = 1 } } \
	  END { if (seen < 4 || !("unrouted_nets" in got) || !("drc_violations" in got) || !("final_drc_violations" in got)) { print "pnr-signoff: a figure is missing"; bad = 1 } exit bad }' \
	  $(PNR_DIR)/signoff.txt || { echo "pnr-signoff: FAILED"; exit 1; }
	@echo "pnr-signoff: clean"

# The routed netlist against the RTL. eqcheck refuses links and inputs in its
# working folder, so it runs in the real folder with the inputs one below.
# The control rule is off because it finds no partner in the reference for the
# reset synchronizer's output flop, which the reference holds with the first
# stage as one two-bit register. There is one clock, and the synchronized reset
# is covered by the layout's recovery and removal checks.
pnr-eqcheck:
	$(call pnr_check_setup,pnr-eqcheck)
	@[ -f $(PNR_RESULTS)/6_final.v ] || { echo "pnr-eqcheck: no routed netlist, run make pnr-layout"; exit 1; }
	@[ -d $(PNR_EQ_DIR)/in/stages ] || { echo "pnr-eqcheck: no synthesis stages, run make pnr-synth"; exit 1; }
	@rm -f $(PNR_EQ_DIR)/in/ref.v* $(PNR_EQ_DIR)/in/net.v $(PNR_EQ_DIR)/report.json $(PNR_EQ_DIR)/eqcheck.log
	@echo "pnr-eqcheck: writing the reference"
	@$(GATESYN) ref --top $(TOP) $(PNR_PARAMS) $(foreach l,$(ASAP7_WC_LIBS) $(ASAP7_MACRO_LIBS),--lib $(l)) \
	  $(foreach m,$(MACRO_NAMES),--blackbox $(m)) -f $(RTL_F) $(MACRO_MODELS) \
	  --findings $(PNR_EQ_DIR)/ref.findings -o $(PNR_EQ_DIR)/in/ref.v > $(PNR_EQ_DIR)/ref.log 2>&1 || \
	  { tail -20 $(PNR_EQ_DIR)/ref.log; echo "pnr-eqcheck: reference FAILED"; exit 1; }
	@cp $(PNR_RESULTS)/6_final.v $(PNR_EQ_DIR)/in/net.v
	@{ echo "input_paths:"; \
	  echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	  echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
	  echo "verilog_design1_top: '$(TOP)'"; \
	  echo "verilog_design2_top: '$(TOP)'"; \
	  echo "liberty_files:"; \
	  for lib in $(ASAP7_WC_LIBS) $(ASAP7_MACRO_LIBS); do echo "  - '$$lib'"; done; \
	  echo "mode: replace"; \
	  echo "golden_x: free"; \
	  echo "coarse_cells: true"; \
	  echo "clock: ['clk_i']"; \
	  echo "control_rule: off"; \
	  echo "hints: ['in/stages']"; \
	  echo "budget_wall_s: $(PNR_TIMEOUT)"; \
	  echo "threads: $(JOBS)"; \
	  echo "report_json: report.json"; \
	  echo "log_file: eqcheck.log"; \
	} > $(PNR_EQ_DIR)/job.yaml
	@echo "pnr-eqcheck: proving $(PNR_RESULTS)/6_final.v (log in $(PNR_EQ_DIR)/eqcheck.log)"
	@cd $$(realpath $(PNR_EQ_DIR)) || { echo "pnr-eqcheck: no folder $(PNR_EQ_DIR)"; exit 1; }; \
	rm -f exit_code; \
	{ $(EQCHECK) --config job.yaml 2>&1; echo $$? > exit_code; } | tee run.log | \
	  sed -unE 's/^eqcheck: (.*)/pnr-eqcheck: \1/p'; \
	grep -h 'Verdict' run.log | tail -1 | sed -E 's/.*Verdict: /pnr-eqcheck: /'; \
	rc=$$(cat exit_code 2>/dev/null || echo 5); \
	case $$rc in \
	  0) echo "pnr-eqcheck: equivalent" ;; \
	  1) echo "pnr-eqcheck: FAILED, not equivalent"; exit 1 ;; \
	  2) echo "pnr-eqcheck: FAILED, no answer within the budget"; exit 1 ;; \
	  *) echo "pnr-eqcheck: FAILED to run (exit code $$rc)"; exit 1 ;; \
	esac

# Gate-level file list: packages, cell models, the netlist with the build's
# parameters declared, so that testbenches can set them, and macro models
define pnr_gls_files
	@mkdir -p $(PNR_GLS_DIR)/cache
	@[ -f $(PNR_NETLIST) ] || { echo "$(1): no netlist, run make pnr-synth"; exit 1; }
	@sed '0,/^module $(TOP)(/s//module $(TOP) #($(PNR_PARAM_DECLS)) (/' $(PNR_NETLIST) > $(PNR_GLS_DIR)/$(TOP).v
	@grep -q '^module $(TOP) #(' $(PNR_GLS_DIR)/$(TOP).v || { echo "$(1): netlist header not found"; exit 1; }
	@{ grep -E '^\+incdir\+|_pkg\.sv$$' $(RTL_F); \
	  for f in $(ASAP7_CELL_MODELS); do echo $$f; done; \
	  echo $(PNR_GLS_DIR)/$(TOP).v; } > $(PNR_GLS_DIR)/netlist.f
endef

# One top-level test on the synthesized netlist, four-state from unknown values.
# The testbench's commit read-data force names an RTL net that the flat netlist
# does not have, so its define is left out here.
pnr-gls:
	$(call pnr_check_setup,pnr-gls)
	$(call pnr_gls_files,pnr-gls)
	@{ cat $(PNR_GLS_DIR)/netlist.f; grep -vE '^\s*(-f |\+define\+BRC_TB_COMMIT_RDATA=)' $(top_$(PNR_TEST)_TB); } \
	  > $(PNR_GLS_DIR)/test.f
	@echo "pnr-gls: $(PNR_TEST) on $(PNR_NETLIST) (log in $(PNR_GLS_DIR)/$(PNR_TEST).log)"
	@rc=0; timeout $(PNR_TIMEOUT) $(POPPY) sim -f $(PNR_GLS_DIR)/test.f $(top_$(PNR_TEST)_C) \
	  --top $(top_$(PNR_TEST)_TOP) $(PNR_GLS_PARAMS) --seed 1 --timescale 1ns/1ps -nospecify \
	  --cache $(PNR_GLS_DIR)/cache $(top_$(PNR_TEST)_ARGS) > $(PNR_GLS_DIR)/$(PNR_TEST).log 2>&1 || rc=$$?; \
	grep -E '^(PASS|FAIL|ERROR)' $(PNR_GLS_DIR)/$(PNR_TEST).log | head -5; \
	if [ $$rc -ne 0 ]; then echo "pnr-gls: FAILED, exit code $$rc"; exit 1; fi; \
	grep -qE '^PASS\b' $(PNR_GLS_DIR)/$(PNR_TEST).log || { echo "pnr-gls: FAILED, no PASS line"; exit 1; }; \
	echo "pnr-gls: $(PNR_TEST) passed"

# Reset of the synthesized netlist from unknown register values. tlast counts
# as payload, known only beside tvalid, because it travels with tdata.
pnr-reset:
	$(call pnr_check_setup,pnr-reset)
	$(call pnr_gls_files,pnr-reset)
	@{ cat $(PNR_GLS_DIR)/netlist.f; echo $(MACRO_MODELS) | tr ' ' '\n'; echo $(PNR_RESET_TB); } > $(PNR_GLS_DIR)/reset.f
	@echo "pnr-reset: $(PNR_NETLIST) from unknown state (log in $(PNR_GLS_DIR)/reset_x.log)"
	@rc=0; timeout $(PNR_TIMEOUT) $(POPPY) sim -f $(PNR_GLS_DIR)/reset.f --top tb_reset_x --seed 1 \
	  --timescale 1ns/1ps -nospecify --cache $(PNR_GLS_DIR)/cache > $(PNR_GLS_DIR)/reset_x.log 2>&1 || rc=$$?; \
	grep -E '^(reset_x|PASS|ERROR)' $(PNR_GLS_DIR)/reset_x.log | tail -8; \
	if [ $$rc -ne 0 ]; then echo "pnr-reset: FAILED, exit code $$rc"; exit 1; fi; \
	grep -qE '^PASS\b' $(PNR_GLS_DIR)/reset_x.log || { echo "pnr-reset: FAILED, no PASS line"; exit 1; }; \
	echo "pnr-reset: every control output known after reset"
