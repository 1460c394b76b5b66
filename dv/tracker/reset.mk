# the testbench opens build/tracker_reset/stim.txt, so this folder does not follow BUILD
TRACKER_RESET_BUILD := build/tracker_reset
TRACKER_RESET_SOURCES := rtl/egb_pkg.sv $(shell cat rtl/tracker.f 2>/dev/null) rtl/chk/egb_tracker_chk.sv
TRACKER_RESET_TB := dv/tracker/tb_tracker_reset.sv

$(TRACKER_RESET_BUILD)/files.f: rtl/tracker.f
	mkdir -p $(TRACKER_RESET_BUILD)
	printf '%s\n' $(TRACKER_RESET_SOURCES) > $@

$(TRACKER_RESET_BUILD)/vl/Vtb_tracker_reset: $(TRACKER_RESET_SOURCES) $(TRACKER_RESET_TB)
	$(VERILATOR) --binary --timing --assert -Wno-fatal -j 4 --x-initial unique \
	  --top-module tb_tracker_reset --Mdir $(TRACKER_RESET_BUILD)/vl $(TRACKER_RESET_SOURCES) $(TRACKER_RESET_TB)

# the first frame starts from power-up in three ways: unknown values, random
# two-state values in the simulator, and random values in Verilator
.PHONY: test-tracker-reset
test-tracker-reset: $(TRACKER_RESET_BUILD)/files.f $(TRACKER_RESET_BUILD)/vl/Vtb_tracker_reset \
    $(TRACKER_MODEL_LIB)
	$(if $(SIM_RANDOM_START),,$(error SIM_RANDOM_START is not defined))
	python3 dv/tracker/reset_stim.py $(TRACKER_MODEL_LIB) $(TRACKER_RESET_BUILD)/stim.txt
	$(SIM_RUN) -f $(TRACKER_RESET_BUILD)/files.f $(TRACKER_RESET_TB) --top tb_tracker_reset --seed $(SEED)
	$(SIM_RUN) -f $(TRACKER_RESET_BUILD)/files.f $(TRACKER_RESET_TB) --top tb_tracker_reset --seed $(SEED) \
	  $(call SIM_RANDOM_START,$(SEED),egb_tracker)
	$(TRACKER_RESET_BUILD)/vl/Vtb_tracker_reset +verilator+rand+reset+2 +verilator+seed+$(SEED)
