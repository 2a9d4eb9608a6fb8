MODEL_DIR := build/model
MODELS := vhn_protocol vhn_pf_pipe

.PHONY: model $(addprefix model-,$(MODELS))

model: $(addprefix model-,$(MODELS))

# a model that finds an error or runs past five minutes fails
$(addprefix model-,$(MODELS)): model-%:
	mkdir -p $(MODEL_DIR)
	rumur --output $(MODEL_DIR)/$*.c dv/model/$*.m
	cc -O2 -mcx16 -o $(MODEL_DIR)/$* $(MODEL_DIR)/$*.c -lpthread
	timeout 300 $(MODEL_DIR)/$* > $(MODEL_DIR)/$*.log 2>&1 || { grep -v '^	 thread' $(MODEL_DIR)/$*.log | head -n 80; exit 1; }
	grep -q 'No error found' $(MODEL_DIR)/$*.log
	grep -A2 'State Space Explored' $(MODEL_DIR)/$*.log | tail -n 1
