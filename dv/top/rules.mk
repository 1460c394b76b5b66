TOP_BUILD := $(BUILD)/top
TOP_SCENES := $(TOP_BUILD)/scenes
TOP_SOURCES := dv/top/tb_top.cpp dv/top/model/egb_top_model.cpp \
  dv/top/model/egb_mask_model.cpp dv/top/model/egb_denoise_model.cpp \
  dv/top/model/egb_hdr_model.cpp dv/top/model/egb_hdr_arith.cpp \
  dv/model/egb_engine_model.cpp dv/model/egb_model_common.cpp \
  dv/model/egb_tracker_model.cpp dv/model/egb_double_model.cpp dv/model/egb_hdr_double.cpp
TOP_HEADERS := $(wildcard dv/top/*.h dv/top/model/*.h dv/common/*.h dv/model/*.h)
# the input FIFO's drop pulse, the zone bank load and the merge's output beats, read by the
# harness
TOP_PROBE := dv/top/egb_overflow_probe.sv dv/top/egb_overflow_probe_bind.sv \
  dv/top/egb_zone_swap_probe.sv dv/top/egb_zone_swap_probe_bind.sv \
  dv/top/egb_hdr_out_probe.sv dv/top/egb_hdr_out_probe_bind.sv
TOP_RTL := $(wildcard rtl/*.sv rtl/chk/*.sv rtl/*.f) $(TOP_PROBE)
TOP_CFLAGS := -std=c++17 -O2 -I$(CURDIR)/dv/common -I$(CURDIR)/dv/model \
  -I$(CURDIR)/dv/top -I$(CURDIR)/dv/top/model
# random start state: every flop and memory starts from a seeded draw
TOP_VFLAGS := --cc --exe --build -j 4 --assert --x-assign unique \
  --x-initial unique -Wno-fatal --top-module egb_top -o Vegb_top \
  -f rtl/egb.f -f rtl/egb_chk.f $(TOP_PROBE)
TOP_CASES := $(sort $(wildcard dv/tests/cases/top_*.case))
STRESS_CASES := $(sort $(wildcard dv/tests/cases/stress_*.case))
ACCURACY_CASES := $(sort $(wildcard dv/tests/cases/accuracy_*.case))
TOP_RUN := python3 dv/top/run_cases.py --scenes $(TOP_SCENES) \
  --known dv/top/KNOWN_FAILING

$(TOP_BUILD)/sim/Vegb_top: $(TOP_RTL) $(TOP_SOURCES) $(TOP_HEADERS)
	mkdir -p $(TOP_BUILD)/sim
	$(SIM_VERILATE) $(TOP_VFLAGS) --Mdir $(TOP_BUILD)/sim \
	  -CFLAGS "$(TOP_CFLAGS)" $(abspath $(TOP_SOURCES))

# the stress figures at ten reads in flight
$(TOP_BUILD)/sim10/Vegb_top: $(TOP_RTL) $(TOP_SOURCES) $(TOP_HEADERS) \
    | $(TOP_BUILD)/sim/Vegb_top
	mkdir -p $(TOP_BUILD)/sim10
	$(SIM_VERILATE) $(TOP_VFLAGS) -GFETCH_OUTSTANDING=10 \
	  --Mdir $(TOP_BUILD)/sim10 -CFLAGS "$(TOP_CFLAGS)" $(abspath $(TOP_SOURCES))

# plain Verilator with line and branch coverage, and the top-level cover points.
# The run-once code is compiled without optimization, because one of its files
# takes the compiler more than 40 minutes at -O2 and seconds at -O0.
$(TOP_BUILD)/cov/Vegb_top: $(TOP_RTL) $(TOP_SOURCES) $(TOP_HEADERS)
	mkdir -p $(TOP_BUILD)/cov
	verilator $(TOP_VFLAGS) -f rtl/egb_cover.f --coverage-line --coverage-user \
	  --Mdir $(TOP_BUILD)/cov -CFLAGS "$(filter-out -O2,$(TOP_CFLAGS))" \
	  -MAKEFLAGS OPT_FAST=-O2 -MAKEFLAGS OPT_SLOW=-O0 $(abspath $(TOP_SOURCES))

# scenes, remade when their options here change; numpy missing makes these fail
define TOP_SCENE
$(TOP_SCENES)/$(1).raw: dv/scenes/$(2).py dv/scenes/scene_common.py dv/top/rules.mk
	mkdir -p $(TOP_SCENES)
	python3 dv/scenes/$(2).py --out $$@ $(3)
TOP_SCENE_FILES += $(TOP_SCENES)/$(1).raw
endef
TOP_SCENE_FILES :=
$(eval $(call TOP_SCENE,static_64x32,static,--width 64 --height 32 --frames 8 --seed 1))
$(eval $(call TOP_SCENE,walkers_64x32,walkers,--width 64 --height 32 --frames 16 --seed 2))
$(eval $(call TOP_SCENE,walkers_128x32,walkers,--width 128 --height 32 --frames 16 --seed 3))
$(eval $(call TOP_SCENE,shadows_64x32,shadows,--width 64 --height 32 --frames 16 --seed 4))
$(eval $(call TOP_SCENE,light_up_64x32,lighting,--width 64 --height 32 --frames 10 --seed 5 --step 6:1.3))
$(eval $(call TOP_SCENE,light_down_64x32,lighting,--width 64 --height 32 --frames 10 --seed 6 --step 6:0.7))
$(eval $(call TOP_SCENE,light_steps_64x32,lighting,--width 64 --height 32 --frames 12 --seed 15 \
  --step 3:1.15 --step 4:1.15 --step 5:0.8 --step 6:0.8 --step 7:1.2 --step 8:1.25 --step 9:0.75 \
  --step 10:0.85))
$(eval $(call TOP_SCENE,light_cuts_64x32,lighting,--width 64 --height 32 --frames 18 --seed 16 \
  --step 3:1.2 --step 5:1.15 --step 6:0.8 --step 7:1.25 --step 8:1.2 --step 10:0.8 --step 11:0.85 \
  --step 13:1.2 --step 16:0.8))
$(eval $(call TOP_SCENE,dark_walker_128x32,dark_walker,--width 128 --height 32 --frames 14 --seed 7))
$(eval $(call TOP_SCENE,strip_3840x32,walkers,--width 3840 --height 32 --frames 2 --seed 8))
$(eval $(call TOP_SCENE,accuracy_64x32,static,--width 64 --height 32 --frames 300 --noise 6 --seed 9))
$(eval $(call TOP_SCENE,blobs_64x32,blobs,--width 64 --height 32 --frames 16 --seed 21 --empty-every 5))
$(eval $(call TOP_SCENE,blobs_130x33,blobs,--width 130 --height 33 --frames 12 --seed 22 --empty-every 4))
$(eval $(call TOP_SCENE,blobs_64x96,blobs,--width 64 --height 96 --frames 12 --seed 23))
$(eval $(call TOP_SCENE,blobs_3840x32,blobs,--width 3840 --height 32 --frames 4 --learn 1 --seed 24))
$(eval $(call TOP_SCENE,chroma_step_64x32,chroma_step,--width 64 --height 32 --frames 220 \
  --noise 1 --chroma-noise 1 --cb 512 --cr 490 --step 20:532 --seed 10))
$(eval $(call TOP_SCENE,left_object_64x32,left_object,--width 64 --height 32 --frames 108 \
  --noise 0.5 --chroma-noise 0 --at 20 --box 24 8 39 19 --box-luma 200 --box-cb 480 --box-cr 700 \
  --seed 11))
$(eval $(call TOP_SCENE,chroma_box_64x32,left_object,--width 64 --height 32 --frames 53 \
  --noise 0.5 --chroma-noise 0 --at 20 --box 24 8 39 19 --box-cr 560 --seed 12))
$(eval $(call TOP_SCENE,color_switch_64x32,color_switch,--width 64 --height 32 --frames 20 \
  --noise 0.5 --chroma-noise 0.5 --switch 12 --seed 13))
$(eval $(call TOP_SCENE,color_light_up_64x32,color_lighting,--width 64 --height 32 --frames 10 \
  --noise 0.5 --chroma-noise 0.5 --step 6:1.3 --seed 14))
$(eval $(call TOP_SCENE,strap_64x32,strap,--width 64 --height 32 --frames 100 --at 60 \
  --strap 24 4 --patch 40 8 55 23 --noise 6 --chroma-noise 2 --seed 32))

# two-exposure scenes, the long exposure in NAME.raw and the short one in NAME.short.raw
define HDR_SCENE
$(TOP_SCENES)/$(1).raw $(TOP_SCENES)/$(1).short.raw &: dv/scenes/$(2).py dv/scenes/hdr_common.py \
    dv/scenes/scene_common.py dv/top/rules.mk
	mkdir -p $(TOP_SCENES)
	python3 dv/scenes/$(2).py --out $(TOP_SCENES)/$(1).raw $(3)
TOP_SCENE_FILES += $(TOP_SCENES)/$(1).raw $(TOP_SCENES)/$(1).short.raw
endef
$(eval $(call HDR_SCENE,hdr_window_64x32,hdr_window,--width 64 --height 32 --frames 12 \
  --noise 3 --chroma-noise 1 --seed 41))
$(eval $(call HDR_SCENE,hdr_window_3840x32,hdr_window,--width 3840 --height 32 --frames 3 \
  --noise 3 --chroma-noise 1 --seed 42))
$(eval $(call HDR_SCENE,hdr_light_up_64x32,hdr_lighting,--width 64 --height 32 --frames 10 \
  --noise 4 --chroma-noise 2 --step 6:1.3 --seed 43))
$(eval $(call HDR_SCENE,hdr_ramp_1024x32,hdr_ramp,--width 1024 --height 32 --frames 4 --seed 44))

# noise figure at the top: static scene with 6 LSB of luma and chroma noise and its noise-free
# planes
$(TOP_SCENES)/noise_64x32.raw: dv/scenes/static.py dv/scenes/scene_common.py dv/top/rules.mk
	mkdir -p $(TOP_SCENES)
	python3 dv/scenes/static.py --out $@ --means $(TOP_SCENES)/noise_64x32.npz --width 64 \
	  --height 32 --frames 140 --noise 6 --chroma-noise 6 --seed 31
NOISE_SCENE_FILES := $(TOP_SCENES)/noise_64x32.raw

.PHONY: test-top test-stress accuracy top-scenes top-coverage top-seeds
top-scenes: $(TOP_SCENE_FILES)

# the masks of every case are kept for the SciPy comparison
test-top: $(TOP_BUILD)/sim/Vegb_top $(TOP_SCENE_FILES)
	$(TOP_RUN) --mask-dump --harness $(TOP_BUILD)/sim/Vegb_top --logs $(TOP_BUILD)/logs \
	  $(TOP_CASES)

# both builds run even when the first fails, so every figure is printed; the 3840-wide overflow
# case with its tail simulates for about ten minutes, so these cases get twice that
test-stress: $(TOP_BUILD)/sim/Vegb_top $(TOP_BUILD)/sim10/Vegb_top $(TOP_SCENE_FILES)
	status=0; \
	$(TOP_RUN) --timeout 1200 --harness $(TOP_BUILD)/sim/Vegb_top --logs $(TOP_BUILD)/logs \
	  $(filter-out %_fo10.case,$(STRESS_CASES)) || status=1; \
	$(TOP_RUN) --timeout 1200 --harness $(TOP_BUILD)/sim10/Vegb_top --logs $(TOP_BUILD)/logs \
	  $(filter %_fo10.case,$(STRESS_CASES)) || status=1; \
	exit $$status

accuracy: $(TOP_BUILD)/sim/Vegb_top $(TOP_SCENE_FILES)
	$(TOP_RUN) --harness $(TOP_BUILD)/sim/Vegb_top --logs $(TOP_BUILD)/logs \
	  $(ACCURACY_CASES)

# stale data of an earlier run must not count
top-coverage: $(TOP_BUILD)/cov/Vegb_top $(TOP_SCENE_FILES)
	rm -f $(TOP_BUILD)/cov/logs/*.dat $(TOP_BUILD)/cov/top.dat $(TOP_BUILD)/cov/top.info
	$(TOP_RUN) --coverage --harness $(TOP_BUILD)/cov/Vegb_top \
	  --logs $(TOP_BUILD)/cov/logs $(TOP_CASES)
	verilator_coverage --write $(TOP_BUILD)/cov/top.dat $(TOP_BUILD)/cov/logs/*.dat
	verilator_coverage --write-info $(TOP_BUILD)/cov/top.info $(TOP_BUILD)/cov/top.dat

# line, branch and cover point figures against the required ones
.PHONY: coverage
coverage: top-coverage
	python3 dv/top/coverage_check.py --info $(TOP_BUILD)/cov/top.info \
	  --points $(TOP_BUILD)/cov/top.dat --cover-source rtl/chk/egb_top_cover.sv \
	  --exclude dv/top/coverage_exclusions.txt --logs $(TOP_BUILD)/cov/logs \
	  --known dv/top/KNOWN_FAILING $(TOP_CASES)

# the least vertical blanking that keeps the input level, for every entry of
# the chain's blanking table, outside CI
BLANK_CASES := $(sort $(wildcard dv/tests/cases/*_blank_chain_*.case))
.PHONY: blank-sweep
blank-sweep: $(TOP_BUILD)/sim/Vegb_top $(TOP_SCENE_FILES)
	python3 dv/top/blank_sweep.py --harness $(TOP_BUILD)/sim/Vegb_top \
	  --scenes $(TOP_SCENES) --logs $(TOP_BUILD)/blank_sweep $(BLANK_CASES)

# every top-level case over many random start seeds, outside CI
TOP_SEEDS ?= 1-24
TOP_SEED_JOBS ?= 4
top-seeds: $(TOP_BUILD)/sim/Vegb_top $(TOP_SCENE_FILES)
	python3 dv/top/seed_sweep.py --harness $(TOP_BUILD)/sim/Vegb_top \
	  --scenes $(TOP_SCENES) --known dv/top/KNOWN_FAILING \
	  --logs $(TOP_BUILD)/seeds --seeds $(TOP_SEEDS) --jobs $(TOP_SEED_JOBS) \
	  $(TOP_CASES)

TEST_TARGETS += test-top

# a known failing case with a fault planted must be reported as failing: one expected output
# beat changed, and a cycle watchdog far below the run's length. Each run ends at its first
# failed check to keep it short.
.PHONY: test-known-plant
test-known-plant: $(TOP_BUILD)/sim/Vegb_top $(TOP_SCENE_FILES)
	python3 dv/top/known_plant.py --harness $(TOP_BUILD)/sim/Vegb_top --scenes $(TOP_SCENES) \
	  --known dv/top/KNOWN_FAILING --logs $(TOP_BUILD)/plant_logs \
	  dv/tests/cases/top_blank_min_64x32.case

TEST_TARGETS += test-known-plant

# output noise on converged background at strength 15, at the top and on the models
NOISE_TOP_CASES := $(sort $(wildcard dv/tests/cases/noise_top_*.case))

.PHONY: noise-top
noise-top: $(TOP_BUILD)/sim/Vegb_top $(NOISE_SCENE_FILES) $(NOISE_MODEL)
	@test -n "$(NOISE_TOP_CASES)" || { echo "no noise case"; exit 1; }
	status=0; \
	$(TOP_RUN) --harness $(TOP_BUILD)/sim/Vegb_top --logs $(TOP_BUILD)/noise_logs \
	  $(NOISE_TOP_CASES) || status=1; \
	echo "models:"; \
	$(NOISE_MODEL) --check --noise || status=1; \
	exit $$status

TEST_TARGETS += noise-top

# the morphology against SciPy: the C++ model on random masks, and the masks
# that the block wrote in the mask cases
MASK_CASES := $(sort $(wildcard dv/tests/cases/top_mask_*.case))

$(TOP_BUILD)/mask_model_dump: dv/top/mask_model_dump.cpp dv/top/model/egb_mask_model.cpp \
    $(TOP_HEADERS)
	mkdir -p $(TOP_BUILD)
	$(CXX) $(TOP_CFLAGS) -o $@ dv/top/mask_model_dump.cpp dv/top/model/egb_mask_model.cpp

$(TOP_BUILD)/mask_check_test: dv/top/mask_check_test.cpp dv/top/model/egb_mask_model.cpp \
    $(TOP_HEADERS)
	mkdir -p $(TOP_BUILD)
	$(CXX) $(TOP_CFLAGS) -o $@ dv/top/mask_check_test.cpp dv/top/model/egb_mask_model.cpp

# the shadow classes against the classifier's NumPy reference
$(TOP_BUILD)/mask_shadow_cross: dv/top/mask_shadow_cross.cpp dv/top/model/egb_mask_model.cpp \
    $(TOP_HEADERS)
	mkdir -p $(TOP_BUILD)
	$(CXX) $(TOP_CFLAGS) -o $@ dv/top/mask_shadow_cross.cpp dv/top/model/egb_mask_model.cpp

$(TOP_BUILD)/shadow_cross.txt: dv/shadow/shadow_ref.py
	mkdir -p $(TOP_BUILD)
	python3 dv/shadow/shadow_ref.py --out $@ --seed 11 --widths 64,130 --heights 32,33 \
	  --repeat 2 --cuts 4

$(TOP_BUILD)/shadow_edges.txt: dv/shadow/shadow_ref.py
	mkdir -p $(TOP_BUILD)
	python3 dv/shadow/shadow_ref.py --out $@ --seed 12 --edges

# the output stream checker on made-up frames, cut frames included
$(TOP_BUILD)/video_check_test: dv/top/video_check_test.cpp $(TOP_HEADERS)
	mkdir -p $(TOP_BUILD)
	$(CXX) $(TOP_CFLAGS) -o $@ dv/top/video_check_test.cpp

.PHONY: test-video-check
test-video-check: $(TOP_BUILD)/video_check_test
	$(TOP_BUILD)/video_check_test

TEST_TARGETS += test-video-check

.PHONY: test-mask-model test-mask-scipy
test-mask-model: $(TOP_BUILD)/mask_model_dump $(TOP_BUILD)/mask_check_test \
    $(TOP_BUILD)/mask_shadow_cross $(TOP_BUILD)/shadow_cross.txt $(TOP_BUILD)/shadow_edges.txt
	$(TOP_BUILD)/mask_model_dump $(TOP_BUILD)/mask_model.dump
	python3 dv/top/mask_scipy.py $(TOP_BUILD)/mask_model.dump
	$(TOP_BUILD)/mask_check_test
	$(TOP_BUILD)/mask_shadow_cross $(TOP_BUILD)/shadow_cross.txt
	$(TOP_BUILD)/mask_shadow_cross $(TOP_BUILD)/shadow_edges.txt

# the mask cases as test-top ran them
test-mask-scipy: test-top
	@test -n "$(MASK_CASES)" || { echo "no mask case"; exit 1; }
	python3 dv/top/mask_scipy.py --known dv/top/KNOWN_FAILING \
	  $(patsubst dv/tests/cases/%.case,$(TOP_BUILD)/logs/%.mask,$(MASK_CASES))

TEST_TARGETS += test-mask-model test-mask-scipy
