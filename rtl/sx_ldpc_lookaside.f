-f rtl/common/common.f
-f rtl/gen/gen.f
-f rtl/front/front.f
-f rtl/intake/intake.f
-f rtl/raterec/raterec.f
-f rtl/harq/harq.f
-f rtl/store/store.f
-f rtl/seq/seq.f
-f rtl/shift/shift.f
-f rtl/np/np.f
-f rtl/out/out.f
-f rtl/test/test.f
rtl/front/sx_front_ring_regs.sv
rtl/front/sx_front_ring.sv
rtl/intake/sx_intake_dma.sv
rtl/out/sx_out_dma.sv
rtl/top/sx_host_arbiter.sv
rtl/top/sx_sb_write_count.sv
rtl/top/sx_ldpc_core.sv
rtl/top/sx_ldpc_lookaside.sv
