# protocol and probe-filter pipeline model checks, outside CI

MODEL_DIR := build/model
MODELS := vhn_protocol vhn_pf_pipe

.PHONY: model $(addprefix model-,$(MODELS))

model: $(addprefix model-,$(MODELS))

# a model that finds an error, or runs past five minutes, fails
$(addprefix model-,$(MODELS)): model-%:
	mkdir -p $(MODEL_DIR)
	rumur --output $(MODEL_DIR)/$*.c dv/model/$*.m
	cc -O2 -mcx16 -o $(MODEL_DIR)/$* $(MODEL_DIR)/$*.c -lpthread
	timeout 300 $(MODEL_DIR)/$* >$(MODEL_DIR)/$*.log 2>&1 || { tail -40 $(MODEL_DIR)/$*.log; exit 1; }
	grep -q "No error found" $(MODEL_DIR)/$*.log
	grep -A2 "State Space Explored" $(MODEL_DIR)/$*.log
