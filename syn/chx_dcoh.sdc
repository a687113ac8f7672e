# Chamonix-DCOH timing constraints

# Times are in ps and loads in fF, the units of the ASAP7 cell libraries
set clock_period 2500
set clock_port clk_i
set reset_port rst_ni

# Port budget as shares of the cycle
set outside_share 0.30
set input_delay_min 50
set output_delay_min -20

# Clock tree delay to the registers beside a unit's ports. The unit trees were
# seen to take about 100 ps at BC and 180 to 330 ps at WC. One value must serve
# both corners, so it lies between them: higher makes output hold at BC
# unreachable, lower does the same for input hold at WC.
set port_clock_latency 150

# Raise it where a unit's own tree is deeper. The accelerator port's tree takes
# 210 to 460 ps at WC, and its input hold cannot be repaired at 150 ps.
set unit_port_clock_latency {chx_axi_port 200}

# Time the tracker's maximum port delays from a value inside its tree at WC and
# the minimum ones from a value inside its tree at BC (syn/README.rst), because
# 150 ps lies below its tree at both corners. Two virtual clocks are needed,
# because one clock's early latency serves both input hold and output setup.
set unit_port_clock_range {chx_tracker {430 250}}

# Clock
create_clock -name core_clock -period $clock_period [get_ports $clock_port]
set_clock_uncertainty -setup 50 [get_clocks core_clock]
set_clock_uncertainty -hold 20 [get_clocks core_clock]

# The layout flow is the only one that sets PLATFORM. There the clock tree is
# built, so the registers on the far side of each port are given the same tree
# delay on a virtual clock. Without it every port path would see an ideal clock
# against a propagated one, and hold repair would pad the 512-bit buses by the
# whole insertion delay.
set layout [info exists ::env(PLATFORM)]
set port_clock core_clock
set port_min_clock core_clock
if {$layout && [dict exists $unit_port_clock_range $::env(DESIGN_NAME)]} {
  lassign [dict get $unit_port_clock_range $::env(DESIGN_NAME)] latency_max latency_min
  create_clock -name port_clock -period $clock_period
  set_clock_latency -source $latency_max [get_clocks port_clock]
  create_clock -name port_min_clock -period $clock_period
  set_clock_latency -source $latency_min [get_clocks port_min_clock]
  set_clock_uncertainty -setup 50 [get_clocks {port_clock port_min_clock}]
  set_clock_uncertainty -hold 20 [get_clocks {port_clock port_min_clock}]
  set port_clock port_clock
  set port_min_clock port_min_clock
} elseif {$layout} {
  if {[dict exists $unit_port_clock_latency $::env(DESIGN_NAME)]} {
    set port_clock_latency [dict get $unit_port_clock_latency $::env(DESIGN_NAME)]
  }
  create_clock -name port_clock -period $clock_period
  set_clock_latency -source $port_clock_latency [get_clocks port_clock]
  set_clock_uncertainty -setup 50 [get_clocks port_clock]
  set_clock_uncertainty -hold 20 [get_clocks port_clock]
  set port_clock port_clock
  set port_min_clock port_clock
}

# Data ports, excluding the clock and the reset
set data_inputs [lsearch -inline -all -not -exact [all_inputs -no_clocks] [get_ports $reset_port]]
set data_outputs [all_outputs]

# Input and output delays
# The logic outside each port takes at most 30% of the cycle, leaving 70% to the block.
# The minimum delays assume a register right at the port on the far side, with a
# clock-to-output time of 50 ps before an input and a hold time of 20 ps after an output.
set port_delay_max [expr {$outside_share * $clock_period}]
set_input_delay -max $port_delay_max -clock $port_clock $data_inputs
set_input_delay -min $input_delay_min -clock $port_min_clock -add_delay $data_inputs
set_output_delay -max $port_delay_max -clock $port_clock $data_outputs
set_output_delay -min $output_delay_min -clock $port_min_clock -add_delay $data_outputs

# Drive and load at the ports
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 $data_outputs

# Reset
# Before placement the reset nets are unbuffered, so synthesis leaves the reset
# input and the asynchronous clear pins untimed and its slack covers data pins
# alone. The layout flow builds the reset tree, so there the reset input gets
# the port delays and recovery and removal are timed.
if {$layout} {
  set_input_delay -max $port_delay_max -clock $port_clock [get_ports $reset_port]
  set_input_delay -min $input_delay_min -clock $port_min_clock -add_delay [get_ports $reset_port]
  set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [get_ports $reset_port]
} else {
  set_false_path -from [get_ports $reset_port]
  set_false_path -to [all_registers -async_pins]
}
