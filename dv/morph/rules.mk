MORPH_BUILD := $(BUILD)/morph
MORPH_RTL := $(COMMON_SRC) $(shell cat rtl/morph.f 2>/dev/null)
MORPH_CHECKER := rtl/chk/egb_morph_chk.sv
MORPH_PYTHON ?= python3

# the package constants are shared with the other units, so unused ones are not reported
.PHONY: lint-morph
lint-morph:
	$(VERILATOR) --lint-only -Wall -Wno-UNUSEDPARAM --top-module egb_morph $(COMMON_SRC) -f rtl/morph.f
	$(VERILATOR) --lint-only -Wall -Wno-UNUSEDPARAM --assert --top-module egb_morph $(COMMON_SRC) \
	  -f rtl/morph.f $(MORPH_CHECKER)
	$(SLANG) --top egb_morph $(COMMON_SRC) -f rtl/morph.f
	$(SLANG) --top egb_morph $(COMMON_SRC) -f rtl/morph.f $(MORPH_CHECKER)

# an incremental rebuild was seen to fail at the link, so the harness builds from an empty folder
$(MORPH_BUILD)/harness/Vtb_morph_top: $(MORPH_RTL) $(MORPH_CHECKER) dv/morph/tb_morph_top.sv \
    dv/morph/tb_morph.cpp
	rm -rf $(MORPH_BUILD)/harness
	mkdir -p $(MORPH_BUILD)/harness
	$(SIM_VERILATE) --cc --exe --build -j 1 --assert -Wno-fatal -Wno-lint -Wno-style \
	  --x-assign unique --x-initial unique \
	  --top-module tb_morph_top --Mdir $(MORPH_BUILD)/harness -o Vtb_morph_top \
	  -CFLAGS "-std=c++17 -O2" $(MORPH_RTL) $(MORPH_CHECKER) dv/morph/tb_morph_top.sv \
	  $(abspath dv/morph/tb_morph.cpp)

# masks and their expected cleaned masks, name: seed, widths, heights, repeats, cut frames, and
# optionally frames that are a cut marker alone
MORPH_SETS := small:1:64,65,130:32,33:3:4 mixed:2:64,65,130:32,33:2:6 wide:3:3840:32,33:1:2 \
  markers:8:64,65,130:32,33:2:6:12
# runs of one size for the drain and blanking figures, width:height:size:count
MORPH_TIMING_RUNS := 3840:32:5:3,3840:32:3:3,130:32:5:3,130:32:3:3,65:32:5:3,64:32:3:3,64:32:5:3

define MORPH_SET
$(MORPH_BUILD)/$(word 1,$(1)).txt: dv/morph/morph_ref.py
	mkdir -p $(MORPH_BUILD)
	$(MORPH_PYTHON) dv/morph/morph_ref.py --out $$@ --seed $(word 2,$(1)) --widths $(word 3,$(1)) \
	  --heights $(word 4,$(1)) --repeat $(word 5,$(1)) --cuts $(word 6,$(1)) \
	  $(if $(word 7,$(1)),--markers $(word 7,$(1)))
endef

$(foreach set,$(MORPH_SETS),$(eval $(call MORPH_SET,$(subst :, ,$(set)))))

$(MORPH_BUILD)/edges.txt: dv/morph/morph_ref.py
	mkdir -p $(MORPH_BUILD)
	$(MORPH_PYTHON) dv/morph/morph_ref.py --out $@ --seed 7 --edges

$(MORPH_BUILD)/timing.txt: dv/morph/morph_ref.py
	mkdir -p $(MORPH_BUILD)
	$(MORPH_PYTHON) dv/morph/morph_ref.py --out $@ --seed 4 --cuts 0 --runs $(MORPH_TIMING_RUNS)

# every run goes ahead so that all failures are listed
.PHONY: test-morph
test-morph: $(MORPH_BUILD)/harness/Vtb_morph_top $(MORPH_BUILD)/timing.txt $(MORPH_BUILD)/edges.txt \
    $(foreach set,$(MORPH_SETS),$(MORPH_BUILD)/$(word 1,$(subst :, ,$(set))).txt)
	@status=0; \
	for run in "small +seed=1 +valid=70 +ready=70" \
	    "small +seed=5 +valid=100 +ready=30 +verilator+rand+reset+2 +verilator+seed+5" \
	    "mixed +seed=2 +valid=40 +ready=90 +verilator+rand+reset+2 +verilator+seed+2" \
	    "mixed +seed=6 +valid=95 +ready=95" \
	    "edges +seed=7 +valid=90 +ready=90 +verilator+rand+reset+2 +verilator+seed+7" \
	    "wide +seed=3 +valid=80 +ready=80" "timing +timing +idle_gap" "timing +timing" \
	    "markers +seed=8 +valid=70 +ready=40" \
	    "markers +seed=9 +valid=100 +ready=25 +verilator+rand+reset+2 +verilator+seed+9" \
	    "markers +seed=10 +valid=100 +ready=100 +idle_gap"; do \
	  set -- $$run; set=$$1; shift; \
	  echo "morph $$set $$*"; \
	  $(MORPH_BUILD)/harness/Vtb_morph_top +file=$(MORPH_BUILD)/$$set.txt "$$@" || status=1; \
	done; \
	exit $$status

TEST_TARGETS += test-morph
