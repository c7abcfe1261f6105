--timescale 1ns/1ps
rtl/fulcrum_pkg.sv
tb/common/tb_util_pkg.sv
tb/common/tb_watchdog.sv
tb/common/tb_flash_model.sv
tb/models/flash_selftest/tb_flash_selftest.sv
