# layout with the stock openroad flow, and the netlist test, outside ci

UNIT ?= rx
PNR_TOP ?= dfh_$(UNIT)
PNR_DIR = $(BUILD)/pnr/$(patsubst dfh_%,%,$(PNR_TOP))
FLOW_HOME ?= /opt/orfs/flow

.PHONY: pnr pnr-report gls

# make pnr UNIT=<unit> lays out dfh_<unit>, or PNR_TOP=<module> one of its sub-modules
pnr:
	$(call need_tool,$(YOSYS))
	$(call need_tool,openroad)
	@test -f $(FLOW_HOME)/Makefile || { echo "error: no openroad flow at FLOW_HOME=$(FLOW_HOME)"; exit 1; }
	@test -f dv/$(UNIT)/tb.f || { echo "error: dv/$(UNIT)/tb.f is missing"; exit 1; }
	@mkdir -p $(PNR_DIR)
	@grep -v -e '^[[:space:]]*$$' -e '^[[:space:]]*//' -e 'dv/' dv/$(UNIT)/tb.f > $(PNR_DIR)/rtl.f.new
	@cmp -s $(PNR_DIR)/rtl.f.new $(PNR_DIR)/rtl.f || mv $(PNR_DIR)/rtl.f.new $(PNR_DIR)/rtl.f
	@rm -f $(PNR_DIR)/rtl.f.new
	@rm -rf $(PNR_DIR)/macros
	DESIGN_NAME=$(PNR_TOP) DFH_MACRO_DIR=$(PNR_DIR)/macros \
	  VERILOG_FILES="$$(cat $(PNR_DIR)/rtl.f | tr '\n' ' ')" \
	  $(YOSYS) -q -l $(PNR_DIR)/views.log -c syn/pnr/views.tcl > /dev/null
	@echo "$$(wc -l < $(PNR_DIR)/macros/macros.txt) ram wrappers mapped to macros, listed in $(PNR_DIR)/macros/macros.txt"
	$(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/pnr/config.mk DFH_ROOT=$(CURDIR) \
	  WORK_HOME=$(CURDIR)/$(PNR_DIR) PNR_TOP=$(PNR_TOP) finish
	@$(MAKE) --no-print-directory pnr-report PNR_TOP=$(PNR_TOP)

# one line per layout: slack at the two corners, router drc count, area, utilization and cells
pnr-report:
	@if [ -f $(PNR_DIR)/results/asap7/$(PNR_TOP)/base/6_final.odb ]; then \
	  $(MAKE) --no-print-directory -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/pnr/config.mk DFH_ROOT=$(CURDIR) \
	    WORK_HOME=$(CURDIR)/$(PNR_DIR) PNR_TOP=$(PNR_TOP) RUN_SCRIPT=$(CURDIR)/syn/pnr/corners.tcl \
	    RUN_LOG_NAME_STEM=dfh_corners run > /dev/null; \
	fi
	@python3 syn/pnr/report.py $(PNR_DIR) $(PNR_TOP) | tee $(PNR_DIR)/summary.txt
