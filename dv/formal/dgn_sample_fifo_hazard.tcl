yosys -import

# pointer and storage flops of the sample FIFO, four pointers and eight
# entries, so that a renamed register stops the script
select -set pointers w:u_fifo.write_binary_reg w:u_fifo.write_gray_reg %u w:u_fifo.read_binary_reg %u w:u_fifo.read_gray_reg %u %ci1 {c:$memory\\u_fifo.storage_reg*} %u {t:$dff} %i
select -assert-count 12 @pointers

# A flop is exposed to a reset net when the net reaches its D input
# through logic alone. Each such flop gets the hazard of that net.
set exposed 0
foreach {net hazard} {u_fifo.core_raw_sync_n hazard_fe core_rst_n hazard_core} {
  select -assert-count 1 w:$net
  set listing [tee -q -s result.string select -list w:$net %a {%co*:-$dff,$aldff} %co1 @pointers %i]
  foreach line [split $listing "\n"] {
    set cell [lindex [split $line /] 1]
    if {$cell eq ""} continue
    set name hazard_flop_$exposed
    incr exposed
    yosys cd dgn_sample_fifo_formal
    renames $cell $name
    chtype -set dgn_formal_hazard_dff $name
    connect -port $name HAZARD $hazard
    yosys cd ..
  }
}
log "hazard: $exposed pointer or storage flops exposed to the core reset"
