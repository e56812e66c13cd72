rtl/front/sx_front_ring_regs_chk.sv
rtl/front/sx_front_ring_chk.sv
rtl/intake/sx_intake_dma_chk.sv
rtl/out/sx_out_dma_chk.sv
rtl/top/sx_host_arbiter_chk.sv
