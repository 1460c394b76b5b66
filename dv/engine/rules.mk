# a folder of its own, apart from build/engine
ENGINE_BUILD := $(BUILD)/engine_tb
ENGINE_TB_SOURCES := dv/engine/tb_engine.cpp dv/model/egb_engine_model.cpp \
  dv/model/egb_model_common.cpp dv/model/egb_tracker_model.cpp
ENGINE_TB_HEADERS := $(wildcard dv/engine/*.h dv/model/*.h)
ENGINE_CHECKER := $(wildcard rtl/chk/egb_engine_chk.sv)
ENGINE_RTL := $(shell cat rtl/engine.f 2>/dev/null)

# an incremental rebuild in an old output folder was seen to fail at the
# link, so every build starts from an empty folder

# credit counts of the two builds: tight, and roomy for full rate
ENGINE_TIGHT_CREDITS := 6 10
ENGINE_ROOMY_CREDITS := 64 64

$(ENGINE_BUILD)/files.f: rtl/engine.f
	mkdir -p $(ENGINE_BUILD)
	{ grep -q 'egb_pkg\.sv' rtl/engine.f || echo rtl/egb_pkg.sv; grep -q 'egb_fifo\.sv' rtl/engine.f || echo rtl/egb_fifo.sv; cat rtl/engine.f; } > $@

# $(1) build name, $(2) writeback credits, $(3) output credits
define ENGINE_HARNESS
$(ENGINE_BUILD)/$(1)/Vegb_engine: $(ENGINE_BUILD)/files.f $(ENGINE_RTL) \
    $(ENGINE_CHECKER) $(ENGINE_TB_SOURCES) $(ENGINE_TB_HEADERS) dv/engine/engine.vlt
	rm -rf $(ENGINE_BUILD)/$(1)
	mkdir -p $(ENGINE_BUILD)/$(1)
	$(SIM_VERILATE) --cc --exe --build -j 1 --assert -Wno-fatal \
	  --top-module egb_engine --Mdir $(ENGINE_BUILD)/$(1) -o Vegb_engine \
	  -GWB_CREDITS=$(2) -GOUT_CREDITS=$(3) \
	  -CFLAGS "-std=c++17 -O1 -I$(CURDIR)/dv/model -I$(CURDIR)/dv/engine \
	  -DWB_CREDITS=$(2) -DOUT_CREDITS=$(3)" \
	  dv/engine/engine.vlt -f $(ENGINE_BUILD)/files.f $(ENGINE_CHECKER) \
	  $(abspath $(ENGINE_TB_SOURCES))
endef

$(eval $(call ENGINE_HARNESS,tight,$(word 1,$(ENGINE_TIGHT_CREDITS)),$(word 2,$(ENGINE_TIGHT_CREDITS))))
$(eval $(call ENGINE_HARNESS,roomy,$(word 1,$(ENGINE_ROOMY_CREDITS)),$(word 2,$(ENGINE_ROOMY_CREDITS))))

# two harness builds at once were seen to fail at the link, so they run in
# turn, each with one job
$(ENGINE_BUILD)/roomy/Vegb_engine: | $(ENGINE_BUILD)/tight/Vegb_engine

# every run goes ahead so that all failing seeds are listed
.PHONY: test-engine
test-engine: $(ENGINE_BUILD)/tight/Vegb_engine $(ENGINE_BUILD)/roomy/Vegb_engine
	@status=0; \
	for run in "tight +seed=1 +frames=1500" "tight +seed=2 +frames=3000 +mode=1" \
	    "tight +seed=3 +frames=1500" "roomy +seed=4 +frames=1500" \
	    "roomy +seed=5 +frames=1000 +mode=2" "roomy +seed=6 +frames=1500"; do \
	  set -- $$run; build=$$1; shift; \
	  echo "engine $$build $$*"; \
	  $(ENGINE_BUILD)/$$build/Vegb_engine "$$@" || status=1; \
	done; \
	exit $$status

TEST_TARGETS += test-engine
