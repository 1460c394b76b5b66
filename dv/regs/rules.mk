REGS_BUILD := $(BUILD)/regs

.PHONY: test-regs

$(REGS_BUILD)/spec_regs.svh: doc/interface/registers.rst dv/regs/gen_regs.py
	mkdir -p $(REGS_BUILD)
	python3 dv/regs/gen_regs.py $< $@

test-regs: $(REGS_BUILD)/spec_regs.svh
	$(SIM_RUN) -f dv/regs/files.f +incdir+$(REGS_BUILD) dv/regs/tb_regs.sv --top tb_regs --seed $(SEED)

TEST_TARGETS += test-regs

# the same testbench under Verilator, for coverage runs
.PHONY: regs-verilator
regs-verilator: $(REGS_BUILD)/spec_regs.svh
	verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j 4 --top-module tb_regs \
	  -I$(REGS_BUILD) -f dv/regs/files.f dv/regs/tb_regs.sv --Mdir $(REGS_BUILD)/verilator -o tb_regs
	$(REGS_BUILD)/verilator/tb_regs

# mutant M42 must be proved equivalent, and the same line with the compare
# turned round must fail on the limited copy alone
REGS_PROOF := $(BUILD)/mutants-proof-regs
REGS_PROOF_SOURCES := rtl/egb_pkg.sv rtl/egb_hdr_curve_pkg.sv rtl/egb_regs.sv

# $(1) folder, $(2) row, then FROM and TO for a control fault
define REGS_EQUIV_TREE
	rm -rf $(1)
	mkdir -p $(1)/gold $(1)/gate
	cp $(REGS_PROOF_SOURCES) $(1)/gold/
	cp $(REGS_PROOF_SOURCES) $(1)/gate/
	python3 dv/mutants/equiv/apply.py dv/mutants/mutants.tsv $(2) $(1)/gate/egb_regs.sv $(3)
	printf '%s\n' $(notdir $(REGS_PROOF_SOURCES)) > $(1)/gold/files.f
	cp $(1)/gold/files.f $(1)/gate/files.f
	cp dv/mutants/equiv/M42.eqy $(1)/
endef

.PHONY: mutant-equiv-m42 mutant-equiv-m42-proof mutant-equiv-m42-control
mutant-equiv-m42: mutant-equiv-m42-proof mutant-equiv-m42-control

mutant-equiv-m42-proof:
	$(call REGS_EQUIV_TREE,$(REGS_PROOF)/M42,M42)
	cd $(REGS_PROOF)/M42 && $(EQY) -f -j 4 M42.eqy > eqy.log 2>&1 || { tail -20 eqy.log; exit 1; }
	grep "DONE (PASS" $(REGS_PROOF)/M42/eqy.log

mutant-equiv-m42-control:
	$(call REGS_EQUIV_TREE,$(REGS_PROOF)/M42-control,M42,'<' '>')
	cd $(REGS_PROOF)/M42-control && ! $(EQY) -f -j 4 M42.eqy > eqy.log 2>&1
	grep -q "Failed to prove equivalence for 1/" $(REGS_PROOF)/M42-control/eqy.log
	grep "partition 'egb_regs.cfg_limited' using strategy 'sat': partitions not equivalent" \
	  $(REGS_PROOF)/M42-control/eqy.log
