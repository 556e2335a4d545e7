# One result per key in order, on gbl_top of the formal build.
#
# The cut keeps the lookup path as built and frees everything that reaches it
# only as data. Every table's read data is free (a cut point on each
# gbl_sram_sp rdata_o), and the maintenance units are black boxes with free
# outputs: initialization, the route unit, the group engine, the scrubber, the
# command dispatcher, the registers, the next-hop share and the long-prefix
# engine. None of them drives a lookup's valid, key id or timing. They reach
# the lookup path through table words, down bits, register fields and
# init_done, which become free inputs, so the proof holds whatever they do.
# The order task also takes the pipeline units as black boxes, because it
# assumes at the FIFO write exactly what the pipe task proves there. The cover
# and reach tasks show a tagged key reaching the FIFO on the real pipeline and
# leaving as a result under the order task's assumptions.

[tasks]
pipe
order
cover
reach

[options]
pipe: mode prove
pipe: depth 2
order: mode prove
order: depth 2
cover: mode cover
cover: depth 50
reach: mode cover
reach: depth 50

[engines]
pipe: smtbmc yices
order: smtbmc bitwuzla
cover: smtbmc yices
reach: smtbmc yices

[script]
pipe: read_slang -f rtl/gbl_formal.f gbl_lookup_order_fv.sv --top gbl_lookup_order_fv --blackboxed-module gbl_mem_init --blackboxed-module gbl_route_unit --blackboxed-module gbl_group_engine --blackboxed-module gbl_scrubber --blackboxed-module gbl_cmd_dispatch --blackboxed-module gbl_regs --blackboxed-module gbl_mnt_share --blackboxed-module gbl_long_prefix_engine
cover: read_slang -f rtl/gbl_formal.f gbl_lookup_order_fv.sv --top gbl_lookup_order_fv --blackboxed-module gbl_mem_init --blackboxed-module gbl_route_unit --blackboxed-module gbl_group_engine --blackboxed-module gbl_scrubber --blackboxed-module gbl_cmd_dispatch --blackboxed-module gbl_regs --blackboxed-module gbl_mnt_share --blackboxed-module gbl_long_prefix_engine
order: read_slang -f rtl/gbl_formal.f gbl_lookup_order_fv.sv -G OrderPart=1 --top gbl_lookup_order_fv --blackboxed-module gbl_mem_init --blackboxed-module gbl_route_unit --blackboxed-module gbl_group_engine --blackboxed-module gbl_scrubber --blackboxed-module gbl_cmd_dispatch --blackboxed-module gbl_regs --blackboxed-module gbl_mnt_share --blackboxed-module gbl_long_prefix_engine --blackboxed-module gbl_key_hash --blackboxed-module gbl_trie_walk --blackboxed-module gbl_result_merge --blackboxed-module gbl_ecmp_select --blackboxed-module gbl_nexthop --blackboxed-module gbl_long_prefix
reach: read_slang -f rtl/gbl_formal.f gbl_lookup_order_fv.sv -G OrderPart=1 --top gbl_lookup_order_fv --blackboxed-module gbl_mem_init --blackboxed-module gbl_route_unit --blackboxed-module gbl_group_engine --blackboxed-module gbl_scrubber --blackboxed-module gbl_cmd_dispatch --blackboxed-module gbl_regs --blackboxed-module gbl_mnt_share --blackboxed-module gbl_long_prefix_engine --blackboxed-module gbl_key_hash --blackboxed-module gbl_trie_walk --blackboxed-module gbl_result_merge --blackboxed-module gbl_ecmp_select --blackboxed-module gbl_nexthop --blackboxed-module gbl_long_prefix
hierarchy -top gbl_lookup_order_fv
cutpoint -blackbox
cutpoint w:*.rdata_o a:src=*gbl_sram_sp.sv* %i
prep -top gbl_lookup_order_fv
flatten
opt -full
opt_clean

[files]
rtl ../rtl
gbl_lookup_order_fv.sv
