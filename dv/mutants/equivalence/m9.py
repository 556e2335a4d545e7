#!/usr/bin/env python3
"""Row 9: default of the result FIFO read mux in gbl_admit."""
import sys

sys.dont_write_bytecode = True
import eqy_row  # noqa: E402

# The default differs only for read pointer 63, which the pointer never holds
# because it wraps at 62. eqy's partitions did not close; matching both
# netlists signal by signal and proving each pair by induction is tried instead.
OPTIONS = {
    "method": "equiv",
    "timeout": 3600,
}

if __name__ == "__main__":
    sys.exit(eqy_row.main("9", OPTIONS))
