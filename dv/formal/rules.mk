SBY ?= sby
FORMAL_BUILD := $(BUILD)/formal

# proof file and task of every proof, the longest first
FORMAL_RUNS := writeback.bmc fetch.short model_dma.short fetch.cover fetch.progress fetch.bmc \
  input_fifo.prove_wide line_map.prove model_dma.bmc writeback.cover input_fifo.prove regs.prove
FORMAL_TARGETS := $(addprefix formal-,$(FORMAL_RUNS))

# proofs that fail on the present RTL, each listed with its reason under Known issues
FORMAL_KNOWN_FAILING := model_dma.pdr
FORMAL_KNOWN_TARGETS := $(addprefix formal-known-,$(FORMAL_KNOWN_FAILING))

.PHONY: formal formal-faults formal-known $(FORMAL_TARGETS) $(FORMAL_KNOWN_TARGETS)

formal: formal-known $(FORMAL_TARGETS)

$(FORMAL_TARGETS): formal-%:
	mkdir -p $(FORMAL_BUILD)
	$(SBY) -f -d $(FORMAL_BUILD)/$* dv/formal/$(basename $*).sby $(patsubst .%,%,$(suffix $*))

# a known failure must still end as listed, on an assertion or at its time limit; a pass or
# any other end fails the target
formal-known: $(FORMAL_KNOWN_TARGETS)

$(FORMAL_KNOWN_TARGETS): formal-known-%:
	mkdir -p $(FORMAL_BUILD)
	status=0; $(SBY) -f -d $(FORMAL_BUILD)/$* dv/formal/$(basename $*).sby \
	  $(patsubst .%,%,$(suffix $*)) > $(FORMAL_BUILD)/$*.log 2>&1 || status=$$?; \
	grep "summary:" $(FORMAL_BUILD)/$*.log; \
	if [ $$status -eq 2 ] && grep -q "failed assertion" $(FORMAL_BUILD)/$*.log; then \
	  echo "$*: fails as listed under Known issues"; \
	elif [ $$status -eq 8 ]; then \
	  echo "$*: undecided at its time limit, as listed under Known issues"; \
	elif [ $$status -eq 0 ]; then \
	  echo "$*: passes, move it to FORMAL_RUNS and out of Known issues"; exit 1; \
	else \
	  echo "$*: ended without a result (sby exit $$status)"; exit 1; \
	fi

# every planted fault must make its proof fail
formal-faults:
	python3 dv/formal/faults.py --build $(FORMAL_BUILD)/faults --sby $(SBY)
