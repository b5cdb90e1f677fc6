#!/usr/bin/env python3
"""Build the reference model and run every cross-check against NumPy and SciPy."""
import sys

import check_bussgang
import check_chest
import check_fft
import check_fixed
import check_leak
import check_track
import check_tx
import model_lib


def main():
    model = model_lib.load()
    print("bit-exact path, by specification section:")
    unit = 0
    while model.pvl_model_bitexact_unit(unit) >= 0:
        state = ("not yet", "partly", "follows")[model.pvl_model_bitexact_unit(unit)]
        print(f"  {state:8s} {model.pvl_model_bitexact_name(unit).decode()}"
              f" ({model.pvl_model_bitexact_note(unit).decode()})")
        unit += 1

    passed = failed = 0
    for module in (check_fft, check_tx, check_chest, check_bussgang, check_fixed, check_leak,
                   check_track):
        result = module.run()
        passed += result.passed
        failed += result.failed
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
