MODEL_DIR ?= build/model
MODEL_SRC ?= model
RUMUR ?= rumur
MODEL_CC ?= cc
MODEL_CFLAGS ?= -O2 -mcx16
MODEL_LIMIT ?= 300
MODELS ?= acb_msg acb_pipe acb_ord

# the pipeline model always has a clock rule to fire, so its deadlock check is the drain liveness
RUMUR_FLAGS_acb_msg := --deadlock-detection stuck
RUMUR_FLAGS_acb_pipe := --deadlock-detection off
RUMUR_FLAGS_acb_ord := --deadlock-detection stuck

.PHONY: model
model:
	@command -v $(RUMUR) >/dev/null 2>&1 || { echo "model: $(RUMUR) not found (Debian package rumur)"; exit 1; }
	@mkdir -p $(MODEL_DIR)
	@status=0; \
	for name in $(MODELS); do \
	  case $$name in \
	    acb_msg) flags="$(RUMUR_FLAGS_acb_msg)" ;; \
	    acb_pipe) flags="$(RUMUR_FLAGS_acb_pipe)" ;; \
	    acb_ord) flags="$(RUMUR_FLAGS_acb_ord)" ;; \
	    *) flags="" ;; \
	  esac; \
	  log=$(MODEL_DIR)/$$name.log; \
	  if ! $(RUMUR) $$flags --pack-state off --counterexample-trace full \
	         --output $(MODEL_DIR)/$$name.c $(MODEL_SRC)/$$name.m \
	     || ! $(MODEL_CC) $(MODEL_CFLAGS) -o $(MODEL_DIR)/$$name $(MODEL_DIR)/$$name.c -lpthread; then \
	    echo "$$name: FAIL, does not build"; status=1; continue; \
	  fi; \
	  start=$$(date +%s); \
	  timeout $(MODEL_LIMIT) $(MODEL_DIR)/$$name > $$log 2>&1; \
	  rc=$$?; \
	  seconds=$$(( $$(date +%s) - start )); \
	  states=$$(grep -o '[0-9]* states, [0-9]* rules fired' $$log | tail -n 1); \
	  if [ $$rc -eq 124 ]; then \
	    echo "$$name: FAIL, stopped after $(MODEL_LIMIT) s"; status=1; \
	  elif [ $$rc -ne 0 ] || ! grep -q 'No error found' $$log; then \
	    echo "$$name: FAIL, $$states, $$seconds s, trace in $$log"; status=1; \
	  else \
	    echo "$$name: PASS, $$states, $$seconds s"; \
	  fi; \
	done; \
	exit $$status
