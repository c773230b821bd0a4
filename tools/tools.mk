# Tool commands and their recipes

GATESYN ?= gatesyn
POPPY ?= poppy
LAYPNR ?= laypnr
EQCHECK ?= eqcheck

ASAP7_DIR = $(FLOW_HOME)/platforms/asap7

# Slow-corner RVT cells, then the macros, because the first Liberty file sets the time unit
ASAP7_LIBS = $(addprefix $(ASAP7_DIR)/lib/NLDM/, \
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz $(addsuffix .lib,$(MACRO_NAMES)))
ASAP7_CELL_MODELS = $(sort $(wildcard $(ASAP7_DIR)/verilog/stdcell/*RVT*.v)) $(ASAP7_DIR)/verilog/stdcell/empty.v

# Stop a step that needs the platform when FLOW_HOME does not hold it
need_flow = @[ -f "$(FLOW_HOME)/Makefile" ] && [ -d "$(ASAP7_DIR)" ] || \
  { echo "$@: FLOW_HOME must point to OpenROAD-flow-scripts with the asap7 platform"; exit 1; }

# Fail where the synthesis summary in the folder $(1) lacks a number for area or
# slack, or where the worst setup slack is negative
check_summary = @awk '$$1 ~ /^(area_um2|worst_setup_slack_ps)$$/ && $$2 ~ /^-?[0-9]+(\.[0-9]+)?([eE][-+]?[0-9]+)?$$/ { n++ } \
  $$1 == "worst_setup_slack_ps" { slack = $$2 } \
  END { if (n != 2) exit 2; if (slack + 0 < 0) { print "$@: worst setup slack " slack " ps is negative"; exit 1 } }' \
  $(1)/summary.txt 2>/dev/null || { [ $$? -eq 1 ] || echo "$@: no area or slack in $(1)/summary.txt"; exit 1; }

# Synthesis of TOP with the parameters $(1) into the folder $(2)
synth_cmd = SYNTH_TOP=$(TOP) SYNTH_FILE_LIST=$(RTL_F) SYNTH_SDC=$(SYNTH_SDC) \
  SYNTH_PARAMS="$(patsubst -G%,%,$(1))" SYNTH_LIBS="$(ASAP7_LIBS)" \
  SYNTH_DONT_USE="*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*" SYNTH_RESETS=rst_ni \
  SYNTH_THREADS=$(JOBS) SYNTH_OUT_DIR=$(2) $(GATESYN) tools/synth.tcl

ELAB_DIR = $(BUILD_DIR)/elab
SYNTH_DIR = $(BUILD_DIR)/synth
SIM_ALT_DIR = $(BUILD_DIR)/sim-alt

# Design rule check of each build: latches, loops, undriven and multiply driven nets
elab:
	@mkdir -p $(ELAB_DIR)
	@status=0; \
	$(foreach b,$(BUILDS),echo "elab: $(b) ($($(b)_PARAMS))"; \
	if $(GATESYN) lint --top $(TOP) --rules chip --no-latches $($(b)_PARAMS) \
	     $(foreach m,$(MACRO_MODELS),--ours $(m) --blackbox $(basename $(notdir $(m)))) \
	     -f $(RTL_F) > $(ELAB_DIR)/$(b).log 2>&1; then \
	  grep -E '^(Warning|Error)' $(ELAB_DIR)/$(b).log || true; \
	  echo "elab: $(b) clean"; \
	else \
	  grep -E '^(Warning|Error|ERROR)' $(ELAB_DIR)/$(b).log || cat $(ELAB_DIR)/$(b).log; \
	  echo "elab: $(b) FAILED (log in $(ELAB_DIR)/$(b).log)"; status=1; \
	fi;) \
	exit $$status

# Full-size synthesis at the slow corner
synth:
	$(need_flow)
	@mkdir -p $(SYNTH_DIR)
	@rm -f $(SYNTH_DIR)/summary.txt
	@echo "synth: $(TOP) $(SYNTH_PARAMS)"
	@$(call synth_cmd,$(SYNTH_PARAMS),$(SYNTH_DIR)) 2>&1 | tee $(SYNTH_DIR)/synth.log
	$(call check_summary,$(SYNTH_DIR))
	@cat $(SYNTH_DIR)/summary.txt

# One test in the second simulator, four-state from unknown initial values
SIM_ALT_CACHE ?= $(SIM_ALT_DIR)/cache

sim-alt:
	@if [ -z "$(TEST)" ] || [ -z "$($(TEST)_TB)" ]; then \
	  echo "sim-alt: TEST=name must name a test of dv/*/*/test.mk"; exit 1; fi
	@mkdir -p $(SIM_ALT_CACHE)
	@log=$(SIM_ALT_DIR)/$(TEST).log; \
	echo "sim-alt: $(TEST) ($($(TEST)_TOP), $(call test_build,$(TEST)), seed $(call test_seed,$(TEST)))"; \
	rc=0; \
	timeout $(TEST_TIMEOUT) $(POPPY) sim -f $($(TEST)_TB) $($(TEST)_C) +incdir+rtl/include \
	  --top $($(TEST)_TOP) $(call tb_params,$($(TEST)_TOP),$(call test_build,$(TEST))) \
	  --seed $(call test_seed,$(TEST)) --timescale 1ns/1ps --cache $(SIM_ALT_CACHE) \
	  $($(TEST)_ARGS) > $$log 2>&1 || rc=$$?; \
	if [ $$rc -ne 0 ]; then echo "sim-alt: $(TEST) FAIL exit code $$rc (log in $$log)"; exit 1; fi; \
	if ! grep -qE '^PASS\b' $$log; then echo "sim-alt: $(TEST) FAIL no PASS line (log in $$log)"; exit 1; fi; \
	echo "sim-alt: $(TEST) PASS"

# Every simulation test in the second simulator, JOBS at a time. The tests of one
# testbench build share its compile cache and run one after another, so that the
# build is compiled once and parallel runs never write one cache together.
SIM_ALT_TESTS = $(filter-out $(PYTESTS),$(TESTS))
SIM_ALT_RESULT_DIR = $(SIM_ALT_DIR)/results

$(SIM_ALT_RESULT_DIR)/%: FORCE
	@mkdir -p $(SIM_ALT_RESULT_DIR)
	@if $(MAKE) --no-print-directory sim-alt TEST=$* SIM_ALT_CACHE=$(SIM_ALT_DIR)/cache/$(call test_key,$*) \
	     > /dev/null 2>&1; then echo PASS > $@; else echo FAIL > $@; fi; \
	echo "sim-alt: $* $$(cat $@)"

# Order the tests of each build
sim_alt_tests_of = $(foreach t,$(SIM_ALT_TESTS),$(if $(filter $(1),$(call test_key,$(t))),$(t)))
sim_alt_pairs = $(join $(wordlist 2,$(words $(1)),x $(1)),$(addprefix |,$(wordlist 2,$(words $(1)),$(1))))
$(foreach k,$(sort $(foreach t,$(SIM_ALT_TESTS),$(call test_key,$(t)))), \
  $(foreach p,$(call sim_alt_pairs,$(call sim_alt_tests_of,$(k))), \
    $(eval $(SIM_ALT_RESULT_DIR)/$(word 2,$(subst |, ,$(p))): | $(SIM_ALT_RESULT_DIR)/$(word 1,$(subst |, ,$(p))))))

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
SIM_ALT_CI_EXTRA = top_soft_latency top_enc_loop top_combine_two_reads top_reg_reset_first \
                   top_mixed_apply
SIM_ALT_CI_POOL = $(filter-out $(RELEASE_TESTS),$(SIM_ALT_TESTS))
SIM_ALT_CI_TESTS = $(sort $(foreach k,$(sort $(foreach t,$(SIM_ALT_CI_POOL),$(call test_key,$(t)))), \
  $(firstword $(foreach t,$(SIM_ALT_CI_POOL),$(if $(filter $(k),$(call test_key,$(t))),$(t))))) \
  $(filter $(SIM_ALT_CI_EXTRA),$(SIM_ALT_CI_POOL)))

sim-alt-ci:
	@$(MAKE) --no-print-directory sim-alt-all SIM_ALT_TESTS="$(SIM_ALT_CI_TESTS)"

# Versions of the tools that the flow calls
tool-versions:
	@$(VERILATOR) --version
	@$(SLANG) --version
	@$(GATESYN) --version
	@$(POPPY) --version
	@$(LAYPNR) -version 2>/dev/null || echo "$(LAYPNR): not found"
	@$(EQCHECK) --version 2>/dev/null || echo "$(EQCHECK): not found"

# Reduced-size layout: synthesis, the stock flow with laypnr as its OpenROAD,
# sign-off figures, equivalence of the routed netlist, and a gate-level test
# and a reset from unknown state on the routed netlist
PNR_STEPS = pnr-synth pnr-layout pnr-signoff pnr-eqcheck pnr-gls pnr-reset
PNR_DIR = $(BUILD_DIR)/pnr
PNR_SYNTH = $(PNR_DIR)/synth/$(TOP).v
PNR_RESULTS = $(PNR_DIR)/flow/results/asap7/$(TOP)/base
PNR_NETLIST = $(PNR_RESULTS)/6_final.v
PNR_EQ_DIR = $(PNR_DIR)/eq
PNR_GLS_DIR = $(PNR_DIR)/gls
PNR_TEST ?= top_hard_b2b
PNR_TIMEOUT ?= 7200
PNR_EXE = $(shell command -v $(LAYPNR))

PNR_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(CURDIR)/$(PNR_DIR)/flow \
  OPENROAD_EXE=$(PNR_EXE) NUM_CORES=$(JOBS) \
  SYNTH_NETLIST_FILES=$(CURDIR)/$(PNR_SYNTH) BRC_MACROS="$$(cat $(PNR_DIR)/synth/macros.txt)"

.PHONY: sim-alt-run sim-alt-ci $(PNR_STEPS)

pnr:
	@start=$$(date +%s); \
	for step in $(PNR_STEPS); do \
	  step_start=$$(date +%s); \
	  $(MAKE) --no-print-directory $$step || { echo "pnr: $$step FAILED"; exit 1; }; \
	  echo "pnr: $$step took $$(( $$(date +%s) - step_start )) s"; \
	done; \
	echo "pnr: all steps passed in $$(( $$(date +%s) - start )) s"

# Synthesis of the reduced build, with the stages that guide the equivalence
# check and the RTL reference for it, both from this reading of the sources
pnr-synth:
	$(need_flow)
	@rm -rf $(PNR_DIR)/synth $(PNR_EQ_DIR)
	@mkdir -p $(PNR_DIR)/synth $(PNR_EQ_DIR)/in
	@echo "pnr-synth: writing the reference for the equivalence check"
	@$(GATESYN) ref --top $(TOP) $(PNR_PARAMS) $(addprefix --lib ,$(ASAP7_LIBS)) \
	  $(addprefix --blackbox ,$(MACRO_NAMES)) -f $(RTL_F) $(MACRO_MODELS) \
	  --findings $(PNR_EQ_DIR)/ref.findings -o $(PNR_EQ_DIR)/in/ref.v > $(PNR_EQ_DIR)/ref.log 2>&1 || \
	  { tail -20 $(PNR_EQ_DIR)/ref.log; echo "pnr-synth: reference FAILED"; exit 1; }
	@echo "pnr-synth: $(TOP) $(PNR_PARAMS)"
	@SYNTH_STAGES_DIR=$(PNR_EQ_DIR)/in/stages $(call synth_cmd,$(PNR_PARAMS),$(PNR_DIR)/synth) \
	  > $(PNR_DIR)/synth/synth.log 2>&1 || \
	  { tail -20 $(PNR_DIR)/synth/synth.log; echo "pnr-synth: FAILED"; exit 1; }
	$(call check_summary,$(PNR_DIR)/synth)
	@cat $(PNR_DIR)/synth/summary.txt
	@grep -ohE '^\s*fake(ram7|regfile)_[0-9x]+' $(PNR_SYNTH) | tr -d ' ' | sort -u | tr '\n' ' ' \
	  > $(PNR_DIR)/synth/macros.txt
	@echo "pnr-synth: macros $$(cat $(PNR_DIR)/synth/macros.txt)"

# Floorplan to detailed route and final report, from a clean work folder
pnr-layout:
	$(need_flow)
	@[ -x "$(PNR_EXE)" ] || { echo "pnr-layout: $(LAYPNR) not found"; exit 1; }
	@[ -f $(PNR_DIR)/synth/macros.txt ] || { echo "pnr-layout: no netlist, run make pnr-synth"; exit 1; }
	@rm -rf $(PNR_DIR)/flow
	@echo "pnr-layout: OpenROAD-flow-scripts with $(PNR_EXE) (log in $(PNR_DIR)/flow.log)"
	@$(PNR_FLOW) 2>&1 | tee $(PNR_DIR)/flow.log | \
	  sed -unE 's/^Running [a-z_0-9]+\.tcl, stage (.*)/pnr-layout: stage \1/p' || \
	  { grep -hE '^\[ERROR' $(PNR_DIR)/flow.log | tail -5; tail -5 $(PNR_DIR)/flow.log; \
	    echo "pnr-layout: FAILED"; exit 1; }
	@[ -f $(PNR_NETLIST) ] || { echo "pnr-layout: FAILED, no $(PNR_NETLIST)"; exit 1; }

# Routing, timing, port slacks and clock insertion delays at both corners, from
# the final layout. Every figure must be there, and a missing or unreadable one
# fails the step.
pnr-signoff:
	$(need_flow)
	@[ -f $(PNR_RESULTS)/6_final.odb ] || { echo "pnr-signoff: no final layout, run make pnr-layout"; exit 1; }
	@rm -f $(PNR_DIR)/signoff.txt
	@$(PNR_FLOW) run RUN_SCRIPT=$(CURDIR)/syn/signoff.tcl RUN_LOG_NAME_STEM=signoff \
	  BRC_SIGNOFF_FILE=$(CURDIR)/$(PNR_DIR)/signoff.txt > $(PNR_DIR)/signoff.log 2>&1 || \
	  { tail -20 $(PNR_DIR)/signoff.log; echo "pnr-signoff: FAILED to run"; exit 1; }
	@cat $(PNR_DIR)/signoff.txt
	@awk '$$1 ~ /^(unrouted_nets|drc_violations|final_drc_violations)$$/ && $$2 ~ /^[0-9]+$$/ { \
	    seen++; if ($$2 != 0) { print "pnr-signoff: " $$1 " is " $$2; bad = 1 }; next } \
	  $$1 ~ /^(setup|hold)_ws_ps_(WC|BC)$$/ && $$2 ~ /^-?[0-9.]+$$/ { \
	    seen++; if ($$2 < 0) { print "pnr-signoff: " $$1 " is negative"; bad = 1 }; next } \
	  $$1 ~ /^port_(setup|hold)_ws_ps_(WC|BC)$$/ && $$2 ~ /^-?[0-9.]+$$/ && $$3 ~ /^-?[0-9.]+$$/ { \
	    seen++; if ($$2 < 0 || $$3 < 0) { print "pnr-signoff: " $$1 " is negative"; bad = 1 }; next } \
	  $$1 ~ /^clock_insertion_ps_(WC|BC)$$/ && $$2 ~ /^[0-9.]+$$/ && $$3 ~ /^[0-9.]+$$/ && $$4 ~ /^[0-9.]+$$/ { \
	    seen++; next } \
	  $$1 ~ /^(cells|macros)$$/ && $$2 ~ /^[0-9]+$$/ { next } \
	  $$1 == "die_um" && $$2 ~ /^[0-9.]+$$/ && $$3 ~ /^[0-9.]+$$/ { next } \
	  { print "pnr-signoff: unparsed line: " $$0; bad = 1 } \
	  END { if (seen != 13) { print "pnr-signoff: " seen " of 13 figures found"; bad = 1 }; exit bad }' \
	  $(PNR_DIR)/signoff.txt || { echo "pnr-signoff: FAILED"; exit 1; }
	@echo "pnr-signoff: clean"

# Equivalence in two jobs, each run in the real folder with its inputs one
# below, because eqcheck refuses links and inputs in its working folder. The
# synthesized netlist is proved against the RTL with free registers and the
# control rule off: every ASAP7 flip-flop stores the complement of its D input,
# so the reset synchronizer's flops have no partner of the same value in the
# reference, which the rule asks of every register before a clear. The routed
# netlist is then proved against the synthesized one register by register,
# with plain controls and the control rule on.
empty :=
space := $(empty) $(empty)
comma := ,
PNR_EQ_KEYS = "verilog_design1_top: '$(TOP)'" "verilog_design2_top: '$(TOP)'" \
  "liberty_files: [$(subst $(space),$(comma)$(space),$(patsubst %,'%',$(strip $(ASAP7_LIBS))))]" \
  "golden_x: free" "clock: ['clk_i']" "budget_wall_s: $(PNR_TIMEOUT)" "threads: $(JOBS)"

define run_eqcheck
	@cd $$(realpath $(PNR_EQ_DIR)); rc=0; \
	$(EQCHECK) --config $(1).yaml 2>&1 | tee $(1).log | \
	  sed -unE 's/^eqcheck: (.*)/pnr-eqcheck: $(1): \1/p' || rc=$$?; \
	sed -nE 's/.*Verdict: /pnr-eqcheck: $(1): /p' $(1).log | tail -1; \
	case $$rc in \
	  0) echo "pnr-eqcheck: $(1) equivalent" ;; \
	  1) echo "pnr-eqcheck: $(1) FAILED, not equivalent"; exit 1 ;; \
	  2) echo "pnr-eqcheck: $(1) FAILED, no answer"; exit 1 ;; \
	  *) echo "pnr-eqcheck: $(1) FAILED to run (exit code $$rc)"; exit 1 ;; \
	esac
endef

pnr-eqcheck:
	$(need_flow)
	@[ -f $(PNR_NETLIST) ] || { echo "pnr-eqcheck: no routed netlist, run make pnr-layout"; exit 1; }
	@[ -f $(PNR_EQ_DIR)/in/ref.v ] || { echo "pnr-eqcheck: no reference, run make pnr-synth"; exit 1; }
	@rm -f $(PNR_EQ_DIR)/in/syn.v $(PNR_EQ_DIR)/in/net.v $(PNR_EQ_DIR)/*.yaml $(PNR_EQ_DIR)/*.json \
	  $(PNR_EQ_DIR)/*.log
	@cp $(PNR_SYNTH) $(PNR_EQ_DIR)/in/syn.v
	@cp $(PNR_NETLIST) $(PNR_EQ_DIR)/in/net.v
	@printf '%s\n' "input_paths:" "  - ['in/ref.v', 'in/ref.v.boxes']" "  - ['in/syn.v', 'in/ref.v.boxes']" \
	  $(PNR_EQ_KEYS) "mode: replace" "coarse_cells: true" "control_rule: off" "hints: ['in/stages']" \
	  "report_json: rtl.json" > $(PNR_EQ_DIR)/rtl.yaml
	@printf '%s\n' "input_paths:" "  - ['in/syn.v']" "  - ['in/net.v']" \
	  $(PNR_EQ_KEYS) "mode: strict" "controls: plain" "control_rule: on" \
	  "report_json: layout.json" > $(PNR_EQ_DIR)/layout.yaml
	@echo "pnr-eqcheck: rtl, $(PNR_SYNTH) against the RTL (log in $(PNR_EQ_DIR)/rtl.log)"
	$(call run_eqcheck,rtl)
	@echo "pnr-eqcheck: layout, $(PNR_NETLIST) against $(PNR_SYNTH) (log in $(PNR_EQ_DIR)/layout.log)"
	$(call run_eqcheck,layout)

# Gate-level file list: packages, cell models and the routed netlist, whose
# header declares the build's parameters so that a testbench can set them
PNR_GLS_PARAMS = $(full_PARAMS) $(PNR_PARAMS)

define pnr_gls_files
	@[ -f $(PNR_NETLIST) ] || { echo "$@: no routed netlist, run make pnr-layout"; exit 1; }
	@mkdir -p $(PNR_GLS_DIR)/cache
	@decls=$$(echo "$(patsubst -G%,parameter %$(comma),$(PNR_GLS_PARAMS))" | sed 's/,$$//'); \
	sed -E "0,/^module $(TOP) *\(/s//module $(TOP) #($$decls) (/" $(PNR_NETLIST) > $(PNR_GLS_DIR)/$(TOP).v
	@grep -q '^module $(TOP) #(' $(PNR_GLS_DIR)/$(TOP).v || { echo "$@: netlist header not found"; exit 1; }
	@{ grep -E '^\+incdir\+|_pkg\.sv$$' $(RTL_F); \
	  echo $(ASAP7_CELL_MODELS) $(PNR_GLS_DIR)/$(TOP).v | tr ' ' '\n'; } > $(PNR_GLS_DIR)/netlist.f
endef

# One top-level test on the routed netlist, four-state from unknown values.
# The testbench's commit read-data force names an RTL net that the flat netlist
# does not have, so its define is left out here.
pnr-gls:
	$(need_flow)
	$(pnr_gls_files)
	@{ cat $(PNR_GLS_DIR)/netlist.f; grep -vE '^\s*(-f |\+define\+BRC_TB_COMMIT_RDATA=)' $($(PNR_TEST)_TB); } \
	  > $(PNR_GLS_DIR)/test.f
	@echo "pnr-gls: $(PNR_TEST) on $(PNR_NETLIST) (log in $(PNR_GLS_DIR)/$(PNR_TEST).log)"
	@rc=0; timeout $(PNR_TIMEOUT) $(POPPY) sim -f $(PNR_GLS_DIR)/test.f $($(PNR_TEST)_C) \
	  --top $($(PNR_TEST)_TOP) $(PNR_GLS_PARAMS) --seed $(call test_seed,$(PNR_TEST)) \
	  --timescale 1ns/1ps -nospecify --cache $(PNR_GLS_DIR)/cache $($(PNR_TEST)_ARGS) \
	  > $(PNR_GLS_DIR)/$(PNR_TEST).log 2>&1 || rc=$$?; \
	awk '/^(PASS|FAIL|ERROR)/ && shown++ < 5' $(PNR_GLS_DIR)/$(PNR_TEST).log; \
	if [ $$rc -ne 0 ]; then echo "pnr-gls: FAILED, exit code $$rc"; exit 1; fi; \
	grep -qE '^PASS\b' $(PNR_GLS_DIR)/$(PNR_TEST).log || { echo "pnr-gls: FAILED, no PASS line"; exit 1; }; \
	echo "pnr-gls: $(PNR_TEST) passed"

# Reset of the routed netlist from unknown register values. Every handshake,
# status and tlast output must be known in every cycle after reset.
pnr-reset:
	$(need_flow)
	$(pnr_gls_files)
	@{ cat $(PNR_GLS_DIR)/netlist.f; echo $(MACRO_MODELS) dv/gate/tb_reset_x.sv | tr ' ' '\n'; } \
	  > $(PNR_GLS_DIR)/reset.f
	@echo "pnr-reset: $(PNR_NETLIST) from unknown state (log in $(PNR_GLS_DIR)/reset_x.log)"
	@rc=0; timeout $(PNR_TIMEOUT) $(POPPY) sim -f $(PNR_GLS_DIR)/reset.f --top tb_reset_x --seed 1 \
	  --timescale 1ns/1ps -nospecify --cache $(PNR_GLS_DIR)/cache > $(PNR_GLS_DIR)/reset_x.log 2>&1 || rc=$$?; \
	sed -nE '/^(reset_x|PASS|ERROR)/p' $(PNR_GLS_DIR)/reset_x.log | tail -8; \
	if [ $$rc -ne 0 ]; then echo "pnr-reset: FAILED, exit code $$rc"; exit 1; fi; \
	grep -qE '^PASS\b' $(PNR_GLS_DIR)/reset_x.log || { echo "pnr-reset: FAILED, no PASS line"; exit 1; }; \
	echo "pnr-reset: every control output known after reset"
