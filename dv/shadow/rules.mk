SHADOW_BUILD := $(BUILD)/shadow
SHADOW_RTL := $(COMMON_SRC) $(shell cat rtl/shadow.f 2>/dev/null)
SHADOW_CHECKER := rtl/chk/egb_shadow_chk.sv
SHADOW_PYTHON ?= python3

# the package constants are shared with the other units, so unused ones are not reported
.PHONY: lint-shadow
lint-shadow:
	$(VERILATOR) --lint-only -Wall -Wno-UNUSEDPARAM --top-module egb_shadow $(COMMON_SRC) -f rtl/shadow.f
	$(VERILATOR) --lint-only -Wall -Wno-UNUSEDPARAM --assert --top-module egb_shadow $(COMMON_SRC) \
	  -f rtl/shadow.f $(SHADOW_CHECKER)
	$(SLANG) --top egb_shadow $(COMMON_SRC) -f rtl/shadow.f
	$(SLANG) --top egb_shadow $(COMMON_SRC) -f rtl/shadow.f $(SHADOW_CHECKER)

# an incremental rebuild was seen to fail at the link, so the harness builds from an empty folder
$(SHADOW_BUILD)/harness/Vtb_shadow_top: $(SHADOW_RTL) $(SHADOW_CHECKER) dv/shadow/tb_shadow_top.sv \
    dv/shadow/tb_shadow.cpp
	rm -rf $(SHADOW_BUILD)/harness
	mkdir -p $(SHADOW_BUILD)/harness
	$(SIM_VERILATE) --cc --exe --build -j 1 --assert -Wno-fatal -Wno-lint -Wno-style \
	  --x-assign unique --x-initial unique \
	  --top-module tb_shadow_top --Mdir $(SHADOW_BUILD)/harness -o Vtb_shadow_top \
	  -CFLAGS "-std=c++17 -O2" $(SHADOW_RTL) $(SHADOW_CHECKER) dv/shadow/tb_shadow_top.sv \
	  $(abspath dv/shadow/tb_shadow.cpp)

# results and their expected classes, name: seed, widths, heights, repeats, cut frames
SHADOW_SETS := small:1:64,130:32,33:3:4 mixed:2:64,130:32,33:3:8 wide:3:3840:32,33:1:2
# runs of one size for the drain and blanking figures, width:height:count
SHADOW_TIMING_RUNS := 3840:32:2,3840:33:1,130:33:3,64:32:3

define SHADOW_SET
$(SHADOW_BUILD)/$(word 1,$(1)).txt: dv/shadow/shadow_ref.py
	mkdir -p $(SHADOW_BUILD)
	$(SHADOW_PYTHON) dv/shadow/shadow_ref.py --out $$@ --seed $(word 2,$(1)) --widths $(word 3,$(1)) \
	  --heights $(word 4,$(1)) --repeat $(word 5,$(1)) --cuts $(word 6,$(1))
endef

$(foreach set,$(SHADOW_SETS),$(eval $(call SHADOW_SET,$(subst :, ,$(set)))))

$(SHADOW_BUILD)/edges.txt: dv/shadow/shadow_ref.py
	mkdir -p $(SHADOW_BUILD)
	$(SHADOW_PYTHON) dv/shadow/shadow_ref.py --out $@ --seed 7 --edges

$(SHADOW_BUILD)/timing.txt: dv/shadow/shadow_ref.py
	mkdir -p $(SHADOW_BUILD)
	$(SHADOW_PYTHON) dv/shadow/shadow_ref.py --out $@ --seed 4 --cuts 0 --runs $(SHADOW_TIMING_RUNS)

# every run goes ahead so that all failures are listed
.PHONY: test-shadow
test-shadow: $(SHADOW_BUILD)/harness/Vtb_shadow_top $(SHADOW_BUILD)/timing.txt $(SHADOW_BUILD)/edges.txt \
    $(foreach set,$(SHADOW_SETS),$(SHADOW_BUILD)/$(word 1,$(subst :, ,$(set))).txt)
	@status=0; \
	for run in "small +seed=1 +valid=70 +ready=70" \
	    "small +seed=5 +valid=100 +ready=30 +verilator+rand+reset+2 +verilator+seed+5" \
	    "mixed +seed=2 +valid=40 +ready=90 +verilator+rand+reset+2 +verilator+seed+2" \
	    "mixed +seed=6 +valid=100 +ready=100" \
	    "edges +seed=7 +valid=90 +ready=90 +verilator+rand+reset+2 +verilator+seed+7" \
	    "edges +seed=8 +valid=100 +ready=100" \
	    "wide +seed=3 +valid=80 +ready=80" "wide +seed=4 +valid=100 +ready=100" \
	    "timing +timing"; do \
	  set -- $$run; set=$$1; shift; \
	  echo "shadow $$set $$*"; \
	  $(SHADOW_BUILD)/harness/Vtb_shadow_top +file=$(SHADOW_BUILD)/$$set.txt "$$@" || status=1; \
	done; \
	exit $$status

TEST_TARGETS += test-shadow

# the same harness with expected classes from the shadow model of the block model
SHADOW_MODEL_STIM := $(SHADOW_BUILD)/shadow_model_stim
SHADOW_MODEL_SOURCES := dv/shadow/shadow_model_stim.cpp dv/top/model/egb_shadow_model.cpp
SHADOW_MODEL_HEADERS := dv/top/model/egb_shadow_model.h dv/model/egb_model.h
# name: seed, widths, heights, repeats, cut frames
SHADOW_MODEL_SETS := mrand:11:64,65,130:32,33:3:6 mcuts:12:64,130:32,33:1:16 \
  mwide:13:3840:32,33:1:3 mtall:15:64:2160:2:1 mtiming:14:3840,130,64:32,33:1:0
# the reference script's sets, their expected classes replaced by the model's
SHADOW_RECHECKS := small mixed edges wide

$(SHADOW_MODEL_STIM): $(SHADOW_MODEL_SOURCES) $(SHADOW_MODEL_HEADERS)
	mkdir -p $(SHADOW_BUILD)
	$(CXX) -std=c++17 -O2 -Wall -Wextra -Idv/model -Idv/top/model -o $@ $(SHADOW_MODEL_SOURCES)

define SHADOW_MODEL_SET
$(SHADOW_BUILD)/$(word 1,$(1)).txt: $(SHADOW_MODEL_STIM)
	$(SHADOW_MODEL_STIM) --out $$@ --seed $(word 2,$(1)) --widths $(word 3,$(1)) \
	  --heights $(word 4,$(1)) --repeat $(word 5,$(1)) --cuts $(word 6,$(1))
endef

$(foreach set,$(SHADOW_MODEL_SETS),$(eval $(call SHADOW_MODEL_SET,$(subst :, ,$(set)))))

# windows and chroma samples on the limits and one LSB either side, at every frame edge
$(SHADOW_BUILD)/medges.txt: $(SHADOW_MODEL_STIM)
	$(SHADOW_MODEL_STIM) --out $@ --seed 17 --edges

$(SHADOW_BUILD)/model_%.txt: $(SHADOW_BUILD)/%.txt $(SHADOW_MODEL_STIM)
	$(SHADOW_MODEL_STIM) --out $@ --seed 1 --recheck $<

.PHONY: test-shadow-model
test-shadow-model: $(SHADOW_BUILD)/harness/Vtb_shadow_top $(SHADOW_BUILD)/medges.txt \
    $(foreach set,$(SHADOW_MODEL_SETS),$(SHADOW_BUILD)/$(word 1,$(subst :, ,$(set))).txt) \
    $(foreach set,$(SHADOW_RECHECKS),$(SHADOW_BUILD)/model_$(set).txt)
	@status=0; \
	for run in "medges +seed=21 +valid=80 +ready=70" \
	    "medges +seed=24 +valid=100 +ready=100 +verilator+rand+reset+2 +verilator+seed+24" \
	    "mrand +seed=22 +valid=60 +ready=90 +verilator+rand+reset+2 +verilator+seed+22" \
	    "mrand +seed=27 +valid=100 +ready=100" \
	    "mcuts +seed=25 +valid=90 +ready=50" "mcuts +seed=26 +valid=100 +ready=100" \
	    "mwide +seed=23 +valid=90 +ready=90" "mtall +seed=28 +valid=95 +ready=95" \
	    "mtiming +timing" \
	    "model_small +seed=1 +valid=70 +ready=70" "model_mixed +seed=2 +valid=40 +ready=90" \
	    "model_edges +seed=7 +valid=90 +ready=90" "model_wide +seed=4 +valid=100 +ready=100"; do \
	  set -- $$run; set=$$1; shift; \
	  echo "shadow $$set $$*"; \
	  $(SHADOW_BUILD)/harness/Vtb_shadow_top +file=$(SHADOW_BUILD)/$$set.txt "$$@" || status=1; \
	done; \
	exit $$status

TEST_TARGETS += test-shadow-model
