rtl/harq/sx_harq_ctx_chk.sv
rtl/harq/sx_harq_plan_chk.sv
rtl/harq/sx_sb_dma_chk.sv
rtl/harq/sx_harq_pass_chk.sv
rtl/harq/sx_harq_stage_chk.sv
