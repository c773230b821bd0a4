# Chase agreement at scale

CHASE_DIR := $(BUILD_DIR)/chase
CHASE_JOBS ?= $(JOBS)
CHASE_TIMEOUT ?= 5400
CHASE_BUILD := $(SIM_DIR)/tb_brc_top.full
CHASE_PROFILES := long short odd

# Words of each shard, shard seeds and the least number of words of each profile
chase_long_WORDS := 65
chase_long_SEEDS := 101 102 103 104 105 106 107 108 109 110 111 112 113 114 115 116
chase_long_MIN := 1000
chase_short_WORDS := 110
chase_short_SEEDS := 201 202
chase_short_MIN := 200
chase_odd_WORDS := 110
chase_odd_SEEDS := 301 302
chase_odd_MIN := 200

CHASE_SHARDS := $(foreach p,$(CHASE_PROFILES),$(addprefix $(p)_,$(chase_$(p)_SEEDS)))
CHASE_WORD_FILES := $(foreach s,$(CHASE_SHARDS),$(CHASE_DIR)/$(s).words)

.PHONY: chase chase-shards

# One shard of a profile. A failed run is recorded, so that the check still runs.
define CHASE_SHARD_RULE
$(CHASE_DIR)/$(1)_$(2).status: FORCE
	@rc=0; start=$$$$(date +%s); \
	echo "chase: shard $(1) seed $(2), $(chase_$(1)_WORDS) words"; \
	timeout $(CHASE_TIMEOUT) $(CHASE_BUILD)/sim +test=chase_scale +seed=$(2) \
	  +chase_profile=$(1) +chase_words=$(chase_$(1)_WORDS) +chase_out=$(CHASE_DIR)/$(1)_$(2).words \
	  +verilator+seed+$(2) +verilator+rand+reset+2 \
	  +verilator+coverage+file+$(CHASE_DIR)/$(1)_$(2).dat \
	  2>&1 | tee $(CHASE_DIR)/$(1)_$(2).log | grep --line-buffered -E '^\[[0-9]+\] chase ' \
	  || rc=$$$${PIPESTATUS[0]}; \
	log=$(CHASE_DIR)/$(1)_$(2).log; \
	if [ $$$$rc -eq 124 ]; then echo "FAIL timeout after $(CHASE_TIMEOUT) s" > $$@; \
	elif [ $$$$rc -ne 0 ]; then echo "FAIL exit code $$$$rc" > $$@; \
	elif ! grep -qE '^PASS\b' $$$$log; then echo "FAIL no PASS line" > $$@; \
	else echo "PASS" > $$@; fi; \
	grep -E '^ERROR' $$$$log | head -20 || true; \
	echo "chase: shard $(1) seed $(2) $$$$(cat $$@) in $$$$(($$$$(date +%s) - start)) s"
endef

$(foreach p,$(CHASE_PROFILES),$(foreach s,$(chase_$(p)_SEEDS),$(eval $(call CHASE_SHARD_RULE,$(p),$(s)))))

chase-shards: $(foreach s,$(CHASE_SHARDS),$(CHASE_DIR)/$(s).status)

# Build, shards, then the check. The shell's times builtin gives the CPU time of all three.
chase:
	@rm -rf $(CHASE_DIR)
	@mkdir -p $(CHASE_DIR)
	@start=$$(date +%s); status=0; \
	$(foreach p,$(CHASE_PROFILES),echo "chase: profile $(p), seeds $(chase_$(p)_SEEDS), $(chase_$(p)_WORDS) words each";) \
	echo "chase: $(CHASE_JOBS) processes"; \
	$(MAKE) --no-print-directory $(CHASE_BUILD)/build.status; \
	if [ "$$(cat $(CHASE_BUILD)/build.status)" != ok ]; then \
	  echo "chase: FAIL, $$(cat $(CHASE_BUILD)/build.status)"; exit 1; fi; \
	sim_start=$$(date +%s); \
	$(MAKE) --no-print-directory -j $(CHASE_JOBS) chase-shards; \
	echo "chase: simulation done in $$(($$(date +%s) - sim_start)) s"; \
	for s in $(CHASE_SHARDS); do \
	  result=$$(cat $(CHASE_DIR)/$$s.status); \
	  printf 'chase: shard %-10s %s\n' $$s "$$result"; \
	  case "$$result" in PASS) ;; *) status=1 ;; esac; \
	done; \
	check_start=$$(date +%s); \
	$(PYTHON) dv/model/py/rtl_chase_check.py --words $(CHASE_WORD_FILES) --jobs $(CHASE_JOBS) \
	  --per-profile --expect $(foreach p,$(CHASE_PROFILES),$(p)=$(chase_$(p)_MIN)) \
	  2>&1 | tee $(CHASE_DIR)/check.log || status=1; \
	echo "chase: check done in $$(($$(date +%s) - check_start)) s"; \
	times > $(CHASE_DIR)/times.txt; \
	cpu=$$(awk 'NR == 2 { split($$1, u, /[ms]/); split($$2, s, /[ms]/); \
	  printf "%d", u[1] * 60 + u[2] + s[1] * 60 + s[2] }' $(CHASE_DIR)/times.txt); \
	echo "chase: run time $$(($$(date +%s) - start)) s, CPU time $$cpu s"; \
	if [ $$status -ne 0 ]; then echo "chase: FAIL"; exit 1; fi; \
	echo "chase: PASS"
