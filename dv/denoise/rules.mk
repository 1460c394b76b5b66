DENOISE_BUILD := $(BUILD)/denoise
DENOISE_RTL := $(COMMON_SRC) $(shell cat rtl/denoise.f 2>/dev/null)
DENOISE_CHECKER := $(wildcard rtl/chk/egb_denoise_chk.sv)
DENOISE_PYTHON ?= python3

# the package constants are shared with the other units, so unused ones are not reported
.PHONY: lint-denoise
lint-denoise:
	$(VERILATOR) --lint-only -Wall -Wno-UNUSEDPARAM --top-module egb_denoise $(COMMON_SRC) -f rtl/denoise.f
	$(VERILATOR) --lint-only -Wall -Wno-UNUSEDPARAM --assert --top-module egb_denoise $(COMMON_SRC) \
	  -f rtl/denoise.f $(DENOISE_CHECKER)
	$(SLANG) --top egb_denoise $(COMMON_SRC) -f rtl/denoise.f
	$(SLANG) --top egb_denoise $(COMMON_SRC) -f rtl/denoise.f $(DENOISE_CHECKER)

# an incremental rebuild was seen to fail at the link, so the harness builds from an empty folder
$(DENOISE_BUILD)/harness/Vtb_denoise_top: $(DENOISE_RTL) $(DENOISE_CHECKER) \
    dv/denoise/tb_denoise_top.sv dv/denoise/tb_denoise.cpp
	rm -rf $(DENOISE_BUILD)/harness
	mkdir -p $(DENOISE_BUILD)/harness
	$(SIM_VERILATE) --cc --exe --build -j 1 --assert -Wno-fatal -Wno-lint -Wno-style \
	  --x-assign unique --x-initial unique \
	  --top-module tb_denoise_top --Mdir $(DENOISE_BUILD)/harness -o Vtb_denoise_top \
	  -CFLAGS "-std=c++17 -O2" $(DENOISE_RTL) $(DENOISE_CHECKER) dv/denoise/tb_denoise_top.sv \
	  $(abspath dv/denoise/tb_denoise.cpp)

# results, classes and their expected video, name: seed, widths, heights, repeats, cut frames
DENOISE_SETS := small:1:64,130:32,33:3:4 mixed:2:64,130:32,33:3:8 wide:3:3840:32,33:1:2

define DENOISE_SET
$(DENOISE_BUILD)/$(word 1,$(1)).txt: dv/denoise/denoise_ref.py
	mkdir -p $(DENOISE_BUILD)
	$(DENOISE_PYTHON) dv/denoise/denoise_ref.py --out $$@ --seed $(word 2,$(1)) --widths $(word 3,$(1)) \
	  --heights $(word 4,$(1)) --repeat $(word 5,$(1)) --cuts $(word 6,$(1))
endef

$(foreach set,$(DENOISE_SETS),$(eval $(call DENOISE_SET,$(subst :, ,$(set)))))

# runs of one size for the drain and hold-off figures, width:height:count
DENOISE_TIMING_RUNS := 3840:32:2,3840:33:1,3840:128:1,130:33:3,64:32:3

$(DENOISE_BUILD)/timing.txt: dv/denoise/denoise_ref.py
	mkdir -p $(DENOISE_BUILD)
	$(DENOISE_PYTHON) dv/denoise/denoise_ref.py --out $@ --seed 4 --runs $(DENOISE_TIMING_RUNS)

$(DENOISE_BUILD)/edges.txt: dv/denoise/denoise_ref.py
	mkdir -p $(DENOISE_BUILD)
	$(DENOISE_PYTHON) dv/denoise/denoise_ref.py --out $@ --seed 7 --edges

# every run goes ahead so that all failures are listed
.PHONY: test-denoise
test-denoise: $(DENOISE_BUILD)/harness/Vtb_denoise_top $(DENOISE_BUILD)/edges.txt $(DENOISE_BUILD)/timing.txt \
    $(foreach set,$(DENOISE_SETS),$(DENOISE_BUILD)/$(word 1,$(subst :, ,$(set))).txt)
	@status=0; \
	for run in "small +seed=1 +res=70 +mask=70 +ready=70" \
	    "small +seed=5 +res=100 +mask=30 +ready=90 +verilator+rand+reset+2 +verilator+seed+5" \
	    "small +seed=9 +res=30 +mask=100 +ready=100" \
	    "mixed +seed=2 +res=90 +mask=90 +ready=40 +verilator+rand+reset+2 +verilator+seed+2" \
	    "mixed +seed=6 +res=100 +mask=100 +ready=100" \
	    "edges +seed=7 +res=90 +mask=90 +ready=90 +verilator+rand+reset+2 +verilator+seed+7" \
	    "edges +seed=8 +res=100 +mask=100 +ready=100" \
	    "wide +seed=3 +res=80 +mask=80 +ready=80" "wide +seed=4 +res=100 +mask=100 +ready=100" \
	    "timing +timing" "timing +timing +idle_gap"; do \
	  set -- $$run; set=$$1; shift; \
	  echo "denoise $$set $$*"; \
	  $(DENOISE_BUILD)/harness/Vtb_denoise_top +file=$(DENOISE_BUILD)/$$set.txt "$$@" || status=1; \
	done; \
	exit $$status

TEST_TARGETS += test-denoise
