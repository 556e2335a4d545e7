#!/usr/bin/env python3
"""Row 23: default of the bad-way pick of the long-prefix walk."""
import sys

sys.dont_write_bytecode = True
import eqy_row  # noqa: E402

# The parity report reads the picked way only when a way is bad, and a bad way
# overwrites the default. The pick is left unmatched, and the bad-any output is
# amended into the partitions that read it, so that the report's partition sees
# both from the same bad bits.
OPTIONS = {
    "nomatch": ["walk_bad_way", "walk_bad_any"],
    "partition": ["merge * \\1", "amend walk_bad_any_o"],
    "strategies": [("sat", ["use sat", "depth 3", "timeout 300"]),
                   ("pdr", ["use sby", "engine abc pdr", "xprop off", "timeout 600"])],
    "timeout": 2400,
}

if __name__ == "__main__":
    sys.exit(eqy_row.main("23", OPTIONS))
