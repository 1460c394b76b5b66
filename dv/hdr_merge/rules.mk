HDR_MERGE_BUILD := $(BUILD)/hdr_merge
HDR_MERGE_MODEL := dv/top/model
HDR_MERGE_RTL := rtl/egb_pkg.sv rtl/egb_hdr_pkg.sv rtl/egb_hdr_curve.sv rtl/egb_hdr_merge.sv
HDR_MERGE_CHECKER := rtl/chk/egb_hdr_merge_chk.sv dv/hdr_merge/tb_hdr_merge_binds.sv
HDR_MERGE_CONFIG := dv/hdr_merge/hdr_merge.vlt
HDR_MERGE_SOURCES := dv/hdr_merge/tb_hdr_merge.cpp $(HDR_MERGE_MODEL)/egb_hdr_arith.cpp

.PHONY: lint-hdr-merge test-hdr-merge

lint-hdr-merge:
	$(VERILATOR) --lint-only -Wall -Wno-UNUSEDPARAM --top-module egb_hdr_merge $(HDR_MERGE_RTL)
	$(VERILATOR) --lint-only -Wall -Wno-UNUSEDPARAM --assert --top-module egb_hdr_merge \
	  $(HDR_MERGE_RTL) $(HDR_MERGE_CHECKER)
	$(SLANG) --top egb_hdr_merge $(HDR_MERGE_RTL)
	$(SLANG) --top egb_hdr_merge $(HDR_MERGE_RTL) $(HDR_MERGE_CHECKER)

# an incremental rebuild was seen to fail at the link elsewhere, so the harness builds from an
# empty folder
$(HDR_MERGE_BUILD)/harness/Vegb_hdr_merge: $(HDR_MERGE_RTL) $(HDR_MERGE_CHECKER) \
    $(HDR_MERGE_CONFIG) $(HDR_MERGE_SOURCES) $(HDR_MERGE_MODEL)/egb_hdr_arith.h
	rm -rf $(HDR_MERGE_BUILD)/harness
	mkdir -p $(HDR_MERGE_BUILD)/harness
	$(SIM_VERILATE) --cc --exe --build -j 1 --assert -Wno-fatal -Wno-lint -Wno-style \
	  --top-module egb_hdr_merge --Mdir $(HDR_MERGE_BUILD)/harness -o Vegb_hdr_merge \
	  -CFLAGS "-std=c++17 -O2 -I$(abspath $(HDR_MERGE_MODEL))" \
	  $(HDR_MERGE_CONFIG) $(HDR_MERGE_RTL) $(HDR_MERGE_CHECKER) $(abspath $(HDR_MERGE_SOURCES))

# every run goes ahead so that all failing seeds are listed
test-hdr-merge: $(HDR_MERGE_BUILD)/harness/Vegb_hdr_merge
	@status=0; \
	for run in "+seed=1 +rounds=1000" "+seed=2 +rounds=1000 +gaps=0" "+seed=3 +rounds=400 +gaps=60" \
	    "+seed=4 +rounds=400 +verilator+rand+reset+2 +verilator+seed+4"; do \
	  echo "hdr merge $$run"; \
	  $(HDR_MERGE_BUILD)/harness/Vegb_hdr_merge $$run || status=1; \
	done; \
	exit $$status

TEST_TARGETS += test-hdr-merge
