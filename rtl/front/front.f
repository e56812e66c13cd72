rtl/front/sx_front_k0_pkg.sv
rtl/front/sx_front_pkg.sv
rtl/front/sx_divider.sv
rtl/front/sx_front_multiplier.sv
rtl/front/sx_front_calc_segment.sv
rtl/front/sx_front_calc_split.sv
rtl/front/sx_front_calc_lift.sv
rtl/front/sx_front_calc_offset.sv
rtl/front/sx_front_calc_cover.sv
rtl/front/sx_front_calc.sv
rtl/front/sx_front_regs.sv
rtl/front/sx_front_queue.sv
rtl/front/sx_front_dispatch.sv
rtl/front/sx_front_status.sv
rtl/front/sx_front_deliver.sv
rtl/front/sx_job_front.sv
