rtl/harq/sx_harq_pkg.sv
rtl/harq/sx_harq_ctx.sv
rtl/harq/sx_harq_plan.sv
rtl/harq/sx_sb_dma.sv
rtl/harq/sx_harq_pass.sv
rtl/harq/sx_harq_stage.sv
rtl/harq/sx_harq_intake.sv
rtl/harq/sx_harq_combiner.sv
