# Budgets of the signals between units with gates on both sides

# Each entry gives the driving unit and its ports, the loading unit and its
# ports (whole names, every bit of a bus), and the time after the clock edge by which the driver must settle the
# signal (ps). The load sees it one wire allowance later. A unit that passes a
# signal on through gates, such as the write routing between the syndrome
# queues, the generator buffers and the set memories, is the load of one entry
# and the driver of the next.
set ::link_wire 100
set ::links {
  {acf_block_table table_read_info acf_out_merge table_read_info 1900}
  {acf_delay_line delay_read_data acf_out_merge delay_read_data 1900}
  {acf_fm_bank {bank_out_forward bank_out_tag} acf_fm_read {bank_out_forward bank_out_tag} 1600}
  {acf_fm_read map_ram_word acf_out_merge map_ram_word 2300}
  {acf_out_seq seq_read_early acf_fm_read {read_row read_rotate} 1800}
  {acf_out_seq seq_start acf_block_table table_start 2200}
  {acf_set_mem mem_read_data acf_lane_read_mux mem_read_data 1900}
  {acf_syn_queue queue_commit acf_set_write queue_commit 600}
  {acf_set_write bank_busy acf_gen_buffer bank_busy 1150}
  {acf_gen_buffer {gen_bank_write gen_bank_mem} acf_set_write {gen_bank_write gen_bank_mem} 1850}
  {acf_set_write mem_write acf_set_mem mem_write 2350}
  {acf_fm_bank bank_state acf_accept window_upd_fm_state 1000}
  {acf_close_store window_upd_cs_free acf_accept window_upd_cs_free 900}
  {acf_accept upd_window_fm_port acf_fm_bank bank_port 2000}
  {acf_accept accept_syn_port acf_syn_queue accept_queue_port 2000}
  {acf_accept upd_window_cs_port acf_close_store upd_window_cs_port 2000}
  {acf_accept accept_own acf_set_write accept_own 2000}
  {acf_tx_gearbox head_start acf_slot_select head_start 1000}
  {acf_slot_select client_rx_slot acf_client_rx client_rx_slot 2200}
  {acf_slot_select slot_data acf_tx_gearbox slot_data 2300}
}

# List the link ports of a unit as {direction port settle} triples. A layout
# wrapper carries the unit's name with the suffix _unit.
proc unit_link_ports {design} {
  set unit [regsub {_unit$} $design ""]
  set result {}
  foreach link $::links {
    lassign $link driver driver_ports load load_ports settle
    if {$unit eq $driver} {
      foreach port $driver_ports {
        lappend result [list output $port $settle]
      }
    }
    if {$unit eq $load} {
      foreach port $load_ports {
        lappend result [list input $port [expr {$settle + $::link_wire}]]
      }
    }
  }
  return $result
}

# Return the bits of one port of an entry, and stop when the unit has no such
# port, so that a renamed port cannot drop its budget
proc link_port_objects {direction port} {
  set objects [get_ports -quiet -filter "direction == $direction" $port]
  if {[llength $objects] == 0} {
    set objects [get_ports -quiet -filter "direction == $direction" "${port}\[*\]"]
  }
  if {[llength $objects] == 0} {
    error "links: no $direction port $port"
  }
  return $objects
}
