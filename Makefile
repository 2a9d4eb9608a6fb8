# top-level targets; tool commands come from tools/tools.mk

include tools/tools.mk

BUILD := build
RTL_F := rtl/vhn.f
TOP := vhn_top
PNR_PARAMS := -GTRK_N=32 -GTRK_WB_N=2 -GTRK_EV_N=4 -GTRK_SWEEP_N=8 -GPF_SETS=512 -GWB_LINES=16

.PHONY: all ci lint elab test perf coverage formal mutants model synth pnr clean

all: lint test elab

ci: lint test elab

# lint: shipped build, and the reduced build that the layout flow takes
lint:
	verilator --lint-only -Wall rtl/lint.vlt -f $(RTL_F) --top-module $(TOP)
	verilator --lint-only -Wall rtl/lint.vlt -f $(RTL_F) --top-module $(TOP) $(PNR_PARAMS)
	slang -Wextra -Werror -f $(RTL_F) --top $(TOP) -q
	slang -Wextra -Werror -f $(RTL_F) --top $(TOP) $(PNR_PARAMS) -q

# elab: no unintended latch, combinational loop, undriven or multiply driven net
elab:
	mkdir -p $(BUILD)/elab
	$(ELAB_CHECK) --top $(TOP) -f $(RTL_F) --lists $(BUILD)/elab/

# synth: full size at the slow corner
SYNTH_DIR := $(BUILD)/synth

synth:
	rm -rf $(SYNTH_DIR)
	mkdir -p $(SYNTH_DIR)
	$(SYNTH_RUN) out=$(SYNTH_DIR) >$(SYNTH_DIR)/synth.log 2>&1 || { tail -20 $(SYNTH_DIR)/synth.log; exit 1; }
	grep -h "FLOW-04[06]" $(SYNTH_DIR)/synth.log
	cat $(SYNTH_DIR)/results.txt

# pnr: reduced build through synthesis, the layout flow and the equivalence check
PNR_DIR := $(CURDIR)/$(BUILD)/pnr
PNR_RESULTS := $(PNR_DIR)/flow/results/asap7/vhn/base

pnr:
	rm -rf $(PNR_DIR)
	mkdir -p $(PNR_DIR)/synth $(PNR_RESULTS)
# the netlist and the reference of the equivalence check must read the same copy of the RTL
	cp -r rtl $(PNR_DIR)/rtl
	cd $(PNR_DIR) && $(SYNTH_RUN) out=synth stages=synth/stages $(PNR_PARAMS:-G%=param=%) \
	  >synth/synth.log 2>&1 || { tail -20 synth/synth.log; exit 1; }
	cd $(PNR_DIR) && $(SYNTH_REF) $(PNR_PARAMS) -o synth/ref.v >synth/ref.log 2>&1
	cp $(PNR_DIR)/synth/$(TOP).v $(PNR_RESULTS)/1_2_yosys.v
	cp syn/constraints.sdc $(PNR_RESULTS)/1_2_yosys.sdc
	$(PNR_FLOW) DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(PNR_DIR)/flow \
	  SYNTH_NETLIST_FILES=$(PNR_RESULTS)/1_2_yosys.v \
	  -o $(PNR_RESULTS)/1_2_yosys.v -o $(PNR_RESULTS)/1_2_yosys.sdc
	$(EQ_RUN) $(PNR_DIR)/equiv $(PNR_RESULTS)/6_final.v $(PNR_DIR)/synth/ref.v $(PNR_DIR)/synth/stages \
	  $(EQ_LIBS)

# mutants: each drawn fault in its own copy of the tree, against the test named for it
mutants:
	bash dv/mutants/run.sh

clean:
	rm -rf $(BUILD)

-include dv/tests/tests.mk
-include dv/model/model.mk
-include dv/formal/formal.mk
