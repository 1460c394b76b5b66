EQY ?= eqy
MUTANT_PROOF := $(BUILD)/mutants-proof
MUTANT_TABLE := dv/mutants/mutants.tsv
include dv/mutants/video.mk

# the shadow classifier's rows run its reference sets and its model sets
.PHONY: mutant-test-shadow
mutant-test-shadow: test-shadow test-shadow-model

# the denoise blender's rows run the stimulus script's sets and the model's sets
.PHONY: mutant-test-denoise
mutant-test-denoise: test-denoise

# the rows of the chain's forks, the snapshot gate, the output stage and the
# output port run three top-level cases, each of which every such row that is
# caught fails (the full set takes a whole test-top run per row)
MUTANT_TOP_CASES := top_main_mono_64x32 top_bypass top_mask_cuts
.PHONY: mutant-test-top-chain
mutant-test-top-chain:
	$(MAKE) test-top TOP_CASES="$(foreach name,$(MUTANT_TOP_CASES),dv/tests/cases/$(name).case)"

# the frame controller's rows that the top-level cases catch run the cases that
# check the event counters and the input's line and frame faults
MUTANT_FRAME_CASES := top_main_mono_64x32 top_input_errors top_first_frame_faults
.PHONY: mutant-test-top-frame
mutant-test-top-frame:
	$(MAKE) test-top TOP_CASES="$(foreach name,$(MUTANT_FRAME_CASES),dv/tests/cases/$(name).case)"

# the snapshot gate's hold term needs the blender to lag the statistics unit,
# which only the run of short cut frames after a wide frame shows
.PHONY: mutant-test-top-gate
mutant-test-top-gate:
	$(MAKE) test-top TOP_CASES="dv/tests/cases/top_gate_blender_late.case"
