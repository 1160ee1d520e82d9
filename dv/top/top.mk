SHELL := bash
.SHELLFLAGS := -o pipefail -c

VERILATOR ?= verilator
PYTHON ?= python3
TOP_BUILD ?= build/top
TOP_OBJ = $(TOP_BUILD)/obj
TOP_CASES = $(TOP_BUILD)/cases
TOP_LOGS = $(TOP_BUILD)/logs
TOP_SIM = $(TOP_OBJ)/Vdfh_top
TOP_TESTS ?= $(shell awk '!/^[[:space:]]*(\#|$$)/ {print $$1}' dv/top/tests.txt)
TOP_TIMEOUT ?= 600
TOP_JOBS ?= 2
KNOWN_FAILURES = dv/known_failures.txt
# shell test of whether dv/known_failures.txt lists a top-level test by name, as top.<name> or as top
known_failure = [ -f $(KNOWN_FAILURES) ] && \
  awk -v n="$(1)" '$$1 == n || $$1 == "top." n || $$1 == "top" {f = 1} END {exit !f}' $(KNOWN_FAILURES)
COVERAGE ?= 1
COVERAGE_DIR ?= build/coverage/top

ifneq ($(shell command -v ccache),)
export OBJCACHE = ccache
export CCACHE_DIR ?= $(abspath build)/ccache
endif

HARNESS_SOURCES = $(abspath dv/top/harness.cpp dv/top/model.cpp)
HARNESS_HEADERS = dv/top/model.h dv/top/pcap.h
TOP_LIST ?= rtl/dfh_top.f
RTL_SOURCES = $(shell cat $(TOP_LIST))
# property modules, bound into the design so that every test checks them. make formal proves those
# that a .sby file names.
PROPERTY_SOURCES = $(wildcard dv/formal/dfh_*_props.sv) $(wildcard dv/formal/*_bind.sv)

# with COVERAGE=1 a bound module writes the counts of each test to its own file in COVERAGE_DIR
ifeq ($(COVERAGE),1)
COVERAGE_CONFIG = $(TOP_BUILD)/coverage.vlt
COVERAGE_FLAGS = --coverage-line --coverage-user
COVERAGE_SOURCES = dv/coverage/dfh_cov_dump.sv $(abspath dv/coverage/dfh_cov_dump.cpp) $(COVERAGE_CONFIG)
endif

# The constructors and initial blocks run once, so they are compiled without optimization, which
# takes about a fifth off the build and leaves the run time as it was.
TOP_OPT ?= OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1
VERILATOR_FLAGS = --cc --build --exe --assert --x-assign unique --x-initial unique \
  -Wno-fatal -Wno-lint -Wno-style -j $(TOP_JOBS) \
  -CFLAGS "-std=c++17 -I$(abspath dv/top)" \
  -MAKEFLAGS "$(TOP_OPT)" \
  --top-module dfh_top -Mdir $(TOP_OBJ) -o Vdfh_top $(COVERAGE_FLAGS)
BUILD_COMMAND = $(VERILATOR) $(VERILATOR_FLAGS) -f $(TOP_LIST) $(PROPERTY_SOURCES) $(COVERAGE_SOURCES) $(HARNESS_SOURCES)

# The command is kept in a file that changes only with it, so that a change of flags rebuilds.
# The job count is left out because it does not change the model.
TOP_COMMAND = $(TOP_BUILD)/command.txt
COMMAND_TEXT = $(subst -j $(TOP_JOBS) ,,$(BUILD_COMMAND))
$(shell mkdir -p $(TOP_BUILD); echo '$(COMMAND_TEXT)' | cmp -s - $(TOP_COMMAND) || echo '$(COMMAND_TEXT)' > $(TOP_COMMAND))

.PHONY: test-top top-build top-cases regress-top

$(TOP_SIM): $(RTL_SOURCES) $(TOP_LIST) $(PROPERTY_SOURCES) $(COVERAGE_SOURCES) $(HARNESS_SOURCES) $(HARNESS_HEADERS) $(TOP_COMMAND)
	@mkdir -p $(TOP_OBJ)
	TIMEFORMAT="build %U %S %R"; { time $(BUILD_COMMAND) > $(TOP_BUILD)/build.log 2>&1; } 2> $(TOP_BUILD)/build.time \
	  || { tail -n 30 $(TOP_BUILD)/build.log; exit 1; }

# the file and top-file entries of dv/coverage/exclusions.txt are built without coverage points
$(COVERAGE_CONFIG): dv/coverage/exclusions.txt
	@mkdir -p $(@D)
	@{ echo '`verilator_config'; \
	  awk '($$1 == "file" || $$1 == "top-file") && NF == 2 { print "coverage_off -file \"*" $$2 "\"" }' $<; } > $@

top-build: $(TOP_SIM)

top-cases:
	@rm -rf $(TOP_CASES)
	@mkdir -p $(TOP_CASES)
	$(PYTHON) dv/scripts/gen_feeds.py --out $(TOP_CASES) \
	  $(foreach t,$(TOP_TESTS),$(t):$(shell awk '$$1 == "$(t)" {print $$2}' dv/top/tests.txt))

# The longest tests start first, so that the last ones to finish are short and no job idles long.
TOP_LONG ?= gap_sustained gap_marker_pop cx_new_marker gap_reply_wait gap_split_expiry all_channels \
  gap_quota_reply gap_pool_cascade cx_lost_behind_gap overflow cx_expiry_tag
TOP_ORDER = $(foreach t,$(TOP_LONG),$(filter $(t),$(TOP_TESTS))) $(filter-out $(TOP_LONG),$(TOP_TESTS))

# Every test runs and reports, a build failure fails them all and a case that cannot be
# generated fails its own test. The cases are generated up front by one process beside the
# build, because the scapy import costs about as much as a short case, and a case missing from
# it is generated again by its own test.
test-top:
	@rm -rf $(TOP_CASES); \
	mkdir -p $(TOP_LOGS) $(TOP_CASES) $(if $(COVERAGE_SOURCES),$(COVERAGE_DIR)); \
	specs=""; \
	for name in $(TOP_TESTS); do specs="$$specs $$name:$$(awk -v n="$$name" '$$1 == n {print $$2}' dv/top/tests.txt)"; done; \
	( TIMEFORMAT="cases %U %S %R"; \
	  { time $(PYTHON) dv/scripts/gen_feeds.py --out $(TOP_CASES) $$specs > $(TOP_LOGS)/cases.log 2>&1; } 2> $(TOP_LOGS)/cases.time ) & \
	cases=$$!; \
	setup=""; \
	$(MAKE) --no-print-directory -f dv/top/top.mk top-build || setup="build failed, see $(TOP_BUILD)/build.log"; \
	wait $$cases || true; \
	run_one() { \
	  name=$$1; seed=$$(awk -v n="$$name" '$$1 == n {print $$2}' dv/top/tests.txt); \
	  log=$(TOP_LOGS)/$$name.log; times=$(TOP_LOGS)/$$name.time; rc=0; \
	  rm -f $(TOP_LOGS)/$$name.req.pcap* $(TOP_LOGS)/$$name.gen.log $(COVERAGE_DIR)/$$name.dat $$times; \
	  TIMEFORMAT="gen %U %S %R"; \
	  if [ ! -f $(TOP_CASES)/$$name/scenario.txt ] && \
	    ! { time $(PYTHON) dv/scripts/gen_feeds.py --out $(TOP_CASES) $$name:$$seed > $(TOP_LOGS)/$$name.gen.log 2>&1; } 2> $$times; then \
	    echo "FAIL $$name no case, see $(TOP_LOGS)/$$name.gen.log"; return; \
	  fi; \
	  TIMEFORMAT="sim %U %S %R"; \
	  { time $(if $(COVERAGE_SOURCES),DFH_COVERAGE_DIR=$(abspath $(COVERAGE_DIR))) timeout $(TOP_TIMEOUT) $(TOP_SIM) +test=$$name +seed=$$seed +case=$(TOP_CASES)/$$name \
	    +req_pcap=$(TOP_LOGS)/$$name.req.pcap \
	    +verilator+rand+reset+2 +verilator+seed+$$seed > $$log 2>&1; } 2>> $$times || rc=$$?; \
	  if [ $$rc -eq 124 ]; then echo "FAIL $$name timeout after $(TOP_TIMEOUT) s"; \
	  elif [ $$rc -ge 128 ]; then echo "FAIL $$name crash signal $$((rc - 128))"; \
	  elif [ $$rc -ne 0 ] || ! grep -qx "PASS $$name" $$log; then \
	    echo "FAIL $$name $$(grep -m1 -E '^error|%Error' $$log || tail -n 1 $$log)"; \
	  else echo "PASS $$name"; fi; \
	}; \
	export -f run_one; \
	if [ -n "$$setup" ]; then \
	  for name in $(TOP_TESTS); do echo "FAIL $$name $$setup"; done; \
	else \
	  printf '%s\n' $(TOP_ORDER) | xargs -P $(TOP_JOBS) -I{} bash -c 'run_one {}'; \
	fi > $(TOP_BUILD)/results.txt; \
	passed=0; failed=0; unexpected=0; \
	for name in $(TOP_TESTS); do \
	  line=$$(grep -m1 -E "^(PASS|FAIL) $$name( |$$)" $(TOP_BUILD)/results.txt || echo "FAIL $$name no result"); \
	  echo "$$line"; \
	  known=0; \
	  if $(call known_failure,$$name); then \
	    known=1; \
	  fi; \
	  if [ "$${line%% *}" = PASS ]; then \
	    passed=$$((passed + 1)); \
	    [ $$known -eq 0 ] || echo "  listed as a known failure"; \
	    continue; \
	  fi; \
	  failed=$$((failed + 1)); \
	  if [ $$known -eq 1 ]; then echo "  listed as a known failure"; \
	  else unexpected=$$((unexpected + 1)); fi; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	largest=$$(cat $(addprefix $(TOP_LOGS)/,$(addsuffix .log,$(TOP_TESTS))) 2> /dev/null | \
	  sed -n 's/^measure port order: .*largest lateness \(-\?[0-9]*\) cycles.*/\1/p' | sort -n | tail -n 1); \
	echo "port order: largest lateness $${largest:-none} cycles against the due cycle"; \
	[ $$unexpected -eq 0 ]

# Release seeds, outside ci. Every test runs again on each seed of TOP_SEEDS in place of its seed
# in dv/top/tests.txt. A run whose case and seed equal those of a ci run or of an earlier run
# would repeat it exactly, so it is reported as the same run and not started.
TOP_SEEDS ?= 2 3
SEEDS_BUILD = $(TOP_BUILD)/seeds

regress-top:
	@rm -rf $(SEEDS_BUILD); \
	mkdir -p $(SEEDS_BUILD); \
	generators=""; \
	for seed in own $(TOP_SEEDS); do \
	  specs=""; \
	  for name in $(TOP_TESTS); do \
	    own=$$(awk -v n="$$name" '$$1 == n {print $$2}' dv/top/tests.txt); \
	    specs="$$specs $$name:$${seed/own/$$own}"; \
	  done; \
	  mkdir -p $(SEEDS_BUILD)/$$seed/cases $(SEEDS_BUILD)/$$seed/logs \
	    $(if $(COVERAGE_SOURCES),$(SEEDS_BUILD)/$$seed/coverage); \
	  $(PYTHON) dv/scripts/gen_feeds.py --out $(SEEDS_BUILD)/$$seed/cases $$specs \
	    > $(SEEDS_BUILD)/$$seed/cases.log 2>&1 & \
	  generators="$$generators $$!"; \
	done; \
	setup=""; \
	$(MAKE) --no-print-directory -f dv/top/top.mk top-build || setup="build failed, see $(TOP_BUILD)/build.log"; \
	for pid in $$generators; do wait $$pid || true; done; \
	\
	fingerprint() { \
	  [ -f $$1/scenario.txt ] || return 1; \
	  ( cd $$1 && for file in *; do echo "$$file"; \
	    if [ "$$file" = scenario.txt ]; then tail -n +2 "$$file"; else cat "$$file"; fi; done ) | sha1sum | cut -d ' ' -f 1; \
	}; \
	declare -A first; \
	for name in $(TOP_TESTS); do \
	  own=$$(awk -v n="$$name" '$$1 == n {print $$2}' dv/top/tests.txt); \
	  print=$$(fingerprint $(SEEDS_BUILD)/own/cases/$$name) && first["$$own $$print"]="the ci run of $$name"; \
	done; \
	plan=$(SEEDS_BUILD)/plan.txt; : > $$plan; \
	fixed=""; \
	for name in $(TOP_TESTS); do \
	  same=yes; \
	  own_print=$$(fingerprint $(SEEDS_BUILD)/own/cases/$$name) || same=no; \
	  for seed in $(TOP_SEEDS); do \
	    print=$$(fingerprint $(SEEDS_BUILD)/$$seed/cases/$$name) || { same=no; echo "RUN $$name $$seed" >> $$plan; continue; }; \
	    [ "$$print" = "$$own_print" ] || same=no; \
	    if [ -n "$${first["$$seed $$print"]}" ]; then \
	      echo "SAME $$name $$seed as $${first["$$seed $$print"]}" >> $$plan; \
	    else \
	      first["$$seed $$print"]="$$name on seed $$seed"; \
	      echo "RUN $$name $$seed" >> $$plan; \
	    fi; \
	  done; \
	  [ $$same = no ] || fixed="$$fixed $$name"; \
	done; \
	\
	run_one() { \
	  name=$$1; seed=$$2; dir=$(SEEDS_BUILD)/$$seed; \
	  log=$$dir/logs/$$name.log; times=$$dir/logs/$$name.time; rc=0; \
	  TIMEFORMAT="gen %U %S %R"; \
	  if [ ! -f $$dir/cases/$$name/scenario.txt ] && \
	    ! { time $(PYTHON) dv/scripts/gen_feeds.py --out $$dir/cases $$name:$$seed > $$dir/logs/$$name.gen.log 2>&1; } 2> $$times; then \
	    echo "FAIL $$name $$seed no case, see $$dir/logs/$$name.gen.log"; return; \
	  fi; \
	  TIMEFORMAT="sim %U %S %R"; \
	  { time $(if $(COVERAGE_SOURCES),DFH_COVERAGE_DIR=$(abspath $(SEEDS_BUILD))/$$seed/coverage) timeout $(TOP_TIMEOUT) \
	    $(TOP_SIM) +test=$$name +seed=$$seed +case=$$dir/cases/$$name +req_pcap=$$dir/logs/$$name.req.pcap \
	    +verilator+rand+reset+2 +verilator+seed+$$seed > $$log 2>&1; } 2>> $$times || rc=$$?; \
	  if [ $$rc -eq 124 ]; then echo "FAIL $$name $$seed timeout after $(TOP_TIMEOUT) s"; \
	  elif [ $$rc -ge 128 ]; then echo "FAIL $$name $$seed crash signal $$((rc - 128))"; \
	  elif [ $$rc -ne 0 ] || ! grep -qx "PASS $$name" $$log; then \
	    echo "FAIL $$name $$seed $$(grep -m1 -E '^error|%Error' $$log || tail -n 1 $$log)"; \
	  else echo "PASS $$name $$seed"; fi; \
	}; \
	export -f run_one; \
	if [ -n "$$setup" ]; then \
	  awk '$$1 == "RUN" {print "FAIL", $$2, $$3, setup}' setup="$$setup" $$plan; \
	else \
	  for name in $(TOP_ORDER); do awk -v n="$$name" '$$1 == "RUN" && $$2 == n {print $$2, $$3}' $$plan; done \
	    | xargs -P $(TOP_JOBS) -L 1 bash -c 'run_one $$0 $$1'; \
	fi > $(SEEDS_BUILD)/results.txt; \
	\
	passed=0; failed=0; unexpected=0; repeated=0; \
	for seed in $(TOP_SEEDS); do \
	  for name in $(TOP_TESTS); do \
	    same=$$(awk -v n="$$name" -v s="$$seed" '$$1 == "SAME" && $$2 == n && $$3 == s {$$1 = $$2 = $$3 = ""; print substr($$0, 4)}' $$plan); \
	    if [ -n "$$same" ]; then \
	      echo "SAME $$name $$seed, $$same"; repeated=$$((repeated + 1)); continue; \
	    fi; \
	    line=$$(grep -m1 -E "^(PASS|FAIL) $$name $$seed( |$$)" $(SEEDS_BUILD)/results.txt || echo "FAIL $$name $$seed no result"); \
	    order=$$(sed -n 's/^measure port order: //p' $(SEEDS_BUILD)/$$seed/logs/$$name.log 2> /dev/null); \
	    if [ "$${line%% *}" = PASS ] && [ -z "$$order" ]; then line="FAIL $$name $$seed no port order figure in the log"; fi; \
	    late=$$(echo "$$order" | sed -n 's/.*largest lateness \(-\?[0-9]*\) cycles.*/\1/p'); \
	    if [ "$${line%% *}" = PASS ] && [ -n "$$late" ] && [ "$$late" -gt 0 ]; then \
	      line="FAIL $$name $$seed port order rule exceeded by $$late cycles"; \
	    fi; \
	    echo "$$line$${order:+ (port order: $$order)}"; \
	    if [ "$${line%% *}" = PASS ]; then passed=$$((passed + 1)); continue; fi; \
	    failed=$$((failed + 1)); \
	    if $(call known_failure,$$name); then \
	      echo "  listed as a known failure"; \
	    else unexpected=$$((unexpected + 1)); fi; \
	  done; \
	done; \
	echo "cases that do not depend on the seed, run for the testbench's own random handshakes, idle data and initial state:"; \
	echo "$$fixed" | fmt -w 100 | sed 's/^ */  /'; \
	largest=$$(cat $(addsuffix /logs/*.log,$(addprefix $(SEEDS_BUILD)/,$(TOP_SEEDS))) 2> /dev/null | \
	  sed -n 's/^measure port order: .*largest lateness \(-\?[0-9]*\) cycles.*/\1/p' | sort -n | tail -n 1); \
	echo "port order: largest lateness $${largest:-none} cycles against the due cycle"; \
	echo "seeds $(TOP_SEEDS): $$passed passed, $$failed failed, $$repeated same as another run"; \
	[ $$unexpected -eq 0 ]
