REGS_BUILD := $(BUILD)/regs

.PHONY: test-regs test-regs-verilator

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
