# Kullu-AVC core clock and port constraints (ASAP7, picoseconds)
set clk_period 2604

# A part without a clock port gets a virtual clock, against which its port delays are set
create_clock -name clk -period $clk_period [get_ports -quiet clk_i]

# Port budgets
#
# Every unit is timed alone, so its port delays must add up across each net between two
# units. A net settles by a time point t (a fraction of the period) after the edge. The
# unit that drives it gets an output delay of (1 - t) of the period and every unit that
# reads it an input delay of t, so a path from a register in one unit to a register in
# the next can never take more than one period. We put t at one half unless a path runs
# through a unit from an input to an output. Such a path starts at its input's time point
# and must end by its output's, so both nets get their own t below.
set default_point 0.5

# A part of kul_ime, kul_fme, kul_rec or kul_ipe is timed alone only as a first check,
# because its neighbours are logic of its own unit, whose run times every path between
# them. Its inputs arrive at 30 % and its outputs must settle by 70 %, which leaves 40 %
# of the period to a path from an input to an output. The stream writer of kul_nal in
# the intra-only build (kul_nal_stream) is timed the same way, and in kul_nal at IntraCfg.
set unit_parts {
  kul_nal_stream
  kul_ime_lane
  kul_fme_search kul_fme_region kul_fme_out kul_fme_address
  kul_rec_in kul_rec_mvp kul_rec_xform kul_rec_dc kul_rec_tsize kul_rec_issue kul_rec_nbr
  kul_rec_pix kul_rec_result
  kul_ipe_pred kul_ipe_satd kul_ipe_decide
}

# Hold works the same way with one minimum time point for every net. A unit's output may
# not change within hold_point of the edge, which is its output minimum delay of
# -hold_point, and every input may change from then on. The clock tree of a unit alone
# reaches its flops 86 ps or more after the clock port at the fast corner (kul_stream_pass),
# so with clock-to-Q a register output already holds for 80 ps plus the flow's hold margin
# of 25 ps, and the hold repair falls on the input side. It assumes that the clock
# reaches the clock port of every unit at the same time.
set hold_point 80

# Nets with their own time point, driver first. A unit that reads a net may assume a later
# point than its driver meets, never an earlier one. A net that settles before one half
# therefore lists only the readers that need the earlier point, and one that settles
# after it lists every reader. A port is given with its unit, because the tops connect
# ports of different names. The path delays quoted are the worst from input to output
# after buffering at the slow corner.
set net_points {}

# APB of the tops. The system drives the request by 30 % and takes the response from 70 %,
# so kul_regs has 40 % from a request to its response and to its controls (806 ps to
# ring_reset_o), and the units that read those controls have the last 30 %.
lappend net_points {0.3 kul_enc_top apb_req_i kul_enc_intra_top apb_req_i kul_regs apb_req_i}
lappend net_points {0.7 kul_regs apb_rsp_o kul_enc_top apb_rsp_o kul_enc_intra_top apb_rsp_o}
lappend net_points {0.7 kul_regs ring_reset_o kul_nal ring_reset_i}
lappend net_points {0.7 kul_regs abort_o kul_mb_ctrl abort_i}
lappend net_points {0.7 kul_regs resume_o kul_mb_ctrl resume_i kul_stream_in resume_i}

# Command and done handshakes of kul_mb_ctrl, which pass the done ready to the command
# ready and the command valid, the underflow and the average QP into the done record
# (about 120 ps each)
lappend net_points {0.4 kul_regs cmd_valid_o kul_mb_ctrl cmd_valid_i}
lappend net_points {0.4 kul_regs done_ready_o kul_mb_ctrl done_ready_i}
lappend net_points {0.4 kul_rc underflow_o kul_mb_ctrl cpb_underflow_i}
lappend net_points {0.4 kul_rc avg_qp_o kul_mb_ctrl avg_qp_i}

# Picture start and parameters, registers of kul_mb_ctrl that reach every unit. kul_rc
# and kul_ec pass the start to their ready and valid outputs (320 ps to seq_ready_o).
# kul_fetch turns the parameters into its DMA request and stall (889 ps from pic_i to
# dma_req_o), which kul_dma and kul_regs then take late, and kul_ime needs 1.5 ns from them
# to its vector predictor.
set pic_readers {
  kul_fetch kul_ime kul_ipe kul_refwin kul_fme kul_rec kul_ec kul_nal kul_dbf kul_rc
  kul_stream_in
}
set start_entry {0.3 kul_mb_ctrl pic_start_o}
set pic_entry {0.2 kul_mb_ctrl pic_o}
foreach unit [concat $pic_readers kul_stream_pass] {
  lappend start_entry $unit pic_start_i
}
foreach unit $pic_readers {
  lappend pic_entry $unit pic_i
}
lappend net_points $start_entry $pic_entry
lappend net_points {0.6 kul_fetch dma_req_o kul_dma src_req_i}
lappend net_points {0.6 kul_fetch src_stall_o kul_regs src_stall_i}

# Window stall, which kul_refwin derives from the lock request of either client (154 ps
# from refine_req_i to win_stall_o) and kul_regs only counts
lappend net_points {0.6 kul_refwin win_stall_o kul_regs win_stall_i}

# BUSY, a state compare of kul_mb_ctrl, which kul_regs counts in PERF_CYCLES through a
# 32-bit increment
lappend net_points {0.3 kul_mb_ctrl busy_o kul_regs busy_i}

# Commits, registers of kul_nal, which kul_rc adds into its cumulative bits at once
lappend net_points {0.2 kul_nal commit_valid_o kul_rc commit_valid_i}
lappend net_points {0.2 kul_nal commit_o kul_rc commit_i}

# Stop, a register of kul_mb_ctrl, which kul_nal passes on to its picture-bits valid and
# its ring stall (about 500 ps from stop_i)
lappend net_points {0.2 kul_mb_ctrl stopped_o kul_nal stop_i}
lappend net_points {0.6 kul_nal pic_bits_valid_o kul_rc pic_bits_valid_i}
lappend net_points {0.7 kul_nal ring_stall_o kul_regs ring_stall_i}

# Ring write pointer, a register of kul_nal, which kul_regs turns into the ring level
# (about 1.6 ns from ring_wr_ptr_i to the level difference)
lappend net_points {0.2 kul_nal ring_wr_ptr_o kul_regs ring_wr_ptr_i}

# Window read request of the refine stage. kul_fme builds it from its current block (about
# 1,260 ps from the clock to win_req_o after buffering) and kul_refwin turns it into a
# macro enable (about 1,320 ps from refine_req_i), so the net settles at 49 %.
lappend net_points {0.49 kul_fme win_req_o kul_refwin refine_req_i}

# Deblocking input. The ready of kul_dbf compares the incoming record with its queue
# (940 ps from in_rec_i to in_ready_o), so the record comes early from the slot registers
# of kul_rec and the ready goes back late.
lappend net_points {0.25 kul_rec dbf_rec_o kul_dbf in_rec_i}
lappend net_points {0.7 kul_dbf in_ready_o kul_rec dbf_ready_i}

# Lock-step fork into the search stage. The tops join the two readies and each valid with
# the other ready in an AND gate of their own, which takes 5 % of the period from the
# drivers.
lappend net_points {0.45 kul_fetch out_valid_o kul_stream_in out_valid_o}
lappend net_points {0.45 kul_ime in_ready_o kul_ipe in_ready_o kul_stream_pass in_ready_o}

# Inputs are driven through the platform's smallest buffer and every output drives 10 fF,
# which is about 50 um of signal wire at 0.17 fF/um and a few input pins
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 10 [all_outputs]

set design ""
if { [info exists ::env(DESIGN_NAME)] } {
  set design $::env(DESIGN_NAME)
}
set input_point $default_point
set output_point $default_point
if { $design in $unit_parts } {
  set input_point 0.3
  set output_point 0.7
}
set_input_delay -clock clk -max [expr {$input_point * $clk_period}] [all_inputs -no_clocks]
set_input_delay -clock clk -min $hold_point [all_inputs -no_clocks]
set_output_delay -clock clk -max [expr {(1 - $output_point) * $clk_period}] [all_outputs]
set_output_delay -clock clk -min [expr {-$hold_point}] [all_outputs]

foreach entry $net_points {
  set point [lindex $entry 0]
  foreach {unit port} [lrange $entry 1 end] {
    if { $unit != $design } {
      continue
    }
    set pins [get_ports -quiet $port]
    if { [llength $pins] == 0 } {
      error "constraint.sdc: $unit has no port $port"
    }
    if { [string match *_i $port] } {
      set_input_delay -clock clk -max [expr {$point * $clk_period}] $pins
    } else {
      set_output_delay -clock clk -max [expr {(1 - $point) * $clk_period}] $pins
    }
  }
}

# Reset
#
# In a unit, rst_ni carries the reset that kul_reset_sync in the top has already retimed
# to the clock, so it keeps the port delays above and its recovery and removal checks are
# timed at every flop. Only the raw reset of a top, which reaches nothing but the
# synchronizer, is asynchronous.
set synchronizer [get_cells -quiet {u_reset_sync*}]
if { [llength $synchronizer] > 0 } {
  set_false_path -from [get_ports rst_ni] -to $synchronizer
}
