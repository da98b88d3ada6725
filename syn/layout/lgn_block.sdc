# one 80 MHz clock
set clock_period 12.5
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 0.25 [get_clocks clk]

# a path between two units is split at the port, half of the period on
# each side, so that the two budgets add up to one period
set input_delay_max [expr {0.50 * $clock_period}]
set output_delay_max [expr {0.50 * $clock_period}]
set input_delay_min 0.0
set output_delay_min 0.0

set data_inputs {}
foreach port [all_inputs] {
  if {[get_name $port] ni {clk rst_n}} {
    lappend data_inputs $port
  }
}

set_input_delay -max $input_delay_max -clock clk $data_inputs
set_input_delay -min $input_delay_min -clock clk $data_inputs
set_output_delay -max $output_delay_max -clock clk [all_outputs]
set_output_delay -min $output_delay_min -clock clk [all_outputs]

# rst_n of a unit is the synchronized reset, which is released on the clock,
# so its recovery and removal are timed like data
set_input_delay -max $input_delay_max -clock clk [get_ports rst_n]
set_input_delay -min $input_delay_min -clock clk [get_ports rst_n]

# port drive and load
set_driving_cell -lib_cell sg13g2_buf_4 -pin X $data_inputs
set_load 0.02 [all_outputs]
