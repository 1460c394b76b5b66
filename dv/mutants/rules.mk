EQY ?= eqy
MUTANT_PROOF := $(BUILD)/mutants-proof
MUTANT_TABLE := dv/mutants/mutants.tsv
include dv/mutants/video.mk

# the shadow classifier's rows run its reference sets and its model sets
.PHONY: mutant-test-shadow
mutant-test-shadow: test-shadow test-shadow-model

# the denoise blender's rows run its reference sets and its model sets
.PHONY: mutant-test-denoise
mutant-test-denoise: test-denoise test-denoise-model
