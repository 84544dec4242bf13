set clk_period 3000
set design $::env(DESIGN_NAME)

# the adder tree of the correlator has only the gated clock
set clock_port [get_ports -quiet clk]
if {[llength $clock_port] == 0} {
  set clock_port [get_ports gclk]
}
create_clock -name clk -period $clk_period $clock_port

# sub-modules with the gated clock as a port of their own
set gated_port [get_ports -quiet gclk]
if {[llength $gated_port] > 0 && [get_name $clock_port] eq "clk"} {
  create_clock -name gclk -period $clk_period $gated_port
}

# hold compares launch and capture on the same edge, so jitter leaves only skew in its margin
set_clock_uncertainty -setup 50 [all_clocks]
set_clock_uncertainty -hold 20 [all_clocks]

# unit ports
set unit_in_max [expr {$clk_period * 0.3}]
set unit_out_max [expr {$clk_period * 0.3}]

# Every crossing, at a unit, a sub-module or the block, has one hold figure from the ideal edge at
# the port. The driving side must not change before it and the receiving side counts on exactly
# that, so no part of a hold path lies between two layouts. 100 ps is about the insertion delay
# of a unit's tree at the fast corner and a fast clock-to-q, so a flop-driven output needs little
# or no hold buffering. Both sides charge the hold uncertainty, which leaves 40 ps for the skew
# between the clock pins of two units in the assembled block.
set port_hold 100

# a BUFx2 drives every input, and every output carries about the load that synthesis assumes
set port_driver BUFx2_ASAP7_75t_R
set port_load 4

# these inputs are asynchronous and enter through two-flop synchronizers
set async_inputs [get_ports -quiet {led_de agc_gain_settled}]
if {[llength $async_inputs] > 0} {
  set_false_path -from $async_inputs
}

# sub-module ports
#
# Each port of a sub-module gets the time, after the clock edge at the end of the tree, at which
# its signal crosses the sub-module boundary. An input takes it as its input delay and an output
# the rest of the period as its output delay. A side with a flop at the port takes 250 ps
# (clock-to-q or setup at the slow corner, about 90 ps, and the wire). Where both sides have
# logic, the period is split in proportion to the logic depth of each side in the elaborated
# RTL, and only the unit and whole-block synthesis time the full path. A unit port keeps the
# unit budget, and start and abort leave itc_ctl at 400 ps with 100 ps for every level of glue.
#
# The ports are timed against the real clock, whose edge is ideal at a port, so a setup input
# delay adds 200 ps, the insertion delay of a unit's tree at the slow corner, and a setup output
# delay gives it up. Both sides charge the setup uncertainty, so a crossing keeps 50 ps for the
# skew between the two layouts' trees. Hold takes the port hold figure on both sides. The gated
# clock of itc_acq is taken as ideal and aligned with clk, so its crossings leave out the delay
# of the clock gate.
set registered 250
set to_flop [expr {$clk_period - $registered}]
# start and abort leave itc_ctl from flops and cross the block
set command 400
set insertion_max 200

set port_arrival [dict create]
set unit_ports [dict create]

proc arrival {designs ports value} {
  global port_arrival
  foreach design $designs {
    foreach port $ports {
      dict set port_arrival $design $port $value
    }
  }
}

proc unit_port {designs ports} {
  global unit_ports
  foreach design $designs {
    foreach port $ports {
      dict set unit_ports $design $port 1
    }
  }
}

# itc_acq_corr and itc_acq_line, which holds all of it but the trees
set corr {itc_acq_corr itc_acq_line}
unit_port $corr {trk_acq_stream rst_n}
arrival $corr {start} $command
# take is active and neither start nor abort, pipe_en start or active, flush start or abort
arrival $corr {pipe_en flush} [expr {$command + 100}]
arrival $corr {take} [expr {$command + 300}]
# the coefficient select of itc_acq picks the preamble, the active or the staged block per lag
arrival {itc_acq_corr itc_acq_tree} {coef_plus coef_minus n_minus} 1000
# configuration registers of itc_acq and flops of itc_acq_seq
arrival $corr {align span_len flag_slot tag_offset sts_e0 sts_first_e0} $registered
arrival $corr {use_lag_e1 sym_start_e1 skip_s3} $registered
# the lane flags leave through one AND with valid, and itc_acq_corr adds the tree sums as wires
arrival itc_acq_corr {corr_s3} 350
arrival itc_acq_line {line_s3} 350
# the taps are the delay line flops of itc_acq_line
arrival {itc_acq_line itc_acq_tree} {tap_smp} $registered

# itc_acq_tree
arrival itc_acq_tree {y_s3} $registered

# itc_acq_seq
unit_port itc_acq_seq {sfd_acq_match sts_acq_code acq_sts_take rst_n}
arrival itc_acq_seq {pipe_en flush} [expr {$command + 100}]
arrival itc_acq_seq {code_len sym_taps seq_enable blocks switch_tap late_start peak_tap} $registered
arrival itc_acq_seq {use_lag_e1 sym_start_e1} $registered
# the block codes reach the coefficient select, and so the trees, from flops
arrival itc_acq_seq {sts_e0 sts_first_e0 staged_e0 cur_plus cur_minus cur_n_minus} $registered
arrival itc_acq_seq {staged_plus staged_minus staged_n_minus} $registered

# itc_acq_stat and the layout harness with the clock gate
set stat {itc_acq_stat itc_acq_stat_gated}
unit_port $stat {acq_cfg eps_s7 rst_n}
arrival $stat {pipe_en flush} [expr {$command + 100}]
arrival $stat {warm_lags eps_scale stream_s5 arm_valid arm_time} $registered
arrival $stat {corr_s3} 350

# itc_acq_tl
unit_port itc_acq_tl {cir_acq_tl led_acq_phase acq_trk_detect acq_cfg rst_n}
arrival itc_acq_tl {start abort} $command
arrival itc_acq_tl {sym_taps sym_units arm_valid arm_time lag_sent} $registered

# itc_trk_farrow, one per lane
# the window is read out of the sample history by the lane's integer delay
arrival itc_trk_farrow {window} 1500
arrival itc_trk_farrow {frac} $registered
# the enable is the framing run, start or running and no abort
arrival itc_trk_farrow {pipe_en} [expr {$command + 300}]
unit_port itc_trk_farrow {smp_s6 rst_n}

# itc_trk_frame and itc_trk_delay
unit_port itc_trk_frame {acq_trk_detect acq_trk_stream code_len peak_tap tag_in rst_n}
arrival itc_trk_frame {abort} $command
arrival itc_trk_frame {start} [expr {$command + 200}]
# The lead of a frame is formed in four levels from the stream, decides the early slip in
# itc_trk_delay, and the framing acts on the slip in the same cycle. Both crossings carry the
# setup uncertainty, so the split is tight on both sides before placement.
arrival {itc_trk_frame itc_trk_delay} {frame_lead} 1200
arrival {itc_trk_frame itc_trk_delay} {lead_slip} 1750
arrival {itc_trk_frame itc_trk_delay} {frame_lead_lane} $registered
arrival itc_trk_frame {frame_prompts_ready} $registered
# the framing flags are formed from the stream in 6 to 19 levels and registered after a few more
arrival itc_trk_frame {frame_start frame_update_new frame_update_sym} $to_flop
arrival itc_trk_frame {frame_lane frame_framed} 2500
arrival itc_trk_frame {frame_drop frame_skip} 2300
arrival itc_trk_frame {frame_drop_lane} 2350
arrival itc_trk_frame {frame_update} 2000
unit_port itc_trk_delay {rst_n}
arrival itc_trk_delay {loop_load loop_load_seed loop_rate loop_step} $registered
arrival itc_trk_delay {restart} [expr {$command + 200}]
arrival itc_trk_delay {clear} [expr {$command + 100}]
arrival itc_trk_delay {advance} [expr {$command + 300}]
# a compare of the programmed peak tap with zero
arrival itc_trk_delay {peak_zero} 1000
arrival itc_trk_delay {lane_mu record_mu} $to_flop
arrival itc_trk_delay {delay_rate} 1700
# the seed flag follows the lead of a frame and is registered in itc_trk after three levels
arrival itc_trk_delay {seed_taken} 2550

# itc_trk_loops and its lag, DLL, carrier and CORDIC stages
set loops {itc_trk_loops itc_trk_lags}
unit_port $loops {ctl_rx_cfg sfd_trk_decision acq_trk_stream peak_tap symbol_len sts_blocks rst_n}
arrival $loops {sfd_trk_match} 1200
arrival $loops {clear} [expr {$command + 100}]
arrival $loops {carrier_on} 1000
arrival $loops {dll_on} 1100
unit_port itc_trk_loops {trk_rxin_nco trk_ctl_result}
arrival itc_trk_loops {loop_load loop_load_seed loop_rate loop_step} $registered
arrival itc_trk_lags {lags_event_s1 carrier_seeded} $registered
unit_port itc_trk_dll {prop_shift rate_shift rst_n}
arrival itc_trk_dll {clear} [expr {$command + 100}]
# the event valid is the registered event and the loop enable
arrival {itc_trk_dll itc_trk_carrier} {event_valid} 600
arrival itc_trk_dll {event_early event_prompt event_late} $registered
arrival itc_trk_dll {dll_valid_s7 dll_step_s7 dll_rate} $registered
unit_port itc_trk_carrier {code_len nco_freq gain_shift rate_ratio rst_n}
arrival {itc_trk_carrier itc_trk_cordic} {clear} [expr {$command + 100}]
arrival itc_trk_carrier {event_prompt event_negate event_previous} $registered
arrival itc_trk_carrier {carrier_seeded carrier_freq carrier_valid_s16 carrier_seed_s16} $registered
arrival itc_trk_carrier {carrier_rate} $registered
unit_port itc_trk_cordic {rst_n}
# the vector is the prompt product shifted right by the gain, three levels on each side
arrival itc_trk_cordic {vector_x vector_y} 1500
arrival itc_trk_cordic {vector_valid angle_valid angle} $registered

set data_inputs {}
set data_outputs [all_outputs]
foreach port [all_inputs] {
  if {[get_name $port] ni {clk gclk}} {
    lappend data_inputs $port
  }
}

if {[dict exists $port_arrival $design] || [dict exists $unit_ports $design]} {
  set unknown {}
  foreach port [concat $data_inputs $data_outputs] {
    set name [regsub {\[[0-9]+\]$} [get_name $port] {}]
    set direction [get_property $port direction]
    if {[dict exists $unit_ports $design $name]} {
      if {$direction eq "input"} {
        set_input_delay -max $unit_in_max -clock clk $port
      } else {
        set_output_delay -max $unit_out_max -clock clk $port
      }
    } elseif {[dict exists $port_arrival $design $name]} {
      set value [dict get $port_arrival $design $name]
      if {$direction eq "input"} {
        set_input_delay -max [expr {$value + $insertion_max}] -clock clk $port
      } else {
        set_output_delay -max [expr {$clk_period - $value - $insertion_max}] -clock clk $port
      }
    } else {
      lappend unknown $name
    }
  }
  if {[llength $unknown] > 0} {
    error "constraint.sdc: no budget for [lsort -unique $unknown] of $design"
  }
} else {
  set_input_delay -max $unit_in_max -clock clk $data_inputs
  set_output_delay -max $unit_out_max -clock clk $data_outputs
}

# hold and drive, the same at every port
set_input_delay -min $port_hold -clock clk $data_inputs
set_output_delay -min [expr {-$port_hold}] -clock clk $data_outputs
set_driving_cell -lib_cell $port_driver -pin Y $data_inputs
set_load $port_load $data_outputs
