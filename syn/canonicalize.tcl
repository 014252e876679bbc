# With the hierarchy kept, slang ties every modport output that a unit leaves
# unassigned to an undefined constant through a buffer. Flattening would let
# that constant win over the real driver in another unit, so those buffers are
# removed and the outputs are left to their drivers.
set channel [file tempfile checkpoint /tmp/wk_canonical.il]
close $channel
yosys write_rtlil $checkpoint
puts [exec python3 [file join [file dirname [info script]] undefined_buffers.py] $checkpoint]
yosys design -reset
yosys read_rtlil $checkpoint
file delete $checkpoint
