DENOISE_MODEL_BUILD := $(BUILD)/denoise_model
DENOISE_MODEL_HARNESS := $(BUILD)/denoise/harness/Vtb_denoise_top
DENOISE_MODEL_STIM := $(DENOISE_MODEL_BUILD)/denoise_model_stim
DENOISE_MODEL_SOURCES := dv/denoise_model/denoise_model_stim.cpp dv/top/model/egb_denoise_model.cpp
DENOISE_MODEL_HEADERS := dv/top/model/egb_denoise_model.h dv/top/model/egb_mask_class.h \
  dv/model/egb_model.h

NOISE_MODEL := $(DENOISE_MODEL_BUILD)/egb_noise
NOISE_MODEL_SOURCES := dv/denoise_model/egb_noise.cpp dv/top/model/egb_denoise_model.cpp \
  dv/top/model/egb_shadow_model.cpp dv/model/egb_engine_model.cpp dv/model/egb_double_model.cpp \
  dv/model/egb_model_common.cpp
NOISE_MODEL_HEADERS := $(wildcard dv/model/*.h) dv/top/model/egb_denoise_model.h \
  dv/top/model/egb_mask_class.h dv/top/model/egb_shadow_model.h

$(DENOISE_MODEL_STIM): $(DENOISE_MODEL_SOURCES) $(DENOISE_MODEL_HEADERS)
	mkdir -p $(DENOISE_MODEL_BUILD)
	$(CXX) -std=c++17 -O2 -Wall -Wextra -Idv/model -Idv/top/model -o $@ $(DENOISE_MODEL_SOURCES)

$(NOISE_MODEL): $(NOISE_MODEL_SOURCES) $(NOISE_MODEL_HEADERS)
	mkdir -p $(DENOISE_MODEL_BUILD)
	$(CXX) -std=c++17 -O2 -Wall -Wextra -Idv/model -Idv/top/model -o $@ $(NOISE_MODEL_SOURCES)

# output noise of the engine and blender models and of the double model with the blend in real
# arithmetic
.PHONY: noise-model
noise-model: $(NOISE_MODEL)
	$(NOISE_MODEL) --check --noise

TEST_TARGETS += noise-model

# a thin strap and a shadow patch over a converged background through the engine, shadow,
# morphology and blender models
.PHONY: strap-model
strap-model: $(NOISE_MODEL)
	$(NOISE_MODEL) --check --strap

TEST_TARGETS += strap-model

# results, classes and the expected video from the blender model, name: seed, widths, heights,
# repeats, cut frames
DENOISE_MODEL_SETS := mrand:11:64,66,130:32,33:3:8 mcuts:12:64,130:32,33:1:24 \
  mwide:13:3840:32,33:1:3
# the reference script's sets, their expected video replaced by the model's
DENOISE_RECHECKS := small mixed edges wide

define DENOISE_MODEL_SET
$(DENOISE_MODEL_BUILD)/$(word 1,$(1)).txt: $(DENOISE_MODEL_STIM)
	$(DENOISE_MODEL_STIM) --out $$@ --seed $(word 2,$(1)) --widths $(word 3,$(1)) \
	  --heights $(word 4,$(1)) --repeat $(word 5,$(1)) --cuts $(word 6,$(1))
endef

$(foreach set,$(DENOISE_MODEL_SETS),$(eval $(call DENOISE_MODEL_SET,$(subst :, ,$(set)))))

# every strength, values exactly TH and TH + 1 from their neighbours, every feather count
$(DENOISE_MODEL_BUILD)/medges.txt: $(DENOISE_MODEL_STIM)
	$(DENOISE_MODEL_STIM) --out $@ --seed 17 --widths 64,66,130 --heights 32,33 --repeat 6 \
	  --cuts 8 --edges

# every cut frame's class marker right after the last class of a line
$(DENOISE_MODEL_BUILD)/mlineend.txt: $(DENOISE_MODEL_STIM)
	$(DENOISE_MODEL_STIM) --out $@ --seed 18 --widths 64,130 --heights 32,33 --repeat 1 \
	  --cuts 8 --line-end-cuts

$(DENOISE_MODEL_BUILD)/model_%.txt: $(BUILD)/denoise/%.txt $(DENOISE_MODEL_STIM)
	$(DENOISE_MODEL_STIM) --out $@ --seed 1 --recheck $<

.PHONY: test-denoise-model
test-denoise-model: $(DENOISE_MODEL_HARNESS) $(DENOISE_MODEL_BUILD)/medges.txt \
    $(DENOISE_MODEL_BUILD)/mlineend.txt \
    $(foreach set,$(DENOISE_MODEL_SETS),$(DENOISE_MODEL_BUILD)/$(word 1,$(subst :, ,$(set))).txt) \
    $(foreach set,$(DENOISE_RECHECKS),$(DENOISE_MODEL_BUILD)/model_$(set).txt)
	@status=0; \
	for run in "medges +seed=21 +res=80 +mask=80 +ready=70" \
	    "medges +seed=24 +res=100 +mask=100 +ready=100 +verilator+rand+reset+2 +verilator+seed+24" \
	    "mrand +seed=22 +res=60 +mask=90 +ready=90 +verilator+rand+reset+2 +verilator+seed+22" \
	    "mrand +seed=27 +res=100 +mask=40 +ready=100" \
	    "mcuts +seed=25 +res=90 +mask=50 +ready=60" "mcuts +seed=26 +res=100 +mask=100 +ready=100" \
	    "mwide +seed=23 +res=90 +mask=90 +ready=90" \
	    "mlineend +seed=31 +res=80 +mask=80 +ready=80" "mlineend +seed=32 +res=100 +mask=100 +ready=100" \
	    "model_small +seed=1 +res=70 +mask=70 +ready=70" \
	    "model_mixed +seed=2 +res=90 +mask=90 +ready=40" \
	    "model_edges +seed=7 +res=90 +mask=90 +ready=90" \
	    "model_wide +seed=4 +res=100 +mask=100 +ready=100"; do \
	  set -- $$run; set=$$1; shift; \
	  echo "denoise $$set $$*"; \
	  $(DENOISE_MODEL_HARNESS) +file=$(DENOISE_MODEL_BUILD)/$$set.txt "$$@" || status=1; \
	done; \
	exit $$status

TEST_TARGETS += test-denoise-model

