DMA_BUILD := $(BUILD)/dma
DMA_CREDITS ?= 124
DMA_DEPENDS := $(wildcard rtl/*.sv rtl/*.f rtl/chk/*.sv) dv/dma/files.f dv/dma/tb_dma_top.sv \
  dv/dma/dma_main.cpp dv/common/axi_mem.h
DMA_FLAGS := --cc --exe --build -j 4 --top-module tb_dma_top -Wno-fatal -Wno-lint -Wno-style --assert \
  -CFLAGS "-std=c++17 -O2 -I$(CURDIR)/dv/common" -f dv/dma/files.f $(wildcard rtl/chk/egb_fetch_chk.sv) \
  $(wildcard rtl/chk/egb_writeback_chk.sv) dv/dma/tb_dma_top.sv $(CURDIR)/dv/dma/dma_main.cpp

.PHONY: test-dma

$(DMA_BUILD)/out8/dma: $(DMA_DEPENDS)
	mkdir -p $(DMA_BUILD)
	$(SIM_VERILATE) $(DMA_FLAGS) -GFETCH_OUTSTANDING=8 --Mdir $(DMA_BUILD)/out8 -o dma

$(DMA_BUILD)/out10/dma: $(DMA_DEPENDS)
	mkdir -p $(DMA_BUILD)
	$(SIM_VERILATE) $(DMA_FLAGS) -GFETCH_OUTSTANDING=10 --Mdir $(DMA_BUILD)/out10 -o dma

test-dma: $(DMA_BUILD)/out8/dma $(DMA_BUILD)/out10/dma
	status=0; \
	echo "FETCH_OUTSTANDING 8"; $(DMA_BUILD)/out8/dma --set all --credits $(DMA_CREDITS) --seed $(SEED) || status=1; \
	echo "FETCH_OUTSTANDING 10"; $(DMA_BUILD)/out10/dma --set rate --credits $(DMA_CREDITS) --seed $(SEED) || status=1; \
	exit $$status

TEST_TARGETS += test-dma
