rtl/store/sx_llr_store_chk.sv
