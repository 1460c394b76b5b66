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

# the blender model's program, which writes the expected video of every set and draws the
# model's own stimulus
DENOISE_MODEL_STIM := $(DENOISE_BUILD)/denoise_model_stim
DENOISE_MODEL_SOURCES := dv/denoise_model/denoise_model_stim.cpp dv/top/model/egb_denoise_model.cpp
DENOISE_MODEL_HEADERS := dv/top/model/egb_denoise_model.h dv/top/model/egb_mask_class.h \
  dv/model/egb_model.h

$(DENOISE_MODEL_STIM): $(DENOISE_MODEL_SOURCES) $(DENOISE_MODEL_HEADERS)
	mkdir -p $(DENOISE_BUILD)
	$(CXX) -std=c++17 -O2 -Wall -Wextra -Idv/model -Idv/top/model -o $@ $(DENOISE_MODEL_SOURCES)

# every file is written under another name and renamed when complete, so that a generator that
# stops part way leaves nothing that a later make takes as up to date

# results and classes from the stimulus script, name: seed, widths, heights, repeats, cut frames
DENOISE_SETS := small:1:64,130:32,33:3:4 mixed:2:64,130:32,33:3:8 wide:3:3840:32,33:1:2

define DENOISE_SET
$(DENOISE_BUILD)/$(word 1,$(1)).stim: dv/denoise/denoise_stim.py
	mkdir -p $(DENOISE_BUILD)
	$(DENOISE_PYTHON) dv/denoise/denoise_stim.py --out $$@.part --seed $(word 2,$(1)) \
	  --widths $(word 3,$(1)) --heights $(word 4,$(1)) --repeat $(word 5,$(1)) --cuts $(word 6,$(1))
	mv $$@.part $$@
endef

$(foreach set,$(DENOISE_SETS),$(eval $(call DENOISE_SET,$(subst :, ,$(set)))))

# runs of one size for the drain and hold-off figures, width:height:count
DENOISE_TIMING_RUNS := 3840:32:2,3840:33:1,3840:128:1,130:33:3,64:32:3

$(DENOISE_BUILD)/timing.stim: dv/denoise/denoise_stim.py
	mkdir -p $(DENOISE_BUILD)
	$(DENOISE_PYTHON) dv/denoise/denoise_stim.py --out $@.part --seed 4 --runs $(DENOISE_TIMING_RUNS)
	mv $@.part $@

$(DENOISE_BUILD)/edges.stim: dv/denoise/denoise_stim.py
	mkdir -p $(DENOISE_BUILD)
	$(DENOISE_PYTHON) dv/denoise/denoise_stim.py --out $@.part --seed 7 --edges
	mv $@.part $@

$(DENOISE_BUILD)/%.txt: $(DENOISE_BUILD)/%.stim $(DENOISE_MODEL_STIM)
	$(DENOISE_MODEL_STIM) --out $@.part --stimulus $<
	mv $@.part $@

# the model program's own sets with their expected video, name: seed, widths, heights, repeats,
# cut frames
DENOISE_MODEL_SETS := mrand:11:64,66,130:32,33:3:8 mcuts:12:64,130:32,33:1:24 \
  mwide:13:3840:32,33:1:3

define DENOISE_MODEL_SET
$(DENOISE_BUILD)/$(word 1,$(1)).txt: $(DENOISE_MODEL_STIM)
	$(DENOISE_MODEL_STIM) --out $$@.part --seed $(word 2,$(1)) --widths $(word 3,$(1)) \
	  --heights $(word 4,$(1)) --repeat $(word 5,$(1)) --cuts $(word 6,$(1))
	mv $$@.part $$@
endef

$(foreach set,$(DENOISE_MODEL_SETS),$(eval $(call DENOISE_MODEL_SET,$(subst :, ,$(set)))))

# every strength, values exactly TH and TH + 1 from their neighbours, every feather count
$(DENOISE_BUILD)/medges.txt: $(DENOISE_MODEL_STIM)
	$(DENOISE_MODEL_STIM) --out $@.part --seed 17 --widths 64,66,130 --heights 32,33 --repeat 6 \
	  --cuts 8 --edges
	mv $@.part $@

# every cut frame's class marker right after the last class of a line
$(DENOISE_BUILD)/mlineend.txt: $(DENOISE_MODEL_STIM)
	$(DENOISE_MODEL_STIM) --out $@.part --seed 18 --widths 64,130 --heights 32,33 --repeat 1 \
	  --cuts 8 --line-end-cuts
	mv $@.part $@

DENOISE_FILES := small mixed wide timing edges medges mlineend \
  $(foreach set,$(DENOISE_MODEL_SETS),$(word 1,$(subst :, ,$(set))))

# every run goes ahead so that all failures are listed
.PHONY: test-denoise
test-denoise: $(DENOISE_BUILD)/harness/Vtb_denoise_top \
    $(foreach name,$(DENOISE_FILES),$(DENOISE_BUILD)/$(name).txt)
	@status=0; \
	for run in "small +seed=1 +res=70 +mask=70 +ready=70" \
	    "small +seed=5 +res=100 +mask=30 +ready=90 +verilator+rand+reset+2 +verilator+seed+5" \
	    "small +seed=9 +res=30 +mask=100 +ready=100" \
	    "mixed +seed=2 +res=90 +mask=90 +ready=40 +verilator+rand+reset+2 +verilator+seed+2" \
	    "mixed +seed=2 +res=90 +mask=90 +ready=40" \
	    "mixed +seed=6 +res=100 +mask=100 +ready=100" \
	    "edges +seed=7 +res=90 +mask=90 +ready=90 +verilator+rand+reset+2 +verilator+seed+7" \
	    "edges +seed=7 +res=90 +mask=90 +ready=90" \
	    "edges +seed=8 +res=100 +mask=100 +ready=100" \
	    "wide +seed=3 +res=80 +mask=80 +ready=80" "wide +seed=4 +res=100 +mask=100 +ready=100" \
	    "timing +timing" "timing +timing +idle_gap" \
	    "medges +seed=21 +res=80 +mask=80 +ready=70" \
	    "medges +seed=24 +res=100 +mask=100 +ready=100 +verilator+rand+reset+2 +verilator+seed+24" \
	    "mrand +seed=22 +res=60 +mask=90 +ready=90 +verilator+rand+reset+2 +verilator+seed+22" \
	    "mrand +seed=27 +res=100 +mask=40 +ready=100" \
	    "mcuts +seed=25 +res=90 +mask=50 +ready=60" "mcuts +seed=26 +res=100 +mask=100 +ready=100" \
	    "mwide +seed=23 +res=90 +mask=90 +ready=90" \
	    "mlineend +seed=31 +res=80 +mask=80 +ready=80" "mlineend +seed=32 +res=100 +mask=100 +ready=100"; do \
	  set -- $$run; set=$$1; shift; \
	  echo "denoise $$set $$*"; \
	  $(DENOISE_BUILD)/harness/Vtb_denoise_top +file=$(DENOISE_BUILD)/$$set.txt "$$@" || status=1; \
	done; \
	exit $$status

TEST_TARGETS += test-denoise
