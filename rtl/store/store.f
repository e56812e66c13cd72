rtl/store/sx_store_scatter.sv
rtl/store/sx_store_bank.sv
rtl/store/sx_llr_store.sv
