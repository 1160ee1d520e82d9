SBY ?= sby
FORMAL_BUILD = $(BUILD)/formal
FORMAL_TIMEOUT ?= 300
FORMAL_PROOFS = $(basename $(notdir $(wildcard dv/formal/*.sby)))

COVERAGE_BUILD = $(BUILD)/coverage
COVERAGE_FLAGS = --coverage-line --coverage-user
COVERAGE_JOBS ?= 2

.PHONY: formal coverage $(addprefix formal-,$(FORMAL_PROOFS))

# formal proofs, one result line each. A timeout, an undecided proof or a tool error fails.

formal: $(addprefix formal-,$(FORMAL_PROOFS))
	@cat $(foreach proof,$(FORMAL_PROOFS),$(FORMAL_BUILD)/$(proof).result)
	@! grep -q '^FAIL' $(foreach proof,$(FORMAL_PROOFS),$(FORMAL_BUILD)/$(proof).result)

$(addprefix formal-,$(FORMAL_PROOFS)): formal-%:
	$(call need_tool,$(SBY))
	@mkdir -p $(FORMAL_BUILD)
	@start=$$(date +%s); rc=0; \
	(cd dv/formal && timeout $(FORMAL_TIMEOUT) $(SBY) -f --prefix $(abspath $(FORMAL_BUILD))/$* $*.sby) \
	  > $(FORMAL_BUILD)/$*.log 2>&1 || rc=$$?; \
	engine=$$(awk '/^\[engines\]/ {getline; print; exit}' dv/formal/$*.sby); \
	depth=$$(awk '$$1 == "depth" {print $$2}' dv/formal/$*.sby); \
	if grep -q '^mode bmc' dv/formal/$*.sby; then kind="bounded to depth $$depth ($$engine)"; \
	elif [ -n "$$depth" ]; then kind="unbounded, k-induction of depth $$depth ($$engine)"; \
	else kind="unbounded ($$engine)"; fi; \
	if [ $$rc -eq 124 ]; then status="FAIL timeout after $(FORMAL_TIMEOUT) s"; \
	elif [ $$rc -ne 0 ] || grep -q 'DONE (\(FAIL\|UNKNOWN\|ERROR\|TIMEOUT\)' $(FORMAL_BUILD)/$*.log; then \
	  status="FAIL, see $(FORMAL_BUILD)/$*.log"; \
	else status=PASS; fi; \
	echo "$$status $*: $$kind, $$(( $$(date +%s) - start )) s" > $(FORMAL_BUILD)/$*.result

# line, branch and cover-point coverage of the top-level suite and the unit testbenches

coverage:
	$(call need_tool,$(VERILATOR))
	$(call need_tool,verilator_coverage)
	@VERILATOR=$(VERILATOR) COVERAGE_FLAGS="$(COVERAGE_FLAGS)" COVERAGE_JOBS=$(COVERAGE_JOBS) \
	  scripts/coverage.sh $(COVERAGE_BUILD)
