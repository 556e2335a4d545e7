# A walk across one commit write returns the walk of the memory before it or
# after it, on three copies of the trie walk of the formal build, each with a
# result memory. Every RAM wrapper's read data is free (a cut point on each
# gbl_sram_sp rdata_o) and tied between the copies by the harness. The
# induction depth of 30 spans a lookup's whole flight, 25 clocks through the
# walk and two more to its result word. The cover task reaches a lookup across
# the commit that returns the after word, and one that returns the before
# word, at step 29.
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 30
cover: mode cover
cover: depth 32

[engines]
smtbmc yices

[script]
read_slang -f rtl/gbl_formal.f gbl_walk_commit_fv.sv --top gbl_walk_commit_fv
hierarchy -top gbl_walk_commit_fv
cutpoint w:*u_sram.rdata_o w:*u_result_sram.rdata_o
prep -top gbl_walk_commit_fv
flatten
opt -full
opt_clean

[files]
rtl ../rtl
gbl_walk_commit_fv.sv
