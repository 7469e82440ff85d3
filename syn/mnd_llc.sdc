# ============================================================================
# mnd_llc.sdc : clock and port timing, ASAP7 (ps, fF)
# ============================================================================

# ============================================================================
# Clock
# ============================================================================

set clock_period 2604.0

create_clock -name clk -period $clock_period [get_ports clk]

# ============================================================================
# Port clock
# ============================================================================

# Each port faces a register of a neighbouring unit on the chip's balanced
# clock tree, which is clocked as late as this unit's own registers at every
# corner. In the layout the port delays are therefore referred to the clock
# pin of one of the unit's flip-flops, whose tree latency follows the corner,
# rather than to the clock port, where every input looked early by the whole
# insertion delay and was padded for hold. A flip-flop is taken rather than a
# macro, whose clock pin ends a branch of its own. Synthesis counts the delays
# of a virtual clock from the edge at the registers, which is the same edge
# before a tree exists, so mnd_llc_synth.sdc asks for that clock instead.
if {[info exists port_virtual_clock] && $port_virtual_clock} {
  create_clock -name clk_port -period $clock_period
  set port_clock [list -clock clk_port]
} else {
  set clock_pins [all_registers -edge_triggered -clock_pins]
  set flop_clock_pins [get_pins -quiet $clock_pins -filter "lib_pin_name == CLK"]
  if {[llength $flop_clock_pins]} {
    set clock_pins $flop_clock_pins
  }
  set port_clock [list -clock clk -reference_pin [lindex $clock_pins 0]]
}

# ============================================================================
# Port delays
# ============================================================================

# A signal between two units leaves the sender by three tenths of the cycle,
# from a register or through a short stage of logic after it. The receiver
# takes it at seven twentieths, which leaves a twentieth (130 ps) for the
# wire and the clock skew between the units, and its input logic has the
# rest. For hold the sender keeps its outputs 70 ps past its clock and the
# receiver counts on 50 ps, so the chip's clock tree must match the units'
# trees within 20 ps at the fast corner. rst_n is a synchronous reset and is
# timed with the data inputs.
set data_inputs [all_inputs -no_clocks]

set unit_output_time 0.30
set unit_input_time  0.35
set input_delay_min  50.0
set output_delay_min -70.0

set_input_delay  -max [expr {$unit_input_time * $clock_period}] {*}$port_clock $data_inputs
set_input_delay  -min $input_delay_min {*}$port_clock $data_inputs
set_output_delay -max [expr {(1.0 - $unit_output_time) * $clock_period}] {*}$port_clock [all_outputs]
set_output_delay -min $output_delay_min {*}$port_clock [all_outputs]

# The ports below are timed otherwise, each given as the share of the cycle
# at which the signal arrives at an input or must leave an output, and each
# boundary is listed at both ends with the same twentieth between them. The
# block's own pins face the SoC, which delivers at a fifth of the cycle and
# takes the block's outputs up to four fifths. The top's port gates and the
# wire to the pins take a twentieth between them and the units. Three
# boundaries of the hit path keep logic beside the register, because a
# register there would add a cycle to every hit. The router's registers
# deliver the request (not its write data) early into the slice's empty-queue
# bypass, and the read data and write acknowledgements into the port
# adapter's reorder bypass, and the slice's read data and write acknowledgements leave
# through the response queue's bypass of the data array's output register.
# Two signals pass through a unit between two registers of another: the old
# generation flag, from the register file's generation through the port
# adapter's compare with every open transaction, and the maintenance start,
# from the engine's busy through the register file's start decode.
set port_times {
  mnd_llc           input  0.20 {rst_n s_* m_* paddr* psel penable pwrite pwdata* pstrb* pprot*}
  mnd_llc           output 0.80 {s_* m_* prdata* pready pslverr irq}
  mnd_port_adapter  input  0.25 {s_*}
  mnd_port_adapter  output 0.75 {s_*}
  mnd_mem_port      input  0.25 {m_*}
  mnd_mem_port      output 0.75 {m_*}
  mnd_regfile       input  0.25 {paddr* psel penable pwrite pwdata* pstrb* pprot*}
  mnd_regfile       output 0.75 {prdata* pready pslverr irq}
  mnd_slice_router  output 0.20 {slice_req*.valid slice_req*.req* port_rdata* port_wack*}
  mnd_slice         input  0.25 {slice_req.valid slice_req.req*}
  mnd_port_adapter  input  0.25 {rdata* wack*}
  mnd_slice         output 0.40 {port_rdata* port_wack*}
  mnd_slice_router  input  0.45 {slice_rdata* slice_wack*}
  mnd_port_adapter  output 0.60 {old_gen_busy}
  mnd_regfile       input  0.65 {old_gen_busy*}
  mnd_regfile       output 0.60 {maint_start maint_cmd* remap_clean_start}
  mnd_maint_engine  input  0.65 {maint_start maint_cmd* remap_clean_start}
}

set design_name mnd_llc
if {[info exists ::env(DESIGN_NAME)]} {
  set design_name $::env(DESIGN_NAME)
}
foreach {design direction time names} $port_times {
  if {$design ne $design_name} {
    continue
  }
  foreach name $names {
    set ports [get_ports -quiet $name -filter "direction == $direction"]
    if {[llength $ports] == 0} {
      error "mnd_llc.sdc: no $direction of $design matches $name"
    }
    if {$direction eq "input"} {
      set_input_delay -max [expr {$time * $clock_period}] {*}$port_clock $ports
    } else {
      set_output_delay -max [expr {(1.0 - $time) * $clock_period}] {*}$port_clock $ports
    }
  }
}

# ============================================================================
# Port environment
# ============================================================================

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4.0 [all_outputs]
