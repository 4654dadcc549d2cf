# Port budgets of a unit (ps)

# A path between two units is split into the sender's share after its clock,
# the wire, and the receiver's share before its capture, which add up to the
# period less the setup uncertainty (2,450 ps). The sender's output delay is
# the wire plus the receiver's share, and the receiver's input delay is the
# sender's share plus the wire, so units that each meet their budgets meet
# the path. The arbiter's grants are combinational from the engines' valids
# and the pipes' use bits, so its boundary splits the period four ways:
# 600 ps in the sender, 300 ps of wire, 450 ps in brl_slot_arb, 300 ps of wire
# and 800 ps in the receiver. The access words that go with the valids carry
# the arb word as well, but they run from the engine straight to the bank and
# keep the unit row.
#
# The ACL engine's read-back is combinational in both units. brl_acl_upd
# drives aclupd_probe_tuple from its command register, brl_acl_probe muxes
# that tuple's mask and next stash entry onto its read-back ports, and the
# engine compares them into its flops in the same clock. The path crosses the
# boundary twice, so we split it five ways: 300 ps in the engine before the
# tuple port, 300 ps of wire, 600 ps in the probe, 300 ps of wire and 950 ps in
# the engine after the read-back ports. The probe's row holds its tuple input
# and read-back outputs, and the engine's row the mirror.
#
# brl_cmd's default action reaches brl_lpm_pipe's merge register through the
# probe's result mux on a miss. We give it 250 ps in brl_cmd, 300 ps of wire,
# 250 ps in the probe and 300 ps of wire, which leaves the pipe its usual
# 1,350 ps. Its row is the probe's input and brl_cmd's output.
#
# brl_key's intake is combinational from the arbiter's bubble to its busy and
# walk ready outputs, and brl_slot_arb takes the busy into its run counter and
# bubble flop, so the loop between the two units is broken by that flop alone.
# The path from it runs through brl_key and back into the arbiter, or on to the
# walk state of brl_lpm_upd. We give it 200 ps in the arbiter after the clock,
# 300 ps of wire, 1,150 ps in brl_key, 300 ps of wire and 500 ps in the unit
# that captures it. The block's request valid reaches the same two outputs with
# 650 ps left in brl_key. The row intake_key holds brl_key's bubble input and
# busy and walk ready outputs, and intake_ends their other ends. The strobe to
# brl_cmd leaves the same flop and keeps the arbiter rows, which only give
# brl_cmd less time than it could have.
#
# The pipe's root-bank use bit is two gates from brl_key's intake register,
# so the arbiter path of that bit starts in brl_key. brl_key's intake ports
# are flops, and we give them 150 ps in brl_key and 150 ps of gates in the
# pipe, which with the wire between them is the 600 ps that the arbiter rows
# give the pipe. The row pipe_intake is brl_key's key_pipe_intake outputs and
# the pipe's inputs of the same name.
#
# Several paths of Barite-TM pass through a unit between two registers of its
# neighbours. The egress pick window is combinational from the returning
# descriptor and the scheduler's flight count to egr_sch_pick_ok. The
# round-robin picks of brl_tm_queue (enqueue and dequeue) and of brl_tm_admit
# (admission requests and releases) answer their valids with readies in the
# same clock. The descriptor, the flight count and every valid leave flops or
# a FIFO's empty flag, and the scheduler's pick, the ingress or the egress
# takes the pick ok or the ready into its flops. We give these paths 350 ps in
# the source after the clock, 300 ps of wire, 725 ps in the unit they pass
# through, 300 ps of wire and 775 ps in the capturing unit. The row
# through_middle holds the middle unit's ports of these paths and the
# scheduler's descriptor input, and through_ends their other ends. The
# scheduler's pick logic behind que_sch_deq_ready is deeper than behind
# egr_sch_pick_ok, so the dequeue gets 225 ps in the scheduler before its
# valid port, 300 ps of wire, 725 ps in the queue, 300 ps of wire and 900 ps
# in the scheduler (dequeue_middle, dequeue_ends).
#
# No two rows share an input or an output delay, because the budget check
# tells a port's row by the delays that the timer read.
#
# The minimum input delay is about the clock-to-output of a platform flop at
# BC. The minimum output delay of -20 ps makes the sender hold its data that
# long after the edge on top of the 20 ps hold uncertainty, which is what the
# receiver assumes.
#
# boundary        input max  input min  output max  output min
set ::brl_port_budgets {
  block           1000       40         1000        0
  unit            1100       40         1650        -20
  arbiter_inside  900        40         1100        -20
  arbiter_outside 1650       40         1850        -20
  readback_probe  600        40         1250        -20
  readback_engine 1500       40         2150        -20
  default_action  550        40         2200        -20
  intake_key      500        40         800         -20
  intake_ends     1950       40         2250        -20
  pipe_intake     450        40         2300        -20
  through_middle  650        40         1075        -20
  through_ends    1675       40         2100        -20
  dequeue_middle  525        40         1200        -20
  dequeue_ends    1550       40         2225        -20
}

# Designs whose ports are the block boundary
set ::brl_block_tops {brl_top brl_tm_top}

# Boundary of each port
# Port names start with the unit that drives them and then the unit that
# takes them, so the slot arbiter's neighbours are told apart by the arb word.
# A unit alone keeps the block row on the ports that its block exposes. In
# Barite-TM xoff leaves brl_tm_admit for brl_tm_csr as well as the block, so it
# stays on the unit row, whose delays are the tighter of the two on both checks.
proc brl_port_boundary { port } {
  set name [get_full_name $port]
  set design [current_design]
  if { $design in $::brl_block_tops || [regexp {^(cmd_t|cpl_t|axil_|req_|res_)} $name] } {
    return block
  }
  if { [string match brl_tm_* $design] && [regexp {^(in_t|out_t|s_axil_|pause|irq)} $name] } {
    return block
  }
  if { [regexp {^(arb_key_bubble|key_arb_intake_busy|key_lpmupd_walk_ready)$} $name] } {
    return [expr {$design == "brl_key" ? "intake_key" : "intake_ends"}]
  }
  if { [regexp {^key_pipe_intake} $name] } {
    return pipe_intake
  }
  if { [regexp {^(que_port_desc|sch_egr_flight_beats|egr_sch_pick_ok)} $name] } {
    if { $design == "brl_tm_egress" || ($design == "brl_tm_sched" && [string match que_port_desc* $name]) } {
      return through_middle
    }
    return through_ends
  }
  if { [regexp {^(ing_que_enq_valid|que_ing_enq_ready|(ing|egr)_adm_(req|rel)_valid|adm_(ing|egr)_(req|rel)_ready)} $name] } {
    return [expr {$design in {brl_tm_queue brl_tm_admit} ? "through_middle" : "through_ends"}]
  }
  if { [regexp {^(sch_que_deq_valid|que_sch_deq_ready)} $name] } {
    return [expr {$design == "brl_tm_queue" ? "dequeue_middle" : "dequeue_ends"}]
  }
  if { [regexp {^(lpmupd_arb_(root|node|res|host)|aclupd_arb_acc|arb_pipe_(root|node|res|host)|arb_probe_acl)(\[|$)} $name] } {
    return unit
  }
  if { $design == "brl_slot_arb" } {
    return arbiter_inside
  }
  if { [regexp {^arb_|^[a-z]+_arb_} $name] } {
    return arbiter_outside
  }
  if { [regexp {^cmd_default_action} $name] } {
    return default_action
  }
  if { [regexp {^(aclupd_probe_tuple|probe_aclupd_(mask|stash_))} $name] } {
    if { $design == "brl_acl_probe" } {
      return readback_probe
    }
    if { $design == "brl_acl_upd" } {
      return readback_engine
    }
  }
  return unit
}

# Delays of every port, against the clock at reference_pin when one is given
proc brl_port_delays { reference_pin } {
  set reference {}
  if { $reference_pin != "" } {
    set reference [list -reference_pin [get_pins $reference_pin]]
  }
  foreach {boundary input_max input_min output_max output_min} $::brl_port_budgets {
    set ports($boundary,in) {}
    set ports($boundary,out) {}
  }
  foreach port [all_inputs -no_clocks] {
    lappend ports([brl_port_boundary $port],in) $port
  }
  foreach port [all_outputs] {
    lappend ports([brl_port_boundary $port],out) $port
  }
  foreach {boundary input_max input_min output_max output_min} $::brl_port_budgets {
    set inputs $ports($boundary,in)
    set outputs $ports($boundary,out)
    if { [llength $inputs] > 0 } {
      set_input_delay -max $input_max -clock clk {*}$reference $inputs
      set_input_delay -min $input_min -clock clk {*}$reference $inputs
    }
    if { [llength $outputs] > 0 } {
      set_output_delay -max $output_max -clock clk {*}$reference $outputs
      set_output_delay -min $output_min -clock clk {*}$reference $outputs
    }
  }
}
