MODEL_BUILD := $(BUILD)/model
MODEL_TB_SOURCES := dv/model/tb_tracker_model.cpp dv/model/egb_tracker_model.cpp \
  dv/model/egb_model_common.cpp
MODEL_TB_HEADERS := $(wildcard dv/model/*.h dv/engine/egb_layout.h)
MODEL_TRACKER_CHECKER := $(wildcard rtl/chk/egb_tracker_chk.sv)
MODEL_TRACKER_RTL := $(shell cat rtl/tracker.f 2>/dev/null)

$(MODEL_BUILD)/tracker.f: rtl/tracker.f
	mkdir -p $(MODEL_BUILD)
	{ grep -q 'egb_pkg\.sv' rtl/tracker.f || echo rtl/egb_pkg.sv; cat rtl/tracker.f; } > $@

# the tracker model against the tracker RTL; an incremental rebuild was seen
# to fail at the link, so every build starts from an empty folder
$(MODEL_BUILD)/tracker/Vegb_tracker: $(MODEL_BUILD)/tracker.f \
    $(MODEL_TRACKER_RTL) $(MODEL_TRACKER_CHECKER) $(MODEL_TB_SOURCES) \
    $(MODEL_TB_HEADERS)
	rm -rf $(MODEL_BUILD)/tracker
	mkdir -p $(MODEL_BUILD)/tracker
	$(SIM_VERILATE) --cc --exe --build -j 1 --assert -Wno-fatal \
	  --top-module egb_tracker --Mdir $(MODEL_BUILD)/tracker -o Vegb_tracker \
	  -CFLAGS "-std=c++17 -O1 -I$(CURDIR)/dv/model -I$(CURDIR)/dv/engine" \
	  -f $(MODEL_BUILD)/tracker.f $(MODEL_TRACKER_CHECKER) \
	  $(abspath $(MODEL_TB_SOURCES))

.PHONY: test-model
test-model: $(MODEL_BUILD)/tracker/Vegb_tracker
	@status=0; \
	for seed in 1 2 3; do \
	  $(MODEL_BUILD)/tracker/Vegb_tracker +seed=$$seed +frames=400 || status=1; \
	done; \
	exit $$status

TEST_TARGETS += test-model
