HDR_SEEDS := 1 2 3
HDR_PROFILES := normal early modes errors abnormal reset held

# the package constants are shared with the other units, so unused ones are not reported
.PHONY: lint-hdr test-hdr
lint-hdr:
	$(VERILATOR) --lint-only -Wall -Wno-UNUSEDPARAM --top-module egb_hdr rtl/egb_pkg.sv \
	  rtl/egb_ram_1p.sv -f rtl/hdr.f
	$(VERILATOR) --lint-only -Wall -Wno-UNUSEDPARAM --assert --top-module egb_hdr -f dv/hdr/files.f
	$(SLANG) --top egb_hdr rtl/egb_pkg.sv rtl/egb_ram_1p.sv -f rtl/hdr.f
	$(SLANG) --top egb_hdr -f dv/hdr/files.f

# the merge unit at MAX_WIDTH 64 with four slots against the testbench's model of the
# specification, each profile also from a random start of the unit's flops
test-hdr:
	@status=0; \
	for profile in $(HDR_PROFILES); do \
	  for seed in $(HDR_SEEDS); do \
	    echo "hdr $$profile seed $$seed"; \
	    $(SIM_RUN) -f dv/hdr/files.f dv/hdr/tb_hdr.sv --top tb_hdr --seed $$seed \
	      +profile=$$profile +seed=$$seed || status=1; \
	  done; \
	  echo "hdr $$profile seed 9, random start"; \
	  $(SIM_RUN) -f dv/hdr/files.f dv/hdr/tb_hdr.sv --top tb_hdr --seed 9 \
	    $(call SIM_RANDOM_START,9,egb_hdr) +profile=$$profile +seed=9 || status=1; \
	done; \
	exit $$status

TEST_TARGETS += test-hdr

# the unit against the block model's transaction model of the merge, merged data included
HDR_BUILD := $(BUILD)/hdr
HDR_MODEL_SOURCES := dv/hdr/tb_hdr_model.cpp dv/top/model/egb_hdr_model.cpp \
  dv/top/model/egb_hdr_arith.cpp
HDR_MODEL_RUNS := stagger:1 stagger:2 stagger:3 abnormal:4 abnormal:5 abnormal:6

# an incremental rebuild was seen to fail at the link, so the harness builds from an empty folder
$(HDR_BUILD)/harness/Vtb_hdr_model_top: $(shell cat rtl/hdr.f) dv/hdr/files.f \
    dv/hdr/tb_hdr_binds.sv rtl/chk/egb_hdr_chk.sv dv/hdr/tb_hdr_model_top.sv $(HDR_MODEL_SOURCES) \
    $(wildcard dv/top/model/egb_hdr_*.h)
	rm -rf $(HDR_BUILD)/harness
	mkdir -p $(HDR_BUILD)/harness
	$(SIM_VERILATE) --cc --exe --build -j 1 --assert -Wno-fatal -Wno-lint -Wno-style \
	  --x-assign unique --x-initial unique \
	  --top-module tb_hdr_model_top --Mdir $(HDR_BUILD)/harness -o Vtb_hdr_model_top \
	  -CFLAGS "-std=c++17 -O2 -I$(CURDIR)/dv/top/model" -f dv/hdr/files.f \
	  dv/hdr/tb_hdr_model_top.sv $(abspath $(HDR_MODEL_SOURCES))

.PHONY: test-hdr-unit-model
test-hdr-unit-model: $(HDR_BUILD)/harness/Vtb_hdr_model_top
	@status=0; \
	for run in $(HDR_MODEL_RUNS); do \
	  $(HDR_BUILD)/harness/Vtb_hdr_model_top +profile=$${run%%:*} +seed=$${run##*:} \
	    +verilator+rand+reset+2 +verilator+seed+$${run##*:} || status=1; \
	done; \
	exit $$status

test-hdr: test-hdr-unit-model
