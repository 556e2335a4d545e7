# The allocator never hands out a block that a live path or an unretired
# lookup can reach, on one pool at a time: the formal build's level-1 node pool
# (16 half rows, two-unit records) and its result pool (8 words). The node and
# result tasks are bounded checks to depth 40. That depth holds the lists'
# build, which pauses three clocks after each initial block, an allocation,
# its free, the free's drain and the reuse of the same units: the reach tasks
# assert that no drained unit is handed out again and are expected to fail,
# which they do at step 35 in the node pool and at step 37 in the result pool.
[tasks]
node
result
node_reach
result_reach

[options]
mode bmc
depth 40
node_reach: expect fail
result_reach: expect fail

[engines]
abc bmc3

[script]
node: read_slang -f rtl/gbl_formal.f gbl_alloc_pool_fv.sv --top gbl_alloc_pool_fv
result: read_slang -G Result=1 -f rtl/gbl_formal.f gbl_alloc_pool_fv.sv --top gbl_alloc_pool_fv
node_reach: read_slang -D GBL_FV_REACH -f rtl/gbl_formal.f gbl_alloc_pool_fv.sv --top gbl_alloc_pool_fv
result_reach: read_slang -D GBL_FV_REACH -G Result=1 -f rtl/gbl_formal.f gbl_alloc_pool_fv.sv --top gbl_alloc_pool_fv
prep -top gbl_alloc_pool_fv
flatten
opt -full
opt_dff -sat
opt_clean

[files]
rtl ../rtl
gbl_alloc_pool_fv.sv
