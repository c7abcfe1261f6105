rtl/fulcrum_pkg.sv
tb/common/tb_util_pkg.sv
tb/common/tb_watchdog.sv
rtl/fulcrum_ram_1r1w.sv
rtl/fulcrum_fifo.sv
rtl/fulcrum_tck_gen.sv
rtl/fulcrum_tap_driver.sv
rtl/fulcrum_datapath.sv
rtl/fulcrum_bsr_store.sv
rtl/fulcrum_engine.sv
tb/common/tb_tap_device.sv
tb/common/tb_tap_chain.sv
tb/common/tb_board.sv
tb/common/tb_flash_model.sv
tb/unit/engine/tb_ue_follower.sv
tb/unit/engine/tb_ue_landing.sv
tb/unit/engine/tb_engine.sv
