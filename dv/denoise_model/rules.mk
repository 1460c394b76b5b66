DENOISE_MODEL_BUILD := $(BUILD)/denoise_model

NOISE_MODEL := $(DENOISE_MODEL_BUILD)/egb_noise
NOISE_MODEL_SOURCES := dv/denoise_model/egb_noise.cpp dv/top/model/egb_denoise_model.cpp \
  dv/top/model/egb_shadow_model.cpp dv/model/egb_engine_model.cpp dv/model/egb_double_model.cpp \
  dv/model/egb_model_common.cpp
NOISE_MODEL_HEADERS := $(wildcard dv/model/*.h) dv/top/model/egb_denoise_model.h \
  dv/top/model/egb_mask_class.h dv/top/model/egb_shadow_model.h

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

# the model's sets run in test-denoise, whose expected video all comes from the model
.PHONY: test-denoise-model
test-denoise-model: test-denoise
