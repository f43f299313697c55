# 600 MHz controller clock; ASAP7 libraries count in picoseconds
set clock_period 1667
create_clock -name clk -period $clock_period [get_ports clk]

# jitter and extraction margin
set_clock_uncertainty 30 [all_clocks]

# every port meets a register on this clock tree, in a neighbouring unit or across the interface, so
# port delays count from the clock's arrival at one register of the block. That arrival carries the
# tree's insertion delay at each corner; a virtual clock has one latency for all corners, which left
# inputs at the slow corner and outputs at the fast one some 150 ps short of hold.
set reference_clock_pin [lindex [all_registers -clock_pins] 0]

# ASAP7 register: the earliest clock to output is 32 ps (DFFHQNx1, the kit's fastest, at the fast
# corner and its smallest load), and hold is 12 ps at the slow corner
set register_clock_to_q_min 32
set register_hold 12

# inputs
# max: the driving register and its side's share of the path, 30% of the period
# min: a driving register straight at the port
set_input_delay -max [expr {0.30 * $clock_period}] -clock clk -reference_pin $reference_clock_pin \
  [all_inputs -no_clocks]
set_input_delay -min $register_clock_to_q_min -clock clk -reference_pin $reference_clock_pin \
  [all_inputs -no_clocks]

# queue entry fields at the scheduler come straight from queue registers, capture pressure from
# an ingress register, and the write queue's lookup address from the read queue's staging register:
# max is their clock to output and the wire between the units, 10% of the period
set queue_register_inputs [get_ports -quiet {wq_addr* wq_older* wq_row_hit* wq_urgent* wq_capture_old*
  wq_age* wq_count* rq_addr* rq_older* rq_row_hit* rq_urgent* rq_due* rq_age* rq_count* rq_blocked*
  capture_pressure lookup_addr*}]
if {[llength $queue_register_inputs] > 0} {
  set_input_delay -max [expr {0.10 * $clock_period}] -clock clk -reference_pin $reference_clock_pin \
    $queue_register_inputs
}

# the scheduler's pending flags, hold and the init events are a gate or two behind queue and init
# sequencer registers (the events through a four-entry read mux): max adds those gates, 15% of the
# period
set shallow_register_inputs [get_ports -quiet {wq_pending* rq_pending* hold init_evt_valid init_evt*}]
if {[llength $shallow_register_inputs] > 0} {
  set_input_delay -max [expr {0.15 * $clock_period}] -clock clk -reference_pin $reference_clock_pin \
    $shallow_register_inputs
}

# input drive
# Every input but clock and reset is driven as from a register of the next unit: a small buffer
# (BUFx2) behind a DFFHQNx1 output, whose edge is about 30 ps at the slow corner with that load.
set driven_inputs {}
foreach port [all_inputs -no_clocks] {
  if {[get_name $port] ne "rst_n"} { lappend driven_inputs $port }
}
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y -input_transition_rise 30 -input_transition_fall 30 \
  $driven_inputs

# outputs
# max: the loading side's share of the path and its register's setup, 30% of the period
# min: a loading register straight at the port, which holds its input for its hold time
set_output_delay -max [expr {0.30 * $clock_period}] -clock clk -reference_pin $reference_clock_pin \
  [all_outputs]
set_output_delay -min [expr {-$register_hold}] -clock clk -reference_pin $reference_clock_pin \
  [all_outputs]

# output load
# Each output drives the pins of four typical cells at the next unit (0.6 fF each) and 20 um of
# signal wire (0.17 fF/um), 5.8 fF in all.
set_load 5.8 [all_outputs]

# a unit's rst_n comes from the last stage of the reset synchronizer and is timed like any port. At the
# top, rst_n is asynchronous and enters only the synchronizer, whose two stages take up its release.
set_false_path -from [get_ports rst_n] -to [get_cells -quiet u_reset_sync*]
