rtl/egb_regs.sv
