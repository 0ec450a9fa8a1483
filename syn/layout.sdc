# Nouadhibou-LDPC layout constraints

# Start from the synthesis constraints
source [file join [file dirname $::env(SDC_FILE)] ndb.sdc]

# Time the reset like any other input
# Placement buffers the reset net, so the synthesis exception on it is
# removed here.
if {[llength [get_ports -quiet rst_n]] > 0} {
  unset_path_exceptions -from [get_ports rst_n]
}
