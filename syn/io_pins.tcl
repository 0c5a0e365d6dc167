# PORT SIDES
# The memory channels and the data flits go on top, above the register files of the memory
# path. The request, snoop and response channels go at the bottom, and configuration, clock
# and reset on the left.
proc port_names {patterns} {
  set names {}
  foreach pattern $patterns {
    foreach port [get_ports -quiet $pattern] {
      lappend names [get_name $port]
    }
  }
  return $names
}

set_io_pin_constraint -region top:* -pin_names [port_names {m_axi_* dat_in_* dat_out_*}]
set_io_pin_constraint -region bottom:* -pin_names [port_names {req_* snp_* rsp_in_* rsp_out_*}]
set_io_pin_constraint -region left:* -pin_names [port_names {apb_* irq_o slice_id_i clk_i rst_ni}]
