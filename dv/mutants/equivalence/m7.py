#!/usr/bin/env python3
"""Row 7: default of the width mask table in gbl_cmd_exec."""
import sys

sys.dont_write_bytecode = True
import eqy_row  # noqa: E402

# TableCount equals the 32 table slots, so the mask table elaborates to the
# same constant in both designs. eqy's partitions did not close within an hour
# on this module, while matching the two netlists signal by signal does.
OPTIONS = {
    "method": "equiv",
    "timeout": 1800,
}

if __name__ == "__main__":
    sys.exit(eqy_row.main("7", OPTIONS))
