HDR_SEEDS := 1 2 3
HDR_PROFILES := normal early modes errors abnormal reset

# the package constants are shared with the other units, so unused ones are not reported
.PHONY: lint-hdr test-hdr
lint-hdr:
	$(VERILATOR) --lint-only -Wall -Wno-UNUSEDPARAM --top-module egb_hdr rtl/egb_pkg.sv rtl/egb_ram_1p.sv -f rtl/hdr.f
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
