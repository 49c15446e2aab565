# ============================================================================
# bxb.sdc : core clock and port budgets
# ============================================================================

# ----------------------------------------------------------------------------
# Clock (times in ps, the unit of the ASAP7 libraries)
# ----------------------------------------------------------------------------
set clock_period 2500
set clock_port   [get_ports clk]

create_clock -name clk -period $clock_period $clock_port
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

# ----------------------------------------------------------------------------
# Port budgets
# ----------------------------------------------------------------------------
# Every port of a run meets a neighbour that is synthesized and laid out on
# its own, so both sides of a border take one time from this file. An output
# must be valid by its border time, and an input is assumed to arrive at it,
# so the two sides of a border never take more than one period together.
# A border is early unless its driver needs longer, or its reader needs
# more time and the driver is a register (fresh). A port that a module
# drives through logic from its own inputs is soon or late after an early
# input, by the depth of that logic, and last after a late input. An output
# that leaves a macro through a read multiplexer is prompt or soon. The port
# that reads a border on the other side takes the same time.
set border_fraction {fresh 0.25 early 0.30 prompt 0.35 soon 0.40 late 0.55 last 0.70}

# The neighbours are clocked from the same tree, so the earliest input
# arrival includes about the insertion delay of this block's clock tree
set input_min  [expr {0.15 * $clock_period}]
set output_min 0

# Ports that are not early, by top and border time, as name patterns
set border_ports {}

# Units of the top. Outputs of the code table and of the job queue of the
# register block leave register-file macros or a read multiplexer and are
# prompt or soon.
dict set border_ports bxb_load late {
  result_valid* result[*] job_ready dec_result_ready dec_job_ready
  rm_job_valid rm_job[*] rm_soft_valid rm_soft_written_full rm_soft_write_err
}
dict set border_ports bxb_load soon {dec_abort_valid dec_abort_seq[*] job_valid job[*]}
dict set border_ports bxb_regs late {
  result_valid* result[*] job_ready enc_ct_req_ready enc_job_aborted
}
dict set border_ports bxb_regs soon {job_valid job[*] enc_job_valid enc_job[*]}
dict set border_ports bxb_regs prompt {ct_rsp[*] enc_ct_rsp[*]}
dict set border_ports bxb_codetab late {lookup[*] enc_req_ready}
dict set border_ports bxb_codetab soon {win_rd_data[*]}
dict set border_ports bxb_codetab prompt {ct_rsp[*] enc_rsp[*]}
dict set border_ports bxb_ratemat late {
  job_valid job[*] soft_valid soft_written_full soft_write_err
  soft_out_rsp_ready llr_drained soft_in_drained soft_out_drained
}
dict set border_ports bxb_dma late {rd_drained* wr_drained* wr_rsp_ready*}
dict set border_ports bxb_enc late {wr_rsp_ready ct_req_ready job_aborted}
dict set border_ports bxb_enc soon {job_valid job[*]}
dict set border_ports bxb_enc prompt {ct_rsp[*]}

# Decoder units
dict set border_ports bxb_dec late {job_ready result_ready}
dict set border_ports bxb_dec soon {abort_valid abort_seq[*]}
dict set border_ports bxb_dec prompt {ct_rsp[*]}
dict set border_ports bxb_sched late {
  job_ready result_ready div_valid div_h[*] div_rot[*] delta_valid delta[*]
  out_rd_sym[*] sym_rd_entries[*] sym_rd_rec[*]
}
dict set border_ports bxb_sched soon {abort_valid abort_seq[*]}
dict set border_ports bxb_sched prompt {ct_rsp[*]}
dict set border_ports bxb_perm late {
  div_in_valid div_in_h[*] div_in_rot[*] div_in_tag[*] rd_in_v1[*] rd_in_v2[*]
  rd_in_count1[*] rd_in_count2[*] rd_in_intr[*] rd_in_chan[*]
}

# Every output of the message memory crosses its die, which its macros set,
# after the clock tree, and most leave the macros through the bank selects
dict set border_ports bxb_msgmem late {
  rd_intr[*] rd_chan[*] rd_v1[*] rd_v2[*] rd_count1[*] rd_count2[*]
  delta_valid delta[*] out_rd_sym[*] sym_rd_entries[*] sym_rd_rec[*]
}

# CNP lane pieces. Bit 0 of the writer ports of a ring is its second
# writer, the V-ring write of a forward step.
dict set border_ports bxb_cnp_ctl late {arrive out_load}
dict set border_ports bxb_cnp_ctl soon {out_progress[*]}
dict set border_ports bxb_cnp_lane late {arrive_valid out_load}
dict set border_ports bxb_cnp_lane soon {out_progress[*]}
dict set border_ports bxb_cnp_beat late {
  beat_valid[*] beat_addr[*] port_count[*] port_entries[*] port_sym[*] out_load
}
dict set border_ports bxb_cnp_port late {
  progress[*] out_count[*] out_entries[*] out_decision[*] arrive_valid
}
dict set border_ports bxb_cnp_dec late {take}
dict set border_ports bxb_cnp_ring late {
  clear_valid beat_valid beat_addr[*] wr_valid[0] fin_valid[0] wr_addr[*]
}
dict set border_ports bxb_cnp_ring last {count_next[*] done_next[*]}
dict set border_ports bxb_ecn late {
  next_a_ldr[*] next_a_count[*] next_a_done next_b_ldr[*] next_b_count[*]
  next_b_done a_ldr[*] a_sym[*] b_ldr[*] b_sym[*]
}
dict set border_ports bxb_ecn last {take cur_load}
dict set border_ports bxb_ecn fresh {a_rows[*] b_cols[*]}

# The step front ends; the wrappers of steps f_3 and v_3 drop the ports that
# their kind lacks
foreach front {bxb_cnp_front bxb_cnp_front_fwd bxb_cnp_front_merge} {
  dict set border_ports $front late {
    next_a_ldr[*] next_a_count[*] next_a_done next_b_ldr[*] next_b_count[*]
    next_b_done a_ldr[*] a_sym[*] b_ldr[*] b_sym[*] wr_addr[*] progress[*]
    out_progress[*] v_wr_valid v_wr_addr[*] v_fin_valid v_progress[*]
  }
  dict set border_ports $front fresh {a_rows[*] b_cols[*]}
  dict set border_ports $front last {
    take cur_load a_ring_count_next[*] a_ring_done_next[*]
    b_ring_count_next[*] b_ring_done_next[*] alt_count_next[*] alt_done_next[*]
  }
}

# Wrappers of the other parameter sets of the lane keep every port of their
# module and take its entry
foreach {original copies} {
  bxb_cnp_ring  {bxb_cnp_ring_128 bxb_cnp_ring_192}
  bxb_cnp_port  {
    bxb_cnp_port_1 bxb_cnp_port_2 bxb_cnp_port_3 bxb_cnp_port_4
    bxb_cnp_port_5 bxb_cnp_port_6 bxb_cnp_port_7
  }
  bxb_cnp_front {
    bxb_cnp_front_f2 bxb_cnp_front_f4 bxb_cnp_front_f5 bxb_cnp_front_f6
    bxb_cnp_front_f7 bxb_cnp_front_b3 bxb_cnp_front_b4 bxb_cnp_front_b5
    bxb_cnp_front_b6 bxb_cnp_front_b7 bxb_cnp_front_v2 bxb_cnp_front_v4
    bxb_cnp_front_v5 bxb_cnp_front_v6
  }
} {
  foreach copy $copies {
    dict set border_ports $copy [dict get $border_ports $original]
  }
}

proc bxb_design_name {} {
  set design [current_design]
  if {[catch {get_name $design} name]} {
    return $design
  }
  return $name
}

# A layout wrapper (bxb_lay_NAME) takes the ports of bxb_NAME
set design_name [bxb_design_name]
regsub {^bxb_lay_} $design_name {bxb_} table_name

set port_border [dict create]
if {[dict exists $border_ports $table_name]} {
  dict for {border patterns} [dict get $border_ports $table_name] {
    foreach pattern $patterns {
      foreach port [get_ports -quiet $pattern] {
        dict set port_border [get_name $port] $border
      }
    }
  }
}

proc bxb_border {port port_border} {
  set name [get_name $port]
  if {[dict exists $port_border $name]} {
    return [dict get $port_border $name]
  }
  return early
}

# The top's own reset enters the reset synchronizer only (see below)
set async_reset [expr {$design_name in {bxb_top bxb_rst_sync}}]

set inputs  [dict create]
set outputs [dict create]
foreach border [dict keys $border_fraction] {
  dict set inputs $border {}
  dict set outputs $border {}
}
foreach port [all_inputs -no_clocks] {
  dict lappend inputs [bxb_border $port $port_border] $port
}
foreach port [all_outputs] {
  dict lappend outputs [bxb_border $port $port_border] $port
}

dict for {border fraction} $border_fraction {
  set time [expr {$fraction * $clock_period}]
  set ports [dict get $inputs $border]
  if {[llength $ports] > 0} {
    set_input_delay -max $time -clock clk $ports
    set_input_delay -min $input_min -clock clk $ports
  }
  set ports [dict get $outputs $border]
  if {[llength $ports] > 0} {
    set_output_delay -max [expr {$clock_period - $time}] -clock clk $ports
    set_output_delay -min $output_min -clock clk $ports
  }
}

# ----------------------------------------------------------------------------
# Reset
# ----------------------------------------------------------------------------
# Inside the block the reset is the synchronizer's output, an early port like
# any other, so recovery and removal are timed at every asynchronously reset
# flop. Only the top's own rst_n is asynchronous, and it reaches nothing but
# the clear pins of the synchronizer chain. It keeps the early port delays
# above, so that no port is left without a minimum and a maximum delay, and
# the false path takes it off the chain's recovery and removal checks.
if {$async_reset} {
  set_false_path -from [get_ports rst_n] -to [get_cells -hierarchical *chain*]
}
