# After the global route's timing repair: the hold buffers it inserts can
# drive long wires past the slew limit, and nothing repairs the design rules
# after them in the stock step. Mend slew and load on the global routes, with
# a margin for the extracted wires, and route the touched nets again.
estimate_parasitics -global_routing
global_route -start_incremental
repair_design -slew_margin 20 -cap_margin 10
detailed_placement
global_route -end_incremental
estimate_parasitics -global_routing
