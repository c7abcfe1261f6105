--timescale 1ns/1ps
rtl/fulcrum_pkg.sv
tb/common/tb_util_pkg.sv
tb/common/tb_watchdog.sv
tb/common/tb_apb_bfm.sv
tb/models/apb_selftest/tb_apb_selftest.sv
