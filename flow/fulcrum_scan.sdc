# Timing constraints of fulcrum_scan: PCLK 400 MHz, ASAP7 (times in picoseconds).

current_design fulcrum_scan

# The flow reads the period for abc from the line `set clk_period <ps>`: keep that form.
set clk_period 2500
create_clock -name pclk -period $clk_period [get_ports pclk_i]

# APB4 requests come from the bridge's flops in the PCLK domain: 750 ps (30 %) covers its
# clock-to-out and the interconnect's select decode and wires.
# The minimum, 30 ps, is the bridge flop's fastest clock-to-out (ASAP7 DFFHQNx1 at BC, about
# 34 ps, with no wire): it times input hold against the capturing flops' clock-tree insertion
# delay, so hold repair sees these paths.
set apb_in_delay 750
set port_in_min 30
set_input_delay -max $apb_in_delay -clock pclk [get_ports {apb_req_i[*]}]
set_input_delay -min $port_in_min -clock pclk [get_ports {apb_req_i[*]}]
# A small buffer stands for the bridge's output drive (the same cell abc assumes).
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R [get_ports {apb_req_i[*] tdo_i}]

# APB4 responses (PREADY, PRDATA, PSLVERR) return through the interconnect's read mux to the
# bridge's capture flops in the same cycle: 750 ps (30 %) for the mux, wires and setup. PREADY
# and PSLVERR follow PSEL/PENABLE in the same cycle, so a through path keeps 1000 ps.
# The minimum, -10 ps, is minus the capturing flop's hold requirement (ASAP7 DFFHQNx1 at BC, at
# most about 6 ps over its table, rounded up): an output must still hold that long after the edge.
set apb_out_delay 750
set port_out_min -10
set_output_delay -max $apb_out_delay -clock pclk [get_ports {apb_rsp_o[*]}]
set_output_delay -min $port_out_min -clock pclk [get_ports {apb_rsp_o[*]}]

# irq_o is a level to an interrupt controller in the PCLK domain; same budgets as the APB
# outputs.
set_output_delay -max $apb_out_delay -clock pclk [get_ports irq_o]
set_output_delay -min $port_out_min -clock pclk [get_ports irq_o]

# TCK, TMS, TDI, the output enable and WE# leave from the pin stage's flops to the pads and the
# board. Board and target timing is set in PCLK cycles by TCK_DIV (TCK_DIV_MIN 8 leaves 10 ns
# for pads, board and target), so the constraint covers only the on-chip route: half a cycle,
# 1250 ps, is kept for the pad's output buffer. The minimum is the APB outputs' -10 ps: the pad
# register or the board's first flop needs its hold time after the edge like any capturing flop.
set pad_out_delay 1250
set pad_ports [get_ports {tck_o tms_o tdi_o jtag_oe_o flash_we_n_o}]
set_output_delay -max $pad_out_delay -clock pclk $pad_ports
set_output_delay -min $port_out_min -clock pclk $pad_ports

# TDO is asynchronous to PCLK and enters only the first flop of fulcrum_sync_2ff; its sampling
# window is set in PCLK cycles by TCK_DIV. The on-chip route from the port to that flop comes out
# of the board's share of the TDO round trip, so it is bounded like the outputs' routes: at most
# 1250 ps from the port to the flop's D pin, setup included, clock latency ignored (the bound is
# on the wire and its buffers, not on a PCLK edge). Hold on this route is false: the input has no
# PCLK phase, and the synchronizer takes a sample that misses its window one cycle later.
set tdo_route_max 1250
set_input_delay 0 -clock pclk [get_ports tdo_i]
set_max_delay $tdo_route_max -ignore_clock_latency -from [get_ports tdo_i]
set_false_path -hold -from [get_ports tdo_i]

# PRESETn: asynchronous assertion, deassertion synchronous to PCLK from the integrator's reset
# synchronizer. The deassertion edge is therefore timed as a PCLK input (recovery and removal at
# every flop) with the APB input budget for the synchronizer's clock-to-out and its wire.
# No driving cell: the integrator's reset tree drives the port, and the layout flow buffers the
# net inside the block. Before placement the net is one unbuffered wire to every flop, so `make
# synth` times data pins only; `make pnr` checks recovery and removal after buffering.
# The minimum is the reset synchronizer flop's fastest clock-to-out, as for the APB inputs.
set_input_delay -max $apb_in_delay -clock pclk [get_ports presetn_i]
set_input_delay -min $port_in_min -clock pclk [get_ports presetn_i]
