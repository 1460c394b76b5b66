MODEL_DIR := $(BUILD)/murphi
MODEL_SRC := dv/murphi/fence.m
MODEL_THREADS ?= 2

# variant 0 must pass, every rejected alternative must be caught with its message
# (variants 4 and 5 can stop at either of two errors, depending on the thread that gets there first)
MODEL_EXPECT_1 := deadlock
MODEL_EXPECT_2 := a later frame read a record before this frame's write landed
MODEL_EXPECT_3 := a later frame read a record before this frame's write landed
MODEL_EXPECT_4 := deadlock|a later frame read a record before this frame's write landed
MODEL_EXPECT_5 := engine took a record of another frame|read data for a frame the fetch is not reading

.PHONY: model

model:
	@command -v rumur >/dev/null 2>&1 || { echo "model: rumur not found, install the Debian package rumur"; exit 1; }
	@mkdir -p $(MODEL_DIR)
	@set -e; for v in 0 1 2 3 4 5; do \
	  sed "s/^  VARIANT: 0;/  VARIANT: $$v;/" $(MODEL_SRC) > $(MODEL_DIR)/fence_$$v.m; \
	  rumur --threads $(MODEL_THREADS) --output $(MODEL_DIR)/fence_$$v.c $(MODEL_DIR)/fence_$$v.m; \
	  cc -O2 -mcx16 -o $(MODEL_DIR)/fence_$$v $(MODEL_DIR)/fence_$$v.c -lpthread; \
	  status=0; $(MODEL_DIR)/fence_$$v > $(MODEL_DIR)/fence_$$v.log 2>&1 || status=$$?; \
	  grep "states," $(MODEL_DIR)/fence_$$v.log | sed "s/^[[:space:]]*/model variant $$v: /"; \
	  if [ $$v -eq 0 ]; then \
	    [ $$status -eq 0 ] && grep -q "No error found" $(MODEL_DIR)/fence_$$v.log || \
	      { echo "model: design variant failed, see $(MODEL_DIR)/fence_0.log"; exit 1; }; \
	  else \
	    case $$v in \
	      1) expect="$(MODEL_EXPECT_1)";; 2) expect="$(MODEL_EXPECT_2)";; \
	      3) expect="$(MODEL_EXPECT_3)";; 4) expect="$(MODEL_EXPECT_4)";; \
	      *) expect="$(MODEL_EXPECT_5)";; \
	    esac; \
	    [ $$status -ne 0 ] && grep -E -q "$$expect" $(MODEL_DIR)/fence_$$v.log || \
	      { echo "model: variant $$v was not caught, see $(MODEL_DIR)/fence_$$v.log"; exit 1; }; \
	  fi; \
	done
	@echo "model: passed"
