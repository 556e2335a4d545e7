#!/usr/bin/env python3
"""Row 27: reset value of the first bucket row in gbl_group_region."""
import sys

sys.dont_write_bytecode = True
import eqy_row  # noqa: E402

# A check loads the first row with the operation that makes it pending, so the
# reset value is never read. That holds only along the state machine, so the
# state, the pending flag and the first row stay unmatched, together with every
# combinational net, and each partition carries that machine from the reset
# state, where PDR finds the invariant. Registers, ports and the record RAM's
# inputs are matched. The RAM's read data is a free input of both designs.
COMBINATIONAL = r"/^(?!.*\.(req_i|we_i|fill_i|addr_i|wdata_i|free_rdata)$)(?!.*_(i|o|ni)$)(?!.*_q$).*$/"
OPTIONS = {
    "free_ram": True,
    "reset_state": True,
    "nomatch": [COMBINATIONAL, r"/^(state_q|pending_q|bucket_first_q|.*\.rdata_o)$/"],
    "strategies": [("pdr", ["use sby", "engine abc pdr", "xprop off", "timeout 900"])],
    "timeout": 2400,
}

if __name__ == "__main__":
    sys.exit(eqy_row.main("27", OPTIONS))
