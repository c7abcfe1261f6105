rtl/fulcrum_pkg.sv
rtl/fulcrum_sync_2ff.sv
rtl/fulcrum_ram_1r1w.sv
rtl/fulcrum_fifo.sv
rtl/fulcrum_tck_gen.sv
rtl/fulcrum_tap_follower.sv
rtl/fulcrum_pin_stage.sv
rtl/fulcrum_safe_landing.sv
rtl/fulcrum_tap_driver.sv
rtl/fulcrum_datapath.sv
rtl/fulcrum_engine.sv
rtl/fulcrum_bsr_store.sv
rtl/fulcrum_apb_regs.sv
rtl/fulcrum_scan.sv
