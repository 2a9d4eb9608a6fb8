# top-level targets; tool commands come from tools/tools.mk

include tools/tools.mk

BUILD := build
RTL_F := rtl/vhn.f
TOP := vhn_top
PNR_PARAMS := -GTRK_N=32 -GTRK_WB_N=2 -GTRK_EV_N=4 -GTRK_SWEEP_N=8 -GPF_SETS=512 -GWB_LINES=16

.PHONY: all ci lint elab test perf coverage formal mutants model synth pnr gate clean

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

# pnr: reduced build through synthesis, the layout flow and the equivalence check, then the slack,
# port, reset release, wiring and design-rule checks that syn/signoff.tcl wrote after extraction
# the units below keep their boundaries in synthesis, so that each is proved against its own RTL
# and the top only wires them; the routed netlist is then proved against the synthesized one
PNR_DIR := $(CURDIR)/$(BUILD)/pnr
PNR_RESULTS := $(PNR_DIR)/flow/results/asap7/vhn/base
PNR_REPORTS := $(PNR_DIR)/flow/reports/asap7/vhn/base
PNR_UNITS := vhn_rst_sync vhn_ingress vhn_addr_map vhn_tracker vhn_trk_alloc vhn_trk_entry \
  vhn_trk_lanes vhn_trk_order vhn_trk_pick vhn_trk_result vhn_pf vhn_bie vhn_probe vhn_mem \
  vhn_mem_wbuf vhn_databuf vhn_atomic_io vhn_egress vhn_reconfig vhn_ras vhn_regs vhn_perf
comma := ,
empty :=
space := $(empty) $(empty)

pnr:
	rm -rf $(PNR_DIR)
	mkdir -p $(PNR_DIR)/synth $(PNR_RESULTS)
# the netlist and the references of the equivalence check must read the same copy of the RTL
	cp -r rtl $(PNR_DIR)/rtl
	cd $(PNR_DIR) && $(SYNTH_RUN) out=synth stages=synth/stages keep=$(subst $(space),$(comma),$(PNR_UNITS)) \
	  $(PNR_PARAMS:-G%=param=%) >synth/synth.log 2>&1 || { tail -20 synth/synth.log; exit 1; }
	cp $(PNR_DIR)/synth/$(TOP).v $(PNR_RESULTS)/1_2_yosys.v
	cp syn/constraints.sdc $(PNR_RESULTS)/1_2_yosys.sdc
	$(PNR_FLOW) DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(PNR_DIR)/flow \
	  SYNTH_NETLIST_FILES=$(PNR_RESULTS)/1_2_yosys.v \
	  -o $(PNR_RESULTS)/1_2_yosys.v -o $(PNR_RESULTS)/1_2_yosys.sdc
	cd $(PNR_DIR) && $(EQ_RUN) equiv $(PNR_RESULTS)/6_final.v synth/$(TOP).v synth/stages rtl/vhn.f \
	  "$(PNR_UNITS)" "$(PNR_PARAMS)" $(EQ_LIBS)
	cat $(PNR_REPORTS)/6_signoff.rpt
	grep -q -x "layout checks failed: 0" $(PNR_REPORTS)/6_signoff.rpt

# gate: the reduced netlist in the simulator from X, with every control output known after reset
# and the smoke test passing; the platform's RAM macros have no simulation model, so the RAM
# wrappers stay boxes in this synthesis run and the simulator takes their RTL models
GATE_DIR := $(BUILD)/gate

gate:
	@test -n "$(SIM_CELLS)" || { echo "the platform has no cell models for the simulator"; exit 1; }
	rm -rf $(GATE_DIR)
	mkdir -p $(GATE_DIR)
	$(SYNTH_RUN) out=$(GATE_DIR) keep=$(subst $(space),$(comma),$(PNR_UNITS)) blackbox=vhn_ram_sp,vhn_ram_1r1w \
	  $(PNR_PARAMS:-G%=param=%) >$(GATE_DIR)/synth.log 2>&1 || { tail -20 $(GATE_DIR)/synth.log; exit 1; }
	$(SIM_RUN) $(SIM_NETLIST) $(GATE_DIR)/$(TOP).v rtl/common/vhn_ram_sp.v rtl/common/vhn_ram_1r1w.v -f $(TB_F) dv/tb/vhn_netlist_chk.sv \
	  +define+VHN_NETLIST --top tb --seed 1 +SEED=1 +TEST=smoke $(PNR_PARAMS) >$(GATE_DIR)/smoke.log 2>&1 || \
	  { tail -20 $(GATE_DIR)/smoke.log; exit 1; }
	grep -h -E "^(PASS|netlist check)" $(GATE_DIR)/smoke.log

# mutants: each drawn fault in its own copy of the tree, against the test named for it
mutants:
	bash dv/mutants/run.sh

clean:
	rm -rf $(BUILD)

-include dv/tests/tests.mk
-include dv/model/model.mk
-include dv/formal/formal.mk
