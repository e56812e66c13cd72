rtl/test/sx_test_epochs.sv
rtl/test/sx_test_bank.sv
rtl/test/sx_test_sweep.sv
rtl/test/sx_test_repair.sv
rtl/test/sx_online_test.sv
