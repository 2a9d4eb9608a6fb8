# tool commands, included by the top Makefile

# the machine is shared, so the tools that take a thread count get a few
TOOL_THREADS ?= 3

# simulator: $(SIM_RUN) <sources and options> --top <top> --seed <n>
SIM_RUN = poppy sim --check on
SIM_LINT = poppy sim --lint-only

# a netlist in the simulator, with the platform's cell models and no timing checks: $(SIM_RUN) $(SIM_NETLIST) ..
SIM_CELLS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_*.v)
SIM_NETLIST = --timescale 1ns/1ps -nospecify $(SIM_CELLS) $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v

# every register and memory of the design starts from a random two-state value: $(call SIM_RANDOM_INIT,SEED)
SIM_RANDOM_INIT = --two-state=random:$(1) --two-state-module $(TOP)

ASAP7_DIR = $(FLOW_HOME)/platforms/asap7

# The elaboration check reads no Liberty, and the platform's Verilog models of the fakeregfile
# macros have other pins than their Liberty and layout views. Every RAM macro that the layout config
# names is therefore declared from its Liberty pins, as a trusted box with ports only.
RAM_MACROS = $(shell sed -n 's/^export MACRO_NAMES = //p' syn/config.mk)
RAM_LIBERTY = $(foreach macro,$(RAM_MACROS),$(ASAP7_DIR)/lib/NLDM/$(macro).lib)
RAM_DECLS = $(BUILD)/elab/ram_macros.v
LIBERTY_PORTS = awk ' \
  function inner(text) { sub(/^[^(]*\( */, "", text); sub(/ *\).*$$/, "", text); return text } \
  function value(text) { sub(/^[^:]*: */, "", text); sub(/ *;.*$$/, "", text); return text } \
  /^ *type *\(/ { type = inner($$0) } \
  /^ *bit_width *:/ { width[type] = value($$0) } \
  /^ *cell *\(/ { cell = inner($$0) } \
  /^ *(pin|bus) *\(/ { n++; port[n] = inner($$0); range[n] = "" } \
  /^ *bus_type *:/ { range[n] = "[" (width[value($$0)] - 1) ":0] " } \
  /^ *direction *:/ { dir[n] = value($$0) } \
  END { print "module " cell " ("; \
    for (i = 1; i <= n; i++) print "    " dir[i] " " range[i] port[i] (i < n ? "," : ""); \
    print ");"; print "endmodule" }'

# synthesis elaboration check; the macro declarations are trusted and not judged
ELAB_CHECK = for lib in $(RAM_LIBERTY); do $(LIBERTY_PORTS) $$lib || exit 1; done >$(RAM_DECLS) && \
  gatesyn lint --rules chip --no-latches --ours $(RAM_DECLS) --empty-blackboxes
SYNTH = gatesyn

# synthesis at the slow corner: $(SYNTH_RUN) out=DIR [stages=DIR] [param=NAME=VALUE ..]
ASAP7_SLOW_LIBS = $(wildcard $(ASAP7_DIR)/lib/NLDM/asap7sc7p5t_*_RVT_SS_nldm_2*.lib*)
ASAP7_RAM_LIBS = $(wildcard $(ASAP7_DIR)/lib/NLDM/fakeram7_*.lib $(ASAP7_DIR)/lib/NLDM/fakeregfile_*.lib)
SYNTH_RUN = gatesyn $(CURDIR)/tools/synth.tcl top=$(TOP) files=$(RTL_F) sdc=$(CURDIR)/syn/constraints.sdc \
  platform=$(ASAP7_DIR) reset=rst_n threads=$(TOOL_THREADS)

# reference of the RTL for the equivalence check: $(SYNTH_REF) -o FILE [-GNAME=VALUE ..]
SYNTH_REF = gatesyn ref --top $(TOP) -f $(RTL_F) $(addprefix --lib ,$(ASAP7_RAM_LIBS))

# router under the layout flow: $(PNR_FLOW) DESIGN_CONFIG=FILE WORK_HOME=DIR [targets]
PNR_EXE = laypnr
PNR_FLOW = $(MAKE) -f $(FLOW_HOME)/Makefile OPENROAD_EXE=$(shell command -v $(PNR_EXE)) \
  NUM_CORES=$(TOOL_THREADS)

# equivalence of the synthesized netlist to the rtl unit by unit, and of the routed netlist to the
# synthesized one: $(EQ_RUN) WORK ROUTED SYNTHESIZED STAGES FILELIST "UNITS" "PARAMS" $(EQ_LIBS)
EQ_CHECK = eqcheck
EQ_RUN = $(CURDIR)/tools/equiv.sh $(TOP)
EQ_LIBS = $(ASAP7_SLOW_LIBS) $(ASAP7_RAM_LIBS)

# tools that the ci targets call
.PHONY: check-tools
check-tools:
	@for tool in poppy gatesyn; do \
	  command -v $$tool >/dev/null || { echo "missing tool: $$tool"; exit 1; }; \
	done
