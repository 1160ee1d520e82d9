# layout with the stock openroad flow, and the netlist test, outside ci

UNIT ?= rx
PNR_TOP ?= dfh_$(UNIT)
PNR_DIR = $(BUILD)/pnr/$(patsubst dfh_%,%,$(PNR_TOP))
FLOW_HOME ?= /opt/orfs/flow
GLS_TIMEOUT ?= 7200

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
	@rm -rf $(PNR_DIR)/macros.new
	DESIGN_NAME=$(PNR_TOP) DFH_MACRO_DIR=$(PNR_DIR)/macros.new \
	  VERILOG_FILES="$$(cat $(PNR_DIR)/rtl.f | tr '\n' ' ')" \
	  $(YOSYS) -q -l $(PNR_DIR)/views.log -c syn/pnr/views.tcl > /dev/null
	@# unchanged views keep their dates, so the flow does not start over
	@mkdir -p $(PNR_DIR)/macros
	@for view in $(PNR_DIR)/macros/*; do \
	  [ -e "$$view" ] && [ ! -e $(PNR_DIR)/macros.new/$$(basename $$view) ] && rm -f "$$view"; true; \
	done
	@for view in $(PNR_DIR)/macros.new/*; do \
	  cmp -s "$$view" $(PNR_DIR)/macros/$$(basename $$view) || cp "$$view" $(PNR_DIR)/macros/; \
	done
	@rm -rf $(PNR_DIR)/macros.new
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

# netlist test: the seq unit testbench records its ports around its reset in mid-traffic, and the
# synthesized netlist replays that recording in icarus from unknown flops
IVERILOG ?= iverilog
VVP ?= vvp
GLS_DIR = $(BUILD)/gls/seq
GLS_CELLS = $(addprefix $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_, \
  AO_RVT_TT_201020.v INVBUF_RVT_TT_201020.v OA_RVT_TT_201020.v SEQ_RVT_TT_220101.v SIMPLE_RVT_TT_201020.v)
SEQ_RTL = $(shell grep -v -e '^[[:space:]]*$$' -e '^[[:space:]]*//' -e 'dv/' dv/seq/tb.f)

$(BUILD)/synth-seq/dfh_seq.v: $(SEQ_RTL) syn/synth.tcl syn/ram_macros.tcl syn/macros.py syn/abc.script
	@SYNTH_TIMING=0 $(MAKE) --no-print-directory synth-seq

gls: $(BUILD)/synth-seq/dfh_seq.v
	$(call need_tool,$(VERILATOR))
	$(call need_tool,$(IVERILOG))
	$(call need_tool,$(VVP))
	@for model in $(GLS_CELLS); do test -f $$model || { echo "error: cell model $$model is missing"; exit 1; }; done
	@mkdir -p $(GLS_DIR)
	$(VERILATOR) $(SIM_FLAGS) --top-module tb_dfh_seq -f dv/seq/tb.f dv/gls/dfh_gls_probe.sv \
	  dv/gls/seq_bind.sv -Mdir $(GLS_DIR)/rtl -o sim > $(GLS_DIR)/rtl-build.log 2>&1 \
	  || { echo "error: rtl recording build failed, see $(GLS_DIR)/rtl-build.log"; exit 1; }
	@rm -f $(GLS_DIR)/record.txt $(GLS_DIR)/record.txt.defines
	timeout $(SIM_TIMEOUT) $(GLS_DIR)/rtl/sim +seed=1 +verilator+rand+reset+2 \
	  +gls_record=$(GLS_DIR)/record.txt > $(GLS_DIR)/rtl.log 2>&1 \
	  || { echo "error: rtl testbench failed, see $(GLS_DIR)/rtl.log"; exit 1; }
	@grep -q '^PASS' $(GLS_DIR)/rtl.log || { echo "error: no PASS line in $(GLS_DIR)/rtl.log"; exit 1; }
	@test -s $(GLS_DIR)/record.txt || { echo "error: nothing recorded in $(GLS_DIR)/record.txt"; exit 1; }
	$(IVERILOG) -g2005 -o $(GLS_DIR)/gls.vvp -c $(GLS_DIR)/record.txt.defines -s tb_gls_seq \
	  dv/gls/tb_gls_seq.v $(BUILD)/synth-seq/dfh_seq.v $(BUILD)/synth-seq/macros/*.v $(GLS_CELLS) \
	  > $(GLS_DIR)/gls-build.log 2>&1 || { echo "error: netlist build failed, see $(GLS_DIR)/gls-build.log"; exit 1; }
	timeout $(GLS_TIMEOUT) $(VVP) $(GLS_DIR)/gls.vvp +record=$(GLS_DIR)/record.txt > $(GLS_DIR)/gls.log 2>&1 \
	  || { echo "error: netlist run failed or timed out, see $(GLS_DIR)/gls.log"; exit 1; }
	@tail -n 4 $(GLS_DIR)/gls.log
	@grep -q '^PASS' $(GLS_DIR)/gls.log || { echo "error: netlist test failed, see $(GLS_DIR)/gls.log"; exit 1; }
