# Every route engine write before a commit goes to a block handed out since the
# last commit, and commits are a drain apart, on the route engine of the formal
# build with a model allocator and free table contents (a cut point on each
# gbl_sram_sp rdata_o). The reach task asserts that no build is followed by a
# commit, so its counterexample is the earliest such trace. It is expected to
# fail, and abc finds its counterexample at step 28, but the conversion of that
# trace stops with a Python assertion in the witness tool, so SymbiYosys ends
# it as an error. The failing output is read from the engine's log and the
# model's assertion list (model/design_aiger.ywa). The bmc depth of 30 holds
# that first build and commit and one clock more. The reach_second task
# asserts that no commit follows another, and it passes at depth 30, so the
# drain assertion is never reached at this depth. Each step past 25 costs
# about twice the one before, so no second command is reached.
[tasks]
bmc
reach
reach_second

[options]
bmc: mode bmc
bmc: depth 30
reach: mode bmc
reach: depth 30
reach_second: mode bmc
reach_second: depth 30

[engines]
abc bmc3

[script]
bmc: read_slang -f rtl/gbl_formal.f gbl_engine_commit_fv.sv --top gbl_engine_commit_fv
reach: read_slang -f rtl/gbl_formal.f gbl_engine_commit_fv.sv -G Reach=1 --top gbl_engine_commit_fv
reach_second: read_slang -f rtl/gbl_formal.f gbl_engine_commit_fv.sv -G Reach=2 --top gbl_engine_commit_fv
hierarchy -top gbl_engine_commit_fv
cutpoint w:*u_sram.rdata_o
prep -top gbl_engine_commit_fv
setundef -zero -params t:$mem_v2
flatten
opt -full
opt_clean

[files]
rtl ../rtl
gbl_engine_commit_fv.sv
