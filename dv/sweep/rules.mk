SWEEP_BUILD := $(BUILD)/sweep
SWEEP_SOURCES := dv/sweep/egb_sweep.cpp dv/model/egb_engine_model.cpp \
  dv/model/egb_double_model.cpp dv/model/egb_model_common.cpp
SWEEP_HEADERS := $(wildcard dv/model/*.h)

$(SWEEP_BUILD)/egb_sweep: $(SWEEP_SOURCES) $(SWEEP_HEADERS)
	mkdir -p $(SWEEP_BUILD)
	$(CXX) -std=c++17 -O2 -Wall -Wextra -Idv/model -o $@ $(SWEEP_SOURCES)

.PHONY: sweep
sweep: $(SWEEP_BUILD)/egb_sweep
	$(SWEEP_BUILD)/egb_sweep --check

TEST_TARGETS += sweep
