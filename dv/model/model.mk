MODEL_DIR := build/model

# protocol model scopes: START_DIRECTED MODE_CHANGES HOST_BRIDGE LINK_DOWN REQUEST_LIMIT CROSS_WRITEBACK
PROTOCOL_SCOPE_directed := true 0 false 0 2 false
PROTOCOL_SCOPE_directed_io := true 0 true 0 1 false
PROTOCOL_SCOPE_link_down := true 0 false 1 1 false
PROTOCOL_SCOPE_warm_up := false 1 false 2 1 false
PROTOCOL_SCOPE_mode_return := true 2 false 0 1 false
PROTOCOL_SCOPE_broadcast := false 0 false 0 2 true
PROTOCOL_SCOPES := directed directed_io link_down warm_up mode_return broadcast

MODEL_RUNS := $(addprefix vhn_protocol-,$(PROTOCOL_SCOPES)) vhn_pf_pipe

.PHONY: model $(addprefix model-,$(MODEL_RUNS))

# one run at a time, each on four threads, because the build host is shared
model:
	@status=0; for run in $(MODEL_RUNS); do $(MAKE) --no-print-directory model-$$run || status=1; done; exit $$status

$(MODEL_DIR)/vhn_protocol-%.m: dv/model/vhn_protocol.m
	@test -n "$(PROTOCOL_SCOPE_$*)" || { echo "no protocol model scope $*"; exit 1; }
	mkdir -p $(MODEL_DIR)
	set -- $(PROTOCOL_SCOPE_$*); sed -e "s/^  START_DIRECTED:.*/  START_DIRECTED: $$1;/" \
	  -e "s/^  MODE_CHANGES:.*/  MODE_CHANGES: $$2;/" -e "s/^  HOST_BRIDGE:.*/  HOST_BRIDGE: $$3;/" \
	  -e "s/^  LINK_DOWN:.*/  LINK_DOWN: $$4;/" -e "s/^  REQUEST_LIMIT:.*/  REQUEST_LIMIT: $$5;/" \
	  -e "s/^  CROSS_WRITEBACK:.*/  CROSS_WRITEBACK: $$6;/" $< > $@
	test `grep -cE '^  (START_DIRECTED|MODE_CHANGES|HOST_BRIDGE|LINK_DOWN|REQUEST_LIMIT|CROSS_WRITEBACK):' $@` = 6

$(MODEL_DIR)/vhn_pf_pipe.m: dv/model/vhn_pf_pipe.m
	mkdir -p $(MODEL_DIR)
	cp $< $@

# a model that finds an error, misses a cover or runs past five minutes fails
$(addprefix model-,$(MODEL_RUNS)): model-%: $(MODEL_DIR)/%.m
	rumur --threads 4 --output $(MODEL_DIR)/$*.c $<
	cc -O2 -mcx16 -o $(MODEL_DIR)/$* $(MODEL_DIR)/$*.c -lpthread
	timeout 300 $(MODEL_DIR)/$* > $(MODEL_DIR)/$*.log 2>&1 || { echo "$*: error found or time-out"; grep -v '^	 thread' $(MODEL_DIR)/$*.log | head -n 80; exit 1; }
	grep -q 'No error found' $(MODEL_DIR)/$*.log
	@echo "$*: `grep -A2 'State Space Explored' $(MODEL_DIR)/$*.log | tail -n 1`"
