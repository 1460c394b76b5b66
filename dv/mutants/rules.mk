EQY ?= eqy
MUTANT_PROOF := $(BUILD)/mutants-proof
MUTANT_TABLE := dv/mutants/mutants.tsv
include dv/mutants/video.mk
