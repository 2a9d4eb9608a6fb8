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

clean:
	rm -rf $(BUILD)

-include dv/tests/tests.mk
-include dv/model/model.mk
