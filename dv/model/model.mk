MODEL_DIR := build/model

# protocol model scopes: START_DIRECTED MODE_CHANGES HOST_BRIDGE LINK_DOWN REQUEST_LIMIT
PROTOCOL_SCOPE_directed := true false false false 2
PROTOCOL_SCOPE_directed_io := true false true false 1
PROTOCOL_SCOPE_link_down := true false false true 1
PROTOCOL_SCOPE_modes := false true false true 2
PROTOCOL_SCOPE_broadcast_io := false false true false 2
PROTOCOL_SCOPES := directed directed_io link_down modes broadcast_io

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
	  -e "s/^  LINK_DOWN:.*/  LINK_DOWN: $$4;/" -e "s/^  REQUEST_LIMIT:.*/  REQUEST_LIMIT: $$5;/" $< > $@
	test `grep -cE '^  (START_DIRECTED|MODE_CHANGES|HOST_BRIDGE|LINK_DOWN|REQUEST_LIMIT):' $@` = 5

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
