# Formal proofs
#
# Included by the top-level Makefile, which provides BUILD_DIR.

SBY ?= sby
FORMAL_DIR := $(BUILD_DIR)/formal
FORMAL_TIMEOUT ?= 900

SCHED_SBY := dv/formal/sched/brc_sched.sby
SCHED_TASKS := safety progress cover

.PHONY: formal-sched

# Run every task, then fail unless each one reports PASS
formal-sched:
	@mkdir -p $(FORMAL_DIR)
	@command -v $(SBY) > /dev/null || { echo "formal: $(SBY) not found"; exit 1; }
	@echo "formal: brc_sched tasks $(SCHED_TASKS) (log in $(FORMAL_DIR)/brc_sched.log)"
	@start=$$(date +%s); rc=0; \
	timeout $(FORMAL_TIMEOUT) $(SBY) -f -j 2 --prefix $(FORMAL_DIR)/brc_sched $(SCHED_SBY) \
	  $(SCHED_TASKS) > $(FORMAL_DIR)/brc_sched.log 2>&1 || rc=$$?; \
	if [ $$rc -eq 124 ]; then echo "formal: brc_sched timed out after $(FORMAL_TIMEOUT) s"; fi; \
	status=0; \
	for task in $(SCHED_TASKS); do \
	  result=$$(cut -d ' ' -f 1 $(FORMAL_DIR)/brc_sched_$$task/status 2>/dev/null || echo NONE); \
	  echo "formal: brc_sched $$task $$result"; \
	  if [ "$$result" != PASS ]; then status=1; fi; \
	done; \
	echo "formal: brc_sched done in $$(($$(date +%s) - start)) s"; \
	if [ $$rc -ne 0 ] || [ $$status -ne 0 ]; then \
	  grep -E 'failed assertion|Assert failed|ERROR' $(FORMAL_DIR)/brc_sched.log | head -20 || true; \
	  echo "formal: brc_sched FAILED"; exit 1; \
	fi
