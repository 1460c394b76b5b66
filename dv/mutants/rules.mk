EQY ?= eqy
MUTANT_PROOF := $(BUILD)/mutants-proof
MUTANT_TABLE := dv/mutants/mutants.tsv
MUTANT_EQUIV_SOURCES := rtl/egb_pkg.sv $(shell cat rtl/engine.f 2>/dev/null)

# $(1) folder, $(2) control fault as FROM TO, empty for the row's own fault
define MUTANT_EQUIV_TREE
	rm -rf $(1)
	mkdir -p $(1)/gold $(1)/gate
	cp $(MUTANT_EQUIV_SOURCES) $(1)/gold/
	cp $(MUTANT_EQUIV_SOURCES) $(1)/gate/
	python3 dv/mutants/equiv/apply.py $(MUTANT_TABLE) M10 $(1)/gate/egb_engine_update.sv $(2)
	printf '%s\n' $(notdir $(MUTANT_EQUIV_SOURCES)) > $(1)/gold/files.f
	cp $(1)/gold/files.f $(1)/gate/files.f
	cp dv/mutants/equiv/M10.eqy $(1)/
endef

# M10 must be proved equivalent, and the control fault on the same line,
# which is not equivalent, must fail in the rate clamp's partition alone
.PHONY: mutant-equiv
mutant-equiv:
	$(call MUTANT_EQUIV_TREE,$(MUTANT_PROOF)/M10,)
	cd $(MUTANT_PROOF)/M10 && $(EQY) -f -j 4 M10.eqy > eqy.log 2>&1 || { tail -20 eqy.log; exit 1; }
	grep "DONE (PASS" $(MUTANT_PROOF)/M10/eqy.log
	$(call MUTANT_EQUIV_TREE,$(MUTANT_PROOF)/control,' > ' ' < ')
	cd $(MUTANT_PROOF)/control && ! $(EQY) -f -j 4 M10.eqy > eqy.log 2>&1
	grep -q "Failed to prove equivalence for 1/" $(MUTANT_PROOF)/control/eqy.log
	grep "partition 'egb_engine_update.rho_s14' using strategy 'sby': partitions not equivalent" \
	  $(MUTANT_PROOF)/control/eqy.log
