SHELL := bash
.SHELLFLAGS := -o pipefail -c
.DEFAULT_GOAL := ci

UNITS = rx lkp hdr seq gap out dma csr buf rcv pmu
MUTANT_UNITS = rx lkp hdr seq gap out dma csr buf rcv pmu
MUTANT_JOBS ?= 2
SEEDS ?= 1
REGRESS_SEEDS ?= 2 3
# The unit run limit counts processor time, so that a run beside other jobs is not cut short by a
# busy machine. The wall-clock limit only catches a run that hangs without running.
SIM_TIMEOUT ?= 300
SIM_WALL_TIMEOUT ?= 1800
MODEL_TIMEOUT ?= 300
MODELS = gap_recovery channel_pipeline

TOP = dfh_top
TOP_LIST = rtl/dfh_top.f
WAIVERS = rtl/lint/verilator.vlt
BUILD = build
RESULTS = $(BUILD)/results

VERILATOR ?= verilator
YOSYS ?= yosys
SLANG ?= slang
RUMUR ?= rumur
CC = cc
MODEL_CFLAGS = -O2 -mcx16 -pthread

# -O1 builds the unit testbenches faster than Verilator's default -Os, and they also run faster.
# A unit whose run is short beside its build compiles with -O0 instead, which takes less than
# half the time and runs up to ten times slower. The units in SIM_OPT_UNITS keep -O1, because
# -O0 saves them less than it adds to their run. A caller that runs one build many times, such
# as a mutant run, can list every unit there.
SIM_OPT = -O1
SIM_OPT_UNITS ?= rx lkp hdr seq gap dma buf rcv pmu
SIM_FLAGS = --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j 2 -MAKEFLAGS "OPT_FAST=$(SIM_OPT)"

# The tests run instrumented unless COVERAGE=0, so that make ci gets its coverage from the same
# runs. A mutant row that runs in its own copy builds the same way, which keeps its compile in ccache.
COVERAGE ?= 1
COVERAGE_BUILD = $(BUILD)/coverage
ifeq ($(COVERAGE),1)
COVERAGE_CONFIG = $(COVERAGE_BUILD)/units.vlt
SIM_FLAGS += --coverage-line --coverage-user $(COVERAGE_CONFIG)
endif

UNIT_RUNS = $(foreach unit,$(UNITS),$(foreach seed,$(SEEDS),$(unit).$(seed)))
UNIT_RESULTS = $(addprefix $(RESULTS)/,$(addsuffix .result,$(UNIT_RUNS)))

# Every Verilator build compiles through ccache when it is installed. The mutant copies then
# recompile only the few generated files that their fault changes.
ifneq ($(shell command -v ccache),)
export OBJCACHE = ccache
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
endif

.PHONY: ci lint lint-top lint-slang test test-units test-top regress regress-top elab model mutants mutants-equiv mutants-m107
.PHONY: synth synth-split power clean FORCE
.PHONY: $(addprefix lint-,$(UNITS)) $(addprefix test-,$(UNITS)) $(addprefix model-,$(MODELS))
.PHONY: $(addprefix synth-,$(UNITS))

define need_tool
	@command -v $(1) > /dev/null || { echo "error: $(1) not found on PATH"; exit 1; }
endef

# The targets run side by side under the job server of make ci, so that a long single-threaded step
# such as elab shares the machine with the test runs. Each one runs even when another failed and
# writes its own log and result line. coverage reads the data of test.
CI_TARGETS = test elab lint formal coverage mutants
CI_BUILD = $(BUILD)/ci
.PHONY: $(addprefix ci-,$(CI_TARGETS))

ci:
	@rm -rf $(CI_BUILD)
	@$(MAKE) -k --no-print-directory $(addprefix ci-,$(CI_TARGETS)) || true
	@failed=""; \
	for target in $(CI_TARGETS); do \
	  line=$$(cat $(CI_BUILD)/$$target.result 2> /dev/null || echo "FAIL $$target: no result"); \
	  echo "$$line"; \
	  [ "$${line%% *}" = PASS ] || failed="$$failed $$target"; \
	done; \
	if [ -n "$$failed" ]; then echo "ci failed:$$failed"; exit 1; fi; \
	echo "ci passed"

ci-coverage: ci-test

# processor time is that of the target's own make and everything it waited for
$(addprefix ci-,$(CI_TARGETS)): ci-%:
	@mkdir -p $(CI_BUILD)
	@echo "$* started"
	@start=$$(date +%s); rc=0; \
	$(MAKE) -k --no-print-directory $* > $(CI_BUILD)/$*.log 2>&1 || rc=$$?; \
	times > $(CI_BUILD)/$*.times; \
	cpu=$$(awk 'NR == 2 { for (i = 1; i <= 2; i++) { split($$i, t, /[ms]/); sum += t[1] * 60 + t[2] } \
	  printf "%.0f", sum }' $(CI_BUILD)/$*.times); \
	cat $(CI_BUILD)/$*.log; \
	if [ $$rc -eq 0 ]; then status=PASS; else status=FAIL; fi; \
	echo "$$status $*: $$(( $$(date +%s) - start )) s, $$cpu s of processor time" | tee $(CI_BUILD)/$*.result

# lint

lint: lint-top lint-slang $(addprefix lint-,$(UNITS))
	@echo "lint passed: $(TOP) and units $(UNITS)"

lint-top:
	$(call need_tool,$(VERILATOR))
	$(VERILATOR) -Wall --lint-only $(WAIVERS) -f $(TOP_LIST) --top-module $(TOP)

lint-slang:
	@if command -v $(SLANG) > /dev/null; then \
	  echo "$(SLANG) -Wextra -Werror --top $(TOP) -f $(TOP_LIST)"; \
	  $(SLANG) -Wextra -Werror --top $(TOP) -f $(TOP_LIST); \
	elif command -v $(YOSYS) > /dev/null; then \
	  echo "$(YOSYS) read_slang -Wextra -Werror --top $(TOP) -f $(TOP_LIST)"; \
	  $(YOSYS) -q -p "read_slang -Wextra -Werror --top $(TOP) -f $(TOP_LIST)"; \
	else \
	  echo "error: neither $(SLANG) nor $(YOSYS) found on PATH"; exit 1; \
	fi

# a unit is linted alone from the rtl lines of its testbench list
$(addprefix lint-,$(UNITS)): lint-%:
	$(call need_tool,$(VERILATOR))
	@test -f dv/$*/tb.f || { echo "error: dv/$*/tb.f is missing, unit $* cannot be linted"; exit 1; }
	@mkdir -p $(BUILD)/lint
	@grep -v -e '^[[:space:]]*$$' -e '^[[:space:]]*//' -e 'dv/' dv/$*/tb.f > $(BUILD)/lint/$*.f
	$(VERILATOR) -Wall --lint-only $(WAIVERS) -f $(BUILD)/lint/$*.f --top-module dfh_$*

# test

# a build or a run writes one result line and never stops make, so every run is reported
# the file entries of dv/coverage/exclusions.txt are built without coverage points, and the
# top-file entries keep theirs because the unit runs measure them
$(COVERAGE_BUILD)/units.vlt: dv/coverage/exclusions.txt
	@mkdir -p $(@D)
	@{ echo '`verilator_config'; \
	  awk '$$1 == "file" && NF == 2 { print "coverage_off -file \"*" $$2 "\"" }' $<; } > $@

$(BUILD)/%/build.status: FORCE $(COVERAGE_CONFIG)
	@mkdir -p $(@D)
	@if ! command -v $(VERILATOR) > /dev/null; then \
	  echo "FAIL missing $(VERILATOR) not found on PATH" > $@; \
	elif [ ! -f dv/$*/tb.f ]; then \
	  echo "FAIL missing dv/$*/tb.f" > $@; \
	elif TIMEFORMAT="build %U %S %R"; { time $(VERILATOR) $(SIM_FLAGS) --top-module tb_dfh_$* -f dv/$*/tb.f \
	    -Mdir $(BUILD)/$* -o sim > $(BUILD)/$*/build.log 2>&1; } 2> $(BUILD)/$*/build.time; then \
	  echo "PASS" > $@; \
	else \
	  echo "FAIL build see $(BUILD)/$*/build.log" > $@; \
	fi

$(foreach unit,$(filter-out $(SIM_OPT_UNITS),$(UNITS)),$(eval $(BUILD)/$(unit)/build.status: SIM_OPT = -O0))

# the build of a unit is shared by its seeds, so it is a prerequisite made once
$(foreach unit,$(UNITS),$(eval \
  $(foreach seed,$(SEEDS),$(RESULTS)/$(unit).$(seed).result): $(BUILD)/$(unit)/build.status))

$(UNIT_RESULTS): $(RESULTS)/%.result: FORCE
	@mkdir -p $(RESULTS)
	@unit=$(word 1,$(subst ., ,$*)); seed=$(word 2,$(subst ., ,$*)); \
	log=$(RESULTS)/$*.log; \
	read -r status kind detail < $(BUILD)/$$unit/build.status; \
	data=$(COVERAGE_BUILD)/units/$*.dat; \
	rm -f $$data; \
	if [ "$$status" != PASS ]; then \
	  echo "FAIL $$kind $$detail" > $@; \
	else \
	  rc=0; \
	  mkdir -p $(COVERAGE_BUILD)/units; \
	  TIMEFORMAT="sim %U %S %R"; \
	  ulimit -S -t $(SIM_TIMEOUT) && ulimit -H -t $$(($(SIM_TIMEOUT) + 10)); \
	  { time timeout $(SIM_WALL_TIMEOUT) $(BUILD)/$$unit/sim +seed=$$seed +verilator+rand+reset+2 \
	    $(if $(filter 1,$(COVERAGE)),+verilator+coverage+file+$$data) > $$log 2>&1; } 2> $(RESULTS)/$*.time || rc=$$?; \
	  if [ $$rc -eq 124 ]; then echo "FAIL timeout after $(SIM_WALL_TIMEOUT) s of wall-clock time, see $$log" > $@; \
	  elif [ $$rc -eq 152 ]; then echo "FAIL timeout after $(SIM_TIMEOUT) s of processor time, see $$log" > $@; \
	  elif [ $$rc -ge 128 ]; then echo "FAIL crash signal $$((rc - 128)), see $$log" > $@; \
	  elif [ $$rc -ne 0 ]; then echo "FAIL check exit $$rc, see $$log" > $@; \
	  elif ! grep -q '^PASS' $$log; then echo "FAIL check no PASS line, see $$log" > $@; \
	  else echo "PASS" > $@; fi; \
	fi

$(RESULTS)/top.result: FORCE
	@mkdir -p $(RESULTS)
	@log=$(RESULTS)/top.log; \
	if [ ! -f dv/top/top.mk ]; then \
	  echo "FAIL missing dv/top/top.mk" > $@; \
	else \
	  rc=0; \
	  $(MAKE) --no-print-directory -f dv/top/top.mk test-top COVERAGE=$(COVERAGE) \
	    COVERAGE_DIR=$(COVERAGE_BUILD)/top > $$log 2>&1 || rc=$$?; \
	  if [ $$rc -ne 0 ]; then echo "FAIL check exit $$rc, see $$log" > $@; \
	  elif ! grep -qw PASS $$log; then echo "FAIL check no PASS line, see $$log" > $@; \
	  else echo "PASS" > $@; fi; \
	fi

# the top-level suite is the longest piece, so it starts first and the unit builds fill the other jobs
test: $(RESULTS)/top.result $(UNIT_RESULTS)
	@scripts/summary.sh $(RESULTS) $(UNIT_RUNS) top

test-units: $(UNIT_RESULTS)
	@scripts/summary.sh $(RESULTS) $(UNIT_RUNS)

# the seeds that ci leaves out, of the unit testbenches and then of the top-level tests
regress:
	@rc=0; \
	$(MAKE) --no-print-directory test-units SEEDS="$(REGRESS_SEEDS)" || rc=1; \
	$(MAKE) --no-print-directory regress-top || rc=1; \
	exit $$rc

# The top-level runs are built without coverage, because make coverage reads only the ci runs
# and the instrumented runs take twice as long. The top-level model is rebuilt for them.
regress-top:
	@$(MAKE) --no-print-directory -f dv/top/top.mk regress-top COVERAGE=0 TOP_SEEDS="$(REGRESS_SEEDS)"

$(addprefix test-,$(UNITS)): test-%: FORCE
	@$(MAKE) --no-print-directory $(foreach seed,$(SEEDS),$(RESULTS)/$*.$(seed).result)
	@scripts/summary.sh $(RESULTS) $(foreach seed,$(SEEDS),$*.$(seed))

test-top: $(RESULTS)/top.result
	@scripts/summary.sh $(RESULTS) top

# elaboration checks

elab:
	$(call need_tool,$(YOSYS))
	@scripts/elab.sh $(TOP) $(TOP_LIST) $(BUILD)/elab

# protocol models, outside ci

model: $(addprefix model-,$(MODELS))

$(addprefix model-,$(MODELS)): model-%:
	$(call need_tool,$(RUMUR))
	$(call need_tool,$(CC))
	@test -f model/$*.m || { echo "error: model/$*.m is missing"; exit 1; }
	@mkdir -p $(BUILD)/model
	$(RUMUR) --deadlock-detection stuck --output $(BUILD)/model/$*.c model/$*.m
	$(CC) $(MODEL_CFLAGS) -o $(BUILD)/model/$* $(BUILD)/model/$*.c
	@start=$$(date +%s); rc=0; \
	timeout $(MODEL_TIMEOUT) $(BUILD)/model/$* > $(BUILD)/model/$*.log 2>&1 || rc=$$?; \
	tail -n 12 $(BUILD)/model/$*.log; \
	echo "$*: $$(( $$(date +%s) - start )) s"; \
	if [ $$rc -eq 124 ]; then echo "error: $* ran past $(MODEL_TIMEOUT) s"; exit 1; fi; \
	if [ $$rc -ne 0 ] || ! grep -q 'No error found' $(BUILD)/model/$*.log; then \
	  echo "error: $* failed, see $(BUILD)/model/$*.log"; exit 1; fi

# mutants

# every row of the table, each unit built once with all its rows behind a run-time selector
mutants:
	$(call need_tool,python3)
	$(call need_tool,$(VERILATOR))
	$(call need_tool,$(YOSYS))
	$(call need_tool,eqy)
	@python3 scripts/mutants.py run --units "$(MUTANT_UNITS)" --jobs $(MUTANT_JOBS)

# the rows marked equivalent, each proved again against its module by eqy
mutants-equiv:
	$(call need_tool,python3)
	$(call need_tool,$(YOSYS))
	$(call need_tool,eqy)
	@python3 scripts/mutants.py prove --jobs $(MUTANT_JOBS)

# M107 over the whole of dfh_seq, the original beside a faulted copy, with the decisions cut
# and proved apart (dv/mutants/equiv/m107.sby). The fault is taken from its row of the table.
MITER_BUILD = $(BUILD)/mutants/miter
MITER_TIMEOUT ?= 7200
MITER_WALL_TIMEOUT ?= 7200

mutants-m107:
	$(call need_tool,python3)
	$(call need_tool,$(SBY))
	$(call need_tool,$(YOSYS))
	$(call need_tool,bitwuzla)
	@rm -rf $(MITER_BUILD) && mkdir -p $(MITER_BUILD)
	@cp rtl/dfh_pkg.sv rtl/seq/*.sv dv/mutants/equiv/m107* dv/mutants/equiv/ram_cut.sv dv/mutants/equiv/decide_cut.sv $(MITER_BUILD)/
	@python3 scripts/mutants.py apply M107 > $(MITER_BUILD)/faulted.sv
	@sed 's/^module dfh_seq_prep$$/module dfh_seq_prep_gate/' $(MITER_BUILD)/faulted.sv \
	  > $(MITER_BUILD)/dfh_seq_prep_gate.sv
	@sed -e 's/^module dfh_seq$$/module dfh_seq_gate/' -e 's/^  dfh_seq_prep u_prep ($$/  dfh_seq_prep_gate u_prep (/' \
	  rtl/seq/dfh_seq.sv > $(MITER_BUILD)/dfh_seq_gate.sv
	@test "$$(grep -c -e '^module dfh_seq_prep_gate$$' $(MITER_BUILD)/dfh_seq_prep_gate.sv)" = 1 && \
	  test "$$(grep -c -e '^module dfh_seq_gate$$' -e '^  dfh_seq_prep_gate u_prep ($$' $(MITER_BUILD)/dfh_seq_gate.sv)" = 2 || \
	  { echo "error: the faulted copy of dfh_seq could not be renamed"; exit 1; }
	+@for task in reader unit; do \
	  start=$$(date +%s); rc=0; \
	  (cd $(MITER_BUILD) && ulimit -S -t $(MITER_TIMEOUT) && ulimit -H -t $$(($(MITER_TIMEOUT) + 10)) && \
	    timeout $(MITER_WALL_TIMEOUT) $(SBY) -f m107.sby $$task) > $(MITER_BUILD)/$$task.log 2>&1 || rc=$$?; \
	  cpu=$$(sed -n 's/.*Elapsed process time.*(\([0-9]*\)).*/\1/p' $(MITER_BUILD)/$$task.log | tail -n 1); \
	  if [ $$rc -eq 124 ]; then status="FAIL wall-clock timeout after $(MITER_WALL_TIMEOUT) s"; \
	  elif [ $$rc -ne 0 ] || ! grep -q 'DONE (PASS' $(MITER_BUILD)/$$task.log; then \
	    status="FAIL, see $(MITER_BUILD)/$$task.log"; \
	  else status=PASS; fi; \
	  echo "$$status M107 $$task: $$(( $$(date +%s) - start )) s, $${cpu:-unknown} s of processor time" \
	    | tee $(MITER_BUILD)/$$task.result; \
	done; ! grep -q '^FAIL' $(MITER_BUILD)/reader.result $(MITER_BUILD)/unit.result

# synthesis and timing, outside ci

# largest units first, so that two side by side finish close together
SYNTH_ORDER = rcv out buf gap dma seq csr rx lkp hdr pmu
SYNTH_JOBS ?= 2

synth:
	$(call need_tool,$(YOSYS))
	$(call need_tool,openroad)
	@SYNTH_JOBS=$(SYNTH_JOBS) scripts/synth.sh $(TOP) $(TOP_LIST) $(BUILD)/synth $(addprefix dfh_,$(SYNTH_ORDER))

# one unit alone, from the rtl lines of its testbench list, with the same flow and clock; its
# netlist is kept with those of the block run and reused by it while the rtl is unchanged
$(addprefix synth-,$(UNITS)): synth-%:
	$(call need_tool,$(YOSYS))
	$(call need_tool,openroad)
	@test -f dv/$*/tb.f || { echo "error: dv/$*/tb.f is missing"; exit 1; }
	@mkdir -p $(BUILD)/synth-$*
	@grep -v -e '^[[:space:]]*$$' -e '^[[:space:]]*//' -e 'dv/' dv/$*/tb.f > $(BUILD)/synth-$*/rtl.f
	@SYNTH_UNITS=$(BUILD)/synth/units scripts/synth.sh dfh_$* $(BUILD)/synth-$*/rtl.f $(BUILD)/synth-$*

# The cells of each sub-module of one unit, mapped as in synth-<unit> with the hierarchy kept, for
# choosing the sub-modules that are laid out alone. The flattened count of synth-<unit> is given
# beside the total where its report is in the build.
SPLIT_LIMIT ?= 35000

synth-split:
	$(call need_tool,$(YOSYS))
	@test -f dv/$(UNIT)/tb.f || { echo "error: dv/$(UNIT)/tb.f is missing"; exit 1; }
	@mkdir -p $(BUILD)/split-$(UNIT)
	@grep -v -e '^[[:space:]]*$$' -e '^[[:space:]]*//' -e 'dv/' dv/$(UNIT)/tb.f > $(BUILD)/split-$(UNIT)/rtl.f
	@SYNTH_SCRIPT=syn/split.tcl SYNTH_TIMING=0 scripts/synth.sh dfh_$(UNIT) $(BUILD)/split-$(UNIT)/rtl.f $(BUILD)/split-$(UNIT)
	@python3 syn/split.py $(BUILD)/split-$(UNIT)/dfh_$(UNIT).v dfh_$(UNIT) $(SPLIT_LIMIT) \
	  $(BUILD)/synth-$(UNIT)/area.rpt | tee $(BUILD)/split-$(UNIT)/split.txt

# dynamic power of two workloads from their switching activity, outside ci

power:
	$(call need_tool,$(VERILATOR))
	$(call need_tool,$(YOSYS))
	$(call need_tool,openroad)
	$(call need_tool,sta)
	@SYNTH_UNITS=$(BUILD)/synth/units scripts/power.sh $(BUILD)/power $(addprefix dfh_,$(UNITS))

# formal proofs and the coverage of the last test run
include mk/checks.mk
include mk/flow.mk

clean:
	rm -rf $(BUILD) obj_dir

FORCE:
