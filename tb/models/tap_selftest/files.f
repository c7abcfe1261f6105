--timescale 1ns/1ps
rtl/fulcrum_pkg.sv
tb/common/tb_util_pkg.sv
tb/common/tb_watchdog.sv
tb/common/tb_tap_device.sv
tb/common/tb_tap_chain.sv
tb/common/tb_board.sv
tb/common/tb_flash_model.sv
tb/models/tap_selftest/tb_tap_selftest.sv
