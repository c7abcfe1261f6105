--timescale 1ns/1ps
rtl/fulcrum_pkg.sv
tb/common/tb_util_pkg.sv
tb/common/tb_watchdog.sv
rtl/fulcrum_tap_driver.sv
tb/unit/tap_driver/tb_tap_driver.sv
