rtl/egb_pkg.sv
rtl/egb_ram_1p.sv
rtl/egb_fifo.sv
-f rtl/dma.f
