# Formal proofs
#
# Included by the top-level Makefile, which provides BUILD_DIR.

SBY ?= sby
FORMAL_DIR := $(BUILD_DIR)/formal
FORMAL_JOBS ?= 4

# Limit of one proof file's run. Alone on a core, the longest task (soft2_safety)
# takes about 450 s and the scheduler's tasks about 1,250 s of processor time in
# all, so the limit leaves room for a two-core machine and for the tests beside.
FORMAL_TIMEOUT ?= 1800

# Tasks ask for jobs in this order, so the longest starts among the first
SCHED_SBY := dv/formal/sched/brc_sched.sby
SCHED_TASKS := soft2_safety soft_safety soft2_progress soft_progress progress cover safety
SCHED_COVER_TASKS := soft_cover soft2_cover
SEL_SBY := dv/formal/sel/brc_sel.sby
SEL_TASKS := sort sort_wide sort_cover queue array store0 store1 cover

.PHONY: formal-sched formal-sched-cover formal-sel

# Run every task of one proof, then fail unless each one reports PASS.
# Arguments: name, sby file, tasks.
define FORMAL_RUN
	@mkdir -p $(FORMAL_DIR)
	@command -v $(SBY) > /dev/null || { echo "formal: $(SBY) not found"; exit 1; }
	@echo "formal: $(1) tasks $(3) (log in $(FORMAL_DIR)/$(1).log)"
	@start=$$(date +%s); rc=0; \
	timeout $(FORMAL_TIMEOUT) $(SBY) -f -j $(FORMAL_JOBS) --prefix $(FORMAL_DIR)/$(1) $(2) \
	  $(3) > $(FORMAL_DIR)/$(1).log 2>&1 || rc=$$?; \
	if [ $$rc -eq 124 ]; then echo "formal: $(1) timed out after $(FORMAL_TIMEOUT) s"; fi; \
	status=0; \
	for task in $(3); do \
	  result=$$(cut -d ' ' -f 1 $(FORMAL_DIR)/$(1)_$$task/status 2>/dev/null || echo NONE); \
	  echo "formal: $(1) $$task $$result"; \
	  if [ "$$result" != PASS ]; then status=1; fi; \
	done; \
	echo "formal: $(1) done in $$(($$(date +%s) - start)) s"; \
	if [ $$rc -ne 0 ] || [ $$status -ne 0 ]; then \
	  grep -E 'failed assertion|Assert failed|ERROR' $(FORMAL_DIR)/$(1).log | head -20 || true; \
	  echo "formal: $(1) FAILED"; exit 1; \
	fi
endef

formal-sched:
	$(call FORMAL_RUN,brc_sched,$(SCHED_SBY),$(SCHED_TASKS))

# The soft reachability run takes longer than CI allows, so it runs on request
formal-sched-cover: FORMAL_TIMEOUT := 5400
formal-sched-cover:
	$(call FORMAL_RUN,brc_sched_cover,$(SCHED_SBY),$(SCHED_COVER_TASKS))

formal-sel:
	$(call FORMAL_RUN,brc_sel,$(SEL_SBY),$(SEL_TASKS))
