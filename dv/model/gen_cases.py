#!/usr/bin/env python3
# =============================================================================
# gen_cases.py : writes the committed pilot configuration case
# =============================================================================
import pathlib
import sys

from jcsmodel import ofdm


def main():
    target = pathlib.Path(sys.argv[1] if len(sys.argv) > 1 else "dv/tests/cases/pilot_default.hex")
    count = ofdm.write_pilot_file(target, ofdm.default_pilot_config(), "dv/model/gen_cases.py")
    print(f"wrote {count} words to {target}")


if __name__ == "__main__":
    main()
