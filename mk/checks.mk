SBY ?= sby
FORMAL_BUILD = $(BUILD)/formal
# The limit counts processor time, so that a proof beside the test runs of make ci is not cut short
# by a busy machine. The wall-clock limit only catches a proof that hangs without running.
FORMAL_TIMEOUT ?= 300
FORMAL_WALL_TIMEOUT ?= 1800
FORMAL_PROOFS = $(basename $(notdir $(wildcard dv/formal/*.sby)))

.PHONY: formal coverage $(addprefix formal-,$(FORMAL_PROOFS))

# formal proofs, one result line each. A timeout, an undecided proof or a tool error fails.

formal: $(addprefix formal-,$(FORMAL_PROOFS))
	@cat $(foreach proof,$(FORMAL_PROOFS),$(FORMAL_BUILD)/$(proof).result)
	@! grep -q '^FAIL' $(foreach proof,$(FORMAL_PROOFS),$(FORMAL_BUILD)/$(proof).result)

$(addprefix formal-,$(FORMAL_PROOFS)): formal-%:
	$(call need_tool,$(SBY))
	@mkdir -p $(FORMAL_BUILD)
	+@start=$$(date +%s); rc=0; \
	(cd dv/formal && ulimit -S -t $(FORMAL_TIMEOUT) && ulimit -H -t $$(($(FORMAL_TIMEOUT) + 10)) && \
	  timeout $(FORMAL_WALL_TIMEOUT) $(SBY) -f --prefix $(abspath $(FORMAL_BUILD))/$* $*.sby) \
	  > $(FORMAL_BUILD)/$*.log 2>&1 || rc=$$?; \
	engine=$$(awk '/^\[engines\]/ {getline; print; exit}' dv/formal/$*.sby); \
	depth=$$(awk '$$1 == "depth" {print $$2}' dv/formal/$*.sby); \
	if grep -q '^mode bmc' dv/formal/$*.sby; then kind="bounded to depth $$depth ($$engine)"; \
	elif [ -n "$$depth" ]; then kind="unbounded, k-induction of depth $$depth ($$engine)"; \
	else kind="unbounded ($$engine)"; fi; \
	if [ $$rc -eq 124 ]; then status="FAIL wall-clock timeout after $(FORMAL_WALL_TIMEOUT) s"; \
	elif grep -q 'returncode=-24)' $(FORMAL_BUILD)/$*.log || [ $$rc -eq 152 ]; then \
	  status="FAIL past $(FORMAL_TIMEOUT) s of processor time, see $(FORMAL_BUILD)/$*.log"; \
	elif [ $$rc -ne 0 ] || grep -q 'DONE (\(FAIL\|UNKNOWN\|ERROR\|TIMEOUT\)' $(FORMAL_BUILD)/$*.log; then \
	  status="FAIL, see $(FORMAL_BUILD)/$*.log"; \
	else status=PASS; fi; \
	echo "$$status $*: $$kind, $$(( $$(date +%s) - start )) s" > $(FORMAL_BUILD)/$*.result

# Line, branch and cover-point coverage of the last make test, read from its data without running
# anything. Data missing or older than its simulator fails, so a run with COVERAGE=0 cannot pass.
coverage:
	$(call need_tool,verilator_coverage)
	@COVERAGE_RUNS="$(UNIT_RUNS)" COVERAGE_UNITS="$(UNITS)" BUILD=$(BUILD) TOP_LIST=$(TOP_LIST) \
	  scripts/coverage.sh $(COVERAGE_BUILD)
