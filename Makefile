BUILD ?= build
SEED ?= 1
TOP ?= egb_top
VERILATOR ?= verilator
SLANG ?= slang

include tools/tools.mk

DESIGN_F := rtl/egb.f
CHECK_F := rtl/egb_chk.f
COVER_F := rtl/egb_cover.f
COMMON_SRC := rtl/egb_pkg.sv rtl/egb_reset_sync.sv rtl/egb_fifo.sv rtl/egb_ram_1p.sv

TEST_TARGETS :=

include $(sort $(wildcard dv/*/rules.mk))
include syn/pnr/rules.mk

.PHONY: ci ci-run lint lint-verilator lint-slang elab test synth synth-unit equiv-unit clean

# the longest runs first, so that make -j keeps every core busy to the end
CI_GOALS := mutants formal formal-faults coverage test lint elab
ci-run: $(CI_GOALS)

# make ci logs the CPU time of every recipe line and prints it per target, per top-level case
# and per planted fault, also after a failure
CI_CPU := $(BUILD)/cpu
CI_SECONDS := $(TOP_BUILD)/logs/seconds.txt $(TOP_BUILD)/cov/logs/seconds.txt \
  $(TOP_BUILD)/noise_logs/seconds.txt $(BUILD)/mutants/seconds.txt

ifdef CI_CPU_LOG
SHELL := $(CURDIR)/dv/common/cpu_shell.sh
.SHELLFLAGS = $@ -c
endif

ci:
	rm -rf $(CI_CPU) $(CI_SECONDS)
	mkdir -p $(CI_CPU)
	@status=0; \
	echo "CI_CPU_LOG=$(abspath $(CI_CPU))/recipes.txt $(MAKE) ci-run"; \
	CI_CPU_LOG=$(abspath $(CI_CPU))/recipes.txt $(MAKE) ci-run || status=$$?; \
	times > $(CI_CPU)/times.txt; \
	$(MAKE) --no-print-directory -pq ci-run > $(CI_CPU)/database.txt 2>&1; \
	python3 dv/common/cpu_table.py --recipes $(CI_CPU)/recipes.txt \
	  --database $(CI_CPU)/database.txt --build $(BUILD) --goals $(CI_GOALS) \
	  --cases test-top $(TOP_BUILD)/logs "$(TOP_CASES)" \
	  --cases coverage $(TOP_BUILD)/cov/logs "$(TOP_CASES)" \
	  --cases noise-top $(TOP_BUILD)/noise_logs "$(NOISE_TOP_CASES)" \
	  --mutants $(BUILD)/mutants/seconds.txt --mutant-table dv/mutants/mutants.tsv \
	  --whole "$$(sed -n 2p $(CI_CPU)/times.txt)" || status=1; \
	exit $$status

test: $(filter test-top,$(TEST_TARGETS)) $(filter-out test-top,$(TEST_TARGETS))

# lint: the design alone and the design with its bound checkers
lint: lint-verilator lint-slang

lint-verilator:
	$(VERILATOR) --lint-only -Wall --top-module $(TOP) -f $(DESIGN_F)
	$(VERILATOR) --lint-only -Wall --assert --top-module $(TOP) -f $(DESIGN_F) -f $(CHECK_F) -f $(COVER_F)

lint-slang:
	$(SLANG) --top $(TOP) -f $(DESIGN_F)
	$(SLANG) --top $(TOP) -f $(DESIGN_F) -f $(CHECK_F) -f $(COVER_F)

elab:
	$(call ELAB_CHECK,$(TOP),$(DESIGN_F))

# slow-corner synthesis of the whole block, or of one unit to the port budget of the layout
synth:
	$(call SYNTH_RUN,$(TOP),$(DESIGN_F),syn/egb.sdc,$(BUILD)/synth)

synth-unit:
	@test -n "$(UNIT)" || { echo "set UNIT, e.g. UNIT=egb_engine"; exit 1; }
	mkdir -p $(BUILD)/synth-$(UNIT)
	$(call SYNTH_RUN,$(UNIT),$(DESIGN_F),$(PNR_SDC),$(BUILD)/synth-$(UNIT))

# one unit synthesized as for its layout, with the parameters that the top level gives it, and its
# netlist proved equal to the RTL
EQUIV_UNIT_BUILD = $(BUILD)/equiv-$(UNIT)

equiv-unit:
	@test -n "$(UNIT)" || { echo "set UNIT, e.g. UNIT=egb_out"; exit 1; }
	rm -rf $(EQUIV_UNIT_BUILD)
	$(call SYNTH_LAYOUT,$(UNIT),$(DESIGN_F),$(PNR_SDC),$(EQUIV_UNIT_BUILD)/synth,$(PNR_PARAMS_$(UNIT)))
	$(call EQUIV_RUN,$(UNIT),$(DESIGN_F),$(EQUIV_UNIT_BUILD)/synth/$(UNIT).v,$(EQUIV_UNIT_BUILD)/synth/stages,$(EQUIV_UNIT_BUILD)/equiv,$(PNR_PARAMS_$(UNIT)))

clean:
	rm -rf $(BUILD)

# deliberate one-line faults, each applied to a copy of the design
MUTANT_UNITS ?= regs engine tracker fetch writeback frame_ctrl out morph shadow stats denoise \
  mask_fork stats_fork stats_gate top
# the rows run beside the proofs of the rows that resolved.tsv gives as equivalent
.PHONY: mutants mutant-rows
mutants: mutant-rows mutant-equiv-m19 mutant-equiv-video mutant-equiv-m42 mutant-equiv-m22

mutant-rows:
	mkdir -p $(BUILD)/mutants
	python3 dv/mutants/mutate.py run dv/mutants/mutants.tsv $(abspath $(BUILD))/mutants $(MUTANT_UNITS)
