# the testbench opens build/tracker/stim.txt, so this folder does not follow BUILD
TRACKER_BUILD := build/tracker
TRACKER_SOURCES := rtl/egb_pkg.sv $(shell cat rtl/tracker.f 2>/dev/null) rtl/chk/egb_tracker_chk.sv

$(TRACKER_BUILD)/files.f: rtl/tracker.f
	mkdir -p $(TRACKER_BUILD)
	printf '%s\n' $(TRACKER_SOURCES) > $@

# the fixed-point tracker model for the stimulus scripts, which take their
# expected gains from it
TRACKER_MODEL_LIB := $(TRACKER_BUILD)/libegb_tracker_model.so
TRACKER_MODEL_SOURCES := dv/tracker/tracker_model_lib.cpp

$(TRACKER_MODEL_LIB): $(TRACKER_MODEL_SOURCES)
	mkdir -p $(TRACKER_BUILD)
	$(CXX) -std=c++17 -O2 -Wall -Wextra -fPIC -shared -Wl,--no-undefined \
	  -o $@ $(TRACKER_MODEL_SOURCES)

$(TRACKER_BUILD)/vl/Vtb: $(TRACKER_SOURCES) dv/tracker/tb_tracker.sv
	$(VERILATOR) --binary --timing --assert -Wno-fatal -j 4 --top-module tb \
	  --Mdir $(TRACKER_BUILD)/vl $(TRACKER_SOURCES) dv/tracker/tb_tracker.sv

# the scene checks in the stimulus script and both simulations must pass
.PHONY: test-tracker
test-tracker: $(TRACKER_BUILD)/files.f $(TRACKER_BUILD)/vl/Vtb $(TRACKER_MODEL_LIB)
	python3 dv/tracker/tracker_stim.py $(TRACKER_MODEL_LIB) $(TRACKER_BUILD)/stim.txt
	$(SIM_RUN) -f $(TRACKER_BUILD)/files.f dv/tracker/tb_tracker.sv --top tb --seed $(SEED)
	$(TRACKER_BUILD)/vl/Vtb

TEST_TARGETS += test-tracker
include dv/tracker/reset.mk
TEST_TARGETS += test-tracker-reset
