SBY ?= sby
FORMAL_BUILD := $(BUILD)/formal

# proof file and task of every proof
FORMAL_RUNS := line_map.prove regs.prove input_fifo.prove input_fifo.prove_wide fetch.bmc fetch.short fetch.progress \
  fetch.cover writeback.bmc writeback.cover
FORMAL_TARGETS := $(addprefix formal-,$(FORMAL_RUNS))

.PHONY: formal formal-faults $(FORMAL_TARGETS)

formal: $(FORMAL_TARGETS)

$(FORMAL_TARGETS): formal-%:
	mkdir -p $(FORMAL_BUILD)
	$(SBY) -f -d $(FORMAL_BUILD)/$* dv/formal/$(basename $*).sby $(patsubst .%,%,$(suffix $*))

# every planted fault must make its proof fail
formal-faults:
	python3 dv/formal/faults.py --build $(FORMAL_BUILD)/faults --sby $(SBY)
