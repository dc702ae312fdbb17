# Murphi models of the read path

MODEL_DIR ?= dv/murphi
MODEL_BUILD ?= build/murphi
MODELS ?= read_msgs read_pipe
MODEL_TIMEOUT ?= 300

.PHONY: model
model:
	@command -v rumur >/dev/null || { echo "model: rumur not found (apt-get install rumur)"; exit 1; }
	@command -v timeout >/dev/null || { echo "model: timeout not found"; exit 1; }
	@mkdir -p $(MODEL_BUILD)
	@for name in $(MODELS); do \
	  echo "model: $$name: generating and compiling the verifier"; \
	  rumur --quiet --output $(MODEL_BUILD)/$$name.c $(MODEL_DIR)/$$name.m || exit 1; \
	  cc -O2 -mcx16 -o $(MODEL_BUILD)/$$name $(MODEL_BUILD)/$$name.c -lpthread || exit 1; \
	  echo "model: $$name: checking (limit $(MODEL_TIMEOUT) s)"; \
	  timeout $(MODEL_TIMEOUT) $(MODEL_BUILD)/$$name > $(MODEL_BUILD)/$$name.log 2>&1; \
	  status=$$?; \
	  grep -A 2 "State Space Explored" $(MODEL_BUILD)/$$name.log | tail -n 1; \
	  if [ $$status -eq 124 ]; then \
	    echo "model: $$name: FAIL, ran out of time"; exit 1; \
	  fi; \
	  if [ $$status -ne 0 ] || ! grep -q "No error found" $(MODEL_BUILD)/$$name.log; then \
	    grep -m 1 -A 2 "error trace" $(MODEL_BUILD)/$$name.log; \
	    echo "model: $$name: FAIL, see $(MODEL_BUILD)/$$name.log"; exit 1; \
	  fi; \
	  echo "model: $$name: pass"; \
	done
