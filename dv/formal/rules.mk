SBY ?= sby
FORMAL_BUILD := $(BUILD)/formal

# proof file and task of every proof, the longest first
FORMAL_RUNS := writeback.bmc model_dma.short writeback.prove writeback.prove_small \
  input_fifo.prove_wide line_map.prove model_dma.bmc writeback.cover input_fifo.prove regs.prove
FORMAL_TARGETS := $(addprefix formal-,$(FORMAL_RUNS))

# unbounded proofs of the read-side properties of the joint model, by k-induction
FORMAL_READ_RUNS := model_dma_read.cut model_dma_read.order
FORMAL_READ_TARGETS := $(addprefix formal-,$(FORMAL_READ_RUNS))

# unbounded proofs of the write side of the small model
FORMAL_WRITE_RUNS := model_dma_write.write
FORMAL_WRITE_TARGETS := $(addprefix formal-,$(FORMAL_WRITE_RUNS))

# the writeback's line fence alone, without a bound, and its reachability
FORMAL_FENCE_RUNS := wb_fence.lemma wb_fence.cover
FORMAL_FENCE_TARGETS := $(addprefix formal-,$(FORMAL_FENCE_RUNS))

# the joint properties and the writeback's lemma in the joint frame numbers, from the fetch's lemma
# and the helpers of the read and write tasks, which they assume, so they run only once those have
# passed
FORMAL_JOINT_RUNS := model_dma_joint.prove model_dma_joint.buffer
FORMAL_JOINT_TARGETS := $(addprefix formal-,$(FORMAL_JOINT_RUNS))
FORMAL_JOINT_LEMMAS := formal-fetch_fence.prove $(FORMAL_READ_TARGETS) $(FORMAL_WRITE_TARGETS)

# proofs too long for CI, run by formal-long
FORMAL_LONG := model_dma.small_bmc writeback.prove_full
FORMAL_LONG_TARGETS := $(addprefix formal-,$(FORMAL_LONG))

# proofs that fail on the present RTL, each listed with its reason under Known issues
FORMAL_KNOWN_FAILING := model_dma.pdr
FORMAL_KNOWN_TARGETS := $(addprefix formal-known-,$(FORMAL_KNOWN_FAILING))

.PHONY: formal formal-faults formal-known formal-long $(FORMAL_TARGETS) $(FORMAL_READ_TARGETS) \
  $(FORMAL_WRITE_TARGETS) $(FORMAL_FENCE_TARGETS) $(FORMAL_JOINT_TARGETS) $(FORMAL_LONG_TARGETS) \
  $(FORMAL_KNOWN_TARGETS)

# the known failures each spend their whole time limit, so they run apart from the CI set
formal: $(FORMAL_TARGETS) $(FORMAL_READ_TARGETS) $(FORMAL_WRITE_TARGETS) $(FORMAL_FENCE_TARGETS) \
  $(FORMAL_JOINT_TARGETS)

$(FORMAL_JOINT_TARGETS): $(FORMAL_JOINT_LEMMAS)
formal-model_dma_joint.buffer: formal-model_dma_joint.prove

formal-long: $(FORMAL_LONG_TARGETS)

$(FORMAL_TARGETS) $(FORMAL_READ_TARGETS) $(FORMAL_WRITE_TARGETS) $(FORMAL_FENCE_TARGETS) \
  $(FORMAL_JOINT_TARGETS) $(FORMAL_LONG_TARGETS): formal-%:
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
	python3 dv/formal/faults.py --build $(FORMAL_BUILD)/faults --sby $(SBY) --jobs 2

# clocks from reset until three frames have closed, with no wait in the environment, for the
# smallest frame (the short task's 64 by 1) and the largest (the bmc task's 66 by 2), and for
# every frame size of the small model; the harness registers without a reset start from a seeded
# draw, as the proof leaves them free
MODEL_DMA_SOURCES := rtl/egb_pkg.sv rtl/egb_fifo.sv rtl/egb_ram_1p.sv rtl/egb_fetch.sv \
  rtl/egb_writeback.sv dv/formal/model_dma_fv.sv dv/formal/model_dma_depth.sv
MODEL_DMA_SMALL := -GFETCH_WIDTH=16 -GFETCH_BURST_BEATS=2 -GWB_CREDITS=4 -GWB_BUF_WORDS=8 \
  -GWB_WRITES_MAX=2 -GWB_AWQ_DEPTH=4 -GBASE_W=13
MODEL_DMA_DEPTH_RUN = cd $(FORMAL_BUILD)/depth && $(SIM_RUN) $(addprefix $(CURDIR)/,$(MODEL_DMA_SOURCES)) \
  --top model_dma_depth --seed $(SEED) $(call SIM_RANDOM_START,$(SEED),model_dma_fv)

.PHONY: formal-depth
formal-depth:
	mkdir -p $(FORMAL_BUILD)/depth
	$(MODEL_DMA_DEPTH_RUN) -GFRAME_WIDTH=64 -GFRAME_LINES=1 -GBASE_W=7
	$(MODEL_DMA_DEPTH_RUN) -GFRAME_WIDTH=66 -GFRAME_LINES=2 -GBASE_W=13
	for size in "8 1" "10 1" "8 2" "10 2"; do set -- $$size; \
	  ( $(MODEL_DMA_DEPTH_RUN) $(MODEL_DMA_SMALL) -GFRAME_WIDTH=$$1 -GFRAME_LINES=$$2 ) || exit 1; \
	done

# the fetch's own proofs and its fence lemma, with the fence a free input
FORMAL_FETCH_RUNS := fetch.progress fetch_fence.prove_full fetch.prove fetch.prove_small \
  fetch_fence.prove fetch.cover fetch_fence.cover
FORMAL_FETCH_TARGETS := $(addprefix formal-,$(FORMAL_FETCH_RUNS))

.PHONY: $(FORMAL_FETCH_TARGETS)
formal: $(FORMAL_FETCH_TARGETS)

$(FORMAL_FETCH_TARGETS): formal-%:
	mkdir -p $(FORMAL_BUILD)
	$(SBY) -f -d $(FORMAL_BUILD)/$* dv/formal/$(basename $*).sby $(patsubst .%,%,$(suffix $*))
