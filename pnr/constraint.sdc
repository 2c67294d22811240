# ============================================================================
# constraint.sdc : 80 MHz constraints for one layout unit
# ============================================================================

set clk_period 12.5
set clk_port   clk_i

# ----------------------------------------------------------------------------
# Clock
# ----------------------------------------------------------------------------
# A unit without a clock port (the microcode ROM) is timed against a virtual
# clock of the same period.
if {[llength [get_ports -quiet $clk_port]] > 0} {
  create_clock -name clk -period $clk_period [get_ports $clk_port]
  set data_inputs [all_inputs -no_clocks]
} else {
  create_clock -name clk -period $clk_period
  set data_inputs [all_inputs]
}

# The synthesis tool returns the design as an object, the router as a name
set unit_design [current_design]
if {![catch {get_name $unit_design} unit_name]} {
  set unit_design $unit_name
}

# ----------------------------------------------------------------------------
# Port budget
# ----------------------------------------------------------------------------
# Every time counts from the clock edge at the unit's clock port. The top
# level must bring the clock to all unit ports at the same time, so that an
# output time plus the wire allowance is the input time of the neighbour.
# The wire allowance holds for units that abut, and the skew between unit
# clock ports must come out of it. A register that starts a chain through
# a feed-through drives its port by early_valid. For hold, no wire delay
# is assumed: outputs hold for hold_valid and inputs arrive no earlier.
set out_valid        4.5
set wire_delay       0.5
set early_valid      1.5
set hold_valid       0.2

set in_arrive        [expr {$out_valid + $wire_delay}]
set early_arrive     [expr {$early_valid + $wire_delay}]

# Multiplier response: the multiplier's clock tree is the deepest of the
# block (1.03 ns to the response registers at the slow corner), so its
# response is given 0.25 ns more than other early ports, out of the
# scheduler's share of the forwarding path
set mul_rsp_valid    [expr {$early_valid + 0.25}]
set mul_rsp_arrive   [expr {$mul_rsp_valid + $wire_delay}]

# One feed-through stage after an ordinary input: the hand-off check and
# entropy arbiter, the ring's configuration gate
set gate_allow       2.5
set gate_valid       [expr {$in_arrive + $gate_allow}]
set gate_arrive      [expr {$gate_valid + $wire_delay}]

# Issue rule: the context's request, the scheduler's rule, the context's
# issue logic, which is the deepest input logic of the context
set issue_req_valid  3.0
set issue_allow      2.5
set issue_req_arrive [expr {$issue_req_valid + $wire_delay}]
set issue_valid      [expr {$issue_req_arrive + $issue_allow}]
set issue_arrive     [expr {$issue_valid + $wire_delay}]

# Microcode lookup: context address, ROM, context word register
set rom_addr_valid   3.0
set rom_allow        5.0
set rom_addr_arrive  [expr {$rom_addr_valid + $wire_delay}]
set rom_word_valid   [expr {$rom_addr_arrive + $rom_allow}]
set rom_word_arrive  [expr {$rom_word_valid + $wire_delay}]

# Multiplier forwarding: product register, scheduler, context operand,
# scheduler, multiplier input register. The scheduler must pass the product
# on by out_valid, so the context sees it at in_arrive.
set forward_allow    3.75
set operand_gate     0.75
set mul_o_valid      [expr {$in_arrive + $forward_allow}]
set ctx_mul_arrive   [expr {$mul_o_valid + $wire_delay}]
set mul_req_valid    [expr {$ctx_mul_arrive + $operand_gate}]
set mul_req_arrive   [expr {$mul_req_valid + $wire_delay}]

# Table claim: key slot valid bit, key valid gate in the context, slot
# check in the table unit, context register. A HASH reservation takes the
# same path through the key slots. The key slots register the read select
# from the descriptor that the context takes, so the valid bit starts at a
# register of the key slots and the select is an ordinary input. The key
# itself only goes to registers of the context and of its hash unit. It is
# valid by 5.5 ns, because the context's key copy registers sit behind the
# deep clock tree and behind hold buffers on every input.
set key_valid        4.0
set key_data_valid   5.5
set claim_gate       1.25
set claim_answer     2.0
set key_arrive       [expr {$key_valid + $wire_delay}]
set key_data_arrive  [expr {$key_data_valid + $wire_delay}]
set claim_valid      [expr {$key_arrive + $claim_gate}]
set claim_arrive     [expr {$claim_valid + $wire_delay}]
set answer_valid     [expr {$claim_arrive + $claim_answer}]
set answer_arrive    [expr {$answer_valid + $wire_delay}]

# ----------------------------------------------------------------------------
# Ordinary ports
# ----------------------------------------------------------------------------
set_input_delay  -max $in_arrive                        -clock clk $data_inputs
set_input_delay  -min $hold_valid                       -clock clk $data_inputs
set_output_delay -max [expr {$clk_period - $out_valid}] -clock clk [all_outputs]
set_output_delay -min [expr {-$hold_valid}]             -clock clk [all_outputs]

set_load 0.010 [all_outputs]

# ----------------------------------------------------------------------------
# Feed-through ports
# ----------------------------------------------------------------------------
# Each entry is a port and the time it is valid (output) or arrives (input).
# The minimum times stay those of the ordinary ports.
set port_times [dict create \
  bdl_slot_sched [list \
    phase_o         $early_valid \
    mul_rsp_i       $mul_rsp_arrive \
    ctx_mul_i       $ctx_mul_arrive \
    mul_req_o       $mul_req_valid \
    sb_i            $issue_req_arrive \
    eb_busy_i       $issue_req_arrive \
    ram_busy_i      $issue_req_arrive \
    issue_o         $issue_valid] \
  bdl_mont_mul [list \
    rsp_o           $mul_rsp_valid \
    req_i           $mul_req_arrive] \
  bdl_ctx [list \
    phase_i         $early_arrive \
    abort_i         $early_arrive \
    key_data_i      $key_data_arrive \
    key_valid_i     $key_arrive \
    claim_o         $claim_valid \
    claim_i         $answer_arrive \
    key_res_o       $claim_valid \
    key_busy_i      $answer_arrive \
    mul_o           $mul_o_valid \
    sb_o            $issue_req_valid \
    eb_busy_o       $issue_req_valid \
    ram_busy_o      $issue_req_valid \
    issue_i         $issue_arrive \
    done_ready_i    $gate_arrive \
    entropy_valid_i $gate_arrive \
    rom_addr_o      $rom_addr_valid \
    rom_word_i      $rom_word_arrive \
    rom_sb_i        $rom_word_arrive \
    rom_illegal_i   $rom_word_arrive] \
  bdl_keyslot [list \
    rd_data_o       $key_data_valid \
    rd_valid_o      $key_valid \
    res_i           $claim_arrive \
    res_busy_o      $answer_valid] \
  bdl_hash [list \
    job_i           $key_data_arrive] \
  bdl_comb [list \
    phase_i         $early_arrive \
    claim_i         $claim_arrive \
    claim_o         $answer_valid] \
  bdl_bus [list \
    phase_i         $early_arrive \
    abort_o         $early_valid \
    done_ready_o    $gate_valid] \
  bdl_glue [list \
    fault_o         $gate_valid \
    entropy_valid_o $gate_valid \
    entropy_ready_o $gate_valid] \
  bdl_fault [list \
    fault_i         $gate_arrive] \
  bdl_ucode_rom [list \
    addr_i          $rom_addr_arrive \
    word_o          $rom_word_valid \
    sb_o            $rom_word_valid \
    illegal_o       $rom_word_valid]]

if {[dict exists $port_times $unit_design]} {
  foreach {port_name port_time} [dict get $port_times $unit_design] {
    if {[string match *_o $port_name]} {
      set_output_delay -max [expr {$clk_period - $port_time}] -clock clk [get_ports $port_name]
    } else {
      set_input_delay -max $port_time -clock clk [get_ports $port_name]
    }
  }
}

# ----------------------------------------------------------------------------
# Reset
# ----------------------------------------------------------------------------
# The reset net has no buffers until placement repairs it, so it is left out
# of timing until then. A hook before clock tree synthesis restores it.
set reset_ports [get_ports -quiet rst_ni]
if {[llength $reset_ports] > 0} {
  set_false_path -from $reset_ports
}
