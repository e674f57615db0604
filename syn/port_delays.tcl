# ============================================================================
# port_delays.tcl : port delays that the constraints give a unit
# ============================================================================
# Run by layout_report.py in OpenSTA on a netlist of the unit's ports alone,
# so it reads the constraints exactly as the layout did, in under a second.

read_liberty $::env(PK_LIBERTY)
read_verilog $::env(PK_PORTS_NETLIST)
link_design  $::env(PK_LAYOUT_TOP)
read_sdc     $::env(PK_CONSTRAINTS)
write_sdc -no_timestamp $::env(PK_PORT_DELAYS)
