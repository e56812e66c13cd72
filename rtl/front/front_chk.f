rtl/front/sx_divider_chk.sv
rtl/front/sx_front_multiplier_chk.sv
rtl/front/sx_front_stage_chk.sv
rtl/front/sx_front_regs_chk.sv
rtl/front/sx_front_queue_chk.sv
rtl/front/sx_front_dispatch_chk.sv
rtl/front/sx_front_deliver_chk.sv
rtl/front/sx_front_status_chk.sv
