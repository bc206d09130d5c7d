# Times in picoseconds, the unit of the ASAP7 libraries.
set clock_period 2500

# The layout reads this file a second time after the clock tree, with io_reference_pin set,
# to count the budget from the unit's reference register (clock_reference.tcl). The clock is
# made on the first read only.
if {![info exists ::io_reference_pin]} {
  create_clock -name clk -period $clock_period [get_ports clk_i]
  set_clock_latency 0 [get_clocks clk]
}
set reference {}
if {[info exists ::io_reference_pin] && $::io_reference_pin ne ""} {
  set reference [list -reference_pin [get_pins $::io_reference_pin]]
}

# Synthesis returns the design as an object handle, and the timer returns its plain name.
set unit [current_design]
if {![regexp {^[A-Za-z_][A-Za-z0-9_]*$} $unit]} {
  set unit [get_name $unit]
}

# PORT BUDGET
# Every port but the clock crosses to another unit or leaves the block. Input and output
# delays count from the clock edge at the unit's registers. Before the clock tree the clock
# is ideal with no latency, so that edge is the edge at the port. After it they count from
# the arrival at one reference register of the unit, the one of median insertion, at each
# corner. The block must bring the clock to the reference registers of all units within the
# skew allowance of each other, so each unit's own insertion lies outside the budget.
#
# Setup of a crossing, from the driver's reference edge to the receiver's:
#   driver 750 + wire 200 + skew 50 + receiver 1500 = 2500
# An output must be valid 750 ps after the edge, and an input arrives at
# 750 + 200 + 50 = 1000 ps.
#
# Hold of a crossing:
#   the driver keeps its outputs for 25 ps after its reference edge, below the 29.6 ps
#   clock-to-Q of the fastest flop at BC, so a registered output clocked with the reference
#   needs no delay cells. The receiver sees 25 + wire 0 - skew 50 = -25 ps from its own
#   reference edge and covers the hold time of its register, and that register's clock
#   arrival after the reference, on top.
set skew 50
set wire_max 200
set wire_min 0
set output_valid 750
set output_hold 25

# SPECIAL BUDGETS
# A port with logic on both sides of its crossing (a ready that passes through a unit, or
# a deep path on the far side) gets its own latest time, and the other side of the same
# crossing gets the matching one, so the crossing still adds up to one period:
#   early output, valid by        450 (a register and at most a short select)
#   feedthrough input, arrives at 450 + 200 + 50 = 700
#   feedthrough output, valid by  700 + 250 = 950 (a few gates and the port buffers)
#   input behind it, arrives at   950 + 200 + 50 = 1200, which leaves its unit 1300
# Each entry holds the port patterns, the time and the reason. A pattern that matches no
# port of the unit does nothing, so the entries follow port names, not port lists. Hold
# keeps the default budget.
set hop [expr {$wire_max + $skew}]
set early_valid 450
set through_arrival [expr {$early_valid + $hop}]
set through_valid [expr {$through_arrival + 250}]
set late_arrival [expr {$through_valid + $hop}]

# The circulant table of the flipping core gets 600 ps on the code table side, and the core
# 2500 - 600 - 250 = 1650 ps.
set bf_circs_valid 600

# The busy flag of the core leaves it by default, at 750, and comes back as start_i
# through the control unit, which gets 250 ps for it. The core has 2500 - 1250 - 250 = 1000 ps.
set core_start_valid [expr {$output_valid + $hop + 250}]

# The read words of the flip plane are valid by 1300, which its last layout needed, and
# leave their receivers 2500 - 1300 - 250 = 950 ps for at most 300 ps of logic.
set plane_read_valid 1300

# The write word of the flip plane comes from the lanes or from the punctured start, which
# selects a syndrome row by the code geometry (about 960 ps after the registers). It is
# valid by 1400, and the plane has 2500 - 1400 - 250 = 850 ps for its 340 ps of logic.
set plane_write_valid 1400

# The memory word of the min-sum engine leaves the pass pipeline at 650 (a register file and
# a select), passes the shell by 1650 and has 2500 - 1650 - 250 = 600 ps left into the memory.
# The clock tree of the pass pipeline reaches its register files about 270 ps before its
# flops, which takes that much from the write into the memory, and the shell needs about 625 ps.
set app_read_valid 650
set app_write_valid 1650

# Messages of the check-node unit are valid by 1250, and the pass pipeline gets the remaining
# 2500 - 1250 - 250 = 1000 ps for its 700 ps of logic.
set cnu_message_valid 1250

set output_budget {}
set input_budget {}
switch -- $unit {
  dgn_regs {
    lappend output_budget {abort_valid_o} $early_valid "feeds the dispatch feedthrough of the job engine"
    lappend output_budget {cfg_o* ct_req_valid_o ct_req_o*} $early_valid \
      "feeds deep logic in the job engine (1,220 ps) and the code table (990 ps)"
    lappend input_budget {axi_err_i*} $through_arrival "1,150 ps of logic behind it, from registers of the AXI manager"
  }
  dgn_axi_mgr {
    lappend output_budget {wr_beat_ready_o* wr_rsp_valid_o* wr_rsp_err_o*} $early_valid \
      "pass through the encoder, the job engine and the result writer"
    lappend output_budget {err_o*} $early_valid "feeds 1,150 ps of logic in the register block"
    lappend input_budget {rd_beat_ready_i* wr_rsp_ready_i* load_soon_i} $late_arrival \
      "driven through the encoder, the job engine, the result writer and the fast-path decoder"
  }
  dgn_code_table {
    lappend input_budget {ld_req_valid_i ld_slot_i* ld_col_i* ld_plane_i enc_req_valid_i enc_slot_i* \
      enc_col_i* ms_req_valid_i ms_slot_i* ms_col_i*} $through_arrival \
      "the request arbiter drives the three ready outputs from them, and ms_req_valid_i has 1,360 ps behind it"
    lappend output_budget {ld_req_ready_o enc_req_ready_o ms_req_ready_o} $through_valid \
      "arbiter feedthrough from the requests"
    lappend output_budget {slot_status_o*} $early_valid "feeds the dispatch feedthrough of the job engine"
    lappend input_budget {use_inc_valid_i use_dec_valid_i use_dec_slot_i*} $late_arrival \
      "driven through the job engine"
    lappend input_budget {ct_req_valid_i ct_req_i* bf_plane_i bf_slot_i* bf_word_i*} $through_arrival \
      "900 to 990 ps of logic behind them, from registers"
    lappend output_budget {bf_circs_o*} $bf_circs_valid \
      "a short select after the registers, into 1,430 ps of logic in the flipping core"
  }
  dgn_job_engine {
    lappend input_budget {slot_status_i* abort_valid_i wr_rsp_valid_i wr_rsp_err_i fp_rsp_valid_i \
      enc_rsp_valid_i ms_rsp_valid_i} $through_arrival \
      "dispatch, retire and completion arbitration pass them to outputs in the same cycle"
    lappend output_budget {use_inc_valid_o use_dec_valid_o use_dec_slot_o* rd_beat_ready_o \
      enc_rsp_ready_o ms_rsp_ready_o} $through_valid "feedthrough from the inputs above"
    lappend output_budget {fp_rsp_ready_o} $early_valid "tied high, and the result writer passes it on"
    lappend output_budget {fp_cmd_valid_o ms_cmd_valid_o} $early_valid \
      "pass through the fast-path decoder and the min-sum shell"
    lappend input_budget {cfg_i* fp_rsp_i* enc_rsp_i* ms_rsp_i*} $through_arrival \
      "990 to 1,220 ps of logic behind them, from registers"
  }
  dgn_encoder {
    lappend input_budget {wr_beat_ready_i} $through_arrival "passes to rd_beat_ready_o"
    lappend output_budget {rd_beat_ready_o} $through_valid "feedthrough from wr_beat_ready_i"
    lappend output_budget {ct_req_valid_o ct_slot_o* ct_col_o* rsp_valid_o rsp_o*} $early_valid \
      "pass through the arbiters of the code table and the job engine, or feed deep logic there"
    lappend input_budget {ct_req_ready_i rsp_ready_i} $late_arrival "driven through those arbiters"
  }
  dgn_result_writer {
    lappend input_budget {wr_rsp_valid_i rsp_ready_i} $through_arrival "passes to wr_rsp_ready_o"
    lappend output_budget {wr_rsp_ready_o} $through_valid "feedthrough from wr_rsp_valid_i and rsp_ready_i"
    lappend output_budget {rsp_valid_o rsp_o* col_rd_valid_o col_rd_col_o*} $early_valid \
      "pass through the completion arbiter of the job engine, or feed deep logic there and in the decoder"
    lappend input_budget {ms_stat_rsp_i* wr_beat_ready_i} $through_arrival \
      "890 to 980 ps of logic behind them, from registers"
    lappend input_budget {ms_stat_valid_i ms_stat_ready_i} $late_arrival \
      "the ready comes through the job engine, and one gate joins them before a register"
  }
  dgn_ms_shell {
    lappend output_budget {rsp_valid_o rsp_o*} $early_valid \
      "passes through the completion arbiter of the job engine, or feeds deep logic there"
    lappend input_budget {rsp_ready_i} $late_arrival "driven through that arbiter"
    lappend input_budget {cmd_valid_i wr_beat_ready_i datapath_idle_i seq_view_done_i seq_busy_i} \
      $through_arrival "pass to the start, decode and output-space inputs of the sequencer"
    lappend output_budget {seq_start_o seq_decode_o seq_out_free_o} $through_valid \
      "feedthrough from the inputs above"
    lappend input_budget {app_rdata_i*} [expr {$app_read_valid + $hop}] \
      "the soft combining and the passes turn the read word into the write word of the same cycle"
    lappend output_budget {app_wdata_o*} $app_write_valid "the same path, 625 ps in the shell"
  }
  dgn_ms_pass {
    lappend output_budget {app_rdata_o*} $app_read_valid "passes through the shell to app_wdata_i"
    lappend input_budget {app_wdata_i*} [expr {$app_write_valid + $hop}] "the same path, back into the memory"
    lappend output_budget {idle_o} $early_valid "passes through the shell to the sequencer"
    lappend output_budget {old_*_o* upd_*_o* out_bits_o* wb_valid_o} $early_valid \
      "feed up to 1,330 ps of logic in the check-node unit"
    lappend input_budget {wr_mag_i* wr_sign_i* old_mag_i* old_sign_i*} \
      [expr {$cnu_message_valid + $hop}] "the check-node unit selects them after its registers"
  }
  dgn_ms_cnu {
    lappend input_budget {old_*_i* upd_*_i*} $through_arrival "up to 1,330 ps of logic behind them"
    lappend output_budget {wr_mag_o* wr_sign_o* old_mag_o* old_sign_o*} $cnu_message_valid \
      "a select of up to 12 cells after the registers, spread over the whole unit"
  }
  dgn_layer_seq {
    lappend output_budget {ct_req_valid_o ct_req_slot_o* ct_req_col_o*} $early_valid \
      "pass through the arbiter of the code table"
    lappend input_budget {ct_req_ready_i} $late_arrival "driven through that arbiter"
    lappend output_budget {view_done_o busy_o} $early_valid "pass through the shell to decode_i"
    lappend input_budget {start_i decode_i out_free_i} $late_arrival "driven through the shell"
  }
  dgn_bf_control {
    lappend input_budget {cmd_valid_i} $through_arrival "passes to rd_soon_o"
    lappend output_budget {rd_soon_o} $through_valid "feedthrough from cmd_valid_i"
    lappend output_budget {core_start_o} $core_start_valid "feedthrough from the busy flag of the core"
    lappend output_budget {ct_ld_req_valid_o ct_ld_slot_o* ct_ld_col_o* ct_ld_plane_o} $early_valid \
      "pass through the arbiter of the code table"
    lappend input_budget {ct_ld_req_ready_i} $late_arrival "driven through that arbiter"
    lappend input_budget {col_rd_valid_i col_rd_col_i*} $through_arrival \
      "790 to 940 ps of logic behind them, from registers of the result writer"
    lappend input_budget {flip_col_i*} [expr {$plane_read_valid + $hop}] \
      "the column select of the flip plane, into registers"
  }
  dgn_bf_flip_plane {
    lappend output_budget {rd_data_o* col_flips_o*} $plane_read_valid \
      "a word or column select of 12 cells over 38.9 kbit of flops"
    lappend input_budget {wr_flips_i*} [expr {$plane_write_valid + $hop}] \
      "the select of the flipping core, see there"
  }
  dgn_bf_core {
    lappend output_budget {ct_bf_slot_o* ct_bf_word_o* syn_set_o} $early_valid \
      "feed 900 ps of logic in the code table"
    lappend input_budget {ct_bf_circs_i*} [expr {$bf_circs_valid + $hop}] \
      "1,430 ps of logic behind it, into the flips of the lanes"
    lappend input_budget {start_i} [expr {$core_start_valid + $hop}] \
      "driven through the control unit from busy_o"
    lappend output_budget {fp_wr_flips_o*} $plane_write_valid \
      "the lane flips or the punctured start, into the write of the flip plane"
    lappend input_budget {fp_rd_data_i*} [expr {$plane_read_valid + $hop}] "the word select of the flip plane"
  }
}

# DEFAULT BUDGET
# The reset is deasserted synchronously to clk_i outside the block, so it is timed as data
# like every other input.
set data_inputs [delete_from_list [all_inputs] [get_ports clk_i]]
set input_max [expr {$output_valid + $wire_max + $skew}]
set input_min [expr {$output_hold + $wire_min - $skew}]
set_input_delay -clock clk {*}$reference -max $input_max $data_inputs
set_input_delay -clock clk {*}$reference -min $input_min $data_inputs
set_output_delay -clock clk {*}$reference -max [expr {$clock_period - $output_valid}] [all_outputs]
set_output_delay -clock clk {*}$reference -min [expr {-$output_hold}] [all_outputs]

# Special budgets override the latest time only.
foreach {patterns valid reason} $output_budget {
  set ports [get_ports -quiet $patterns]
  if {[llength $ports]} {
    set_output_delay -clock clk {*}$reference -max [expr {$clock_period - $valid}] $ports
  }
}
foreach {patterns arrival reason} $input_budget {
  set ports [get_ports -quiet $patterns]
  if {[llength $ports]} {
    set_input_delay -clock clk {*}$reference -max $arrival $ports
  }
}

# Ports are driven and loaded like a unit input of the neighbour behind a short wire.
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]
