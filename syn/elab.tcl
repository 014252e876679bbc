set out $::env(ELAB_DIR)

# memory macros enter as our own simulation models, and the hierarchy is kept
# as in synthesis
yosys read_slang --keep-hierarchy -f rtl/prim_sim_macros.f -f rtl/wk_rc.f --top wk_rc
yosys hierarchy -check -top wk_rc
source syn/canonicalize.tcl
yosys hierarchy -top wk_rc
yosys proc
yosys flatten
yosys opt_clean

# nets without a driver become inputs of the block, named after the net
yosys tee -q -o $out/ports.txt select -list wk_rc/i:*
yosys setundef -undriven -expose
yosys tee -q -o $out/undriven.txt select -list wk_rc/i:*

yosys tee -q -o $out/check.txt check
yosys tee -q -o $out/latch.txt select -list t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
yosys tee -q -o $out/stat.txt stat

# Slang gives a variable an undefined value on the paths of a process that do
# not assign it, such as a loop under an untaken branch. Such a value may only
# reach the data inputs of a multiplexer, never its select, another cell, a
# flop or an output.
yosys setundef -anyseq
yosys opt_clean
yosys tee -q -o $out/undefined.txt dump t:\$anyseq
yosys select -set undefined t:\$anyseq %co:+\[Y\] w:* %i
yosys tee -q -o $out/undefined_select.txt select -list @undefined %co:+\[S\] t:* %i
yosys tee -q -o $out/undefined_other.txt select -list @undefined %co t:* %i t:\$anyseq %d t:\$mux %d t:\$pmux %d t:\$bmux %d t:\$bwmux %d
yosys tee -q -o $out/undefined_output.txt select -list @undefined wk_rc/o:* %i
file delete -force $out/undefined_kinds.txt
foreach type {mux pmux bmux bwmux} {
  yosys tee -q -a $out/undefined_kinds.txt select -count @undefined %co t:\$$type %i
}
