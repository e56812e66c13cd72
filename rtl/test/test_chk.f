rtl/test/sx_test_epochs_chk.sv
rtl/test/sx_test_sweep_chk.sv
