HDR_STORE_SOURCES := rtl/egb_pkg.sv rtl/egb_hdr_pkg.sv rtl/egb_ram_1p.sv rtl/egb_hdr_store.sv
HDR_STORE_CHECKER := rtl/chk/egb_hdr_store_chk.sv dv/hdr_store/tb_hdr_store_binds.sv

# the package constants are shared with the other units, so unused ones are not reported
.PHONY: lint-hdr-store
lint-hdr-store:
	$(VERILATOR) --lint-only -Wall -Wno-UNUSEDPARAM --top-module egb_hdr_store $(HDR_STORE_SOURCES)
	$(VERILATOR) --lint-only -Wall -Wno-UNUSEDPARAM --assert --top-module egb_hdr_store \
	  $(HDR_STORE_SOURCES) $(HDR_STORE_CHECKER)
	$(SLANG) --top egb_hdr_store $(HDR_STORE_SOURCES)
	$(SLANG) --top egb_hdr_store $(HDR_STORE_SOURCES) $(HDR_STORE_CHECKER)

# runs as width:lines:seed:mode, mode 1 being full lines looked up in order at the default size
HDR_STORE_RUNS := 64:4:1:0 64:4:2:0 64:4:3:0 96:4:4:0 96:4:5:0 96:8:6:0 64:2:7:0 3840:16:8:1
HDR_STORE_CLOCKS_0 := 10000
HDR_STORE_CLOCKS_1 := 40000

# every run goes ahead so that all failures are listed
.PHONY: test-hdr-store
test-hdr-store:
	@status=0; \
	for run in $(HDR_STORE_RUNS); do \
	  set -- $$(echo $$run | tr : ' '); \
	  if [ $$4 = 1 ]; then clocks=$(HDR_STORE_CLOCKS_1); else clocks=$(HDR_STORE_CLOCKS_0); fi; \
	  echo "hdr store width $$1 lines $$2 seed $$3 mode $$4"; \
	  $(SIM_RUN) -f dv/hdr_store/files.f dv/hdr_store/tb_hdr_store.sv --top tb_hdr_store \
	    -GMAX_WIDTH=$$1 -GHDR_LINES=$$2 --seed $$3 +seed=$$3 +mode=$$4 +clocks=$$clocks || status=1; \
	done; \
	exit $$status

TEST_TARGETS += test-hdr-store
