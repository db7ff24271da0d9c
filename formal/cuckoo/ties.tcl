# =============================================================================
# ties.tcl : constant fields of the reduced relocation proof
# =============================================================================
# Arguments: key bits, rule ID bits, engine instance, open stash entries,
# one bank (0 or 1).

lassign $argv key_bits rule_bits engine stash_open one_bank

# entry fields, from the top: valid, key, rule ID, priority
set key_w   512
set key_lo  34
set rule_lo 16
set key_hi  [expr {$key_lo + $key_w - 1}]
set entry_w [expr {$key_hi + 2}]

proc tie {signal hi lo value} {
  if {$hi < $lo} {
    return
  }
  set width [expr {$hi - $lo + 1}]
  yosys connect -unset "$signal\[$hi:$lo\]"
  yosys connect -set "$signal\[$hi:$lo\]" "$width'b$value"
}

proc zero {signal hi lo} {
  tie $signal $hi $lo 0
}

proc unused_fields {signal base} {
  global key_bits rule_bits key_lo key_hi rule_lo
  zero $signal [expr {$base + $key_hi}] [expr {$base + $key_lo + $key_bits}]
  zero $signal [expr {$base + 33}] [expr {$base + $rule_lo + $rule_bits}]
  zero $signal [expr {$base + 15}] $base
}

# Write data
for {set way 0} {$way < 4} {incr way} {
  unused_fields "$engine.wdata_q" [expr {$way * $entry_w}]
}

# Stash entries
for {set bank 0} {$bank < 2} {incr bank} {
  set stash "u_dut.g_bank\[$bank\].u_exact.stash_q"
  for {set entry 0} {$entry < 8} {incr entry} {
    set base [expr {$entry * $entry_w}]
    if {$entry < $stash_open} {
      unused_fields $stash $base
    } else {
      tie $stash [expr {$base + $key_hi + 1}] [expr {$base + $key_hi}] 11
      zero $stash [expr {$base + $key_hi - 1}] $base
    }
  }
}

# Tracked key, rule and bank
zero u_check.free_key_in [expr {$key_w - 1}] $key_bits
zero u_check.free_rule_in 17 $rule_bits
if {$one_bank} {
  zero u_check.free_bank_in 0 0
  zero "$engine.bank_q" 0 0
}
